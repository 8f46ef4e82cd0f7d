+incdir+rtl/include
-f rtl/compact/compact.f
-f rtl/opcoll/opcoll.f
dv/chk/ceu_opcoll_chk.sv
dv/unit/lsu_front/tb_ceu_opcoll_lsu.sv
