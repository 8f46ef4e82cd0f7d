// Instruction fetch and cache

`include "ceu_defs.vh"

module ceu_ifetch #(
    parameter VARIANT = `CEU_VARIANT_G
) (
    input  wire                             clk,
    input  wire                             rst_n,
    output wire                             m_axi_ifetch_arvalid,
    input  wire                             m_axi_ifetch_arready,
    output wire [         `CEU_IF_ID_W-1:0] m_axi_ifetch_arid,
    output wire [      `CEU_AXI_ADDR_W-1:0] m_axi_ifetch_araddr,
    output wire [                      7:0] m_axi_ifetch_arlen,
    output wire [                      2:0] m_axi_ifetch_arsize,
    output wire [                      1:0] m_axi_ifetch_arburst,
    output wire                             m_axi_ifetch_arlock,
    output wire [                      3:0] m_axi_ifetch_arcache,
    output wire [                      2:0] m_axi_ifetch_arprot,
    output wire [                      3:0] m_axi_ifetch_arqos,
    output wire [      `CEU_AXI_USER_W-1:0] m_axi_ifetch_aruser,
    input  wire                             m_axi_ifetch_rvalid,
    output wire                             m_axi_ifetch_rready,
    input  wire [         `CEU_IF_ID_W-1:0] m_axi_ifetch_rid,
    input  wire [       `CEU_IF_DATA_W-1:0] m_axi_ifetch_rdata,
    // Only rresp[1] is read, because an instruction fetch never expects EXOKAY
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                      1:0] m_axi_ifetch_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                             m_axi_ifetch_rlast,
    input  wire                             launch_valid,
    input  wire [          `CEU_SLOT_W-1:0] launch_slot,
    // PC bits 3:0 are ignored, because instructions are 16-byte aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            `CEU_PC_W-1:0] launch_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                             redirect_valid,
    input  wire [          `CEU_SLOT_W-1:0] redirect_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            `CEU_PC_W-1:0] redirect_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                             free_valid,
    input  wire [          `CEU_SLOT_W-1:0] free_slot,
    input  wire [           `CEU_WARPS-1:0] warp_valid,
    input  wire [`CEU_WARPS*`CEU_CTX_W-1:0] warp_ctx,
    input  wire [      `CEU_CONTEXTS*2-1:0] ctx_state,
    input  wire [        `CEU_CONTEXTS-1:0] ctx_stop,
    input  wire [         `CEU_WARPS*2-1:0] ibuf_count,
    output wire                             fetch_valid,
    output wire [          `CEU_SLOT_W-1:0] fetch_slot,
    output wire [            `CEU_PC_W-1:0] fetch_pc,
    output wire [       2*`CEU_INSTR_W-1:0] fetch_instr,
    output wire                             fetch_second,
    output wire                             fetch_error,
    input  wire [        `CEU_CONTEXTS-1:0] inval_req,
    output wire [        `CEU_CONTEXTS-1:0] inval_busy,
    output wire [        `CEU_CONTEXTS-1:0] ctx_busy,
    output wire [        `CEU_CONTEXTS-1:0] fetch_busy,
    output wire [ `CEU_WARPS*`CEU_PC_W-1:0] warp_pc
);

  // Register the block's reset at its edge
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  // Sizes
  localparam WARPS = `CEU_WARPS;
  localparam SLOT_W = `CEU_SLOT_W;
  localparam CTXS = `CEU_CONTEXTS;
  localparam CTX_W = `CEU_CTX_W;
  localparam INSTR_W = `CEU_INSTR_W;
  localparam BEAT_W = `CEU_IF_DATA_W;
  localparam ID_W = `CEU_IF_ID_W;
  localparam FILLS = 1 << ID_W;
  localparam WAYS = 4;
  localparam WAY_W = 2;
  localparam SETS = 64;
  localparam SET_W = 6;
  localparam LINES = SETS * WAYS;
  localparam OFFSET_W = 6;
  localparam LINE_W = `CEU_PC_W - OFFSET_W;
  localparam TAG_W = LINE_W - SET_W;
  localparam TAGS_W = WAYS * TAG_W;
  localparam QPC_W = `CEU_PC_W - 4;
  localparam WORD_W = 2 * INSTR_W;
  localparam WORD_SLICES = WORD_W / 32;
  localparam RAM_DEPTH = 2 * SETS;
  localparam RAM_ADDR_W = SET_W + 1;
  localparam BEATS = 4;

  // Warp fetch states
  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_IDLE = 3'd1;
  localparam [2:0] ST_LOOKUP = 3'd2;
  localparam [2:0] ST_MISS = 3'd3;
  localparam [2:0] ST_SENT = 3'd4;
  localparam [2:0] ST_STOP = 3'd5;

  // Read burst: one line as four 16-byte INCR beats. The request is a normal
  // non-cacheable modifiable read, and arprot marks an unprivileged,
  // non-secure instruction access.
  localparam [7:0] AR_LEN = BEATS - 1;
  localparam [2:0] AR_SIZE = 3'd4;
  localparam [1:0] AR_BURST_INCR = 2'b01;
  localparam [3:0] AR_CACHE = 4'b0010;
  localparam [2:0] AR_PROT = 3'b110;
  localparam [3:0] AR_QOS = 4'b0000;

  integer w;
  integer m;
  integer i;
  integer c;
  integer v;
  genvar way;

  // Warp state
  reg [       2:0] state_reg         [0:WARPS-1];
  reg [ QPC_W-1:0] pc_reg            [0:WARPS-1];
  reg              err_pending_reg   [0:WARPS-1];
  reg [  ID_W-1:0] wait_id_reg       [0:WARPS-1];
  reg [SLOT_W-1:0] last_pick_reg;

  // Cache valid bits and line contexts, all in flops
  reg [ CTX_W-1:0] line_ctx_reg      [0:LINES-1];
  reg [ LINES-1:0] line_valid_reg;
  reg [ WAY_W-1:0] victim_reg        [ 0:SETS-1];

  // Outstanding fills, indexed by AXI ID
  reg [ FILLS-1:0] fill_valid_reg;
  reg [ FILLS-1:0] fill_sent_reg;
  reg [ FILLS-1:0] fill_drop_reg;
  reg [ FILLS-1:0] fill_err_reg;
  reg [LINE_W-1:0] fill_line_reg     [0:FILLS-1];
  reg [ CTX_W-1:0] fill_ctx_reg      [0:FILLS-1];
  reg [ WAY_W-1:0] fill_way_reg      [0:FILLS-1];
  reg [       1:0] fill_beat_reg     [0:FILLS-1];

  // Read request register
  reg              ar_valid_reg;
  reg [  ID_W-1:0] ar_id_reg;
  reg [LINE_W-1:0] ar_line_reg;
  reg [ CTX_W-1:0] ar_ctx_reg;

  // Read beat as taken from the bus, then as written to the data RAM
  reg              rx_valid_reg;
  reg [  ID_W-1:0] rx_id_reg;
  reg [BEAT_W-1:0] rx_data_reg;
  reg              rx_err_reg;
  reg              rx_last_reg;
  reg              beat_valid_reg;
  reg [  ID_W-1:0] beat_id_reg;
  reg [BEAT_W-1:0] beat_data_reg;
  reg              beat_err_reg;
  reg              beat_last_reg;

  // Invalidation
  reg [  CTXS-1:0] inval_pending_reg;

  // Data RAM access stage
  reg              s0_valid_reg;
  reg [SLOT_W-1:0] s0_slot_reg;
  reg [ QPC_W-1:0] s0_pc_reg;
  reg [ CTX_W-1:0] s0_ctx_reg;
  reg              s0_err_reg;

  // Lookup stage
  reg              s1_valid_reg;
  reg [SLOT_W-1:0] s1_slot_reg;
  reg [ QPC_W-1:0] s1_pc_reg;
  reg [ QPC_W-1:0] s1_next_pc_reg;
  reg [LINE_W-1:0] s1_next_line_reg;
  reg [ CTX_W-1:0] s1_ctx_reg;
  reg              s1_err_reg;

  // Fetch return
  reg              out_valid_reg;
  reg              out_cancel_reg;
  reg [SLOT_W-1:0] out_slot_reg;
  reg [ QPC_W-1:0] out_pc_reg;
  reg [WORD_W-1:0] out_instr_reg;
  reg              out_second_reg;
  reg              out_error_reg;

  // Per-warp events of this cycle
  reg [ WARPS-1:0] warp_event;
  reg [ WARPS-1:0] eligible;
  reg [ WARPS-1:0] eligible_high;
  reg              pick_fire;
  reg [SLOT_W-1:0] pick_slot;

  // Decode slot numbers into one bit per warp
  function [WARPS-1:0] slot_bit;
    input valid;
    input [SLOT_W-1:0] slot;
    begin
      slot_bit = {{(WARPS - 1) {1'b0}}, valid} << slot;
    end
  endfunction

  wire [WARPS-1:0] launch_bits = slot_bit(launch_valid, launch_slot);
  wire [WARPS-1:0] redirect_bits = slot_bit(redirect_valid, redirect_slot);
  wire [WARPS-1:0] free_bits = slot_bit(free_valid, free_slot);
  wire [WARPS-1:0] pick_bits;
  wire [WARPS-1:0] s1_bits;
  wire [WARPS-1:0] out_bits;

  always @* begin
    warp_event = launch_bits | redirect_bits | free_bits;
  end

  // Register what the warp inputs allow
  // The pick addresses the data RAMs through registers, so it is made from
  // registers alone. An empty buffer stays empty while its warp is idle, and
  // a launch, redirect or free in the pick cycle drops the pick after it.
  reg [WARPS-1:0] warp_ready_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      warp_ready_reg <= {WARPS{1'b0}};
    end else begin
      for (w = 0; w < WARPS; w = w + 1) begin
        warp_ready_reg[w] <= warp_valid[w] &&
            (ctx_state[2*warp_ctx[CTX_W*w+:CTX_W]+:2] == `CEU_CTX_ENABLED) &&
            !ctx_stop[warp_ctx[CTX_W*w+:CTX_W]] && (ibuf_count[2*w+:2] == 2'd0);
      end
    end
  end

  // Find the warps that may fetch
  always @* begin
    for (w = 0; w < WARPS; w = w + 1) begin
      eligible[w] = (state_reg[w] == ST_IDLE) && warp_ready_reg[w];
      eligible_high[w] = eligible[w] && (w[SLOT_W-1:0] > last_pick_reg);
    end
  end

  // Pick round robin after the last warp served, the data RAM permitting
  // The pick reads the RAM in the next cycle, which a beat taken in this
  // cycle claims for its write.
  always @* begin
    pick_slot = {SLOT_W{1'b0}};
    for (w = WARPS - 1; w >= 0; w = w - 1) begin
      if (eligible[w]) begin
        pick_slot = w[SLOT_W-1:0];
      end
    end
    for (w = WARPS - 1; w >= 0; w = w - 1) begin
      if (eligible_high[w]) begin
        pick_slot = w[SLOT_W-1:0];
      end
    end
    pick_fire = (|eligible) && !rx_valid_reg;
  end

  assign pick_bits = slot_bit(pick_fire, pick_slot);
  assign s1_bits   = slot_bit(s1_valid_reg, s1_slot_reg);
  assign out_bits  = slot_bit(out_valid_reg && !out_cancel_reg, out_slot_reg);

  wire [QPC_W-1:0] pick_pc = pc_reg[pick_slot];
  wire [CTX_W-1:0] pick_ctx = warp_ctx[CTX_W*pick_slot+:CTX_W];

  // Data RAMs, one per way, each word a 32-byte half line
  // Every way takes its address, enable and write enables from registers of
  // its own, loaded a cycle ahead, because one net from the pick to all 32
  // macros would take most of the period.
  wire [WAY_W-1:0] rx_way = fill_way_reg[rx_id_reg];
  wire [1:0] rx_index = fill_beat_reg[rx_id_reg];
  wire [SET_W-1:0] rx_set = fill_line_reg[rx_id_reg][SET_W-1:0];
  wire [RAM_ADDR_W-1:0] read_addr = pick_pc[OFFSET_W-4+SET_W-1:OFFSET_W-5];
  wire [RAM_ADDR_W-1:0] write_addr = {rx_set, rx_index[1]};
  wire [WORD_SLICES-1:0] write_slices = rx_index[0] ?
      {{(WORD_SLICES / 2) {1'b1}}, {(WORD_SLICES / 2) {1'b0}}} :
      {{(WORD_SLICES / 2) {1'b0}}, {(WORD_SLICES / 2) {1'b1}}};
  wire [WAY_W-1:0] beat_way = fill_way_reg[beat_id_reg];
  wire [SET_W-1:0] beat_set = fill_line_reg[beat_id_reg][SET_W-1:0];
  wire [SET_W+WAY_W-1:0] beat_entry = {beat_set, beat_way};
  wire [WAYS*WORD_W-1:0] way_rdata;

  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      reg                    ram_en_reg;
      reg  [WORD_SLICES-1:0] ram_we_reg;
      reg  [ RAM_ADDR_W-1:0] ram_addr_reg;
      wire                   way_write = rx_valid_reg && (rx_way == way);

      // Load the next cycle's access
      always @(posedge clk) begin
        if (!rst_n_reg) begin
          ram_en_reg <= 1'b0;
          ram_we_reg <= {WORD_SLICES{1'b0}};
        end else begin
          ram_en_reg <= pick_fire || way_write;
          ram_we_reg <= way_write ? write_slices : {WORD_SLICES{1'b0}};
        end
        ram_addr_reg <= rx_valid_reg ? write_addr : read_addr;
      end

      ceu_ram_sp #(
          .DEPTH  (RAM_DEPTH),
          .WIDTH  (WORD_W),
          .SLICE_W(32),
          .ADDR_W (RAM_ADDR_W)
      ) u_data (
          .clk  (clk),
          .en   (ram_en_reg),
          .we   (ram_we_reg),
          .addr (ram_addr_reg),
          .wdata({beat_data_reg, beat_data_reg}),
          .rdata(way_rdata[WORD_W*way+:WORD_W])
      );
    end
  endgenerate

  // Ways of the line and of the next line, registered for the lookup
  wire [    TAGS_W-1:0] way_tag;
  wire [    TAGS_W-1:0] way_next_tag;
  reg  [    TAGS_W-1:0] s1_tag_reg;
  reg  [    TAGS_W-1:0] s1_next_tag_reg;
  reg  [      WAYS-1:0] s1_way_valid_reg;
  reg  [      WAYS-1:0] s1_next_way_valid_reg;
  reg  [WAYS*CTX_W-1:0] s1_way_ctx_reg;
  reg  [WAYS*CTX_W-1:0] s1_next_way_ctx_reg;

  // Compare the tags of the line and of the next line
  wire [    LINE_W-1:0] s1_line = s1_pc_reg[QPC_W-1:OFFSET_W-4];
  wire [     SET_W-1:0] s1_set = s1_line[SET_W-1:0];
  wire [    LINE_W-1:0] next_line = s1_next_line_reg;
  wire [     SET_W-1:0] next_set = next_line[SET_W-1:0];
  reg  [      WAYS-1:0] hit_way;
  reg  [      WAYS-1:0] next_hit_way;
  reg  [    WORD_W-1:0] hit_word;

  always @* begin
    hit_word = {WORD_W{1'b0}};
    for (i = 0; i < WAYS; i = i + 1) begin
      hit_way[i] = s1_way_valid_reg[i] &&
          (s1_tag_reg[TAG_W*i+:TAG_W] == s1_line[LINE_W-1:SET_W]) &&
          (s1_way_ctx_reg[CTX_W*i+:CTX_W] == s1_ctx_reg);
      next_hit_way[i] = s1_next_way_valid_reg[i] &&
          (s1_next_tag_reg[TAG_W*i+:TAG_W] == next_line[LINE_W-1:SET_W]) &&
          (s1_next_way_ctx_reg[CTX_W*i+:CTX_W] == s1_ctx_reg);
      if (hit_way[i]) begin
        hit_word = hit_word | way_rdata[WORD_W*i+:WORD_W];
      end
    end
  end

  // Match the outstanding fills and find a free one
  wire             fill_done = beat_valid_reg && beat_last_reg;
  wire             fill_done_err = beat_err_reg || fill_err_reg[beat_id_reg];
  reg  [FILLS-1:0] line_match;
  reg  [FILLS-1:0] next_match;
  reg  [ ID_W-1:0] match_id;
  reg  [ ID_W-1:0] free_id;
  reg              free_found;

  always @* begin
    match_id   = {ID_W{1'b0}};
    free_id    = {ID_W{1'b0}};
    free_found = 1'b0;
    for (m = FILLS - 1; m >= 0; m = m - 1) begin
      line_match[m] = fill_valid_reg[m] && (fill_line_reg[m] == s1_line) &&
          (fill_ctx_reg[m] == s1_ctx_reg);
      next_match[m] = fill_valid_reg[m] && (fill_line_reg[m] == next_line) &&
          (fill_ctx_reg[m] == s1_ctx_reg);
      if (line_match[m]) begin
        match_id = m[ID_W-1:0];
      end
      if (!fill_valid_reg[m]) begin
        free_id    = m[ID_W-1:0];
        free_found = 1'b1;
      end
    end
  end

  // Resolve the lookup
  // A launch, redirect or free of the warp in this cycle cancels the returned
  // pair at the output rather than here, which keeps those inputs off the
  // fill allocation. The warp's state and PC follow the event alone.
  wire s1_live = s1_valid_reg;
  wire s1_cancel = !warp_valid[s1_slot_reg] || warp_event[s1_slot_reg];
  wire s1_hit = |hit_way;
  wire s1_deliver = s1_live && (s1_err_reg || s1_hit);
  wire s1_miss = s1_live && !s1_err_reg && !s1_hit;
  wire s1_join = s1_miss && (|line_match) && !(fill_done && (beat_id_reg == match_id));
  wire s1_fill = s1_miss && !(|line_match) && free_found;
  wire s1_prefetch = s1_live && !s1_err_reg && s1_hit && !(|next_hit_way) &&
      !(|next_match) && free_found;
  wire alloc_valid = s1_fill || s1_prefetch;
  wire [LINE_W-1:0] alloc_line = s1_fill ? s1_line : next_line;
  wire [WAY_W-1:0] line_victim = victim_reg[s1_set];
  wire [WAY_W-1:0] next_victim = victim_reg[next_set];
  wire [WORD_W-1:0] s1_word = s1_pc_reg[0] ?
      {{INSTR_W{1'b0}}, hit_word[WORD_W-1:INSTR_W]} : hit_word;

  // Find control-port instructions in the returned pair
  // Only the port field of the summary is used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEU_INFO_W-1:0] out_first_info;
  wire [`CEU_INFO_W-1:0] out_second_info;
  /* verilator lint_on UNUSEDSIGNAL */

  ceu_decode_info #(
      .VARIANT(VARIANT)
  ) u_first_info (
      .instr    (out_instr_reg[INSTR_W-1:0]),
      .fetch_err(out_error_reg),
      .info     (out_first_info)
  );

  ceu_decode_info #(
      .VARIANT(VARIANT)
  ) u_second_info (
      .instr    (out_instr_reg[WORD_W-1:INSTR_W]),
      .fetch_err(1'b0),
      .info     (out_second_info)
  );

  wire out_stop = (out_first_info[`CEU_INFO_PORT] == `CEU_PORT_CTRL) ||
      (out_second_reg && (out_second_info[`CEU_INFO_PORT] == `CEU_PORT_CTRL));

  // Advance each warp
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      for (w = 0; w < WARPS; w = w + 1) begin
        state_reg[w]       <= ST_FREE;
        err_pending_reg[w] <= 1'b0;
      end
      last_pick_reg <= {SLOT_W{1'b0}};
    end else begin
      if (pick_fire) begin
        last_pick_reg <= pick_slot;
      end
      for (w = 0; w < WARPS; w = w + 1) begin
        if (free_bits[w]) begin
          state_reg[w] <= ST_FREE;
        end else if (launch_bits[w]) begin
          state_reg[w]       <= ST_IDLE;
          err_pending_reg[w] <= 1'b0;
        end else if (redirect_bits[w]) begin
          state_reg[w]       <= ST_IDLE;
          err_pending_reg[w] <= 1'b0;
        end else begin
          case (state_reg[w])
            ST_IDLE: begin
              if (pick_bits[w]) begin
                state_reg[w] <= ST_LOOKUP;
              end
            end
            ST_LOOKUP: begin
              if (s1_bits[w]) begin
                if (s1_deliver) begin
                  state_reg[w] <= ST_SENT;
                end else if (s1_join || s1_fill) begin
                  state_reg[w] <= ST_MISS;
                end else begin
                  state_reg[w] <= ST_IDLE;
                end
              end
            end
            ST_MISS: begin
              if (fill_done && (beat_id_reg == wait_id_reg[w])) begin
                state_reg[w]       <= ST_IDLE;
                err_pending_reg[w] <= fill_done_err;
              end
            end
            ST_SENT: begin
              if (out_bits[w]) begin
                if (out_stop) begin
                  state_reg[w] <= ST_STOP;
                end
              end else if (ibuf_count[2*w+:2] != 2'd0) begin
                state_reg[w] <= ST_IDLE;
              end
            end
            default: begin
              state_reg[w] <= state_reg[w];
            end
          endcase
        end
      end
    end
  end

  // Track the PC and the fill each warp waits for
  always @(posedge clk) begin
    for (w = 0; w < WARPS; w = w + 1) begin
      if (launch_bits[w]) begin
        pc_reg[w] <= launch_pc[`CEU_PC_W-1:4];
      end else if (redirect_bits[w]) begin
        pc_reg[w] <= redirect_pc[`CEU_PC_W-1:4];
      end else if (s1_deliver && !s1_err_reg && s1_bits[w]) begin
        pc_reg[w] <= s1_next_pc_reg;
      end
      if (s1_live && s1_bits[w]) begin
        wait_id_reg[w] <= s1_join ? match_id : free_id;
      end
    end
  end

  // Form the next line and the next PC during the RAM read
  // Both are registered for the lookup, because their carry chains in front
  // of the tag compare and the fill allocation missed the clock in the tops.
  wire [LINE_W-1:0] s0_line = s0_pc_reg[QPC_W-1:OFFSET_W-4];
  wire [ SET_W-1:0] s0_set = s0_line[SET_W-1:0];
  wire [LINE_W-1:0] s0_next_line = s0_line + 1'b1;
  wire [ SET_W-1:0] s0_next_set = s0_next_line[SET_W-1:0];
  wire [ QPC_W-1:0] s0_next_pc = s0_pc_reg + {{(QPC_W - 2) {1'b0}}, s0_pc_reg[0] ? 2'd1 : 2'd2};

  // Read the ways of both sets during the RAM read
  // The set index fans out to every tag, valid and context flop, so the ways
  // are read a cycle ahead of the compare, which leaves the lookup with
  // registered operands. No beat is written in the cycle after a pick, so of
  // that cycle's array updates only the invalidation is applied to the copies.
  always @(posedge clk) begin
    s1_tag_reg      <= way_tag;
    s1_next_tag_reg <= way_next_tag;
    for (v = 0; v < WAYS; v = v + 1) begin
      s1_way_ctx_reg[CTX_W*v+:CTX_W] <= line_ctx_reg[WAYS*s0_set+v];
      s1_next_way_ctx_reg[CTX_W*v+:CTX_W] <= line_ctx_reg[WAYS*s0_next_set+v];
      s1_way_valid_reg[v] <= line_valid_reg[WAYS*s0_set+v] &&
          !inval_pending_reg[line_ctx_reg[WAYS*s0_set+v]];
      s1_next_way_valid_reg[v] <= line_valid_reg[WAYS*s0_next_set+v] &&
          !inval_pending_reg[line_ctx_reg[WAYS*s0_next_set+v]];
    end
  end

  // Access and lookup stage registers
  // A launch, redirect or free of the warp in the pick cycle or while its RAM
  // read is under way drops the lookup.
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      s0_valid_reg <= 1'b0;
      s1_valid_reg <= 1'b0;
    end else begin
      s0_valid_reg <= pick_fire && !warp_event[pick_slot];
      s1_valid_reg <= s0_valid_reg && !warp_event[s0_slot_reg];
    end
    s0_slot_reg <= pick_slot;
    s0_pc_reg <= pick_pc;
    s0_ctx_reg <= pick_ctx;
    s0_err_reg <= err_pending_reg[pick_slot];
    s1_slot_reg <= s0_slot_reg;
    s1_pc_reg <= s0_pc_reg;
    s1_next_pc_reg <= s0_next_pc;
    s1_next_line_reg <= s0_next_line;
    s1_ctx_reg <= s0_ctx_reg;
    s1_err_reg <= s0_err_reg;
  end

  // Fetch return register
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      out_valid_reg  <= 1'b0;
      out_cancel_reg <= 1'b0;
      out_second_reg <= 1'b0;
      out_error_reg  <= 1'b0;
    end else begin
      out_valid_reg  <= s1_deliver;
      out_cancel_reg <= s1_cancel;
      if (s1_deliver) begin
        out_second_reg <= !s1_err_reg && !s1_pc_reg[0];
        out_error_reg  <= s1_err_reg;
      end
    end
    if (s1_deliver) begin
      out_slot_reg  <= s1_slot_reg;
      out_pc_reg    <= s1_pc_reg;
      out_instr_reg <= s1_err_reg ? {WORD_W{1'b0}} : s1_word;
    end
  end

  // Pick the lowest fill still to be requested
  reg [ID_W-1:0] send_id;
  reg            send_found;

  always @* begin
    send_id    = {ID_W{1'b0}};
    send_found = 1'b0;
    for (m = FILLS - 1; m >= 0; m = m - 1) begin
      if (fill_valid_reg[m] && !fill_sent_reg[m]) begin
        send_id    = m[ID_W-1:0];
        send_found = 1'b1;
      end
    end
  end

  // Allocate fills, send their requests and retire them
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      fill_valid_reg <= {FILLS{1'b0}};
      fill_sent_reg  <= {FILLS{1'b0}};
      fill_drop_reg  <= {FILLS{1'b0}};
      fill_err_reg   <= {FILLS{1'b0}};
      ar_valid_reg   <= 1'b0;
      for (i = 0; i < SETS; i = i + 1) begin
        victim_reg[i] <= {WAY_W{1'b0}};
      end
    end else begin
      for (m = 0; m < FILLS; m = m + 1) begin
        if (inval_req[fill_ctx_reg[m]]) begin
          fill_drop_reg[m] <= 1'b1;
        end
      end

      if (rx_valid_reg) begin
        fill_beat_reg[rx_id_reg] <= rx_index + 1'b1;
      end

      if (beat_valid_reg) begin
        if (beat_err_reg) begin
          fill_err_reg[beat_id_reg] <= 1'b1;
        end
        if (beat_last_reg) begin
          fill_valid_reg[beat_id_reg] <= 1'b0;
        end
      end

      if (alloc_valid) begin
        fill_valid_reg[free_id] <= 1'b1;
        fill_sent_reg[free_id]  <= 1'b0;
        fill_drop_reg[free_id]  <= inval_req[s1_ctx_reg] || inval_pending_reg[s1_ctx_reg];
        fill_err_reg[free_id]   <= 1'b0;
        fill_line_reg[free_id]  <= alloc_line;
        fill_ctx_reg[free_id]   <= s1_ctx_reg;
        fill_way_reg[free_id]   <= s1_fill ? line_victim : next_victim;
        fill_beat_reg[free_id]  <= 2'd0;
      end

      // Advance the victim of the allocated set
      // Both candidate sets are decoded in parallel with the tag compare, which
      // keeps the set decode off the hit path.
      for (i = 0; i < SETS; i = i + 1) begin
        if ((s1_fill && (s1_set == i[SET_W-1:0])) || (s1_prefetch && (next_set == i[SET_W-1:0]))) begin
          victim_reg[i] <= victim_reg[i] + 1'b1;
        end
      end

      if (!ar_valid_reg || m_axi_ifetch_arready) begin
        ar_valid_reg <= send_found;
        if (send_found) begin
          fill_sent_reg[send_id] <= 1'b1;
          ar_id_reg              <= send_id;
          ar_line_reg            <= fill_line_reg[send_id];
          ar_ctx_reg             <= fill_ctx_reg[send_id];
        end
      end
    end
  end

  // Register each read beat, then write it to the data RAM a cycle later
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      rx_valid_reg   <= 1'b0;
      beat_valid_reg <= 1'b0;
    end else begin
      rx_valid_reg   <= m_axi_ifetch_rvalid;
      beat_valid_reg <= rx_valid_reg;
    end
    rx_id_reg     <= m_axi_ifetch_rid;
    rx_data_reg   <= m_axi_ifetch_rdata;
    rx_err_reg    <= m_axi_ifetch_rresp[1];
    rx_last_reg   <= m_axi_ifetch_rlast;
    beat_id_reg   <= rx_id_reg;
    beat_data_reg <= rx_data_reg;
    beat_err_reg  <= rx_err_reg;
    beat_last_reg <= rx_last_reg;
  end

  // Install lines, and clear the valid bits of invalidated contexts
  wire fill_install = fill_done && !fill_done_err && !fill_drop_reg[beat_id_reg] &&
      !inval_req[fill_ctx_reg[beat_id_reg]] && !inval_pending_reg[fill_ctx_reg[beat_id_reg]];

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      line_valid_reg    <= {LINES{1'b0}};
      inval_pending_reg <= {CTXS{1'b0}};
    end else begin
      inval_pending_reg <= inval_req;
      for (i = 0; i < LINES; i = i + 1) begin
        if (inval_pending_reg[line_ctx_reg[i]]) begin
          line_valid_reg[i] <= 1'b0;
        end
      end
      if (beat_valid_reg) begin
        line_valid_reg[beat_entry] <= fill_install;
      end
    end
  end

  // Keep one tag array per way, each small enough to stay in flops
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_tag
      reg [TAG_W-1:0] tag_reg[0:SETS-1];

      always @(posedge clk) begin
        if (fill_install && (beat_way == way)) begin
          tag_reg[beat_set] <= fill_line_reg[beat_id_reg][LINE_W-1:SET_W];
        end
      end

      assign way_tag[TAG_W*way+:TAG_W] = tag_reg[s0_set];
      assign way_next_tag[TAG_W*way+:TAG_W] = tag_reg[s0_next_set];
    end
  endgenerate

  always @(posedge clk) begin
    if (fill_install) begin
      line_ctx_reg[beat_entry] <= fill_ctx_reg[beat_id_reg];
    end
  end

  // Report contexts with fills outstanding
  reg [CTXS-1:0] ctx_fill;

  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      ctx_fill[c] = 1'b0;
      for (m = 0; m < FILLS; m = m + 1) begin
        if (fill_valid_reg[m] && (fill_ctx_reg[m] == c[CTX_W-1:0])) begin
          ctx_fill[c] = 1'b1;
        end
      end
    end
  end

  // Report contexts with a fetch under way
  // A fetch is under way from its pick until its pair is in the buffer or
  // its warp stops behind a control instruction. A warp that can be picked
  // counts as well, because a stop reaches the pick a cycle late. It is
  // taken before the round robin, which keeps the pick off this output.
  // The report leaves through a register because warp_ctx is an input. Once
  // the context is stopped the report cannot rise again after it falls, so
  // the cycle of delay only postpones the save.
  reg [ CTXS-1:0] ctx_fetch;
  reg [ CTXS-1:0] fetch_busy_reg;
  reg [WARPS-1:0] warp_fetch;

  always @* begin
    for (w = 0; w < WARPS; w = w + 1) begin
      warp_fetch[w] = eligible[w] || (state_reg[w] == ST_LOOKUP) || (state_reg[w] == ST_MISS) ||
          (state_reg[w] == ST_SENT);
    end
    for (c = 0; c < CTXS; c = c + 1) begin
      ctx_fetch[c] = 1'b0;
      for (w = 0; w < WARPS; w = w + 1) begin
        if (warp_fetch[w] && (warp_ctx[CTX_W*w+:CTX_W] == c[CTX_W-1:0])) begin
          ctx_fetch[c] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      fetch_busy_reg <= {CTXS{1'b0}};
    end else begin
      fetch_busy_reg <= ctx_fetch;
    end
  end

  // Next fetch address of every warp
  genvar slot;
  generate
    for (slot = 0; slot < WARPS; slot = slot + 1) begin : g_warp_pc
      assign warp_pc[`CEU_PC_W*slot+:`CEU_PC_W] = {pc_reg[slot], 4'b0000};
    end
  endgenerate

  // Outputs, with the AXI channels closed during reset
  assign m_axi_ifetch_arvalid = ar_valid_reg && rst_n_reg;
  assign m_axi_ifetch_arid = ar_id_reg;
  assign m_axi_ifetch_araddr = {ar_line_reg, {OFFSET_W{1'b0}}};
  assign m_axi_ifetch_arlen = AR_LEN;
  assign m_axi_ifetch_arsize = AR_SIZE;
  assign m_axi_ifetch_arburst = AR_BURST_INCR;
  assign m_axi_ifetch_arlock = 1'b0;
  assign m_axi_ifetch_arcache = AR_CACHE;
  assign m_axi_ifetch_arprot = AR_PROT;
  assign m_axi_ifetch_arqos = AR_QOS;
  assign m_axi_ifetch_aruser = ar_ctx_reg;
  assign m_axi_ifetch_rready = rst_n_reg;

  assign fetch_valid = out_valid_reg && !out_cancel_reg;
  assign fetch_slot = out_slot_reg;
  assign fetch_pc = {out_pc_reg, 4'b0000};
  assign fetch_instr = out_instr_reg;
  assign fetch_second = out_second_reg;
  assign fetch_error = out_error_reg;
  assign inval_busy = inval_pending_reg;
  assign ctx_busy = ctx_fill;
  assign fetch_busy = fetch_busy_reg;

endmodule
