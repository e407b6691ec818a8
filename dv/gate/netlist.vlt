`verilator_config
// Each unit is verilated on its own. With the netlist flattened, module
// inlining counts the instances of a cell type again for each instance, and
// at up to 35,000 instances a type it did not finish.
hier_block -module "*.u_*"
lint_off -rule SPECIFYIGN
lint_off -rule TIMESCALEMOD
