// Register file checker

`include "ceu_defs.vh"

module ceu_regfile_chk (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [              `CEU_RF_WRITERS-1:0] wr_valid,
    input logic [              `CEU_RF_WRITERS-1:0] wr_ready,
    input logic [            `CEU_RF_WRITERS*2-1:0] wr_bank,
    input logic [   `CEU_RF_WRITERS*`CEU_ROW_W-1:0] wr_row,
    input logic [   `CEU_RF_WRITERS*`CEU_VEC_W-1:0] wr_data,
    input logic [`CEU_RF_WRITERS*`CEU_CHANNELS-1:0] wr_mask,
    input logic [                   `CEU_BANKS-1:0] rd_req,
    input logic [                   `CEU_BANKS-1:0] rd_gnt,
    // Bank operations of the cycle, bank 0 in the low bits
    input logic [                   `CEU_BANKS-1:0] bank_write,
    input logic [                 `CEU_BANKS*4-1:0] group_write,
    input logic [      `CEU_BANKS*4*`CEU_ROW_W-1:0] group_row,
    input logic [        `CEU_BANKS*`CEU_VEC_W-1:0] bank_data,
    input logic [     `CEU_BANKS*`CEU_CHANNELS-1:0] bank_mask
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int WRITERS = `CEU_RF_WRITERS;
  localparam int BANKS = `CEU_BANKS;
  localparam int ROW_W = `CEU_ROW_W;
  localparam int VEC_W = `CEU_VEC_W;
  localparam int CHANNELS = `CEU_CHANNELS;
  localparam int GROUPS = 4;
  localparam int GROUP_CHANNELS = CHANNELS / GROUPS;

  typedef struct {
    logic [ROW_W-1:0]    row;
    logic [VEC_W-1:0]    data;
    logic [CHANNELS-1:0] mask;
    int                  writer;
    int                  age;
  } write_t;

  // Accepted writes not yet made, per bank in the order of acceptance
  write_t pending[BANKS][$];
  int pending_count[BANKS];

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) pending_count[bank] = pending[bank].size();
  end

  // Check only after the first reset, because a run from a random state
  // writes the banks before its reset register has been loaded
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Each bank makes its writes in the order they were accepted, ties by writer
  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      for (int bank = 0; bank < BANKS; bank++) pending[bank].delete();
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_write[bank]) begin
          if (pending[bank].size() == 0) begin
            $error("regfile: bank %0d writes with no accepted write", bank);
          end else begin
            automatic write_t head = pending[bank].pop_front();
            if (head.mask != bank_mask[CHANNELS*bank+:CHANNELS] ||
                head.data != bank_data[VEC_W*bank+:VEC_W]) begin
              $error("regfile: bank %0d writes mask %h, expected writer %0d row %0d mask %h", bank,
                     bank_mask[CHANNELS*bank+:CHANNELS], head.writer, head.row, head.mask);
            end

            // Every array with an enabled channel writes the row, and no other
            for (int group = 0; group < GROUPS; group++) begin
              automatic int   index = GROUPS * bank + group;
              automatic logic enabled = |head.mask[GROUP_CHANNELS*group+:GROUP_CHANNELS];
              if (group_write[index] != enabled ||
                  (enabled && group_row[ROW_W*index+:ROW_W] != head.row)) begin
                $error("regfile: bank %0d array %0d writes %0b row %0d, expected %0b row %0d", bank,
                       group, group_write[index], group_row[ROW_W*index+:ROW_W], enabled, head.row);
              end
            end
          end
        end else if (group_write[GROUPS*bank+:GROUPS] != '0) begin
          $error("regfile: bank %0d has an array written while the bank is not", bank);
        end
        for (int entry = 0; entry < pending[bank].size(); entry++) begin
          pending[bank][entry].age++;
          if (pending[bank][entry].age > WRITERS) begin
            $error("regfile: write of writer %0d to bank %0d row %0d waits %0d cycles",
                   pending[bank][entry].writer, bank, pending[bank][entry].row,
                   pending[bank][entry].age);
          end
        end
      end
      for (int writer = 0; writer < WRITERS; writer++) begin
        if (wr_valid[writer] && wr_ready[writer]) begin
          automatic write_t accepted;
          accepted.row    = wr_row[ROW_W*writer+:ROW_W];
          accepted.data   = wr_data[VEC_W*writer+:VEC_W];
          accepted.mask   = wr_mask[CHANNELS*writer+:CHANNELS];
          accepted.writer = writer;
          accepted.age    = 0;
          pending[wr_bank[2*writer+:2]].push_back(accepted);
        end
      end
    end
  end

  genvar g_bank;
  generate
    for (g_bank = 0; g_bank < BANKS; g_bank = g_bank + 1) begin : g_banks
      // A bank takes a read exactly when it makes no write
      a_read_when_free :
      assert property (@(posedge clk) disable iff (in_reset) rd_gnt[g_bank] == !bank_write[g_bank]);

      // No read passes a write accepted in an earlier cycle
      a_no_read_past_write :
      assert property (@(posedge clk) disable iff (in_reset)
          (pending_count[g_bank] > 0) |-> !rd_gnt[g_bank]);

      a_write_mask :
      assert property (@(posedge clk) disable iff (in_reset)
          bank_write[g_bank] == (|bank_mask[CHANNELS*g_bank+:CHANNELS]));

      c_write_read_clash :
      cover property (@(posedge clk) disable iff (in_reset) rd_req[g_bank] && !rd_gnt[g_bank]);

      c_writes_wait :
      cover property (@(posedge clk) disable iff (in_reset) pending_count[g_bank] > 1);
    end
  endgenerate

  // Every offered write has some channel enabled
  genvar g_writer;
  generate
    for (g_writer = 0; g_writer < WRITERS; g_writer = g_writer + 1) begin : g_writers
      a_mask_nonzero :
      assert property (@(posedge clk) disable iff (in_reset)
          wr_valid[g_writer] |-> (|wr_mask[`CEU_CHANNELS*g_writer+:`CEU_CHANNELS]));

      c_writer_held :
      cover property (@(posedge clk) disable iff (in_reset) wr_valid[g_writer] && !wr_ready[g_writer]);
    end
  endgenerate

endmodule

bind ceu_regfile ceu_regfile_chk u_regfile_chk (
    .clk(clk),
    .rst_n(rst_n_reg),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_bank(wr_bank),
    .wr_row(wr_row),
    .wr_data(wr_data),
    .wr_mask(wr_mask),
    .rd_req(rd_req),
    .rd_gnt(rd_gnt),
    .bank_write(busy_reg),
    .group_write(write_reg),
    .group_row({
      write_row_reg[15],
      write_row_reg[14],
      write_row_reg[13],
      write_row_reg[12],
      write_row_reg[11],
      write_row_reg[10],
      write_row_reg[9],
      write_row_reg[8],
      write_row_reg[7],
      write_row_reg[6],
      write_row_reg[5],
      write_row_reg[4],
      write_row_reg[3],
      write_row_reg[2],
      write_row_reg[1],
      write_row_reg[0]
    }),
    .bank_data({write_data_reg[3], write_data_reg[2], write_data_reg[1], write_data_reg[0]}),
    .bank_mask({write_mask_reg[3], write_mask_reg[2], write_mask_reg[1], write_mask_reg[0]})
);
