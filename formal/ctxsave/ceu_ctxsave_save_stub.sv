// Save stream with free outputs

`include "ceu_defs.vh"

module ceu_ctxsave_save #(
    parameter WARPS        = `CEU_WARPS,
    parameter TAGS         = 128,
    parameter TAG_INDEX_W  = 7,
    parameter DATA_DEPTH   = 8,
    parameter DATA_PTR_W   = 3,
    parameter DATA_COUNT_W = 4,
    parameter LINE_W       = 12
) (
    input wire clk,
    input wire rst_n,

    // Job control
    input  wire                         start,
    input  wire [       `CEU_CTX_W-1:0] start_ctx,
    input  wire [  `CEU_AXI_ADDR_W-1:0] start_base,
    input  wire                         stop,
    output wire                         job_end,
    output wire                         job_ok,
    output wire [`CEU_SAVE_BYTES_W-1:0] job_bytes,
    output wire                         busy,

    // Fault report
    output wire                   fault_valid,
    output wire [`CEU_FREP_W-1:0] fault_report,

    // Warp table
    input wire [                              WARPS-1:0] warp_valid,
    input wire [                   WARPS*`CEU_CTX_W-1:0] warp_ctx,
    input wire [                  WARPS*`CEU_NBLK_W-1:0] warp_blocks,
    input wire [WARPS*`CEU_MAP_ENTRIES*`CEU_BLOCK_W-1:0] warp_map,
    input wire [                           WARPS*16-1:0] warp_tag,
    input wire [                            WARPS*4-1:0] warp_wg,
    input wire [                              WARPS-1:0] head_valid,
    input wire [                    WARPS*`CEU_PC_W-1:0] head_pc,
    input wire [                    WARPS*`CEU_PC_W-1:0] warp_pc,

    // SIMT control read port
    output wire                     st_rd_valid,
    input  wire                     st_rd_ready,
    output wire [  `CEU_SLOT_W-1:0] st_rd_slot,
    input  wire                     st_rd_done,
    input  wire [`CEU_CHANNELS-1:0] st_active,
    input  wire [             63:0] st_preds,
    input  wire [              4:0] st_depth,
    input  wire [             15:0] st_loop,
    input  wire [             15:0] st_else,
    input  wire [            255:0] st_entry,
    input  wire [            255:0] st_other,
    input  wire                     st_bar,
    input  wire [    `CEU_PC_W-1:0] st_bar_pc,

    // Register save reads
    output wire                             sv_rd_req,
    output wire [                      1:0] sv_rd_bank,
    output wire [           `CEU_ROW_W-1:0] sv_rd_row,
    input  wire                             sv_rd_gnt,
    input  wire [`CEU_BANKS*`CEU_VEC_W-1:0] rf_rd_data,

    // Image writes
    output wire                       cs_wr_cmd_valid,
    input  wire                       cs_wr_cmd_ready,
    output wire [ `CEU_AXI_TAG_W-1:0] cs_wr_cmd_tag,
    output wire [`CEU_AXI_ADDR_W-1:0] cs_wr_cmd_addr,
    output wire [    `CEU_LINE_W-1:0] cs_wr_cmd_data,
    output wire [     `CEU_CTX_W-1:0] cs_wr_cmd_ctx,
    input  wire                       cs_wr_rsp_valid,
    // Tags above the table and the EXOKAY bit are never seen
    input  wire [ `CEU_AXI_TAG_W-1:0] cs_wr_rsp_tag,
    input  wire [                1:0] cs_wr_rsp_resp
);

  // Outputs are left undriven, so the proof takes them as free inputs

endmodule
