+incdir+rtl/include
rtl/lib/ceu_ram_1r1w.v
rtl/ctxsave/ceu_ctxsave_fifo.v
rtl/ctxsave/ceu_ctxsave_save.v
rtl/ctxsave/ceu_ctxsave.v
dv/unit/ctxsave/ceu_ctxsave_restore_standin.sv
dv/chk/ceu_ctxsave_save_chk.sv
dv/chk/ceu_ctxsave_chk.sv
dv/unit/ctxsave/tb_ceu_ctxsave.sv
