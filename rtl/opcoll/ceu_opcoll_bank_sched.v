// Register bank read scheduler

`include "ceu_defs.vh"

module ceu_opcoll_bank_sched #(
    parameter UNITS = 2 * `CEU_ALU_COLLECTORS
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire [           UNITS*`CEU_BANKS-1:0] unit_req,
    input  wire [UNITS*`CEU_BANKS*`CEU_ROW_W-1:0] unit_row,
    input  wire [                UNITS*UNITS-1:0] unit_older,
    output reg  [           UNITS*`CEU_BANKS-1:0] unit_grant,
    output reg  [                 `CEU_BANKS-1:0] rd_req,
    output reg  [      `CEU_BANKS*`CEU_ROW_W-1:0] rd_row,
    input  wire [                 `CEU_BANKS-1:0] rd_gnt,
    input  wire [                 `CEU_BANKS-1:0] save_bank,
    output wire [           `CEU_BANKS*UNITS-1:0] land_unit
);

  localparam BANKS = `CEU_BANKS;
  localparam ROW_W = `CEU_ROW_W;

  reg [UNITS-1:0] bank_req;
  reg [UNITS-1:0] bank_win[0:BANKS-1];
  reg [BANKS*UNITS-1:0] access_unit_reg;
  reg [BANKS*UNITS-1:0] land_unit_reg;
  integer bank;
  integer unit;

  // Grant every bank to its oldest requester
  always @* begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      for (unit = 0; unit < UNITS; unit = unit + 1) begin
        bank_req[unit] = unit_req[BANKS*unit+bank];
      end
      rd_req[bank] = |bank_req;
      rd_row[ROW_W*bank+:ROW_W] = {ROW_W{1'b0}};
      for (unit = 0; unit < UNITS; unit = unit + 1) begin
        bank_win[bank][unit] = bank_req[unit] & ~|(bank_req & unit_older[UNITS*unit+:UNITS]);
        rd_row[ROW_W*bank+:ROW_W] = rd_row[ROW_W*bank+:ROW_W] |
            ({ROW_W{bank_win[bank][unit]}} & unit_row[ROW_W*(BANKS*unit+bank)+:ROW_W]);
      end
    end
  end

  // Pass on the banks that the register file granted, less the bank that
  // the save read takes in this cycle
  wire [BANKS-1:0] bank_free = rd_gnt & ~save_bank;

  integer grant_bank;
  integer grant_unit;
  always @* begin
    for (grant_bank = 0; grant_bank < BANKS; grant_bank = grant_bank + 1) begin
      for (grant_unit = 0; grant_unit < UNITS; grant_unit = grant_unit + 1) begin
        unit_grant[BANKS*grant_unit+grant_bank] =
            bank_win[grant_bank][grant_unit] & bank_free[grant_bank];
      end
    end
  end

  // Remember whose read each bank makes, then whose data returns. The
  // register file loads a promised read into its macro registers, so the
  // data return two cycles after the grant.
  integer land_bank;
  always @(posedge clk) begin
    if (!rst_n) begin
      access_unit_reg <= {(BANKS * UNITS) {1'b0}};
      land_unit_reg   <= {(BANKS * UNITS) {1'b0}};
    end else begin
      for (land_bank = 0; land_bank < BANKS; land_bank = land_bank + 1) begin
        access_unit_reg[UNITS*land_bank+:UNITS] <=
            bank_win[land_bank] & {UNITS{bank_free[land_bank]}};
      end
      land_unit_reg <= access_unit_reg;
    end
  end

  assign land_unit = land_unit_reg;

endmodule
