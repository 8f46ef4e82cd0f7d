[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang ceu_ram_1r1w.v ceu_lsu_extract.v ceu_lsu_ret.v ceu_lsu_ret_formal.sv --top ceu_lsu_ret_formal
prep -top ceu_lsu_ret_formal

[files]
ceu_defs.vh ../../rtl/include/ceu_defs.vh
../../rtl/lib/ceu_ram_1r1w.v
../../rtl/lsu/ceu_lsu_extract.v
../../rtl/lsu/ceu_lsu_ret.v
ceu_lsu_ret_formal.sv
