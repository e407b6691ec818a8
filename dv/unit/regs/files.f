rtl/mtoe_ram_1r1w.v
rtl/mtoe_regs.v
rtl/mtoe_stats.v
dv/macros/fakeregfile_128x64.v
dv/macros/fakeregfile_32x46.v
dv/checkers/mtoe_regs_chk.sv
