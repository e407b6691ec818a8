[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL -I. --top rx_tcp_forward mtoe_fifo.v mtoe_ram_sp.v mtoe_ram_1r1w.v mtoe_rx_tcp_queue.v mtoe_rx_tcp_host_timer.v mtoe_rx_tcp_decide.v mtoe_rx_tcp_decode.v mtoe_rx_tcp_tables.v mtoe_rx_tcp.v rx_tcp_forward.sv
prep -top rx_tcp_forward

[files]
../../rtl/mtoe_defs.vh
../../rtl/mtoe_fifo.v
../../rtl/mtoe_ram_sp.v
../../rtl/mtoe_ram_1r1w.v
../../rtl/mtoe_rx_tcp_queue.v
../../rtl/mtoe_rx_tcp_host_timer.v
../../rtl/mtoe_rx_tcp_decide.v
../../rtl/mtoe_rx_tcp_decode.v
../../rtl/mtoe_rx_tcp_tables.v
../../rtl/mtoe_rx_tcp.v
rx_tcp_forward.sv
