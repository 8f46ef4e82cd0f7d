dv/chk/ceu_arbiter_chk.sv
dv/chk/ceu_arbiter_share_chk.sv
dv/chk/ceu_ctrl_chk.sv
dv/chk/ceu_decode_chk.sv
dv/chk/ceu_dispatch_chk.sv
dv/chk/ceu_fpu_chk.sv
dv/chk/ceu_ifetch_chk.sv
dv/chk/ceu_issue_chk.sv
dv/chk/ceu_opcoll_chk.sv
dv/chk/ceu_regfile_chk.sv
dv/chk/ceu_scoreboard_chk.sv
dv/chk/ceu_simt_chk.sv
dv/chk/ceu_wb_chk.sv
dv/chk/ceu_lsu_agu_chk.sv
dv/chk/ceu_lsu_coal_chk.sv
dv/chk/ceu_lsu_l1_chk.sv
dv/chk/ceu_lsu_l1_array_chk.sv
dv/chk/ceu_lsu_axi_chk.sv
dv/chk/ceu_lsu_slm_chk.sv
dv/chk/ceu_lsu_slm_atom_chk.sv
dv/chk/ceu_lsu_ret_chk.sv
dv/chk/ceu_msg_chk.sv
dv/chk/ceu_lsu_miss_chk.sv
dv/chk/ceu_lsu_wtab_chk.sv
dv/chk/ceu_lsu_l1_fifo_chk.sv
dv/chk/ceu_lsu_gatom_chk.sv
dv/chk/ceu_ctxsave_save_chk.sv
dv/chk/ceu_ctxsave_chk.sv
dv/chk/ceu_ctxsave_restore_chk.sv
