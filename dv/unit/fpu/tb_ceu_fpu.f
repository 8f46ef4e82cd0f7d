-Irtl/include
-f rtl/fpu/fpu.f
dv/chk/ceu_fpu_chk.sv
dv/unit/fpu/tb_ceu_fpu.sv
