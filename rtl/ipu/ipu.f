rtl/ipu/ceu_sfu_table_rcp.v
rtl/ipu/ceu_sfu_table_rsq.v
rtl/ipu/ceu_sfu_table_lg2.v
rtl/ipu/ceu_sfu_table_ex2.v
rtl/ipu/ceu_sfu_table_sin.v
rtl/ipu/ceu_sfu.v
rtl/ipu/ceu_ipu_lane.v
rtl/ipu/ceu_ipu.v
