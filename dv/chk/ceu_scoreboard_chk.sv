// Scoreboard checker, one per warp

`include "ceu_defs.vh"

module ceu_scoreboard_chk (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              launch,
    input logic                              granted_issue,
    input logic                              granted_ctrl,
    input logic                              allocate,
    input logic [          `CEU_SB_ID_W-1:0] free_pick,
    input logic [       `CEU_SB_ENTRIES-1:0] valid_reg,
    input logic [             `CEU_RELS-1:0] rel_hit,
    input logic [`CEU_RELS*`CEU_SB_ID_W-1:0] rel_id,
    input logic                              src_done,
    input logic                              ctrl_done,
    input logic                              collecting_reg,
    input logic                              ctrl_wait_reg,
    input logic                              mem_inc,
    input logic                              mem_dec,
    input logic [                       7:0] mem_count_reg,
    input logic                              quad_dst,
    input logic [   `CEU_SB_ENTRIES*2-1:0] span_reg,
    input logic                              live,
    input logic                              ready,
    input logic                              stop,
    input logic                              ctrl_hold,
    input logic                              on_ctrl,
    input logic                              idle,
    input logic                              quiet
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int IdW = `CEU_SB_ID_W;

  // No allocation into a full warp or over a pending entry
  a_alloc_free :
  assert property (@(posedge clk) disable iff (in_reset)
      allocate |-> !(&valid_reg) && !valid_reg[free_pick]);

  // Release only allocated entries, each once
  generate
    for (genvar k = 0; k < `CEU_RELS; k++) begin : g_rel
      a_release_allocated :
      assert property (@(posedge clk) disable iff (!rst_n || launch)
          rel_hit[k] |-> valid_reg[rel_id[k*IdW+:IdW]]);
      for (genvar j = k + 1; j < `CEU_RELS; j++) begin : g_pair
        a_release_once :
        assert property (@(posedge clk) disable iff (in_reset)
            !(rel_hit[k] && rel_hit[j] && rel_id[k*IdW+:IdW] == rel_id[j*IdW+:IdW]));
      end
    end
  endgenerate

  // A grant follows a ready cycle, and never lands twice in a row
  a_grant_after_ready :
  assert property (@(posedge clk) disable iff (in_reset) granted_issue || granted_ctrl |-> $past(
      ready
  ));

  a_no_regrant :
  assert property (@(posedge clk) disable iff (in_reset)
      granted_issue || granted_ctrl |=> !granted_issue && !granted_ctrl);

  // Ready ends in the cycle after a grant
  a_ready_after_grant :
  assert property (@(posedge clk) disable iff (in_reset) granted_issue || granted_ctrl |=> !ready);

  // A warp whose context is off or reports a fault is not requested next
  a_ready_live :
  assert property (@(posedge clk) disable iff (in_reset) !live |=> !ready);

  // A stopped context is requested in the first cycle of the stop at most,
  // so its last grant comes in the second cycle
  a_ready_stop :
  assert property (@(posedge clk) disable iff (in_reset) stop |=> !ready);

  a_grant_stop :
  assert property (@(posedge clk) disable iff (in_reset)
      granted_issue || granted_ctrl |-> !$past(stop, 2));

  a_ready_hold :
  assert property (@(posedge clk) disable iff (in_reset) ctrl_hold && on_ctrl |=> !ready);

  // Quiet leaves out only the control instruction
  a_quiet_drained :
  assert property (@(posedge clk) disable iff (in_reset)
      quiet |-> !(|valid_reg) && !collecting_reg && mem_count_reg == 8'd0 && !ready);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (in_reset) idle |-> quiet);

  c_quiet_in_control :
  cover property (@(posedge clk) disable iff (in_reset) quiet && ctrl_wait_reg);

  a_one_port :
  assert property (@(posedge clk) disable iff (in_reset) !(granted_issue && granted_ctrl));

  // Completions match what is outstanding
  a_src_done_collecting :
  assert property (@(posedge clk) disable iff (in_reset) src_done |-> collecting_reg);

  a_ctrl_done_waiting :
  assert property (@(posedge clk) disable iff (in_reset) ctrl_done |-> ctrl_wait_reg);

  a_ctrl_one_in_flight :
  assert property (@(posedge clk) disable iff (in_reset) granted_ctrl |-> !ctrl_wait_reg);

  // A SAMPLE entry covers four registers
  a_quad_entry :
  assert property (@(posedge clk) disable iff (!rst_n || launch)
      allocate && quad_dst |=> span_reg[$past(free_pick)*2+:2] == 2'd3);

  // Memory counter stays in range
  a_mem_no_underflow :
  assert property (@(posedge clk) disable iff (in_reset)
      mem_dec && !mem_inc |-> mem_count_reg != 8'd0);

  a_mem_no_overflow :
  assert property (@(posedge clk) disable iff (in_reset)
      mem_inc && !mem_dec |-> mem_count_reg != 8'hFF);

endmodule

bind ceu_scoreboard_warp ceu_scoreboard_chk u_scoreboard_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .launch        (launch),
    .granted_issue (granted_issue),
    .granted_ctrl  (granted_ctrl),
    .allocate      (allocate),
    .free_pick     (free_pick),
    .valid_reg     (valid_reg),
    .rel_hit       (rel_hit),
    .rel_id        (rel_id),
    .src_done      (src_done),
    .ctrl_done     (ctrl_done),
    .collecting_reg(collecting_reg),
    .ctrl_wait_reg (ctrl_wait_reg),
    .mem_inc       (mem_inc),
    .mem_dec       (mem_dec),
    .mem_count_reg (mem_count_reg),
    .quad_dst      (quad_dst),
    .span_reg      (span_reg),
    .live          (live),
    .ready         (ready),
    .stop          (stop),
    .ctrl_hold     (ctrl_hold),
    .on_ctrl       (on_ctrl),
    .idle          (idle),
    .quiet         (quiet)
);
