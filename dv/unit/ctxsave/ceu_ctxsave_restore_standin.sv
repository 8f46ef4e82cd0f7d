// Restore stream stand-in for the engine test

`include "ceu_defs.vh"

// Answers the header and records jobs of the engine after a delay that the
// testbench sets, ends a job early when its context leaves RESUMING, and can
// report one restore fault. It drives none of the restore data paths.
module ceu_ctxsave_restore (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [`CEU_CONTEXTS*`CEU_PST_W-1:0] ctx_pstate,
    input  logic                                hdr_start,
    input  logic [                         1:0] hdr_ctx,
    input  logic [                        31:0] hdr_base,
    input  logic [                         4:0] hdr_quota_warps,
    input  logic [                         8:0] hdr_quota_blocks,
    output logic                                hdr_done,
    input  logic                                rec_start,
    input  logic [                         1:0] rec_ctx,
    output logic                                rec_done,
    output logic [                         3:0] resume_done,
    output logic [                         3:0] busy,
    output logic                                fault_valid,
    output logic [             `CEU_FREP_W-1:0] fault_report,
    output logic                                cs_rd_cmd_valid,
    input  logic                                cs_rd_cmd_ready,
    output logic [                         7:0] cs_rd_cmd_tag,
    output logic [                        31:0] cs_rd_cmd_addr,
    output logic                                cs_rd_cmd_pair,
    output logic [                         1:0] cs_rd_cmd_ctx,
    input  logic                                cs_rd_rsp_valid,
    input  logic [                         7:0] cs_rd_rsp_tag,
    input  logic                                cs_rd_rsp_half,
    input  logic [                       511:0] cs_rd_rsp_data,
    input  logic [                         1:0] cs_rd_rsp_resp,
    output logic                                rs_resv_valid,
    input  logic                                rs_resv_ready,
    output logic [                         1:0] rs_resv_ctx,
    output logic [                         4:0] rs_resv_warps,
    output logic [                         8:0] rs_resv_blocks,
    output logic                                rs_place_valid,
    input  logic                                rs_place_ready,
    output logic [                         1:0] rs_place_ctx,
    output logic [                         5:0] rs_place_blocks,
    output logic                                rs_place_first,
    output logic [                         4:0] rs_place_wg_warps,
    input  logic                                rs_slot_valid,
    input  logic [                         3:0] rs_slot,
    output logic                                rs_reg_valid,
    input  logic                                rs_reg_ready,
    output logic [                         3:0] rs_reg_slot,
    output logic [                         7:0] rs_reg_index,
    output logic [                       511:0] rs_reg_data,
    output logic                                rs_launch_valid,
    input  logic                                rs_launch_ready,
    output logic [                         3:0] rs_launch_slot,
    output logic [                        31:0] rs_launch_pc,
    output logic [                        15:0] rs_launch_mask,
    output logic [                        15:0] rs_launch_tag,
    output logic                                st_ld_valid,
    input  logic                                st_ld_ready,
    output logic [                         3:0] st_ld_slot,
    output logic [                        63:0] st_ld_preds,
    output logic [                         4:0] st_ld_depth,
    output logic [                        15:0] st_ld_loop,
    output logic [                        15:0] st_ld_else,
    output logic [                       255:0] st_ld_entry,
    output logic [                       255:0] st_ld_other
);

  // Set by the testbench
  int header_cycles = 20;
  int records_cycles = 200;
  bit fault_next_header = 0;

  // Seen by the testbench
  int header_starts[$];
  int records_starts[$];

  bit header_active;
  bit records_active;
  int count;
  int job_ctx;
  bit fault_job;

  wire resuming = ctx_pstate[`CEU_PST_W*job_ctx+:`CEU_PST_W] == `CEU_PST_RESUMING;

  always @(posedge clk) begin
    hdr_done <= 1'b0;
    rec_done <= 1'b0;
    resume_done <= '0;
    fault_valid <= 1'b0;
    if (!rst_n) begin
      header_starts.delete();
      records_starts.delete();
      header_active <= 0;
      records_active <= 0;
      busy <= '0;
    end else if (hdr_start) begin
      header_starts.push_back(hdr_ctx);
      header_active <= 1;
      job_ctx <= hdr_ctx;
      count <= header_cycles;
      fault_job <= fault_next_header;
      fault_next_header <= 0;
      busy <= 4'b1 << hdr_ctx;
    end else if (rec_start) begin
      records_starts.push_back(rec_ctx);
      records_active <= 1;
      job_ctx <= rec_ctx;
      count <= records_cycles;
      fault_job <= 0;
      busy <= 4'b1 << rec_ctx;
    end else if (header_active || records_active) begin
      if (count > 0 && resuming) begin
        count <= count - 1;
      end else begin
        // A fault ends the header without a reservation
        if (header_active && fault_job && resuming) begin
          fault_valid <= 1'b1;
          fault_report <= '0;
          fault_report[`CEU_FREP_CODE] <= `CEU_FAULT_RESTORE;
          fault_report[`CEU_FREP_CTX] <= job_ctx[1:0];
          fault_report[`CEU_FREP_ADDR] <= 32'h00BA_D000;
        end
        hdr_done <= header_active;
        rec_done <= records_active;
        if (records_active && resuming) resume_done <= 4'b1 << job_ctx;
        header_active <= 0;
        records_active <= 0;
        busy <= '0;
      end
    end
  end

  // State that the engine's checker reads from the real stream. The stand-in
  // sends no request, so nothing of it waits for memory or is withdrawn.
  wire outstanding_reg = 1'b0;
  wire stop_reg = !(header_active || records_active) || !resuming;
  wire abort_reg = (header_active || records_active) && !resuming;

  assign cs_rd_cmd_valid = 1'b0;
  assign cs_rd_cmd_tag = '0;
  assign cs_rd_cmd_addr = '0;
  assign cs_rd_cmd_pair = 1'b0;
  assign cs_rd_cmd_ctx = '0;
  assign rs_resv_valid = 1'b0;
  assign rs_resv_ctx = '0;
  assign rs_resv_warps = '0;
  assign rs_resv_blocks = '0;
  assign rs_place_valid = 1'b0;
  assign rs_place_ctx = '0;
  assign rs_place_blocks = '0;
  assign rs_place_first = 1'b0;
  assign rs_place_wg_warps = '0;
  assign rs_reg_valid = 1'b0;
  assign rs_reg_slot = '0;
  assign rs_reg_index = '0;
  assign rs_reg_data = '0;
  assign rs_launch_valid = 1'b0;
  assign rs_launch_slot = '0;
  assign rs_launch_pc = '0;
  assign rs_launch_mask = '0;
  assign rs_launch_tag = '0;
  assign st_ld_valid = 1'b0;
  assign st_ld_slot = '0;
  assign st_ld_preds = '0;
  assign st_ld_depth = '0;
  assign st_ld_loop = '0;
  assign st_ld_else = '0;
  assign st_ld_entry = '0;
  assign st_ld_other = '0;

endmodule
