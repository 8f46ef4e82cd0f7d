// Write table ordering proof harness

`include "ceu_defs.vh"

module ceu_lsu_wtab_formal (
    input logic                        clk,
    input logic [ `CEU_CONTEXTS*2-1:0] ctx_state,
    input logic [                 7:0] cfg_retry_limit,
    input logic                        accept_valid,
    input logic                        accept_atom,
    input logic [      `CEU_CTX_W-1:0] accept_ctx,
    input logic [`CEU_LINE_ADDR_W-1:0] accept_line,
    input logic [     `CEU_ITAB_W-1:0] accept_itab,
    input logic [   `CEU_CHANNELS-1:0] accept_mask,
    input logic                        tag_read_valid,
    input logic [                 4:0] tag_read_index,
    input logic                        cmd_valid,
    input logic [                 4:0] cmd_index,
    input logic [                 2:0] cmd_op,
    input logic                        cmd_first,
    input logic                        cmd_blocked,
    input logic                        cmd_hit,
    input logic [                 1:0] cmd_way,
    input logic                        wr_space,
    input logic                        excl_rd_busy,
    input logic                        excl_rsp_valid,
    input logic [                 1:0] excl_rsp_seq,
    input logic [                 1:0] excl_rsp_resp,
    input logic                        calc_idle,
    input logic                        calc_done_valid,
    input logic [                 1:0] calc_done_seq,
    input logic                        wrsp_valid,
    input logic [  `CEU_AXI_TAG_W-1:0] wrsp_tag,
    input logic [                 1:0] wrsp_resp,
    input logic                        update_take,
    input logic                        install_valid,
    input logic [                 6:0] install_set,
    input logic [                 1:0] install_way,
    input logic                        fill_valid,
    input logic [      `CEU_CTX_W-1:0] fill_ctx,
    input logic [`CEU_LINE_ADDR_W-1:0] fill_line,
    input logic                        done_take
);

  localparam int Writes = 32;
  localparam int Seqs = `CEU_XSEQS;
  localparam int CtxW = `CEU_CTX_W;
  localparam int LineW = `CEU_LINE_ADDR_W;

  localparam logic [3:0] S_RES = 4'd1;
  localparam logic [3:0] S_HELD = 4'd2;
  localparam logic [3:0] S_START = 4'd3;
  localparam logic [3:0] S_SENT = 4'd4;
  localparam logic [3:0] S_XRD = 4'd5;
  localparam logic [3:0] S_XCALC = 4'd6;
  localparam logic [3:0] S_XWAIT = 4'd7;
  localparam logic [3:0] S_XPASS = 4'd8;
  localparam logic [3:0] S_XWR = 4'd9;
  localparam logic [3:0] S_XUPD = 4'd10;
  localparam logic [3:0] S_DONE = 4'd11;

  localparam logic [2:0] OP_HOLD = 3'd0;
  localparam logic [2:0] OP_SEND = 3'd1;
  localparam logic [2:0] OP_XBACK = 3'd3;
  localparam logic [2:0] OP_XSEND = 3'd4;

  logic                     started = 1'b0;
  logic                     rst_n;
  logic                     free_valid;
  logic [              4:0] free_index;
  logic [              0:0] read_payload;
  logic [         CtxW-1:0] look_ctx;
  logic [        LineW-1:0] look_line;
  logic                     open_this;
  logic                     open_other;
  logic [              1:0] cmd_seq;
  logic                     start_valid;
  logic [              4:0] start_index;
  logic                     start_atom;
  logic [         CtxW-1:0] start_ctx;
  logic [        LineW-1:0] start_line;
  logic [  `CEU_ITAB_W-1:0] start_itab;
  logic [`CEU_CHANNELS-1:0] start_mask;
  logic                     excl_rd_valid;
  logic [         CtxW-1:0] excl_rd_ctx;
  logic [        LineW-1:0] excl_rd_line;
  logic [              1:0] excl_rd_seq;
  logic                     calc_load_valid;
  logic [              1:0] calc_load_seq;
  logic [`CEU_CHANNELS-1:0] calc_load_mask;
  logic                     update_valid;
  logic [              6:0] update_set;
  logic [              1:0] update_way;
  logic [              1:0] update_seq;
  logic [         CtxW-1:0] update_ctx;
  logic                     done_valid;
  logic [  `CEU_ITAB_W-1:0] done_itab;
  logic [`CEU_CHANNELS-1:0] done_mask;
  logic                     done_err;
  logic [ `CEU_FAULT_W-1:0] done_code;
  logic [        LineW-1:0] done_line;
  logic                     done_atom;
  logic [              1:0] done_seq;
  logic [         CtxW-1:0] done_ctx;
  logic [             31:0] entry_used;
  logic [             31:0] entry_started;
  logic [     32*LineW-1:0] entry_line_flat;
  logic [             63:0] entry_ctx_flat;
  logic [`CEU_CONTEXTS-1:0] ctx_busy;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // The payload is one bit wide, since the order does not depend on it
  ceu_lsu_wtab #(
      .PAY_W(1)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_state      (ctx_state),
      .cfg_retry_limit(cfg_retry_limit),
      .free_valid     (free_valid),
      .free_index     (free_index),
      .accept_valid   (accept_valid),
      .accept_atom    (accept_atom),
      .accept_ctx     (accept_ctx),
      .accept_line    (accept_line),
      .accept_itab    (accept_itab),
      .accept_mask    (accept_mask),
      .accept_payload (1'b0),
      .tag_read_valid (tag_read_valid),
      .tag_read_index (tag_read_index),
      .read_payload   (read_payload),
      .look_ctx       (look_ctx),
      .look_line      (look_line),
      .open_this      (open_this),
      .open_other     (open_other),
      .cmd_valid      (cmd_valid),
      .cmd_index      (cmd_index),
      .cmd_op         (cmd_op),
      .cmd_first      (cmd_first),
      .cmd_blocked    (cmd_blocked),
      .cmd_hit        (cmd_hit),
      .cmd_way        (cmd_way),
      .cmd_seq        (cmd_seq),
      .wr_space       (wr_space),
      .start_valid    (start_valid),
      .start_index    (start_index),
      .start_atom     (start_atom),
      .start_ctx      (start_ctx),
      .start_line     (start_line),
      .start_itab     (start_itab),
      .start_mask     (start_mask),
      .excl_rd_busy   (excl_rd_busy),
      .excl_rd_valid  (excl_rd_valid),
      .excl_rd_ctx    (excl_rd_ctx),
      .excl_rd_line   (excl_rd_line),
      .excl_rd_seq    (excl_rd_seq),
      .excl_rsp_valid (excl_rsp_valid),
      .excl_rsp_seq   (excl_rsp_seq),
      .excl_rsp_resp  (excl_rsp_resp),
      .calc_idle      (calc_idle),
      .calc_load_valid(calc_load_valid),
      .calc_load_seq  (calc_load_seq),
      .calc_load_mask (calc_load_mask),
      .calc_done_valid(calc_done_valid),
      .calc_done_seq  (calc_done_seq),
      .wrsp_valid     (wrsp_valid),
      .wrsp_tag       (wrsp_tag),
      .wrsp_resp      (wrsp_resp),
      .update_valid   (update_valid),
      .update_set     (update_set),
      .update_way     (update_way),
      .update_seq     (update_seq),
      .update_ctx     (update_ctx),
      .update_take    (update_take),
      .install_valid  (install_valid),
      .install_set    (install_set),
      .install_way    (install_way),
      .fill_valid     (fill_valid),
      .fill_ctx       (fill_ctx),
      .fill_line      (fill_line),
      .done_valid     (done_valid),
      .done_itab      (done_itab),
      .done_mask      (done_mask),
      .done_err       (done_err),
      .done_code      (done_code),
      .done_line      (done_line),
      .done_atom      (done_atom),
      .done_seq       (done_seq),
      .done_ctx       (done_ctx),
      .done_take      (done_take),
      .entry_used     (entry_used),
      .entry_started  (entry_started),
      .entry_line_flat(entry_line_flat),
      .entry_ctx_flat (entry_ctx_flat),
      .ctx_busy       (ctx_busy)
  );

  // Requests in the L1 pipeline, and the key each was accepted with
  logic [Writes-1:0] in_pipe;
  logic [Writes-1:0] first_pass;
  logic [Writes-1:0] atom_of;
  logic [CtxW-1:0] key_ctx[Writes];
  logic [LineW-1:0] key_line[Writes];

  // Transactions outstanding on the memory side
  logic [Writes-1:0] store_out;
  logic [Writes-1:0] store_sent;
  logic [Seqs-1:0] xrd_out;
  logic [Seqs-1:0] xwr_out;
  logic [Seqs-1:0] calc_out;

  // The lookup stage carries the key of the request it decides
  assign look_ctx  = key_ctx[cmd_index];
  assign look_line = key_line[cmd_index];

  wire wrsp_excl = wrsp_tag[`CEU_AXI_TAG_W-1];
  wire [1:0] wrsp_seq = wrsp_tag[1:0];
  wire [4:0] wrsp_index = wrsp_tag[4:0];

  // Environment of the L1: accept into a free entry, decide only a request in
  // the pipeline, send a first pass only when no write is open on its line,
  // and answer only what is outstanding
  always_comb begin
    assume (!accept_valid || free_valid);
    assume (!cmd_valid || (in_pipe[cmd_index] && cmd_first == first_pass[cmd_index]));
    assume (!cmd_valid || cmd_op inside {OP_HOLD, OP_SEND, OP_XBACK, OP_XSEND});
    assume (!(cmd_valid && cmd_first && cmd_op == OP_SEND) || !open_this);
    assume (!(cmd_valid && cmd_op == OP_SEND) || !atom_of[cmd_index]);
    assume (!(cmd_valid && (cmd_op == OP_XSEND || cmd_op == OP_XBACK)) ||
            (atom_of[cmd_index] && !first_pass[cmd_index]));
    assume (!(accept_valid && cmd_valid && cmd_index == free_index));
    assume (!done_take || done_valid);
    assume (!excl_rsp_valid || xrd_out[excl_rsp_seq]);
    assume (!calc_done_valid || calc_out[calc_done_seq]);
    assume (!wrsp_valid || (wrsp_excl ? (wrsp_tag[6:2] == '0 && xwr_out[wrsp_seq]) :
                                        (wrsp_tag[6:5] == '0 && store_out[wrsp_index])));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_pipe <= '0;
      first_pass <= '0;
      store_out <= '0;
      store_sent <= '0;
      xrd_out <= '0;
      xwr_out <= '0;
      calc_out <= '0;
    end else begin
      if (cmd_valid) in_pipe[cmd_index] <= 1'b0;
      if (accept_valid) begin
        in_pipe[free_index] <= 1'b1;
        first_pass[free_index] <= 1'b1;
        atom_of[free_index] <= accept_atom;
        key_ctx[free_index] <= accept_ctx;
        key_line[free_index] <= accept_line;
      end
      if (start_valid) begin
        in_pipe[start_index] <= 1'b1;
        first_pass[start_index] <= 1'b0;
      end
      if (cmd_valid && cmd_op == OP_SEND) store_out[cmd_index] <= 1'b1;
      if (cmd_valid && cmd_op == OP_SEND) store_sent[cmd_index] <= 1'b1;
      if (accept_valid) store_sent[free_index] <= 1'b0;
      if (wrsp_valid && !wrsp_excl) store_out[wrsp_index] <= 1'b0;
      if (cmd_valid && cmd_op == OP_XSEND) xwr_out[cmd_seq] <= 1'b1;
      if (wrsp_valid && wrsp_excl) xwr_out[wrsp_seq] <= 1'b0;
      if (excl_rd_valid) xrd_out[excl_rd_seq] <= 1'b1;
      if (excl_rsp_valid) xrd_out[excl_rsp_seq] <= 1'b0;
      if (calc_load_valid) calc_out[calc_load_seq] <= 1'b1;
      if (calc_done_valid) calc_out[calc_done_seq] <= 1'b0;
    end
  end

  // Entry states
  logic [3:0] state[Writes];
  logic [Writes-1:0] open;
  logic [Writes-1:0] running;

  always_comb begin
    for (int e = 0; e < Writes; e++) begin
      state[e] = dut.state_view[e];
      open[e] = state[e] >= S_HELD && state[e] <= S_XUPD;
      running[e] = state[e] >= S_START && state[e] <= S_XUPD;
    end
  end

  // Two entries, chosen freely and then fixed, are compared
  logic [4:0] one;
  logic [4:0] two;
  always_ff @(posedge clk) begin
    one <= one;
    two <= two;
  end
  always_comb assume (one != two);

  // Order in which the two became open
  logic was_open_one;
  logic was_open_two;
  logic one_first_reg;
  logic two_first_reg;

  wire  same_key = dut.ctx_reg[one] == dut.ctx_reg[two] && dut.line_reg[one] == dut.line_reg[two];
  wire  one_first = open[one] && open[two] && (one_first_reg || (was_open_one && !was_open_two));
  wire  two_first = open[one] && open[two] && (two_first_reg || (was_open_two && !was_open_one));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      was_open_one  <= 1'b0;
      was_open_two  <= 1'b0;
      one_first_reg <= 1'b0;
      two_first_reg <= 1'b0;
    end else begin
      was_open_one  <= open[one];
      was_open_two  <= open[two];
      one_first_reg <= one_first;
      two_first_reg <= two_first;
    end
  end

  // Properties: one write running per line, and only the oldest open one
  always_comb begin
    if (rst_n) begin
      assert (!(running[one] && running[two] && same_key));
      assert (!(one_first && same_key && running[two]));
      assert (!(two_first && same_key && running[one]));
    end
  end

  // Whatever the context states do, a store ends only once it has been
  // sent, and an atomic only once its exclusive read has started
  always_comb begin
    if (rst_n) begin
      for (int e = 0; e < Writes; e++) begin
        assert (!(state[e] == S_DONE && !dut.atom_reg[e]) || store_sent[e]);
        assert (!(state[e] == S_DONE && dut.atom_reg[e]) || dut.has_seq_reg[e]);
        assert (!(state[e] == S_SENT && !dut.atom_reg[e]) || store_sent[e]);
        assert (!(entry_used[e] && !dut.atom_reg[e] &&
                  (state[e] == S_RES || state[e] == S_HELD || state[e] == S_START)) || !store_sent[e]);
      end
    end
  end

  // Invariants that make the properties inductive
  always_comb begin
    if (rst_n) begin
      assert (!(open[one] && open[two]) || (one_first != two_first));
      assert (!(one_first && same_key) || (dut.after_reg[two][one] && state[two] == S_HELD));
      assert (!(two_first && same_key) || (dut.after_reg[one][two] && state[one] == S_HELD));
      assert (!entry_used[one] || (key_ctx[one] == dut.ctx_reg[one] && key_line[one] == dut.line_reg[one]));
      assert (!entry_used[two] || (key_ctx[two] == dut.ctx_reg[two] && key_line[two] == dut.line_reg[two]));
      for (int e = 0; e < Writes; e++) begin
        assert (!in_pipe[e] || (first_pass[e] ? state[e] == S_RES : (state[e] == S_START || state[e] == S_XPASS)));
        assert (!store_out[e] || state[e] == S_SENT);
        assert (!dut.wrsp_entry_reg[e] || (dut.atom_reg[e] ?
                (state[e] == S_XWR && dut.has_seq_reg[e] && !xwr_out[dut.seq_reg[e]]) :
                (state[e] == S_SENT && !store_out[e])));
        assert (!dut.has_seq_reg[e] || (dut.seq_busy_reg[dut.seq_reg[e]] && dut.seq_entry_reg[dut.seq_reg[e]] == 5'(e)));
        assert (!dut.has_seq_reg[e] || entry_used[e]);
        assert (!entry_used[e] || atom_of[e] == dut.atom_reg[e]);
        assert (!(state[e] >= S_XRD && state[e] <= S_XUPD && state[e] != S_START) || dut.has_seq_reg[e]);
        assert (!(state[e] >= S_XRD && state[e] <= S_XUPD) || dut.atom_reg[e]);
        assert (!(state[e] == S_START || state[e] == S_SENT) || !dut.atom_reg[e]);
      end
      assert ((dut.wrsp_entry_reg & (dut.wrsp_entry_reg - 1)) == 0);
      assert (!dut.reserve_valid_reg || dut.state_reg[dut.reserve_index_reg] == 4'd0);
      assert (!dut.free_valid_reg || !entry_used[dut.free_index_reg]);
      assert (!dut.free_valid_reg || dut.free_onehot_reg == (Writes'(1) << dut.free_index_reg));
      assert ((dut.cmd_here_reg & (dut.cmd_here_reg - 1)) == 0);
      assert (dut.cmd_open_reg == (dut.cmd_state_reg >= S_HELD && dut.cmd_state_reg <= S_XUPD));
      assert (dut.cmd_started_reg == (dut.cmd_state_reg >= S_START && dut.cmd_state_reg <= S_XUPD));
      assert (dut.cmd_held_reg == (dut.cmd_state_reg == S_HELD));
      assert (dut.cmd_xwait_reg == (dut.cmd_state_reg == S_XWAIT));
      assert (dut.cmd_here_reg == '0 || dut.cmd_state_reg == S_HELD ||
              dut.cmd_state_reg == S_SENT || dut.cmd_state_reg == S_XWAIT ||
              dut.cmd_state_reg == S_XWR);
      assert (dut.cmd_here_reg == '0 || dut.cmd_sets_blocked_reg == (dut.cmd_state_reg == S_HELD ||
              dut.cmd_state_reg == S_XWAIT));
      assert (dut.cmd_here_reg == '0 || dut.cmd_sets_way_reg == (dut.cmd_state_reg == S_XWR));
      for (int e = 0; e < Writes; e++) begin
        assert (!dut.cmd_here_reg[e] || ((dut.state_reg[e] == S_RES || dut.state_reg[e] == S_START ||
                                          dut.state_reg[e] == S_XPASS) &&
                                         !(dut.reserve_valid_reg && dut.reserve_index_reg == 5'(e))));
        assert (!dut.spare_reg[e] || (!entry_used[e] &&
                                      !(dut.free_valid_reg && dut.free_index_reg == 5'(e))));
      end
      assert (!dut.calc_go_reg || (state[dut.calc_go_index_reg] == S_XCALC &&
                                   dut.calc_reg[dut.calc_go_index_reg] &&
                                   dut.has_seq_reg[dut.calc_go_index_reg] &&
                                   dut.seq_reg[dut.calc_go_index_reg] == dut.calc_go_seq_reg &&
                                   !calc_out[dut.calc_go_seq_reg]));
      for (int s = 0; s < Seqs; s++) begin
        assert (!dut.seq_busy_reg[s] || (dut.has_seq_reg[dut.seq_entry_reg[s]] && dut.seq_reg[dut.seq_entry_reg[s]] == 2'(s)));
        assert (!xrd_out[s] || (dut.seq_busy_reg[s] && state[dut.seq_entry_reg[s]] == S_XRD));
        assert (!xwr_out[s] || (dut.seq_busy_reg[s] && state[dut.seq_entry_reg[s]] == S_XWR));
        assert (!calc_out[s] || (dut.seq_busy_reg[s] && state[dut.seq_entry_reg[s]] == S_XCALC &&
                                 dut.calc_reg[dut.seq_entry_reg[s]]));
      end
    end
  end

endmodule
