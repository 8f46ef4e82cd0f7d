// Write table miter for mutant M44

`include "ceu_defs.vh"

module ceu_lsu_wtab_miter #(
    parameter PAY_W = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [    `CEU_CONTEXTS*2-1:0] ctx_state,
    input logic [                    7:0] cfg_retry_limit,
    input logic                           accept_valid,
    input logic                           accept_atom,
    input logic [         `CEU_CTX_W-1:0] accept_ctx,
    input logic [   `CEU_LINE_ADDR_W-1:0] accept_line,
    input logic [        `CEU_ITAB_W-1:0] accept_itab,
    input logic [      `CEU_CHANNELS-1:0] accept_mask,
    input logic [              PAY_W-1:0] accept_payload,
    input logic                           tag_read_valid,
    input logic [                    4:0] tag_read_index,
    input logic [         `CEU_CTX_W-1:0] look_ctx,
    input logic [   `CEU_LINE_ADDR_W-1:0] look_line,
    input logic                           cmd_valid,
    input logic [                    4:0] cmd_index,
    input logic [                    2:0] cmd_op,
    input logic                           cmd_first,
    input logic                           cmd_blocked,
    input logic                           cmd_hit,
    input logic [                    1:0] cmd_way,
    input logic                           wr_space,
    input logic                           excl_rd_busy,
    input logic                           excl_rsp_valid,
    input logic [                    1:0] excl_rsp_seq,
    input logic [                    1:0] excl_rsp_resp,
    input logic                           calc_idle,
    input logic                           calc_done_valid,
    input logic [                    1:0] calc_done_seq,
    input logic                           wrsp_valid,
    input logic [     `CEU_AXI_TAG_W-1:0] wrsp_tag,
    input logic [                    1:0] wrsp_resp,
    input logic                           update_take,
    input logic                           install_valid,
    input logic [                    6:0] install_set,
    input logic [                    1:0] install_way,
    input logic                           fill_valid,
    input logic [         `CEU_CTX_W-1:0] fill_ctx,
    input logic [   `CEU_LINE_ADDR_W-1:0] fill_line,
    input logic                           done_take
);

  localparam int Writes = 32;
  localparam int Seqs = `CEU_XSEQS;
  localparam int OutW = PAY_W + 1160;
  localparam logic [3:0] StateFree = 4'd0;

  logic [OutW-1:0] gold_out;
  logic [OutW-1:0] gate_out;

  // Both tables take the same inputs
  ceu_lsu_wtab #(
      .PAY_W(PAY_W)
  ) gold (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_state(ctx_state),
      .cfg_retry_limit(cfg_retry_limit),
      .free_valid(gold_out[0]),
      .free_index(gold_out[5:1]),
      .accept_valid(accept_valid),
      .accept_atom(accept_atom),
      .accept_ctx(accept_ctx),
      .accept_line(accept_line),
      .accept_itab(accept_itab),
      .accept_mask(accept_mask),
      .accept_payload(accept_payload),
      .tag_read_valid(tag_read_valid),
      .tag_read_index(tag_read_index),
      .read_payload(gold_out[6+:PAY_W]),
      .look_ctx(look_ctx),
      .look_line(look_line),
      .open_this(gold_out[PAY_W+6]),
      .open_other(gold_out[PAY_W+7]),
      .cmd_valid(cmd_valid),
      .cmd_index(cmd_index),
      .cmd_op(cmd_op),
      .cmd_first(cmd_first),
      .cmd_blocked(cmd_blocked),
      .cmd_hit(cmd_hit),
      .cmd_way(cmd_way),
      .cmd_seq(gold_out[PAY_W+8+:2]),
      .wr_space(wr_space),
      .start_valid(gold_out[PAY_W+10]),
      .start_index(gold_out[PAY_W+11+:5]),
      .start_atom(gold_out[PAY_W+16]),
      .start_ctx(gold_out[PAY_W+17+:2]),
      .start_line(gold_out[PAY_W+19+:26]),
      .start_itab(gold_out[PAY_W+45+:7]),
      .start_mask(gold_out[PAY_W+52+:16]),
      .excl_rd_busy(excl_rd_busy),
      .excl_rd_valid(gold_out[PAY_W+68]),
      .excl_rd_ctx(gold_out[PAY_W+69+:2]),
      .excl_rd_line(gold_out[PAY_W+71+:26]),
      .excl_rd_seq(gold_out[PAY_W+97+:2]),
      .excl_rsp_valid(excl_rsp_valid),
      .excl_rsp_seq(excl_rsp_seq),
      .excl_rsp_resp(excl_rsp_resp),
      .calc_idle(calc_idle),
      .calc_load_valid(gold_out[PAY_W+99]),
      .calc_load_seq(gold_out[PAY_W+100+:2]),
      .calc_load_mask(gold_out[PAY_W+102+:16]),
      .calc_done_valid(calc_done_valid),
      .calc_done_seq(calc_done_seq),
      .wrsp_valid(wrsp_valid),
      .wrsp_tag(wrsp_tag),
      .wrsp_resp(wrsp_resp),
      .update_valid(gold_out[PAY_W+118]),
      .update_set(gold_out[PAY_W+119+:7]),
      .update_way(gold_out[PAY_W+126+:2]),
      .update_seq(gold_out[PAY_W+128+:2]),
      .update_ctx(gold_out[PAY_W+130+:2]),
      .update_take(update_take),
      .install_valid(install_valid),
      .install_set(install_set),
      .install_way(install_way),
      .fill_valid(fill_valid),
      .fill_ctx(fill_ctx),
      .fill_line(fill_line),
      .done_valid(gold_out[PAY_W+132]),
      .done_itab(gold_out[PAY_W+133+:7]),
      .done_mask(gold_out[PAY_W+140+:16]),
      .done_err(gold_out[PAY_W+156]),
      .done_code(gold_out[PAY_W+157+:8]),
      .done_line(gold_out[PAY_W+165+:26]),
      .done_atom(gold_out[PAY_W+191]),
      .done_seq(gold_out[PAY_W+192+:2]),
      .done_ctx(gold_out[PAY_W+194+:2]),
      .done_take(done_take),
      .entry_used(gold_out[PAY_W+196+:32]),
      .entry_started(gold_out[PAY_W+228+:32]),
      .entry_line_flat(gold_out[PAY_W+260+:832]),
      .entry_ctx_flat(gold_out[PAY_W+1092+:64]),
      .ctx_busy(gold_out[PAY_W+1156+:4])
  );

  mut_lsu_wtab #(
      .PAY_W(PAY_W)
  ) gate (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_state(ctx_state),
      .cfg_retry_limit(cfg_retry_limit),
      .free_valid(gate_out[0]),
      .free_index(gate_out[5:1]),
      .accept_valid(accept_valid),
      .accept_atom(accept_atom),
      .accept_ctx(accept_ctx),
      .accept_line(accept_line),
      .accept_itab(accept_itab),
      .accept_mask(accept_mask),
      .accept_payload(accept_payload),
      .tag_read_valid(tag_read_valid),
      .tag_read_index(tag_read_index),
      .read_payload(gate_out[6+:PAY_W]),
      .look_ctx(look_ctx),
      .look_line(look_line),
      .open_this(gate_out[PAY_W+6]),
      .open_other(gate_out[PAY_W+7]),
      .cmd_valid(cmd_valid),
      .cmd_index(cmd_index),
      .cmd_op(cmd_op),
      .cmd_first(cmd_first),
      .cmd_blocked(cmd_blocked),
      .cmd_hit(cmd_hit),
      .cmd_way(cmd_way),
      .cmd_seq(gate_out[PAY_W+8+:2]),
      .wr_space(wr_space),
      .start_valid(gate_out[PAY_W+10]),
      .start_index(gate_out[PAY_W+11+:5]),
      .start_atom(gate_out[PAY_W+16]),
      .start_ctx(gate_out[PAY_W+17+:2]),
      .start_line(gate_out[PAY_W+19+:26]),
      .start_itab(gate_out[PAY_W+45+:7]),
      .start_mask(gate_out[PAY_W+52+:16]),
      .excl_rd_busy(excl_rd_busy),
      .excl_rd_valid(gate_out[PAY_W+68]),
      .excl_rd_ctx(gate_out[PAY_W+69+:2]),
      .excl_rd_line(gate_out[PAY_W+71+:26]),
      .excl_rd_seq(gate_out[PAY_W+97+:2]),
      .excl_rsp_valid(excl_rsp_valid),
      .excl_rsp_seq(excl_rsp_seq),
      .excl_rsp_resp(excl_rsp_resp),
      .calc_idle(calc_idle),
      .calc_load_valid(gate_out[PAY_W+99]),
      .calc_load_seq(gate_out[PAY_W+100+:2]),
      .calc_load_mask(gate_out[PAY_W+102+:16]),
      .calc_done_valid(calc_done_valid),
      .calc_done_seq(calc_done_seq),
      .wrsp_valid(wrsp_valid),
      .wrsp_tag(wrsp_tag),
      .wrsp_resp(wrsp_resp),
      .update_valid(gate_out[PAY_W+118]),
      .update_set(gate_out[PAY_W+119+:7]),
      .update_way(gate_out[PAY_W+126+:2]),
      .update_seq(gate_out[PAY_W+128+:2]),
      .update_ctx(gate_out[PAY_W+130+:2]),
      .update_take(update_take),
      .install_valid(install_valid),
      .install_set(install_set),
      .install_way(install_way),
      .fill_valid(fill_valid),
      .fill_ctx(fill_ctx),
      .fill_line(fill_line),
      .done_valid(gate_out[PAY_W+132]),
      .done_itab(gate_out[PAY_W+133+:7]),
      .done_mask(gate_out[PAY_W+140+:16]),
      .done_err(gate_out[PAY_W+156]),
      .done_code(gate_out[PAY_W+157+:8]),
      .done_line(gate_out[PAY_W+165+:26]),
      .done_atom(gate_out[PAY_W+191]),
      .done_seq(gate_out[PAY_W+192+:2]),
      .done_ctx(gate_out[PAY_W+194+:2]),
      .done_take(done_take),
      .entry_used(gate_out[PAY_W+196+:32]),
      .entry_started(gate_out[PAY_W+228+:32]),
      .entry_line_flat(gate_out[PAY_W+260+:832]),
      .entry_ctx_flat(gate_out[PAY_W+1092+:64]),
      .ctx_busy(gate_out[PAY_W+1156+:4])
  );

  // Start with two cycles of reset. The payload RAMs, which have no reset,
  // start with the same contents in both tables, and no write is accepted in
  // reset.
  logic [1:0] boot = 2'd0;
  wire started = (boot == 2'd2);
  always_ff @(posedge clk) if (!started) boot <= boot + 2'd1;
  always_comb begin
    if (!started) assume (!rst_n);
    if (!rst_n) assume (!accept_valid);
  end

  // Track entries reserved and sequences started since reset
  logic [Writes-1:0] accepted_reg;
  logic [  Seqs-1:0] issued_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_reg <= '0;
      issued_reg   <= '0;
    end else begin
      if (accept_valid) accepted_reg[gold.free_index] <= 1'b1;
      if (gold.excl_rd_valid) issued_reg[gold.excl_rd_seq] <= 1'b1;
    end
  end

  // Rules of the write table's inputs. A write response or an exclusive read
  // response names a transaction that the data master has outstanding, because
  // it drops a response for an ID with nothing outstanding. The L1 pipeline
  // names only entries it reserved, the atomic unit answers only a sequence
  // it was loaded for, a completion piece is taken only when offered, and a
  // request is accepted only while an entry is free.
  always_comb begin
    if (rst_n && started) begin
      if (accept_valid) assume (gold.free_valid);
      if (cmd_valid) assume (accepted_reg[cmd_index]);
      if (wrsp_valid && !wrsp_tag[`CEU_AXI_TAG_W-1]) assume (accepted_reg[wrsp_tag[4:0]]);
      if (wrsp_valid && wrsp_tag[`CEU_AXI_TAG_W-1]) assume (issued_reg[wrsp_tag[1:0]]);
      if (excl_rsp_valid) assume (issued_reg[excl_rsp_seq]);
      if (calc_done_valid) assume (issued_reg[calc_done_seq]);
      if (done_take) assume (gold.done_valid);
    end
  end

  // Equivalence at the ports
  always_comb begin
    if (rst_n && started) begin
      assert (gold_out == gate_out);
    end
  end

  // Strengthening for induction: every state but has_seq_reg is equal, and
  // has_seq_reg can differ only in entries never reserved, which stay free. The
  // two tables power up in the same state, which is assumed in the first
  // cycle.
`define SAME(name) \
  if (boot == 2'd0) assume (gold.name == gate.name); \
  else assert (gold.name == gate.name);

  genvar entry;
  for (entry = 0; entry < Writes; entry++) begin : g_entry
    always_comb begin
      `SAME(state_reg[entry])
      `SAME(ctx_reg[entry])
      `SAME(line_reg[entry])
      `SAME(itab_reg[entry])
      `SAME(mask_reg[entry])
      `SAME(after_reg[entry])
      `SAME(seq_reg[entry])
      `SAME(way_reg[entry])
      `SAME(tries_reg[entry])
      `SAME(code_reg[entry])
      `SAME(u_payload.g_flops.mem[entry])
      `SAME(atom_reg[entry])
      `SAME(blocked_reg[entry])
      `SAME(hit_reg[entry])
      `SAME(err_reg[entry])
      `SAME(calc_reg[entry])
      if (boot == 2'd0) begin
        assume (gold.has_seq_reg[entry] == gate.has_seq_reg[entry]);
      end else if (accepted_reg[entry]) begin
        assert (gold.has_seq_reg[entry] == gate.has_seq_reg[entry]);
        if (gold.has_seq_reg[entry]) assert (issued_reg[gold.seq_reg[entry]]);
      end else begin
        assert (!gold.has_seq_reg[entry]);
        assert (gold.state_reg[entry] == StateFree);
        assert (gold.seq_reg[entry] == 2'd0);
      end
    end
  end

  genvar seq;
  for (seq = 0; seq < Seqs; seq++) begin : g_seq
    always_comb begin
      `SAME(seq_entry_reg[seq])
      `SAME(seq_busy_reg[seq])
      if (boot != 2'd0) begin
        if (issued_reg[seq]) assert (accepted_reg[gold.seq_entry_reg[seq]]);
        if (gold.seq_busy_reg[seq]) assert (issued_reg[seq]);
      end
    end
  end

  always_comb begin
    `SAME(calc_go_reg)
    `SAME(calc_go_seq_reg)
    `SAME(calc_go_index_reg)
    `SAME(update_pick_reg)
    `SAME(install_match_reg)
    `SAME(free_valid_reg)
    `SAME(payload_write_reg)
    `SAME(free_index_reg)
    `SAME(reserve_valid_reg)
    `SAME(reserve_index_reg)
    `SAME(update_set_reg)
    `SAME(update_way_reg)
    `SAME(update_seq_reg)
    `SAME(update_ctx_reg)
    `SAME(install_valid_reg)
    `SAME(install_set_reg)
    `SAME(install_way_reg)
    `SAME(u_payload.g_flops.rd_data_reg)
    `SAME(drain_reg)
    `SAME(wrsp_entry_reg)
    `SAME(wrsp_resp_reg)
    `SAME(wrsp_retry_ok_reg)
    `SAME(free_onehot_reg)
    `SAME(spare_reg)
    `SAME(cmd_here_reg)
    `SAME(cmd_sets_blocked_reg)
    `SAME(cmd_sets_way_reg)
    `SAME(cmd_state_reg)
    `SAME(cmd_open_reg)
    `SAME(cmd_started_reg)
    `SAME(cmd_held_reg)
    `SAME(cmd_xwait_reg)
    `SAME(cmd_blocked_reg)
    `SAME(cmd_hit_reg)
    `SAME(cmd_way_reg)
    if (boot != 2'd0) assert ((gold.wrsp_entry_reg & ~accepted_reg) == '0);
    if (boot != 2'd0 && !accepted_reg[0]) assert (accepted_reg == '0);
    if (boot != 2'd0 && accepted_reg == '0) assert (gold.free_valid_reg && gold.free_index_reg == 5'd0);
    if (boot != 2'd0 && gold.reserve_valid_reg) assert (accepted_reg[gold.reserve_index_reg]);
    if (boot != 2'd0 && gold.free_valid_reg) begin
      assert (gold.free_onehot_reg == (Writes'(1) << gold.free_index_reg));
    end
  end

endmodule
