// Message unit checker

`include "ceu_defs.vh"

module ceu_msg_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        take,
    input logic [      `CEU_ISS_W-1:0] stage_bus,
    input logic                        free_valid,
    input logic [     `CEU_SLOT_W-1:0] free_slot,
    input logic                        src_done_valid,
    input logic                        rf_wr_valid,
    input logic                        rf_wr_ready,
    input logic [                 1:0] rf_wr_bank,
    input logic [      `CEU_ROW_W-1:0] rf_wr_row,
    input logic [      `CEU_VEC_W-1:0] rf_wr_data,
    input logic [                15:0] rf_wr_mask,
    input logic                        rel_valid,
    input logic                        ret_valid,
    input logic [      `CEU_RET_W-1:0] ret_bus,
    input logic                        fault_valid,
    input logic                        m_sampler_req_tvalid,
    input logic                        m_sampler_req_tready,
    input logic [ `CEU_MSG_DATA_W-1:0] m_sampler_req_tdata,
    input logic                        m_sampler_req_tlast,
    input logic                        s_sampler_rsp_tvalid,
    input logic                        s_sampler_rsp_tready,
    input logic [ `CEU_MSG_DATA_W-1:0] s_sampler_rsp_tdata,
    input logic                        s_sampler_rsp_tlast,
    input logic                        m_rt_tvalid,
    input logic                        m_rt_tready,
    input logic [ `CEU_MSG_DATA_W-1:0] m_rt_tdata,
    input logic                        m_rt_tlast,
    input logic [                31:0] tag_valid,
    input logic                        sample_accept,
    input logic [                 4:0] alloc_tag,
    input logic                        smp_drop,
    input logic [                 4:0] smp_tag_reg,
    input logic                        rsp_done,
    input logic [                 4:0] look_tag,
    input logic                        look_valid,
    input logic                        look_orphan
);

  localparam int Warps = `CEU_WARPS;
  localparam int TagsPerSlot = 2;

  // Held streams keep their beat
  // Take rst_n as sampled at the clock, not through disable iff, because a
  // reset released by the edge that applies it would otherwise start an
  // attempt that the reset outputs then fail.
  a_req_stable :
  assert property (@(posedge clk) rst_n && m_sampler_req_tvalid && !m_sampler_req_tready |=>
      !rst_n || m_sampler_req_tvalid && $stable(m_sampler_req_tdata) &&
      $stable(m_sampler_req_tlast));
  a_rt_stable :
  assert property (@(posedge clk) rst_n && m_rt_tvalid && !m_rt_tready |=>
      !rst_n || m_rt_tvalid && $stable(m_rt_tdata) && $stable(m_rt_tlast));
  a_rsp_stable :
  assert property (@(posedge clk) rst_n && s_sampler_rsp_tvalid && !s_sampler_rsp_tready |=>
      !rst_n || s_sampler_rsp_tvalid && $stable(s_sampler_rsp_tdata) &&
      $stable(s_sampler_rsp_tlast));
  a_wr_stable :
  assert property (@(posedge clk) rst_n && rf_wr_valid && !rf_wr_ready |=>
      !rst_n || look_orphan || rf_wr_valid && $stable(rf_wr_bank) && $stable(rf_wr_row) &&
      $stable(rf_wr_data) && $stable(rf_wr_mask));

  // Nothing is taken or sent at the block's ports during reset, and the
  // register writes stop from the first edge of reset
  a_reset_in :
  assert property (@(posedge clk) !rst_n |-> !s_sampler_rsp_tready);

  a_reset_out :
  assert property (@(posedge clk) !rst_n |-> !m_sampler_req_tvalid && !m_rt_tvalid);

  a_reset_write :
  assert property (@(posedge clk) !rst_n |=> !rf_wr_valid);

  // Responses are taken from the first cycle after reset
  a_ready_after_reset :
  assert property (@(posedge clk) !rst_n ##1 rst_n |-> s_sampler_rsp_tready);

  // Tag table occupancy
  a_alloc_free_tag :
  assert property (@(posedge clk) rst_n && sample_accept |-> !tag_valid[alloc_tag]);
  a_drop_held_tag :
  assert property (@(posedge clk) rst_n && smp_drop |-> tag_valid[smp_tag_reg]);
  a_done_held_tag :
  assert property (@(posedge clk) rst_n && rsp_done |-> tag_valid[look_tag]);
  a_tag_of_slot :
  assert property (@(posedge clk) rst_n && sample_accept |->
      alloc_tag[4:1] == stage_bus[`CEU_ISS_SLOT]);

  // Register writes only for a live tag
  a_write_live_tag :
  assert property (@(posedge clk) rst_n && rf_wr_valid |-> look_valid && !look_orphan);

  // Sources are reported latched in the cycle after an instruction is taken
  a_src_done :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> src_done_valid == $past(take));

  // Release, fault and the final retirement of a SAMPLE are one event
  a_rel_retires :
  assert property (@(posedge clk) rst_n && rel_valid |->
      ret_valid && !ret_bus[`CEU_RET_PART] && ret_bus[`CEU_RET_OP] == `CEU_OP_SAMPLE);
  a_retire_releases :
  assert property (@(posedge clk) rst_n && ret_valid && !ret_bus[`CEU_RET_PART] &&
      ret_bus[`CEU_RET_OP] == `CEU_OP_SAMPLE |-> rel_valid);
  a_fault_retires :
  assert property (@(posedge clk) rst_n && fault_valid |->
      ret_valid && ret_bus[`CEU_RET_FAULT] && ret_bus[`CEU_RET_CODE] == `CEU_FAULT_MSG);

  // One retirement per accepted instruction, counted per slot
  // A freed slot starts again from zero, because the requests that its tags
  // lose never retire. An RTWRITE retires in the cycle after it is taken, so
  // it can count once beside the two SAMPLEs of its slot.
  int outstanding[Warps];
  int partial_writes[Warps];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < Warps; s++) begin
        outstanding[s] = 0;
        partial_writes[s] = 0;
      end
    end else begin
      if (free_valid) outstanding[free_slot] = 0;
      if (take) outstanding[stage_bus[`CEU_ISS_SLOT]]++;
      if (ret_valid) begin
        automatic int s = int'(ret_bus[`CEU_RET_SLOT]);
        if (ret_bus[`CEU_RET_PART]) begin
          partial_writes[s]++;
        end else begin
          outstanding[s]--;
        end
      end
    end
  end

  generate
    for (genvar s = 0; s < Warps; s++) begin : g_slot
      a_no_extra_retire :
      assert property (@(posedge clk) rst_n |-> outstanding[s] >= 0);
      a_bounded :
      assert property (@(posedge clk) rst_n |-> outstanding[s] <= TagsPerSlot + 1);
    end
  endgenerate

  // A retirement with a part pending is the SAMPLE's fourth write
  a_part_is_write :
  assert property (@(posedge clk) rst_n && ret_valid && ret_bus[`CEU_RET_PART] |->
      $past(rf_wr_valid && rf_wr_ready) && ret_bus[`CEU_RET_DST_WR]);

endmodule

bind ceu_msg ceu_msg_chk u_msg_chk (
    .clk                 (clk),
    .rst_n               (rst_n_reg),
    .take                (take),
    .stage_bus           (stage_bus_reg),
    .free_valid          (free_valid),
    .free_slot           (free_slot),
    .src_done_valid      (src_done_valid),
    .rf_wr_valid         (rf_wr_valid),
    .rf_wr_ready         (rf_wr_ready),
    .rf_wr_bank          (rf_wr_bank),
    .rf_wr_row           (rf_wr_row),
    .rf_wr_data          (rf_wr_data),
    .rf_wr_mask          (rf_wr_mask),
    .rel_valid           (rel_valid),
    .ret_valid           (ret_valid),
    .ret_bus             (ret_bus),
    .fault_valid         (fault_valid),
    .m_sampler_req_tvalid(m_sampler_req_tvalid),
    .m_sampler_req_tready(m_sampler_req_tready),
    .m_sampler_req_tdata (m_sampler_req_tdata),
    .m_sampler_req_tlast (m_sampler_req_tlast),
    .s_sampler_rsp_tvalid(s_sampler_rsp_tvalid),
    .s_sampler_rsp_tready(s_sampler_rsp_tready),
    .s_sampler_rsp_tdata (s_sampler_rsp_tdata),
    .s_sampler_rsp_tlast (s_sampler_rsp_tlast),
    .m_rt_tvalid         (m_rt_tvalid),
    .m_rt_tready         (m_rt_tready),
    .m_rt_tdata          (m_rt_tdata),
    .m_rt_tlast          (m_rt_tlast),
    .tag_valid           (tag_valid),
    .sample_accept       (sample_accept),
    .alloc_tag           (alloc_tag),
    .smp_drop            (smp_drop),
    .smp_tag_reg         (smp_tag_reg),
    .rsp_done            (rsp_done),
    .look_tag            (look_tag),
    .look_valid          (look_valid),
    .look_orphan         (look_orphan)
);
