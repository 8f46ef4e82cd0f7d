rtl/compact/ceu_compact_sched.v
rtl/compact/ceu_compact_swz.v
rtl/compact/ceu_compact_sel.v
rtl/compact/ceu_compact_inv.v
