// Load-store ordering coverage

`include "ceu_defs.vh"

module ceu_lsu_l1_cov (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     look_valid_reg,
    input logic                     look_table_reg,
    input logic                     look_is_load,
    input logic                     look_is_store,
    input logic                     look_is_atom,
    input logic                     look_draining,
    input logic                     look_full,
    input logic                     look_half,
    input logic                     race,
    input logic                     line_waits,
    input logic                     wtab_open_this,
    input logic                     wtab_open_other,
    input logic                     array_other_hit,
    input logic                     miss_alloc,
    input logic                     alloc_pair,
    input logic                     load_miss,
    input logic                     miss_match,
    input logic [              1:0] miss_out,
    input logic                     miss_free_valid,
    input logic                     write_sent,
    input logic                     store_send,
    input logic                     atom_send,
    input logic                     load_drop,
    input logic                     fill_now,
    input logic                     fill_err,
    input logic                     rsp_fill,
    input logic                     rsp_err,
    input logic                     lead_out,
    input logic                     lead_mark,
    input logic                     lead_marked,
    input logic [`CEU_CONTEXTS-1:0] inval_now,
    input logic [`CEU_CONTEXTS-1:0] miss_ctx_busy,
    input logic                     tag_with_look,
    input logic                     tag_behind
);

  // Carry the response register's mark of a good line into the fill stage
  logic fill_marked_reg;
  always @(posedge clk) begin
    if (!rst_n) fill_marked_reg <= 1'b0;
    else fill_marked_reg <= rsp_fill && !rsp_err && lead_out && (lead_mark || lead_marked);
  end

  covergroup cg_lsu_l1_order @(posedge clk iff rst_n);
    r1_load_waits_write: coverpoint look_is_load && !look_draining && !race && wtab_open_this {
      bins seen = {1};
    }
    r1_region_burst: coverpoint miss_alloc && alloc_pair {bins seen = {1};}
    r1_burst_skips_open_write: coverpoint miss_alloc && look_full && !array_other_hit &&
                                           wtab_open_other {
      bins seen = {1};
    }
    r2_write_marks_fill: coverpoint write_sent && miss_match && miss_out[look_half] {
      bins seen = {1};
    }
    r2_marked_fill_not_installed: coverpoint fill_now && !fill_err && fill_marked_reg {
      bins seen = {1};
    }
    r6_write_waits_fill: coverpoint (look_is_store || look_is_atom) && line_waits && !race &&
                                    !look_draining {
      bins seen = {1};
    }
    r8_inval_marks_fill: coverpoint |(inval_now & miss_ctx_busy) {bins seen = {1};}
    r9_held_store_pass: coverpoint look_table_reg && store_send {bins seen = {1};}
    r9_atomic_write_pass: coverpoint atom_send {bins seen = {1};}
    r10_replay_race: coverpoint look_is_load && !look_draining && race {bins seen = {1};}
    r10_inval_with_fill: coverpoint (|inval_now) && fill_now {bins seen = {1};}
    r11_replay_with_warp: coverpoint tag_with_look {bins seen = {1};}
    r11_behind_replay: coverpoint tag_behind {bins seen = {1};}
    r11_no_miss_entry: coverpoint load_miss && !miss_match && !miss_free_valid {bins seen = {1};}
    drain_load_dropped: coverpoint load_drop {bins seen = {1};}
    drain_store_sent: coverpoint store_send && look_draining {bins seen = {1};}
    drain_atomic_taken: coverpoint look_is_atom && look_draining {bins seen = {1};}
  endgroup

  cg_lsu_l1_order order_cg = new();

endmodule

module ceu_lsu_wtab_cov #(
    parameter int Writes = `CEU_WTAB_ENTRIES
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [  `CEU_CONTEXTS*2-1:0] ctx_state,
    input logic                         cmd_valid,
    input logic [                  2:0] cmd_op,
    input logic                         cmd_first,
    input logic                         cmd_blocked,
    input logic                         open_this,
    input logic                         excl_rsp_valid,
    input logic [                  1:0] excl_rsp_resp,
    input logic                         wrsp_valid,
    input logic                         wrsp_excl,
    input logic [                  1:0] wrsp_resp,
    input logic                         retry_ok,
    input logic [           Writes-1:0] used_vec,
    input logic [           Writes-1:0] atom_reg,
    input logic [Writes*`CEU_CTX_W-1:0] entry_ctx_flat
);

  localparam logic [2:0] OpHold = 3'd0;
  localparam logic [2:0] OpBack = 3'd3;

  // Open stores and atomics of each context, for the kill coverage
  logic [`CEU_CONTEXTS-1:0] store_open;
  logic [`CEU_CONTEXTS-1:0] atom_open;
  always_comb begin
    store_open = '0;
    atom_open  = '0;
    for (int e = 0; e < Writes; e++) begin
      if (used_vec[e] && atom_reg[e]) atom_open[entry_ctx_flat[2*e+:2]] = 1'b1;
      if (used_vec[e] && !atom_reg[e]) store_open[entry_ctx_flat[2*e+:2]] = 1'b1;
    end
  end

  wire excl_write_okay = wrsp_valid && wrsp_excl && wrsp_resp == `CEU_RESP_OKAY;

  // Contexts that drain with an atomic still in the table
  logic [`CEU_CONTEXTS-1:0] draining;
  always_comb
    for (int c = 0; c < `CEU_CONTEXTS; c++)
    draining[c] = ctx_state[2*c+:2] == `CEU_CTX_DRAINING;

  covergroup cg_lsu_write_order @(posedge clk iff rst_n);
    r5_write_behind_write: coverpoint cmd_valid && cmd_op == OpHold && cmd_first && open_this &&
                                      !cmd_blocked {
      bins seen = {1};
    }
    r6_write_held_by_fill: coverpoint cmd_valid && (cmd_op == OpHold || cmd_op == OpBack) &&
                                      cmd_blocked {
      bins seen = {1};
    }
    r3_exclusive_read: coverpoint excl_rsp_resp iff (excl_rsp_valid) {
      bins exokay = {`CEU_RESP_EXOKAY};
      bins okay_no_monitor = {`CEU_RESP_OKAY};
      bins slverr = {`CEU_RESP_SLVERR};
      bins decerr = {`CEU_RESP_DECERR};
    }
    r3_exclusive_write: coverpoint wrsp_resp iff (wrsp_valid && wrsp_excl) {
      bins exokay = {`CEU_RESP_EXOKAY};
      bins okay = {`CEU_RESP_OKAY};
      bins slverr = {`CEU_RESP_SLVERR};
      bins decerr = {`CEU_RESP_DECERR};
    }
    r3_retry: coverpoint retry_ok iff (excl_write_okay) {
      bins retried = {1}; bins limit_reached = {0};
    }
    drain_atomic_carried: coverpoint |(atom_open & draining) {bins seen = {1};}
  endgroup

  cg_lsu_write_order order_cg = new();

endmodule

module ceu_lsu_slm_cov (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   in_valid,
    input logic                                   in_ready,
    input logic [                  `CEU_LI_W-1:0] in_bus,
    input logic [`CEU_CHANNELS*`CEU_CHANNELS-1:0] in_conflict,
    input logic [`CEU_CHANNELS*`CEU_CHANNELS-1:0] in_same_bank,
    input logic                                   kill_now,
    input logic                                   issue,
    input logic [                             1:0] cur_op,
    input logic                                   cur_draining
);

  localparam int Channels = `CEU_CHANNELS;

  wire [Channels-1:0] exec = in_bus[`CEU_LI_EXEC];
  wire [1:0] op = in_bus[`CEU_LI_OP];
  wire [`CEU_CTX_W-1:0] ctx = in_bus[`CEU_LI_CTX];
  logic conflict;
  logic same_word;
  always_comb begin
    conflict  = 1'b0;
    same_word = 1'b0;
    for (int c = 0; c < Channels; c++) begin
      for (int k = 0; k < c; k++) begin
        if (exec[c] && exec[k] && in_conflict[c*Channels+k]) conflict = 1'b1;
        if (exec[c] && exec[k] && in_same_bank[c*Channels+k] && !in_conflict[c*Channels+k])
          same_word = 1'b1;
      end
    end
  end

  // Recent atomics of each context that met on one bank, for the kill corner case
  logic [`CEU_CONTEXTS-1:0] atom_bank_recent;
  int unsigned since[`CEU_CONTEXTS];
  always @(posedge clk) begin
    for (int c = 0; c < `CEU_CONTEXTS; c++) begin
      if (!rst_n) since[c] <= 1000;
      else if (in_valid && in_ready && op == `CEU_MOP_ATOM && (conflict || same_word) && ctx == c)
        since[c] <= 0;
      else if (since[c] < 1000) since[c] <= since[c] + 1;
    end
  end
  always_comb for (int c = 0; c < `CEU_CONTEXTS; c++) atom_bank_recent[c] = since[c] < 64;

  covergroup cg_lsu_slm_order @(posedge clk iff rst_n);
    r4_access: coverpoint {
      op, conflict, same_word
    } iff (in_valid && in_ready) {
      bins load_bank_replay = {{`CEU_MOP_LD, 1'b1, 1'b0}, {`CEU_MOP_LD, 1'b1, 1'b1}};
      bins load_same_word_merge = {{`CEU_MOP_LD, 1'b0, 1'b1}, {`CEU_MOP_LD, 1'b1, 1'b1}};
      bins store_bank_replay = {{`CEU_MOP_ST, 1'b1, 1'b0}, {`CEU_MOP_ST, 1'b1, 1'b1}};
      bins atomic_same_word = {{`CEU_MOP_ATOM, 1'b0, 1'b1}, {`CEU_MOP_ATOM, 1'b1, 1'b1}};
      bins atomic_bank_replay = {{`CEU_MOP_ATOM, 1'b1, 1'b0}, {`CEU_MOP_ATOM, 1'b1, 1'b1}};
    }
    drain_slm_load_dropped: coverpoint issue && kill_now {bins seen = {1};}
    drain_slm_write_carried: coverpoint issue && cur_draining && cur_op != `CEU_MOP_LD {
      bins seen = {1};
    }
  endgroup

  cg_lsu_slm_order order_cg = new();

endmodule

bind ceu_lsu_l1 ceu_lsu_l1_cov u_l1_cov (
    .clk            (clk),
    .rst_n          (rst_n_reg),
    .look_valid_reg (look_valid_reg),
    .look_table_reg (look_table_reg),
    .look_is_load   (look_is_load),
    .look_is_store  (look_is_store),
    .look_is_atom   (look_is_atom),
    .look_draining  (look_draining),
    .look_full      (look_full),
    .look_half      (look_half),
    .race           (race),
    .line_waits     (line_waits),
    .wtab_open_this (wtab_open_this),
    .wtab_open_other(wtab_open_other),
    .array_other_hit(array_other_hit),
    .miss_alloc     (miss_alloc),
    .alloc_pair     (alloc_pair),
    .load_miss      (load_miss),
    .miss_match     (miss_match),
    .miss_out       (miss_out),
    .miss_free_valid(miss_free_valid),
    .write_sent     (write_sent),
    .store_send     (store_send),
    .atom_send      (atom_send),
    .load_drop      (load_drop),
    .fill_now       (fill_now),
    .fill_err       (fill_err),
    .rsp_fill       (rsp_fill),
    .rsp_err        (rsp_resp_reg[1]),
    .lead_out       (miss_lead_out),
    .lead_mark      (miss_lead_mark),
    .lead_marked    (lead_marked),
    .inval_now      (inval_now),
    .miss_ctx_busy  (miss_ctx_busy),
    .tag_with_look  (u_replay.tag_with_look),
    .tag_behind     (u_replay.tag_behind)
);

bind ceu_lsu_wtab ceu_lsu_wtab_cov #(
    .Writes(WRITES)
) u_wtab_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctx_state     (ctx_state),
    .cmd_valid     (cmd_valid),
    .cmd_op        (cmd_op),
    .cmd_first     (cmd_first),
    .cmd_blocked   (cmd_blocked),
    .open_this     (open_this),
    .excl_rsp_valid(excl_rsp_valid),
    .excl_rsp_resp (excl_rsp_resp),
    .wrsp_valid    (wrsp_valid),
    .wrsp_excl     (wrsp_excl),
    .wrsp_resp     (wrsp_resp),
    .retry_ok      (wrsp_retry_ok),
    .used_vec      (used_vec),
    .atom_reg      (atom_reg),
    .entry_ctx_flat(entry_ctx_flat)
);

bind ceu_lsu_slm ceu_lsu_slm_cov u_slm_cov (
    .clk         (clk),
    .rst_n       (rst_n_reg),
    .in_valid    (in_valid),
    .in_ready    (in_ready),
    .in_bus      (in_bus),
    .in_conflict (in_conflict),
    .in_same_bank(in_same_bank),
    .kill_now    (kill_now),
    .issue       (issue),
    .cur_op      (cur_op_reg),
    .cur_draining(draining_reg[cur_ctx_reg])
);
