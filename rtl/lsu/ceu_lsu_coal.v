// Load-store coalescer

`include "ceu_defs.vh"

module ceu_lsu_coal (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       in_valid,
    output wire                       in_ready,
    input  wire [      `CEU_LI_W-1:0] in_bus,
    input  wire [`CEU_CONTEXTS*2-1:0] ctx_state,
    output wire                       req_valid,
    input  wire                       req_ready,
    output wire [      `CEU_LR_W-1:0] req_bus,
    output wire                       drop_valid,
    input  wire                       drop_ready,
    output wire [      `CEU_LP_W-1:0] drop_bus
);

  // Register the block's reset for this unit
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam CHANNELS = `CEU_CHANNELS;
  localparam WORD = `CEU_DATA_W;
  localparam VEC_W = `CEU_VEC_W;
  localparam LI_W = `CEU_LI_W;
  localparam LR_W = `CEU_LR_W;
  localparam LP_W = `CEU_LP_W;
  localparam LINE_W = `CEU_LINE_ADDR_W;
  localparam OFFS_W = 6;
  localparam LINE_BYTES = `CEU_LINE_BYTES;
  localparam ITAB_W = `CEU_ITAB_W;

  // ---------------------------------------------------------------------------
  // Split stage: one line per cycle, in order of each line's lowest channel
  // ---------------------------------------------------------------------------
  reg                         split_valid_reg;
  // The execution mask is taken from the input, so its copy here is not read
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [         LI_W-1:0] split_word_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [     CHANNELS-1:0] split_left_reg;

  wire    [CHANNELS*WORD-1:0] split_addr = split_word_reg[`CEU_LI_ADDR];
  wire    [   `CEU_CTX_W-1:0] split_ctx = split_word_reg[`CEU_LI_CTX];
  wire                        split_is_load = (split_word_reg[`CEU_LI_OP] == `CEU_MOP_LD);
  wire                        split_draining = (ctx_state[2*split_ctx+:2] == `CEU_CTX_DRAINING);
  wire                        split_drop = split_is_load & split_draining;

  // Find the lowest channel left and every channel on its line
  reg     [       LINE_W-1:0] lead_line;
  reg     [     CHANNELS-1:0] members;
  integer                     lead;
  integer                     member;
  always @* begin
    lead_line = {LINE_W{1'b0}};
    for (lead = CHANNELS - 1; lead >= 0; lead = lead - 1) begin
      if (split_left_reg[lead]) begin
        lead_line = split_addr[WORD*lead+OFFS_W+:LINE_W];
      end
    end
    for (member = 0; member < CHANNELS; member = member + 1) begin
      members[member] = split_left_reg[member] &
          (split_addr[WORD*member+OFFS_W+:LINE_W] == lead_line);
    end
  end

  wire [CHANNELS-1:0] split_rest = split_left_reg & ~members;
  wire split_last = ~|split_rest;

  // Complete a draining context's load channels not yet split by one drop
  // piece. Stores and atomics go on to the L1, because they must take effect.
  reg drop_valid_reg;
  reg [ITAB_W-1:0] drop_itab_reg;
  reg [CHANNELS-1:0] drop_mask_reg;

  wire build_move;
  reg build_valid_reg;
  wire build_free = ~build_valid_reg | build_move;
  wire drop_free = ~drop_valid_reg | drop_ready;
  wire split_to_build = split_valid_reg & ~split_drop & build_free;
  wire split_to_drop = split_valid_reg & split_drop & drop_free;
  wire split_done = (split_to_build & split_last) | split_to_drop;
  wire split_free = ~split_valid_reg | split_done;

  // Hold an instruction that arrives while the split stage is busy, so that the
  // input ready comes from a register and not through the line compare
  reg skid_valid_reg;
  reg [LI_W-1:0] skid_word_reg;
  wire in_take = in_valid & in_ready;
  wire split_load = split_free & (skid_valid_reg | in_take);
  wire [LI_W-1:0] next_word = skid_valid_reg ? skid_word_reg : in_bus;

  assign in_ready = ~skid_valid_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      skid_valid_reg <= 1'b0;
    end else if (skid_valid_reg) begin
      skid_valid_reg <= ~split_free;
    end else begin
      skid_valid_reg <= in_take & ~split_free;
    end
  end

  always @(posedge clk) begin
    if (in_take && !split_free) begin
      skid_word_reg <= in_bus;
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      split_valid_reg <= 1'b0;
      split_left_reg  <= {CHANNELS{1'b0}};
    end else if (split_load) begin
      split_valid_reg <= 1'b1;
      split_left_reg  <= next_word[`CEU_LI_EXEC];
    end else if (split_done) begin
      split_valid_reg <= 1'b0;
      split_left_reg  <= {CHANNELS{1'b0}};
    end else if (split_to_build) begin
      split_left_reg <= split_rest;
    end
  end

  always @(posedge clk) begin
    if (split_load) begin
      split_word_reg <= next_word;
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      drop_valid_reg <= 1'b0;
    end else if (split_to_drop) begin
      drop_valid_reg <= 1'b1;
    end else if (drop_ready) begin
      drop_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (split_to_drop) begin
      drop_itab_reg <= split_word_reg[`CEU_LI_ITAB];
      drop_mask_reg <= split_left_reg;
    end
  end

  reg [LP_W-1:0] drop_piece;
  always @* begin
    drop_piece = {LP_W{1'b0}};
    drop_piece[`CEU_LP_ITAB] = drop_itab_reg;
    drop_piece[`CEU_LP_MASK] = drop_mask_reg;
    drop_piece[`CEU_LP_ERR] = 1'b1;
    drop_piece[`CEU_LP_CODE] = `CEU_FAULT_KILL;
  end

  assign drop_valid = drop_valid_reg;
  assign drop_bus   = drop_piece;

  // ---------------------------------------------------------------------------
  // Build stage: offsets, and store data placed in the line
  // ---------------------------------------------------------------------------
  reg [1:0] build_kind_reg;
  reg [`CEU_CTX_W-1:0] build_ctx_reg;
  reg [`CEU_SLOT_W-1:0] build_slot_reg;
  reg [ITAB_W-1:0] build_itab_reg;
  reg [LINE_W-1:0] build_line_reg;
  reg [CHANNELS-1:0] build_mask_reg;
  reg [CHANNELS*OFFS_W-1:0] build_offs_reg;
  reg [2:0] build_size_reg;
  reg [3:0] build_func_reg;
  reg build_last_reg;
  reg [VEC_W-1:0] build_data0_reg;
  reg [VEC_W-1:0] build_data1_reg;

  reg [CHANNELS*OFFS_W-1:0] split_offs;
  integer offs_channel;
  always @* begin
    for (offs_channel = 0; offs_channel < CHANNELS; offs_channel = offs_channel + 1) begin
      split_offs[OFFS_W*offs_channel+:OFFS_W] =
          members[offs_channel] ? split_addr[WORD*offs_channel+:OFFS_W] : {OFFS_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      build_valid_reg <= 1'b0;
    end else if (split_to_build) begin
      build_valid_reg <= 1'b1;
    end else if (build_move) begin
      build_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (split_to_build) begin
      build_kind_reg  <= split_word_reg[`CEU_LI_OP];
      build_ctx_reg   <= split_ctx;
      build_slot_reg  <= split_word_reg[`CEU_LI_SLOT];
      build_itab_reg  <= split_word_reg[`CEU_LI_ITAB];
      build_line_reg  <= lead_line;
      build_mask_reg  <= members;
      build_offs_reg  <= split_offs;
      build_size_reg  <= split_word_reg[`CEU_LI_SIZE];
      build_func_reg  <= split_word_reg[`CEU_LI_FUNC];
      build_last_reg  <= split_last;
      build_data0_reg <= split_word_reg[`CEU_LI_DATA0];
      build_data1_reg <= split_word_reg[`CEU_LI_DATA1];
    end
  end

  // Size classes of the access
  wire size_byte = (build_size_reg == `CEU_SIZE_U8) || (build_size_reg == `CEU_SIZE_S8);
  wire size_half = (build_size_reg == `CEU_SIZE_U16) || (build_size_reg == `CEU_SIZE_S16);
  wire size_word = (build_size_reg == `CEU_SIZE_B32);

  // Repeat each channel's bytes across an 8-byte group, as the line position selects them
  reg [63:0] group[0:CHANNELS-1];
  reg [63:0] source;
  integer rep_channel;
  integer rep_byte;
  always @* begin
    for (rep_channel = 0; rep_channel < CHANNELS; rep_channel = rep_channel + 1) begin
      source = {build_data1_reg[WORD*rep_channel+:WORD], build_data0_reg[WORD*rep_channel+:WORD]};
      for (rep_byte = 0; rep_byte < 8; rep_byte = rep_byte + 1) begin
        if (size_byte) begin
          group[rep_channel][8*rep_byte+:8] = source[7:0];
        end else if (size_half) begin
          group[rep_channel][8*rep_byte+:8] = source[8*(rep_byte%2)+:8];
        end else if (size_word) begin
          group[rep_channel][8*rep_byte+:8] = source[8*(rep_byte%4)+:8];
        end else begin
          group[rep_channel][8*rep_byte+:8] = source[8*rep_byte+:8];
        end
      end
    end
  end

  // Place every byte from the highest channel that writes it
  reg [LINE_BYTES-1:0] touched;
  reg [VEC_W-1:0] placed;
  reg [OFFS_W-1:0] offset;
  reg hit;
  integer line_byte;
  integer hit_channel;
  always @* begin
    touched = {LINE_BYTES{1'b0}};
    placed  = {VEC_W{1'b0}};
    for (line_byte = 0; line_byte < LINE_BYTES; line_byte = line_byte + 1) begin
      for (hit_channel = 0; hit_channel < CHANNELS; hit_channel = hit_channel + 1) begin
        offset = build_offs_reg[OFFS_W*hit_channel+:OFFS_W];
        hit = build_mask_reg[hit_channel] && (offset[5:3] == line_byte[5:3]);
        if (size_byte) begin
          hit = hit && (offset[2:0] == line_byte[2:0]);
        end else if (size_half) begin
          hit = hit && (offset[2:1] == line_byte[2:1]);
        end else if (size_word) begin
          hit = hit && (offset[2] == line_byte[2]);
        end
        if (hit) begin
          touched[line_byte] = 1'b1;
          placed[8*line_byte+:8] = group[hit_channel][8*(line_byte%8)+:8];
        end
      end
    end
  end

  // Line request
  wire build_store = (build_kind_reg == `CEU_MOP_ST);
  wire build_atom = (build_kind_reg == `CEU_MOP_ATOM);
  wire build_load = (build_kind_reg == `CEU_MOP_LD);

  reg [LR_W-1:0] build_req;
  always @* begin
    build_req = {LR_W{1'b0}};
    build_req[`CEU_LR_KIND] = build_kind_reg;
    build_req[`CEU_LR_CTX] = build_ctx_reg;
    build_req[`CEU_LR_SLOT] = build_slot_reg;
    build_req[`CEU_LR_ITAB] = build_itab_reg;
    build_req[`CEU_LR_LINE] = build_line_reg;
    build_req[`CEU_LR_MASK] = build_mask_reg;
    build_req[`CEU_LR_OFFS] = build_offs_reg;
    build_req[`CEU_LR_SIZE] = build_size_reg;
    build_req[`CEU_LR_FUNC] = build_func_reg;
    build_req[`CEU_LR_FULL] = build_load & (&touched);
    build_req[`CEU_LR_LAST] = build_last_reg;
    if (build_store) begin
      build_req[`CEU_LR_STRB]  = touched;
      build_req[`CEU_LR_DATA0] = placed;
    end else if (build_atom) begin
      build_req[`CEU_LR_DATA0] = build_data0_reg;
      build_req[`CEU_LR_DATA1] = build_data1_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------
  reg req_valid_reg;
  reg [LR_W-1:0] req_reg;

  assign build_move = build_valid_reg & (~req_valid_reg | req_ready);

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      req_valid_reg <= 1'b0;
    end else if (build_move) begin
      req_valid_reg <= 1'b1;
    end else if (req_ready) begin
      req_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (build_move) begin
      req_reg <= build_req;
    end
  end

  assign req_valid = req_valid_reg;
  assign req_bus   = req_reg;

endmodule
