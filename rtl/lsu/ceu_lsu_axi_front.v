// Data master command front

module ceu_lsu_axi_front #(
    parameter L1_W = 8,
    parameter CS_W = 8
) (
    input wire clk,
    input wire rst_n,

    // Commands of the L1 and of the save engine
    input  wire            l1_valid,
    output wire            l1_ready,
    input  wire [L1_W-1:0] l1_data,
    input  wire            cs_valid,
    output wire            cs_ready,
    input  wire [CS_W-1:0] cs_data,

    // Oldest command of each source
    output wire [L1_W-1:0] l1_front,
    output wire [CS_W-1:0] cs_front,

    // Issue: an ID is free for the front command, and the channel is free
    input  wire l1_open,
    input  wire cs_open,
    input  wire free,
    output wire l1_go,
    output wire cs_go
);

  // Hold a command that cannot go on at once, so that the ready of each
  // source comes from a register and not from the ID queues or the channel
  reg             l1_skid_valid_reg;
  reg  [L1_W-1:0] l1_skid_reg;
  reg             cs_skid_valid_reg;
  reg  [CS_W-1:0] cs_skid_reg;

  // Round-robin turn, high while the engine goes first
  reg             turn_reg;

  wire            l1_front_valid = l1_skid_valid_reg || l1_valid;
  wire            cs_front_valid = cs_skid_valid_reg || cs_valid;
  wire            l1_accept = l1_valid && l1_ready;
  wire            cs_accept = cs_valid && cs_ready;
  wire            l1_eligible = l1_front_valid && l1_open;
  wire            cs_eligible = cs_front_valid && cs_open;

  assign l1_ready = !l1_skid_valid_reg;
  assign cs_ready = !cs_skid_valid_reg;

  assign l1_front = l1_skid_valid_reg ? l1_skid_reg : l1_data;
  assign cs_front = cs_skid_valid_reg ? cs_skid_reg : cs_data;

  // Give the channel to the source whose turn it is when both can go
  assign l1_go = free && l1_eligible && !(cs_eligible && turn_reg);
  assign cs_go = free && cs_eligible && !(l1_eligible && !turn_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg <= 1'b0;
    end else if (l1_go) begin
      turn_reg <= 1'b1;
    end else if (cs_go) begin
      turn_reg <= 1'b0;
    end
  end

  // Fill each command buffer when its front cannot issue
  always @(posedge clk) begin
    if (!rst_n) begin
      l1_skid_valid_reg <= 1'b0;
      cs_skid_valid_reg <= 1'b0;
    end else begin
      if (l1_skid_valid_reg) begin
        l1_skid_valid_reg <= !l1_go;
      end else begin
        l1_skid_valid_reg <= l1_accept && !l1_go;
      end
      if (cs_skid_valid_reg) begin
        cs_skid_valid_reg <= !cs_go;
      end else begin
        cs_skid_valid_reg <= cs_accept && !cs_go;
      end
    end
  end

  always @(posedge clk) begin
    if (!l1_skid_valid_reg) begin
      l1_skid_reg <= l1_data;
    end
    if (!cs_skid_valid_reg) begin
      cs_skid_reg <= cs_data;
    end
  end

endmodule
