+incdir+rtl/include
rtl/lib/ceu_ram_1r1w.v
rtl/ctxsave/ceu_ctxsave_fifo.v
rtl/ctxsave/ceu_ctxsave_save.v
dv/chk/ceu_ctxsave_save_chk.sv
dv/unit/ctxsave/tb_ceu_ctxsave_save.sv
