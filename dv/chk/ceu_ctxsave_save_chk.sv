// Save stream checker

`include "ceu_defs.vh"

module ceu_ctxsave_save_chk #(
    parameter int Tags = 128,
    parameter int TagIndexW = 7,
    parameter int DataDepth = 8,
    parameter int LineW = 12,
    parameter int InflightW = 8,
    // Cycles a register read may wait for its grant. The bank schedule
    // serves the save port ahead of every collector, so only writes hold it.
    parameter int SvWaitBound = 32,
    // Cycles of a halt, not counting those in which an image write waits
    // for its response, whose latency is the memory's and not the engine's
    parameter int HaltBound = 1024,
    // Cycles from a start to the job's end. The image and the memory
    // latency set the real figure, so this catches only a job that hangs.
    parameter int JobBound = 1048576,
    // Cycles a running job may go without a write taken, or its end
    parameter int GapBound = 65536,
    parameter int Warps = `CEU_WARPS
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         start,
    input logic                         stop,
    input logic                         job_end,
    input logic                         job_ok,
    input logic [`CEU_SAVE_BYTES_W-1:0] job_bytes,
    input logic                         active,
    input logic                         halt,
    input logic [  `CEU_AXI_ADDR_W-1:0] base,
    input logic                         fault_valid,
    input logic                         rsp_error,

    input logic [            Warps-1:0] start_live,
    input logic [Warps*`CEU_NBLK_W-1:0] warp_blocks,
    input logic [          Warps*4-1:0] warp_wg,

    input logic                   st_rd_valid,
    input logic                   st_rd_ready,
    input logic [`CEU_SLOT_W-1:0] st_rd_slot,
    input logic                   st_rd_done,
    input logic                   st_wait,
    input logic                   state_capture,
    input logic [      LineW-1:0] state_line,

    input logic                           sv_rd_req,
    input logic [                    1:0] sv_rd_bank,
    input logic [         `CEU_ROW_W-1:0] sv_rd_row,
    input logic                           sv_rd_gnt,
    input logic                           land_valid,
    input logic [              LineW-1:0] land_line,
    input logic                           data_full,
    input logic [$clog2(DataDepth+1)-1:0] reserved,

    input logic       walk_done,
    input logic [4:0] record_count,
    input logic [8:0] block_total,

    input logic                 issue,
    input logic [    LineW-1:0] issue_line,
    input logic                 pick_a,
    input logic                 pick_b,
    input logic                 pick_data,
    input logic                 pick_header,
    input logic [TagIndexW-1:0] next_tag,
    input logic [     Tags-1:0] tag_busy,
    input logic [InflightW-1:0] inflight,
    input logic                 answered,

    input logic                       cs_wr_cmd_valid,
    input logic                       cs_wr_cmd_ready,
    input logic [ `CEU_AXI_TAG_W-1:0] cs_wr_cmd_tag,
    input logic [`CEU_AXI_ADDR_W-1:0] cs_wr_cmd_addr,
    input logic [    `CEU_LINE_W-1:0] cs_wr_cmd_data,
    input logic [     `CEU_CTX_W-1:0] cs_wr_cmd_ctx,
    input logic                       cs_wr_rsp_valid,
    input logic [ `CEU_AXI_TAG_W-1:0] cs_wr_rsp_tag
);

  localparam int Lines = 1 << LineW;

  // Check only once a reset has been seen, because the block can start
  // from any state before its first reset
  logic rst_n_prev;
  logic reset_seen = 1'b0;
  wire  in_reset = !rst_n || !rst_n_prev || !reset_seen;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  always @(posedge clk) rst_n_prev <= rst_n;

  // ---------------------------------------------------------------------
  // Tracking
  // ---------------------------------------------------------------------

  // Per line of the job, whether its data is complete and whether it was written
  logic [Lines-1:0] landed;
  logic [Lines-1:0] written;
  logic [31:0] written_count;
  logic [7:0] faults;
  logic [31:0] halt_wait;
  logic [31:0] sv_wait;

  wire [`CEU_AXI_ADDR_W-1:0] wr_offset = cs_wr_cmd_addr - base;
  wire [LineW-1:0] wr_line = wr_offset[LineW+5:6];
  wire wr_take = cs_wr_cmd_valid && cs_wr_cmd_ready;
  wire [`CEU_AXI_TAG_W+`CEU_AXI_ADDR_W+`CEU_LINE_W+`CEU_CTX_W-1:0] wr_cmd_word = {
    cs_wr_cmd_tag, cs_wr_cmd_addr, cs_wr_cmd_data, cs_wr_cmd_ctx
  };
  wire [`CEU_ROW_W+1:0] sv_rd_word = {sv_rd_bank, sv_rd_row};
  wire [31:0] image_lines = 32'd1 + 32'd2 * record_count + 32'd8 * block_total;

  always @(posedge clk) begin
    if (in_reset || start) begin
      landed <= '0;
      written <= '0;
      written_count <= '0;
      faults <= '0;
    end else begin
      if (land_valid) landed[land_line] <= 1'b1;
      if (state_capture) begin
        landed[state_line] <= 1'b1;
        landed[state_line+1'b1] <= 1'b1;
      end
      if (wr_take) begin
        written[wr_line] <= 1'b1;
        written_count <= written_count + 1'b1;
      end
      if (fault_valid) faults <= faults + 1'b1;
    end
  end

  // Count the cycles of a halt and of a register read's wait
  always @(posedge clk) begin
    if (in_reset || !active || !halt) halt_wait <= '0;
    else if (inflight == '0) halt_wait <= halt_wait + 1'b1;
    if (in_reset || !sv_rd_req || sv_rd_gnt) sv_wait <= '0;
    else sv_wait <= sv_wait + 1'b1;
  end

  // ---------------------------------------------------------------------
  // Proof form
  // ---------------------------------------------------------------------

  // The properties that the formal proofs take, as immediate assertions of
  // one expression each; the simulator checks them too
  always @(posedge clk) begin
    if (!in_reset) begin
      // Each line once, and only after its data has landed
      if (wr_take) assert (!written[wr_line]);
      if (issue && !pick_header) assert (landed[issue_line]);
      if (issue && pick_header) assert (walk_done && issue_line == '0);
      // A successful job wrote the whole image
      if (job_ok) assert (written_count == image_lines && (written >> image_lines) == '0);
      if (job_ok) assert (!halt && faults == '0);
      // A halted job issues nothing and ends once answered
      if (halt || stop) assert (!issue);
      if (active && halt && answered && !start) assert (job_end);
      if (job_end) assert (answered && !cs_wr_cmd_valid && inflight == '0);
      // Queues never overflow
      if (land_valid) assert (!data_full);
      assert (reserved <= DataDepth);
      if (issue) assert (!tag_busy[next_tag]);
    end
  end

`ifndef FORMAL
  // ---------------------------------------------------------------------
  // Handshakes held stable
  // ---------------------------------------------------------------------

  a_wr_cmd_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      cs_wr_cmd_valid && !cs_wr_cmd_ready |=> cs_wr_cmd_valid && $stable(
      wr_cmd_word
  ));

  a_st_rd_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      st_rd_valid && !st_rd_ready |=> st_rd_valid && $stable(
      st_rd_slot
  ));

  a_sv_rd_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      sv_rd_req && !sv_rd_gnt |=> sv_rd_req && $stable(
      sv_rd_word
  ));

  a_wr_cmd_aligned :
  assert property (@(posedge clk) disable iff (in_reset)
      cs_wr_cmd_valid |-> cs_wr_cmd_addr[5:0] == 6'd0);

  // ---------------------------------------------------------------------
  // Neighbours
  // ---------------------------------------------------------------------

  // SIMT control answers a read only after taking it
  a_st_done_taken :
  assert property (@(posedge clk) disable iff (in_reset) st_rd_done |-> st_wait);

  // Write responses carry a tag in flight
  a_wr_rsp_tag :
  assert property (@(posedge clk) disable iff (in_reset)
      cs_wr_rsp_valid |-> cs_wr_rsp_tag < Tags && tag_busy[cs_wr_rsp_tag[TagIndexW-1:0]]);

  a_sv_wait_bound :
  assert property (@(posedge clk) disable iff (in_reset) sv_wait < SvWaitBound);

  // ---------------------------------------------------------------------
  // Queues and tags
  // ---------------------------------------------------------------------

  a_data_room :
  assert property (@(posedge clk) disable iff (in_reset) land_valid |-> !data_full);

  a_reserved_range :
  assert property (@(posedge clk) disable iff (in_reset) reserved <= DataDepth);

  a_tag_free :
  assert property (@(posedge clk) disable iff (in_reset) issue |-> !tag_busy[next_tag]);

  a_inflight_count :
  assert property (@(posedge clk) disable iff (in_reset) inflight == $countones(tag_busy));

  a_one_source :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(
      {pick_a, pick_b, pick_data, pick_header}
  ));

  // ---------------------------------------------------------------------
  // Lines of the image
  // ---------------------------------------------------------------------

  a_line_offset :
  assert property (@(posedge clk) disable iff (in_reset) wr_take |-> wr_offset < (32'd64 * Lines));

  a_line_once :
  assert property (@(posedge clk) disable iff (in_reset) wr_take |-> !written[wr_line]);

  a_line_complete :
  assert property (@(posedge clk) disable iff (in_reset)
      issue && !pick_header |-> landed[issue_line]);

  a_header_last :
  assert property (@(posedge clk) disable iff (in_reset)
      issue && pick_header |-> walk_done && issue_line == '0);

  a_ok_complete :
  assert property (@(posedge clk) disable iff (in_reset)
      job_ok |-> written_count == image_lines && job_bytes == 64 * image_lines && faults == 0);

  a_ok_all_lines :
  assert property (@(posedge clk) disable iff (in_reset) job_ok |-> (written >> image_lines) == '0);

  a_end_answered :
  assert property (@(posedge clk) disable iff (in_reset)
      job_end |-> answered && !cs_wr_cmd_valid && inflight == '0 && !sv_rd_req && !st_rd_valid);

  // ---------------------------------------------------------------------
  // Halt
  // ---------------------------------------------------------------------

  a_halt_no_issue :
  assert property (@(posedge clk) disable iff (in_reset) (halt || stop) |-> !issue);

  a_halt_no_new_read :
  assert property (@(posedge clk) disable iff (in_reset)
      active && halt && !st_rd_valid |=> !st_rd_valid);

  a_halt_no_new_sv :
  assert property (@(posedge clk) disable iff (in_reset)
      active && halt && !sv_rd_req |=> !sv_rd_req);

  a_halt_end :
  assert property (@(posedge clk) disable iff (in_reset)
      active && halt && answered && !start |-> job_end);

  a_halt_bound :
  assert property (@(posedge clk) disable iff (in_reset) halt_wait < HaltBound);

  a_fault_once :
  assert property (@(posedge clk) disable iff (in_reset) fault_valid |-> faults == 0);

  a_ok_not_halted :
  assert property (@(posedge clk) disable iff (in_reset) job_ok |-> !halt);

  // ---------------------------------------------------------------------
  // Job
  // ---------------------------------------------------------------------

  // The engine starts one job at a time, on a line-aligned base
  a_start_idle :
  assert property (@(posedge clk) disable iff (in_reset) start |-> !active);

  a_base_aligned :
  assert property (@(posedge clk) disable iff (in_reset) active |-> base[5:0] == 6'd0);

  // The job's warps keep their blocks and workgroups while it runs
  logic [Warps-1:0] job_live;

  always @(posedge clk) if (start) job_live <= start_live;

  for (genvar w = 0; w < Warps; w++) begin : g_table
    a_table_stable :
    assert property (@(posedge clk) disable iff (in_reset)
        active && !start && job_live[w] |-> $stable(
        warp_blocks[`CEU_NBLK_W*w+:`CEU_NBLK_W]
    ) && $stable(
        warp_wg[4*w+:4]
    ));
  end

  // A job that was never told to stop and saw no write error ends well,
  // and every job ends within the bound
  logic halted_seen;
  logic [31:0] job_wait;

  always @(posedge clk) begin
    if (in_reset || start) begin
      halted_seen <= 1'b0;
      job_wait <= '0;
    end else if (active) begin
      if (stop || rsp_error) halted_seen <= 1'b1;
      job_wait <= job_wait + 1'b1;
    end
  end

  a_end_ok :
  assert property (@(posedge clk) disable iff (in_reset)
      job_end && !halted_seen && !stop && !rsp_error |-> job_ok);

  a_job_bound :
  assert property (@(posedge clk) disable iff (in_reset) job_wait < JobBound);

  logic [31:0] gap_wait;

  always @(posedge clk) begin
    if (in_reset || start || wr_take) gap_wait <= '0;
    else if (active && !job_end && !halted_seen && !stop && !rsp_error) gap_wait <= gap_wait + 1'b1;
  end

  a_line_gap :
  assert property (@(posedge clk) disable iff (in_reset) gap_wait < GapBound);

  // ---------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------

  c_halt_in_flight :
  cover property (@(posedge clk) disable iff (in_reset) active && halt && inflight > 8);

  c_tag_wait :
  cover property (@(posedge clk) disable iff (in_reset)
      active && !halt && pick_data && tag_busy[next_tag]);

  c_data_full :
  cover property (@(posedge clk) disable iff (in_reset) active && reserved == DataDepth);
`endif

endmodule

bind ceu_ctxsave_save ceu_ctxsave_save_chk #(
    .Tags     (TAGS),
    .TagIndexW(TAG_INDEX_W),
    .DataDepth(DATA_DEPTH),
    .LineW    (LINE_W),
    .InflightW(INFLIGHT_W),
    .Warps    (WARPS)
) u_ctxsave_save_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (start),
    .stop           (stop),
    .job_end        (job_end),
    .job_ok         (job_ok),
    .job_bytes      (job_bytes),
    .active         (active_reg),
    .halt           (halt_reg),
    .base           (base_reg),
    .fault_valid    (fault_valid),
    .rsp_error      (rsp_error),
    .start_live     (start_live),
    .warp_blocks    (warp_blocks),
    .warp_wg        (warp_wg),
    .st_rd_valid    (st_rd_valid),
    .st_rd_ready    (st_rd_ready),
    .st_rd_slot     (st_rd_slot),
    .st_rd_done     (st_rd_done),
    .st_wait        (st_wait_reg),
    .state_capture  (state_capture),
    .state_line     (state_line_reg),
    .sv_rd_req      (sv_rd_req),
    .sv_rd_bank     (sv_rd_bank),
    .sv_rd_row      (sv_rd_row),
    .sv_rd_gnt      (sv_rd_gnt),
    .land_valid     (land_valid_reg),
    .land_line      (land_line_reg),
    .data_full      (data_full),
    .reserved       (reserved_reg),
    .walk_done      (walk_done),
    .record_count   (record_count_reg),
    .block_total    (block_total_reg),
    .issue          (issue),
    .issue_line     (issue_line),
    .pick_a         (pick_a),
    .pick_b         (pick_b),
    .pick_data      (pick_data),
    .pick_header    (pick_header),
    .next_tag       (next_tag_reg),
    .tag_busy       (tag_busy_reg),
    .inflight       (inflight_reg),
    .answered       (answered),
    .cs_wr_cmd_valid(cs_wr_cmd_valid),
    .cs_wr_cmd_ready(cs_wr_cmd_ready),
    .cs_wr_cmd_tag  (cs_wr_cmd_tag),
    .cs_wr_cmd_addr (cs_wr_cmd_addr),
    .cs_wr_cmd_data (cs_wr_cmd_data),
    .cs_wr_cmd_ctx  (cs_wr_cmd_ctx),
    .cs_wr_rsp_valid(cs_wr_rsp_valid),
    .cs_wr_rsp_tag  (cs_wr_rsp_tag)
);
