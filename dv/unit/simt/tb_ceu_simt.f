+incdir+rtl/include
rtl/lib/ceu_ram_1r1w.v
-f rtl/simt/simt.f
dv/chk/ceu_simt_chk.sv
dv/unit/simt/tb_ceu_simt.sv
