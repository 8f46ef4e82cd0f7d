+incdir+rtl/include
rtl/dispatch/ceu_dispatch_pool.v
rtl/dispatch/ceu_dispatch_bar.v
rtl/dispatch/ceu_dispatch_build.v
rtl/dispatch/ceu_dispatch_retire.v
rtl/dispatch/ceu_dispatch_resv.v
rtl/dispatch/ceu_dispatch_restore.v
rtl/dispatch/ceu_dispatch_usage.v
rtl/dispatch/ceu_dispatch.v
