+incdir+rtl/include
rtl/dispatch/ceu_dispatch_pool.v
rtl/dispatch/ceu_dispatch_bar.v
rtl/dispatch/ceu_dispatch_build.v
rtl/dispatch/ceu_dispatch.v
