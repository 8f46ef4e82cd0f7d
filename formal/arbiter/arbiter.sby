[options]
mode prove

[engines]
abc pdr

[script]
read_slang ceu_arbiter.v ceu_arbiter_formal.sv --top ceu_arbiter_formal
prep -top ceu_arbiter_formal

[files]
ceu_defs.vh ../../rtl/include/ceu_defs.vh
../../rtl/arbiter/ceu_arbiter.v
ceu_arbiter_formal.sv
