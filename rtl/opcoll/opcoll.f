+incdir+rtl/include
rtl/opcoll/ceu_opcoll_unit.v
rtl/opcoll/ceu_opcoll_bank_sched.v
rtl/opcoll/ceu_opcoll_feed.v
rtl/opcoll/ceu_opcoll.v
