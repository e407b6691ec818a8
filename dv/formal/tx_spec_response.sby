[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSPEC_RESPONSE -I. --top tx_spec_result mtoe_fifo.v mtoe_ram_1r1w.v mtoe_tx_spec_exc.v mtoe_tx_spec_ready.v mtoe_tx_spec_stage.v mtoe_tx_spec.v tx_spec_result.sv
prep -top tx_spec_result

[files]
../../rtl/mtoe_defs.vh
../../rtl/mtoe_fifo.v
../../rtl/mtoe_ram_1r1w.v
../../rtl/mtoe_tx_spec_exc.v
../../rtl/mtoe_tx_spec_ready.v
../../rtl/mtoe_tx_spec_stage.v
../../rtl/mtoe_tx_spec.v
tx_spec_result.sv
