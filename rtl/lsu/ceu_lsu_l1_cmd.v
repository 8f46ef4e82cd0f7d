// L1 read and write command queues

`include "ceu_defs.vh"

module ceu_lsu_l1_cmd #(
    parameter ENTRY_W = `CEU_MISS_ID_W,
    parameter WRITE_W = $clog2(`CEU_WTAB_ENTRIES)
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // Fill read from the lookup stage
    input  wire                        read_push,
    input  wire                        read_pair,
    input  wire [         ENTRY_W-1:0] read_entry,
    input  wire                        read_half,
    // Exclusive read of the write table
    input  wire                        excl_valid,
    input  wire [`CEU_LINE_ADDR_W-1:0] excl_line,
    input  wire [      `CEU_CTX_W-1:0] excl_ctx,
    input  wire [                 1:0] excl_seq,
    output wire                        excl_busy,
    // Store or exclusive write from the lookup stage
    input  wire                        write_push,
    input  wire                        write_atom,
    input  wire [         WRITE_W-1:0] write_entry,
    input  wire [                 1:0] write_seq,
    input  wire [     `CEU_LINE_W-1:0] store_data,
    input  wire [ `CEU_LINE_BYTES-1:0] store_strb,
    input  wire [     `CEU_LINE_W-1:0] atom_data,
    input  wire [ `CEU_LINE_BYTES-1:0] atom_strb,
    // Lookup stage address shared by both queues
    input  wire [`CEU_LINE_ADDR_W-1:0] look_line,
    input  wire [      `CEU_CTX_W-1:0] look_ctx,
    // Read commands
    output wire                        rd_cmd_valid,
    input  wire                        rd_cmd_ready,
    output wire [  `CEU_AXI_TAG_W-1:0] rd_cmd_tag,
    output wire [ `CEU_AXI_ADDR_W-1:0] rd_cmd_addr,
    output wire                        rd_cmd_pair,
    output wire                        rd_cmd_excl,
    output wire [      `CEU_CTX_W-1:0] rd_cmd_ctx,
    // Write commands
    output wire                        wr_cmd_valid,
    input  wire                        wr_cmd_ready,
    output wire [  `CEU_AXI_TAG_W-1:0] wr_cmd_tag,
    output wire [ `CEU_AXI_ADDR_W-1:0] wr_cmd_addr,
    output wire [     `CEU_LINE_W-1:0] wr_cmd_data,
    output wire [ `CEU_LINE_BYTES-1:0] wr_cmd_strb,
    output wire                        wr_cmd_excl,
    output wire [      `CEU_CTX_W-1:0] wr_cmd_ctx,
    // Queue levels
    output wire [                 2:0] rd_count,
    output wire [                 1:0] wr_count
);

  localparam CTX_W = `CEU_CTX_W;
  localparam ADDR_W = `CEU_LINE_ADDR_W;
  localparam LINE_W = `CEU_LINE_W;
  localparam TAG_W = `CEU_AXI_TAG_W;
  localparam READS = 4;
  localparam WRITES = 2;
  localparam RD_W = TAG_W + 32 + 1 + CTX_W;
  localparam WR_W = TAG_W + 32 + LINE_W + 64 + 1 + CTX_W;

  // Tag fields: a fill read carries its miss entry in the low bits and the
  // line of the pair above them, a write its table entry in the low bits.
  // Smaller tables leave the upper index bits zero.
  localparam READ_FIELD_W = `CEU_MISS_ID_W;
  localparam WRITE_FIELD_W = TAG_W - 1;

  reg excl_rd_pending_reg;
  reg [ADDR_W-1:0] excl_rd_line_reg;
  reg [CTX_W-1:0] excl_rd_ctx_reg;
  reg [1:0] excl_rd_seq_reg;
  reg rd_lock_reg;
  reg rd_lock_excl_reg;

  // Queue fill reads, and offer exclusive reads beside them
  wire rd_head_valid;
  wire [RD_W-1:0] rd_head_data;
  wire rd_pick_excl;
  wire [ADDR_W-1:0] rd_push_line = read_pair ? {look_line[ADDR_W-1:1], 1'b0} : look_line;
  wire [READ_FIELD_W-1:0] read_field;
  wire [WRITE_FIELD_W-1:0] write_field;
  wire [RD_W-1:0] rd_push_data = {
    look_ctx, read_pair, rd_push_line, 6'd0, 1'b0, !read_pair && read_half, read_field
  };

  // Widen the entry indices to their tag fields
  generate
    if (ENTRY_W < READ_FIELD_W) begin : g_read_pad
      assign read_field = {{(READ_FIELD_W - ENTRY_W) {1'b0}}, read_entry};
    end else begin : g_read_full
      assign read_field = read_entry;
    end
    if (WRITE_W < WRITE_FIELD_W) begin : g_write_pad
      assign write_field = {{(WRITE_FIELD_W - WRITE_W) {1'b0}}, write_entry};
    end else begin : g_write_full
      assign write_field = write_entry;
    end
  endgenerate

  ceu_lsu_l1_fifo #(
      .WIDTH  (RD_W),
      .DEPTH  (READS),
      .COUNT_W(3)
  ) u_rd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (read_push),
      .push_data (rd_push_data),
      .pop       (rd_cmd_valid && rd_cmd_ready && !rd_pick_excl),
      .head_valid(rd_head_valid),
      .head_data (rd_head_data),
      .count     (rd_count),
      // Slot contents are needed only for the piece queue's busy report
      /* verilator lint_off PINCONNECTEMPTY */
      .slot_valid(),
      .slot_data ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Keep the offered command until it is taken
  assign rd_pick_excl = rd_lock_reg ? rd_lock_excl_reg : excl_rd_pending_reg;
  assign rd_cmd_valid = excl_rd_pending_reg || rd_head_valid;
  assign rd_cmd_tag   = rd_pick_excl ? {1'b1, 5'd0, excl_rd_seq_reg} : rd_head_data[TAG_W-1:0];
  assign rd_cmd_addr  = rd_pick_excl ? {excl_rd_line_reg, 6'd0} : rd_head_data[TAG_W+:32];
  assign rd_cmd_pair  = !rd_pick_excl && rd_head_data[TAG_W+32];
  assign rd_cmd_excl  = rd_pick_excl;
  assign rd_cmd_ctx   = rd_pick_excl ? excl_rd_ctx_reg : rd_head_data[TAG_W+33+:CTX_W];
  assign excl_busy    = excl_rd_pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      excl_rd_pending_reg <= 1'b0;
      excl_rd_line_reg    <= {ADDR_W{1'b0}};
      excl_rd_ctx_reg     <= {CTX_W{1'b0}};
      excl_rd_seq_reg     <= 2'd0;
      rd_lock_reg         <= 1'b0;
      rd_lock_excl_reg    <= 1'b0;
    end else begin
      if (excl_valid) begin
        excl_rd_pending_reg <= 1'b1;
        excl_rd_line_reg <= excl_line;
        excl_rd_ctx_reg <= excl_ctx;
        excl_rd_seq_reg <= excl_seq;
      end else if (rd_cmd_valid && rd_cmd_ready && rd_pick_excl) begin
        excl_rd_pending_reg <= 1'b0;
      end
      rd_lock_reg      <= rd_cmd_valid && !rd_cmd_ready;
      rd_lock_excl_reg <= rd_pick_excl;
    end
  end

  // Queue write commands
  wire [WR_W-1:0] wr_push_data = write_atom ? {
    look_ctx,
    1'b1,
    atom_strb,
    atom_data,
    look_line,
    6'd0,
    1'b1,
    5'd0,
    write_seq
  } : {
    look_ctx,
    1'b0,
    store_strb,
    store_data,
    look_line,
    6'd0,
    1'b0,
    write_field
  };
  wire wr_head_valid;
  wire [WR_W-1:0] wr_head_data;

  ceu_lsu_l1_fifo #(
      .WIDTH    (WR_W),
      .DEPTH    (WRITES),
      .COUNT_W  (2),
      .LOAD_FREE(1)
  ) u_wr_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (write_push),
      .push_data (wr_push_data),
      .pop       (wr_cmd_valid && wr_cmd_ready),
      .head_valid(wr_head_valid),
      .head_data (wr_head_data),
      .count     (wr_count),
      // Slot contents are needed only for the piece queue's busy report
      /* verilator lint_off PINCONNECTEMPTY */
      .slot_valid(),
      .slot_data ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign wr_cmd_valid = wr_head_valid;
  assign wr_cmd_tag   = wr_head_data[TAG_W-1:0];
  assign wr_cmd_addr  = wr_head_data[TAG_W+:32];
  assign wr_cmd_data  = wr_head_data[TAG_W+32+:LINE_W];
  assign wr_cmd_strb  = wr_head_data[TAG_W+32+LINE_W+:64];
  assign wr_cmd_excl  = wr_head_data[TAG_W+32+LINE_W+64];
  assign wr_cmd_ctx   = wr_head_data[TAG_W+32+LINE_W+65+:CTX_W];

endmodule
