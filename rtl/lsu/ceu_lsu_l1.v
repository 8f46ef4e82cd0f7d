// L1 data cache pipeline

`include "ceu_defs.vh"

module ceu_lsu_l1 (
    input  wire                       clk,
    input  wire                       rst_n,
    // Line requests from the coalescer
    input  wire                       req_valid,
    output wire                       req_ready,
    // Size and last-line fields are used by the return unit only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `CEU_LR_W-1:0] req_bus,
    /* verilator lint_on UNUSEDSIGNAL */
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

  localparam CTXS = `CEU_CONTEXTS;
  localparam CTX_W = `CEU_CTX_W;
  localparam ADDR_W = `CEU_LINE_ADDR_W;
  localparam LINE_W = `CEU_LINE_W;
  localparam CHANS = `CEU_CHANNELS;
  localparam ITAB_W = `CEU_ITAB_W;
  localparam TAG_W = `CEU_AXI_TAG_W;
  localparam ENTRY_W = `CEU_MISS_ID_W;
  localparam SLOT_W = `CEU_SLOT_W;
  localparam FAULT_W = `CEU_FAULT_W;
  localparam WARPS = `CEU_WARPS;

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
  localparam TOKEN_W = 159;

  // Queue and buffer depths
  localparam REPLAYS = 4;
  localparam PIECES = 4;
  localparam READS = 4;
  localparam WRITES = 2;

  // Payloads of waiting loads and held writes
  localparam LOAD_PAY_W = 119;
  localparam WRITE_PAY_W = 1188;
  localparam RD_W = TAG_W + 32 + 1 + CTX_W;
  localparam WR_W = TAG_W + 32 + LINE_W + 64 + 1 + CTX_W;
  localparam PIECE_W = ITAB_W + CHANS + 2 + FAULT_W + 32 + 96 + LINE_W + CTX_W;

  // Write table decisions
  localparam OP_HOLD = 3'd0;
  localparam OP_SEND = 3'd1;
  localparam OP_DROP = 3'd2;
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

  reg [TOKEN_W-1:0] queue_token_reg[0:REPLAYS-1];
  reg [2:0] queue_count_reg;
  reg prefer_queue_reg;

  reg [CTXS-1:0] inval_pending_reg;
  reg recent_inval_reg;
  reg recent_fill_reg;
  reg [5:0] recent_fill_pair_reg;
  reg recent_update_reg;
  reg [5:0] recent_update_pair_reg;
  reg done_urgent_reg;

  reg excl_rd_pending_reg;
  reg [ADDR_W-1:0] excl_rd_line_reg;
  reg [CTX_W-1:0] excl_rd_ctx_reg;
  reg [1:0] excl_rd_seq_reg;
  reg rd_lock_reg;
  reg rd_lock_excl_reg;

  // Token fields of each stage
  wire [1:0] tag_kind = tag_token_reg[K_KIND+:2];
  wire [SLOT_W-1:0] tag_slot = tag_token_reg[K_SLOT+:SLOT_W];
  wire [6:0] tag_set = tag_token_reg[K_LINE+:7];
  wire [4:0] tag_entry = tag_token_reg[K_ENTRY+:5];

  wire [1:0] look_kind = look_token_reg[K_KIND+:2];
  wire [CTX_W-1:0] look_ctx = look_token_reg[K_CTX+:CTX_W];
  wire [SLOT_W-1:0] look_slot = look_token_reg[K_SLOT+:SLOT_W];
  wire [ITAB_W-1:0] look_itab = look_token_reg[K_ITAB+:ITAB_W];
  wire [ADDR_W-1:0] look_line = look_token_reg[K_LINE+:ADDR_W];
  wire [CHANS-1:0] look_mask = look_token_reg[K_MASK+:CHANS];
  wire [95:0] look_offs = look_token_reg[K_OFFS+:96];
  wire look_full = look_token_reg[K_FULL];
  wire [4:0] look_entry = look_token_reg[K_ENTRY+:5];
  wire look_half = look_line[0];

  wire [SLOT_W-1:0] req_slot = req_bus[`CEU_LR_SLOT];
  wire [1:0] req_kind = req_bus[`CEU_LR_KIND];

  // Unit outputs
  wire array_hit;
  wire [1:0] array_way;
  wire array_data_ok;
  wire [LINE_W-1:0] array_data;
  wire array_other_hit;
  wire [1:0] array_install_way;
  wire array_update_line_valid;

  wire miss_match;
  wire [ENTRY_W-1:0] miss_entry;
  wire [1:0] miss_out;
  wire [1:0] miss_mark;
  wire [1:0] miss_wait;
  wire miss_free_valid;
  wire [ENTRY_W-1:0] miss_free_entry;
  wire miss_slot_valid;
  wire miss_fill_out;
  wire miss_fill_mark;
  wire miss_fill_wait;
  wire [6:0] miss_fill_head;
  wire [6:0] miss_fill_tail;
  wire [CTX_W-1:0] miss_fill_ctx;
  wire [ADDR_W-2:0] miss_fill_region;
  wire [6:0] miss_serve_next;
  wire [LOAD_PAY_W-1:0] miss_serve_payload;
  // Occupancy and table contents are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEU_MISS_ENTRIES-1:0] miss_entry_valid;
  wire [127:0] miss_slot_valid_vec;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CTXS-1:0] miss_ctx_busy;

  wire fill_read_valid;
  wire [6:0] fill_read_slot;
  wire fill_piece_valid;
  wire [LINE_W-1:0] fill_piece_data;
  wire fill_piece_err;
  wire [ADDR_W-1:0] fill_piece_line;
  wire [CTX_W-1:0] fill_piece_ctx;
  wire [6:0] fill_piece_slot;
  wire [CTXS-1:0] fill_ctx_busy;

  wire wtab_free_valid;
  wire [4:0] wtab_free_index;
  wire [WRITE_PAY_W-1:0] wtab_payload;
  wire wtab_open_this;
  wire wtab_open_other;
  wire [1:0] wtab_cmd_seq;
  wire wtab_start_valid;
  wire [4:0] wtab_start_index;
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
  wire [6:0] wtab_update_set;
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
  wire [31:0] wtab_entry_used;
  wire [31:0] wtab_entry_started;
  wire [32*ADDR_W-1:0] wtab_entry_line_flat;
  wire [63:0] wtab_entry_ctx_flat;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CTXS-1:0] wtab_ctx_busy;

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
    if (!rst_n) begin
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
  wire fill_now = rsp_valid_reg && !rsp_excl;
  wire excl_rsp_now = rsp_valid_reg && rsp_excl;
  wire [ENTRY_W-1:0] fill_entry = rsp_tag_reg[ENTRY_W-1:0];
  wire fill_half = rsp_tag_reg[ENTRY_W] | rsp_half_reg;
  wire fill_err = rsp_resp_reg[1];
  wire [ADDR_W-1:0] fill_line = {miss_fill_region, fill_half};
  wire install_now = fill_now && !fill_err && miss_fill_out && !miss_fill_mark;
  wire update_now = wtab_update_valid && !rsp_valid_reg;
  wire [CTXS-1:0] inval_now = inval_pending_reg;

  // Take a line only when the fill buffer has room for it and the one before
  assign rd_rsp_ready = rst_n && !wtab_update_valid &&
                        (rsp_valid_reg ? (fill_count <= 3'd2) : (fill_count <= 3'd3));

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
      rsp_tag_reg   <= {TAG_W{1'b0}};
      rsp_half_reg  <= 1'b0;
      rsp_resp_reg  <= 2'b00;
    end else begin
      rsp_valid_reg <= rsp_take;
      if (rsp_take) begin
        rsp_tag_reg  <= rd_rsp_tag;
        rsp_half_reg <= rd_rsp_half;
        rsp_resp_reg <= rd_rsp_resp;
      end
    end
  end

  always @(posedge clk) begin
    if (rsp_take) begin
      rsp_data_reg <= rd_rsp_data;
    end
  end

  // Decide the lookup stage
  wire look_draining = (ctx_state_reg[2*look_ctx+:2] == `CEU_CTX_DRAINING);
  wire look_is_load = look_valid_reg && !look_table_reg && (look_kind == `CEU_MOP_LD);
  wire look_is_store = look_valid_reg && (look_kind == `CEU_MOP_ST);
  wire look_is_atom = look_valid_reg && (look_kind == `CEU_MOP_ATOM);
  wire [5:0] look_pair = look_line[6:1];

  // Replay on a fill of the region now, or on a fill, update or invalidation
  // of its pair of sets in the tag cycle. A fill of another region into the
  // set now is harmless, because the lookup stage uses the tags and data read
  // before it, and writes wait for a cycle without an install.
  wire                race = recent_inval_reg || (|inval_now) ||
                             (recent_fill_reg && (recent_fill_pair_reg == look_pair)) ||
                             (recent_update_reg && (recent_update_pair_reg == look_pair)) ||
                             (fill_now && miss_match && (miss_entry == fill_entry)) ||
                             (update_now && (wtab_update_set[6:1] == look_pair));

  wire [3:0] piece_count;
  wire [2:0] rd_count;
  wire [1:0] wr_count;
  wire piece_ok = !fill_piece_valid && (piece_count < PIECES) && !done_urgent_reg;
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

  // Send, hold or drop a store or atomic
  wire store_first = look_is_store && !look_table_reg;
  wire               store_send = look_is_store && store_path && (look_table_reg || (!look_draining && !wtab_open_this));
  wire atom_pass = look_is_atom && look_table_reg;
  wire atom_send = atom_pass && !look_draining && !race && !line_waits && wr_ok && !fill_now;

  reg cmd_valid;
  reg [2:0] cmd_op;
  always @(*) begin
    cmd_valid = look_valid_reg && (look_kind != `CEU_MOP_LD);
    cmd_op = OP_HOLD;
    if (look_is_store) begin
      if (store_first && look_draining) begin
        cmd_op = OP_DROP;
      end else if (store_send) begin
        cmd_op = OP_SEND;
      end
    end else if (look_is_atom) begin
      if (look_draining) begin
        cmd_op = OP_DROP;
      end else if (atom_pass) begin
        cmd_op = atom_send ? OP_XSEND : OP_XBACK;
      end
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
  wire                tag_request = tag_valid_reg && !tag_table_reg;
  wire                look_request = look_valid_reg && !look_table_reg;
  reg     [WARPS-1:0] queue_has;
  integer             queue_index;
  always @(*) begin
    queue_has = {WARPS{1'b0}};
    for (queue_index = 0; queue_index < REPLAYS; queue_index = queue_index + 1) begin
      if (queue_index < queue_count_reg) begin
        queue_has[queue_token_reg[queue_index][K_SLOT+:SLOT_W]] = 1'b1;
      end
    end
  end

  wire [SLOT_W-1:0] queue_head_slot = queue_token_reg[0][K_SLOT+:SLOT_W];
  wire tag_with_look = look_replay && tag_request && (tag_slot == look_slot);
  wire tag_behind = tag_request && !tag_from_queue_reg && queue_has[tag_slot] && !tag_with_look;
  wire tag_squash = tag_with_look || tag_behind;
  wire look_front = look_replay && queue_has[look_slot];
  wire               can_pop = (queue_count_reg != 0) &&
                               !(tag_request && (queue_head_slot == tag_slot)) &&
                               !(look_request && (queue_head_slot == look_slot));
  wire [2:0] occupancy = queue_count_reg + {2'b00, tag_request} + {2'b00, look_request};
  wire req_write = (req_kind != `CEU_MOP_LD);
  wire               can_new = rst_n && (occupancy < REPLAYS) && !queue_has[req_slot] &&
                               (!req_write || wtab_free_valid);
  wire take_start = wtab_start_valid;
  wire take_pop = !take_start && can_pop && (prefer_queue_reg || !req_valid || !can_new);
  wire take_new = !take_start && !take_pop && can_new;

  assign req_ready = take_new;
  wire                  accept = req_valid && take_new;

  // Rebuild the queue: front pushes, kept entries, back pushes
  reg     [TOKEN_W-1:0] candidate_token                [        0:7];
  reg     [        7:0] candidate_valid;
  reg     [TOKEN_W-1:0] queue_next                     [0:REPLAYS-1];
  reg     [        2:0] queue_next_count;
  integer               c_index;
  always @(*) begin
    candidate_valid = 8'd0;
    for (c_index = 0; c_index < 8; c_index = c_index + 1) begin
      candidate_token[c_index] = tag_token_reg;
    end
    if (look_front) begin
      candidate_valid[0] = 1'b1;
      candidate_token[0] = look_token_reg;
      candidate_valid[1] = tag_with_look;
    end
    for (c_index = 0; c_index < 3; c_index = c_index + 1) begin
      candidate_token[2+c_index] = queue_token_reg[c_index+(take_pop?1 : 0)];
      candidate_valid[2+c_index] = (c_index + (take_pop ? 1 : 0)) < queue_count_reg;
    end
    candidate_token[5] = queue_token_reg[3];
    candidate_valid[5] = !take_pop && (queue_count_reg == 3'd4);
    if (look_replay && !look_front) begin
      candidate_valid[6] = 1'b1;
      candidate_token[6] = look_token_reg;
    end
    candidate_valid[7] = tag_behind || (tag_with_look && !look_front);

    queue_next_count   = 3'd0;
    for (c_index = 0; c_index < REPLAYS; c_index = c_index + 1) begin
      queue_next[c_index] = queue_token_reg[c_index];
    end
    for (c_index = 0; c_index < 8; c_index = c_index + 1) begin
      if (candidate_valid[c_index] && (queue_next_count < REPLAYS)) begin
        queue_next[queue_next_count[1:0]] = candidate_token[c_index];
        queue_next_count = queue_next_count + 3'd1;
      end
    end
  end

  // Build the token of a new request or a table pass
  wire [TOKEN_W-1:0] new_token = {
    wtab_free_index,
    req_bus[`CEU_LR_FULL],
    req_bus[`CEU_LR_OFFS],
    req_bus[`CEU_LR_MASK],
    req_bus[`CEU_LR_LINE],
    req_bus[`CEU_LR_ITAB],
    req_slot,
    req_bus[`CEU_LR_CTX],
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
    if (!rst_n) begin
      tag_valid_reg      <= 1'b0;
      tag_table_reg      <= 1'b0;
      tag_from_queue_reg <= 1'b0;
      look_valid_reg     <= 1'b0;
      look_table_reg     <= 1'b0;
      queue_count_reg    <= 3'd0;
      prefer_queue_reg   <= 1'b0;
    end else begin
      tag_valid_reg      <= take_start || take_pop || accept;
      tag_table_reg      <= take_start;
      tag_from_queue_reg <= take_pop;
      look_valid_reg     <= tag_valid_reg && !tag_squash;
      look_table_reg     <= tag_table_reg;
      queue_count_reg    <= queue_next_count;
      if (take_pop || accept) begin
        prefer_queue_reg <= accept;
      end
    end
  end

  always @(posedge clk) begin
    if (take_start) begin
      tag_token_reg <= start_token;
    end else if (take_pop) begin
      tag_token_reg <= queue_token_reg[0];
    end else if (accept) begin
      tag_token_reg <= new_token;
    end
    look_token_reg <= tag_token_reg;
    for (queue_index = 0; queue_index < REPLAYS; queue_index = queue_index + 1) begin
      queue_token_reg[queue_index] <= queue_next[queue_index];
    end
  end

  // Record events for the next lookup
  always @(posedge clk) begin
    if (!rst_n) begin
      inval_pending_reg      <= {CTXS{1'b0}};
      recent_inval_reg       <= 1'b0;
      recent_fill_reg        <= 1'b0;
      recent_fill_pair_reg   <= 6'd0;
      recent_update_reg      <= 1'b0;
      recent_update_pair_reg <= 6'd0;
    end else begin
      inval_pending_reg      <= inval_req;
      recent_inval_reg       <= |inval_now;
      recent_fill_reg        <= fill_now;
      recent_fill_pair_reg   <= fill_line[6:1];
      recent_update_reg      <= update_now;
      recent_update_pair_reg <= wtab_update_set[6:1];
    end
  end

  assign inval_busy = inval_pending_reg;

  // Arrays, miss entries, fills, write table and atomics
  ceu_lsu_l1_array u_array (
      .clk              (clk),
      .rst_n            (rst_n),
      .read_valid       (tag_valid_reg),
      .read_set         (tag_set),
      .look_line        (look_line),
      .look_ctx         (look_ctx),
      .look_hit         (array_hit),
      .look_way         (array_way),
      .look_data_ok     (array_data_ok),
      .look_data        (array_data),
      .look_other_hit   (array_other_hit),
      .touch_valid      (load_hit),
      .touch_set        (look_line[6:0]),
      .touch_way        (array_way),
      .store_valid      (store_send && array_hit),
      .store_set        (look_line[6:0]),
      .store_way        (array_way),
      .store_data       (merged),
      .store_slices     (merged_slices),
      .update_valid     (update_now && array_update_line_valid),
      .update_set       (wtab_update_set),
      .update_way       (wtab_update_way),
      .update_data      (atom_update_data),
      .update_slices    (atom_update_slices),
      .update_ctx       (wtab_update_ctx),
      .update_line_valid(array_update_line_valid),
      .install_valid    (install_now),
      .install_line     (fill_line),
      .install_ctx      (miss_fill_ctx),
      .install_data     (rsp_data_reg),
      .install_way      (array_install_way),
      .inval_now        (inval_now)
  );

  ceu_lsu_miss #(
      .PAY_W(LOAD_PAY_W)
  ) u_miss (
      .clk                (clk),
      .rst_n              (rst_n),
      .look_ctx           (look_ctx),
      .look_region        (look_line[ADDR_W-1:1]),
      .look_half          (look_half),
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
      .fill_out           (miss_fill_out),
      .fill_mark          (miss_fill_mark),
      .fill_wait          (miss_fill_wait),
      .fill_head          (miss_fill_head),
      .fill_tail          (miss_fill_tail),
      .fill_ctx           (miss_fill_ctx),
      .fill_region        (miss_fill_region),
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

  wire serve_allow = (piece_count <= PIECES - 2) && !done_urgent_reg;

  ceu_lsu_fill u_fill (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid      (fill_now && miss_fill_wait),
      .push_data       (rsp_data_reg),
      .push_err        (fill_err),
      .push_line       (fill_line),
      .push_ctx        (miss_fill_ctx),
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

  ceu_lsu_wtab #(
      .PAY_W(WRITE_PAY_W)
  ) u_wtab (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_state(ctx_state_reg),
      .cfg_retry_limit(cfg_retry_limit),
      .free_valid(wtab_free_valid),
      .free_index(wtab_free_index),
      .accept_valid(accept && req_write),
      .accept_atom(req_kind == `CEU_MOP_ATOM),
      .accept_ctx(req_bus[`CEU_LR_CTX]),
      .accept_line(req_bus[`CEU_LR_LINE]),
      .accept_itab(req_bus[`CEU_LR_ITAB]),
      .accept_mask(req_bus[`CEU_LR_MASK]),
      .accept_payload({
        req_bus[`CEU_LR_FUNC],
        req_bus[`CEU_LR_OFFS],
        req_bus[`CEU_LR_STRB],
        req_bus[`CEU_LR_DATA1],
        req_bus[`CEU_LR_DATA0]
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
      .excl_rd_busy(excl_rd_pending_reg),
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
      .install_set(fill_line[6:0]),
      .install_way(array_install_way),
      .fill_valid(fill_now),
      .fill_ctx(miss_fill_ctx),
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
      .rst_n         (rst_n),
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

  // Queue fill reads, and offer exclusive reads beside them
  wire [   RD_W-1:0] rd_push_data;
  wire               rd_head_valid;
  wire [   RD_W-1:0] rd_head_data;
  wire               rd_pick_excl;
  wire               rd_push = miss_add || miss_alloc;
  wire               rd_push_pair = miss_alloc && alloc_pair;
  wire [ENTRY_W-1:0] rd_push_entry = miss_alloc ? miss_free_entry : miss_entry;
  wire [ ADDR_W-1:0] rd_push_line = rd_push_pair ? {look_line[ADDR_W-1:1], 1'b0} : look_line;

  assign rd_push_data = {
    look_ctx, rd_push_pair, rd_push_line, 6'd0, 1'b0, !rd_push_pair && look_half, rd_push_entry
  };

  ceu_lsu_l1_fifo #(
      .WIDTH  (RD_W),
      .DEPTH  (READS),
      .COUNT_W(3)
  ) u_rd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (rd_push),
      .push_data (rd_push_data),
      .pop       (rd_cmd_valid && rd_cmd_ready && !rd_pick_excl),
      .head_valid(rd_head_valid),
      .head_data (rd_head_data),
      .count     (rd_count),
      // Slot contents are needed only for the piece queue's busy report
      /* verilator lint_off PINCONNECTEMPTY */
      .slot_valid(),
      .slot_data ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Keep the offered command until it is taken
  assign rd_pick_excl = rd_lock_reg ? rd_lock_excl_reg : excl_rd_pending_reg;
  assign rd_cmd_valid = excl_rd_pending_reg || rd_head_valid;
  assign rd_cmd_tag   = rd_pick_excl ? {1'b1, 5'd0, excl_rd_seq_reg} : rd_head_data[TAG_W-1:0];
  assign rd_cmd_addr  = rd_pick_excl ? {excl_rd_line_reg, 6'd0} : rd_head_data[TAG_W+:32];
  assign rd_cmd_pair  = !rd_pick_excl && rd_head_data[TAG_W+32];
  assign rd_cmd_excl  = rd_pick_excl;
  assign rd_cmd_ctx   = rd_pick_excl ? excl_rd_ctx_reg : rd_head_data[TAG_W+33+:CTX_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      excl_rd_pending_reg <= 1'b0;
      excl_rd_line_reg    <= {ADDR_W{1'b0}};
      excl_rd_ctx_reg     <= {CTX_W{1'b0}};
      excl_rd_seq_reg     <= 2'd0;
      rd_lock_reg         <= 1'b0;
      rd_lock_excl_reg    <= 1'b0;
    end else begin
      if (wtab_xrd_valid) begin
        excl_rd_pending_reg <= 1'b1;
        excl_rd_line_reg <= wtab_xrd_line;
        excl_rd_ctx_reg <= wtab_xrd_ctx;
        excl_rd_seq_reg <= wtab_xrd_seq;
      end else if (rd_cmd_valid && rd_cmd_ready && rd_pick_excl) begin
        excl_rd_pending_reg <= 1'b0;
      end
      rd_lock_reg      <= rd_cmd_valid && !rd_cmd_ready;
      rd_lock_excl_reg <= rd_pick_excl;
    end
  end

  // Queue write commands
  wire [WR_W-1:0] wr_push_data = atom_send ? {
    look_ctx,
    1'b1,
    atom_write_strb,
    atom_write_data,
    look_line,
    6'd0,
    1'b1,
    5'd0,
    wtab_cmd_seq
  } : {
    look_ctx,
    1'b0,
    store_strb,
    store_data,
    look_line,
    6'd0,
    3'd0,
    look_entry
  };
  wire wr_head_valid;
  wire [WR_W-1:0] wr_head_data;

  ceu_lsu_l1_fifo #(
      .WIDTH  (WR_W),
      .DEPTH  (WRITES),
      .COUNT_W(2)
  ) u_wr_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (write_sent),
      .push_data (wr_push_data),
      .pop       (wr_cmd_valid && wr_cmd_ready),
      .head_valid(wr_head_valid),
      .head_data (wr_head_data),
      .count     (wr_count),
      // Slot contents are needed only for the piece queue's busy report
      /* verilator lint_off PINCONNECTEMPTY */
      .slot_valid(),
      .slot_data ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign wr_cmd_valid = wr_head_valid;
  assign wr_cmd_tag   = wr_head_data[TAG_W-1:0];
  assign wr_cmd_addr  = wr_head_data[TAG_W+:32];
  assign wr_cmd_data  = wr_head_data[TAG_W+32+:LINE_W];
  assign wr_cmd_strb  = wr_head_data[TAG_W+32+LINE_W+:64];
  assign wr_cmd_excl  = wr_head_data[TAG_W+32+LINE_W+64];
  assign wr_cmd_ctx   = wr_head_data[TAG_W+32+LINE_W+65+:CTX_W];

  // Pick the piece: fill service first, then the lookup stage, then writes
  wire [ITAB_W-1:0] serve_itab = miss_serve_payload[ITAB_W-1:0];
  wire [ CHANS-1:0] serve_mask = miss_serve_payload[ITAB_W+:CHANS];
  wire [      95:0] serve_offs = miss_serve_payload[ITAB_W+CHANS+:96];
  wire              serve_drain = (ctx_state_reg[2*fill_piece_ctx+:2] == `CEU_CTX_DRAINING);
  wire              look_piece = load_drop || load_hit;
  assign done_take = wtab_done_valid && !fill_piece_valid && !look_piece && (piece_count < PIECES);

  reg [PIECE_W-1:0] piece_push_data;
  always @(*) begin
    if (fill_piece_valid) begin
      piece_push_data = {
        fill_piece_ctx,
        fill_piece_data,
        serve_offs,
        fill_piece_line,
        6'd0,
        serve_drain ? `CEU_FAULT_KILL : fill_piece_err ? `CEU_FAULT_DATA : `CEU_FAULT_NONE,
        serve_drain || fill_piece_err,
        !serve_drain && !fill_piece_err,
        serve_mask,
        serve_itab
      };
    end else if (look_piece) begin
      piece_push_data = {
        look_ctx,
        load_drop ? {LINE_W{1'b0}} : array_data,
        look_offs,
        look_line,
        6'd0,
        load_drop ? `CEU_FAULT_KILL : `CEU_FAULT_NONE,
        load_drop,
        !load_drop,
        look_mask,
        look_itab
      };
    end else begin
      piece_push_data = {
        wtab_done_ctx,
        (wtab_done_atom && !wtab_done_err) ? atom_piece_old : {LINE_W{1'b0}},
        96'd0,
        wtab_done_line,
        6'd0,
        wtab_done_code,
        wtab_done_err,
        1'b0,
        wtab_done_mask,
        wtab_done_itab
      };
    end
  end

  wire                      piece_push = fill_piece_valid || look_piece || done_take;
  wire                      piece_head_valid;
  wire [       PIECE_W-1:0] piece_head;
  wire [        PIECES-1:0] piece_slot_valid;
  wire [PIECES*PIECE_W-1:0] piece_slot_data;

  ceu_lsu_l1_fifo #(
      .WIDTH  (PIECE_W),
      .DEPTH  (PIECES),
      .COUNT_W(4)
  ) u_piece_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (piece_push),
      .push_data (piece_push_data),
      .pop       (piece_valid && piece_ready),
      .head_valid(piece_head_valid),
      .head_data (piece_head),
      .count     (piece_count),
      .slot_valid(piece_slot_valid),
      .slot_data (piece_slot_data)
  );

  // Let a waiting write completion go ahead of the lookup stage next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      done_urgent_reg <= 1'b0;
    end else begin
      done_urgent_reg <= wtab_done_valid && !done_take;
    end
  end

  localparam P_ITAB = 0;
  localparam P_MASK = P_ITAB + ITAB_W;
  localparam P_RAW = P_MASK + CHANS;
  localparam P_ERR = P_RAW + 1;
  localparam P_CODE = P_ERR + 1;
  localparam P_ADDR = P_CODE + FAULT_W;
  localparam P_OFFS = P_ADDR + 32;
  localparam P_DATA = P_OFFS + 96;
  localparam P_CTX = P_DATA + LINE_W;

  assign piece_valid = piece_head_valid;
  assign piece_bus[`CEU_LP_ITAB] = piece_head[P_ITAB+:ITAB_W];
  assign piece_bus[`CEU_LP_MASK] = piece_head[P_MASK+:CHANS];
  assign piece_bus[`CEU_LP_RAW] = piece_head[P_RAW];
  assign piece_bus[`CEU_LP_ERR] = piece_head[P_ERR];
  assign piece_bus[`CEU_LP_RSVD0] = 7'd0;
  assign piece_bus[`CEU_LP_CODE] = piece_head[P_CODE+:FAULT_W];
  assign piece_bus[`CEU_LP_ADDR] = piece_head[P_ADDR+:32];
  assign piece_bus[`CEU_LP_OFFS] = piece_head[P_OFFS+:96];
  assign piece_bus[`CEU_LP_RSVD1] = 88'd0;
  assign piece_bus[`CEU_LP_DATA_LO] = piece_head[P_DATA+:LINE_W];
  assign piece_bus[`CEU_LP_DATA_HI] = {LINE_W{1'b0}};

  // Report busy contexts
  reg     [CTXS-1:0] stage_busy;
  integer            p_index;
  always @(*) begin
    stage_busy = {CTXS{1'b0}};
    if (tag_valid_reg) begin
      stage_busy[tag_token_reg[K_CTX+:CTX_W]] = 1'b1;
    end
    if (look_valid_reg) begin
      stage_busy[look_ctx] = 1'b1;
    end
    for (p_index = 0; p_index < REPLAYS; p_index = p_index + 1) begin
      if (p_index < queue_count_reg) begin
        stage_busy[queue_token_reg[p_index][K_CTX+:CTX_W]] = 1'b1;
      end
    end
    for (p_index = 0; p_index < PIECES; p_index = p_index + 1) begin
      if (piece_slot_valid[p_index]) begin
        stage_busy[piece_slot_data[p_index*PIECE_W+P_CTX+:CTX_W]] = 1'b1;
      end
    end
  end

  assign ctx_busy = stage_busy | miss_ctx_busy | fill_ctx_busy | wtab_ctx_busy;

endmodule
