+incdir+rtl/include
rtl/arbiter/ceu_arbiter.v
rtl/arbiter/ceu_arbiter_share.v
