+incdir+rtl/include
rtl/ctxsave/ceu_ctxsave_fifo.v
rtl/ctxsave/ceu_ctxsave_save.v
rtl/ctxsave/ceu_ctxsave_restore.v
rtl/ctxsave/ceu_ctxsave.v
