rtl/mtoe_fifo.v
rtl/mtoe_ram_1r1w.v
dv/macros/fakeregfile_128x64.v
rtl/mtoe_conn_mgr.v
rtl/mtoe_exc.v
dv/checkers/mtoe_conn_mgr_chk.sv
dv/checkers/mtoe_exc_chk.sv
