+incdir+rtl/include
rtl/fpu/ceu_fpu_add.v
-f rtl/dispatch/dispatch.f
dv/chk/ceu_dispatch_chk.sv
dv/unit/dispatch/tb_ceu_dispatch.sv
