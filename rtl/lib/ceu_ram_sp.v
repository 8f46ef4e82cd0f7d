// Single-port RAM wrapper

module ceu_ram_sp #(
    parameter DEPTH   = 512,
    parameter WIDTH   = 512,
    parameter SLICE_W = 32,
    parameter ADDR_W  = 9
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire [WIDTH/SLICE_W-1:0] we,
    input  wire [       ADDR_W-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam SLICES = WIDTH / SLICE_W;

  // Arrays over the flop limit become macro tiles only where the synthesis
  // script asks for them, so that simulation, lint and the design read of
  // the checks keep the behavioural body.
`ifdef CEU_RAM_MACROS
  localparam FLOP_LIMIT = 4096;
  localparam USE_MACROS = (DEPTH * WIDTH > FLOP_LIMIT);
`else
  localparam USE_MACROS = 0;
`endif

  // Macro shape: 128 x 64 where a slice spans whole 64-bit columns and the
  // array fits its depth, else 256 x 32
  localparam WIDE_MACRO = (SLICE_W % 64 == 0) && (DEPTH <= 128);
  localparam MACRO_W = WIDE_MACRO ? 64 : 32;
  localparam MACRO_ADDR_W = WIDE_MACRO ? 7 : 8;
  localparam MACRO_DEPTH = 1 << MACRO_ADDR_W;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = WIDTH / MACRO_W;
  localparam ROW_W = (ROWS > 1) ? ADDR_W - MACRO_ADDR_W : 1;
  localparam SHAPE_OK = (SLICE_W % MACRO_W == 0) && (WIDTH % SLICE_W == 0);

  wire write = |we;

  genvar row;
  genvar column;
  generate
    if (USE_MACROS && SHAPE_OK) begin : g_macros
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [        ROWS-1:0] row_hit;
      wire [  ROWS*WIDTH-1:0] row_rdata;

      // Split the address into macro row and word
      if (ROWS > 1) begin : g_rows
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        for (row = 0; row < ROWS; row = row + 1) begin : g_hit
          assign row_hit[row] = (addr[ADDR_W-1:MACRO_ADDR_W] == row);
        end
      end else begin : g_one_row
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row_hit = 1'b1;
      end

      // Enable a macro for a read of its row or a write of its slice
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire slice_write = we[column*MACRO_W/SLICE_W];
          wire macro_enable = en && row_hit[row] && (!write || slice_write);

          if (WIDE_MACRO) begin : g_wide
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (macro_enable),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (wdata[column*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[row*WIDTH+column*MACRO_W+:MACRO_W])
            );
          end else begin : g_narrow
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (macro_enable),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (wdata[column*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[row*WIDTH+column*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      // Select the row that was read
      if (ROWS > 1) begin : g_select
        reg [ROW_W-1:0] read_row_reg;

        always @(posedge clk) begin
          if (en && !write) begin
            read_row_reg <= addr[ADDR_W-1:MACRO_ADDR_W];
          end
        end
        assign rdata = row_rdata[read_row_reg*WIDTH+:WIDTH];
      end else begin : g_direct
        assign rdata = row_rdata;
      end
    end else if (USE_MACROS) begin : g_no_shape
      // Stop elaboration on a shape that no macro tile covers
      ceu_ram_sp_shape_without_macro u_missing ();
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;
      integer slice;

      // Write enabled slices, or read the whole word
      always @(posedge clk) begin
        if (en) begin
          if (write) begin
            for (slice = 0; slice < SLICES; slice = slice + 1) begin
              if (we[slice]) begin
                mem[addr][slice*SLICE_W+:SLICE_W] <= wdata[slice*SLICE_W+:SLICE_W];
              end
            end
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      // Read data is valid only in the cycle after a read, as on the macro.
      // Simulation shows X after a write or an idle cycle, so that a reader
      // that relies on held data fails its tests. Synthesis keeps the plain
      // register.
`ifdef SYNTHESIS
      assign rdata = rdata_reg;
`else
      reg read_reg;

      always @(posedge clk) begin
        read_reg <= en && !write;
      end

      assign rdata = read_reg ? rdata_reg : {WIDTH{1'bx}};
`endif
    end
  endgenerate

endmodule
