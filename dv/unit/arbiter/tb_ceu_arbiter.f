+incdir+rtl/include
-f rtl/arbiter/arbiter.f
dv/chk/ceu_arbiter_chk.sv
dv/unit/arbiter/tb_ceu_arbiter.sv
