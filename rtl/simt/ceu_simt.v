// SIMT control

`include "ceu_defs.vh"

module ceu_simt (
    input  wire                                           clk,
    input  wire                                           rst_n,
    input  wire                                           launch_valid,
    input  wire [                        `CEU_SLOT_W-1:0] launch_slot,
    input  wire [                      `CEU_CHANNELS-1:0] launch_mask,
    input  wire                                           launch_restore,
    input  wire                                           grant_valid,
    input  wire [                        `CEU_SLOT_W-1:0] grant_slot,
    input  wire [            `CEU_WARPS*`CEU_INSTR_W-1:0] head_instr,
    input  wire [               `CEU_WARPS*`CEU_PC_W-1:0] head_pc,
    input  wire [             `CEU_WARPS*`CEU_INFO_W-1:0] head_info,
    input  wire [              `CEU_WARPS*`CEU_SEQ_W-1:0] head_seq,
    input  wire [              `CEU_WARPS*`CEU_CTX_W-1:0] warp_ctx,
    output wire [           `CEU_WARPS*`CEU_CHANNELS-1:0] active_mask,
    output wire [`CEU_WARPS*`CEU_PREDS*`CEU_CHANNELS-1:0] pred_file,
    input  wire [                      `CEU_PW_PORTS-1:0] pw_valid,
    input  wire [          `CEU_PW_PORTS*`CEU_SLOT_W-1:0] pw_slot,
    input  wire [                    `CEU_PW_PORTS*2-1:0] pw_preg,
    input  wire [        `CEU_PW_PORTS*`CEU_CHANNELS-1:0] pw_mask,
    input  wire [        `CEU_PW_PORTS*`CEU_CHANNELS-1:0] pw_value,
    output reg                                            redirect_valid,
    output reg  [                        `CEU_SLOT_W-1:0] redirect_slot,
    output reg  [                          `CEU_PC_W-1:0] redirect_pc,
    output reg                                            ctrl_done_valid,
    output reg  [                        `CEU_SLOT_W-1:0] ctrl_done_slot,
    output reg                                            bar_arrive_valid,
    output reg  [                        `CEU_SLOT_W-1:0] bar_arrive_slot,
    input  wire [                         `CEU_WARPS-1:0] bar_release,
    output reg                                            exit_valid,
    output reg  [                        `CEU_SLOT_W-1:0] exit_slot,
    output reg                                            fault_valid,
    output wire [                        `CEU_FREP_W-1:0] fault_report,
    output reg                                            ret_valid,
    output wire [                         `CEU_RET_W-1:0] ret_bus,
    output wire [                         `CEU_WARPS-1:0] bar_wait,
    output wire [                         `CEU_WARPS-1:0] ctrl_hold,
    input  wire                                           st_rd_valid,
    output wire                                           st_rd_ready,
    input  wire [                        `CEU_SLOT_W-1:0] st_rd_slot,
    output wire                                           st_rd_done,
    output wire [                      `CEU_CHANNELS-1:0] st_active,
    output wire [           `CEU_PREDS*`CEU_CHANNELS-1:0] st_preds,
    output wire [                                    4:0] st_depth,
    output wire [                   `CEU_STACK_DEPTH-1:0] st_loop,
    output wire [                   `CEU_STACK_DEPTH-1:0] st_else,
    output wire [     `CEU_STACK_DEPTH*`CEU_CHANNELS-1:0] st_entry,
    output wire [     `CEU_STACK_DEPTH*`CEU_CHANNELS-1:0] st_other,
    output wire                                           st_bar,
    output wire [                          `CEU_PC_W-1:0] st_bar_pc,
    input  wire                                           st_ld_valid,
    output wire                                           st_ld_ready,
    input  wire [                        `CEU_SLOT_W-1:0] st_ld_slot,
    input  wire [           `CEU_PREDS*`CEU_CHANNELS-1:0] st_ld_preds,
    input  wire [                                    4:0] st_ld_depth,
    input  wire [                   `CEU_STACK_DEPTH-1:0] st_ld_loop,
    input  wire [                   `CEU_STACK_DEPTH-1:0] st_ld_else,
    input  wire [     `CEU_STACK_DEPTH*`CEU_CHANNELS-1:0] st_ld_entry,
    input  wire [     `CEU_STACK_DEPTH*`CEU_CHANNELS-1:0] st_ld_other
);

  // Register the block's reset for this unit
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam WARPS = `CEU_WARPS;
  localparam CH = `CEU_CHANNELS;
  localparam SLOT_W = `CEU_SLOT_W;
  localparam PC_W = `CEU_PC_W;
  localparam SEQ_W = `CEU_SEQ_W;
  localparam DEPTH_W = 5;
  localparam LEVEL_W = 4;
  localparam FRAMES = `CEU_STACK_DEPTH;
  localparam FRAME_W = 3 * CH + 2;
  localparam FRAME_LOOP = 3 * CH;
  localparam FRAME_ELSE = 3 * CH + 1;
  localparam STACK_WORDS = WARPS * FRAMES;
  localparam STACK_ADDR_W = SLOT_W + LEVEL_W;
  localparam PRED_BITS = `CEU_PREDS * CH;

  integer w;
  integer p;
  integer k;

  // Per-warp state
  reg [WARPS*CH-1:0] active_reg;
  reg [WARPS*CH-1:0] active_next;
  reg [WARPS*CH-1:0] alive_reg;
  reg [WARPS*CH-1:0] alive_next;
  reg [WARPS*CH-1:0] removed_reg;
  reg [WARPS*CH-1:0] removed_next;
  reg [WARPS*CH-1:0] cont_reg;
  reg [WARPS*CH-1:0] cont_next;
  reg [WARPS*DEPTH_W-1:0] depth_reg;
  reg [WARPS*DEPTH_W-1:0] depth_next;
  reg [WARPS*DEPTH_W-1:0] loops_reg;
  reg [WARPS*DEPTH_W-1:0] loops_next;
  reg [WARPS*PRED_BITS-1:0] pred_reg;
  reg [WARPS*PRED_BITS-1:0] pred_next;
  reg [WARPS-1:0] bar_wait_reg;
  reg [WARPS-1:0] bar_wait_next;
  reg [WARPS-1:0] pending_reg;
  reg [WARPS-1:0] pending_next;
  reg [SLOT_W-1:0] turn_reg;
  reg [WARPS*PC_W-1:0] hold_pc_reg;
  reg [WARPS*SEQ_W-1:0] hold_seq_reg;
  reg [WARPS*8-1:0] hold_op_reg;
  reg [WARPS*CH-1:0] hold_exec_reg;
  reg [WARPS*PC_W-1:0] hold_next_pc_reg;
  reg [WARPS*`CEU_FAULT_W-1:0] hold_code_reg;
  reg [WARPS-1:0] hold_ended_reg;

  // Execute stage registers
  reg ex_valid_reg;
  reg [WARPS-1:0] ex_done_reg;
  reg [SLOT_W-1:0] ex_slot_reg;
  reg [7:0] ex_op_reg;
  reg ex_illegal_reg;
  reg ex_fetch_error_reg;
  reg ex_gen_reg;
  reg ex_gneg_reg;
  reg [PC_W-1:0] ex_pc_reg;
  reg [PC_W-1:0] ex_target_reg;
  reg [SEQ_W-1:0] ex_seq_reg;
  reg [CH-1:0] ex_active_reg;
  reg [CH-1:0] ex_alive_reg;
  reg [CH-1:0] ex_removed_reg;
  reg [CH-1:0] ex_cont_reg;
  reg [DEPTH_W-1:0] ex_depth_reg;
  reg [DEPTH_W-1:0] ex_loops_reg;
  reg [1:0] ex_gpred_reg;
  reg [PRED_BITS-1:0] ex_preds_reg;

  // Retire and fault fields
  reg [SLOT_W-1:0] ret_slot_reg;
  reg [`CEU_CTX_W-1:0] ret_ctx_reg;
  reg [SEQ_W-1:0] ret_seq_reg;
  reg [PC_W-1:0] ret_pc_reg;
  reg [7:0] ret_op_reg;
  reg [CH-1:0] ret_exec_reg;
  reg [CH-1:0] ret_active_reg;
  reg [PC_W-1:0] ret_next_pc_reg;
  reg ret_fault_reg;
  reg [`CEU_FAULT_W-1:0] ret_code_reg;
  reg [DEPTH_W-1:0] ret_depth_reg;

  // Select the granted head
  // Only the control fields of the head are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEU_INSTR_W-1:0] grant_instr = head_instr[grant_slot*`CEU_INSTR_W+:`CEU_INSTR_W];
  wire [`CEU_INFO_W-1:0] grant_info = head_info[grant_slot*`CEU_INFO_W+:`CEU_INFO_W];
  wire [DEPTH_W-1:0] grant_depth = depth_reg[grant_slot*DEPTH_W+:DEPTH_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // Mark the warp that completes from the execute stage
  // Take the barrier from the opcode alone, which keeps the mark off the stack
  // checks and off bar_release. A BAR faults only by a decode fault, and it
  // completes only through the queue. The mark is one-hot, so the completion
  // pick reads registers only and needs no compare against ex_slot_reg.
  wire grant_bar = (grant_instr[`CEU_I_OP] == `CEU_OP_BAR) &&
      !grant_info[`CEU_INFO_ILLEGAL] && !grant_info[`CEU_INFO_FETCH_ERR];

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      ex_valid_reg <= 1'b0;
      ex_done_reg  <= {WARPS{1'b0}};
    end else begin
      ex_valid_reg <= grant_valid;
      ex_done_reg  <= (grant_valid && !grant_bar) ? ({{(WARPS - 1) {1'b0}}, 1'b1} << grant_slot) :
          {WARPS{1'b0}};
    end
  end

  // Read the granted warp's state for the execute stage
  // A warp has at most one control instruction in flight, so only a
  // predicate write can change its state between the grant and the execute
  // cycle, and the predicate writes of the grant cycle are merged here.
  reg     [PRED_BITS-1:0] grant_preds;
  integer                 write_port;
  integer                 channel;

  always @* begin
    grant_preds = pred_reg[grant_slot*PRED_BITS+:PRED_BITS];
    for (write_port = 0; write_port < `CEU_PW_PORTS; write_port = write_port + 1) begin
      if (pw_valid[write_port] && (pw_slot[write_port*SLOT_W+:SLOT_W] == grant_slot)) begin
        for (channel = 0; channel < CH; channel = channel + 1) begin
          if (pw_mask[write_port*CH+channel]) begin
            grant_preds[pw_preg[2*write_port+:2]*CH+channel] = pw_value[write_port*CH+channel];
          end
        end
      end
    end
  end

  // Take the state every cycle, which keeps grant_valid off its enables
  always @(posedge clk) begin
    ex_active_reg <= active_reg[grant_slot*CH+:CH];
    ex_alive_reg <= alive_reg[grant_slot*CH+:CH];
    ex_removed_reg <= removed_reg[grant_slot*CH+:CH];
    ex_cont_reg <= cont_reg[grant_slot*CH+:CH];
    ex_depth_reg <= grant_depth;
    ex_loops_reg <= loops_reg[grant_slot*DEPTH_W+:DEPTH_W];
    ex_gpred_reg <= grant_instr[`CEU_I_GPRED];
    ex_preds_reg <= grant_preds;
  end

  always @(posedge clk) begin
    if (grant_valid) begin
      ex_slot_reg <= grant_slot;
      ex_op_reg <= grant_instr[`CEU_I_OP];
      ex_illegal_reg <= grant_info[`CEU_INFO_ILLEGAL];
      ex_fetch_error_reg <= grant_info[`CEU_INFO_FETCH_ERR];
      ex_gen_reg <= grant_instr[`CEU_I_GEN];
      ex_gneg_reg <= grant_instr[`CEU_I_GNEG];
      ex_pc_reg <= head_pc[grant_slot*PC_W+:PC_W];
      ex_target_reg <= grant_instr[`CEU_I_TARGET];
      ex_seq_reg <= head_seq[grant_slot*SEQ_W+:SEQ_W];
    end
  end

  // Mask stack frames
  // Frames live in a RAM, so a BREAK, CONTINUE or EXIT cannot rewrite the
  // frames it affects. Instead the removed channels are kept per warp (alive
  // for EXIT, removed for the frames above the innermost loop) and masked out
  // when a frame is read back, and a LOOP frame saves the outer loop's masks.
  // Each frame also holds its kind and its else flag, so the top frame's kind
  // arrives with its masks. ELSE writes its frame back with the flag set.
  wire [     FRAME_W-1:0] top_frame;
  wire                    frame_wr_en;
  wire [STACK_ADDR_W-1:0] frame_wr_addr;
  wire [     FRAME_W-1:0] frame_wr_data;
  wire [STACK_ADDR_W-1:0] frame_rd_addr = {grant_slot, grant_depth[LEVEL_W-1:0] - 4'd1};
  wire                    port_rd_en;
  wire [STACK_ADDR_W-1:0] port_rd_addr;
  wire                    port_wr_en;
  wire [STACK_ADDR_W-1:0] port_wr_addr;
  wire [     FRAME_W-1:0] port_wr_data;

  // Share the RAM with the state ports
  // A grant always reads, and the read port uses only cycles without one.
  // The load port writes only while no control instruction executes, so
  // the write side is chosen by a register.
  wire                    stack_rd_en = grant_valid | port_rd_en;
  wire [STACK_ADDR_W-1:0] stack_rd_addr = grant_valid ? frame_rd_addr : port_rd_addr;
  wire                    stack_wr_en = frame_wr_en | port_wr_en;
  wire [STACK_ADDR_W-1:0] stack_wr_addr = ex_valid_reg ? frame_wr_addr : port_wr_addr;
  wire [     FRAME_W-1:0] stack_wr_data = ex_valid_reg ? frame_wr_data : port_wr_data;

  ceu_ram_1r1w #(
      .DEPTH (STACK_WORDS),
      .WIDTH (FRAME_W),
      .ADDR_W(STACK_ADDR_W)
  ) u_stack (
      .clk    (clk),
      .wr_en  (stack_wr_en),
      .wr_addr(stack_wr_addr),
      .wr_data(stack_wr_data),
      .rd_en  (stack_rd_en),
      .rd_addr(stack_rd_addr),
      .rd_data(top_frame)
  );

  // Read the executing warp
  wire [          CH-1:0] ex_active = ex_active_reg;
  wire [          CH-1:0] ex_alive = ex_alive_reg;
  wire [          CH-1:0] ex_removed = ex_removed_reg;
  wire [          CH-1:0] ex_cont = ex_cont_reg;
  wire [     DEPTH_W-1:0] ex_depth = ex_depth_reg;
  wire [     DEPTH_W-1:0] ex_loops = ex_loops_reg;
  wire [     LEVEL_W-1:0] ex_top_level = ex_depth[LEVEL_W-1:0] - 4'd1;
  wire                    ex_top_loop = top_frame[FRAME_LOOP];
  wire                    ex_top_in_else = top_frame[FRAME_ELSE];
  wire [          CH-1:0] ex_guard_pred = ex_preds_reg[ex_gpred_reg*CH+:CH];

  wire [          CH-1:0] x_exec;
  wire [          CH-1:0] x_active;
  wire [          CH-1:0] x_alive;
  wire [          CH-1:0] x_removed;
  wire [          CH-1:0] x_cont;
  wire [     DEPTH_W-1:0] x_depth;
  wire [     DEPTH_W-1:0] x_loops;
  wire                    x_push;
  wire                    x_push_loop;
  wire [     LEVEL_W-1:0] x_push_level;
  wire [          CH-1:0] x_push_entry;
  wire [          CH-1:0] x_push_second;
  wire [          CH-1:0] x_push_third;
  wire                    x_mark_else;
  wire                    x_barrier;
  wire                    x_ended;
  wire                    x_faulted;
  wire [`CEU_FAULT_W-1:0] x_fault_code;
  wire [        PC_W-1:0] x_next_pc;

  ceu_simt_exec u_exec (
      .op          (ex_op_reg),
      .illegal     (ex_illegal_reg),
      .fetch_error (ex_fetch_error_reg),
      .guard_en    (ex_gen_reg),
      .guard_neg   (ex_gneg_reg),
      .guard_pred  (ex_guard_pred),
      .pc          (ex_pc_reg),
      .target      (ex_target_reg),
      .active      (ex_active),
      .alive       (ex_alive),
      .removed     (ex_removed),
      .cont        (ex_cont),
      .depth       (ex_depth),
      .loops       (ex_loops),
      .top_loop    (ex_top_loop),
      .top_in_else (ex_top_in_else),
      .top_entry   (top_frame[0+:CH]),
      .top_second  (top_frame[CH+:CH]),
      .top_third   (top_frame[2*CH+:CH]),
      .exec        (x_exec),
      .active_next (x_active),
      .alive_next  (x_alive),
      .removed_next(x_removed),
      .cont_next   (x_cont),
      .depth_next  (x_depth),
      .loops_next  (x_loops),
      .push        (x_push),
      .push_loop   (x_push_loop),
      .push_level  (x_push_level),
      .push_entry  (x_push_entry),
      .push_second (x_push_second),
      .push_third  (x_push_third),
      .mark_else   (x_mark_else),
      .barrier     (x_barrier),
      .ended       (x_ended),
      .faulted     (x_faulted),
      .fault_code  (x_fault_code),
      .next_pc     (x_next_pc)
  );

  // Write a pushed frame, or mark the top frame's else
  assign frame_wr_en   = ex_valid_reg & (x_push | x_mark_else);
  assign frame_wr_addr = {ex_slot_reg, x_push ? x_push_level : ex_top_level};
  assign frame_wr_data = x_push ? {1'b0, x_push_loop, x_push_third, x_push_second, x_push_entry} :
      {1'b1, top_frame[FRAME_LOOP:0]};

  // Read and load the state of a stopped warp
  wire                 load_apply;
  wire [   SLOT_W-1:0] load_apply_slot;
  wire [PRED_BITS-1:0] load_preds;
  wire [  DEPTH_W-1:0] load_depth;
  wire [  DEPTH_W-1:0] load_loops;
  wire [       CH-1:0] load_cont;
  wire [       CH-1:0] load_alive;

  ceu_simt_port u_port (
      .clk            (clk),
      .rst_n          (rst_n_reg),
      .st_rd_valid    (st_rd_valid),
      .st_rd_ready    (st_rd_ready),
      .st_rd_slot     (st_rd_slot),
      .st_rd_done     (st_rd_done),
      .st_active      (st_active),
      .st_preds       (st_preds),
      .st_depth       (st_depth),
      .st_loop        (st_loop),
      .st_else        (st_else),
      .st_entry       (st_entry),
      .st_other       (st_other),
      .st_bar         (st_bar),
      .st_bar_pc      (st_bar_pc),
      .slot_active    (active_reg[st_rd_slot*CH+:CH]),
      .slot_alive     (alive_reg[st_rd_slot*CH+:CH]),
      .slot_removed   (removed_reg[st_rd_slot*CH+:CH]),
      .slot_cont      (cont_reg[st_rd_slot*CH+:CH]),
      .slot_depth     (depth_reg[st_rd_slot*DEPTH_W+:DEPTH_W]),
      .slot_preds     (pred_reg[st_rd_slot*PRED_BITS+:PRED_BITS]),
      .slot_bar       (bar_wait_reg[st_rd_slot]),
      .slot_bar_pc    (hold_pc_reg[st_rd_slot*PC_W+:PC_W]),
      .st_ld_valid    (st_ld_valid),
      .st_ld_ready    (st_ld_ready),
      .st_ld_slot     (st_ld_slot),
      .st_ld_preds    (st_ld_preds),
      .st_ld_depth    (st_ld_depth),
      .st_ld_loop     (st_ld_loop),
      .st_ld_else     (st_ld_else),
      .st_ld_entry    (st_ld_entry),
      .st_ld_other    (st_ld_other),
      .load_apply     (load_apply),
      .load_apply_slot(load_apply_slot),
      .load_preds     (load_preds),
      .load_depth     (load_depth),
      .load_loops     (load_loops),
      .load_cont      (load_cont),
      .load_alive     (load_alive),
      .grant_valid    (grant_valid),
      .ex_valid       (ex_valid_reg),
      .frame_rd_en    (port_rd_en),
      .frame_rd_addr  (port_rd_addr),
      .frame_rd_data  (top_frame),
      .frame_wr_en    (port_wr_en),
      .frame_wr_addr  (port_wr_addr),
      .frame_wr_data  (port_wr_data),
      .ctrl_hold      (ctrl_hold)
  );

  // Queue completions per warp and send one per cycle
  // Completions leave in round-robin order, so a released barrier is not
  // starved by a stream of control instructions from other warps. A warp has
  // at most one completion waiting, so the per-warp holding registers suffice.
  // A BAR released in its own execute cycle completes from the queue a cycle
  // later.
  // Pick the first candidate after the last one sent, with the lowest set
  // bit found by a carry rather than by a chain over the warps
  wire [ WARPS-1:0] candidates;
  wire [ WARPS-1:0] turn_after;
  wire [ WARPS-1:0] candidates_after;
  wire [ WARPS-1:0] pick_pool;
  wire [ WARPS-1:0] pick_bit;
  reg  [SLOT_W-1:0] pick;
  wire              pick_valid;

  assign candidates = pending_reg | ex_done_reg;
  assign turn_after = ~(({{(WARPS - 1) {1'b0}}, 1'b1} << turn_reg) |
      (({{(WARPS - 1) {1'b0}}, 1'b1} << turn_reg) - 1'b1));
  assign candidates_after = candidates & turn_after;
  assign pick_pool = (|candidates_after) ? candidates_after : candidates;
  assign pick_bit = pick_pool & (~pick_pool + 1'b1);
  assign pick_valid = |candidates;

  always @* begin
    pick = {SLOT_W{1'b0}};
    for (k = 0; k < WARPS; k = k + 1) begin
      pick = pick | (pick_bit[k] ? k[SLOT_W-1:0] : {SLOT_W{1'b0}});
    end
    if (!pick_valid) begin
      pick = turn_reg;
    end
  end

  wire pick_direct = |(pick_bit & ex_done_reg);

  // Take the alive mask of a restored warp from its load
  // A restore may launch the slot in the cycle in which its load is written.
  wire [CH-1:0] restore_alive = (load_apply && (load_apply_slot == launch_slot)) ? load_alive :
      alive_reg[launch_slot*CH+:CH];

  // Next warp state
  always @* begin
    active_next = active_reg;
    alive_next = alive_reg;
    removed_next = removed_reg;
    cont_next = cont_reg;
    depth_next = depth_reg;
    loops_next = loops_reg;
    pred_next = pred_reg;
    bar_wait_next = bar_wait_reg & ~bar_release;
    pending_next = pending_reg | (bar_wait_reg & bar_release);

    // Apply the executed instruction
    if (ex_valid_reg) begin
      active_next[ex_slot_reg*CH+:CH] = x_active;
      alive_next[ex_slot_reg*CH+:CH] = x_alive;
      removed_next[ex_slot_reg*CH+:CH] = x_removed;
      cont_next[ex_slot_reg*CH+:CH] = x_cont;
      depth_next[ex_slot_reg*DEPTH_W+:DEPTH_W] = x_depth;
      loops_next[ex_slot_reg*DEPTH_W+:DEPTH_W] = x_loops;
      if (x_barrier) begin
        bar_wait_next[ex_slot_reg] = ~bar_release[ex_slot_reg];
        pending_next[ex_slot_reg]  = bar_release[ex_slot_reg];
      end
    end

    // Queue the executed completion and send the picked one
    pending_next = (pending_next | ex_done_reg) & ~pick_bit;

    // Write compare results, port 1 last
    for (p = 0; p < `CEU_PW_PORTS; p = p + 1) begin
      if (pw_valid[p]) begin
        for (w = 0; w < CH; w = w + 1) begin
          if (pw_mask[p*CH+w]) begin
            pred_next[{pw_slot[p*SLOT_W+:SLOT_W], pw_preg[2*p+:2]}*CH+w] = pw_value[p*CH+w];
          end
        end
      end
    end

    // Load the registers of a slot placed for a restore
    if (load_apply) begin
      alive_next[load_apply_slot*CH+:CH] = load_alive;
      removed_next[load_apply_slot*CH+:CH] = {CH{1'b0}};
      cont_next[load_apply_slot*CH+:CH] = load_cont;
      depth_next[load_apply_slot*DEPTH_W+:DEPTH_W] = load_depth;
      loops_next[load_apply_slot*DEPTH_W+:DEPTH_W] = load_loops;
      pred_next[load_apply_slot*PRED_BITS+:PRED_BITS] = load_preds;
    end

    // Start a launched warp
    if (launch_valid) begin
      active_next[launch_slot*CH+:CH] = launch_mask;
      bar_wait_next[launch_slot] = 1'b0;
      pending_next[launch_slot] = 1'b0;
      if (launch_restore) begin
        alive_next[launch_slot*CH+:CH] = restore_alive | launch_mask;
      end else begin
        alive_next[launch_slot*CH+:CH] = launch_mask;
        removed_next[launch_slot*CH+:CH] = {CH{1'b0}};
        cont_next[launch_slot*CH+:CH] = {CH{1'b0}};
        depth_next[launch_slot*DEPTH_W+:DEPTH_W] = {DEPTH_W{1'b0}};
        loops_next[launch_slot*DEPTH_W+:DEPTH_W] = {DEPTH_W{1'b0}};
        pred_next[launch_slot*PRED_BITS+:PRED_BITS] = {PRED_BITS{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      active_reg <= {WARPS * CH{1'b0}};
      alive_reg <= {WARPS * CH{1'b0}};
      removed_reg <= {WARPS * CH{1'b0}};
      cont_reg <= {WARPS * CH{1'b0}};
      depth_reg <= {WARPS * DEPTH_W{1'b0}};
      loops_reg <= {WARPS * DEPTH_W{1'b0}};
      pred_reg <= {WARPS * PRED_BITS{1'b0}};
      bar_wait_reg <= {WARPS{1'b0}};
      pending_reg <= {WARPS{1'b0}};
      turn_reg <= {SLOT_W{1'b0}};
    end else begin
      active_reg <= active_next;
      alive_reg <= alive_next;
      removed_reg <= removed_next;
      cont_reg <= cont_next;
      depth_reg <= depth_next;
      loops_reg <= loops_next;
      pred_reg <= pred_next;
      bar_wait_reg <= bar_wait_next;
      pending_reg <= pending_next;
      if (pick_valid) begin
        turn_reg <= pick;
      end
    end
  end

  // Hold every executed completion
  // The holding registers are written also when the completion leaves at
  // once, which keeps the pick off their enables. The warp has no other
  // completion waiting, so nothing is lost.
  always @(posedge clk) begin
    if (ex_valid_reg) begin
      hold_pc_reg[ex_slot_reg*PC_W+:PC_W] <= ex_pc_reg;
      hold_seq_reg[ex_slot_reg*SEQ_W+:SEQ_W] <= ex_seq_reg;
      hold_op_reg[ex_slot_reg*8+:8] <= ex_op_reg;
      hold_exec_reg[ex_slot_reg*CH+:CH] <= x_exec;
      hold_next_pc_reg[ex_slot_reg*PC_W+:PC_W] <= x_next_pc;
      hold_code_reg[ex_slot_reg*`CEU_FAULT_W+:`CEU_FAULT_W] <= x_fault_code;
      hold_ended_reg[ex_slot_reg] <= x_ended;
    end
  end

  // Select the fields of the picked completion
  wire [`CEU_FAULT_W-1:0] pick_code = pick_direct ? x_fault_code :
      hold_code_reg[pick*`CEU_FAULT_W+:`CEU_FAULT_W];
  wire pick_faulted = pick_direct ? x_faulted : (pick_code != `CEU_FAULT_NONE);
  wire pick_ended = pick_direct ? x_ended : hold_ended_reg[pick];
  wire [PC_W-1:0] pick_next_pc = pick_direct ? x_next_pc : hold_next_pc_reg[pick*PC_W+:PC_W];

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      ctrl_done_valid <= 1'b0;
      redirect_valid <= 1'b0;
      ret_valid <= 1'b0;
      bar_arrive_valid <= 1'b0;
      exit_valid <= 1'b0;
      fault_valid <= 1'b0;
    end else begin
      ctrl_done_valid <= pick_valid;
      redirect_valid <= pick_valid & ~pick_faulted & ~pick_ended;
      ret_valid <= pick_valid;
      bar_arrive_valid <= ex_valid_reg & x_barrier;
      exit_valid <= pick_valid & pick_ended;
      fault_valid <= pick_valid & pick_faulted;
    end
  end

  always @(posedge clk) begin
    ctrl_done_slot <= pick;
    redirect_slot <= pick;
    redirect_pc <= pick_next_pc;
    exit_slot <= pick;
    bar_arrive_slot <= ex_slot_reg;
    ret_slot_reg <= pick;
    ret_ctx_reg <= warp_ctx[pick*`CEU_CTX_W+:`CEU_CTX_W];
    ret_next_pc_reg <= pick_next_pc;
    ret_fault_reg <= pick_faulted;
    ret_code_reg <= pick_code;
    if (pick_direct) begin
      ret_seq_reg <= ex_seq_reg;
      ret_pc_reg <= ex_pc_reg;
      ret_op_reg <= ex_op_reg;
      ret_exec_reg <= x_exec;
      ret_active_reg <= x_active;
      ret_depth_reg <= x_depth;
    end else begin
      ret_seq_reg <= hold_seq_reg[pick*SEQ_W+:SEQ_W];
      ret_pc_reg <= hold_pc_reg[pick*PC_W+:PC_W];
      ret_op_reg <= hold_op_reg[pick*8+:8];
      ret_exec_reg <= hold_exec_reg[pick*CH+:CH];
      ret_active_reg <= active_reg[pick*CH+:CH];
      ret_depth_reg <= depth_reg[pick*DEPTH_W+:DEPTH_W];
    end
  end

  // Assemble the retire event
  reg [`CEU_RET_W-1:0] ret_word;

  always @* begin
    ret_word = {`CEU_RET_W{1'b0}};
    ret_word[`CEU_RET_SLOT] = ret_slot_reg;
    ret_word[`CEU_RET_CTX] = ret_ctx_reg;
    ret_word[`CEU_RET_SEQ] = ret_seq_reg;
    ret_word[`CEU_RET_PC] = ret_pc_reg;
    ret_word[`CEU_RET_OP] = ret_op_reg;
    ret_word[`CEU_RET_EXEC] = ret_exec_reg;
    ret_word[`CEU_RET_ACTIVE] = ret_active_reg;
    ret_word[`CEU_RET_NEXT_PC] = ret_next_pc_reg;
    ret_word[`CEU_RET_FAULT] = ret_fault_reg;
    ret_word[`CEU_RET_CODE] = ret_code_reg;
    ret_word[`CEU_RET_DEPTH] = ret_depth_reg;
  end

  assign ret_bus = ret_word;

  // Report precise faults
  reg [`CEU_FREP_W-1:0] fault_word;

  always @* begin
    fault_word = {`CEU_FREP_W{1'b0}};
    fault_word[`CEU_FREP_CODE] = ret_code_reg;
    fault_word[`CEU_FREP_CTX] = ret_ctx_reg;
    fault_word[`CEU_FREP_SLOT] = ret_slot_reg;
    fault_word[`CEU_FREP_PC] = ret_pc_reg;
    if (ret_code_reg == `CEU_FAULT_FETCH) begin
      fault_word[`CEU_FREP_ADDR] = ret_pc_reg;
    end
  end

  assign fault_report = fault_word;

  // Report the barrier wait from its register, because bar_release is an
  // input. The wait still shows in the cycle in which its release is taken.
  assign bar_wait = bar_wait_reg;
  assign active_mask = active_reg;
  assign pred_file = pred_reg;

endmodule
