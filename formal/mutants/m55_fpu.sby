[options]
mode prove
depth 7

[engines]
smtbmc bitwuzla

[script]
read_slang -I @ROOT@/rtl/include @ROOT@/rtl/fpu/ceu_fpu_add.v @ROOT@/rtl/fpu/ceu_fpu_csa.v @ROOT@/rtl/fpu/ceu_fpu_fma.v @ROOT@/rtl/fpu/ceu_fpu_lzc.v @ROOT@/rtl/fpu/ceu_fpu_stage.v @ROOT@/rtl/fpu/ceu_fpu_unpack.v @GATE@/rtl/fpu/ceu_fpu_add.v @GATE@/rtl/fpu/ceu_fpu_csa.v @GATE@/rtl/fpu/ceu_fpu_fma.v @GATE@/rtl/fpu/ceu_fpu_lzc.v @GATE@/rtl/fpu/ceu_fpu_stage.v @GATE@/rtl/fpu/ceu_fpu_unpack.v @ROOT@/formal/mutants/m55_fpu.sv --top ceu_fpu_fma_miter
prep -top ceu_fpu_fma_miter
flatten
opt_merge -share_all
opt -fast
