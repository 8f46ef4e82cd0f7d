[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang ceu_compact_sched.v ceu_compact_swz.v ceu_compact_sel.v ceu_compact_inv.v ceu_compact_formal.sv --top ceu_compact_formal
prep -top ceu_compact_formal

[files]
ceu_defs.vh ../../rtl/include/ceu_defs.vh
../../rtl/compact/ceu_compact_sched.v
../../rtl/compact/ceu_compact_swz.v
../../rtl/compact/ceu_compact_sel.v
../../rtl/compact/ceu_compact_inv.v
ceu_compact_formal.sv
