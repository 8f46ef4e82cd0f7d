// L1 completion pieces

`include "ceu_defs.vh"

module ceu_lsu_l1_piece #(
    parameter SERVE_W = 119
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [ `CEU_CONTEXTS*2-1:0] ctx_state,
    // Load served from a fill
    input  wire                        fill_valid,
    input  wire [     `CEU_LINE_W-1:0] fill_data,
    input  wire                        fill_err,
    input  wire [`CEU_LINE_ADDR_W-1:0] fill_line,
    input  wire [      `CEU_CTX_W-1:0] fill_ctx,
    input  wire [         SERVE_W-1:0] fill_payload,
    // Load done in the lookup stage
    input  wire                        look_hit,
    input  wire                        look_drop,
    input  wire [     `CEU_LINE_W-1:0] look_data,
    input  wire [      `CEU_CTX_W-1:0] look_ctx,
    input  wire [`CEU_LINE_ADDR_W-1:0] look_line,
    input  wire [                95:0] look_offs,
    input  wire [   `CEU_CHANNELS-1:0] look_mask,
    input  wire [     `CEU_ITAB_W-1:0] look_itab,
    // Completed write
    input  wire                        done_valid,
    output wire                        done_take,
    input  wire [     `CEU_ITAB_W-1:0] done_itab,
    input  wire [   `CEU_CHANNELS-1:0] done_mask,
    input  wire                        done_err,
    input  wire [    `CEU_FAULT_W-1:0] done_code,
    input  wire [`CEU_LINE_ADDR_W-1:0] done_line,
    input  wire                        done_atom,
    input  wire [      `CEU_CTX_W-1:0] done_ctx,
    input  wire [     `CEU_LINE_W-1:0] done_old,
    // Completion pieces
    output wire                        piece_valid,
    input  wire                        piece_ready,
    output wire [       `CEU_LP_W-1:0] piece_bus,
    // Queue level and busy contexts
    output wire [                 3:0] count,
    output wire                        urgent,
    output wire [   `CEU_CONTEXTS-1:0] ctx_busy
);

  localparam CTXS = `CEU_CONTEXTS;
  localparam CTX_W = `CEU_CTX_W;
  localparam LINE_W = `CEU_LINE_W;
  localparam CHANS = `CEU_CHANNELS;
  localparam ITAB_W = `CEU_ITAB_W;
  localparam FAULT_W = `CEU_FAULT_W;
  localparam PIECES = 4;
  localparam PIECE_W = ITAB_W + CHANS + 2 + FAULT_W + 32 + 96 + LINE_W + CTX_W;

  localparam P_ITAB = 0;
  localparam P_MASK = P_ITAB + ITAB_W;
  localparam P_RAW = P_MASK + CHANS;
  localparam P_ERR = P_RAW + 1;
  localparam P_CODE = P_ERR + 1;
  localparam P_ADDR = P_CODE + FAULT_W;
  localparam P_OFFS = P_ADDR + 32;
  localparam P_DATA = P_OFFS + 96;
  localparam P_CTX = P_DATA + LINE_W;

  reg               done_urgent_reg;

  // Pick the piece: fill service first, then the lookup stage, then writes
  wire [ITAB_W-1:0] serve_itab = fill_payload[ITAB_W-1:0];
  wire [ CHANS-1:0] serve_mask = fill_payload[ITAB_W+:CHANS];
  wire [      95:0] serve_offs = fill_payload[ITAB_W+CHANS+:96];
  wire              serve_drain = (ctx_state[2*fill_ctx+:2] == `CEU_CTX_DRAINING);
  wire              look_piece = look_drop || look_hit;
  assign done_take = done_valid && !fill_valid && !look_piece && (count < PIECES);

  reg [PIECE_W-1:0] piece_push_data;
  always @(*) begin
    if (fill_valid) begin
      piece_push_data = {
        fill_ctx,
        fill_data,
        serve_offs,
        fill_line,
        6'd0,
        serve_drain ? `CEU_FAULT_KILL : fill_err ? `CEU_FAULT_DATA : `CEU_FAULT_NONE,
        serve_drain || fill_err,
        !serve_drain && !fill_err,
        serve_mask,
        serve_itab
      };
    end else if (look_piece) begin
      piece_push_data = {
        look_ctx,
        look_drop ? {LINE_W{1'b0}} : look_data,
        look_offs,
        look_line,
        6'd0,
        look_drop ? `CEU_FAULT_KILL : `CEU_FAULT_NONE,
        look_drop,
        !look_drop,
        look_mask,
        look_itab
      };
    end else begin
      piece_push_data = {
        done_ctx,
        (done_atom && !done_err) ? done_old : {LINE_W{1'b0}},
        96'd0,
        done_line,
        6'd0,
        done_code,
        done_err,
        1'b0,
        done_mask,
        done_itab
      };
    end
  end

  wire                      piece_push = fill_valid || look_piece || done_take;
  wire                      piece_head_valid;
  wire [       PIECE_W-1:0] piece_head;
  wire [        PIECES-1:0] piece_slot_valid;
  wire [PIECES*PIECE_W-1:0] piece_slot_data;

  ceu_lsu_l1_fifo #(
      .WIDTH    (PIECE_W),
      .DEPTH    (PIECES),
      .COUNT_W  (4),
      .LOAD_FREE(1)
  ) u_piece_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (piece_push),
      .push_data (piece_push_data),
      .pop       (piece_valid && piece_ready),
      .head_valid(piece_head_valid),
      .head_data (piece_head),
      .count     (count),
      .slot_valid(piece_slot_valid),
      .slot_data (piece_slot_data)
  );

  // Let a waiting write completion go ahead of the lookup stage next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      done_urgent_reg <= 1'b0;
    end else begin
      done_urgent_reg <= done_valid && !done_take;
    end
  end

  assign urgent = done_urgent_reg;

  assign piece_valid = piece_head_valid;
  assign piece_bus[`CEU_LP_ITAB] = piece_head[P_ITAB+:ITAB_W];
  assign piece_bus[`CEU_LP_MASK] = piece_head[P_MASK+:CHANS];
  assign piece_bus[`CEU_LP_RAW] = piece_head[P_RAW];
  assign piece_bus[`CEU_LP_ERR] = piece_head[P_ERR];
  assign piece_bus[`CEU_LP_RSVD0] = 7'd0;
  assign piece_bus[`CEU_LP_CODE] = piece_head[P_CODE+:FAULT_W];
  assign piece_bus[`CEU_LP_ADDR] = piece_head[P_ADDR+:32];
  assign piece_bus[`CEU_LP_OFFS] = piece_head[P_OFFS+:96];
  assign piece_bus[`CEU_LP_RSVD1] = 88'd0;
  assign piece_bus[`CEU_LP_DATA_LO] = piece_head[P_DATA+:LINE_W];
  assign piece_bus[`CEU_LP_DATA_HI] = {LINE_W{1'b0}};

  // Report the contexts with queued pieces
  reg     [CTXS-1:0] busy;
  integer            p_index;
  always @(*) begin
    busy = {CTXS{1'b0}};
    for (p_index = 0; p_index < PIECES; p_index = p_index + 1) begin
      if (piece_slot_valid[p_index]) begin
        busy[piece_slot_data[p_index*PIECE_W+P_CTX+:CTX_W]] = 1'b1;
      end
    end
  end

  assign ctx_busy = busy;

endmodule
