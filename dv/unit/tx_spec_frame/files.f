+incdir+dv/tb_common
rtl/mtoe_fifo.v
rtl/mtoe_ram_sp.v
rtl/mtoe_ram_1r1w.v
rtl/mtoe_tx_spec_ready.v
rtl/mtoe_tx_spec_stage.v
rtl/mtoe_tx_spec_exc.v
rtl/mtoe_tx_spec.v
rtl/mtoe_tx_tmpl.v
rtl/mtoe_tx_frame_state.v
rtl/mtoe_tx_frame_hdr.v
rtl/mtoe_tx_frame.v
rtl/mtoe_tx_arb.v
dv/macros/fakeram7_2048x39.v
dv/macros/fakeregfile_128x64.v
dv/macros/fakeregfile_32x46.v
dv/checkers/mtoe_tx_spec_chk.sv
dv/checkers/mtoe_tx_frame_chk.sv
dv/checkers/mtoe_tx_arb_chk.sv
dv/checkers/formal/mtoe_tx_spec_result_chk.sv
dv/checkers/formal/mtoe_tx_arb_cut_chk.sv
