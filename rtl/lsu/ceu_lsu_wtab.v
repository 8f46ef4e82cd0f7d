// Outstanding write table

`include "ceu_defs.vh"

module ceu_lsu_wtab #(
    parameter PAY_W   = 1188,
    parameter WRITES  = `CEU_WTAB_ENTRIES,
    parameter SETS    = `CEU_L1_SETS,
    parameter INDEX_W = $clog2(WRITES),
    parameter SET_W   = $clog2(SETS)
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [        `CEU_CONTEXTS*2-1:0] ctx_state,
    input  wire [                        7:0] cfg_retry_limit,
    // Reservation at acceptance
    output wire                               free_valid,
    output wire [                INDEX_W-1:0] free_index,
    input  wire                               accept_valid,
    input  wire                               accept_atom,
    input  wire [             `CEU_CTX_W-1:0] accept_ctx,
    input  wire [       `CEU_LINE_ADDR_W-1:0] accept_line,
    input  wire [            `CEU_ITAB_W-1:0] accept_itab,
    input  wire [          `CEU_CHANNELS-1:0] accept_mask,
    input  wire [                  PAY_W-1:0] accept_payload,
    // Payload read, tag stage first
    input  wire                               tag_read_valid,
    input  wire [                INDEX_W-1:0] tag_read_index,
    output wire [                  PAY_W-1:0] read_payload,
    // Lookup stage key
    input  wire [             `CEU_CTX_W-1:0] look_ctx,
    input  wire [       `CEU_LINE_ADDR_W-1:0] look_line,
    output wire                               open_this,
    output wire                               open_other,
    // Lookup stage decision
    input  wire                               cmd_valid,
    input  wire [                INDEX_W-1:0] cmd_index,
    input  wire [                        2:0] cmd_op,
    input  wire                               cmd_first,
    input  wire                               cmd_blocked,
    input  wire                               cmd_hit,
    input  wire [                        1:0] cmd_way,
    output wire [                        1:0] cmd_seq,
    // Pipeline pass of a held write
    input  wire                               wr_space,
    output wire                               start_valid,
    output wire [                INDEX_W-1:0] start_index,
    output wire                               start_atom,
    output wire [             `CEU_CTX_W-1:0] start_ctx,
    output wire [       `CEU_LINE_ADDR_W-1:0] start_line,
    output wire [            `CEU_ITAB_W-1:0] start_itab,
    output wire [          `CEU_CHANNELS-1:0] start_mask,
    // Exclusive read start and response
    input  wire                               excl_rd_busy,
    output wire                               excl_rd_valid,
    output wire [             `CEU_CTX_W-1:0] excl_rd_ctx,
    output wire [       `CEU_LINE_ADDR_W-1:0] excl_rd_line,
    output wire [                        1:0] excl_rd_seq,
    input  wire                               excl_rsp_valid,
    input  wire [                        1:0] excl_rsp_seq,
    input  wire [                        1:0] excl_rsp_resp,
    // Atomic operation of a sequence
    input  wire                               calc_idle,
    output wire                               calc_load_valid,
    output wire [                        1:0] calc_load_seq,
    output wire [          `CEU_CHANNELS-1:0] calc_load_mask,
    input  wire                               calc_done_valid,
    input  wire [                        1:0] calc_done_seq,
    // Write responses
    input  wire                               wrsp_valid,
    // A write tag holds the entry index, zero bits and the exclusive flag
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         `CEU_AXI_TAG_W-1:0] wrsp_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                        1:0] wrsp_resp,
    // L1 update after a successful exclusive write
    output wire                               update_valid,
    output wire [                  SET_W-1:0] update_set,
    output wire [                        1:0] update_way,
    output wire [                        1:0] update_seq,
    output wire [             `CEU_CTX_W-1:0] update_ctx,
    input  wire                               update_take,
    input  wire                               install_valid,
    input  wire [                  SET_W-1:0] install_set,
    input  wire [                        1:0] install_way,
    // Fill completion releases held writes
    input  wire                               fill_valid,
    input  wire [             `CEU_CTX_W-1:0] fill_ctx,
    input  wire [       `CEU_LINE_ADDR_W-1:0] fill_line,
    // Completion pieces
    output wire                               done_valid,
    output wire [            `CEU_ITAB_W-1:0] done_itab,
    output wire [          `CEU_CHANNELS-1:0] done_mask,
    output wire                               done_err,
    output wire [           `CEU_FAULT_W-1:0] done_code,
    output wire [       `CEU_LINE_ADDR_W-1:0] done_line,
    output wire                               done_atom,
    output wire [                        1:0] done_seq,
    output wire [             `CEU_CTX_W-1:0] done_ctx,
    input  wire                               done_take,
    // Status
    output wire [                 WRITES-1:0] entry_used,
    output wire [                 WRITES-1:0] entry_started,
    output wire [WRITES*`CEU_LINE_ADDR_W-1:0] entry_line_flat,
    output wire [      WRITES*`CEU_CTX_W-1:0] entry_ctx_flat,
    output wire [          `CEU_CONTEXTS-1:0] ctx_busy
);

  localparam SEQS = `CEU_XSEQS;
  localparam CTXS = `CEU_CONTEXTS;
  localparam CTX_W = `CEU_CTX_W;
  localparam ADDR_W = `CEU_LINE_ADDR_W;
  localparam CHANS = `CEU_CHANNELS;

  // Entry states
  localparam S_FREE = 4'd0;
  localparam S_RES = 4'd1;
  localparam S_HELD = 4'd2;
  localparam S_START = 4'd3;
  localparam S_SENT = 4'd4;
  localparam S_XRD = 4'd5;
  localparam S_XCALC = 4'd6;
  localparam S_XWAIT = 4'd7;
  localparam S_XPASS = 4'd8;
  localparam S_XWR = 4'd9;
  localparam S_XUPD = 4'd10;
  localparam S_DONE = 4'd11;

  // Lookup stage decisions
  localparam OP_HOLD = 3'd0;
  localparam OP_SEND = 3'd1;
  localparam OP_XBACK = 3'd3;
  localparam OP_XSEND = 3'd4;

  reg  [             3:0] state_reg         [0:WRITES-1];
  reg  [      WRITES-1:0] atom_reg;
  reg  [       CTX_W-1:0] ctx_reg           [0:WRITES-1];
  reg  [      ADDR_W-1:0] line_reg          [0:WRITES-1];
  reg  [ `CEU_ITAB_W-1:0] itab_reg          [0:WRITES-1];
  reg  [       CHANS-1:0] mask_reg          [0:WRITES-1];
  reg  [      WRITES-1:0] after_reg         [0:WRITES-1];
  reg  [      WRITES-1:0] blocked_reg;
  reg  [      WRITES-1:0] has_seq_reg;
  reg  [             1:0] seq_reg           [0:WRITES-1];
  reg  [      WRITES-1:0] hit_reg;
  reg  [             1:0] way_reg           [0:WRITES-1];
  reg  [             8:0] tries_reg         [0:WRITES-1];
  reg  [      WRITES-1:0] err_reg;
  reg  [`CEU_FAULT_W-1:0] code_reg          [0:WRITES-1];
  reg  [      WRITES-1:0] calc_reg;

  // Sequence ownership
  reg  [        SEQS-1:0] seq_busy_reg;
  reg  [     INDEX_W-1:0] seq_entry_reg     [  0:SEQS-1];

  // Atomic payload load in flight
  reg                     calc_go_reg;
  reg  [             1:0] calc_go_seq_reg;
  reg  [     INDEX_W-1:0] calc_go_index_reg;

  wire [      WRITES-1:0] used_vec;
  wire [      WRITES-1:0] open_vec;
  wire [      WRITES-1:0] started_vec;
  wire [      WRITES-1:0] drain_vec;
  wire [      WRITES-1:0] this_vec;
  wire [      WRITES-1:0] other_vec;
  wire [      WRITES-1:0] start_vec;
  wire [      WRITES-1:0] excl_rd_vec;
  wire [      WRITES-1:0] calc_vec;
  wire [      WRITES-1:0] update_vec;
  wire [      WRITES-1:0] done_vec;
  wire [      WRITES-1:0] fill_vec;
  wire [      WRITES-1:0] evict_vec;
  wire [      WRITES-1:0] update_evict;

  // Check evictions a cycle after the install, so that the victim pick of
  // the arrays drives no compare here; the L1 update is checked against it
  reg                     install_valid_reg;
  reg  [       SET_W-1:0] install_set_reg;
  reg  [             1:0] install_way_reg;

  // The L1 update's check compares each entry's set with the install in the
  // install cycle itself, because the set of an entry that can be updated is
  // fixed by then, and keeps only the way compare for the cycle after
  reg  [      WRITES-1:0] install_match_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      install_valid_reg <= 1'b0;
      install_set_reg   <= {SET_W{1'b0}};
      install_way_reg   <= 2'd0;
    end else begin
      install_valid_reg <= install_valid;
      install_set_reg   <= install_set;
      install_way_reg   <= install_way;
    end
  end

  // Keep each entry's drain state in a register of its own, loaded with its
  // context, so that the context states reach the state logic through one
  // flop per entry instead of a wide net. The entry sees a drain one cycle
  // after ctx_state shows it.
  reg  [WRITES-1:0] drain_reg;
  wire [  CTXS-1:0] ctx_draining;

  genvar ctx_index;
  generate
    for (ctx_index = 0; ctx_index < CTXS; ctx_index = ctx_index + 1) begin : g_context
      assign ctx_draining[ctx_index] = (ctx_state[2*ctx_index+:2] == `CEU_CTX_DRAINING);
    end
  endgenerate

  // Register the reservation of an accepted request and apply it to the
  // entry's state a cycle later, so that the late accept from the request
  // port reaches six flops instead of every entry's state. The entry is still
  // free in state_reg in that cycle, and it reads as S_RES.
  reg               reserve_valid_reg;
  reg [INDEX_W-1:0] reserve_index_reg;

  // Register the lookup stage's decision and apply it to its entry a cycle
  // later, so that the late decision reaches a few flops instead of every
  // entry's fields. Meanwhile the entry reads as the decided state.
  reg  [WRITES-1:0] cmd_here_reg;
  reg               cmd_sets_blocked_reg;
  reg               cmd_sets_way_reg;
  reg  [       3:0] cmd_state_reg;
  reg               cmd_open_reg;
  reg               cmd_started_reg;
  reg               cmd_held_reg;
  reg               cmd_xwait_reg;
  reg               cmd_blocked_reg;
  reg               cmd_hit_reg;
  reg  [       1:0] cmd_way_reg;
  reg  [       3:0] cmd_state;
  wire [WRITES-1:0] cmd_apply = cmd_here_reg;
  wire              cmd_sets_blocked = cmd_sets_blocked_reg;
  wire              cmd_sets_way = cmd_sets_way_reg;

  always @(*) begin
    case (cmd_op)
      OP_HOLD:  cmd_state = S_HELD;
      OP_SEND:  cmd_state = S_SENT;
      OP_XBACK: cmd_state = S_XWAIT;
      default:  cmd_state = S_XWR;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_here_reg <= {WRITES{1'b0}};
    end else begin
      cmd_here_reg <= (cmd_valid && (cmd_op <= OP_XSEND)) ?
          ({{(WRITES - 1) {1'b0}}, 1'b1} << cmd_index) : {WRITES{1'b0}};
    end
    // Decode the decision ahead of its register, because these flags fan
    // out to every entry's start check
    cmd_sets_blocked_reg <= (cmd_op == OP_HOLD) || (cmd_op == OP_XBACK);
    cmd_sets_way_reg     <= (cmd_op == OP_XSEND);
    cmd_state_reg   <= cmd_state;
    cmd_open_reg    <= (cmd_state >= S_HELD) && (cmd_state <= S_XUPD);
    cmd_started_reg <= (cmd_state >= S_START) && (cmd_state <= S_XUPD);
    cmd_held_reg    <= (cmd_state == S_HELD);
    cmd_xwait_reg   <= (cmd_state == S_XWAIT);
    cmd_blocked_reg <= cmd_blocked;
    cmd_hit_reg     <= cmd_hit;
    cmd_way_reg     <= cmd_way;
  end

  // Classify every entry
  // The whole state of each entry, as the checker reads it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       3:0] state_view[0:WRITES-1];
  /* verilator lint_on UNUSEDSIGNAL */

  genvar entry;
  generate
    for (entry = 0; entry < WRITES; entry = entry + 1) begin : g_entry
      localparam [INDEX_W-1:0] INDEX = entry;
      wire reserved = reserve_valid_reg && (reserve_index_reg == INDEX);
      wire [3:0] stored = state_reg[entry];
      wire blocked = (cmd_apply[entry] && cmd_sets_blocked) ? cmd_blocked_reg : blocked_reg[entry];
      wire [1:0] way = (cmd_apply[entry] && cmd_sets_way) ? cmd_way_reg : way_reg[entry];
      wire held = cmd_apply[entry] ? cmd_held_reg : (stored == S_HELD);
      wire xwait = cmd_apply[entry] ? cmd_xwait_reg : (stored == S_XWAIT);
      assign state_view[entry] = cmd_apply[entry] ? cmd_state_reg : reserved ? S_RES : stored;
      // A decision never frees its entry, nor leads to a sequence's operation,
      // its L1 update or its piece, so those flags skip the decided state and
      // the context status and the L1 update stay off the decision register
      assign used_vec[entry] = reserved || (state_reg[entry] != S_FREE);
      assign open_vec[entry] = cmd_apply[entry] ? cmd_open_reg :
                                                  ((stored >= S_HELD) && (stored <= S_XUPD));
      assign started_vec[entry] = cmd_apply[entry] ? cmd_started_reg :
                                                     ((stored >= S_START) && (stored <= S_XUPD));
      assign drain_vec[entry] = drain_reg[entry];
      assign this_vec[entry] = open_vec[entry] && (ctx_reg[entry] == look_ctx) &&
                               (line_reg[entry] == look_line);
      assign other_vec[entry] = open_vec[entry] && (ctx_reg[entry] == look_ctx) &&
                                (line_reg[entry] == {look_line[ADDR_W-1:1], ~look_line[0]});
      assign start_vec[entry] = wr_space && !blocked &&
                                ((held && !atom_reg[entry] && (after_reg[entry] == 0)) || xwait);
      assign excl_rd_vec[entry] = held && atom_reg[entry] && (after_reg[entry] == 0) &&
                              (has_seq_reg[entry] || !(&seq_busy_reg));
      assign calc_vec[entry] = (state_reg[entry] == S_XCALC) && !calc_reg[entry];
      assign update_vec[entry] = (state_reg[entry] == S_XUPD);
      assign done_vec[entry] = (state_reg[entry] == S_DONE);
      assign fill_vec[entry] = fill_valid && (ctx_reg[entry] == fill_ctx) &&
                               (line_reg[entry] == fill_line);
      assign evict_vec[entry] = install_valid_reg && (line_reg[entry][SET_W-1:0] == install_set_reg) &&
                                (way == install_way_reg);
      assign update_evict[entry] = install_valid_reg && install_match_reg[entry] &&
                                   (way_reg[entry] == install_way_reg);

      always @(posedge clk) begin
        if (!rst_n) begin
          install_match_reg[entry] <= 1'b0;
        end else begin
          install_match_reg[entry] <= (line_reg[entry][SET_W-1:0] == install_set);
        end
      end
    end
  endgenerate

  // Priority picks, lowest index first
  function [INDEX_W:0] first;
    input [WRITES-1:0] vec;
    integer bit_index;
    begin
      first = {1'b0, {INDEX_W{1'b0}}};
      for (bit_index = WRITES - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (vec[bit_index]) begin
          first = {1'b1, bit_index[INDEX_W-1:0]};
        end
      end
    end
  endfunction

  wire    [ INDEX_W:0] start_pick = first(start_vec);
  wire    [ INDEX_W:0] excl_rd_pick = first(excl_rd_vec);
  wire    [ INDEX_W:0] calc_pick = first(calc_vec);
  wire    [WRITES-1:0] update_taken;
  wire    [ INDEX_W:0] update_pick = first(update_vec & hit_reg & ~update_taken);
  wire    [ INDEX_W:0] done_pick = first(done_vec);

  reg     [       1:0] free_seq;
  integer              seq_index;
  always @(*) begin
    free_seq = 2'd0;
    for (seq_index = SEQS - 1; seq_index >= 0; seq_index = seq_index - 1) begin
      if (!seq_busy_reg[seq_index]) begin
        free_seq = seq_index[1:0];
      end
    end
  end

  // Pick the free entry a cycle ahead from registered flags, so that the
  // payload's write address and the field loads come from a register. The
  // spare flags mark the free entries other than the pick. An accept moves
  // the pick to the lowest spare entry, and a piece sent makes its entry
  // spare, or the pick itself when there is none.
  reg                free_valid_reg;
  reg  [INDEX_W-1:0] free_index_reg;
  reg  [ WRITES-1:0] free_onehot_reg;
  reg  [ WRITES-1:0] spare_reg;
  wire [  INDEX_W:0] free_pick = {free_valid_reg, free_index_reg};
  wire [  INDEX_W:0] spare_first = first(spare_reg);
  wire [ WRITES-1:0] spare_lowest = spare_reg & (~spare_reg + 1'b1);
  wire [ WRITES-1:0] done_lowest = done_vec & (~done_vec + 1'b1);

  wire [INDEX_W-1:0] start_at = start_pick[INDEX_W-1:0];
  wire [INDEX_W-1:0] excl_rd_at = excl_rd_pick[INDEX_W-1:0];
  wire [INDEX_W-1:0] calc_at = calc_pick[INDEX_W-1:0];
  wire [INDEX_W-1:0] update_at = update_pick[INDEX_W-1:0];

  // Pick the L1 update a cycle ahead, so that the arrays see a register; the
  // pick is checked again when it is used. The pick is kept one-hot, so that
  // the check is one AND-OR over the entries rather than a select of the
  // picked entry's line and its compare with the install.
  reg [WRITES-1:0] update_pick_reg;
  reg [SET_W-1:0] update_set_reg;
  reg [1:0] update_way_reg;
  reg [1:0] update_seq_reg;
  reg [CTX_W-1:0] update_ctx_reg;
  wire [WRITES-1:0] update_ready = update_pick_reg & update_vec & hit_reg & ~update_evict;
  wire update_live = |update_ready;
  assign update_taken = update_take ? update_ready : {WRITES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      update_pick_reg <= {WRITES{1'b0}};
      update_set_reg  <= {SET_W{1'b0}};
      update_way_reg  <= 2'd0;
      update_seq_reg  <= 2'd0;
      update_ctx_reg  <= {CTX_W{1'b0}};
    end else begin
      update_pick_reg <= update_pick[INDEX_W] ? ({{(WRITES - 1) {1'b0}}, 1'b1} << update_at) :
                                                {WRITES{1'b0}};
      update_set_reg <= line_reg[update_at][SET_W-1:0];
      update_way_reg <= way_reg[update_at];
      update_seq_reg <= seq_reg[update_at];
      update_ctx_reg <= ctx_reg[update_at];
    end
  end
  wire [INDEX_W-1:0] done_at = done_pick[INDEX_W-1:0];

  wire do_start = start_pick[INDEX_W];
  wire do_excl_rd = excl_rd_pick[INDEX_W] && !excl_rd_busy;
  wire do_calc = calc_pick[INDEX_W] && calc_idle && !tag_read_valid && !calc_go_reg;
  wire [1:0] excl_rd_seq_pick = has_seq_reg[excl_rd_at] ? seq_reg[excl_rd_at] : free_seq;

  // Responses name their entry by tag or by sequence
  wire [INDEX_W-1:0] excl_rsp_at = seq_entry_reg[excl_rsp_seq];
  wire wrsp_excl = wrsp_tag[`CEU_AXI_TAG_W-1];
  wire [INDEX_W-1:0] wrsp_at = wrsp_excl ? seq_entry_reg[wrsp_tag[1:0]] : wrsp_tag[INDEX_W-1:0];

  // Compare each sequence's tries with the limit ahead of the response, so
  // that the late response tag selects one bit. Only an atomic reads the
  // result, and its write response is exclusive and names its sequence.
  wire [SEQS-1:0] retry_ok_seq;

  generate
    for (entry = 0; entry < SEQS; entry = entry + 1) begin : g_retry_ok
      assign retry_ok_seq[entry] = (tries_reg[seq_entry_reg[entry]] <= {1'b0, cfg_retry_limit});
    end
  endgenerate

  wire wrsp_retry_ok = retry_ok_seq[wrsp_tag[1:0]];
  wire [INDEX_W-1:0] calc_done_at = seq_entry_reg[calc_done_seq];

  // Register each write response with its entry and retry check before it is
  // applied, so that the response port reaches no entry register in the cycle
  // it is sampled. The entry's sequence and tries cannot change meanwhile,
  // because the entry waits for this response.
  reg [WRITES-1:0] wrsp_entry_reg;
  reg [1:0] wrsp_resp_reg;
  reg wrsp_retry_ok_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wrsp_entry_reg <= {WRITES{1'b0}};
    end else begin
      wrsp_entry_reg <= wrsp_valid ? ({{(WRITES - 1) {1'b0}}, 1'b1} << wrsp_at) : {WRITES{1'b0}};
    end
    wrsp_resp_reg     <= wrsp_resp;
    wrsp_retry_ok_reg <= wrsp_retry_ok;
  end

  // Advance the free pick
  wire free_move = accept_valid || !free_valid_reg;
  wire free_from_spare = free_move && spare_first[INDEX_W];
  wire free_from_done = free_move && !spare_first[INDEX_W] && done_take;
  wire free_valid_next = !free_move || spare_first[INDEX_W] || done_take;
  wire [WRITES-1:0] spare_freed = (done_take && !free_from_done) ? done_lowest : {WRITES{1'b0}};
  wire [WRITES-1:0] spare_taken = free_from_spare ? spare_lowest : {WRITES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_reg <= 1'b1;
      free_index_reg  <= {INDEX_W{1'b0}};
      free_onehot_reg <= {{(WRITES - 1) {1'b0}}, 1'b1};
      spare_reg       <= {{(WRITES - 1) {1'b1}}, 1'b0};
    end else begin
      free_valid_reg <= free_valid_next;
      if (free_from_spare) begin
        free_index_reg  <= spare_first[INDEX_W-1:0];
        free_onehot_reg <= spare_lowest;
      end else if (free_from_done) begin
        free_index_reg  <= done_at;
        free_onehot_reg <= done_lowest;
      end
      spare_reg <= (spare_reg & ~spare_taken) | spare_freed;
    end
  end

  // Drive the payload's write enable from a register of its own, kept apart
  // from free_valid_reg, because the load of the macro pins on that flag
  // slowed the request path that reads it
  (* keep *) reg payload_write_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      payload_write_reg <= 1'b1;
    end else begin
      payload_write_reg <= free_valid_next;
    end
  end

  // Hold the reservation for one cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      reserve_valid_reg <= 1'b0;
      reserve_index_reg <= {INDEX_W{1'b0}};
    end else begin
      reserve_valid_reg <= accept_valid;
      reserve_index_reg <= free_pick[INDEX_W-1:0];
    end
  end

  // Entry updates
  integer e;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (e = 0; e < WRITES; e = e + 1) begin
        state_reg[e] <= S_FREE;
        ctx_reg[e]   <= {CTX_W{1'b0}};
        line_reg[e]  <= {ADDR_W{1'b0}};
        itab_reg[e]  <= {`CEU_ITAB_W{1'b0}};
        mask_reg[e]  <= {CHANS{1'b0}};
        after_reg[e] <= {WRITES{1'b0}};
        seq_reg[e]   <= 2'd0;
        way_reg[e]   <= 2'd0;
        tries_reg[e] <= 9'd0;
        code_reg[e]  <= `CEU_FAULT_NONE;
      end
      atom_reg    <= {WRITES{1'b0}};
      drain_reg   <= {WRITES{1'b0}};
      blocked_reg <= {WRITES{1'b0}};
      has_seq_reg <= {WRITES{1'b0}};
      hit_reg     <= {WRITES{1'b0}};
      err_reg     <= {WRITES{1'b0}};
      calc_reg    <= {WRITES{1'b0}};
    end else begin
      for (e = 0; e < WRITES; e = e + 1) begin
        // Apply the lookup stage's decision of the cycle before, first,
        // because every other event of this cycle already sees its state
        if (cmd_apply[e]) begin
          state_reg[e] <= cmd_state_reg;
          if (cmd_sets_blocked) begin
            blocked_reg[e] <= cmd_blocked_reg;
          end
          if (cmd_sets_way) begin
            hit_reg[e] <= cmd_hit_reg;
            way_reg[e] <= cmd_way_reg;
          end
        end

        // Enter the reservation of the cycle before
        if (reserve_valid_reg && (reserve_index_reg == e[INDEX_W-1:0])) begin
          state_reg[e] <= S_RES;
        end

        // Older writes on the line drop out as they close
        after_reg[e] <= after_reg[e] & open_vec;

        // Take the open writes of the line at a first pass whatever the
        // decision, so that the late decision drives no after_reg. A first
        // pass is sent only when none is open, and a later pass is sent with
        // none left.
        if (cmd_valid && cmd_first && (cmd_index == e[INDEX_W-1:0])) begin
          after_reg[e] <= this_vec;
        end

        if (fill_vec[e]) begin
          blocked_reg[e] <= 1'b0;
        end
        if (evict_vec[e]) begin
          hit_reg[e] <= 1'b0;
        end

        drain_reg[e] <= ctx_draining[ctx_reg[e]];

        // Load the free entry in every cycle and reserve it at acceptance
        // below. The fields of a free entry are unused, so only its state
        // waits for the accept, which keeps the request port off the fields.
        if (free_valid_reg && free_onehot_reg[e]) begin
          drain_reg[e]   <= ctx_draining[accept_ctx];
          atom_reg[e]    <= accept_atom;
          ctx_reg[e]     <= accept_ctx;
          line_reg[e]    <= accept_line;
          itab_reg[e]    <= accept_itab;
          mask_reg[e]    <= accept_mask;
          blocked_reg[e] <= 1'b0;
          has_seq_reg[e] <= 1'b0;
          hit_reg[e]     <= 1'b0;
          err_reg[e]     <= 1'b0;
          calc_reg[e]    <= 1'b0;
          tries_reg[e]   <= 9'd0;
          code_reg[e]    <= `CEU_FAULT_NONE;
        end

        // Pipeline pass and exclusive read start
        if (do_start && (start_at == e[INDEX_W-1:0])) begin
          state_reg[e] <= atom_reg[e] ? S_XPASS : S_START;
        end
        if (do_excl_rd && (excl_rd_at == e[INDEX_W-1:0])) begin
          state_reg[e]   <= S_XRD;
          has_seq_reg[e] <= 1'b1;
          seq_reg[e]     <= excl_rd_seq_pick;
          tries_reg[e]   <= tries_reg[e] + 9'd1;
        end

        // Exclusive read response. An atomic of a draining context ends
        // with CEU_FAULT_KILL whatever its outcome, as a load does.
        if (excl_rsp_valid && (excl_rsp_at == e[INDEX_W-1:0])) begin
          if (excl_rsp_resp == `CEU_RESP_EXOKAY) begin
            state_reg[e] <= S_XCALC;
            calc_reg[e]  <= 1'b0;
          end else begin
            state_reg[e] <= S_DONE;
            err_reg[e] <= 1'b1;
            code_reg[e] <= drain_vec[e] ? `CEU_FAULT_KILL :
                (excl_rsp_resp == `CEU_RESP_OKAY) ? `CEU_FAULT_NO_EXCL : `CEU_FAULT_DATA;
          end
        end

        // Atomic operation
        if (do_calc && (calc_at == e[INDEX_W-1:0])) begin
          calc_reg[e] <= 1'b1;
        end
        if (calc_done_valid && (calc_done_at == e[INDEX_W-1:0])) begin
          state_reg[e]   <= S_XWAIT;
          blocked_reg[e] <= 1'b0;
        end

        // Write response
        if (wrsp_entry_reg[e]) begin
          if (!atom_reg[e]) begin
            state_reg[e] <= S_DONE;
            err_reg[e]   <= wrsp_resp_reg[1];
            code_reg[e]  <= wrsp_resp_reg[1] ? `CEU_FAULT_DATA : `CEU_FAULT_NONE;
          end else if (wrsp_resp_reg == `CEU_RESP_EXOKAY) begin
            state_reg[e] <= (hit_reg[e] && !evict_vec[e]) ? S_XUPD : S_DONE;
            err_reg[e]   <= drain_vec[e];
            code_reg[e]  <= drain_vec[e] ? `CEU_FAULT_KILL : `CEU_FAULT_NONE;
          end else if (wrsp_resp_reg[1]) begin
            state_reg[e] <= S_DONE;
            err_reg[e]   <= 1'b1;
            code_reg[e]  <= drain_vec[e] ? `CEU_FAULT_KILL : `CEU_FAULT_DATA;
          end else if (wrsp_retry_ok_reg) begin
            state_reg[e] <= S_HELD;
          end else begin
            state_reg[e] <= S_DONE;
            err_reg[e]   <= 1'b1;
            code_reg[e]  <= drain_vec[e] ? `CEU_FAULT_KILL : `CEU_FAULT_RETRY;
          end
        end

        // L1 update done, or skipped after an eviction
        if (update_taken[e] || (update_vec[e] && !hit_reg[e])) begin
          state_reg[e] <= S_DONE;
        end

        // Piece sent
        if (done_take && (done_at == e[INDEX_W-1:0])) begin
          state_reg[e]   <= S_FREE;
          has_seq_reg[e] <= 1'b0;
        end
      end
    end
  end

  // Sequence ownership and the payload load for the atomic operation
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_busy_reg      <= {SEQS{1'b0}};
      calc_go_reg       <= 1'b0;
      calc_go_seq_reg   <= 2'd0;
      calc_go_index_reg <= {INDEX_W{1'b0}};
      for (seq_index = 0; seq_index < SEQS; seq_index = seq_index + 1) begin
        seq_entry_reg[seq_index] <= {INDEX_W{1'b0}};
      end
    end else begin
      if (do_excl_rd && !has_seq_reg[excl_rd_at]) begin
        seq_busy_reg[free_seq]  <= 1'b1;
        seq_entry_reg[free_seq] <= excl_rd_at;
      end
      if (done_take && has_seq_reg[done_at]) begin
        seq_busy_reg[seq_reg[done_at]] <= 1'b0;
      end
      calc_go_reg       <= do_calc;
      calc_go_seq_reg   <= seq_reg[calc_at];
      calc_go_index_reg <= calc_at;
    end
  end

  // Payload RAM, one row per entry. The free entry is written in every
  // cycle, as its fields are, so that the accept drives no macro pin.
  ceu_ram_1r1w #(
      .DEPTH  (WRITES),
      .WIDTH  (PAY_W),
      .ADDR_W (INDEX_W),
      .SHALLOW(1)
  ) u_payload (
      .clk    (clk),
      .wr_en  (payload_write_reg),
      .wr_addr(free_pick[INDEX_W-1:0]),
      .wr_data(accept_payload),
      .rd_en  (tag_read_valid || do_calc),
      .rd_addr(tag_read_valid ? tag_read_index : calc_at),
      .rd_data(read_payload)
  );

  assign cmd_seq = seq_reg[cmd_index];
  assign free_valid = free_pick[INDEX_W];
  assign free_index = free_pick[INDEX_W-1:0];
  assign open_this = |this_vec;
  assign open_other = |other_vec;

  assign start_valid = do_start;
  assign start_index = start_at;
  assign start_atom = atom_reg[start_at];
  assign start_ctx = ctx_reg[start_at];
  assign start_line = line_reg[start_at];
  assign start_itab = itab_reg[start_at];
  assign start_mask = mask_reg[start_at];

  assign excl_rd_valid = do_excl_rd;
  assign excl_rd_ctx = ctx_reg[excl_rd_at];
  assign excl_rd_line = line_reg[excl_rd_at];
  assign excl_rd_seq = excl_rd_seq_pick;

  assign calc_load_valid = calc_go_reg;
  assign calc_load_seq = calc_go_seq_reg;
  assign calc_load_mask = mask_reg[calc_go_index_reg];

  assign update_valid = update_live;
  assign update_set = update_set_reg;
  assign update_way = update_way_reg;
  assign update_seq = update_seq_reg;
  assign update_ctx = update_ctx_reg;

  assign done_valid = done_pick[INDEX_W];
  assign done_itab = itab_reg[done_at];
  assign done_mask = mask_reg[done_at];
  assign done_err = err_reg[done_at];
  assign done_code = code_reg[done_at];
  assign done_line = line_reg[done_at];
  assign done_atom = atom_reg[done_at];
  assign done_seq = seq_reg[done_at];
  assign done_ctx = ctx_reg[done_at];

  // Status for the context and the checker
  reg [CTXS-1:0] busy;
  always @(*) begin
    busy = {CTXS{1'b0}};
    for (e = 0; e < WRITES; e = e + 1) begin
      if (used_vec[e]) begin
        busy[ctx_reg[e]] = 1'b1;
      end
    end
  end

  assign ctx_busy = busy;
  assign entry_used = used_vec;
  assign entry_started = started_vec;

  generate
    for (entry = 0; entry < WRITES; entry = entry + 1) begin : g_flat
      assign entry_line_flat[entry*ADDR_W+:ADDR_W] = line_reg[entry];
      assign entry_ctx_flat[entry*CTX_W+:CTX_W] = ctx_reg[entry];
    end
  endgenerate

endmodule
