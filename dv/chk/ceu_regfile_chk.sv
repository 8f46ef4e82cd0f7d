// Register file checker

`include "ceu_defs.vh"

module ceu_regfile_chk (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [              `CEU_RF_WRITERS-1:0] wr_valid,
    input logic [              `CEU_RF_WRITERS-1:0] wr_ready,
    input logic [            `CEU_RF_WRITERS*2-1:0] wr_bank,
    input logic [`CEU_RF_WRITERS*`CEU_CHANNELS-1:0] wr_mask,
    input logic [                   `CEU_BANKS-1:0] rd_req,
    input logic [                   `CEU_BANKS-1:0] rd_gnt
);

  localparam int WRITERS = `CEU_RF_WRITERS;
  localparam int BANKS = `CEU_BANKS;

  // Per-bank view of the writers
  logic [WRITERS-1:0] bank_wants [BANKS];
  logic [WRITERS-1:0] bank_takes [BANKS];
  logic [WRITERS-1:0] lowest_want[BANKS];

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int writer = 0; writer < WRITERS; writer++) begin
        bank_wants[bank][writer] = wr_valid[writer] && (wr_bank[2*writer+:2] == bank[1:0]);
        bank_takes[bank][writer] = wr_ready[writer] && (wr_bank[2*writer+:2] == bank[1:0]);
      end
      lowest_want[bank] = bank_wants[bank] & (~bank_wants[bank] + 1'b1);
    end
  end

  genvar g_bank;
  generate
    for (g_bank = 0; g_bank < BANKS; g_bank = g_bank + 1) begin : g_banks
      // One access per bank per cycle
      a_one_access :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {bank_takes[g_bank], rd_gnt[g_bank]}
      ));

      // A requested write always wins the bank, and the lowest writer takes it
      a_write_wins :
      assert property (@(posedge clk) disable iff (!rst_n)
          (|bank_wants[g_bank]) |-> (bank_takes[g_bank] == lowest_want[g_bank]));

      // No read grant on a bank being written
      a_no_read_on_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          (|bank_wants[g_bank]) |-> !rd_gnt[g_bank]);

      // A read request on an idle bank is granted
      a_read_granted :
      assert property (@(posedge clk) disable iff (!rst_n)
          (rd_req[g_bank] && !(|bank_wants[g_bank])) |-> rd_gnt[g_bank]);

      a_grant_requested :
      assert property (@(posedge clk) disable iff (!rst_n) rd_gnt[g_bank] |-> rd_req[g_bank]);

      c_write_read_clash :
      cover property (@(posedge clk) disable iff (!rst_n) rd_req[g_bank] && (|bank_wants[g_bank]));
    end
  endgenerate

  // Writers only ever gain a bank they asked for, with some channel enabled
  genvar g_writer;
  generate
    for (g_writer = 0; g_writer < WRITERS; g_writer = g_writer + 1) begin : g_writers
      a_ready_valid :
      assert property (@(posedge clk) disable iff (!rst_n) wr_ready[g_writer] |-> wr_valid[g_writer]);

      a_mask_nonzero :
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_valid[g_writer] |-> (|wr_mask[`CEU_CHANNELS*g_writer+:`CEU_CHANNELS]));
    end
  endgenerate

endmodule

bind ceu_regfile ceu_regfile_chk u_regfile_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_bank (wr_bank),
    .wr_mask (wr_mask),
    .rd_req  (rd_req),
    .rd_gnt  (rd_gnt)
);
