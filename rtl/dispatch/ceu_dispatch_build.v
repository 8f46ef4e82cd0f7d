// Dispatch warp build and launch

`include "ceu_defs.vh"

module ceu_dispatch_build (
    input wire clk,
    input wire rst_n,

    // Head beat of the input buffer
    input wire         head_valid,
    input wire [127:0] head_data,
    input wire         head_last,

    // Header decision
    input wire                   hdr_take,
    input wire                   hdr_drop,
    input wire                   hdr_place,
    input wire [`CEU_SLOT_W-1:0] place_slot,
    input wire [ `CEU_CTX_W-1:0] place_ctx,
    input wire [`CEU_NBLK_W-1:0] place_blocks,

    // Packet and build state
    output wire in_packet,
    output wire active,
    output wire body_take,

    // Block pool
    output wire                    pop_block,
    input  wire [`CEU_BLOCK_W-1:0] pool_block,

    // Restore writes and map entries
    input  wire [  `CEU_BANKS-1:0] rs_wait,
    input  wire [  `CEU_ROW_W-1:0] rs_row,
    input  wire [  `CEU_VEC_W-1:0] rs_data,
    output wire [  `CEU_BANKS-1:0] rs_issue,
    output wire [  `CEU_BANKS-1:0] rs_accept,
    input  wire                    map_valid,
    input  wire [ `CEU_SLOT_W-1:0] map_slot,
    input  wire [ `CEU_NBLK_W-1:0] map_index,
    input  wire [`CEU_BLOCK_W-1:0] map_block,

    // Register file write ports, writer b on bank b
    output wire [              `CEU_BANKS-1:0] rf_wr_valid,
    input  wire [              `CEU_BANKS-1:0] rf_wr_ready,
    output wire [            `CEU_BANKS*2-1:0] rf_wr_bank,
    output wire [   `CEU_BANKS*`CEU_ROW_W-1:0] rf_wr_row,
    output wire [   `CEU_BANKS*`CEU_VEC_W-1:0] rf_wr_data,
    output wire [`CEU_BANKS*`CEU_CHANNELS-1:0] rf_wr_mask,

    // Launch
    output wire                     launch_soon,
    output wire                     launch_valid,
    output wire [  `CEU_SLOT_W-1:0] launch_slot,
    output wire [   `CEU_CTX_W-1:0] launch_ctx,
    output wire [    `CEU_PC_W-1:0] launch_pc,
    output wire [`CEU_CHANNELS-1:0] launch_mask,

    // Block map of every slot
    output wire [`CEU_MAP_W-1:0] warp_map
);

  localparam SLOT_W = `CEU_SLOT_W;
  localparam CTX_W = `CEU_CTX_W;
  localparam BLOCK_W = `CEU_BLOCK_W;
  localparam NBLK_W = `CEU_NBLK_W;
  localparam MAP_ENTRIES = `CEU_MAP_ENTRIES;
  localparam BEAT_W = 10;
  localparam BEAT_MAX = 10'd1023;
  localparam BEAT_DATA_W = 128;

  // Packet receive
  reg                      in_packet_reg;
  reg                      drop_packet_reg;
  reg  [       BEAT_W-1:0] beat_count_reg;

  // Warp being built
  reg                      cur_active_reg;
  reg                      cur_rx_done_reg;
  reg  [       SLOT_W-1:0] cur_slot_reg;
  reg  [        CTX_W-1:0] cur_ctx_reg;
  reg  [    `CEU_PC_W-1:0] cur_pc_reg;
  reg  [`CEU_CHANNELS-1:0] cur_mask_reg;
  reg  [              7:0] cur_npayload_reg;
  reg  [       NBLK_W-1:0] cur_blocks_reg;
  reg  [       NBLK_W-1:0] cur_popped_reg;
  reg  [              8:0] cur_written_reg;
  reg  [              6:0] zero_row_reg     [ 0:`CEU_BANKS-1];
  reg  [      BLOCK_W-1:0] cur_map_reg      [0:MAP_ENTRIES-1];
  reg  [   `CEU_VEC_W-1:0] assembly_reg;
  reg  [   `CEU_MAP_W-1:0] warp_map_reg;

  // Register file write
  reg  [   `CEU_BANKS-1:0] wr_valid_reg;
  reg  [   `CEU_BANKS-1:0] wr_payload_reg;
  reg  [   `CEU_BANKS-1:0] wr_restore_reg;
  reg  [   `CEU_ROW_W-1:0] wr_row_reg       [ 0:`CEU_BANKS-1];
  reg  [   `CEU_VEC_W-1:0] wr_data_reg      [ 0:`CEU_BANKS-1];

  // Launch
  reg                      launch_valid_reg;
  reg  [       SLOT_W-1:0] launch_slot_reg;
  reg  [        CTX_W-1:0] launch_ctx_reg;
  reg  [    `CEU_PC_W-1:0] launch_pc_reg;
  reg  [`CEU_CHANNELS-1:0] launch_mask_reg;

  // Payload beats of the warp being built
  wire [              7:0] body_index;
  wire [              1:0] body_quarter;
  wire                     body_here;
  wire                     body_keep;
  wire                     body_commit;
  wire                     body_stall;
  wire [   `CEU_VEC_W-1:0] body_merged;
  wire [      BLOCK_W-1:0] body_block;
  wire [              1:0] body_bank;
  wire                     payload_busy;
  wire [   `CEU_BANKS-1:0] writer_free;
  wire [   `CEU_BANKS-1:0] bank_free;

  assign body_index = beat_count_reg[9:2];
  assign body_quarter = beat_count_reg[1:0];
  assign body_here = head_valid && in_packet_reg;
  assign body_keep    = !drop_packet_reg && (beat_count_reg < {cur_npayload_reg, 2'b00}) &&
      ({1'b0, body_index} < {cur_blocks_reg, 3'b000});
  assign body_commit = body_keep && ((body_quarter == 2'd3) || head_last);
  assign body_bank = body_index[1:0] + cur_slot_reg[1:0];
  assign body_stall = body_commit && (payload_busy || !bank_free[body_bank] ||
      ({1'b0, body_index[7:3]} >= cur_popped_reg));
  assign body_take = body_here && !body_stall;
  assign body_block = cur_map_reg[body_index[7:3]];

  // Merge the head beat into the register being assembled
  // Quarters above the current one read as zero, so the assembly needs no
  // clear between registers and a stalled commit leaves it untouched.
  genvar quarter;
  generate
    for (quarter = 0; quarter < 4; quarter = quarter + 1) begin : g_merge
      assign body_merged[quarter*BEAT_DATA_W+:BEAT_DATA_W] = (body_quarter == quarter) ?
          head_data : (body_quarter > quarter) ?
          assembly_reg[quarter*BEAT_DATA_W+:BEAT_DATA_W] : {BEAT_DATA_W{1'b0}};
    end
  endgenerate

  // Block allocation, zero fill and launch of the warp being built
  wire [                      8:0] reg_total;
  wire [           `CEU_BANKS-1:0] zero_write;
  wire [           `CEU_BANKS-1:0] zero_skip;
  wire [           `CEU_BANKS-1:0] zero_done;
  wire [                      8:0] zero_start;
  wire [`CEU_BANKS*`CEU_ROW_W-1:0] zero_row;
  wire [           `CEU_BANKS-1:0] payload_write;
  wire [           `CEU_BANKS-1:0] payload_ready;
  wire                             payload_load;
  wire                             launch_now;

  assign reg_total = {cur_blocks_reg, 3'b000};
  assign pop_block = cur_active_reg && (cur_popped_reg < cur_blocks_reg);
  assign payload_busy = |(wr_valid_reg & wr_payload_reg);
  assign writer_free = ~wr_valid_reg | rf_wr_ready;

  // Give a waiting restore write its writer ahead of the build
  assign bank_free = writer_free & ~rs_wait;
  assign rs_issue = writer_free & rs_wait;
  assign rs_accept = wr_valid_reg & wr_restore_reg & rf_wr_ready;

  // Find a payload commit held by nothing but its bank
  // A commit is written when its bank is free, so the write decision and the
  // payload register do not wait on the register file's ready.
  assign payload_load = body_here && body_commit && !payload_busy &&
      ({1'b0, body_index[7:3]} < cur_popped_reg);

  // Zero fill may run ahead of the payload above the registers it carries
  assign zero_start = ({1'b0, cur_npayload_reg} < reg_total) ? {1'b0, cur_npayload_reg} : reg_total;

  // Walk each bank's rows of the warp, one register a cycle per bank
  genvar fill_bank;
  generate
    for (fill_bank = 0; fill_bank < `CEU_BANKS; fill_bank = fill_bank + 1) begin : g_fill
      wire [1:0] offset = fill_bank[1:0] - cur_slot_reg[1:0];
      wire [8:0] fill_reg = {zero_row_reg[fill_bank], offset};
      wire       payload_here = payload_ready[fill_bank] && bank_free[fill_bank];
      wire       fill_live = cur_active_reg && !zero_done[fill_bank];
      wire       written = fill_reg < cur_written_reg;
      wire       zero_ok = (fill_reg >= zero_start) || cur_rx_done_reg;
      wire       block_ready = {1'b0, fill_reg[7:3]} < cur_popped_reg;

      assign zero_row[fill_bank*`CEU_ROW_W+:`CEU_ROW_W] = {cur_map_reg[fill_reg[7:3]], fill_reg[2]};
      assign payload_ready[fill_bank] = payload_load && (body_bank == fill_bank);
      assign payload_write[fill_bank] = payload_here;
      assign zero_done[fill_bank] = fill_reg >= reg_total;
      assign zero_skip[fill_bank] = fill_live && written;
      assign zero_write[fill_bank] = fill_live && !written && zero_ok && block_ready &&
          bank_free[fill_bank] && !payload_here;
    end
  endgenerate

  assign launch_now = cur_active_reg && cur_rx_done_reg && (&zero_done) &&
      !(|(wr_valid_reg & ~wr_restore_reg)) && (cur_popped_reg == cur_blocks_reg);

  // Receive packets
  always @(posedge clk) begin
    if (!rst_n) begin
      in_packet_reg   <= 1'b0;
      drop_packet_reg <= 1'b0;
    end else if (hdr_take) begin
      in_packet_reg   <= !head_last;
      drop_packet_reg <= hdr_drop;
    end else if (body_take) begin
      in_packet_reg <= !head_last;
    end
  end

  // Count the beats of a packet from zero
  // The count is read only inside a packet, so it is cleared outside one
  // rather than by the header decision.
  always @(posedge clk) begin
    if (!rst_n || !in_packet_reg) begin
      beat_count_reg <= {BEAT_W{1'b0}};
    end else if (body_take && (beat_count_reg != BEAT_MAX)) begin
      beat_count_reg <= beat_count_reg + 1'b1;
    end
  end

  // Build the warp
  // While no warp is built, the build state follows the head beat every
  // cycle and the placement only sets cur_active_reg, which keeps the late
  // placement off the enables of the build registers. Nothing reads them
  // while no warp is built.
  always @(posedge clk) begin
    if (!rst_n) begin
      cur_active_reg  <= 1'b0;
      cur_rx_done_reg <= 1'b0;
      cur_popped_reg  <= {NBLK_W{1'b0}};
      cur_written_reg <= 9'd0;
    end else begin
      if (!cur_active_reg) begin
        cur_active_reg  <= hdr_place;
        cur_rx_done_reg <= head_last;
        cur_popped_reg  <= {NBLK_W{1'b0}};
        cur_written_reg <= 9'd0;
      end else begin
        if (pop_block) begin
          cur_popped_reg <= cur_popped_reg + 1'b1;
        end
        if (body_take && body_commit) begin
          cur_written_reg <= {1'b0, body_index} + 9'd1;
        end
        if (body_take && head_last && !drop_packet_reg) begin
          cur_rx_done_reg <= 1'b1;
        end
        if (launch_now) begin
          cur_active_reg  <= 1'b0;
          cur_rx_done_reg <= 1'b0;
        end
      end
    end
  end

  // Capture the header and the assembled payload
  always @(posedge clk) begin
    if (!cur_active_reg) begin
      cur_slot_reg     <= place_slot;
      cur_ctx_reg      <= place_ctx;
      cur_pc_reg       <= head_data[`CEU_DH_PC];
      cur_mask_reg     <= head_data[`CEU_DH_MASK];
      cur_npayload_reg <= head_data[`CEU_DH_NPAYLOAD];
      cur_blocks_reg   <= place_blocks;
    end

    // Only a commit can stall, so a beat before it is always taken
    if (body_here && body_keep && !body_commit) begin
      assembly_reg <= body_merged;
    end
    if (pop_block) begin
      cur_map_reg[cur_popped_reg[4:0]] <= pool_block;
      warp_map_reg[(cur_slot_reg*MAP_ENTRIES+cur_popped_reg)*BLOCK_W+:BLOCK_W] <= pool_block;
    end
    if (map_valid) begin
      warp_map_reg[(map_slot*MAP_ENTRIES+map_index)*BLOCK_W+:BLOCK_W] <= map_block;
    end
  end

  // Step each bank's fill row
  integer row_bank;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (row_bank = 0; row_bank < `CEU_BANKS; row_bank = row_bank + 1) begin
        zero_row_reg[row_bank] <= 7'd0;
      end
    end else begin
      for (row_bank = 0; row_bank < `CEU_BANKS; row_bank = row_bank + 1) begin
        if (!cur_active_reg) begin
          zero_row_reg[row_bank] <= 7'd0;
        end else if (zero_write[row_bank] || zero_skip[row_bank]) begin
          zero_row_reg[row_bank] <= zero_row_reg[row_bank] + 7'd1;
        end
      end
    end
  end

  // Register file writes, the payload before the zero fill on each bank
  integer wr_bank;
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg   <= {`CEU_BANKS{1'b0}};
      wr_payload_reg <= {`CEU_BANKS{1'b0}};
      wr_restore_reg <= {`CEU_BANKS{1'b0}};
    end else begin
      for (wr_bank = 0; wr_bank < `CEU_BANKS; wr_bank = wr_bank + 1) begin
        if (rs_issue[wr_bank]) begin
          wr_valid_reg[wr_bank]   <= 1'b1;
          wr_payload_reg[wr_bank] <= 1'b0;
          wr_restore_reg[wr_bank] <= 1'b1;
        end else if (payload_write[wr_bank]) begin
          wr_valid_reg[wr_bank]   <= 1'b1;
          wr_payload_reg[wr_bank] <= 1'b1;
          wr_restore_reg[wr_bank] <= 1'b0;
        end else if (zero_write[wr_bank]) begin
          wr_valid_reg[wr_bank]   <= 1'b1;
          wr_payload_reg[wr_bank] <= 1'b0;
          wr_restore_reg[wr_bank] <= 1'b0;
        end else if (rf_wr_ready[wr_bank]) begin
          wr_valid_reg[wr_bank] <= 1'b0;
        end
      end
    end
  end

  integer data_bank;
  always @(posedge clk) begin
    // Load a free bank's row and data every cycle, even if the payload
    // commit then stalls. They are read only behind valid.
    for (data_bank = 0; data_bank < `CEU_BANKS; data_bank = data_bank + 1) begin
      if (writer_free[data_bank]) begin
        wr_row_reg[data_bank] <= rs_wait[data_bank] ? rs_row :
            payload_ready[data_bank] ? {body_block, body_index[2]} :
            zero_row[data_bank*`CEU_ROW_W+:`CEU_ROW_W];
        wr_data_reg[data_bank] <= rs_wait[data_bank] ? rs_data :
            payload_ready[data_bank] ? body_merged : {`CEU_VEC_W{1'b0}};
      end
    end
  end

  genvar out_bank;
  generate
    for (out_bank = 0; out_bank < `CEU_BANKS; out_bank = out_bank + 1) begin : g_wr_out
      assign rf_wr_valid[out_bank] = wr_valid_reg[out_bank];
      assign rf_wr_bank[out_bank*2+:2] = out_bank[1:0];
      assign rf_wr_row[out_bank*`CEU_ROW_W+:`CEU_ROW_W] = wr_row_reg[out_bank];
      assign rf_wr_data[out_bank*`CEU_VEC_W+:`CEU_VEC_W] = wr_data_reg[out_bank];
      assign rf_wr_mask[out_bank*`CEU_CHANNELS+:`CEU_CHANNELS] = {`CEU_CHANNELS{1'b1}};
    end
  endgenerate

  // Launch the warp once its registers are written
  always @(posedge clk) begin
    if (!rst_n) begin
      launch_valid_reg <= 1'b0;
    end else begin
      launch_valid_reg <= launch_now;
    end
  end

  always @(posedge clk) begin
    if (launch_now) begin
      launch_slot_reg <= cur_slot_reg;
      launch_ctx_reg  <= cur_ctx_reg;
      launch_pc_reg   <= cur_pc_reg;
      launch_mask_reg <= cur_mask_reg;
    end
  end

  assign launch_soon  = launch_now;
  assign in_packet    = in_packet_reg;
  assign active       = cur_active_reg;
  assign launch_valid = launch_valid_reg;
  assign launch_slot  = launch_slot_reg;
  assign launch_ctx   = launch_ctx_reg;
  assign launch_pc    = launch_pc_reg;
  assign launch_mask  = launch_mask_reg;
  assign warp_map     = warp_map_reg;

endmodule
