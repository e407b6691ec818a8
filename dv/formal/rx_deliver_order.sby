[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 18
cover: mode cover
cover: depth 18

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -I. --top rx_deliver_order mtoe_fifo.v mtoe_rx_deliver.v rx_deliver_order.sv
prep -top rx_deliver_order

[files]
../../rtl/mtoe_defs.vh
../../rtl/mtoe_fifo.v
../../rtl/mtoe_rx_deliver.v
rx_deliver_order.sv
