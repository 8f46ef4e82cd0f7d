rtl/lsu/ceu_lsu_agu.v
rtl/lsu/ceu_lsu_coal.v
rtl/lsu/ceu_lsu_l1_fifo.v
rtl/lsu/ceu_lsu_l1_array.v
rtl/lsu/ceu_lsu_miss.v
rtl/lsu/ceu_lsu_wtab.v
rtl/lsu/ceu_lsu_fill.v
rtl/lsu/ceu_lsu_gatom.v
rtl/lsu/ceu_lsu_l1_input.v
rtl/lsu/ceu_lsu_l1_replay.v
rtl/lsu/ceu_lsu_l1_cmd.v
rtl/lsu/ceu_lsu_l1_piece.v
rtl/lsu/ceu_lsu_l1.v
rtl/lsu/ceu_lsu_atom_alu.v
rtl/lsu/ceu_lsu_axi_idq.v
rtl/lsu/ceu_lsu_axi_front.v
rtl/lsu/ceu_lsu_axi.v
rtl/lsu/ceu_lsu_slm_atom.v
rtl/lsu/ceu_lsu_slm.v
rtl/lsu/ceu_lsu_extract.v
rtl/lsu/ceu_lsu_ret.v
rtl/lsu/ceu_lsu.v
