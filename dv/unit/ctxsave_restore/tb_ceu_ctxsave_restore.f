+incdir+rtl/include
rtl/lib/ceu_ram_1r1w.v
rtl/ctxsave/ceu_ctxsave_rs_hdr.v
rtl/ctxsave/ceu_ctxsave_rs_land.v
rtl/ctxsave/ceu_ctxsave_rs_place.v
rtl/ctxsave/ceu_ctxsave_rs_drain.v
rtl/ctxsave/ceu_ctxsave_restore.v
dv/chk/ceu_ctxsave_restore_chk.sv
dv/unit/ctxsave_restore/tb_ceu_ctxsave_restore.sv
