+incdir+rtl/include
rtl/ifetch/ceu_ifetch.v
