+incdir+rtl/include
-f rtl/ipu/ipu.f
dv/unit/ipu/tb_ceu_sfu.sv
