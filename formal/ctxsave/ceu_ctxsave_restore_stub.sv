// Restore stream with free outputs

`include "ceu_defs.vh"

module ceu_ctxsave_restore #(
    parameter WARPS = `CEU_WARPS,
    parameter RING_LINES = 128
) (
    input wire clk,
    input wire rst_n,

    input wire [`CEU_CONTEXTS*`CEU_PST_W-1:0] ctx_pstate,

    // Header phase
    input  wire                       hdr_start,
    input  wire [     `CEU_CTX_W-1:0] hdr_ctx,
    // The image is line aligned, so the low six bits of the base are not read
    input  wire [`CEU_AXI_ADDR_W-1:0] hdr_base,
    input  wire [                4:0] hdr_quota_warps,
    input  wire [                8:0] hdr_quota_blocks,
    output wire                       hdr_done,

    // Records phase
    input  wire                  rec_start,
    input  wire [`CEU_CTX_W-1:0] rec_ctx,
    output wire                  rec_done,

    output wire [`CEU_CONTEXTS-1:0] resume_done,
    output wire [`CEU_CONTEXTS-1:0] busy,
    output wire                     fault_valid,
    output wire [  `CEU_FREP_W-1:0] fault_report,

    // Image reads
    output wire                       cs_rd_cmd_valid,
    input  wire                       cs_rd_cmd_ready,
    output wire [ `CEU_AXI_TAG_W-1:0] cs_rd_cmd_tag,
    output wire [`CEU_AXI_ADDR_W-1:0] cs_rd_cmd_addr,
    output wire                       cs_rd_cmd_pair,
    output wire [     `CEU_CTX_W-1:0] cs_rd_cmd_ctx,
    input  wire                       cs_rd_rsp_valid,
    input  wire [ `CEU_AXI_TAG_W-1:0] cs_rd_rsp_tag,
    input  wire                       cs_rd_rsp_half,
    input  wire [    `CEU_LINE_W-1:0] cs_rd_rsp_data,
    // Bit 1 alone tells an error response
    input  wire [                1:0] cs_rd_rsp_resp,

    // Dispatch
    output wire                   rs_resv_valid,
    input  wire                   rs_resv_ready,
    output wire [ `CEU_CTX_W-1:0] rs_resv_ctx,
    output wire [            4:0] rs_resv_warps,
    output wire [            8:0] rs_resv_blocks,
    output wire                   rs_place_valid,
    input  wire                   rs_place_ready,
    output wire [ `CEU_CTX_W-1:0] rs_place_ctx,
    output wire [`CEU_NBLK_W-1:0] rs_place_blocks,
    output wire                   rs_place_first,
    output wire [            4:0] rs_place_wg_warps,
    input  wire                   rs_slot_valid,
    input  wire [`CEU_SLOT_W-1:0] rs_slot,
    output wire                   rs_reg_valid,
    input  wire                   rs_reg_ready,
    output wire [`CEU_SLOT_W-1:0] rs_reg_slot,
    output wire [ `CEU_REG_W-1:0] rs_reg_index,
    output wire [`CEU_LINE_W-1:0] rs_reg_data,
    output wire                   rs_launch_valid,
    input  wire                   rs_launch_ready,
    output wire [`CEU_SLOT_W-1:0] rs_launch_slot,
    output wire [  `CEU_PC_W-1:0] rs_launch_pc,
    output wire [           15:0] rs_launch_mask,
    output wire [           15:0] rs_launch_tag,

    // SIMT control
    output wire                   st_ld_valid,
    input  wire                   st_ld_ready,
    output wire [`CEU_SLOT_W-1:0] st_ld_slot,
    output wire [           63:0] st_ld_preds,
    output wire [            4:0] st_ld_depth,
    output wire [           15:0] st_ld_loop,
    output wire [           15:0] st_ld_else,
    output wire [          255:0] st_ld_entry,
    output wire [          255:0] st_ld_other
);

  // Outputs are left undriven, so the proof takes them as free inputs

endmodule
