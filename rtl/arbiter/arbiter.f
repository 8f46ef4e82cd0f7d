+incdir+rtl/include
rtl/arbiter/ceu_arbiter.v
