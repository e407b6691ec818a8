+incdir+dv/tb_common
dv/macros/fakeram7_2048x39.v
dv/macros/fakeregfile_32x46.v
rtl/mtoe_fifo.v
rtl/mtoe_ram_sp.v
rtl/mtoe_ram_1r1w.v
rtl/mtoe_tx_tmpl.v
rtl/mtoe_tx_frame_state.v
rtl/mtoe_tx_frame_hdr.v
rtl/mtoe_tx_frame.v
rtl/mtoe_tx_arb.v
dv/checkers/mtoe_tx_tmpl_chk.sv
dv/checkers/mtoe_tx_frame_chk.sv
dv/checkers/mtoe_tx_frame_window_chk.sv
dv/checkers/mtoe_tx_arb_chk.sv
dv/checkers/formal/mtoe_tx_arb_cut_chk.sv
