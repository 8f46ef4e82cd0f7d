+incdir+rtl/include
-f rtl/common.f
rtl/lsu/ceu_lsu_agu.v
rtl/lsu/ceu_lsu_coal.v
rtl/top/ceu_c_top.v
