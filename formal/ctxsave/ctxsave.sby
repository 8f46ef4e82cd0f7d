[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang ceu_ram_1r1w.v ceu_ctxsave_fifo.v ceu_ctxsave_save.v ceu_ctxsave_save_formal.sv --top ceu_ctxsave_save_formal
prep -top ceu_ctxsave_save_formal

[files]
ceu_defs.vh ../../rtl/include/ceu_defs.vh
../../rtl/lib/ceu_ram_1r1w.v
../../rtl/ctxsave/ceu_ctxsave_fifo.v
../../rtl/ctxsave/ceu_ctxsave_save.v
ceu_ctxsave_save_formal.sv
