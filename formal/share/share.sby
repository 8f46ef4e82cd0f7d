[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 50

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla

[script]
read_slang ceu_arbiter_share.v ceu_arbiter_share_formal.sv --top ceu_arbiter_share_formal
prep -top ceu_arbiter_share_formal

[files]
ceu_defs.vh ../../rtl/include/ceu_defs.vh
../../rtl/arbiter/ceu_arbiter_share.v
ceu_arbiter_share_formal.sv
