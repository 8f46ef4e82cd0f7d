[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 64

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla

[script]
prove: read_slang ceu_arbiter.v ceu_arbiter_formal.sv --top ceu_arbiter_formal
bmc: read_slang ceu_arbiter.v ceu_arbiter_formal.sv --top ceu_arbiter_formal -G Warps=2 -G SlotW=1 -G WarpCtx=2'b10 -G Weight0=1 -G Weight1=1 -G MaxCharge=2
prep -top ceu_arbiter_formal

[files]
ceu_defs.vh ../../rtl/include/ceu_defs.vh
../../rtl/arbiter/ceu_arbiter.v
ceu_arbiter_formal.sv
