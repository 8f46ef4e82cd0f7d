+incdir+rtl/include
-f rtl/common.f
rtl/top/ceu_c_top.v
