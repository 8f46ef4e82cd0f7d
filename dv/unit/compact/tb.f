+incdir+rtl/include
-f rtl/compact/compact.f
dv/chk/ceu_compact_chk.sv
dv/chk/ceu_compact_inv_chk.sv
dv/unit/compact/tb_ceu_compact.sv
