+incdir+rtl/include
-f rtl/ipu/ipu.f
dv/chk/ceu_ipu_chk.sv
dv/unit/ipu/tb_ceu_ipu.sv
