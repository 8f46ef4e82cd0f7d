// Scoreboard state of one warp

`include "ceu_defs.vh"

module ceu_scoreboard_warp (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              launch,
    input  wire                              head_valid,
    // Only the operand fields of the head are compared.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          `CEU_INSTR_W-1:0] head_instr,
    input  wire [           `CEU_INFO_W-1:0] head_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                              live,
    input  wire                              stop,
    input  wire                              ctrl_hold,
    input  wire                              granted_issue,
    input  wire                              granted_ctrl,
    input  wire [             `CEU_RELS-1:0] rel_hit,
    input  wire [`CEU_RELS*`CEU_SB_ID_W-1:0] rel_id,
    input  wire                              src_done,
    input  wire                              ctrl_done,
    input  wire                              mem_inc,
    input  wire                              mem_dec,
    output wire [          `CEU_SB_ID_W-1:0] free_id,
    output wire                              ready,
    output wire [           `CEU_PORT_W-1:0] ready_port,
    output wire [                       1:0] ready_kind,
    output wire                              idle,
    output wire                              quiet
);

  localparam ENTRIES = `CEU_SB_ENTRIES;
  localparam ID_W = `CEU_SB_ID_W;
  localparam REG_W = `CEU_REG_W;
  localparam MEM_CNT_W = 8;
  localparam SOURCES = 3;

  integer e;
  integer k;
  integer s;

  // Pending-write entries
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] valid_next;
  reg [ENTRIES-1:0] is_pred_reg;
  reg [ENTRIES*2-1:0] span_reg;
  reg [ENTRIES*REG_W-1:0] index_reg;
  reg collecting_reg;
  reg ctrl_wait_reg;
  reg [MEM_CNT_W-1:0] mem_count_reg;
  reg ready_reg;
  reg [`CEU_PORT_W-1:0] port_reg;
  reg [1:0] kind_reg;
  reg idle_reg;
  reg quiet_reg;

  // Decode the head operands
  wire no_operands = head_info[`CEU_INFO_ILLEGAL] | head_info[`CEU_INFO_FETCH_ERR];
  wire on_ctrl = (head_info[`CEU_INFO_PORT] == `CEU_PORT_CTRL);
  wire [SOURCES-1:0] src_rd = head_info[`CEU_INFO_SRC_RD];
  wire [SOURCES-1:0] src_pair = head_info[`CEU_INFO_SRC_PAIR];
  wire dst_wr = head_info[`CEU_INFO_DST_WR] & ~no_operands;
  wire dst_pair = head_info[`CEU_INFO_DST_PAIR];
  wire quad_dst = head_info[`CEU_INFO_QUAD] & head_info[`CEU_INFO_DST_WR];
  wire quad_src0 = head_info[`CEU_INFO_QUAD] & ~head_info[`CEU_INFO_DST_WR];
  wire pred_rd = head_info[`CEU_INFO_PRED_RD];
  wire pred_wr = head_info[`CEU_INFO_PRED_WR] & ~no_operands;
  wire guard_rd = head_info[`CEU_INFO_GUARD_RD];
  wire writes = (dst_wr | pred_wr) & ~on_ctrl;
  wire fence = (head_instr[`CEU_I_OP] == `CEU_OP_FENCE);
  wire [SOURCES*REG_W-1:0] src_index = {
    head_instr[`CEU_I_SRC2], head_instr[`CEU_I_SRC1], head_instr[`CEU_I_SRC0]
  };
  wire [REG_W-1:0] dst_index = head_instr[`CEU_I_DST];
  wire [1:0] gpred = head_instr[`CEU_I_GPRED];
  wire memory = (head_instr[`CEU_I_OP] == `CEU_OP_LD) | (head_instr[`CEU_I_OP] == `CEU_OP_ST) |
      (head_instr[`CEU_I_OP] == `CEU_OP_ATOM);
  wire [1:0] preg = head_instr[`CEU_I_PREG];

  // Size each operand as its last register offset: 0 single, 1 pair, 3 quad
  reg [SOURCES*2-1:0] src_span;
  wire [1:0] dst_span = quad_dst ? 2'd3 : {1'b0, dst_pair};

  always @* begin
    for (s = 0; s < SOURCES; s = s + 1) begin
      src_span[s*2+:2] = {1'b0, src_pair[s]};
    end
    if (quad_src0) begin
      src_span[1:0] = 2'd3;
    end
  end

  // Test two register ranges for overlap
  // A quad need not be aligned and may end past r255, so the ranges are
  // compared through their 9-bit difference rather than their end indices.
  function automatic ranges_overlap;
    input [REG_W-1:0] first_a;
    input [1:0] span_a;
    input [REG_W-1:0] first_b;
    input [1:0] span_b;
    reg [REG_W:0] diff;
    begin
      diff = {1'b0, first_a} - {1'b0, first_b};
      if (diff[REG_W:2] == {(REG_W - 1) {1'b0}}) begin
        ranges_overlap = diff[1:0] <= span_b;
      end else if (diff[REG_W:2] == {(REG_W - 1) {1'b1}}) begin
        ranges_overlap = (3'd4 - {1'b0, diff[1:0]}) <= {1'b0, span_a};
      end else begin
        ranges_overlap = 1'b0;
      end
    end
  endfunction

  // Compare every operand with every entry
  reg [ENTRIES-1:0] conflict;
  reg [REG_W-1:0] entry_index;
  reg [1:0] entry_span;

  always @* begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      entry_index = index_reg[e*REG_W+:REG_W];
      entry_span  = span_reg[e*2+:2];
      conflict[e] = 1'b0;
      if (is_pred_reg[e]) begin
        if (guard_rd && entry_index[1:0] == gpred) begin
          conflict[e] = 1'b1;
        end
        if ((pred_rd || head_info[`CEU_INFO_PRED_WR]) && entry_index[1:0] == preg) begin
          conflict[e] = 1'b1;
        end
      end else begin
        for (s = 0; s < SOURCES; s = s + 1) begin
          if (src_rd[s] && ranges_overlap(
                  src_index[s*REG_W+:REG_W], src_span[s*2+:2], entry_index, entry_span
              )) begin
            conflict[e] = 1'b1;
          end
        end
        if (head_info[`CEU_INFO_DST_WR] && ranges_overlap(
                dst_index, dst_span, entry_index, entry_span
            )) begin
          conflict[e] = 1'b1;
        end
      end
    end
  end

  // Lowest free entry
  reg [ID_W-1:0] free_pick;

  always @* begin
    free_pick = {ID_W{1'b0}};
    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
      if (!valid_reg[e]) begin
        free_pick = e[ID_W-1:0];
      end
    end
  end

  assign free_id = free_pick;

  // Allocate at a grant and free on release
  wire allocate = granted_issue & writes;

  always @* begin
    valid_next = valid_reg;
    for (k = 0; k < `CEU_RELS; k = k + 1) begin
      if (rel_hit[k]) begin
        valid_next[rel_id[k*ID_W+:ID_W]] = 1'b0;
      end
    end
    if (allocate) begin
      valid_next[free_pick] = 1'b1;
    end
  end

  // Find the waits of the next cycle
  wire collecting_next = granted_issue | (collecting_reg & ~src_done);
  wire ctrl_wait_next = granted_ctrl | (ctrl_wait_reg & ~ctrl_done);
  wire [MEM_CNT_W-1:0] mem_count_next = mem_count_reg + {{MEM_CNT_W - 1{1'b0}}, mem_inc} -
      {{MEM_CNT_W - 1{1'b0}}, mem_dec};
  // A head without operands matches no entry. The term is applied after the
  // compare to keep it off the compare's select path.
  wire hazard_next = |(conflict & valid_next) & ~no_operands;
  wire full_next = &valid_next;

  // Decide ready and idle for the next cycle
  // The head and the context are those of this cycle. A grant in this cycle
  // sets a wait, so the head that follows it is judged once the wait ends,
  // and the arbiter that granted the warp ignores it in its grant cycle.
  // A stopped context and a held control port are judged like the context
  // state, in the cycle before the request.
  wire ready_next = head_valid & live & ~stop & ~launch & ~hazard_next & (~writes | ~full_next) &
      ~collecting_next & ~ctrl_wait_next & ~(on_ctrl & ctrl_hold) &
      (~fence | (mem_count_next == {MEM_CNT_W{1'b0}}));

  wire drained_next = ~|valid_next & ~collecting_next & (mem_count_next == {MEM_CNT_W{1'b0}});
  wire idle_next = (launch | (drained_next & ~ctrl_wait_next)) & ~ready_reg;
  wire quiet_next = (launch | drained_next) & ~ready_reg;

  always @(posedge clk) begin
    if (!rst_n || launch) begin
      valid_reg <= {ENTRIES{1'b0}};
      collecting_reg <= 1'b0;
      ctrl_wait_reg <= 1'b0;
      mem_count_reg <= {MEM_CNT_W{1'b0}};
    end else begin
      valid_reg <= valid_next;
      collecting_reg <= granted_issue | (collecting_reg & ~src_done);
      ctrl_wait_reg <= granted_ctrl | (ctrl_wait_reg & ~ctrl_done);
      mem_count_reg <= mem_count_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
      idle_reg  <= 1'b1;
      quiet_reg <= 1'b1;
    end else begin
      ready_reg <= ready_next;
      idle_reg  <= idle_next;
      quiet_reg <= quiet_next;
    end
  end

  // Register the port and the destination kind of the judged head: global,
  // SLM, sampler or render target. A warp that is ready keeps its head until
  // it is granted, so both describe the head of the cycle of the request.
  always @(posedge clk) begin
    port_reg <= head_info[`CEU_INFO_PORT];
    kind_reg <= (memory & head_instr[`CEU_I_SPACE]) ? 2'd1 :
        (head_instr[`CEU_I_OP] == `CEU_OP_SAMPLE) ? 2'd2 :
        (head_instr[`CEU_I_OP] == `CEU_OP_RTWRITE) ? 2'd3 : 2'd0;
  end

  // A grant can still answer the request of this cycle or the next, so the
  // warp is not idle while either is high
  assign ready = ready_reg;
  assign ready_port = port_reg;
  assign ready_kind = kind_reg;
  assign idle = idle_reg & ~ready_reg;
  assign quiet = quiet_reg & ~ready_reg;

  // Record the destination of an allocated entry
  always @(posedge clk) begin
    if (allocate) begin
      is_pred_reg[free_pick] <= ~dst_wr;
      span_reg[free_pick*2+:2] <= dst_wr ? dst_span : 2'd0;
      index_reg[free_pick*REG_W+:REG_W] <= dst_wr ? dst_index : {{REG_W - 2{1'b0}}, preg};
    end
  end

endmodule
