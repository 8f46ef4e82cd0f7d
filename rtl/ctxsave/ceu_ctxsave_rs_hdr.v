// Restore header checks

`include "ceu_defs.vh"

module ceu_ctxsave_rs_hdr #(
    parameter WARPS   = `CEU_WARPS,
    parameter LINES_W = 12
) (
    input wire clk,
    input wire rst_n,

    // Header line and the limits it is checked against
    input wire                   line_valid,
    // Reserved bytes of the header are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`CEU_LINE_W-1:0] line_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ `CEU_CTX_W-1:0] line_ctx,
    input wire [            4:0] quota_warps,
    input wire [            8:0] quota_blocks,

    // Result, two cycles after the line
    output wire                         check_done,
    output wire                         check_ok,
    output wire [                  4:0] hdr_warps,
    output wire [                  8:0] hdr_blocks,
    output wire [WARPS*`CEU_NBLK_W-1:0] hdr_dir,
    output wire [            WARPS-1:0] hdr_first,
    output wire [          LINES_W-1:0] hdr_lines
);

  localparam IMAGE_WARPS = 16;
  localparam NBLK_W = `CEU_NBLK_W;
  localparam MAX_BLOCKS = `CEU_BLOCKS;
  localparam MAX_WARP_BLOCKS = `CEU_MAP_ENTRIES;
  localparam [7:0] MAX_WARPS = WARPS[7:0];

  // Header fields
  wire [31:0] field_format = line_data[`CEU_SH_FORMAT];
  wire [7:0] field_ctx = line_data[`CEU_SH_CTX];
  wire [7:0] field_wgs = line_data[`CEU_SH_WGS];
  wire [7:0] field_warps = line_data[`CEU_SH_WARPS];
  wire [15:0] field_blocks = line_data[`CEU_SH_BLOCKS];
  wire [31:0] field_bytes = line_data[`CEU_SH_BYTES];
  wire [127:0] field_dir = line_data[`CEU_SH_DIR];
  wire [15:0] field_first = line_data[`CEU_SH_FIRST];

  // Record positions below the warp count
  wire [IMAGE_WARPS-1:0] below_warps;
  wire [IMAGE_WARPS-1:0] dir_entry_ok;

  genvar k;
  generate
    for (k = 0; k < IMAGE_WARPS; k = k + 1) begin : g_dir
      wire [7:0] entry = field_dir[8*k+:8];

      assign below_warps[k]  = (field_warps > k);
      assign dir_entry_ok[k] = below_warps[k] ? (entry <= MAX_WARP_BLOCKS) : (entry == 8'd0);
    end
  endgenerate

  // Sum the directory
  function [11:0] dir_sum;
    input [127:0] dir;
    integer i;
    begin
      dir_sum = 12'd0;
      for (i = 0; i < IMAGE_WARPS; i = i + 1) begin
        dir_sum = dir_sum + {4'd0, dir[8*i+:8]};
      end
    end
  endfunction

  // Count the workgroups
  function [4:0] ones;
    input [15:0] bits;
    integer i;
    begin
      ones = 5'd0;
      for (i = 0; i < IMAGE_WARPS; i = i + 1) begin
        ones = ones + {4'd0, bits[i]};
      end
    end
  endfunction

  // Stage 1: field checks
  reg stage1_valid_reg;
  reg format_ok_reg;
  reg ctx_ok_reg;
  reg warps_ok_reg;
  reg blocks_ok_reg;
  reg dir_ok_reg;
  reg first_ok_reg;
  reg wgs_ok_reg;
  reg [11:0] dir_sum_reg;
  reg [31:0] bytes_reg;
  reg [4:0] warps_reg;
  reg [8:0] blocks_reg;
  reg [WARPS*NBLK_W-1:0] dir_reg;
  reg [WARPS-1:0] first_reg;

  wire warps_in_range = (field_warps <= MAX_WARPS) && (field_warps[4:0] <= quota_warps);
  wire blocks_in_range = (field_blocks <= MAX_BLOCKS) && (field_blocks[8:0] <= quota_blocks);
  wire first_starts = (field_warps == 8'd0) || field_first[0];
  wire first_in_range = ~|(field_first & ~below_warps);

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_reg <= 1'b0;
    end else begin
      stage1_valid_reg <= line_valid;
    end
  end

  integer entry;

  always @(posedge clk) begin
    if (line_valid) begin
      format_ok_reg <= (field_format == `CEU_SAVE_FORMAT);
      ctx_ok_reg    <= (field_ctx == {6'd0, line_ctx});
      warps_ok_reg  <= warps_in_range;
      blocks_ok_reg <= blocks_in_range;
      dir_ok_reg    <= &dir_entry_ok;
      first_ok_reg  <= first_starts && first_in_range;
      wgs_ok_reg    <= (field_wgs == {3'd0, ones(field_first)});
      dir_sum_reg   <= dir_sum(field_dir);
      bytes_reg     <= field_bytes;
      warps_reg     <= field_warps[4:0];
      blocks_reg    <= field_blocks[8:0];
      for (entry = 0; entry < WARPS; entry = entry + 1) begin
        dir_reg[NBLK_W*entry+:NBLK_W] <= field_dir[8*entry+:NBLK_W];
      end
      first_reg <= field_first[WARPS-1:0];
    end
  end

  // Stage 2: totals against the counts
  reg                done_reg;
  reg                ok_reg;
  reg  [LINES_W-1:0] lines_reg;

  wire [       31:0] bytes_expected = {14'd0, blocks_reg, 9'd0} + {20'd0, warps_reg, 7'd0} + 32'd64;
  wire               sum_ok = (dir_sum_reg == {3'd0, blocks_reg});

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= stage1_valid_reg;
    end
  end

  // Fold the checks into one result
  always @(posedge clk) begin
    if (stage1_valid_reg) begin
      ok_reg <= format_ok_reg && ctx_ok_reg && warps_ok_reg && blocks_ok_reg && dir_ok_reg &&
          first_ok_reg && wgs_ok_reg && sum_ok && (bytes_reg == bytes_expected);
      lines_reg <= {{(LINES_W - 6) {1'b0}}, warps_reg, 1'b0} + {blocks_reg, 3'd0};
    end
  end

  assign check_done = done_reg;
  assign check_ok   = ok_reg;
  assign hdr_warps  = warps_reg;
  assign hdr_blocks = blocks_reg;
  assign hdr_dir    = dir_reg;
  assign hdr_first  = first_reg;
  assign hdr_lines  = lines_reg;

endmodule
