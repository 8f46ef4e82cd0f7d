+incdir+rtl/include
-f rtl/common.f
rtl/top/ceu_g_top.v
