// Load-store small FIFO

module ceu_lsu_l1_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3,
    parameter LOAD_FREE = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   push,
    input  wire [      WIDTH-1:0] push_data,
    input  wire                   pop,
    output wire                   head_valid,
    output wire [      WIDTH-1:0] head_data,
    output wire [    COUNT_W-1:0] count,
    output wire [      DEPTH-1:0] slot_valid,
    output wire [DEPTH*WIDTH-1:0] slot_data
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_SLOT = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_SLOT[PTR_W-1:0];

  reg     [  WIDTH-1:0] data_reg                            [0:DEPTH-1];
  reg     [  DEPTH-1:0] valid_reg;
  reg     [  PTR_W-1:0] head_reg;
  reg     [  PTR_W-1:0] tail_reg;
  reg     [COUNT_W-1:0] count_reg;

  wire                  do_pop = pop && valid_reg[head_reg];
  wire                  do_push = push;

  integer               slot;

  // Advance the pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      valid_reg <= {DEPTH{1'b0}};
    end else begin
      if (do_pop) begin
        head_reg <= (head_reg == LAST) ? {PTR_W{1'b0}} : head_reg + 1'b1;
      end
      if (do_push) begin
        tail_reg <= (tail_reg == LAST) ? {PTR_W{1'b0}} : tail_reg + 1'b1;
      end
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, do_push} - {{(COUNT_W - 1) {1'b0}}, do_pop};
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        if (do_push && (tail_reg == slot[PTR_W-1:0])) begin
          valid_reg[slot] <= 1'b1;
        end else if (do_pop && (head_reg == slot[PTR_W-1:0])) begin
          valid_reg[slot] <= 1'b0;
        end
      end
    end
  end

  // Write the entry at the tail. With LOAD_FREE the tail slot takes the
  // push data in every cycle in which it is free, so that a late push drives
  // no data enable. Such a queue is never pushed while it is full.
  generate
    if (LOAD_FREE != 0) begin : g_load_free
      always @(posedge clk) begin
        if (!valid_reg[tail_reg]) begin
          data_reg[tail_reg] <= push_data;
        end
      end
    end else begin : g_load_push
      always @(posedge clk) begin
        if (do_push) begin
          data_reg[tail_reg] <= push_data;
        end
      end
    end
  endgenerate

  assign head_valid = valid_reg[head_reg];
  assign head_data  = data_reg[head_reg];
  assign count      = count_reg;
  assign slot_valid = valid_reg;

  genvar index;
  generate
    for (index = 0; index < DEPTH; index = index + 1) begin : g_slot
      assign slot_data[index*WIDTH+:WIDTH] = data_reg[index];
    end
  endgenerate

endmodule
