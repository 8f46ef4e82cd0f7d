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
    input logic [        `CEU_BANKS*`CEU_ROW_W-1:0] rd_row,
    input logic [                   `CEU_BANKS-1:0] rd_gnt,
    input logic [        `CEU_BANKS*`CEU_VEC_W-1:0] rd_data,
    input logic                                     sv_rd_req,
    input logic [                              1:0] sv_rd_bank,
    input logic [                   `CEU_ROW_W-1:0] sv_rd_row,
    // Bank accesses of the cycle, bank 0 in the low bits. A write enables the
  // arrays of its channels and a read every array.
    input logic [                   `CEU_BANKS-1:0] bank_write,
    input logic [                   `CEU_BANKS-1:0] bank_read,
    input logic [                 `CEU_BANKS*4-1:0] group_access,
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
  localparam int WORD = `CEU_DATA_W;
  localparam int GROUPS = 4;
  localparam int GROUP_CHANNELS = CHANNELS / GROUPS;

  // A save read is promised within this many cycles of waiting
  localparam int SAVE_BOUND = 16;

  typedef struct {
    logic [ROW_W-1:0]    row;
    logic [VEC_W-1:0]    data;
    logic [CHANNELS-1:0] mask;
    int                  writer;
    longint              accepted;
  } write_t;

  // Accepted writes not yet made, per bank in the order of acceptance
  write_t pending[BANKS][$];
  int waiting[BANKS];
  longint cycle = 0;
  logic [BANKS-1:0] accepted_on;

  // Register contents written since reset, one entry per bank and row
  logic [VEC_W-1:0] contents[int];
  logic [CHANNELS-1:0] known[int];

  // Reads promised last cycle, and reads whose data land this cycle
  logic [BANKS-1:0] promised;
  logic [ROW_W-1:0] promised_row[BANKS];
  logic [BANKS-1:0] landing;
  logic [VEC_W-1:0] landing_data[BANKS];
  logic [CHANNELS-1:0] landing_known[BANKS];

  // Bank of the save read, and the cycles it has waited
  logic [BANKS-1:0] save_on;
  int save_waited;

  assign save_on = sv_rd_req ? (BANKS'(1) << sv_rd_bank) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      save_waited <= 0;
    end else if (sv_rd_req && !rd_gnt[sv_rd_bank]) begin
      save_waited <= save_waited + 1;
    end else begin
      save_waited <= 0;
    end
  end

  // Count the writes that wait for their bank, apart from the one made now
  always_comb begin
    accepted_on = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      waiting[bank] = pending[bank].size() - int'(bank_write[bank]);
    end
    for (int writer = 0; writer < WRITERS; writer++) begin
      if (wr_valid[writer] && wr_ready[writer]) accepted_on[wr_bank[2*writer+:2]] = 1'b1;
    end
  end

  // Check only after the first reset, because a run from a random state
  // writes the banks before its reset register has been loaded
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || !reset_seen) begin
      for (int bank = 0; bank < BANKS; bank++) pending[bank].delete();
      contents.delete();
      known.delete();
      promised <= '0;
      landing  <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        automatic logic [VEC_W-1:0] data = rd_data[VEC_W*bank+:VEC_W];

        // Data of a read made last cycle match the row before any later write
        if (landing[bank]) begin
          for (int channel = 0; channel < CHANNELS; channel++) begin
            if (landing_known[bank][channel] &&
                data[WORD*channel+:WORD] !== landing_data[bank][WORD*channel+:WORD]) begin
              $error("regfile: bank %0d channel %0d reads %h, expected %h", bank, channel,
                     data[WORD*channel+:WORD], landing_data[bank][WORD*channel+:WORD]);
            end
          end
        end

        // A promised read is made in the next cycle, on every array of the bank
        if (bank_read[bank] != promised[bank]) begin
          $error("regfile: bank %0d reads %0b, promised %0b", bank, bank_read[bank],
                 promised[bank]);
        end
        if (bank_read[bank]) begin
          automatic int key = (bank << ROW_W) | int'(promised_row[bank]);
          for (int group = 0; group < GROUPS; group++) begin
            automatic int index = GROUPS * bank + group;
            if (!group_access[index] || group_row[ROW_W*index+:ROW_W] != promised_row[bank]) begin
              $error("regfile: bank %0d array %0d reads %0b row %0d, promised row %0d", bank,
                     group, group_access[index], group_row[ROW_W*index+:ROW_W],
                     promised_row[bank]);
            end
          end
          landing_data[bank]  <= contents.exists(key) ? contents[key] : '0;
          landing_known[bank] <= known.exists(key) ? known[key] : '0;
        end
        landing[bank] <= bank_read[bank];

        // Each bank makes its writes in the order they were accepted, ties by
        // writer, and no earlier than two cycles after acceptance
        if (bank_write[bank]) begin
          if (pending[bank].size() == 0) begin
            $error("regfile: bank %0d writes with no accepted write", bank);
          end else begin
            automatic write_t head = pending[bank].pop_front();
            automatic int key = (bank << ROW_W) | int'(head.row);
            if (head.mask != bank_mask[CHANNELS*bank+:CHANNELS] ||
                head.data != bank_data[VEC_W*bank+:VEC_W]) begin
              $error("regfile: bank %0d writes mask %h, expected writer %0d row %0d mask %h", bank,
                     bank_mask[CHANNELS*bank+:CHANNELS], head.writer, head.row, head.mask);
            end
            if (cycle - head.accepted < 2) begin
              $error("regfile: write of writer %0d to bank %0d made %0d cycles after acceptance",
                     head.writer, bank, cycle - head.accepted);
            end

            // Every array with an enabled channel writes the row, and no other
            for (int group = 0; group < GROUPS; group++) begin
              automatic int   index = GROUPS * bank + group;
              automatic logic enabled = |head.mask[GROUP_CHANNELS*group+:GROUP_CHANNELS];
              if (group_access[index] != enabled ||
                  (enabled && group_row[ROW_W*index+:ROW_W] != head.row)) begin
                $error("regfile: bank %0d array %0d writes %0b row %0d, expected %0b row %0d", bank,
                       group, group_access[index], group_row[ROW_W*index+:ROW_W], enabled, head.row);
              end
            end

            // Update the contents
            if (!contents.exists(key)) begin
              contents[key] = '0;
              known[key]    = '0;
            end
            for (int channel = 0; channel < CHANNELS; channel++) begin
              if (head.mask[channel]) begin
                contents[key][WORD*channel+:WORD] = head.data[WORD*channel+:WORD];
                known[key][channel] = 1'b1;
              end
            end
          end
        end else if (!bank_read[bank] && group_access[GROUPS*bank+:GROUPS] != '0) begin
          $error("regfile: bank %0d has an array enabled with no access", bank);
        end

        // A write waits at most one cycle for each write ahead of it
        for (int entry = 0; entry < pending[bank].size(); entry++) begin
          if (cycle - pending[bank][entry].accepted > WRITERS + 1) begin
            $error("regfile: write of writer %0d to bank %0d row %0d waits %0d cycles",
                   pending[bank][entry].writer, bank, pending[bank][entry].row,
                   cycle - pending[bank][entry].accepted);
          end
        end
        // The save read takes its bank ahead of the collectors' read
        promised[bank] <= (rd_req[bank] || save_on[bank]) && rd_gnt[bank];
        promised_row[bank] <= save_on[bank] ? sv_rd_row : rd_row[ROW_W*bank+:ROW_W];
      end
      for (int writer = 0; writer < WRITERS; writer++) begin
        if (wr_valid[writer] && wr_ready[writer]) begin
          automatic write_t accepted;
          accepted.row      = wr_row[ROW_W*writer+:ROW_W];
          accepted.data     = wr_data[VEC_W*writer+:VEC_W];
          accepted.mask     = wr_mask[CHANNELS*writer+:CHANNELS];
          accepted.writer   = writer;
          accepted.accepted = cycle;
          pending[wr_bank[2*writer+:2]].push_back(accepted);
        end
      end
    end
  end

  genvar g_bank;
  generate
    for (g_bank = 0; g_bank < BANKS; g_bank = g_bank + 1) begin : g_banks
      // A bank promises a read exactly when no accepted write waits for it,
      // so writes win and a read never passes an earlier write. The sampled
      // rst_n is repeated because disable iff sees the value after the edge.
      a_promise_when_free :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          rst_n |-> (rd_gnt[g_bank] == (waiting[g_bank] == 0)));

      c_write_read_clash :
      cover property (@(posedge clk) disable iff (in_reset) rd_req[g_bank] && !rd_gnt[g_bank]);

      c_writes_wait :
      cover property (@(posedge clk) disable iff (in_reset) waiting[g_bank] > 1);

      // A write accepted in the cycle a read is promised on its bank
      c_write_in_promise :
      cover property (@(posedge clk) disable iff (in_reset)
          rd_req[g_bank] && rd_gnt[g_bank] && accepted_on[g_bank]);
    end
  endgenerate

  // Save read port: the request holds until promised, and is promised
  // within the bound whatever the collectors and writers do
  a_save_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      sv_rd_req && !rd_gnt[sv_rd_bank] |=> sv_rd_req && $stable(
      sv_rd_bank
  ) && $stable(
      sv_rd_row
  ));
  a_save_bound :
  assert property (@(posedge clk) disable iff (in_reset) save_waited <= SAVE_BOUND);
  c_save_waits :
  cover property (@(posedge clk) disable iff (in_reset) save_waited > 8);
  c_save_over_collector :
  cover property (@(posedge clk) disable iff (in_reset)
      sv_rd_req && rd_gnt[sv_rd_bank] && rd_req[sv_rd_bank]);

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
    .rd_row(rd_row),
    .rd_gnt(rd_gnt),
    .rd_data(rd_data),
    .sv_rd_req(sv_rd_req),
    .sv_rd_bank(sv_rd_bank),
    .sv_rd_row(sv_rd_row),
    .bank_write({
      |write_mask_reg[3], |write_mask_reg[2], |write_mask_reg[1], |write_mask_reg[0]
    }),
    .bank_read({
      access_reg[12] & ~|write_mask_reg[3],
      access_reg[8] & ~|write_mask_reg[2],
      access_reg[4] & ~|write_mask_reg[1],
      access_reg[0] & ~|write_mask_reg[0]
    }),
    .group_access(access_reg),
    .group_row({
      access_row_reg[15],
      access_row_reg[14],
      access_row_reg[13],
      access_row_reg[12],
      access_row_reg[11],
      access_row_reg[10],
      access_row_reg[9],
      access_row_reg[8],
      access_row_reg[7],
      access_row_reg[6],
      access_row_reg[5],
      access_row_reg[4],
      access_row_reg[3],
      access_row_reg[2],
      access_row_reg[1],
      access_row_reg[0]
    }),
    .bank_data({write_data_reg[3], write_data_reg[2], write_data_reg[1], write_data_reg[0]}),
    .bank_mask({write_mask_reg[3], write_mask_reg[2], write_mask_reg[1], write_mask_reg[0]})
);
