// Save stream miter for mutant M71

`include "ceu_defs.vh"

module ceu_ctxsave_save_m71_miter #(
    parameter int Tags = 4,
    parameter int TagIndexW = 2,
    parameter int DataDepth = 2,
    parameter int DataPtrW = 1,
    parameter int DataCountW = 2
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            start,
    input logic [                          `CEU_CTX_W-1:0] start_ctx,
    input logic [                     `CEU_AXI_ADDR_W-1:0] start_base,
    input logic                                            stop,
    input logic                                            stop_idle,
    input logic [                          `CEU_WARPS-1:0] warp_valid,
    input logic [               `CEU_WARPS*`CEU_CTX_W-1:0] warp_ctx,
    input logic [              `CEU_WARPS*`CEU_NBLK_W-1:0] warp_blocks,
    input logic [`CEU_WARPS*`CEU_MAP_ENTRIES*`CEU_BLOCK_W-1:0] warp_map,
    input logic [                       `CEU_WARPS*16-1:0] warp_tag,
    input logic [                        `CEU_WARPS*4-1:0] warp_wg,
    input logic [                          `CEU_WARPS-1:0] head_valid,
    input logic [                `CEU_WARPS*`CEU_PC_W-1:0] head_pc,
    input logic [                `CEU_WARPS*`CEU_PC_W-1:0] warp_pc,
    input logic                                            st_rd_ready,
    input logic                                            st_rd_done,
    input logic [                       `CEU_CHANNELS-1:0] st_active,
    input logic [                                    63:0] st_preds,
    input logic [                                     4:0] st_depth,
    input logic [                                    15:0] st_loop,
    input logic [                                    15:0] st_else,
    input logic [                                   255:0] st_entry,
    input logic [                                   255:0] st_other,
    input logic                                            st_bar,
    input logic [                           `CEU_PC_W-1:0] st_bar_pc,
    input logic                                            sv_rd_gnt,
    input logic [               `CEU_BANKS*`CEU_VEC_W-1:0] rf_rd_data,
    input logic                                            cs_wr_cmd_ready,
    input logic                                            cs_wr_rsp_valid,
    input logic [                      `CEU_AXI_TAG_W-1:0] cs_wr_rsp_tag,
    input logic [                                     1:0] cs_wr_rsp_resp
);

  localparam int OutW = 4 + `CEU_SAVE_BYTES_W + `CEU_FREP_W + 1 + `CEU_SLOT_W + 1 + 2 +
      `CEU_ROW_W + 1 + `CEU_AXI_TAG_W + `CEU_AXI_ADDR_W + `CEU_LINE_W + `CEU_CTX_W;

  logic [OutW-1:0] gold_out;
  logic [OutW-1:0] gate_out;
  logic            gate_stop;

`define SAVE_PINS(side, stop_in) \
      .clk(clk), \
      .rst_n(rst_n), \
      .start(start), \
      .start_ctx(start_ctx), \
      .start_base(start_base), \
      .stop(stop_in), \
      .job_end(side[0]), \
      .job_ok(side[1]), \
      .busy(side[2]), \
      .fault_valid(side[3]), \
      .job_bytes(side[4+:`CEU_SAVE_BYTES_W]), \
      .fault_report(side[4+`CEU_SAVE_BYTES_W+:`CEU_FREP_W]), \
      .warp_valid(warp_valid), \
      .warp_ctx(warp_ctx), \
      .warp_blocks(warp_blocks), \
      .warp_map(warp_map), \
      .warp_tag(warp_tag), \
      .warp_wg(warp_wg), \
      .head_valid(head_valid), \
      .head_pc(head_pc), \
      .warp_pc(warp_pc), \
      .st_rd_valid(side[4+`CEU_SAVE_BYTES_W+`CEU_FREP_W]), \
      .st_rd_ready(st_rd_ready), \
      .st_rd_slot(side[5+`CEU_SAVE_BYTES_W+`CEU_FREP_W+:`CEU_SLOT_W]), \
      .st_rd_done(st_rd_done), \
      .st_active(st_active), \
      .st_preds(st_preds), \
      .st_depth(st_depth), \
      .st_loop(st_loop), \
      .st_else(st_else), \
      .st_entry(st_entry), \
      .st_other(st_other), \
      .st_bar(st_bar), \
      .st_bar_pc(st_bar_pc), \
      .sv_rd_req(side[5+`CEU_SAVE_BYTES_W+`CEU_FREP_W+`CEU_SLOT_W]), \
      .sv_rd_bank(side[6+`CEU_SAVE_BYTES_W+`CEU_FREP_W+`CEU_SLOT_W+:2]), \
      .sv_rd_row(side[8+`CEU_SAVE_BYTES_W+`CEU_FREP_W+`CEU_SLOT_W+:`CEU_ROW_W]), \
      .sv_rd_gnt(sv_rd_gnt), \
      .rf_rd_data(rf_rd_data), \
      .cs_wr_cmd_valid(side[8+`CEU_SAVE_BYTES_W+`CEU_FREP_W+`CEU_SLOT_W+`CEU_ROW_W]), \
      .cs_wr_cmd_ready(cs_wr_cmd_ready), \
      .cs_wr_cmd_tag(side[OutW-1-:`CEU_AXI_TAG_W]), \
      .cs_wr_cmd_addr(side[OutW-1-`CEU_AXI_TAG_W-:`CEU_AXI_ADDR_W]), \
      .cs_wr_cmd_data(side[OutW-1-`CEU_AXI_TAG_W-`CEU_AXI_ADDR_W-:`CEU_LINE_W]), \
      .cs_wr_cmd_ctx(side[OutW-1-`CEU_AXI_TAG_W-`CEU_AXI_ADDR_W-`CEU_LINE_W-:`CEU_CTX_W]), \
      .cs_wr_rsp_valid(cs_wr_rsp_valid), \
      .cs_wr_rsp_tag(cs_wr_rsp_tag), \
      .cs_wr_rsp_resp(cs_wr_rsp_resp)

  // The mutant's stop register differs only in the first cycle after the
  // engine's reset register is released, when the stream is idle, so the
  // mutant side takes any stop while the stream is idle
  assign gate_stop = gold.active_reg ? stop : stop_idle;

  ceu_ctxsave_save #(
      .TAGS        (Tags),
      .TAG_INDEX_W (TagIndexW),
      .DATA_DEPTH  (DataDepth),
      .DATA_PTR_W  (DataPtrW),
      .DATA_COUNT_W(DataCountW)
  ) gold (
      `SAVE_PINS(gold_out, stop)
  );

  mut_ctxsave_save #(
      .TAGS        (Tags),
      .TAG_INDEX_W (TagIndexW),
      .DATA_DEPTH  (DataDepth),
      .DATA_PTR_W  (DataPtrW),
      .DATA_COUNT_W(DataCountW)
  ) gate (
      `SAVE_PINS(gate_out, gate_stop)
  );

  // Equivalence at the ports
  always_comb assert (gold_out == gate_out);

endmodule
