// L1 data cache pipeline

`include "ceu_defs.vh"

module ceu_lsu_l1 #(
    parameter SETS          = `CEU_L1_SETS,
    parameter MISS_ENTRIES  = `CEU_MISS_ENTRIES,
    parameter LOAD_SLOTS    = 2 * MISS_ENTRIES,
    parameter WRITE_ENTRIES = `CEU_WTAB_ENTRIES
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Line requests from the coalescer
    input  wire                       req_valid,
    output wire                       req_ready,
    input  wire [      `CEU_LR_W-1:0] req_bus,
    input  wire [`CEU_CONTEXTS*2-1:0] ctx_state,
    input  wire [                7:0] cfg_retry_limit,
    input  wire [  `CEU_CONTEXTS-1:0] inval_req,
    output wire [  `CEU_CONTEXTS-1:0] inval_busy,
    // Completion pieces
    output wire                       piece_valid,
    input  wire                       piece_ready,
    output wire [      `CEU_LP_W-1:0] piece_bus,
    // Read commands and responses
    output wire                       rd_cmd_valid,
    input  wire                       rd_cmd_ready,
    output wire [ `CEU_AXI_TAG_W-1:0] rd_cmd_tag,
    output wire [`CEU_AXI_ADDR_W-1:0] rd_cmd_addr,
    output wire                       rd_cmd_pair,
    output wire                       rd_cmd_excl,
    output wire [     `CEU_CTX_W-1:0] rd_cmd_ctx,
    input  wire                       rd_rsp_valid,
    output wire                       rd_rsp_ready,
    input  wire [ `CEU_AXI_TAG_W-1:0] rd_rsp_tag,
    input  wire                       rd_rsp_half,
    input  wire [    `CEU_LINE_W-1:0] rd_rsp_data,
    input  wire [                1:0] rd_rsp_resp,
    // Write commands and responses
    output wire                       wr_cmd_valid,
    input  wire                       wr_cmd_ready,
    output wire [ `CEU_AXI_TAG_W-1:0] wr_cmd_tag,
    output wire [`CEU_AXI_ADDR_W-1:0] wr_cmd_addr,
    output wire [    `CEU_LINE_W-1:0] wr_cmd_data,
    output wire [`CEU_LINE_BYTES-1:0] wr_cmd_strb,
    output wire                       wr_cmd_excl,
    output wire [     `CEU_CTX_W-1:0] wr_cmd_ctx,
    input  wire                       wr_rsp_valid,
    input  wire [ `CEU_AXI_TAG_W-1:0] wr_rsp_tag,
    input  wire [                1:0] wr_rsp_resp,
    output wire [  `CEU_CONTEXTS-1:0] ctx_busy
);

  // Register the block's reset for this unit
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam CTXS = `CEU_CONTEXTS;
  localparam CTX_W = `CEU_CTX_W;
  localparam ADDR_W = `CEU_LINE_ADDR_W;
  localparam LINE_W = `CEU_LINE_W;
  localparam CHANS = `CEU_CHANNELS;
  localparam ITAB_W = `CEU_ITAB_W;
  localparam TAG_W = `CEU_AXI_TAG_W;
  localparam SET_W = $clog2(SETS);
  localparam PAIR_W = SET_W - 1;
  localparam ENTRY_W = $clog2(MISS_ENTRIES);
  localparam LOAD_SLOT_W = $clog2(LOAD_SLOTS);
  localparam WRITE_W = $clog2(WRITE_ENTRIES);
  localparam SLOT_W = `CEU_SLOT_W;
  localparam FAULT_W = `CEU_FAULT_W;

  // Request token carried by the tag and lookup stages and the replay queue
  localparam K_KIND = 0;
  localparam K_CTX = 2;
  localparam K_SLOT = 4;
  localparam K_ITAB = 8;
  localparam K_LINE = 15;
  localparam K_MASK = 41;
  localparam K_OFFS = 57;
  localparam K_FULL = 153;
  localparam K_ENTRY = 154;
  localparam TOKEN_W = K_ENTRY + WRITE_W;

  // Queue and buffer depths
  localparam PIECES = 4;
  localparam READS = 4;
  localparam WRITES = 2;

  // Payloads of waiting loads and held writes
  localparam LOAD_PAY_W = 119;
  localparam WRITE_PAY_W = 1188;

  // Write table decisions
  localparam OP_HOLD = 3'd0;
  localparam OP_SEND = 3'd1;
  localparam OP_XBACK = 3'd3;
  localparam OP_XSEND = 3'd4;

  // Stage registers
  reg tag_valid_reg;
  reg tag_table_reg;
  reg tag_from_queue_reg;
  reg [TOKEN_W-1:0] tag_token_reg;
  reg look_valid_reg;
  reg look_table_reg;
  reg [TOKEN_W-1:0] look_token_reg;

  reg [CTXS-1:0] inval_pending_reg;
  reg recent_inval_reg;
  reg recent_fill_reg;
  reg [PAIR_W-1:0] recent_fill_pair_reg;
  reg recent_update_reg;
  reg [PAIR_W-1:0] recent_update_pair_reg;

  // Token fields of each stage
  wire [1:0] tag_kind = tag_token_reg[K_KIND+:2];
  wire [SLOT_W-1:0] tag_slot = tag_token_reg[K_SLOT+:SLOT_W];
  wire [WRITE_W-1:0] tag_entry = tag_token_reg[K_ENTRY+:WRITE_W];

  wire [1:0] look_kind = look_token_reg[K_KIND+:2];
  wire [CTX_W-1:0] look_ctx = look_token_reg[K_CTX+:CTX_W];
  wire [SLOT_W-1:0] look_slot = look_token_reg[K_SLOT+:SLOT_W];
  wire [ITAB_W-1:0] look_itab = look_token_reg[K_ITAB+:ITAB_W];
  wire [ADDR_W-1:0] look_line = look_token_reg[K_LINE+:ADDR_W];
  wire [CHANS-1:0] look_mask = look_token_reg[K_MASK+:CHANS];
  wire [95:0] look_offs = look_token_reg[K_OFFS+:96];
  wire look_full = look_token_reg[K_FULL];
  wire [WRITE_W-1:0] look_entry = look_token_reg[K_ENTRY+:WRITE_W];
  wire look_half = look_line[0];

  // Register each request ahead of the tag stage, so that the request port
  // reaches no table or stage register in the cycle it is sampled
  wire in_valid;
  // Size and last-line fields are used by the return unit only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEU_LR_W-1:0] in_bus;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CTXS-1:0] in_ctx_busy;
  wire accept;

  ceu_lsu_l1_input u_input (
      .clk       (clk),
      .rst_n     (rst_n_reg),
      .req_valid (req_valid),
      .req_ready (req_ready),
      .req_bus   (req_bus),
      .head_valid(in_valid),
      .head_bus  (in_bus),
      .head_take (accept),
      .ctx_busy  (in_ctx_busy)
  );

  wire [SLOT_W-1:0] req_slot = in_bus[`CEU_LR_SLOT];
  wire [1:0] req_kind = in_bus[`CEU_LR_KIND];

  // Unit outputs
  wire array_hit;
  wire [1:0] array_way;
  wire array_data_ok;
  wire [LINE_W-1:0] array_data;
  wire array_other_hit;
  wire [1:0] array_install_way;

  wire miss_match;
  wire [ENTRY_W-1:0] miss_entry;
  wire [1:0] miss_out;
  wire [1:0] miss_mark;
  wire [1:0] miss_wait;
  wire miss_free_valid;
  wire [ENTRY_W-1:0] miss_free_entry;
  wire miss_slot_valid;
  wire miss_lead_out;
  wire miss_lead_mark;
  wire miss_fill_wait;
  wire [LOAD_SLOT_W-1:0] miss_fill_head;
  wire [LOAD_SLOT_W-1:0] miss_fill_tail;
  wire [CTX_W-1:0] miss_lead_ctx;
  wire [ADDR_W-2:0] miss_lead_region;
  wire [LOAD_SLOT_W-1:0] miss_serve_next;
  wire [LOAD_PAY_W-1:0] miss_serve_payload;
  // Occupancy and table contents are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MISS_ENTRIES-1:0] miss_entry_valid;
  wire [LOAD_SLOTS-1:0] miss_slot_valid_vec;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CTXS-1:0] miss_ctx_busy;

  wire fill_read_valid;
  wire [LOAD_SLOT_W-1:0] fill_read_slot;
  wire fill_piece_valid;
  wire [LINE_W-1:0] fill_piece_data;
  wire fill_piece_err;
  wire [ADDR_W-1:0] fill_piece_line;
  wire [CTX_W-1:0] fill_piece_ctx;
  wire [LOAD_SLOT_W-1:0] fill_piece_slot;
  wire [CTXS-1:0] fill_ctx_busy;

  wire wtab_free_valid;
  wire [WRITE_W-1:0] wtab_free_index;
  wire [WRITE_PAY_W-1:0] wtab_payload;
  wire wtab_open_this;
  wire wtab_open_other;
  wire [1:0] wtab_cmd_seq;
  wire wtab_start_valid;
  wire [WRITE_W-1:0] wtab_start_index;
  wire wtab_start_atom;
  wire [CTX_W-1:0] wtab_start_ctx;
  wire [ADDR_W-1:0] wtab_start_line;
  wire [ITAB_W-1:0] wtab_start_itab;
  wire [CHANS-1:0] wtab_start_mask;
  wire wtab_xrd_valid;
  wire [CTX_W-1:0] wtab_xrd_ctx;
  wire [ADDR_W-1:0] wtab_xrd_line;
  wire [1:0] wtab_xrd_seq;
  wire wtab_calc_valid;
  wire [1:0] wtab_calc_seq;
  wire [CHANS-1:0] wtab_calc_mask;
  wire wtab_update_valid;
  wire [SET_W-1:0] wtab_update_set;
  wire [1:0] wtab_update_way;
  wire [1:0] wtab_update_seq;
  wire [CTX_W-1:0] wtab_update_ctx;
  wire wtab_done_valid;
  wire [ITAB_W-1:0] wtab_done_itab;
  wire [CHANS-1:0] wtab_done_mask;
  wire wtab_done_err;
  wire [FAULT_W-1:0] wtab_done_code;
  wire [ADDR_W-1:0] wtab_done_line;
  wire wtab_done_atom;
  wire [1:0] wtab_done_seq;
  wire [CTX_W-1:0] wtab_done_ctx;
  // Write table contents are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WRITE_ENTRIES-1:0] wtab_entry_used;
  wire [WRITE_ENTRIES-1:0] wtab_entry_started;
  wire [WRITE_ENTRIES*ADDR_W-1:0] wtab_entry_line_flat;
  wire [WRITE_ENTRIES*CTX_W-1:0] wtab_entry_ctx_flat;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CTXS-1:0] wtab_ctx_busy;

  // Queue level is read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CTXS-1:0] queue_ctx_busy;
  wire excl_rd_busy;
  wire piece_urgent;
  wire [CTXS-1:0] piece_ctx_busy;

  wire atom_idle;
  wire atom_done_valid;
  wire [1:0] atom_done_seq;
  wire [LINE_W-1:0] atom_write_data;
  wire [63:0] atom_write_strb;
  wire [LINE_W-1:0] atom_update_data;
  wire [7:0] atom_update_slices;
  wire [LINE_W-1:0] atom_piece_old;

  // Register the context states; a drain takes effect a cycle after it starts
  reg [2*CTXS-1:0] ctx_state_reg;
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      ctx_state_reg <= {CTXS{`CEU_CTX_DISABLED}};
    end else begin
      ctx_state_reg <= ctx_state;
    end
  end

  // Register each response line before it is used, so that no port reaches
  // the arrays in the cycle it is sampled
  reg rsp_valid_reg;
  reg [TAG_W-1:0] rsp_tag_reg;
  reg rsp_half_reg;
  reg [LINE_W-1:0] rsp_data_reg;
  reg [1:0] rsp_resp_reg;
  wire [2:0] fill_count;

  wire rsp_take = rd_rsp_valid && rd_rsp_ready;
  wire rsp_excl = rsp_tag_reg[TAG_W-1];
  wire rsp_fill = rsp_valid_reg && !rsp_excl;
  wire excl_rsp_now = rsp_valid_reg && rsp_excl;
  wire [ENTRY_W-1:0] rsp_entry = rsp_tag_reg[ENTRY_W-1:0];
  wire rsp_half = rsp_tag_reg[`CEU_MISS_ID_W] | rsp_half_reg;

  // Fill stage: the line applies a cycle after its response register. The
  // entry's address and context are read in that earlier cycle, since both
  // stay fixed while the entry has a read out. Its out and mark bits are read
  // there too, and a mark made in that cycle is added below. Waiting loads
  // are read in the fill cycle itself.
  reg fill_valid_reg;
  reg [ENTRY_W-1:0] fill_entry_reg;
  reg fill_half_reg;
  reg fill_err_reg;
  reg [ADDR_W-1:0] fill_line_reg;
  reg [CTX_W-1:0] fill_ctx_reg;
  reg [LINE_W-1:0] fill_data_reg;
  reg fill_install_reg;

  wire fill_now = fill_valid_reg;
  wire [ENTRY_W-1:0] fill_entry = fill_entry_reg;
  wire fill_half = fill_half_reg;
  wire fill_err = fill_err_reg;
  wire [ADDR_W-1:0] fill_line = fill_line_reg;
  wire [CTX_W-1:0] fill_ctx = fill_ctx_reg;
  wire install_now = fill_now && fill_install_reg;
  wire update_now = wtab_update_valid && !fill_now;
  wire [CTXS-1:0] inval_now = inval_pending_reg;

  // Take a line only when the fill buffer has room for it and the lines
  // before it in the two stages
  wire [2:0] fill_ahead = fill_count + {2'b00, rsp_valid_reg} + {2'b00, fill_valid_reg};
  assign rd_rsp_ready = !wtab_update_valid && (fill_ahead <= 3'd3);

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      rsp_valid_reg  <= 1'b0;
      rsp_tag_reg    <= {TAG_W{1'b0}};
      rsp_half_reg   <= 1'b0;
      rsp_resp_reg   <= 2'b00;
      fill_valid_reg <= 1'b0;
      fill_entry_reg <= {ENTRY_W{1'b0}};
      fill_half_reg  <= 1'b0;
      fill_err_reg   <= 1'b0;
      fill_line_reg  <= {ADDR_W{1'b0}};
      fill_ctx_reg   <= {CTX_W{1'b0}};
    end else begin
      rsp_valid_reg <= rsp_take;
      if (rsp_take) begin
        rsp_tag_reg  <= rd_rsp_tag;
        rsp_half_reg <= rd_rsp_half;
        rsp_resp_reg <= rd_rsp_resp;
      end
      fill_valid_reg <= rsp_fill;
      if (rsp_fill) begin
        fill_entry_reg <= rsp_entry;
        fill_half_reg  <= rsp_half;
        fill_err_reg   <= rsp_resp_reg[1];
        fill_line_reg  <= {miss_lead_region, rsp_half};
        fill_ctx_reg   <= miss_lead_ctx;
      end
    end
  end

  always @(posedge clk) begin
    if (rsp_take) begin
      rsp_data_reg <= rd_rsp_data;
    end
    if (rsp_fill) begin
      fill_data_reg <= rsp_data_reg;
    end
  end

  // Decide the lookup stage
  wire look_draining = (ctx_state_reg[2*look_ctx+:2] == `CEU_CTX_DRAINING);
  wire look_is_load = look_valid_reg && !look_table_reg && (look_kind == `CEU_MOP_LD);
  wire look_is_store = look_valid_reg && (look_kind == `CEU_MOP_ST);
  wire look_is_atom = look_valid_reg && (look_kind == `CEU_MOP_ATOM);
  wire [PAIR_W-1:0] look_pair = look_line[SET_W-1:1];

  // Replay on a fill of the region now, or on a fill, update or invalidation
  // of its pair of sets in the tag cycle. A fill of another region into the
  // set now is harmless, because the lookup stage uses the tags and data read
  // before it, and writes wait for a cycle without an install.
  wire                race = recent_inval_reg || (|inval_now) ||
                             (recent_fill_reg && (recent_fill_pair_reg == look_pair)) ||
                             (recent_update_reg && (recent_update_pair_reg == look_pair)) ||
                             (fill_now && miss_match && (miss_entry == fill_entry)) ||
                             (update_now && (wtab_update_set[SET_W-1:1] == look_pair));

  wire [3:0] piece_count;
  wire [2:0] rd_count;
  wire [1:0] wr_count;
  wire piece_ok = !fill_piece_valid && (piece_count < PIECES) && !piece_urgent;
  wire rd_ok = (rd_count < READS);
  wire wr_ok = (wr_count < WRITES);

  // A hit store writes its way only in a cycle without a fill or an update
  // of that way
  wire way_busy = fill_now || (update_now && (wtab_update_way == array_way));
  wire line_waits = miss_wait[look_half];
  wire store_path = !race && !line_waits && wr_ok && (!array_hit || (array_data_ok && !way_busy));

  // Serve, merge, allocate or replay a load
  wire load_drop = look_is_load && look_draining && piece_ok;
  wire load_live = look_is_load && !look_draining && !race && !wtab_open_this;
  wire load_hit = load_live && array_hit && array_data_ok && piece_ok;
  wire load_miss = load_live && !array_hit;
  wire merge_ok = miss_match && miss_out[look_half] && !miss_mark[look_half] && miss_slot_valid;
  wire add_ok = miss_match && !miss_out[look_half] && miss_slot_valid && rd_ok;
  wire alloc_ok = !miss_match && miss_free_valid && miss_slot_valid && rd_ok;
  wire miss_link = load_miss && (merge_ok || add_ok || alloc_ok);
  wire miss_add = load_miss && add_ok;
  wire miss_alloc = load_miss && alloc_ok;
  wire alloc_pair = look_full && !array_other_hit && !wtab_open_other;
  wire load_done = load_drop || load_hit || miss_link;
  wire look_replay = look_is_load && !load_done;

  // Send or hold a store or atomic. A drain does not stop them, because
  // every write accepted from the port must reach memory.
  wire store_send = look_is_store && store_path && (look_table_reg || !wtab_open_this);
  wire atom_pass = look_is_atom && look_table_reg;
  wire atom_send = atom_pass && !race && !line_waits && wr_ok && !fill_now;

  reg cmd_valid;
  reg [2:0] cmd_op;
  always @(*) begin
    cmd_valid = look_valid_reg && (look_kind != `CEU_MOP_LD);
    cmd_op = OP_HOLD;
    if (store_send) begin
      cmd_op = OP_SEND;
    end else if (atom_pass) begin
      cmd_op = atom_send ? OP_XSEND : OP_XBACK;
    end
  end

  wire                 write_sent = store_send || atom_send;
  wire    [     511:0] store_data = wtab_payload[511:0];
  wire    [      63:0] store_strb = wtab_payload[1087:1024];

  // Merge store bytes into the line read in the tag stage
  reg     [LINE_W-1:0] merged;
  reg     [       7:0] merged_slices;
  integer              byte_index;
  always @(*) begin
    for (byte_index = 0; byte_index < 64; byte_index = byte_index + 1) begin
      merged[8*byte_index+:8] = store_strb[byte_index] ? store_data[8*byte_index+:8] :
                                                         array_data[8*byte_index+:8];
    end
    for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin
      merged_slices[byte_index] = |store_strb[8*byte_index+:8];
    end
  end

  // Choose the tag stage input: a table pass, the replay queue or a new request
  wire tag_request = tag_valid_reg && !tag_table_reg;
  wire look_request = look_valid_reg && !look_table_reg;
  wire req_write = (req_kind != `CEU_MOP_LD);
  wire take_start;
  wire take_pop;
  wire take_new;
  wire tag_squash;
  wire [TOKEN_W-1:0] queue_head_token;

  ceu_lsu_l1_replay #(
      .TOKEN_W (TOKEN_W),
      .SLOT_LSB(K_SLOT),
      .CTX_LSB (K_CTX)
  ) u_replay (
      .clk           (clk),
      .rst_n         (rst_n_reg),
      .req_valid     (in_valid),
      .req_slot      (req_slot),
      .req_write     (req_write),
      .write_free    (wtab_free_valid),
      .start_valid   (wtab_start_valid),
      .tag_request   (tag_request),
      .tag_from_queue(tag_from_queue_reg),
      .tag_slot      (tag_slot),
      .tag_token     (tag_token_reg),
      .tag_squash    (tag_squash),
      .look_request  (look_request),
      .look_replay   (look_replay),
      .look_slot     (look_slot),
      .look_token    (look_token_reg),
      .take_start    (take_start),
      .take_pop      (take_pop),
      .take_new      (take_new),
      .head_token    (queue_head_token),
      .count         (queue_count),
      .ctx_busy      (queue_ctx_busy)
  );

  assign accept = in_valid && take_new;

  // Build the token of a new request or a table pass
  wire [TOKEN_W-1:0] new_token = {
    wtab_free_index,
    in_bus[`CEU_LR_FULL],
    in_bus[`CEU_LR_OFFS],
    in_bus[`CEU_LR_MASK],
    in_bus[`CEU_LR_LINE],
    in_bus[`CEU_LR_ITAB],
    req_slot,
    in_bus[`CEU_LR_CTX],
    req_kind
  };
  wire [TOKEN_W-1:0] start_token = {
    wtab_start_index,
    1'b0,
    96'd0,
    wtab_start_mask,
    wtab_start_line,
    wtab_start_itab,
    {SLOT_W{1'b0}},
    wtab_start_ctx,
    wtab_start_atom ? `CEU_MOP_ATOM : `CEU_MOP_ST
  };

  // Advance the stages
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      tag_valid_reg      <= 1'b0;
      tag_table_reg      <= 1'b0;
      tag_from_queue_reg <= 1'b0;
      look_valid_reg     <= 1'b0;
      look_table_reg     <= 1'b0;
    end else begin
      tag_valid_reg      <= take_start || take_pop || accept;
      tag_table_reg      <= take_start;
      tag_from_queue_reg <= take_pop;
      look_valid_reg     <= tag_valid_reg && !tag_squash;
      look_table_reg     <= tag_table_reg;
    end
  end

  always @(posedge clk) begin
    if (take_start) begin
      tag_token_reg <= start_token;
    end else if (take_pop) begin
      tag_token_reg <= queue_head_token;
    end else if (accept) begin
      tag_token_reg <= new_token;
    end
    look_token_reg <= tag_token_reg;
  end

  // Decide the install of the line in the response register. A write sent
  // or an invalidation in this cycle marks the line as the fill stage would
  // have seen it, so it is added here.
  wire lead_marked = (write_sent && miss_match && (miss_entry == rsp_entry) &&
                      (look_half == rsp_half)) || inval_now[miss_lead_ctx];

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      fill_install_reg <= 1'b0;
    end else begin
      fill_install_reg <= rsp_fill && !rsp_resp_reg[1] && miss_lead_out && !miss_lead_mark &&
          !lead_marked;
    end
  end

  // Record events for the next lookup
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      inval_pending_reg      <= {CTXS{1'b0}};
      recent_inval_reg       <= 1'b0;
      recent_fill_reg        <= 1'b0;
      recent_fill_pair_reg   <= {PAIR_W{1'b0}};
      recent_update_reg      <= 1'b0;
      recent_update_pair_reg <= {PAIR_W{1'b0}};
    end else begin
      inval_pending_reg      <= inval_req;
      recent_inval_reg       <= |inval_now;
      recent_fill_reg        <= fill_now;
      recent_fill_pair_reg   <= fill_line[SET_W-1:1];
      recent_update_reg      <= update_now;
      recent_update_pair_reg <= wtab_update_set[SET_W-1:1];
    end
  end

  assign inval_busy = inval_pending_reg;

  // Arrays, miss entries, fills, write table and atomics
  ceu_lsu_l1_array #(
      .SETS(SETS)
  ) u_array (
      .clk              (clk),
      .rst_n            (rst_n_reg),
      .read_valid       (tag_valid_reg),
      .read_line        (tag_token_reg[K_LINE+:ADDR_W]),
      .read_ctx         (tag_token_reg[K_CTX+:CTX_W]),
      .look_hit         (array_hit),
      .look_way         (array_way),
      .look_data_ok     (array_data_ok),
      .look_data        (array_data),
      .look_other_hit   (array_other_hit),
      .touch_valid      (load_hit),
      .touch_set        (look_line[SET_W-1:0]),
      .touch_way        (array_way),
      .store_valid      (store_send && array_hit),
      .store_set        (look_line[SET_W-1:0]),
      .store_way        (array_way),
      .store_data       (merged),
      .store_slices     (merged_slices),
      .update_valid     (update_now),
      .update_set       (wtab_update_set),
      .update_way       (wtab_update_way),
      .update_data      (atom_update_data),
      .update_slices    (atom_update_slices),
      .update_ctx       (wtab_update_ctx),
      .install_load     (rsp_fill && !rsp_resp_reg[1]),
      .install_load_line({miss_lead_region, rsp_half}),
      .install_valid    (install_now),
      .install_ctx      (fill_ctx),
      .install_data     (fill_data_reg),
      .install_way      (array_install_way),
      .inval_now        (inval_now)
  );

  ceu_lsu_miss #(
      .PAY_W  (LOAD_PAY_W),
      .ENTRIES(MISS_ENTRIES),
      .SLOTS  (LOAD_SLOTS)
  ) u_miss (
      .clk                (clk),
      .rst_n              (rst_n_reg),
      .read_ctx           (tag_token_reg[K_CTX+:CTX_W]),
      .read_region        (tag_token_reg[K_LINE+1+:ADDR_W-1]),
      .read_half          (tag_token_reg[K_LINE]),
      .look_match         (miss_match),
      .look_entry         (miss_entry),
      .look_out           (miss_out),
      .look_mark          (miss_mark),
      .look_wait          (miss_wait),
      .free_valid         (miss_free_valid),
      .free_entry         (miss_free_entry),
      .slot_free_valid    (miss_slot_valid),
      .alloc_valid        (miss_alloc),
      .alloc_pair         (alloc_pair),
      .add_valid          (miss_add),
      .link_valid         (miss_link),
      .link_payload       ({look_offs, look_mask, look_itab}),
      .mark_valid         (write_sent),
      .inval_now          (inval_now),
      .fill_valid         (fill_now),
      .fill_entry         (fill_entry),
      .fill_half          (fill_half),
      .fill_wait          (miss_fill_wait),
      .fill_head          (miss_fill_head),
      .fill_tail          (miss_fill_tail),
      .lead_entry         (rsp_entry),
      .lead_half          (rsp_half),
      .lead_out           (miss_lead_out),
      .lead_mark          (miss_lead_mark),
      .lead_ctx           (miss_lead_ctx),
      .lead_region        (miss_lead_region),
      .serve_read_valid   (fill_read_valid),
      .serve_read_slot    (fill_read_slot),
      .serve_next         (miss_serve_next),
      .serve_payload      (miss_serve_payload),
      .serve_release_valid(fill_piece_valid),
      .serve_release_slot (fill_piece_slot),
      .entry_valid        (miss_entry_valid),
      .slot_valid         (miss_slot_valid_vec),
      .ctx_busy           (miss_ctx_busy)
  );

  wire serve_allow = (piece_count <= PIECES - 2) && !piece_urgent;

  ceu_lsu_fill #(
      .SLOTS(LOAD_SLOTS)
  ) u_fill (
      .clk             (clk),
      .rst_n           (rst_n_reg),
      .push_valid      (fill_now && miss_fill_wait),
      .push_data       (fill_data_reg),
      .push_err        (fill_err),
      .push_line       (fill_line),
      .push_ctx        (fill_ctx),
      .push_head       (miss_fill_head),
      .push_tail       (miss_fill_tail),
      .count           (fill_count),
      .serve_allow     (serve_allow),
      .serve_read_valid(fill_read_valid),
      .serve_read_slot (fill_read_slot),
      .serve_next      (miss_serve_next),
      .piece_valid     (fill_piece_valid),
      .piece_data      (fill_piece_data),
      .piece_err       (fill_piece_err),
      .piece_line      (fill_piece_line),
      .piece_ctx       (fill_piece_ctx),
      .piece_slot      (fill_piece_slot),
      .ctx_busy        (fill_ctx_busy)
  );

  wire done_take;

  // The write table registers each entry's drain state itself, so it takes
  // the context states a cycle ahead of the stages and sees a drain with them
  ceu_lsu_wtab #(
      .PAY_W (WRITE_PAY_W),
      .WRITES(WRITE_ENTRIES),
      .SETS  (SETS)
  ) u_wtab (
      .clk(clk),
      .rst_n(rst_n_reg),
      .ctx_state(ctx_state),
      .cfg_retry_limit(cfg_retry_limit),
      .free_valid(wtab_free_valid),
      .free_index(wtab_free_index),
      .accept_valid(accept && req_write),
      .accept_atom(req_kind == `CEU_MOP_ATOM),
      .accept_ctx(in_bus[`CEU_LR_CTX]),
      .accept_line(in_bus[`CEU_LR_LINE]),
      .accept_itab(in_bus[`CEU_LR_ITAB]),
      .accept_mask(in_bus[`CEU_LR_MASK]),
      .accept_payload({
        in_bus[`CEU_LR_FUNC],
        in_bus[`CEU_LR_OFFS],
        in_bus[`CEU_LR_STRB],
        in_bus[`CEU_LR_DATA1],
        in_bus[`CEU_LR_DATA0]
      }),
      .tag_read_valid(tag_valid_reg && (tag_kind == `CEU_MOP_ST)),
      .tag_read_index(tag_entry),
      .read_payload(wtab_payload),
      .look_ctx(look_ctx),
      .look_line(look_line),
      .open_this(wtab_open_this),
      .open_other(wtab_open_other),
      .cmd_valid(cmd_valid),
      .cmd_index(look_entry),
      .cmd_op(cmd_op),
      .cmd_first(!look_table_reg),
      .cmd_blocked(line_waits && !race),
      .cmd_hit(array_hit),
      .cmd_way(array_way),
      .cmd_seq(wtab_cmd_seq),
      .wr_space(wr_count == 2'd0),
      .start_valid(wtab_start_valid),
      .start_index(wtab_start_index),
      .start_atom(wtab_start_atom),
      .start_ctx(wtab_start_ctx),
      .start_line(wtab_start_line),
      .start_itab(wtab_start_itab),
      .start_mask(wtab_start_mask),
      .excl_rd_busy(excl_rd_busy),
      .excl_rd_valid(wtab_xrd_valid),
      .excl_rd_ctx(wtab_xrd_ctx),
      .excl_rd_line(wtab_xrd_line),
      .excl_rd_seq(wtab_xrd_seq),
      .excl_rsp_valid(excl_rsp_now),
      .excl_rsp_seq(rsp_tag_reg[1:0]),
      .excl_rsp_resp(rsp_resp_reg),
      .calc_idle(atom_idle),
      .calc_load_valid(wtab_calc_valid),
      .calc_load_seq(wtab_calc_seq),
      .calc_load_mask(wtab_calc_mask),
      .calc_done_valid(atom_done_valid),
      .calc_done_seq(atom_done_seq),
      .wrsp_valid(wr_rsp_valid),
      .wrsp_tag(wr_rsp_tag),
      .wrsp_resp(wr_rsp_resp),
      .update_valid(wtab_update_valid),
      .update_set(wtab_update_set),
      .update_way(wtab_update_way),
      .update_seq(wtab_update_seq),
      .update_ctx(wtab_update_ctx),
      .update_take(update_now),
      .install_valid(install_now),
      .install_set(fill_line[SET_W-1:0]),
      .install_way(array_install_way),
      .fill_valid(fill_now),
      .fill_ctx(fill_ctx),
      .fill_line(fill_line),
      .done_valid(wtab_done_valid),
      .done_itab(wtab_done_itab),
      .done_mask(wtab_done_mask),
      .done_err(wtab_done_err),
      .done_code(wtab_done_code),
      .done_line(wtab_done_line),
      .done_atom(wtab_done_atom),
      .done_seq(wtab_done_seq),
      .done_ctx(wtab_done_ctx),
      .done_take(done_take),
      .entry_used(wtab_entry_used),
      .entry_started(wtab_entry_started),
      .entry_line_flat(wtab_entry_line_flat),
      .entry_ctx_flat(wtab_entry_ctx_flat),
      .ctx_busy(wtab_ctx_busy)
  );

  ceu_lsu_gatom u_gatom (
      .clk           (clk),
      .rst_n         (rst_n_reg),
      .excl_rsp_valid(excl_rsp_now && (rsp_resp_reg == `CEU_RESP_EXOKAY)),
      .excl_rsp_seq  (rsp_tag_reg[1:0]),
      .excl_rsp_data (rsp_data_reg),
      .load_valid    (wtab_calc_valid),
      .load_seq      (wtab_calc_seq),
      .load_mask     (wtab_calc_mask),
      .load_src1     (wtab_payload[511:0]),
      .load_src2     (wtab_payload[1023:512]),
      .load_offs     (wtab_payload[1183:1088]),
      .load_func     (wtab_payload[1187:1184]),
      .idle          (atom_idle),
      .done_valid    (atom_done_valid),
      .done_seq      (atom_done_seq),
      .write_seq     (wtab_cmd_seq),
      .write_data    (atom_write_data),
      .write_strb    (atom_write_strb),
      .update_seq    (wtab_update_seq),
      .update_data   (atom_update_data),
      .update_slices (atom_update_slices),
      .piece_seq     (wtab_done_seq),
      .piece_old     (atom_piece_old)
  );

  // Queue fill reads, exclusive reads and writes

  ceu_lsu_l1_cmd #(
      .ENTRY_W(ENTRY_W),
      .WRITE_W(WRITE_W)
  ) u_cmd (
      .clk         (clk),
      .rst_n       (rst_n_reg),
      .read_push   (miss_add || miss_alloc),
      .read_pair   (miss_alloc && alloc_pair),
      .read_entry  (miss_alloc ? miss_free_entry : miss_entry),
      .read_half   (look_half),
      .excl_valid  (wtab_xrd_valid),
      .excl_line   (wtab_xrd_line),
      .excl_ctx    (wtab_xrd_ctx),
      .excl_seq    (wtab_xrd_seq),
      .excl_busy   (excl_rd_busy),
      .write_push  (write_sent),
      .write_atom  (look_is_atom),
      .write_entry (look_entry),
      .write_seq   (wtab_cmd_seq),
      .store_data  (store_data),
      .store_strb  (store_strb),
      .atom_data   (atom_write_data),
      .atom_strb   (atom_write_strb),
      .look_line   (look_line),
      .look_ctx    (look_ctx),
      .rd_cmd_valid(rd_cmd_valid),
      .rd_cmd_ready(rd_cmd_ready),
      .rd_cmd_tag  (rd_cmd_tag),
      .rd_cmd_addr (rd_cmd_addr),
      .rd_cmd_pair (rd_cmd_pair),
      .rd_cmd_excl (rd_cmd_excl),
      .rd_cmd_ctx  (rd_cmd_ctx),
      .wr_cmd_valid(wr_cmd_valid),
      .wr_cmd_ready(wr_cmd_ready),
      .wr_cmd_tag  (wr_cmd_tag),
      .wr_cmd_addr (wr_cmd_addr),
      .wr_cmd_data (wr_cmd_data),
      .wr_cmd_strb (wr_cmd_strb),
      .wr_cmd_excl (wr_cmd_excl),
      .wr_cmd_ctx  (wr_cmd_ctx),
      .rd_count    (rd_count),
      .wr_count    (wr_count)
  );

  // Completion pieces

  ceu_lsu_l1_piece #(
      .SERVE_W(LOAD_PAY_W)
  ) u_piece (
      .clk         (clk),
      .rst_n       (rst_n_reg),
      .ctx_state   (ctx_state_reg),
      .fill_valid  (fill_piece_valid),
      .fill_data   (fill_piece_data),
      .fill_err    (fill_piece_err),
      .fill_line   (fill_piece_line),
      .fill_ctx    (fill_piece_ctx),
      .fill_payload(miss_serve_payload),
      .look_hit    (load_hit),
      .look_drop   (load_drop),
      .look_data   (array_data),
      .look_ctx    (look_ctx),
      .look_line   (look_line),
      .look_offs   (look_offs),
      .look_mask   (look_mask),
      .look_itab   (look_itab),
      .done_valid  (wtab_done_valid),
      .done_take   (done_take),
      .done_itab   (wtab_done_itab),
      .done_mask   (wtab_done_mask),
      .done_err    (wtab_done_err),
      .done_code   (wtab_done_code),
      .done_line   (wtab_done_line),
      .done_atom   (wtab_done_atom),
      .done_ctx    (wtab_done_ctx),
      .done_old    (atom_piece_old),
      .piece_valid (piece_valid),
      .piece_ready (piece_ready),
      .piece_bus   (piece_bus),
      .count       (piece_count),
      .urgent      (piece_urgent),
      .ctx_busy    (piece_ctx_busy)
  );

  // Report busy contexts
  reg [CTXS-1:0] stage_busy;
  always @(*) begin
    stage_busy = {CTXS{1'b0}};
    if (tag_valid_reg) begin
      stage_busy[tag_token_reg[K_CTX+:CTX_W]] = 1'b1;
    end
    if (look_valid_reg) begin
      stage_busy[look_ctx] = 1'b1;
    end
  end

  assign ctx_busy = stage_busy | in_ctx_busy | queue_ctx_busy | piece_ctx_busy | miss_ctx_busy | fill_ctx_busy |
      wtab_ctx_busy;

endmodule
