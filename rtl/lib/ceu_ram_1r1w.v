// Two-port RAM wrapper, one read and one write port

module ceu_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = 6,
    parameter SHALLOW = 0
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  // Arrays over the flop limit become register-file macros only where the
  // synthesis script asks for them
`ifdef CEU_RAM_MACROS
  localparam FLOP_LIMIT = 4096;
  localparam USE_MACROS = (DEPTH * WIDTH > FLOP_LIMIT);
`else
  localparam USE_MACROS = 0;
`endif

  // Macro shape: 128 x 64, or 32 x 46 where SHALLOW is set, unused columns
  // tied off. A table of 32 entries in 128-row macros leaves three quarters
  // of every macro empty and twice the macro area to route past, so such a
  // table asks for the shallow shape.
  localparam MACRO_W = SHALLOW ? 46 : 64;
  localparam MACRO_ADDR_W = SHALLOW ? 5 : 7;
  localparam MACRO_DEPTH = 1 << MACRO_ADDR_W;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam PAD_W = COLUMNS * MACRO_W;
  localparam ROW_W = (ROWS > 1) ? ADDR_W - MACRO_ADDR_W : 1;

  genvar row;
  genvar column;
  generate
    if (USE_MACROS) begin : g_macros
      wire [MACRO_ADDR_W-1:0] macro_wr_addr;
      wire [MACRO_ADDR_W-1:0] macro_rd_addr;
      wire [        ROWS-1:0] wr_hit;
      wire [        ROWS-1:0] rd_hit;
      wire [       PAD_W-1:0] pad_wr_data = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
      wire [       PAD_W-1:0] pad_mask = {{(PAD_W - WIDTH) {1'b0}}, {WIDTH{1'b1}}};
      // The padding columns of the macros are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [  ROWS*PAD_W-1:0] row_rd_data;
      /* verilator lint_on UNUSEDSIGNAL */

      // Split both addresses into macro row and word
      if (ROWS > 1) begin : g_rows
        assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
        assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
        for (row = 0; row < ROWS; row = row + 1) begin : g_hit
          assign wr_hit[row] = (wr_addr[ADDR_W-1:MACRO_ADDR_W] == row);
          assign rd_hit[row] = (rd_addr[ADDR_W-1:MACRO_ADDR_W] == row);
        end
      end else if (ADDR_W < MACRO_ADDR_W) begin : g_one_row
        assign macro_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign macro_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign wr_hit = 1'b1;
        assign rd_hit = 1'b1;
      end else begin : g_full_row
        assign macro_wr_addr = wr_addr;
        assign macro_rd_addr = rd_addr;
        assign wr_hit = 1'b1;
        assign rd_hit = 1'b1;
      end

      // Macro tiles
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          if (SHALLOW) begin : g_shallow
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (wr_en && wr_hit[row]),
                .waddr_in (macro_wr_addr),
                .wdata_in (pad_wr_data[column*MACRO_W+:MACRO_W]),
                .wmask_in (pad_mask[column*MACRO_W+:MACRO_W]),
                .rclk     (clk),
                .ren_in   (rd_en && rd_hit[row]),
                .raddr_in (macro_rd_addr),
                .rdata_out(row_rd_data[row*PAD_W+column*MACRO_W+:MACRO_W])
            );
          end else begin : g_deep
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (wr_en && wr_hit[row]),
                .waddr_in (macro_wr_addr),
                .wdata_in (pad_wr_data[column*MACRO_W+:MACRO_W]),
                .wmask_in (pad_mask[column*MACRO_W+:MACRO_W]),
                .rclk     (clk),
                .ren_in   (rd_en && rd_hit[row]),
                .raddr_in (macro_rd_addr),
                .rdata_out(row_rd_data[row*PAD_W+column*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      // Select the row that was read
      if (ROWS > 1) begin : g_select
        reg [ROW_W-1:0] read_row_reg;

        always @(posedge clk) begin
          if (rd_en) begin
            read_row_reg <= rd_addr[ADDR_W-1:MACRO_ADDR_W];
          end
        end
        assign rd_data = row_rd_data[read_row_reg*PAD_W+:WIDTH];
      end else begin : g_direct
        assign rd_data = row_rd_data[WIDTH-1:0];
      end
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      // Write port
      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      // Read port, old data on a same-address collision
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      // Read data is valid only in the cycle after a read, as on the macro.
      // Simulation shows X in every other cycle, so that a reader that relies
      // on held data fails its tests. Synthesis keeps the plain register.
`ifdef SYNTHESIS
      assign rd_data = rd_data_reg;
`else
      reg read_reg;

      always @(posedge clk) begin
        read_reg <= rd_en;
      end

      assign rd_data = read_reg ? rd_data_reg : {WIDTH{1'bx}};
`endif
    end
  endgenerate

endmodule
