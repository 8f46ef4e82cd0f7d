// Scoreboard

`include "ceu_defs.vh"

module ceu_scoreboard (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [              `CEU_WARPS-1:0] head_valid,
    input  wire [ `CEU_WARPS*`CEU_INSTR_W-1:0] head_instr,
    input  wire [  `CEU_WARPS*`CEU_INFO_W-1:0] head_info,
    input  wire [              `CEU_WARPS-1:0] warp_valid,
    input  wire [   `CEU_WARPS*`CEU_CTX_W-1:0] warp_ctx,
    input  wire [`CEU_CONTEXTS*`CEU_CTX_W-1:0] ctx_state,
    input  wire [           `CEU_CONTEXTS-1:0] ctx_stop,
    input  wire [              `CEU_WARPS-1:0] ctrl_hold,
    input  wire                                launch_valid,
    input  wire [             `CEU_SLOT_W-1:0] launch_slot,
    input  wire [              `CEU_PORTS-1:0] grant_valid,
    input  wire [  `CEU_PORTS*`CEU_SLOT_W-1:0] grant_slot,
    output wire [ `CEU_WARPS*`CEU_SB_ID_W-1:0] free_id,
    input  wire [               `CEU_RELS-1:0] rel_valid,
    input  wire [   `CEU_RELS*`CEU_SLOT_W-1:0] rel_slot,
    input  wire [  `CEU_RELS*`CEU_SB_ID_W-1:0] rel_id,
    input  wire [                `CEU_SDS-1:0] src_done_valid,
    input  wire [    `CEU_SDS*`CEU_SLOT_W-1:0] src_done_slot,
    input  wire                                ctrl_done_valid,
    input  wire [             `CEU_SLOT_W-1:0] ctrl_done_slot,
    input  wire                                mem_inc_valid,
    input  wire [             `CEU_SLOT_W-1:0] mem_inc_slot,
    input  wire                                mem_dec_valid,
    input  wire [             `CEU_SLOT_W-1:0] mem_dec_slot,
    input  wire [               `CEU_FSRC-1:0] fault_valid,
    input  wire [   `CEU_FSRC*`CEU_FREP_W-1:0] fault_report,
    output wire [   `CEU_PORTS*`CEU_WARPS-1:0] req,
    output wire [            `CEU_WARPS*2-1:0] head_kind,
    output wire [              `CEU_WARPS-1:0] idle,
    output wire [              `CEU_WARPS-1:0] quiet
);

  // Register the block's reset for this unit
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam WARPS = `CEU_WARPS;
  localparam SLOT_W = `CEU_SLOT_W;
  localparam CTX_W = `CEU_CTX_W;
  localparam [1:0] CTRL_PORT = `CEU_PORT_CTRL;

  genvar slot;
  genvar port;
  integer p;

  // Find the contexts that report a fault in this cycle
  // The control block moves such a context to drain at the next edge. A
  // fault releases the entry of its instruction in the cycle in which it is
  // reported, so ready must not rise for a dependent in that edge.
  reg [`CEU_CONTEXTS-1:0] faulted;

  always @* begin
    faulted = {`CEU_CONTEXTS{1'b0}};
    for (p = 0; p < `CEU_FSRC; p = p + 1) begin
      if (fault_valid[p]) begin
        faulted = faulted | ({{`CEU_CONTEXTS - 1{1'b0}}, 1'b1} <<
            fault_report[p*`CEU_FREP_W+8+:CTX_W]);
      end
    end
  end

  generate
    for (slot = 0; slot < WARPS; slot = slot + 1) begin : g_warp
      reg granted_issue;
      reg granted_ctrl;
      reg [`CEU_RELS-1:0] rel_hit;
      reg src_done;
      wire [CTX_W-1:0] ctx = warp_ctx[slot*CTX_W+:CTX_W];
      wire live = warp_valid[slot] & (ctx_state[ctx*CTX_W+:CTX_W] == `CEU_CTX_ENABLED) &
          ~faulted[ctx];
      wire stop = ctx_stop[ctx];
      wire ready;
      wire [`CEU_PORT_W-1:0] ready_port;

      // Decode the slot-addressed pulses
      always @* begin
        granted_issue = 1'b0;
        granted_ctrl  = 1'b0;
        for (p = 0; p < `CEU_PORTS; p = p + 1) begin
          if (grant_valid[p] && grant_slot[p*SLOT_W+:SLOT_W] == slot) begin
            if (p[1:0] == CTRL_PORT) begin
              granted_ctrl = 1'b1;
            end else begin
              granted_issue = 1'b1;
            end
          end
        end
        for (p = 0; p < `CEU_RELS; p = p + 1) begin
          rel_hit[p] = rel_valid[p] && rel_slot[p*SLOT_W+:SLOT_W] == slot;
        end
        src_done = 1'b0;
        for (p = 0; p < `CEU_SDS; p = p + 1) begin
          if (src_done_valid[p] && src_done_slot[p*SLOT_W+:SLOT_W] == slot) begin
            src_done = 1'b1;
          end
        end
      end

      ceu_scoreboard_warp u_warp (
          .clk          (clk),
          .rst_n        (rst_n_reg),
          .launch       (launch_valid && launch_slot == slot),
          .head_valid   (head_valid[slot]),
          .head_instr   (head_instr[slot*`CEU_INSTR_W+:`CEU_INSTR_W]),
          .head_info    (head_info[slot*`CEU_INFO_W+:`CEU_INFO_W]),
          .live         (live),
          .stop         (stop),
          .ctrl_hold    (ctrl_hold[slot]),
          .granted_issue(granted_issue),
          .granted_ctrl (granted_ctrl),
          .rel_hit      (rel_hit),
          .rel_id       (rel_id),
          .src_done     (src_done),
          .ctrl_done    (ctrl_done_valid && ctrl_done_slot == slot),
          .mem_inc      (mem_inc_valid && mem_inc_slot == slot),
          .mem_dec      (mem_dec_valid && mem_dec_slot == slot),
          .free_id      (free_id[slot*`CEU_SB_ID_W+:`CEU_SB_ID_W]),
          .ready        (ready),
          .ready_port   (ready_port),
          .ready_kind   (head_kind[slot*2+:2]),
          .idle         (idle[slot]),
          .quiet        (quiet[slot])
      );

      // Request the port of the head
      for (port = 0; port < `CEU_PORTS; port = port + 1) begin : g_port
        assign req[port*WARPS+slot] = ready & (ready_port == port);
      end
    end
  endgenerate

endmodule
