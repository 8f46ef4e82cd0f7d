// Per-ID tag queues

module ceu_lsu_axi_idq #(
    parameter IDS   = 16,
    parameter ID_W  = 4,
    parameter DEPTH = 16,
    parameter PTR_W = 4,
    parameter WIDTH = 10
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [ ID_W-1:0] push_id,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    input  wire [ ID_W-1:0] pop_id,
    output wire [WIDTH-1:0] head_data,
    output wire [  IDS-1:0] head_flag,
    output wire [  IDS-1:0] full,
    output wire [  IDS-1:0] empty
);

  reg [WIDTH-1:0] entry_reg[0:IDS*DEPTH-1];
  reg [PTR_W-1:0] head_reg[0:IDS-1];
  reg [PTR_W-1:0] tail_reg[0:IDS-1];
  reg [PTR_W:0] count_reg[0:IDS-1];

  integer id;

  wire [IDS-1:0] push_hit;
  wire [IDS-1:0] pop_hit;

  // Store pushed entries
  always @(posedge clk) begin
    if (push) begin
      entry_reg[push_id*DEPTH+tail_reg[push_id]] <= push_data;
    end
  end

  // Move pointers and counts
  always @(posedge clk) begin
    for (id = 0; id < IDS; id = id + 1) begin
      if (!rst_n) begin
        head_reg[id]  <= {PTR_W{1'b0}};
        tail_reg[id]  <= {PTR_W{1'b0}};
        count_reg[id] <= {(PTR_W + 1) {1'b0}};
      end else begin
        if (push_hit[id]) begin
          tail_reg[id] <= tail_reg[id] + 1'b1;
        end
        if (pop_hit[id]) begin
          head_reg[id] <= head_reg[id] + 1'b1;
        end
        count_reg[id] <= count_reg[id] + {{PTR_W{1'b0}}, push_hit[id]} - {{PTR_W{1'b0}}, pop_hit[id]};
      end
    end
  end

  // Flags and head
  genvar g;
  generate
    for (g = 0; g < IDS; g = g + 1) begin : g_flags
      assign push_hit[g] = push && (push_id == g);
      assign pop_hit[g] = pop && (pop_id == g);
      assign full[g] = (count_reg[g] == DEPTH);
      assign empty[g] = (count_reg[g] == 0);
    end
  endgenerate

  // Read the head of every ID from registers, so that pop_id selects last
  wire [WIDTH-1:0] id_head[0:IDS-1];

  generate
    for (g = 0; g < IDS; g = g + 1) begin : g_head
      assign id_head[g]   = entry_reg[g*DEPTH+head_reg[g]];
      assign head_flag[g] = id_head[g][WIDTH-1];
    end
  endgenerate

  assign head_data = id_head[pop_id];

endmodule
