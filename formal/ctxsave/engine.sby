[options]
mode prove

[engines]
abc pdr

[script]
read_slang ceu_ctxsave_save_stub.sv ceu_ctxsave_restore_stub.sv ceu_ctxsave.v ceu_ctxsave_formal.sv --top ceu_ctxsave_formal
prep -top ceu_ctxsave_formal

[files]
ceu_defs.vh ../../rtl/include/ceu_defs.vh
../../rtl/ctxsave/ceu_ctxsave.v
ceu_ctxsave_save_stub.sv
ceu_ctxsave_restore_stub.sv
ceu_ctxsave_formal.sv
