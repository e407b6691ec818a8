`verilator_config
// Each unit is verilated on its own, because module inlining did not finish
// on the flattened netlist, which has up to 35,000 instances of a cell type.
hier_block -module "*.u_*"
lint_off -rule SPECIFYIGN
lint_off -rule TIMESCALEMOD
