// SIMT control instruction semantics

`include "ceu_defs.vh"

module ceu_simt_exec (
    input  wire [              7:0] op,
    input  wire                     illegal,
    input  wire                     fetch_error,
    input  wire                     guard_en,
    input  wire                     guard_neg,
    input  wire [`CEU_CHANNELS-1:0] guard_pred,
    input  wire [    `CEU_PC_W-1:0] pc,
    input  wire [    `CEU_PC_W-1:0] target,
    input  wire [`CEU_CHANNELS-1:0] active,
    input  wire [`CEU_CHANNELS-1:0] alive,
    input  wire [`CEU_CHANNELS-1:0] removed,
    input  wire [`CEU_CHANNELS-1:0] cont,
    input  wire [              4:0] depth,
    input  wire [              4:0] loops,
    input  wire                     top_loop,
    input  wire                     top_in_else,
    input  wire [`CEU_CHANNELS-1:0] top_entry,
    input  wire [`CEU_CHANNELS-1:0] top_second,
    input  wire [`CEU_CHANNELS-1:0] top_third,
    output reg  [`CEU_CHANNELS-1:0] exec,
    output reg  [`CEU_CHANNELS-1:0] active_next,
    output reg  [`CEU_CHANNELS-1:0] alive_next,
    output reg  [`CEU_CHANNELS-1:0] removed_next,
    output reg  [`CEU_CHANNELS-1:0] cont_next,
    output reg  [              4:0] depth_next,
    output reg  [              4:0] loops_next,
    output reg                      push,
    output reg                      push_loop,
    output reg  [              3:0] push_level,
    output reg  [`CEU_CHANNELS-1:0] push_entry,
    output reg  [`CEU_CHANNELS-1:0] push_second,
    output reg  [`CEU_CHANNELS-1:0] push_third,
    output reg                      mark_else,
    output reg                      barrier,
    output reg                      ended,
    output reg                      faulted,
    output reg  [ `CEU_FAULT_W-1:0] fault_code,
    output reg  [    `CEU_PC_W-1:0] next_pc
);

  localparam CH = `CEU_CHANNELS;
  localparam [4:0] FULL = `CEU_STACK_DEPTH;
  localparam [`CEU_PC_W-1:0] INSTR_BYTES = 16;

  wire [       CH-1:0] guard = guard_en ? (guard_pred ^ {CH{guard_neg}}) : {CH{1'b1}};
  wire [       CH-1:0] top_entry_live = top_entry & alive;
  wire [       CH-1:0] top_second_live = top_second & alive;
  wire [`CEU_PC_W-1:0] fall_pc = pc + INSTR_BYTES;
  wire                 empty_stack = (depth == 5'd0);
  wire                 full_stack = (depth == FULL);

  reg  [       CH-1:0] rejoined;
  reg  [       CH-1:0] remaining;
  reg                  jump;

  always @* begin
    exec = active & guard;
    active_next = active;
    alive_next = alive;
    removed_next = removed;
    cont_next = cont;
    depth_next = depth;
    loops_next = loops;
    push = 1'b0;
    push_loop = 1'b0;
    push_level = depth[3:0];
    push_entry = active;
    push_second = {CH{1'b0}};
    push_third = {CH{1'b0}};
    mark_else = 1'b0;
    barrier = 1'b0;
    ended = 1'b0;
    faulted = 1'b0;
    fault_code = `CEU_FAULT_NONE;
    jump = 1'b0;
    rejoined = active | cont;
    remaining = alive & ~exec;

    case (op)
      `CEU_OP_IF: begin
        if (full_stack) begin
          faulted = 1'b1;
          fault_code = `CEU_FAULT_STACK_OVER;
        end else begin
          push = 1'b1;
          push_second = active & ~exec;
          active_next = exec;
          depth_next = depth + 5'd1;
          jump = ~|exec;
        end
      end

      `CEU_OP_ELSE: begin
        if (empty_stack) begin
          faulted = 1'b1;
          fault_code = `CEU_FAULT_STACK_UNDER;
        end else if (top_loop || top_in_else) begin
          faulted = 1'b1;
          fault_code = `CEU_FAULT_STACK_FRAME;
        end else begin
          mark_else = 1'b1;
          active_next = top_second_live & ~removed;
          jump = ~|(top_second_live & ~removed);
        end
      end

      `CEU_OP_ENDIF: begin
        if (empty_stack) begin
          faulted = 1'b1;
          fault_code = `CEU_FAULT_STACK_UNDER;
        end else if (top_loop) begin
          faulted = 1'b1;
          fault_code = `CEU_FAULT_STACK_FRAME;
        end else begin
          active_next = top_entry_live & ~removed;
          depth_next  = depth - 5'd1;
        end
      end

      `CEU_OP_LOOP: begin
        if (~|active) begin
          jump = 1'b1;
        end else if (full_stack) begin
          faulted = 1'b1;
          fault_code = `CEU_FAULT_STACK_OVER;
        end else begin
          push = 1'b1;
          push_loop = 1'b1;
          push_second = cont;
          push_third = removed;
          cont_next = {CH{1'b0}};
          removed_next = {CH{1'b0}};
          depth_next = depth + 5'd1;
          loops_next = loops + 5'd1;
        end
      end

      `CEU_OP_BREAK, `CEU_OP_CONT: begin
        if (loops == 5'd0) begin
          faulted = 1'b1;
          fault_code = `CEU_FAULT_STACK_FRAME;
        end else begin
          active_next  = active & ~exec;
          removed_next = removed | exec;
          if (op == `CEU_OP_CONT) begin
            cont_next = cont | exec;
          end
          jump = ~|(active & ~exec);
        end
      end

      `CEU_OP_ENDLOOP: begin
        if (empty_stack) begin
          faulted = 1'b1;
          fault_code = `CEU_FAULT_STACK_UNDER;
        end else if (!top_loop) begin
          faulted = 1'b1;
          fault_code = `CEU_FAULT_STACK_FRAME;
        end else if (|rejoined) begin
          active_next = rejoined;
          cont_next = {CH{1'b0}};
          removed_next = {CH{1'b0}};
          jump = 1'b1;
        end else begin
          active_next = top_entry_live;
          cont_next = top_second_live;
          removed_next = top_third;
          depth_next = depth - 5'd1;
          loops_next = loops - 5'd1;
        end
      end

      `CEU_OP_JMP: begin
        jump = 1'b1;
      end

      `CEU_OP_EXIT: begin
        active_next = active & ~exec;
        alive_next = remaining;
        cont_next = cont & ~exec;
        ended = ~|remaining;
        jump = ~|(active & ~exec) & |remaining;
      end

      `CEU_OP_BAR: begin
        barrier = 1'b1;
      end

      `CEU_OP_FENCE, `CEU_OP_NOP: begin
      end

      default: begin
        faulted = 1'b1;
        fault_code = `CEU_FAULT_ILLEGAL;
      end
    endcase

    // Decode faults take precedence over the stack rules
    if (fetch_error || illegal) begin
      faulted = 1'b1;
      fault_code = fetch_error ? `CEU_FAULT_FETCH : `CEU_FAULT_ILLEGAL;
    end

    if (fetch_error) begin
      exec = active;
    end

    // Leave every state unchanged on a fault
    if (faulted) begin
      active_next = active;
      alive_next = alive;
      removed_next = removed;
      cont_next = cont;
      depth_next = depth;
      loops_next = loops;
      push = 1'b0;
      mark_else = 1'b0;
      barrier = 1'b0;
      ended = 1'b0;
      jump = 1'b0;
    end

    next_pc = faulted ? pc : (jump ? target : fall_pc);
  end

endmodule
