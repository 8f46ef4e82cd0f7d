// Decode and instruction buffers

`include "ceu_defs.vh"

module ceu_decode #(
    parameter VARIANT = `CEU_VARIANT_G
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               fetch_valid,
    input  wire [            `CEU_SLOT_W-1:0] fetch_slot,
    input  wire [              `CEU_PC_W-1:0] fetch_pc,
    input  wire [         2*`CEU_INSTR_W-1:0] fetch_instr,
    input  wire                               fetch_second,
    input  wire                               fetch_error,
    input  wire                               launch_valid,
    input  wire [            `CEU_SLOT_W-1:0] launch_slot,
    input  wire                               free_valid,
    input  wire [            `CEU_SLOT_W-1:0] free_slot,
    output wire [           `CEU_WARPS*2-1:0] ibuf_count,
    output wire [             `CEU_WARPS-1:0] head_valid,
    output wire [`CEU_WARPS*`CEU_INSTR_W-1:0] head_instr,
    output wire [   `CEU_WARPS*`CEU_PC_W-1:0] head_pc,
    output wire [ `CEU_WARPS*`CEU_INFO_W-1:0] head_info,
    output wire [  `CEU_WARPS*`CEU_SEQ_W-1:0] head_seq,
    input  wire [             `CEU_PORTS-1:0] grant_valid,
    input  wire [ `CEU_PORTS*`CEU_SLOT_W-1:0] grant_slot
);

  // Register the block's reset for this unit
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam WARPS = `CEU_WARPS;
  localparam INSTR_W = `CEU_INSTR_W;
  localparam PC_W = `CEU_PC_W;
  localparam INFO_W = `CEU_INFO_W;
  localparam SEQ_W = `CEU_SEQ_W;
  localparam INSTR_BYTES = INSTR_W / 8;
  localparam PORTS = `CEU_PORTS;
  localparam SLOT_W = `CEU_SLOT_W;

  integer port;

  // Pop the granted heads
  reg [WARPS-1:0] pop;

  always @* begin
    pop = {WARPS{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      if (grant_valid[port]) begin
        pop[grant_slot[port*SLOT_W+:SLOT_W]] = 1'b1;
      end
    end
  end

  wire [INSTR_W-1:0] first_instr = fetch_instr[INSTR_W-1:0];
  wire [INSTR_W-1:0] second_instr = fetch_instr[2*INSTR_W-1:INSTR_W];
  wire [   PC_W-1:0] second_pc = fetch_pc + INSTR_BYTES;
  wire [ INFO_W-1:0] first_info;
  wire [ INFO_W-1:0] second_info;
  wire               second_kept;
  wire [        1:0] fetch_count;

  // Decode both instructions of the pair
  ceu_decode_info #(
      .VARIANT(VARIANT)
  ) u_first_info (
      .instr    (first_instr),
      .fetch_err(fetch_error),
      .info     (first_info)
  );

  ceu_decode_info #(
      .VARIANT(VARIANT)
  ) u_second_info (
      .instr    (second_instr),
      .fetch_err(1'b0),
      .info     (second_info)
  );

  // Drop the second instruction behind a control-port instruction
  assign second_kept = fetch_second && !fetch_error &&
      (first_info[`CEU_INFO_PORT] != `CEU_PORT_CTRL);
  assign fetch_count = second_kept ? 2'd2 : 2'd1;

  genvar warp;
  generate
    for (warp = 0; warp < WARPS; warp = warp + 1) begin : g_warp
      reg  [        1:0] count_reg;
      reg  [        1:0] count_next;
      reg  [  SEQ_W-1:0] seq_reg;
      reg  [INSTR_W-1:0] head_instr_reg;
      reg  [   PC_W-1:0] head_pc_reg;
      reg  [ INFO_W-1:0] head_info_reg;
      reg  [INSTR_W-1:0] tail_instr_reg;
      reg  [   PC_W-1:0] tail_pc_reg;
      reg  [ INFO_W-1:0] tail_info_reg;
      reg  [        1:0] remain;
      reg  [        1:0] room;
      reg  [        1:0] accepted;
      wire               flush;
      wire               write;
      wire               take;

      assign flush = (launch_valid && (launch_slot == warp)) || (free_valid && (free_slot == warp));
      assign write = fetch_valid && (fetch_slot == warp) && !flush;
      assign take = pop[warp] && (count_reg != 2'd0);

      // Count what stays and what fits
      always @* begin
        remain = count_reg - {1'b0, take};
        room = 2'd2 - remain;
        accepted = 2'd0;
        if (write) begin
          accepted = (fetch_count > room) ? room : fetch_count;
        end
        count_next = remain + accepted;
        if (flush) begin
          count_next = 2'd0;
        end
      end

      // Update the occupancy and the head sequence number
      always @(posedge clk) begin
        if (!rst_n_reg) begin
          count_reg <= 2'd0;
          seq_reg   <= {SEQ_W{1'b0}};
        end else begin
          count_reg <= count_next;
          if (flush) begin
            seq_reg <= {SEQ_W{1'b0}};
          end else if (take) begin
            seq_reg <= seq_reg + 1'b1;
          end
        end
      end

      // Move the entries, the head always at the first one
      always @(posedge clk) begin
        if (!rst_n_reg) begin
          head_info_reg <= {INFO_W{1'b0}};
          tail_info_reg <= {INFO_W{1'b0}};
        end else begin
          if (write && (remain == 2'd0)) begin
            head_instr_reg <= first_instr;
            head_pc_reg    <= fetch_pc;
            head_info_reg  <= first_info;
          end else if (take) begin
            head_instr_reg <= tail_instr_reg;
            head_pc_reg    <= tail_pc_reg;
            head_info_reg  <= tail_info_reg;
          end

          if (write && (remain == 2'd0)) begin
            tail_instr_reg <= second_instr;
            tail_pc_reg    <= second_pc;
            tail_info_reg  <= second_info;
          end else if (write && (remain == 2'd1)) begin
            tail_instr_reg <= first_instr;
            tail_pc_reg    <= fetch_pc;
            tail_info_reg  <= first_info;
          end
        end
      end

      assign ibuf_count[2*warp+:2] = count_reg;
      assign head_valid[warp] = (count_reg != 2'd0);
      assign head_instr[INSTR_W*warp+:INSTR_W] = head_instr_reg;
      assign head_pc[PC_W*warp+:PC_W] = head_pc_reg;
      assign head_info[INFO_W*warp+:INFO_W] = head_info_reg;
      assign head_seq[SEQ_W*warp+:SEQ_W] = seq_reg;
    end
  endgenerate

endmodule
