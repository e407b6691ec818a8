`verilator_config
// The cell models carry zero-delay specify blocks and their own timescale
lint_off -rule SPECIFYIGN
lint_off -rule TIMESCALEMOD
