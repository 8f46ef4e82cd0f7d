+incdir+rtl/include
rtl/wb/ceu_wb.v
