// Banked register file

`include "ceu_defs.vh"

module ceu_regfile (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire [              `CEU_RF_WRITERS-1:0] wr_valid,
    output wire [              `CEU_RF_WRITERS-1:0] wr_ready,
    input  wire [            `CEU_RF_WRITERS*2-1:0] wr_bank,
    input  wire [   `CEU_RF_WRITERS*`CEU_ROW_W-1:0] wr_row,
    input  wire [   `CEU_RF_WRITERS*`CEU_VEC_W-1:0] wr_data,
    input  wire [`CEU_RF_WRITERS*`CEU_CHANNELS-1:0] wr_mask,
    input  wire [                   `CEU_BANKS-1:0] rd_req,
    input  wire [        `CEU_BANKS*`CEU_ROW_W-1:0] rd_row,
    output wire [                   `CEU_BANKS-1:0] rd_gnt,
    output wire [        `CEU_BANKS*`CEU_VEC_W-1:0] rd_data,
    input  wire                                     sv_rd_req,
    input  wire [                              1:0] sv_rd_bank,
    input  wire [                   `CEU_ROW_W-1:0] sv_rd_row
);

  // Register the block's reset for this unit
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam WRITERS = `CEU_RF_WRITERS;
  localparam BANKS = `CEU_BANKS;
  localparam ROW_W = `CEU_ROW_W;
  localparam VEC_W = `CEU_VEC_W;
  localparam CHANNELS = `CEU_CHANNELS;
  localparam WORD = `CEU_DATA_W;

  // Cycles a save read waits before new writes are held off
  localparam SAVE_WAIT = 8;
  localparam SAVE_WAIT_W = 4;

  // Each bank is built as four arrays of four channels, and each array has
  // its own enable and row register, so that no address net carries the load
  // of a whole bank. An array whose channels are all disabled is not written.
  localparam GROUPS = 4;
  localparam GROUP_CHANNELS = CHANNELS / GROUPS;
  localparam GROUP_W = GROUP_CHANNELS * WORD;

  // Staged writes, one per writer
  reg     [        WRITERS-1:0] stage_valid_reg;
  reg     [                1:0] stage_bank_reg  [     0:WRITERS-1];
  reg     [          ROW_W-1:0] stage_row_reg   [     0:WRITERS-1];
  reg     [          VEC_W-1:0] stage_data_reg  [     0:WRITERS-1];
  reg     [       CHANNELS-1:0] stage_mask_reg  [     0:WRITERS-1];
  reg     [WRITERS*WRITERS-1:0] stage_older_reg;

  // Bank accesses of this cycle, which drive every macro pin
  reg     [   BANKS*GROUPS-1:0] access_reg;
  reg     [          ROW_W-1:0] access_row_reg  [0:BANKS*GROUPS-1];
  reg     [          VEC_W-1:0] write_data_reg  [       0:BANKS-1];
  reg     [       CHANNELS-1:0] write_mask_reg  [       0:BANKS-1];

  integer                       writer;
  integer                       other;
  integer                       bank;
  integer                       group;

  // Winners and bank claims of this cycle, loaded a cycle ahead so that
  // rd_gnt and wr_ready leave the unit straight from registers
  reg     [        WRITERS-1:0] win_reg;
  reg     [          BANKS-1:0] claim_reg;

  // Writes are held off while a save read has waited too long
  reg                           save_hold_reg;
  reg     [    SAVE_WAIT_W-1:0] save_wait_reg;

  // A writer is ready while its stage is empty or leaves this cycle
  wire    [        WRITERS-1:0] remain = stage_valid_reg & ~win_reg;
  wire    [        WRITERS-1:0] accept = wr_valid & wr_ready;

  assign wr_ready = ~remain & {WRITERS{!save_hold_reg}};

  // Stage contents and age order of the next cycle. A new write is younger
  // than those that stay and older than those staged later, and ties go by
  // writer number.
  reg     [        WRITERS-1:0] stage_valid_next;
  reg     [                1:0] stage_bank_next [     0:WRITERS-1];
  reg     [WRITERS*WRITERS-1:0] stage_older_next;
  always @* begin
    stage_valid_next = accept | remain;
    for (writer = 0; writer < WRITERS; writer = writer + 1) begin
      stage_bank_next[writer] = accept[writer] ? wr_bank[2*writer+:2] : stage_bank_reg[writer];
      for (other = 0; other < WRITERS; other = other + 1) begin
        if (accept[writer]) begin
          stage_older_next[WRITERS*writer+other] = remain[other] || (accept[other] && (other < writer));
        end else if (accept[other]) begin
          stage_older_next[WRITERS*writer+other] = 1'b0;
        end else begin
          stage_older_next[WRITERS*writer+other] = stage_older_reg[WRITERS*writer+other];
        end
      end
    end
  end

  // Pick the oldest staged write of every bank for the next cycle, so that
  // every bank takes its writes in the order they were accepted
  reg [WRITERS-1:0] win_next;
  reg [  BANKS-1:0] claim_next;
  always @* begin
    claim_next = {BANKS{1'b0}};
    for (writer = 0; writer < WRITERS; writer = writer + 1) begin
      win_next[writer] = stage_valid_next[writer];
      for (other = 0; other < WRITERS; other = other + 1) begin
        if ((other != writer) && stage_valid_next[other] &&
            stage_older_next[WRITERS*writer+other] &&
            (stage_bank_next[other] == stage_bank_next[writer])) begin
          win_next[writer] = 1'b0;
        end
      end
      if (stage_valid_next[writer]) begin
        claim_next[stage_bank_next[writer]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      win_reg   <= {WRITERS{1'b0}};
      claim_reg <= {BANKS{1'b0}};
    end else begin
      win_reg   <= win_next;
      claim_reg <= claim_next;
    end
  end

  // Next bank writes, taken only from the stages
  reg [   BANKS-1:0] write_next;
  reg [   ROW_W-1:0] write_row_next [0:BANKS-1];
  reg [   VEC_W-1:0] write_data_next[0:BANKS-1];
  reg [CHANNELS-1:0] write_mask_next[0:BANKS-1];
  always @* begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      write_next[bank]      = 1'b0;
      write_row_next[bank]  = {ROW_W{1'b0}};
      write_data_next[bank] = {VEC_W{1'b0}};
      write_mask_next[bank] = {CHANNELS{1'b0}};
      for (writer = 0; writer < WRITERS; writer = writer + 1) begin
        if (win_reg[writer] && (stage_bank_reg[writer] == bank[1:0])) begin
          write_next[bank]      = 1'b1;
          write_row_next[bank]  = write_row_next[bank] | stage_row_reg[writer];
          write_data_next[bank] = write_data_next[bank] | stage_data_reg[writer];
          write_mask_next[bank] = write_mask_next[bank] | stage_mask_reg[writer];
        end
      end
    end
  end

  // Promise a read only to a bank that no staged write waits for. Every
  // write is staged for at least one cycle, so the promise is known from
  // registers and the write that follows it still goes first.
  assign rd_gnt = {BANKS{rst_n_reg}} & ~claim_reg;

  // The save read takes its bank ahead of the collectors' read, which the
  // collector holds off in the same cycle
  wire [BANKS-1:0] save_bank = {{(BANKS - 1) {1'b0}}, sv_rd_req} << sv_rd_bank;
  wire [BANKS-1:0] save_next = save_bank & rd_gnt;
  wire [BANKS-1:0] read_next = (rd_req | save_bank) & rd_gnt;
  wire save_waiting = sv_rd_req && ~|save_next;

  // Count the cycles a save read waits, and once it has waited SAVE_WAIT
  // cycles take no new write until it is promised. Its bank then drains its
  // staged writes, one a cycle, so the read waits at most SAVE_WAIT +
  // WRITERS cycles.
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      save_wait_reg <= {SAVE_WAIT_W{1'b0}};
      save_hold_reg <= 1'b0;
    end else begin
      if (!save_waiting) begin
        save_wait_reg <= {SAVE_WAIT_W{1'b0}};
      end else if (save_wait_reg != SAVE_WAIT[SAVE_WAIT_W-1:0]) begin
        save_wait_reg <= save_wait_reg + 1'b1;
      end
      save_hold_reg <= save_waiting && (save_wait_reg >= SAVE_WAIT[SAVE_WAIT_W-1:0] - 1'b1);
    end
  end

  // Stage the accepted writes
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      stage_valid_reg <= {WRITERS{1'b0}};
    end else begin
      stage_valid_reg <= stage_valid_next;
    end
  end

  always @(posedge clk) begin
    for (writer = 0; writer < WRITERS; writer = writer + 1) begin
      if (accept[writer]) begin
        stage_bank_reg[writer] <= wr_bank[2*writer+:2];
        stage_row_reg[writer]  <= wr_row[ROW_W*writer+:ROW_W];
        stage_data_reg[writer] <= wr_data[VEC_W*writer+:VEC_W];
        stage_mask_reg[writer] <= wr_mask[CHANNELS*writer+:CHANNELS];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      stage_older_reg <= {(WRITERS * WRITERS) {1'b0}};
    end else begin
      stage_older_reg <= stage_older_next;
    end
  end

  // Load the bank accesses of the next cycle
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      access_reg <= {(BANKS * GROUPS) {1'b0}};
    end else begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        for (group = 0; group < GROUPS; group = group + 1) begin
          access_reg[GROUPS*bank+group] <= read_next[bank] ||
              (|write_mask_next[bank][GROUP_CHANNELS*group+:GROUP_CHANNELS]);
        end
      end
    end
  end

  always @(posedge clk) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (!rst_n_reg) begin
        write_mask_reg[bank] <= {CHANNELS{1'b0}};
      end else begin
        write_mask_reg[bank] <= write_mask_next[bank];
      end
    end
  end

  always @(posedge clk) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      write_data_reg[bank] <= write_data_next[bank];
      for (group = 0; group < GROUPS; group = group + 1) begin
        if (write_next[bank]) begin
          access_row_reg[GROUPS*bank+group] <= write_row_next[bank];
        end else if (save_next[bank]) begin
          access_row_reg[GROUPS*bank+group] <= sv_rd_row;
        end else if (read_next[bank]) begin
          access_row_reg[GROUPS*bank+group] <= rd_row[ROW_W*bank+:ROW_W];
        end
      end
    end
  end

  // Bank arrays
  genvar g_bank;
  genvar g_group;
  generate
    for (g_bank = 0; g_bank < BANKS; g_bank = g_bank + 1) begin : g_banks
      for (g_group = 0; g_group < GROUPS; g_group = g_group + 1) begin : g_groups
        localparam INDEX = GROUPS * g_bank + g_group;

        ceu_ram_sp #(
            .DEPTH  (`CEU_BANK_ROWS),
            .WIDTH  (GROUP_W),
            .SLICE_W(WORD),
            .ADDR_W (ROW_W)
        ) u_bank (
            .clk  (clk),
            .en   (access_reg[INDEX]),
            .we   (write_mask_reg[g_bank][GROUP_CHANNELS*g_group+:GROUP_CHANNELS]),
            .addr (access_row_reg[INDEX]),
            .wdata(write_data_reg[g_bank][GROUP_W*g_group+:GROUP_W]),
            .rdata(rd_data[VEC_W*g_bank+GROUP_W*g_group+:GROUP_W])
        );
      end
    end
  endgenerate

endmodule
