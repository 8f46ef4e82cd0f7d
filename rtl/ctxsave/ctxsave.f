+incdir+rtl/include
rtl/ctxsave/ceu_ctxsave_fifo.v
rtl/ctxsave/ceu_ctxsave_save.v
rtl/ctxsave/ceu_ctxsave_rs_hdr.v
rtl/ctxsave/ceu_ctxsave_rs_land.v
rtl/ctxsave/ceu_ctxsave_rs_place.v
rtl/ctxsave/ceu_ctxsave_rs_drain.v
rtl/ctxsave/ceu_ctxsave_restore.v
rtl/ctxsave/ceu_ctxsave.v
