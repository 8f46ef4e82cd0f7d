// L1 replay queue and tag stage input

`include "ceu_defs.vh"

module ceu_lsu_l1_replay #(
    parameter TOKEN_W  = 159,
    parameter SLOT_LSB = 4,
    parameter CTX_LSB  = 2
) (
    input  wire                     clk,
    input  wire                     rst_n,
    // New request and write table pass
    input  wire                     req_valid,
    input  wire [  `CEU_SLOT_W-1:0] req_slot,
    input  wire                     req_write,
    input  wire                     write_free,
    input  wire                     start_valid,
    // Tag stage
    input  wire                     tag_request,
    input  wire                     tag_from_queue,
    input  wire [  `CEU_SLOT_W-1:0] tag_slot,
    input  wire [      TOKEN_W-1:0] tag_token,
    output wire                     tag_squash,
    // Lookup stage
    input  wire                     look_request,
    input  wire                     look_replay,
    input  wire [  `CEU_SLOT_W-1:0] look_slot,
    input  wire [      TOKEN_W-1:0] look_token,
    // Choice of the tag stage input
    output wire                     take_start,
    output wire                     take_pop,
    output wire                     take_new,
    output wire [      TOKEN_W-1:0] head_token,
    // Status
    output wire [              2:0] count,
    output wire [`CEU_CONTEXTS-1:0] ctx_busy
);

  localparam REPLAYS = 4;
  localparam WARPS = `CEU_WARPS;
  localparam SLOT_W = `CEU_SLOT_W;
  localparam CTX_W = `CEU_CTX_W;
  localparam CTXS = `CEU_CONTEXTS;

  reg     [TOKEN_W-1:0] queue_token_reg  [0:REPLAYS-1];
  reg     [        2:0] queue_count_reg;
  reg                   prefer_queue_reg;

  // Mark the warps with a request in the queue
  reg     [  WARPS-1:0] queue_has;
  integer               queue_index;
  always @(*) begin
    queue_has = {WARPS{1'b0}};
    for (queue_index = 0; queue_index < REPLAYS; queue_index = queue_index + 1) begin
      if (queue_index < queue_count_reg) begin
        queue_has[queue_token_reg[queue_index][SLOT_LSB+:SLOT_W]] = 1'b1;
      end
    end
  end

  // Choose a table pass, the queue head or a new request
  wire [SLOT_W-1:0] queue_head_slot = queue_token_reg[0][SLOT_LSB+:SLOT_W];
  wire tag_with_look = look_replay && tag_request && (tag_slot == look_slot);
  wire tag_behind = tag_request && !tag_from_queue && queue_has[tag_slot] && !tag_with_look;
  wire can_pop = (queue_count_reg != 0) && !(tag_request && (queue_head_slot == tag_slot)) &&
      !(look_request && (queue_head_slot == look_slot));
  wire [2:0] occupancy = queue_count_reg + {2'b00, tag_request} + {2'b00, look_request};
  // The input buffer refuses requests in reset, so the choice needs no reset term
  wire can_new = (occupancy < REPLAYS) && !queue_has[req_slot] && (!req_write || write_free);

  assign take_start = start_valid;
  assign take_pop   = !take_start && can_pop && (prefer_queue_reg || !req_valid || !can_new);
  assign take_new   = !take_start && !take_pop && can_new;
  assign tag_squash = tag_with_look || tag_behind;
  assign head_token = queue_token_reg[0];

  // Rebuild the queue: front pushes, kept entries, back pushes. The lookup
  // stage's replay decision comes late, so the queue is rebuilt for either
  // decision and the decision picks one at the end.
  reg     [TOKEN_W-1:0] candidate_token  [        0:1] [        0:7];
  reg     [        7:0] candidate_valid  [        0:1];
  reg     [TOKEN_W-1:0] rebuilt          [        0:1] [0:REPLAYS-1];
  reg     [        2:0] rebuilt_count    [        0:1];
  reg     [TOKEN_W-1:0] queue_next       [0:REPLAYS-1];
  reg     [        2:0] queue_next_count;
  reg                   replay_choice;
  reg                   choice_with_look;
  reg                   choice_front;
  integer               c_index;
  integer               choice;
  always @(*) begin
    for (choice = 0; choice < 2; choice = choice + 1) begin
      replay_choice = (choice == 1);
      choice_with_look = replay_choice && tag_request && (tag_slot == look_slot);
      choice_front = replay_choice && queue_has[look_slot];
      candidate_valid[choice] = 8'd0;
      for (c_index = 0; c_index < 8; c_index = c_index + 1) begin
        candidate_token[choice][c_index] = tag_token;
      end
      if (choice_front) begin
        candidate_valid[choice][0] = 1'b1;
        candidate_token[choice][0] = look_token;
        candidate_valid[choice][1] = choice_with_look;
      end
      for (c_index = 0; c_index < 3; c_index = c_index + 1) begin
        candidate_token[choice][2+c_index] = queue_token_reg[c_index+(take_pop?1 : 0)];
        candidate_valid[choice][2+c_index] = (c_index + (take_pop ? 1 : 0)) < queue_count_reg;
      end
      candidate_token[choice][5] = queue_token_reg[3];
      candidate_valid[choice][5] = !take_pop && (queue_count_reg == 3'd4);
      if (replay_choice && !choice_front) begin
        candidate_valid[choice][6] = 1'b1;
        candidate_token[choice][6] = look_token;
      end
      candidate_valid[choice][7] = (tag_request && !tag_from_queue && queue_has[tag_slot] &&
                                    !choice_with_look) || (choice_with_look && !choice_front);

      rebuilt_count[choice] = 3'd0;
      for (c_index = 0; c_index < REPLAYS; c_index = c_index + 1) begin
        rebuilt[choice][c_index] = queue_token_reg[c_index];
      end
      for (c_index = 0; c_index < 8; c_index = c_index + 1) begin
        if (candidate_valid[choice][c_index] && (rebuilt_count[choice] < REPLAYS)) begin
          rebuilt[choice][rebuilt_count[choice][1:0]] = candidate_token[choice][c_index];
          rebuilt_count[choice] = rebuilt_count[choice] + 3'd1;
        end
      end
    end

    // Take the rebuild of the lookup stage's decision
    for (c_index = 0; c_index < REPLAYS; c_index = c_index + 1) begin
      queue_next[c_index] = rebuilt[look_replay][c_index];
    end
    queue_next_count = rebuilt_count[look_replay];
  end

  // Advance the queue and alternate between the queue and new requests
  always @(posedge clk) begin
    if (!rst_n) begin
      queue_count_reg  <= 3'd0;
      prefer_queue_reg <= 1'b0;
    end else begin
      queue_count_reg <= queue_next_count;
      if (take_pop || (req_valid && take_new)) begin
        prefer_queue_reg <= req_valid && take_new;
      end
    end
  end

  always @(posedge clk) begin
    for (queue_index = 0; queue_index < REPLAYS; queue_index = queue_index + 1) begin
      queue_token_reg[queue_index] <= queue_next[queue_index];
    end
  end

  // Report the contexts with a queued request
  reg     [CTXS-1:0] busy;
  integer            b_index;
  always @(*) begin
    busy = {CTXS{1'b0}};
    for (b_index = 0; b_index < REPLAYS; b_index = b_index + 1) begin
      if (b_index < queue_count_reg) begin
        busy[queue_token_reg[b_index][CTX_LSB+:CTX_W]] = 1'b1;
      end
    end
  end

  assign count = queue_count_reg;
  assign ctx_busy = busy;

endmodule
