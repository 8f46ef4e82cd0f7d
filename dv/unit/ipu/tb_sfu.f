+incdir+rtl/include
rtl/fpu/ceu_fpu_add.v
rtl/fpu/ceu_fpu_csa.v
rtl/fpu/ceu_fpu_mul.v
-f rtl/ipu/ipu.f
dv/unit/ipu/tb_ceu_sfu.sv
