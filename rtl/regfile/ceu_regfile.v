// Banked register file

`include "ceu_defs.vh"

module ceu_regfile (
    input  wire                                     clk,
    // The banks hold data only, so reset has nothing to clear
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                                     rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              `CEU_RF_WRITERS-1:0] wr_valid,
    output reg  [              `CEU_RF_WRITERS-1:0] wr_ready,
    input  wire [            `CEU_RF_WRITERS*2-1:0] wr_bank,
    input  wire [   `CEU_RF_WRITERS*`CEU_ROW_W-1:0] wr_row,
    input  wire [   `CEU_RF_WRITERS*`CEU_VEC_W-1:0] wr_data,
    input  wire [`CEU_RF_WRITERS*`CEU_CHANNELS-1:0] wr_mask,
    input  wire [                   `CEU_BANKS-1:0] rd_req,
    input  wire [        `CEU_BANKS*`CEU_ROW_W-1:0] rd_row,
    output reg  [                   `CEU_BANKS-1:0] rd_gnt,
    output wire [        `CEU_BANKS*`CEU_VEC_W-1:0] rd_data
);

  localparam WRITERS = `CEU_RF_WRITERS;
  localparam BANKS = `CEU_BANKS;
  localparam ROW_W = `CEU_ROW_W;
  localparam VEC_W = `CEU_VEC_W;
  localparam CHANNELS = `CEU_CHANNELS;

  reg     [   BANKS-1:0] bank_write;
  reg     [   ROW_W-1:0] bank_row    [0:BANKS-1];
  reg     [   VEC_W-1:0] bank_wdata  [0:BANKS-1];
  reg     [CHANNELS-1:0] bank_wen    [0:BANKS-1];
  reg     [   BANKS-1:0] bank_enable;
  integer                bank;
  integer                writer;
  integer                lower;
  integer                bank_writer;

  // Grant each writer whose bank no lower writer claims
  always @* begin
    for (writer = 0; writer < WRITERS; writer = writer + 1) begin
      wr_ready[writer] = wr_valid[writer];
      for (lower = 0; lower < writer; lower = lower + 1) begin
        if (wr_valid[lower] && (wr_bank[2*lower+:2] == wr_bank[2*writer+:2])) begin
          wr_ready[writer] = 1'b0;
        end
      end
    end
  end

  // Steer each bank to its write or its read
  always @* begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      bank_write[bank] = 1'b0;
      bank_row[bank]   = rd_row[ROW_W*bank+:ROW_W];
      bank_wdata[bank] = wr_data[0+:VEC_W];
      bank_wen[bank]   = {CHANNELS{1'b0}};
      for (bank_writer = 0; bank_writer < WRITERS; bank_writer = bank_writer + 1) begin
        if (wr_ready[bank_writer] && (wr_bank[2*bank_writer+:2] == bank[1:0])) begin
          bank_write[bank] = 1'b1;
          bank_row[bank]   = wr_row[ROW_W*bank_writer+:ROW_W];
          bank_wdata[bank] = wr_data[VEC_W*bank_writer+:VEC_W];
          bank_wen[bank]   = wr_mask[CHANNELS*bank_writer+:CHANNELS];
        end
      end
      rd_gnt[bank] = rd_req[bank] & ~bank_write[bank];
      bank_enable[bank] = bank_write[bank] | rd_req[bank];
    end
  end

  // Bank arrays
  genvar g_bank;
  generate
    for (g_bank = 0; g_bank < BANKS; g_bank = g_bank + 1) begin : g_banks
      ceu_ram_sp #(
          .DEPTH  (`CEU_BANK_ROWS),
          .WIDTH  (VEC_W),
          .SLICE_W(`CEU_DATA_W),
          .ADDR_W (ROW_W)
      ) u_bank (
          .clk  (clk),
          .en   (bank_enable[g_bank]),
          .we   (bank_wen[g_bank]),
          .addr (bank_row[g_bank]),
          .wdata(bank_wdata[g_bank]),
          .rdata(rd_data[VEC_W*g_bank+:VEC_W])
      );
    end
  endgenerate

endmodule
