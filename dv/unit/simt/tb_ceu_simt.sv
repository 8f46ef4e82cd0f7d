// SIMT control unit testbench

`include "ceu_defs.vh"

module tb;

  localparam int Warps = `CEU_WARPS;
  localparam int Ch = `CEU_CHANNELS;
  localparam int Frames = `CEU_STACK_DEPTH;
  localparam int ProgMax = 1024;
  localparam int InstrBytes = 16;
  localparam int DoneTimeout = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Unit ports
  logic launch_valid;
  logic [`CEU_SLOT_W-1:0] launch_slot;
  logic [Ch-1:0] launch_mask;
  logic grant_valid;
  logic [`CEU_SLOT_W-1:0] grant_slot;
  logic [Warps*`CEU_INSTR_W-1:0] head_instr;
  logic [Warps*`CEU_PC_W-1:0] head_pc;
  logic [Warps*`CEU_INFO_W-1:0] head_info;
  logic [Warps*`CEU_SEQ_W-1:0] head_seq;
  logic [Warps*`CEU_CTX_W-1:0] warp_ctx;
  logic [Warps*Ch-1:0] active_mask;
  logic [Warps*`CEU_PREDS*Ch-1:0] pred_file;
  logic [`CEU_PW_PORTS-1:0] pw_valid;
  logic [`CEU_PW_PORTS*`CEU_SLOT_W-1:0] pw_slot;
  logic [`CEU_PW_PORTS*2-1:0] pw_preg;
  logic [`CEU_PW_PORTS*Ch-1:0] pw_mask;
  logic [`CEU_PW_PORTS*Ch-1:0] pw_value;
  logic redirect_valid;
  logic [`CEU_SLOT_W-1:0] redirect_slot;
  logic [`CEU_PC_W-1:0] redirect_pc;
  logic ctrl_done_valid;
  logic [`CEU_SLOT_W-1:0] ctrl_done_slot;
  logic bar_arrive_valid;
  logic [`CEU_SLOT_W-1:0] bar_arrive_slot;
  logic [Warps-1:0] bar_release;
  logic exit_valid;
  logic [`CEU_SLOT_W-1:0] exit_slot;
  logic fault_valid;
  logic [`CEU_FREP_W-1:0] fault_report;
  logic ret_valid;
  logic [`CEU_RET_W-1:0] ret_bus;
  logic launch_restore;
  logic [Warps-1:0] bar_wait;
  logic [Warps-1:0] ctrl_hold;
  logic st_rd_valid;
  logic st_rd_ready;
  logic [`CEU_SLOT_W-1:0] st_rd_slot;
  logic st_rd_done;
  logic [Ch-1:0] st_active;
  logic [`CEU_PREDS*Ch-1:0] st_preds;
  logic [4:0] st_depth;
  logic [Frames-1:0] st_loop;
  logic [Frames-1:0] st_else;
  logic [Frames*Ch-1:0] st_entry;
  logic [Frames*Ch-1:0] st_other;
  logic st_bar;
  logic [`CEU_PC_W-1:0] st_bar_pc;
  logic st_ld_valid;
  logic st_ld_ready;
  logic [`CEU_SLOT_W-1:0] st_ld_slot;
  logic [`CEU_PREDS*Ch-1:0] st_ld_preds;
  logic [4:0] st_ld_depth;
  logic [Frames-1:0] st_ld_loop;
  logic [Frames-1:0] st_ld_else;
  logic [Frames*Ch-1:0] st_ld_entry;
  logic [Frames*Ch-1:0] st_ld_other;

  ceu_simt dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .launch_valid    (launch_valid),
      .launch_slot     (launch_slot),
      .launch_mask     (launch_mask),
      .grant_valid     (grant_valid),
      .grant_slot      (grant_slot),
      .head_instr      (head_instr),
      .head_pc         (head_pc),
      .head_info       (head_info),
      .head_seq        (head_seq),
      .warp_ctx        (warp_ctx),
      .active_mask     (active_mask),
      .pred_file       (pred_file),
      .pw_valid        (pw_valid),
      .pw_slot         (pw_slot),
      .pw_preg         (pw_preg),
      .pw_mask         (pw_mask),
      .pw_value        (pw_value),
      .redirect_valid  (redirect_valid),
      .redirect_slot   (redirect_slot),
      .redirect_pc     (redirect_pc),
      .ctrl_done_valid (ctrl_done_valid),
      .ctrl_done_slot  (ctrl_done_slot),
      .bar_arrive_valid(bar_arrive_valid),
      .bar_arrive_slot (bar_arrive_slot),
      .bar_release     (bar_release),
      .exit_valid      (exit_valid),
      .exit_slot       (exit_slot),
      .fault_valid     (fault_valid),
      .fault_report    (fault_report),
      .ret_valid       (ret_valid),
      .ret_bus         (ret_bus),
      .launch_restore  (launch_restore),
      .bar_wait        (bar_wait),
      .ctrl_hold       (ctrl_hold),
      .st_rd_valid     (st_rd_valid),
      .st_rd_ready     (st_rd_ready),
      .st_rd_slot      (st_rd_slot),
      .st_rd_done      (st_rd_done),
      .st_active       (st_active),
      .st_preds        (st_preds),
      .st_depth        (st_depth),
      .st_loop         (st_loop),
      .st_else         (st_else),
      .st_entry        (st_entry),
      .st_other        (st_other),
      .st_bar          (st_bar),
      .st_bar_pc       (st_bar_pc),
      .st_ld_valid     (st_ld_valid),
      .st_ld_ready     (st_ld_ready),
      .st_ld_slot      (st_ld_slot),
      .st_ld_preds     (st_ld_preds),
      .st_ld_depth     (st_ld_depth),
      .st_ld_loop      (st_ld_loop),
      .st_ld_else      (st_ld_else),
      .st_ld_entry     (st_ld_entry),
      .st_ld_other     (st_ld_other)
  );

  // ---------------------------------------------------------------------------
  // Programs
  // ---------------------------------------------------------------------------
  logic [`CEU_INSTR_W-1:0] prog_instr[Warps][ProgMax];
  logic [`CEU_INFO_W-1:0] prog_info[Warps][ProgMax];
  int prog_len[Warps];
  int gen_warp;
  int fix_list[Frames+2][64];
  int fix_count[Frames+2];
  int fix_level;

  function automatic logic [`CEU_PC_W-1:0] base_pc(int w);
    return 32'h0001_0000 + 32'(w) * 32'h4000;
  endfunction

  function automatic int emit(logic [7:0] op, bit gen, bit gneg, logic [1:0] gpred, int target,
                              bit illegal = 0, bit fetch_error = 0);
    logic [`CEU_INSTR_W-1:0] instr;
    logic [`CEU_INFO_W-1:0] info;
    int index = prog_len[gen_warp];
    instr = {$urandom, $urandom, $urandom, $urandom};
    instr[`CEU_I_OP] = op;
    instr[`CEU_I_GEN] = gen;
    instr[`CEU_I_GNEG] = gneg;
    instr[`CEU_I_GPRED] = gpred;
    instr[`CEU_I_TARGET] = base_pc(gen_warp) + 32'(target) * InstrBytes;
    info = '0;
    info[`CEU_INFO_PORT] = `CEU_PORT_CTRL;
    info[`CEU_INFO_GUARD_RD] = gen;
    info[`CEU_INFO_ILLEGAL] = illegal;
    info[`CEU_INFO_FETCH_ERR] = fetch_error;
    prog_instr[gen_warp][index] = instr;
    prog_info[gen_warp][index] = info;
    prog_len[gen_warp] = index + 1;
    return index;
  endfunction

  function automatic void set_target(int index, int target);
    prog_instr[gen_warp][index][`CEU_I_TARGET] = base_pc(gen_warp) + 32'(target) * InstrBytes;
  endfunction

  // Exits of a region jump to the instruction that closes it
  function automatic void open_region();
    fix_level++;
    fix_count[fix_level] = 0;
  endfunction

  function automatic void add_fixup(int index);
    fix_list[fix_level][fix_count[fix_level]] = index;
    fix_count[fix_level]++;
  endfunction

  function automatic void close_region(int target);
    for (int i = 0; i < fix_count[fix_level]; i++) set_target(fix_list[fix_level][i], target);
    fix_level--;
  endfunction

  function automatic void gen_block(int depth_left, bit in_loop);
    int items = 1 + $urandom_range(0, 3);
    for (int n = 0; n < items; n++) begin
      int kind = $urandom_range(0, 99);
      if (prog_len[gen_warp] > ProgMax - 64) break;
      if (kind < 24 && depth_left > 0) begin
        int if_index;
        int else_index;
        int endif_index;
        if_index = emit(`CEU_OP_IF, 1'b1, 1'($urandom), 2'($urandom), 0);
        open_region();
        gen_block(depth_left - 1, in_loop);
        if ($urandom_range(0, 1)) begin
          else_index = emit(`CEU_OP_ELSE, 1'b0, 1'b0, 2'd0, 0);
          close_region(else_index);
          set_target(if_index, else_index);
          open_region();
          gen_block(depth_left - 1, in_loop);
          endif_index = emit(`CEU_OP_ENDIF, 1'b0, 1'b0, 2'd0, 0);
          close_region(endif_index);
          set_target(else_index, endif_index);
        end else begin
          endif_index = emit(`CEU_OP_ENDIF, 1'b0, 1'b0, 2'd0, 0);
          close_region(endif_index);
          set_target(if_index, endif_index);
        end
      end else if (kind < 40 && depth_left > 0) begin
        int loop_index;
        int break_index;
        int end_index;
        loop_index = emit(`CEU_OP_LOOP, 1'b0, 1'b0, 2'd0, 0);
        open_region();
        gen_block(depth_left - 1, 1'b1);
        break_index = emit(`CEU_OP_BREAK, 1'b1, 1'b0, 2'($urandom), 0);
        add_fixup(break_index);
        end_index = emit(`CEU_OP_ENDLOOP, 1'b0, 1'b0, 2'd0, loop_index + 1);
        close_region(end_index);
        set_target(loop_index, end_index + 1);
      end else if (kind < 50 && in_loop) begin
        add_fixup(emit(`CEU_OP_BREAK, 1'b1, 1'($urandom), 2'($urandom), 0));
      end else if (kind < 58 && in_loop) begin
        add_fixup(emit(`CEU_OP_CONT, 1'b1, 1'b1, 2'($urandom), 0));
      end else if (kind < 64) begin
        add_fixup(emit(`CEU_OP_EXIT, 1'b1, 1'($urandom), 2'($urandom), 0));
      end else if (kind < 72) begin
        int jmp_index = emit(`CEU_OP_JMP, 1'b0, 1'b0, 2'd0, 0);
        void'(emit(`CEU_OP_NOP, 1'b0, 1'b0, 2'd0, 0));
        set_target(jmp_index, jmp_index + 2);
      end else if (kind < 80) begin
        void'(emit(`CEU_OP_NOP, 1'b0, 1'b0, 2'd0, 0));
      end else if (kind < 86) begin
        void'(emit(`CEU_OP_FENCE, 1'b0, 1'b0, 2'd0, 0));
      end else if (kind < 90) begin
        void'(emit(`CEU_OP_BAR, 1'b0, 1'b0, 2'd0, 0));
      end else if (kind < 91) begin
        void'(emit(8'($urandom_range(0, 8'h5F)), 1'b0, 1'b0, 2'd0, 0, 1'b1, 1'b0));
      end else if (kind < 92) begin
        void'(emit(`CEU_OP_NOP, 1'b0, 1'b0, 2'd0, 0, 1'b0, 1'b1));
      end
    end
  endfunction

  function automatic void gen_random(int w, int max_depth);
    int last;
    gen_warp = w;
    prog_len[w] = 0;
    fix_level = 0;
    fix_count[0] = 0;
    gen_block(max_depth, 1'b0);
    gen_block(max_depth, 1'b0);
    last = emit(`CEU_OP_EXIT, 1'b0, 1'b0, 2'd0, 0);
    for (int i = 0; i < fix_count[0]; i++) set_target(fix_list[0][i], last);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model, written from the instruction set
  // ---------------------------------------------------------------------------
  typedef struct {
    bit is_loop;
    bit in_else;
    logic [Ch-1:0] first;
    logic [Ch-1:0] second;
    logic [Ch-1:0] region_entry;
    logic [Ch-1:0] departed;
  } frame_t;

  typedef struct {
    logic [Ch-1:0] exec;
    logic [Ch-1:0] active;
    logic [`CEU_PC_W-1:0] next_pc;
    int depth;
    logic [`CEU_FAULT_W-1:0] code;
    bit ended;
    bit barrier;
  } result_t;

  logic [Ch-1:0] m_active[Warps];
  logic [Ch-1:0] m_exited[Warps];
  logic [Ch-1:0] m_pred[Warps][`CEU_PREDS];
  frame_t m_stack[Warps][Frames];
  int m_depth[Warps];
  int reconverged;

  function automatic bit known_control(logic [7:0] op);
    return op >= `CEU_OP_IF && op <= `CEU_OP_NOP;
  endfunction

  function automatic result_t model_exec(int w, logic [`CEU_INSTR_W-1:0] instr,
                                         logic [`CEU_INFO_W-1:0] info, logic [`CEU_PC_W-1:0] pc);
    result_t r;
    logic [7:0] op = instr[`CEU_I_OP];
    logic [Ch-1:0] guard;
    logic [Ch-1:0] a = m_active[w];
    int d = m_depth[w];
    int innermost = -1;
    bit jump = 0;
    logic [Ch-1:0] left;

    guard = instr[`CEU_I_GEN] ? (m_pred[w][instr[`CEU_I_GPRED]] ^ {Ch{instr[`CEU_I_GNEG]}}) : '1;
    r.exec = info[`CEU_INFO_FETCH_ERR] ? a : (a & guard);
    r.code = `CEU_FAULT_NONE;
    r.ended = 0;
    r.barrier = 0;
    for (int f = 0; f < d; f++) if (m_stack[w][f].is_loop) innermost = f;

    // Faults first, with no state change
    if (info[`CEU_INFO_FETCH_ERR]) r.code = `CEU_FAULT_FETCH;
    else if (info[`CEU_INFO_ILLEGAL] || !known_control(op)) r.code = `CEU_FAULT_ILLEGAL;
    else begin
      case (op)
        `CEU_OP_IF: if (d == Frames) r.code = `CEU_FAULT_STACK_OVER;
        `CEU_OP_LOOP: if (a != 0 && d == Frames) r.code = `CEU_FAULT_STACK_OVER;
        `CEU_OP_ELSE: begin
          if (d == 0) r.code = `CEU_FAULT_STACK_UNDER;
          else if (m_stack[w][d-1].is_loop || m_stack[w][d-1].in_else)
            r.code = `CEU_FAULT_STACK_FRAME;
        end
        `CEU_OP_ENDIF: begin
          if (d == 0) r.code = `CEU_FAULT_STACK_UNDER;
          else if (m_stack[w][d-1].is_loop) r.code = `CEU_FAULT_STACK_FRAME;
        end
        `CEU_OP_ENDLOOP: begin
          if (d == 0) r.code = `CEU_FAULT_STACK_UNDER;
          else if (!m_stack[w][d-1].is_loop) r.code = `CEU_FAULT_STACK_FRAME;
        end
        `CEU_OP_BREAK, `CEU_OP_CONT: if (innermost < 0) r.code = `CEU_FAULT_STACK_FRAME;
        default: ;
      endcase
    end

    if (r.code != `CEU_FAULT_NONE) begin
      r.active  = a;
      r.next_pc = pc;
      r.depth   = d;
      return r;
    end

    case (op)
      `CEU_OP_IF: begin
        m_stack[w][d] = '{0, 0, a, a & ~r.exec, a & ~m_exited[w], '0};
        m_depth[w] = d + 1;
        a = r.exec;
        jump = (a == 0);
      end
      `CEU_OP_ELSE: begin
        a = m_stack[w][d-1].second;
        m_stack[w][d-1].in_else = 1;
        jump = (a == 0);
      end
      `CEU_OP_ENDIF: begin
        a = m_stack[w][d-1].first;
        // The region must hand back the mask it entered with, less exits
        if (a != (m_stack[w][d-1].region_entry & ~m_exited[w] & ~m_stack[w][d-1].departed))
          $error(
              "model: IF region at depth %0d of warp %0d reconverged to %h, entered with %h",
              d,
              w,
              a,
              m_stack[w][d-1].region_entry
          );
        reconverged++;
        m_depth[w] = d - 1;
      end
      `CEU_OP_LOOP: begin
        if (a == 0) jump = 1;
        else begin
          m_stack[w][d] = '{1, 0, a, '0, a & ~m_exited[w], '0};
          m_depth[w] = d + 1;
        end
      end
      `CEU_OP_BREAK, `CEU_OP_CONT: begin
        a = a & ~r.exec;
        for (int f = innermost + 1; f < d; f++) begin
          m_stack[w][f].first &= ~r.exec;
          m_stack[w][f].second &= ~r.exec;
          m_stack[w][f].departed |= r.exec;
        end
        if (op == `CEU_OP_CONT) m_stack[w][innermost].second |= r.exec;
        jump = (a == 0);
      end
      `CEU_OP_ENDLOOP: begin
        a = a | m_stack[w][d-1].second;
        m_stack[w][d-1].second = '0;
        if (a != 0) jump = 1;
        else begin
          a = m_stack[w][d-1].first;
          if (a != (m_stack[w][d-1].region_entry & ~m_exited[w]))
            $error(
                "model: LOOP region at depth %0d of warp %0d reconverged to %h, entered with %h",
                d,
                w,
                a,
                m_stack[w][d-1].region_entry
            );
          reconverged++;
          m_depth[w] = d - 1;
        end
      end
      `CEU_OP_JMP: jump = 1;
      `CEU_OP_EXIT: begin
        a = a & ~r.exec;
        m_exited[w] |= r.exec;
        left = a;
        for (int f = 0; f < d; f++) begin
          m_stack[w][f].first &= ~r.exec;
          m_stack[w][f].second &= ~r.exec;
          left |= m_stack[w][f].first | m_stack[w][f].second;
        end
        r.ended = (left == 0);
        jump = !r.ended && (a == 0);
      end
      `CEU_OP_BAR: r.barrier = 1;
      default: ;
    endcase
    m_active[w] = a;
    r.active = a;
    r.depth = m_depth[w];
    r.next_pc = jump ? instr[`CEU_I_TARGET] : pc + InstrBytes;
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Warp driver state
  // ---------------------------------------------------------------------------
  typedef enum int {
    W_IDLE,
    W_RUN,
    W_FLIGHT,
    W_BAR,
    W_RELEASED,
    W_DONE
  } wstate_t;

  wstate_t ws[Warps];
  logic [`CEU_PC_W-1:0] w_pc[Warps];
  logic [`CEU_SEQ_W-1:0] w_seq[Warps];
  int w_steps[Warps];
  int w_wait[Warps];
  int w_hold[Warps];
  bit w_draining[Warps];
  bit w_arrived[Warps];
  result_t w_exp[Warps];
  logic [`CEU_INSTR_W-1:0] w_instr[Warps];
  logic [`CEU_FAULT_W-1:0] w_expect_code[Warps];
  logic [`CEU_FAULT_W-1:0] w_last_code[Warps];
  bit w_directed[Warps];
  bit allow_relaunch;

  // Save and restore traffic on the state ports
  typedef enum int {
    SR_IDLE,
    SR_READ,
    SR_WAIT,
    SR_SETTLE,
    SR_LOAD,
    SR_LAUNCH
  } srstate_t;

  localparam int AccessBound = 32;
  localparam int LaunchToGrant = 2;

  bit save_restore;
  bit w_frozen[Warps];
  bit w_reserved[Warps];
  logic [Warps-1:0] hold_now;
  logic [Warps-1:0] hold_last;
  logic [Warps-1:0] hold_old;
  srstate_t sr_state;
  int sr_from;
  int sr_to;
  int sr_spare;
  int sr_age;
  int sr_delay;
  bit sr_at_bar;
  logic [Ch-1:0] sr_active;
  logic [Ch-1:0] sr_exited;
  logic [Ch-1:0] sr_pred[`CEU_PREDS];
  frame_t sr_stack[Frames];
  int sr_depth;
  logic [`CEU_PC_W-1:0] sr_pc;
  logic [`CEU_SEQ_W-1:0] sr_seq;
  int sr_steps;
  bit sr_draining;
  logic [Frames*Ch+Frames*Ch+2*Frames+5+`CEU_PREDS*Ch+Ch+1+`CEU_PC_W-1:0] sr_fields;
  int sr_reads;
  int sr_bar_reads;
  int sr_deep_reads;
  int sr_restores;
  int sr_quick_launches;
  int sr_max_latency;

  int errors;
  int retired;
  int faults_seen;
  int exits_seen;
  int bars_seen;
  int max_depth_seen;
  int directed_done;
  int code_count[16];

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // Check that an arrived warp still shows its wait in the cycle of its release
  int releases_seen;

  always @(posedge clk) begin
    if (rst_n && dut.rst_n_reg) begin
      for (int w = 0; w < Warps; w++) begin
        if (bar_release[w] && ws[w] == W_RELEASED && w_arrived[w]) begin
          releases_seen++;
          if (bar_wait[w] !== 1'b1) fail($sformatf("warp %0d bar_wait low in its release cycle", w));
        end
      end
    end
  end

  function automatic void model_launch(int w, logic [Ch-1:0] mask);
    m_active[w] = mask;
    m_exited[w] = '0;
    m_depth[w]  = 0;
    for (int p = 0; p < `CEU_PREDS; p++) m_pred[w][p] = '0;
    w_pc[w] = base_pc(w);
    w_seq[w] = '0;
    w_steps[w] = 0;
    w_draining[w] = 0;
    w_hold[w] = 0;
    w_last_code[w] = `CEU_FAULT_NONE;
    ws[w] = W_RUN;
  endfunction

  // Present the head of every warp
  function automatic void refresh_heads();
    for (int w = 0; w < Warps; w++) begin
      int index;
      index = int'((w_pc[w] - base_pc(w)) / InstrBytes);
      if (index >= 0 && index < ProgMax) begin
        head_instr[w*`CEU_INSTR_W+:`CEU_INSTR_W] = prog_instr[w][index];
        head_info[w*`CEU_INFO_W+:`CEU_INFO_W] = prog_info[w][index];
      end else begin
        head_instr[w*`CEU_INSTR_W+:`CEU_INSTR_W] = '0;
        head_info[w*`CEU_INFO_W+:`CEU_INFO_W] = '0;
      end
      head_pc[w*`CEU_PC_W+:`CEU_PC_W] = w_pc[w];
      head_seq[w*`CEU_SEQ_W+:`CEU_SEQ_W] = w_seq[w];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Check the outputs of one cycle
  // ---------------------------------------------------------------------------
  task automatic check_outputs();
    int s;
    if (bar_arrive_valid) begin
      s = bar_arrive_slot;
      if (!(ws[s] inside {W_BAR, W_RELEASED}) || w_arrived[s])
        fail($sformatf("unexpected barrier arrival of warp %0d", s));
      w_arrived[s] = 1;
      bars_seen++;
    end
    if (ret_valid) begin
      result_t e;
      s = ret_bus[`CEU_RET_SLOT];
      e = w_exp[s];
      if (!(ws[s] == W_FLIGHT || ws[s] == W_RELEASED)) begin
        fail($sformatf("retire of warp %0d with nothing outstanding", s));
      end else begin
        if (ret_bus[`CEU_RET_CTX] !== warp_ctx[s*`CEU_CTX_W+:`CEU_CTX_W] ||
            ret_bus[`CEU_RET_SEQ] !== w_seq[s] || ret_bus[`CEU_RET_PC] !== w_pc[s] ||
            ret_bus[`CEU_RET_OP] !== w_instr[s][`CEU_I_OP] || ret_bus[`CEU_RET_EXEC] !== e.exec ||
            ret_bus[`CEU_RET_ACTIVE] !== e.active || ret_bus[`CEU_RET_NEXT_PC] !== e.next_pc ||
            ret_bus[`CEU_RET_DEPTH] !== 5'(e.depth) ||
            ret_bus[`CEU_RET_FAULT] !== (e.code != `CEU_FAULT_NONE) ||
            ret_bus[`CEU_RET_CODE] !== e.code)
          fail($sformatf(
               "warp %0d pc %h op %h: retire exec %h active %h next %h depth %0d fault %0d code %0d, expected exec %h active %h next %h depth %0d code %0d",
               s,
               w_pc[s],
               w_instr[s][`CEU_I_OP],
               ret_bus[`CEU_RET_EXEC],
               ret_bus[`CEU_RET_ACTIVE],
               ret_bus[`CEU_RET_NEXT_PC],
               ret_bus[`CEU_RET_DEPTH],
               ret_bus[`CEU_RET_FAULT],
               ret_bus[`CEU_RET_CODE],
               e.exec,
               e.active,
               e.next_pc,
               e.depth,
               e.code
               ));
        if (!ctrl_done_valid || ctrl_done_slot != s)
          fail($sformatf("no ctrl_done with retire of %0d", s));
        if (e.code != `CEU_FAULT_NONE) begin
          if (!fault_valid || fault_report[`CEU_FREP_CODE] !== e.code ||
              fault_report[`CEU_FREP_SLOT] !== 4'(s) || fault_report[`CEU_FREP_PC] !== w_pc[s] ||
              fault_report[`CEU_FREP_CTX] !== warp_ctx[s*`CEU_CTX_W+:`CEU_CTX_W] ||
              fault_report[`CEU_FREP_ADDR] !== ((e.code == `CEU_FAULT_FETCH) ? w_pc[s] : '0))
            fail($sformatf("fault report of warp %0d wrong or missing", s));
          if (redirect_valid) fail($sformatf("redirect after a fault of warp %0d", s));
          faults_seen++;
          code_count[e.code]++;
          w_last_code[s] = e.code;
          ws[s] = W_DONE;
        end else if (e.ended) begin
          if (!exit_valid || exit_slot != s) fail($sformatf("missing exit of warp %0d", s));
          if (redirect_valid) fail($sformatf("redirect after the exit of warp %0d", s));
          exits_seen++;
          ws[s] = W_DONE;
        end else begin
          if (!redirect_valid || redirect_slot != s || redirect_pc !== e.next_pc)
            fail($sformatf(
                 "warp %0d: redirect %0b slot %0d pc %h, expected pc %h",
                 s,
                 redirect_valid,
                 redirect_slot,
                 redirect_pc,
                 e.next_pc
                 ));
          if (e.barrier && !w_arrived[s])
            fail($sformatf("barrier of warp %0d retired before arrival", s));
          w_pc[s] = e.next_pc;
          w_hold[s] = 1;
          ws[s] = W_RUN;
        end
        if (e.depth > max_depth_seen) max_depth_seen = e.depth;
        w_seq[s] = w_seq[s] + 1'b1;
        retired++;
      end
    end else begin
      if (ctrl_done_valid || redirect_valid || exit_valid || fault_valid)
        fail("completion pulse without a retire");
    end
    if (fault_valid && !ret_valid) fail("fault without retire");

    // Keep the control holds of the last three cycles
    hold_old  = hold_last;
    hold_last = hold_now;
    hold_now  = ctrl_hold;

    // A warp waits at its barrier until the release is taken
    for (int w = 0; w < Warps; w++) begin
      if (ws[w] == W_BAR && !w_arrived[w]) continue;
      if (ws[w] != W_IDLE && bar_wait[w] !== (ws[w] == W_BAR))
        fail($sformatf("warp %0d bar_wait %b in state %s", w, bar_wait[w], ws[w].name()));
    end

    // Compare the published state of every warp
    for (int w = 0; w < Warps; w++) begin
      if (ws[w] == W_IDLE) continue;
      if (ws[w] != W_FLIGHT && active_mask[w*Ch+:Ch] !== m_active[w])
        fail($sformatf("warp %0d active %h, model %h", w, active_mask[w*Ch+:Ch], m_active[w]));
      for (int p = 0; p < `CEU_PREDS; p++)
      if (pred_file[(w*`CEU_PREDS+p)*Ch+:Ch] !== m_pred[w][p])
        fail($sformatf(
             "warp %0d p%0d %h, model %h", w, p, pred_file[(w*`CEU_PREDS+p)*Ch+:Ch], m_pred[w][p]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drive one cycle of stimulus
  // ---------------------------------------------------------------------------
  int grant_rate;
  int pw_rate;
  int step_limit;

  task automatic drive_inputs();
    int candidates[$];
    launch_valid = 0;
    launch_restore = 0;
    grant_valid = 0;
    pw_valid = '0;
    bar_release = '0;

    // Launch one idle warp
    for (int w = 0; w < Warps; w++) begin
      if (ws[w] == W_IDLE && !w_directed[w] && !w_reserved[w] && allow_relaunch) begin
        logic [Ch-1:0] mask;
        mask = 16'($urandom);
        if ($urandom_range(0, 3) == 0) mask = '1;
        if (mask == 0) mask = 16'h8000;
        gen_random(w, 1 + $urandom_range(0, 6));
        warp_ctx[w*`CEU_CTX_W+:`CEU_CTX_W] = 2'($urandom);
        launch_valid = 1;
        launch_slot = 4'(w);
        launch_mask = mask;
        model_launch(w, mask);
        break;
      end
    end

    // Write predicates, port 1 after port 0
    for (int p = 0; p < `CEU_PW_PORTS; p++) begin
      if ($urandom_range(0, 99) < pw_rate) begin
        int w = $urandom_range(0, Warps - 1);
        logic [1:0] reg_index = 2'($urandom);
        logic [Ch-1:0] mask = 16'($urandom);
        logic [Ch-1:0] value = 16'($urandom);
        if (ws[w] == W_IDLE || w_directed[w] || w_frozen[w] || (launch_valid && launch_slot == w))
          continue;
        if (w_draining[w]) begin
          mask  = '1;
          value = '1;
        end
        pw_valid[p] = 1;
        pw_slot[p*4+:4] = 4'(w);
        pw_preg[p*2+:2] = reg_index;
        pw_mask[p*Ch+:Ch] = mask;
        pw_value[p*Ch+:Ch] = value;
        m_pred[w][reg_index] = (m_pred[w][reg_index] & ~mask) | (value & mask);
      end
    end

    // Release waiting warps in groups
    for (int w = 0; w < Warps; w++) begin
      if (ws[w] == W_BAR && !w_frozen[w]) begin
        w_wait[w]++;
        if ($urandom_range(0, 5) == 0) begin
          bar_release[w] = 1;
          ws[w] = W_RELEASED;
        end
      end
    end

    // Grant one warp, no earlier than the scoreboard would after ctrl_done
    // or after a control hold, which it sees two cycles before the grant
    for (int w = 0; w < Warps; w++)
      if (ws[w] == W_RUN && w_hold[w] == 0 && !(launch_valid && launch_slot == w) &&
          (!w_directed[w] || !pw_valid) && !w_frozen[w] && !hold_old[w])
        candidates.push_back(w);
    if (candidates.size() > 0 && $urandom_range(0, 99) < grant_rate) begin
      int w = candidates[$urandom_range(0, candidates.size()-1)];
      int index = int'((w_pc[w] - base_pc(w)) / InstrBytes);
      logic [`CEU_INFO_W-1:0] info = prog_info[w][index];
      grant_valid = 1;
      grant_slot  = 4'(w);
      // Set every predicate of a long-running warp so that its loops end
      if (w_steps[w] + 1 > (w_directed[w] ? 60 : step_limit)) begin
        w_draining[w] = 1;
        if (pw_valid == '0) begin
          pw_valid[0] = 1;
          pw_slot[3:0] = 4'(w);
          pw_preg[1:0] = 2'(w_steps[w]);
          pw_mask[Ch-1:0] = '1;
          pw_value[Ch-1:0] = '1;
          m_pred[w][w_steps[w]%4] = '1;
        end
      end
      w_instr[w] = prog_instr[w][index];
      w_exp[w] = model_exec(w, prog_instr[w][index], info, w_pc[w]);
      w_arrived[w] = 0;
      w_wait[w] = 0;
      w_steps[w]++;
      ws[w] = w_exp[w].barrier && w_exp[w].code == `CEU_FAULT_NONE ? W_BAR : W_FLIGHT;
    end

    for (int w = 0; w < Warps; w++) if (w_hold[w] > 0) w_hold[w]--;

    // Retire warps that ended or faulted
    for (int w = 0; w < Warps; w++) begin
      if (ws[w] == W_DONE && !w_directed[w] && $urandom_range(0, 3) == 0) ws[w] = W_IDLE;
    end
    refresh_heads();
  endtask

  // ---------------------------------------------------------------------------
  // Save and restore through the state ports
  // ---------------------------------------------------------------------------
  function automatic logic [`CEU_PC_W-1:0] rebase(logic [`CEU_PC_W-1:0] pc, int from, int to);
    return pc - base_pc(from) + base_pc(to);
  endfunction

  // Copy a program to another slot, with its jump targets moved along
  function automatic void move_program(int from, int to);
    prog_len[to] = prog_len[from];
    for (int i = 0; i < ProgMax; i++) begin
      prog_instr[to][i] = prog_instr[from][i];
      prog_info[to][i] = prog_info[from][i];
      prog_instr[to][i][`CEU_I_TARGET] = rebase(prog_instr[from][i][`CEU_I_TARGET], from, to);
    end
  endfunction

  // Compare the read fields with the saved model state
  function automatic void check_read(int w);
    logic [Ch-1:0] want_entry;
    logic [Ch-1:0] want_other;
    bit want_loop;
    bit want_else;
    if (st_active !== sr_active || st_depth !== 5'(sr_depth) || st_bar !== sr_at_bar)
      fail($sformatf(
           "read of warp %0d: active %h depth %0d bar %b, model %h %0d %b",
           w,
           st_active,
           st_depth,
           st_bar,
           sr_active,
           sr_depth,
           sr_at_bar
           ));
    if (sr_at_bar && st_bar_pc !== sr_pc)
      fail($sformatf("read of warp %0d: barrier pc %h, model %h", w, st_bar_pc, sr_pc));
    for (int p = 0; p < `CEU_PREDS; p++)
    if (st_preds[p*Ch+:Ch] !== sr_pred[p])
      fail($sformatf("read of warp %0d: p%0d %h, model %h", w, p, st_preds[p*Ch+:Ch], sr_pred[p]));
    for (int f = 0; f < Frames; f++) begin
      want_entry = f < sr_depth ? sr_stack[f].first : '0;
      want_other = f < sr_depth ? sr_stack[f].second : '0;
      want_loop  = f < sr_depth ? sr_stack[f].is_loop : 1'b0;
      want_else  = f < sr_depth ? sr_stack[f].in_else : 1'b0;
      if (st_entry[f*Ch+:Ch] !== want_entry || st_other[f*Ch+:Ch] !== want_other ||
          st_loop[f] !== want_loop || st_else[f] !== want_else)
        fail($sformatf(
             "read of warp %0d frame %0d: loop %b else %b entry %h other %h, model %b %b %h %h",
             w,
             f,
             st_loop[f],
             st_else[f],
             st_entry[f*Ch+:Ch],
             st_other[f*Ch+:Ch],
             want_loop,
             want_else,
             want_entry,
             want_other
             ));
    end
  endfunction

  // Drive the state ports for one cycle, after the other stimulus
  task automatic drive_state_ports();
    st_rd_valid = 0;
    st_ld_valid = 0;
    case (sr_state)
      SR_IDLE: begin
        int from_list[$];
        int bar_list [$];
        if (!save_restore || !allow_relaunch || $urandom_range(0, 9) != 0) return;
        for (int w = 0; w < Warps; w++) begin
          bit written = 0;
          for (int p = 0; p < `CEU_PW_PORTS; p++)
          if (pw_valid[p] && pw_slot[p*4+:4] == w) written = 1;
          if (w_directed[w] || w_reserved[w] || written || (launch_valid && launch_slot == w))
            continue;
          if (ws[w] == W_RUN) from_list.push_back(w);
          if (ws[w] == W_BAR && w_arrived[w]) bar_list.push_back(w);
        end

        // Take a warp waiting at a barrier whenever there is one, because waits are short
        if (bar_list.size() > 0) from_list = bar_list;
        if (from_list.size() == 0) return;

        // Restore into the spare slot, and keep the saved slot as the next spare
        sr_from = from_list[$urandom_range(0, from_list.size()-1)];
        sr_to = sr_spare;
        w_frozen[sr_from] = 1;
        sr_at_bar = ws[sr_from] == W_BAR;
        sr_active = m_active[sr_from];
        sr_exited = m_exited[sr_from];
        for (int p = 0; p < `CEU_PREDS; p++) sr_pred[p] = m_pred[sr_from][p];
        for (int f = 0; f < Frames; f++) sr_stack[f] = m_stack[sr_from][f];
        sr_depth = m_depth[sr_from];
        sr_pc = w_pc[sr_from];
        sr_seq = w_seq[sr_from];
        sr_steps = w_steps[sr_from];
        sr_draining = w_draining[sr_from];
        move_program(sr_from, sr_to);
        sr_state = SR_READ;
        sr_age = 0;
        st_rd_valid = 1;
        st_rd_slot = 4'(sr_from);
        if (st_rd_ready) sr_state = SR_WAIT;
      end
      SR_READ: begin
        st_rd_valid = 1;
        st_rd_slot  = 4'(sr_from);
        if (st_rd_ready) sr_state = SR_WAIT;
      end
      SR_LOAD: begin
        st_ld_valid = 1;
        st_ld_slot  = 4'(sr_to);
        for (int p = 0; p < `CEU_PREDS; p++) st_ld_preds[p*Ch+:Ch] = sr_pred[p];
        st_ld_depth = 5'(sr_depth);
        for (int f = 0; f < Frames; f++) begin
          st_ld_loop[f] = f < sr_depth && sr_stack[f].is_loop;
          st_ld_else[f] = f < sr_depth && sr_stack[f].in_else;
          st_ld_entry[f*Ch+:Ch] = f < sr_depth ? sr_stack[f].first : '0;
          st_ld_other[f*Ch+:Ch] = f < sr_depth ? sr_stack[f].second : '0;
        end
        if (st_ld_ready) begin
          // The saved slot is free from here on
          w_frozen[sr_from] = 0;
          ws[sr_from] = W_IDLE;
          w_reserved[sr_from] = 1;
          sr_spare = sr_from;
          sr_delay = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 12);
          sr_state = SR_LAUNCH;
        end
      end
      SR_LAUNCH: begin
        if (sr_delay > 0) sr_delay--;
        else if (!launch_valid) begin
          int t = sr_to;
          launch_valid = 1;
          launch_restore = 1;
          launch_slot = 4'(t);
          launch_mask = sr_active;
          m_active[t] = sr_active;
          m_exited[t] = sr_exited;
          for (int p = 0; p < `CEU_PREDS; p++) m_pred[t][p] = sr_pred[p];
          for (int f = 0; f < Frames; f++) m_stack[t][f] = sr_stack[f];
          m_depth[t] = sr_depth;
          w_pc[t] = rebase(sr_pc, sr_from, t);
          w_seq[t] = sr_seq;
          w_steps[t] = sr_steps;
          w_draining[t] = sr_draining;
          w_hold[t] = LaunchToGrant + $urandom_range(0, 2);
          w_last_code[t] = `CEU_FAULT_NONE;
          warp_ctx[t*`CEU_CTX_W+:`CEU_CTX_W] = warp_ctx[sr_from*`CEU_CTX_W+:`CEU_CTX_W];
          ws[t] = W_RUN;
          w_reserved[t] = 0;
          sr_restores++;
          sr_state = SR_IDLE;
        end
      end
      default: ;
    endcase
  endtask

  // Check the read port after the edge
  task automatic check_state_ports();
    case (sr_state)
      SR_WAIT: begin
        sr_age++;
        if (st_rd_done) begin
          check_read(sr_from);
          sr_reads++;
          if (sr_at_bar) sr_bar_reads++;
          if (sr_depth >= 4) sr_deep_reads++;
          if (sr_age > sr_max_latency) sr_max_latency = sr_age;
          sr_fields = {
            st_entry, st_other, st_loop, st_else, st_depth, st_preds, st_active, st_bar, st_bar_pc
          };
          sr_delay = $urandom_range(0, 4);
          sr_state = SR_SETTLE;
        end else if (sr_age > AccessBound) begin
          fail($sformatf("read of warp %0d not done after %0d cycles", sr_from, sr_age));
          sr_state = SR_SETTLE;
        end
      end
      SR_SETTLE: begin
        if ({st_entry, st_other, st_loop, st_else, st_depth, st_preds, st_active, st_bar,
             st_bar_pc} !== sr_fields)
          fail($sformatf("read fields of warp %0d changed before the next read", sr_from));
        if (sr_delay > 0) sr_delay--;
        else sr_state = SR_LOAD;
      end
      default: ;
    endcase
  endtask

  task automatic reset_state_ports();
    sr_state = SR_IDLE;
    st_rd_valid = 0;
    st_ld_valid = 0;
    launch_restore = 0;
    hold_now = '0;
    hold_last = '0;
    hold_old = '0;
    for (int w = 0; w < Warps; w++) begin
      w_frozen[w]   = 0;
      w_reserved[w] = 0;
    end
    sr_spare = Warps - 1;
    w_reserved[sr_spare] = save_restore;
  endtask

  // ---------------------------------------------------------------------------
  // Directed programs
  // ---------------------------------------------------------------------------
  function automatic void dir_begin(int w);
    gen_warp = w;
    prog_len[w] = 0;
  endfunction

  function automatic int put(logic [7:0] code, int target = 0, bit gen = 0, logic [1:0] gpred = 0,
                             bit gneg = 0);
    return emit(code, gen, gneg, gpred, target);
  endfunction

  task automatic run_directed(string name, int w, logic [Ch-1:0] mask,
                              logic [Ch-1:0] preds[`CEU_PREDS],
                              logic [`CEU_FAULT_W-1:0] expect_code, int expect_depth = -1);
    int cycles = 0;
    @(negedge clk);
    launch_valid = 1;
    launch_slot  = 4'(w);
    launch_mask  = mask;
    model_launch(w, mask);
    w_directed[w] = 1;
    @(negedge clk);
    launch_valid = 0;
    for (int p = 0; p < `CEU_PREDS; p++) begin
      pw_valid = 2'b01;
      pw_slot = {4'd0, 4'(w)};
      pw_preg = {2'd0, 2'(p)};
      pw_mask = {16'd0, 16'hFFFF};
      pw_value = {16'd0, preds[p]};
      m_pred[w][p] = preds[p];
      @(negedge clk);
      check_outputs();
    end
    pw_valid = '0;
    while (ws[w] != W_DONE && cycles < 20000) begin
      drive_inputs();
      @(negedge clk);
      check_outputs();
      cycles++;
    end
    launch_valid = 0;
    grant_valid = 0;
    pw_valid = '0;
    bar_release = '0;
    if (ws[w] != W_DONE) fail($sformatf("%s: warp did not finish", name));
    if (w_last_code[w] !== expect_code)
      fail($sformatf(
           "%s: ended with fault code %0d, expected %0d", name, w_last_code[w], expect_code));
    if (expect_depth >= 0 && m_depth[w] != expect_depth)
      fail($sformatf("%s: depth %0d, expected %0d", name, m_depth[w], expect_depth));
    $display("tb_ceu_simt: directed %-28s done: code %0d depth %0d", name, w_last_code[w],
             m_depth[w]);
    directed_done++;
    w_directed[w] = 0;
    ws[w] = W_IDLE;
  endtask

  task automatic directed_suite();
    logic [Ch-1:0] pr[`CEU_PREDS];
    logic [Ch-1:0] diverge[`CEU_PREDS];
    int top;
    int body;
    int idx[32];
    diverge = '{16'h7FFF, 16'hFFFE, 16'hFF7F, 16'hF7FF};
    pr = '{16'h00FF, 16'h0F0F, 16'h3333, 16'h5555};

    // Nest loops and divergent IFs to 16 frames, then push once more
    dir_begin(0);
    for (int k = 0; k < 8; k++) begin
      void'(put(`CEU_OP_LOOP, 0));
      void'(put(`CEU_OP_IF, 0, 1, 2'(k)));
    end
    void'(put(`CEU_OP_IF, 0, 1, 2'd0));
    run_directed("overflow_if_at_16", 0, '1, diverge, `CEU_FAULT_STACK_OVER, 16);

    dir_begin(1);
    for (int k = 0; k < 8; k++) begin
      void'(put(`CEU_OP_IF, 0, 1, 2'(k)));
      void'(put(`CEU_OP_LOOP, 0));
    end
    void'(put(`CEU_OP_LOOP, 0));
    run_directed("overflow_loop_at_16", 1, '1, diverge, `CEU_FAULT_STACK_OVER, 16);

    // Sixteen nested loops unwound by BREAK, each level divergent
    dir_begin(2);
    for (int k = 0; k < 16; k++) idx[k] = put(`CEU_OP_LOOP, 0);
    for (int k = 15; k >= 0; k--) begin
      int b = put(`CEU_OP_BREAK, 0, 1, 2'(k), 0);
      int e;
      int b2;
      set_target(b, b + 2);
      b2 = put(`CEU_OP_BREAK, 0, 1, 2'(k), 1);
      e  = put(`CEU_OP_ENDLOOP, idx[k] + 1);
      set_target(b2, e);
      set_target(idx[k], e + 1);
    end
    void'(put(`CEU_OP_EXIT));
    run_directed("sixteen_loops_unwind", 2, '1, pr, `CEU_FAULT_NONE, 0);

    // Sixteen nested IFs then sixteen ENDIFs
    dir_begin(3);
    for (int k = 0; k < 16; k++) idx[k] = put(`CEU_OP_IF, 0, 1, 2'(k), 0);
    for (int k = 15; k >= 0; k--) set_target(idx[k], put(`CEU_OP_ENDIF));
    void'(put(`CEU_OP_EXIT));
    run_directed("sixteen_ifs", 3, '1, diverge, `CEU_FAULT_NONE, 0);

    // Pops on an empty stack
    dir_begin(4);
    void'(put(`CEU_OP_ENDIF));
    run_directed("underflow_endif", 4, '1, pr, `CEU_FAULT_STACK_UNDER, 0);
    dir_begin(5);
    void'(put(`CEU_OP_ELSE));
    run_directed("underflow_else", 5, '1, pr, `CEU_FAULT_STACK_UNDER, 0);
    dir_begin(6);
    void'(put(`CEU_OP_ENDLOOP));
    run_directed("underflow_endloop", 6, '1, pr, `CEU_FAULT_STACK_UNDER, 0);

    // Frame mismatches
    dir_begin(7);
    void'(put(`CEU_OP_LOOP, 3));
    void'(put(`CEU_OP_ELSE, 3));
    run_directed("mismatch_else_on_loop", 7, '1, pr, `CEU_FAULT_STACK_FRAME, 1);
    dir_begin(8);
    void'(put(`CEU_OP_LOOP, 3));
    void'(put(`CEU_OP_ENDIF));
    run_directed("mismatch_endif_on_loop", 8, '1, pr, `CEU_FAULT_STACK_FRAME, 1);
    dir_begin(9);
    void'(put(`CEU_OP_IF, 3, 1, 2'd0));
    void'(put(`CEU_OP_ELSE, 3));
    void'(put(`CEU_OP_ELSE, 3));
    run_directed("mismatch_second_else", 9, '1, pr, `CEU_FAULT_STACK_FRAME, 1);
    dir_begin(10);
    void'(put(`CEU_OP_IF, 2, 1, 2'd0));
    void'(put(`CEU_OP_ENDLOOP, 2));
    run_directed("mismatch_endloop_on_if", 10, '1, pr, `CEU_FAULT_STACK_FRAME, 1);
    dir_begin(11);
    void'(put(`CEU_OP_BREAK, 1, 1, 2'd0));
    run_directed("mismatch_break_no_loop", 11, '1, pr, `CEU_FAULT_STACK_FRAME, 0);
    dir_begin(12);
    void'(put(`CEU_OP_IF, 2, 1, 2'd0));
    void'(put(`CEU_OP_CONT, 2, 1, 2'd1));
    run_directed("mismatch_continue_no_loop", 12, '1, pr, `CEU_FAULT_STACK_FRAME, 1);

    // BREAK inside IF inside LOOP clears the inner frames
    dir_begin(13);
    top = put(`CEU_OP_LOOP);
    idx[0] = put(`CEU_OP_IF, 0, 1, 2'd0);
    idx[1] = put(`CEU_OP_IF, 0, 1, 2'd1);
    idx[2] = put(`CEU_OP_BREAK, 0, 1, 2'd2);
    idx[3] = put(`CEU_OP_ELSE);
    idx[4] = put(`CEU_OP_ENDIF);
    idx[5] = put(`CEU_OP_ENDIF);
    idx[6] = put(`CEU_OP_BREAK, 0, 1, 2'd3);
    idx[8] = put(`CEU_OP_BREAK, 0, 1, 2'd3, 1);
    idx[7] = put(`CEU_OP_ENDLOOP, top + 1);
    void'(put(`CEU_OP_EXIT));
    set_target(idx[8], idx[7]);
    set_target(idx[0], idx[5]);
    set_target(idx[1], idx[3]);
    set_target(idx[2], idx[3]);
    set_target(idx[3], idx[4]);
    set_target(idx[6], idx[7]);
    set_target(top, idx[7] + 1);
    run_directed("break_in_if_in_loop", 13, '1, pr, `CEU_FAULT_NONE, 0);

    // CONTINUE rejoins at ENDLOOP
    dir_begin(14);
    top = put(`CEU_OP_LOOP);
    idx[0] = put(`CEU_OP_IF, 0, 1, 2'd0);
    idx[1] = put(`CEU_OP_CONT, 0, 1, 2'd1, 1);
    idx[2] = put(`CEU_OP_ENDIF);
    idx[3] = put(`CEU_OP_BREAK, 0, 1, 2'd2);
    idx[4] = put(`CEU_OP_BREAK, 0, 1, 2'd2, 1);
    idx[5] = put(`CEU_OP_ENDLOOP, top + 1);
    void'(put(`CEU_OP_EXIT));
    set_target(idx[0], idx[2]);
    set_target(idx[1], idx[2]);
    set_target(idx[3], idx[5]);
    set_target(idx[4], idx[5]);
    set_target(top, idx[5] + 1);
    run_directed("continue_in_if", 14, '1, pr, `CEU_FAULT_NONE, 0);

    // EXIT inside divergent regions
    dir_begin(15);
    idx[0] = put(`CEU_OP_IF, 0, 1, 2'd0);
    body   = put(`CEU_OP_LOOP);
    idx[1] = put(`CEU_OP_IF, 0, 1, 2'd1);
    idx[2] = put(`CEU_OP_EXIT, 0, 1, 2'd2);
    idx[3] = put(`CEU_OP_ENDIF);
    idx[4] = put(`CEU_OP_BREAK, 0, 1, 2'd3, 0);
    idx[9] = put(`CEU_OP_BREAK, 0, 1, 2'd3, 1);
    idx[5] = put(`CEU_OP_ENDLOOP, body + 1);
    idx[6] = put(`CEU_OP_ELSE);
    idx[7] = put(`CEU_OP_EXIT, 0, 1, 2'd3);
    idx[8] = put(`CEU_OP_ENDIF);
    void'(put(`CEU_OP_EXIT, 0, 1, 2'd1));
    void'(put(`CEU_OP_EXIT));
    set_target(idx[0], idx[6]);
    set_target(body, idx[5] + 1);
    set_target(idx[1], idx[3]);
    set_target(idx[2], idx[3]);
    set_target(idx[4], idx[5]);
    set_target(idx[9], idx[5]);
    set_target(idx[6], idx[8]);
    set_target(idx[7], idx[8]);
    run_directed("exit_in_divergent_regions", 15, '1, pr, `CEU_FAULT_NONE, 0);

    // All channels exit inside a loop, so the warp ends there
    dir_begin(0);
    body   = put(`CEU_OP_LOOP);
    idx[0] = put(`CEU_OP_IF, 0, 1, 2'd0);
    idx[1] = put(`CEU_OP_EXIT);
    idx[2] = put(`CEU_OP_ELSE);
    idx[3] = put(`CEU_OP_EXIT);
    idx[4] = put(`CEU_OP_ENDIF);
    idx[5] = put(`CEU_OP_ENDLOOP, body + 1);
    set_target(idx[0], idx[2]);
    set_target(idx[1], idx[2]);
    set_target(idx[2], idx[4]);
    set_target(idx[3], idx[4]);
    set_target(body, idx[5] + 1);
    run_directed("exit_all_in_loop", 0, '1, pr, `CEU_FAULT_NONE, 2);

    // Decode faults
    dir_begin(1);
    void'(put(`CEU_OP_NOP));
    void'(emit(`CEU_OP_LD, 1'b0, 1'b0, 2'd0, 0, 1'b1, 1'b0));
    run_directed("illegal_instruction", 1, '1, pr, `CEU_FAULT_ILLEGAL, 0);
    dir_begin(2);
    void'(put(`CEU_OP_JMP, 2));
    void'(put(`CEU_OP_NOP));
    void'(emit(`CEU_OP_NOP, 1'b0, 1'b0, 2'd0, 0, 1'b0, 1'b1));
    run_directed("fetch_error", 2, '1, pr, `CEU_FAULT_FETCH, 0);
    dir_begin(3);
    void'(put(`CEU_OP_IF, 3, 1, 2'd0));
    void'(emit(8'h6F, 1'b0, 1'b0, 2'd0, 0));
    run_directed("unknown_control_opcode", 3, '1, pr, `CEU_FAULT_ILLEGAL, 1);
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  string seed_name;
  int unsigned seed_value;
  int random_cycles;

  initial begin
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "simt_default";
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 40000;
    save_restore = $test$plusargs("save_restore");
    seed_value   = 32'h811C9DC5;
    foreach (seed_name[i]) seed_value = (seed_value ^ seed_name[i]) * 32'h0100_0193;
    void'($urandom(seed_value));
    $display("tb_ceu_simt: seed %s (%0d), %0d random cycles", seed_name, seed_value, random_cycles);

    launch_valid = 0;
    launch_slot = '0;
    launch_mask = '0;
    launch_restore = 0;
    st_rd_valid = 0;
    st_rd_slot = '0;
    st_ld_valid = 0;
    st_ld_slot = '0;
    st_ld_preds = '0;
    st_ld_depth = '0;
    st_ld_loop = '0;
    st_ld_else = '0;
    st_ld_entry = '0;
    st_ld_other = '0;
    grant_valid = 0;
    grant_slot = '0;
    pw_valid = '0;
    pw_slot = '0;
    pw_preg = '0;
    pw_mask = '0;
    pw_value = '0;
    bar_release = '0;
    warp_ctx = '0;
    for (int w = 0; w < Warps; w++) begin
      ws[w] = W_IDLE;
      w_pc[w] = base_pc(w);
      w_seq[w] = '0;
      w_directed[w] = 0;
      prog_len[w] = 0;
      for (int i = 0; i < ProgMax; i++) begin
        prog_instr[w][i] = '0;
        prog_info[w][i]  = '0;
      end
    end
    reset_state_ports();
    grant_rate = 70;
    pw_rate = 30;
    step_limit = 300;
    allow_relaunch = 0;

    repeat (4) @(negedge clk);
    rst_n = 1;
    @(negedge clk);

    // Directed cases one warp at a time
    directed_suite();
    $display("tb_ceu_simt: directed suite finished, %0d errors", errors);

    // Random structured programs on every warp
    allow_relaunch = 1;
    for (int cycle = 0; cycle < random_cycles; cycle++) begin
      drive_inputs();
      drive_state_ports();
      @(negedge clk);
      check_outputs();
      check_state_ports();

      // Reset in the middle of traffic
      if (cycle == random_cycles / 2) begin
        rst_n = 0;
        launch_valid = 0;
        grant_valid = 0;
        pw_valid = '0;
        bar_release = '0;
        reset_state_ports();
        repeat (3) @(negedge clk);
        rst_n = 1;
        // Wait out the unit's own reset register before offering work
        @(negedge clk);
        for (int w = 0; w < Warps; w++) ws[w] = W_IDLE;
        $display("tb_ceu_simt: reset in mid-traffic at cycle %0d, grants every cycle from here",
                 cycle);
        grant_rate = 100;
      end
      if (cycle % 10000 == 0)
        $display(
            "tb_ceu_simt: cycle %0d: %0d retired, %0d exits, %0d faults, %0d barriers, %0d state reads, %0d restores (%s)",
            cycle,
            retired,
            exits_seen,
            faults_seen,
            bars_seen,
            sr_reads,
            sr_restores,
            sr_state.name()
        );
    end

    // Drain what is in flight
    allow_relaunch = 0;
    grant_rate = 0;
    pw_rate = 0;
    for (int cycle = 0; cycle < 200; cycle++) begin
      drive_inputs();
      drive_state_ports();
      for (int w = 0; w < Warps; w++)
      if (ws[w] == W_BAR && !w_frozen[w]) begin
        bar_release[w] = 1;
        ws[w] = W_RELEASED;
      end
      @(negedge clk);
      check_outputs();
      check_state_ports();
    end
    for (int w = 0; w < Warps; w++)
    if (ws[w] inside {W_FLIGHT, W_BAR, W_RELEASED}) fail($sformatf("warp %0d never completed", w));

    $display(
        "tb_ceu_simt: %0d retired, %0d exits, %0d faults, %0d barriers (%0d released while waiting), %0d regions reconverged, max depth %0d",
        retired, exits_seen, faults_seen, bars_seen, releases_seen, reconverged, max_depth_seen);
    if (retired < 1000 || exits_seen < 50 || reconverged < 500 || releases_seen < 50)
      fail("too little traffic");
    if (save_restore) begin
      $display(
          "tb_ceu_simt: %0d state reads (%0d at a barrier, %0d at depth 4 or more), %0d restores, longest read %0d cycles",
          sr_reads, sr_bar_reads, sr_deep_reads, sr_restores, sr_max_latency);
      if (sr_restores < 200 || sr_bar_reads < 10 || sr_deep_reads < 20)
        fail("too little save and restore traffic");
    end
    $display("tb_ceu_simt: %0d passed, %0d failed", retired + directed_done, errors);
    if (errors == 0) $display("tb_ceu_simt: PASS");
    else $display("tb_ceu_simt: FAIL with %0d errors", errors);
    if (errors != 0) $fatal(1, "simt testbench failed");
    $finish;
  end

  // Stop a hung run
  initial begin
    #50_000_000;
    $fatal(1, "watchdog: simulation did not finish");
  end

endmodule
