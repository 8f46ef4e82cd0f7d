// Fill buffer and waiting load service

`include "ceu_defs.vh"

module ceu_lsu_fill #(
    parameter SLOTS  = 2 * `CEU_MISS_ENTRIES,
    parameter SLOT_W = $clog2(SLOTS)
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // Fill line with waiting loads
    input  wire                        push_valid,
    input  wire [     `CEU_LINE_W-1:0] push_data,
    input  wire                        push_err,
    input  wire [`CEU_LINE_ADDR_W-1:0] push_line,
    input  wire [      `CEU_CTX_W-1:0] push_ctx,
    input  wire [          SLOT_W-1:0] push_head,
    input  wire [          SLOT_W-1:0] push_tail,
    output wire [                 2:0] count,
    // Slot walk
    input  wire                        serve_allow,
    output wire                        serve_read_valid,
    output wire [          SLOT_W-1:0] serve_read_slot,
    input  wire [          SLOT_W-1:0] serve_next,
    // Load served this cycle, payload read last cycle
    output wire                        piece_valid,
    output wire [     `CEU_LINE_W-1:0] piece_data,
    output wire                        piece_err,
    output wire [`CEU_LINE_ADDR_W-1:0] piece_line,
    output wire [      `CEU_CTX_W-1:0] piece_ctx,
    output wire [          SLOT_W-1:0] piece_slot,
    output wire [   `CEU_CONTEXTS-1:0] ctx_busy
);

  localparam FILLS = 4;
  localparam PTR_W = 2;
  localparam CTXS = `CEU_CONTEXTS;
  localparam CTX_W = `CEU_CTX_W;
  localparam LINE_W = `CEU_LINE_W;
  localparam ADDR_W = `CEU_LINE_ADDR_W;

  reg  [LINE_W-1:0] data_reg                                                           [0:FILLS-1];
  reg  [ FILLS-1:0] err_reg;
  reg  [ADDR_W-1:0] line_reg                                                           [0:FILLS-1];
  reg  [ CTX_W-1:0] ctx_reg                                                            [0:FILLS-1];
  reg  [SLOT_W-1:0] head_reg                                                           [0:FILLS-1];
  reg  [SLOT_W-1:0] tail_reg                                                           [0:FILLS-1];
  reg  [ FILLS-1:0] valid_reg;
  reg  [ FILLS-1:0] pending_reg;
  reg  [ PTR_W-1:0] alloc_ptr_reg;
  reg  [ PTR_W-1:0] issue_ptr_reg;
  reg  [       2:0] count_reg;

  // Walk state of the entry being issued
  reg               walking_reg;
  reg  [SLOT_W-1:0] walk_slot_reg;

  // Payload read in flight
  reg               flight_reg;
  reg  [ PTR_W-1:0] flight_fill_reg;
  reg  [SLOT_W-1:0] flight_slot_reg;
  reg               flight_last_reg;

  wire              issue = pending_reg[issue_ptr_reg] && serve_allow;
  wire [SLOT_W-1:0] issue_slot = walking_reg ? walk_slot_reg : head_reg[issue_ptr_reg];
  wire              issue_last = (issue_slot == tail_reg[issue_ptr_reg]);
  wire              release_fill = flight_reg && flight_last_reg;

  // Take a fill line into the tail entry
  always @(posedge clk) begin
    if (push_valid) begin
      data_reg[alloc_ptr_reg] <= push_data;
      line_reg[alloc_ptr_reg] <= push_line;
      ctx_reg[alloc_ptr_reg]  <= push_ctx;
      head_reg[alloc_ptr_reg] <= push_head;
      tail_reg[alloc_ptr_reg] <= push_tail;
    end
  end

  // Track entries, the walk and the read in flight
  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg       <= {FILLS{1'b0}};
      pending_reg     <= {FILLS{1'b0}};
      err_reg         <= {FILLS{1'b0}};
      alloc_ptr_reg   <= {PTR_W{1'b0}};
      issue_ptr_reg   <= {PTR_W{1'b0}};
      count_reg       <= 3'd0;
      walking_reg     <= 1'b0;
      walk_slot_reg   <= {SLOT_W{1'b0}};
      flight_reg      <= 1'b0;
      flight_fill_reg <= {PTR_W{1'b0}};
      flight_slot_reg <= {SLOT_W{1'b0}};
      flight_last_reg <= 1'b0;
    end else begin
      if (push_valid) begin
        alloc_ptr_reg <= alloc_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {2'b00, push_valid} - {2'b00, release_fill};

      for (index = 0; index < FILLS; index = index + 1) begin
        if (push_valid && (alloc_ptr_reg == index[PTR_W-1:0])) begin
          valid_reg[index]   <= 1'b1;
          pending_reg[index] <= 1'b1;
          err_reg[index]     <= push_err;
        end else begin
          if (release_fill && (flight_fill_reg == index[PTR_W-1:0])) begin
            valid_reg[index] <= 1'b0;
          end
          if (issue && issue_last && (issue_ptr_reg == index[PTR_W-1:0])) begin
            pending_reg[index] <= 1'b0;
          end
        end
      end

      // Step along the list, one slot per cycle
      if (issue) begin
        if (issue_last) begin
          issue_ptr_reg <= issue_ptr_reg + 1'b1;
          walking_reg   <= 1'b0;
        end else begin
          walking_reg   <= 1'b1;
          walk_slot_reg <= serve_next;
        end
      end

      flight_reg      <= issue;
      flight_fill_reg <= issue_ptr_reg;
      flight_slot_reg <= issue_slot;
      flight_last_reg <= issue_last;
    end
  end

  assign count = count_reg;
  assign serve_read_valid = issue;
  assign serve_read_slot = issue_slot;
  assign piece_valid = flight_reg;
  assign piece_data = data_reg[flight_fill_reg];
  assign piece_err = err_reg[flight_fill_reg];
  assign piece_line = line_reg[flight_fill_reg];
  assign piece_ctx = ctx_reg[flight_fill_reg];
  assign piece_slot = flight_slot_reg;

  // Report the contexts with loads still to serve
  reg [CTXS-1:0] busy;
  always @(*) begin
    busy = {CTXS{1'b0}};
    for (index = 0; index < FILLS; index = index + 1) begin
      if (valid_reg[index]) begin
        busy[ctx_reg[index]] = 1'b1;
      end
    end
  end

  assign ctx_busy = busy;

endmodule
