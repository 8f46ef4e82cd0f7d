rtl/fpu/ceu_fpu_stage.v
rtl/fpu/ceu_fpu_unpack.v
rtl/fpu/ceu_fpu_lzc.v
rtl/fpu/ceu_fpu_add.v
rtl/fpu/ceu_fpu_csa.v
rtl/fpu/ceu_fpu_mul.v
rtl/fpu/ceu_fpu_fma.v
rtl/fpu/ceu_fpu_minmax.v
rtl/fpu/ceu_fpu_narrow.v
rtl/fpu/ceu_fpu_widen.v
rtl/fpu/ceu_fpu_cvt.v
rtl/fpu/ceu_fpu_lane.v
rtl/fpu/ceu_fpu_dp.v
rtl/fpu/ceu_fpu.v
