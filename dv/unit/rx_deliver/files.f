rtl/mtoe_fifo.v
rtl/mtoe_ram_sp.v
rtl/mtoe_ram_1r1w.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_2048x39.v
dv/macros/fakeram7_64x256.v
rtl/mtoe_rx_deliver.v
rtl/mtoe_rx_tcp_queue.v
rtl/mtoe_rx_tcp_host_timer.v
rtl/mtoe_rx_tcp_decide.v
rtl/mtoe_rx_tcp_decode.v
rtl/mtoe_rx_tcp_tables.v
rtl/mtoe_rx_tcp.v
dv/checkers/mtoe_rx_deliver_chk.sv
dv/checkers/mtoe_rx_tcp_chk.sv
dv/macros/fakeregfile_32x46.v
dv/checkers/formal/mtoe_rx_tcp_forward_chk.sv
dv/checkers/formal/mtoe_rx_deliver_order_chk.sv
