[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 25
cover: mode cover
cover: depth 25

[engines]
prove: abc bmc3
cover: smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL -I. --top rx_deliver_order mtoe_fifo.v mtoe_rx_deliver.v rx_deliver_order.sv
cover: read_slang -DFORMAL -DDELIVER_SECOND -I. --top rx_deliver_order mtoe_fifo.v mtoe_rx_deliver.v rx_deliver_order.sv
prep -top rx_deliver_order

[files]
../../../rtl/mtoe_defs.vh
../../../rtl/mtoe_fifo.v
../../../rtl/mtoe_rx_deliver.v
../rx_deliver_order.sv
