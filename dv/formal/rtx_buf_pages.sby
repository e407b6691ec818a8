[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 23
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL -I. --top rtx_buf_pages mtoe_ram_sp.v mtoe_ram_1r1w.v mtoe_rtx_buf_list.v rtx_buf_pages.sv
cover: read_slang -DFORMAL -DPAGES_COVER -I. --top rtx_buf_pages mtoe_ram_sp.v mtoe_ram_1r1w.v mtoe_rtx_buf_list.v rtx_buf_pages.sv
prep -top rtx_buf_pages

[files]
../../rtl/mtoe_defs.vh
../../rtl/mtoe_ram_sp.v
../../rtl/mtoe_ram_1r1w.v
../../rtl/mtoe_rtx_buf_list.v
rtx_buf_pages.sv
