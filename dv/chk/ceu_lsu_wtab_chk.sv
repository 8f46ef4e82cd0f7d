// Write table checker

`include "ceu_defs.vh"

module ceu_lsu_wtab_chk #(
    parameter int Writes = `CEU_WTAB_ENTRIES,
    parameter int IndexW = $clog2(Writes)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [             `CEU_CTX_W-1:0] look_ctx,
    input logic [       `CEU_LINE_ADDR_W-1:0] look_line,
    input logic                               open_this,
    input logic                               free_valid,
    input logic                               accept_valid,
    input logic                               cmd_valid,
    input logic [                 IndexW-1:0] cmd_index,
    input logic [                        2:0] cmd_op,
    input logic                               cmd_first,
    input logic                               excl_rsp_valid,
    input logic [                        1:0] excl_rsp_seq,
    input logic                               calc_done_valid,
    input logic [                        1:0] calc_done_seq,
    input logic                               done_valid,
    input logic                               done_take,
    input logic                               wrsp_valid,
    input logic [         `CEU_AXI_TAG_W-1:0] wrsp_tag,
    input logic [                 Writes-1:0] entry_used,
    input logic [                 Writes-1:0] entry_started,
    input logic [Writes*`CEU_LINE_ADDR_W-1:0] entry_line_flat,
    input logic [      Writes*`CEU_CTX_W-1:0] entry_ctx_flat,
    input logic [                        3:0] state          [    Writes],
    input logic [                 Writes-1:0] atom,
    input logic [                 IndexW-1:0] seq_entry      [`CEU_XSEQS],
    input logic [             `CEU_XSEQS-1:0] seq_busy
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int LineW = `CEU_LINE_ADDR_W;
  localparam int CtxW = `CEU_CTX_W;

  localparam logic [3:0] S_RES = 4'd1;
  localparam logic [3:0] S_HELD = 4'd2;
  localparam logic [3:0] S_START = 4'd3;
  localparam logic [3:0] S_SENT = 4'd4;
  localparam logic [3:0] S_XRD = 4'd5;
  localparam logic [3:0] S_XCALC = 4'd6;
  localparam logic [3:0] S_XPASS = 4'd8;
  localparam logic [3:0] S_XWR = 4'd9;

  localparam logic [2:0] OP_SEND = 3'd1;
  localparam logic [2:0] OP_XBACK = 3'd3;
  localparam logic [2:0] OP_XSEND = 3'd4;

  a_accept_free :
  assert property (@(posedge clk) disable iff (in_reset) accept_valid |-> free_valid);

  // Decisions of the lookup stage: a request of the pipeline, under its own
  // key, and a first pass is sent only with no write open on its line
  a_cmd_in_pipe :
  assert property (@(posedge clk) disable iff (in_reset)
      cmd_valid |-> (cmd_first ? state[cmd_index] == S_RES :
                                 state[cmd_index] inside {S_START, S_XPASS}));

  a_cmd_key :
  assert property (@(posedge clk) disable iff (in_reset)
      cmd_valid |-> look_ctx == entry_ctx_flat[CtxW*cmd_index+:CtxW] &&
                    look_line == entry_line_flat[LineW*cmd_index+:LineW]);

  a_cmd_kind :
  assert property (@(posedge clk) disable iff (in_reset)
      cmd_valid |-> (cmd_op == OP_SEND ? !atom[cmd_index] :
                     cmd_op inside {OP_XSEND, OP_XBACK} ? atom[cmd_index] && !cmd_first : 1'b1));

  a_first_send_closed :
  assert property (@(posedge clk) disable iff (in_reset)
      cmd_valid && cmd_first && cmd_op == OP_SEND |-> !open_this);

  a_done_take_valid :
  assert property (@(posedge clk) disable iff (in_reset) done_take |-> done_valid);

  // Responses name a transaction that is outstanding
  wire wrsp_excl = wrsp_tag[`CEU_AXI_TAG_W-1];

  a_excl_rsp_outstanding :
  assert property (@(posedge clk) disable iff (in_reset)
      excl_rsp_valid |-> seq_busy[excl_rsp_seq] && state[seq_entry[excl_rsp_seq]] == S_XRD);

  a_calc_done_outstanding :
  assert property (@(posedge clk) disable iff (in_reset)
      calc_done_valid |-> seq_busy[calc_done_seq] && state[seq_entry[calc_done_seq]] == S_XCALC);

  a_wrsp_outstanding :
  assert property (@(posedge clk) disable iff (in_reset)
      wrsp_valid |-> (wrsp_excl ? seq_busy[wrsp_tag[1:0]] && state[seq_entry[wrsp_tag[1:0]]] == S_XWR :
                                  state[wrsp_tag[IndexW-1:0]] == S_SENT));

  // Stamp each write when it becomes open on its line
  logic [Writes-1:0] open;
  logic [Writes-1:0] open_reg;
  int unsigned stamp[Writes];
  int unsigned clock_count;

  always_comb begin
    for (int e = 0; e < Writes; e++) open[e] = state[e] == S_HELD || entry_started[e];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= '0;
      clock_count <= 0;
    end else begin
      open_reg <= open;
      clock_count <= clock_count + 1;
      for (int e = 0; e < Writes; e++) if (open[e] && !open_reg[e]) stamp[e] <= clock_count;
    end
  end

  // Only the oldest open write of a line runs (rule 5)
  logic out_of_order;

  always_comb begin
    out_of_order = 1'b0;
    for (int i = 0; i < Writes; i++) begin
      for (int j = 0; j < Writes; j++) begin
        if (i != j && open_reg[i] && open_reg[j] && entry_started[j] && stamp[i] < stamp[j] &&
            entry_ctx_flat[CtxW*i+:CtxW] == entry_ctx_flat[CtxW*j+:CtxW] &&
            entry_line_flat[LineW*i+:LineW] == entry_line_flat[LineW*j+:LineW])
          out_of_order = 1'b1;
      end
    end
  end

  a_oldest_write_runs :
  assert property (@(posedge clk) disable iff (in_reset) !out_of_order);

  c_held_behind :
  cover property (@(posedge clk) disable iff (in_reset) cmd_valid && cmd_first && open_this);

endmodule

bind ceu_lsu_wtab ceu_lsu_wtab_chk #(
    .Writes(WRITES)
) u_lsu_wtab_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .look_ctx       (look_ctx),
    .look_line      (look_line),
    .open_this      (open_this),
    .free_valid     (free_valid),
    .accept_valid   (accept_valid),
    .cmd_valid      (cmd_valid),
    .cmd_index      (cmd_index),
    .cmd_op         (cmd_op),
    .cmd_first      (cmd_first),
    .excl_rsp_valid (excl_rsp_valid),
    .excl_rsp_seq   (excl_rsp_seq),
    .calc_done_valid(calc_done_valid),
    .calc_done_seq  (calc_done_seq),
    .done_valid     (done_valid),
    .done_take      (done_take),
    .wrsp_valid     (wrsp_valid),
    .wrsp_tag       (wrsp_tag),
    .entry_used     (entry_used),
    .entry_started  (entry_started),
    .entry_line_flat(entry_line_flat),
    .entry_ctx_flat (entry_ctx_flat),
    .state          (state_view),
    .atom           (atom_reg),
    .seq_entry      (seq_entry_reg),
    .seq_busy       (seq_busy_reg)
);
