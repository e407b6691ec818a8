[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL -DARB_HOLD -I. --top tx_arb mtoe_ram_1r1w.v mtoe_tx_arb.v tx_arb.sv
prep -top tx_arb

[files]
../../rtl/mtoe_defs.vh
../../rtl/mtoe_ram_1r1w.v
../../rtl/mtoe_tx_arb.v
tx_arb.sv
