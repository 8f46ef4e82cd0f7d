// FPU pipe unit testbench

`include "ceu_defs.vh"

module tb;

  parameter int VARIANT = 0;

  localparam int OPS = 22;
  localparam int SHORT_LAT = `CEU_FPU_LAT;
  localparam int LONG_LAT = `CEU_FP64_LAT;
  localparam int TAGS = 1 << `CEU_PTAG_W;
  localparam int PROGRESS_CYCLES = 20000;

  // Source formats for the abs and neg modifiers
  typedef enum int {
    SRC_FP32,
    SRC_FP16X2,
    SRC_INT,
    SRC_FP64,
    SRC_F2D
  } source_kind_e;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [`CEU_POP_W-1:0] in_op;
  logic [3:0] in_lane_en;
  logic [127:0] in_a;
  logic [127:0] in_b;
  logic [127:0] in_c;
  logic [`CEU_PTAG_W-1:0] in_tag;
  logic out_valid;
  logic [3:0] out_lane_en;
  logic [127:0] out_data;
  logic [`CEU_PTAG_W-1:0] out_tag;

  ceu_fpu #(
      .VARIANT(VARIANT)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_op      (in_op),
      .in_lane_en (in_lane_en),
      .in_a       (in_a),
      .in_b       (in_b),
      .in_c       (in_c),
      .in_tag     (in_tag),
      .out_valid  (out_valid),
      .out_lane_en(out_lane_en),
      .out_data   (out_data),
      .out_tag    (out_tag)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Operation table
  string op_name[OPS];
  logic [7:0] op_code[OPS];
  source_kind_e op_kind[OPS];
  bit [2:0] op_reads[OPS];
  bit op_func_in_c[OPS];
  bit op_long[OPS];
  bit op_used[OPS];

  task automatic define_op(input int index, input string name, input logic [7:0] code,
                           input source_kind_e kind, input bit [2:0] reads, input bit func_in_c,
                           input bit long_op);
    op_name[index] = name;
    op_code[index] = code;
    op_kind[index] = kind;
    op_reads[index] = reads;
    op_func_in_c[index] = func_in_c;
    op_long[index] = long_op;
  endtask

  initial begin
    define_op(0, "FADD", `CEU_OP_FADD, SRC_FP32, 3'b011, 0, 0);
    define_op(1, "FMUL", `CEU_OP_FMUL, SRC_FP32, 3'b011, 0, 0);
    define_op(2, "FFMA", `CEU_OP_FFMA, SRC_FP32, 3'b111, 0, 0);
    define_op(3, "FMIN", `CEU_OP_FMIN, SRC_FP32, 3'b011, 0, 0);
    define_op(4, "FMAX", `CEU_OP_FMAX, SRC_FP32, 3'b011, 0, 0);
    define_op(5, "FCMP", `CEU_OP_FCMP, SRC_FP32, 3'b011, 1, 0);
    define_op(6, "HADD2", `CEU_OP_HADD2, SRC_FP16X2, 3'b011, 0, 0);
    define_op(7, "HMUL2", `CEU_OP_HMUL2, SRC_FP16X2, 3'b011, 0, 0);
    define_op(8, "HFMA2", `CEU_OP_HFMA2, SRC_FP16X2, 3'b111, 0, 0);
    define_op(9, "HMIN2", `CEU_OP_HMIN2, SRC_FP16X2, 3'b011, 0, 0);
    define_op(10, "HMAX2", `CEU_OP_HMAX2, SRC_FP16X2, 3'b011, 0, 0);
    define_op(11, "I2F", `CEU_OP_I2F, SRC_INT, 3'b000, 0, 0);
    define_op(12, "U2F", `CEU_OP_U2F, SRC_INT, 3'b000, 0, 0);
    define_op(13, "F2I", `CEU_OP_F2I, SRC_FP32, 3'b001, 0, 0);
    define_op(14, "F2U", `CEU_OP_F2U, SRC_FP32, 3'b001, 0, 0);
    define_op(15, "F2H2", `CEU_OP_F2H2, SRC_FP32, 3'b011, 0, 0);
    define_op(16, "H2F", `CEU_OP_H2F, SRC_FP16X2, 3'b001, 1, 0);
    define_op(17, "DFMA", `CEU_OP_DFMA, SRC_FP64, 3'b111, 0, 1);
    define_op(18, "DADD", `CEU_OP_DADD, SRC_FP64, 3'b011, 0, 1);
    define_op(19, "DMUL", `CEU_OP_DMUL, SRC_FP64, 3'b011, 0, 1);
    define_op(20, "F2D", `CEU_OP_F2D, SRC_F2D, 3'b001, 0, 1);
    define_op(21, "D2F", `CEU_OP_D2F, SRC_FP64, 3'b001, 0, 1);
  end

  // Vectors, and vectors whose results a reset discarded
  logic [63:0] vec_a[OPS][$];
  logic [63:0] vec_b[OPS][$];
  logic [63:0] vec_c[OPS][$];
  logic [63:0] vec_result[OPS][$];
  int next_vec[OPS];
  int retry_vec[OPS][$];
  int remaining;

  int passed[OPS];
  int failed[OPS];
  int other_failed;
  int total_failed;
  int total_passed;

  // Expected results by tag
  bit pending[TAGS];
  int pending_op[TAGS];
  int pending_cycle[TAGS];
  int pending_wait[TAGS];
  int last_tag;
  logic [3:0] pending_lanes[TAGS];
  int pending_vec[TAGS][4];
  logic [63:0] pending_result[TAGS][4];
  int pending_count;

  int cycle;
  int accepted_short;
  int accepted_long;
  int stalls;
  int ready_probes;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic load_vectors(input string dir);
    int fd;
    int fields;
    string name;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [63:0] r;
    string path;
    for (int op = 0; op < OPS; op++) begin
      op_used[op] = !op_long[op] || (VARIANT == int'(`CEU_VARIANT_C));
      if (!op_used[op]) continue;
      path = {dir, "/", op_name[op].tolower(), ".vec"};
      fd   = $fopen(path, "r");
      if (fd == 0) $fatal(1, "tb_ceu_fpu: cannot open %s", path);
      while (1) begin
        fields = $fscanf(fd, "%s %h %h %h %h\n", name, a, b, c, r);
        if (fields != 5) break;
        if (name != op_name[op]) $fatal(1, "tb_ceu_fpu: %s holds a %s vector", path, name);
        vec_a[op].push_back(a);
        vec_b[op].push_back(b);
        vec_c[op].push_back(c);
        vec_result[op].push_back(r);
      end
      if (!$feof(fd)) $fatal(1, "tb_ceu_fpu: unparsed line in %s", path);
      $fclose(fd);
      if (vec_a[op].size() == 0) $fatal(1, "tb_ceu_fpu: no vectors in %s", path);
      remaining += vec_a[op].size();
      $display("tb_ceu_fpu: %s, %0d vectors", op_name[op], vec_a[op].size());
    end
  endtask

  function automatic logic [63:0] sign_mask(source_kind_e kind);
    case (kind)
      SRC_FP32: return 64'h0000_0000_8000_0000;
      SRC_FP16X2: return 64'h0000_0000_8000_8000;
      SRC_FP64: return 64'h8000_0000_0000_0000;
      SRC_F2D: return 64'h0000_0000_8000_0000;
      default: return 64'h0;
    endcase
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  function automatic bit has_work(int op);
    return op_used[op] && (retry_vec[op].size() != 0 || next_vec[op] < vec_a[op].size());
  endfunction

  function automatic int take_vector(int op);
    int index;
    if (retry_vec[op].size() != 0) return retry_vec[op].pop_front();
    index = next_vec[op];
    next_vec[op]++;
    return index;
  endfunction

  // Presented operation, held until the pipe accepts it
  bit holding;
  int hold_op;
  int hold_vec[4];
  logic [7:0] tag_counter;

  task automatic idle_inputs();
    in_valid = 1'b0;
    in_op = `CEU_POP_W'($urandom_range(0, (1 << `CEU_POP_W) - 1));
    in_lane_en = 4'($urandom_range(0, 15));
    in_a = {random64(), random64()};
    in_b = {random64(), random64()};
    in_c = {random64(), random64()};
    in_tag = `CEU_PTAG_W'($urandom_range(0, TAGS - 1));
  endtask

  // Build one operation with random lanes and random source modifiers
  task automatic present_new();
    int op;
    int tries;
    int lanes_used;
    logic [3:0] lanes;
    logic [2:0] neg;
    logic [2:0] abs;
    logic [63:0] mask;
    logic [63:0] value;
    logic [3:0] func;
    logic [63:0] operand[3][4];
    int width;

    // Pick an operation that still has vectors, FP64 about one time in four
    op = -1;
    tries = 0;
    while (op < 0) begin
      int pick;
      if (VARIANT == int'(`CEU_VARIANT_C) && $urandom_range(0, 3) == 0)
        pick = $urandom_range(17, 21);
      else pick = $urandom_range(0, 16);
      if (has_work(pick)) op = pick;
      tries++;
      if (tries > 200) begin
        for (int k = 0; k < OPS; k++) if (has_work(k)) op = k;
      end
    end

    if (op_long[op]) begin
      lanes = 4'b0001;
    end else begin
      lanes = 4'($urandom_range(1, 15));
    end
    lanes_used = 0;
    for (int lane = 0; lane < 4; lane++) begin
      hold_vec[lane] = -1;
      if (lanes[lane] && has_work(op)) begin
        hold_vec[lane] = take_vector(op);
        lanes_used++;
      end else begin
        lanes[lane] = 1'b0;
      end
    end

    neg   = 3'($urandom_range(0, 7));
    abs   = 3'($urandom_range(0, 7));
    mask  = sign_mask(op_kind[op]);
    func  = 4'($urandom_range(0, 15));
    width = op_long[op] ? 64 : 32;

    // Feed each source so that the modifiers restore the vector operand
    for (int src = 0; src < 3; src++) begin
      bit modified;
      modified = op_reads[op][src] && mask != 0;
      if (modified && abs[src]) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (lanes[lane]) begin
            value = (src == 0) ? vec_a[op][hold_vec[lane]] :
                (src == 1) ? vec_b[op][hold_vec[lane]] : vec_c[op][hold_vec[lane]];
            if ((value & mask) != (neg[src] ? mask : 64'h0)) abs[src] = 1'b0;
          end
        end
      end
      for (int lane = 0; lane < 4; lane++) begin
        operand[src][lane] = random64();
        if (lanes[lane] && (op_reads[op][src] || (src == 0 && op_kind[op] == SRC_INT))) begin
          value = (src == 0) ? vec_a[op][hold_vec[lane]] :
              (src == 1) ? vec_b[op][hold_vec[lane]] : vec_c[op][hold_vec[lane]];
          if (!modified) operand[src][lane] = value;
          else if (abs[src]) operand[src][lane] = (value & ~mask) | (random64() & mask);
          else operand[src][lane] = value ^ (neg[src] ? mask : 64'h0);
        end
      end
    end

    // FCMP and H2F take func from the third field, the same in every lane
    if (op_func_in_c[op]) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (lanes[lane]) begin
          func = vec_c[op][hold_vec[lane]][3:0];
          break;
        end
      end
      for (int lane = 0; lane < 4; lane++) begin
        if (lanes[lane] && vec_c[op][hold_vec[lane]][3:0] != func) begin
          retry_vec[op].push_back(hold_vec[lane]);
          hold_vec[lane] = -1;
          lanes[lane] = 1'b0;
        end
      end
    end

    in_valid = 1'b1;
    in_op = '0;
    in_op[`CEU_POP_OP] = op_code[op];
    in_op[`CEU_POP_FUNC] = func;
    in_op[`CEU_POP_NEG] = neg;
    in_op[`CEU_POP_ABS] = abs;
    in_op[`CEU_POP_IMM] = 1'($urandom_range(0, 1));
    in_lane_en = lanes;
    in_tag = tag_counter;
    tag_counter++;
    if (width == 64) begin
      in_a = {random64(), operand[0][0]};
      in_b = {random64(), operand[1][0]};
      in_c = {random64(), operand[2][0]};
    end else begin
      for (int lane = 0; lane < 4; lane++) begin
        in_a[32*lane+:32] = operand[0][lane][31:0];
        in_b[32*lane+:32] = operand[1][lane][31:0];
        in_c[32*lane+:32] = operand[2][lane][31:0];
      end
    end
    hold_op = op;
    holding = 1'b1;
  endtask

  // Check that in_ready does not move with in_valid
  task automatic probe_ready();
    logic ready_low;
    logic ready_high;
    logic saved;
    saved = in_valid;
    in_valid = 1'b0;
    #1;
    ready_low = in_ready;
    in_valid  = 1'b1;
    #1;
    ready_high = in_ready;
    in_valid   = saved;
    #1;
    ready_probes++;
    if (ready_low !== ready_high) begin
      $error("tb_ceu_fpu: in_ready follows in_valid at cycle %0d", cycle);
      other_failed++;
    end
  endtask

  // Compare one result with the expectation of its tag
  task automatic check_output();
    int tag;
    int op;
    logic [63:0] got;
    logic [63:0] want;
    if (out_valid !== 1'b1) return;
    tag = int'(out_tag);
    if (!pending[tag]) begin
      $error("tb_ceu_fpu: unexpected result with tag %0d at cycle %0d", tag, cycle);
      other_failed++;
      return;
    end
    op = pending_op[tag];
    if (cycle - pending_cycle[tag] != (op_long[op] ? LONG_LAT : SHORT_LAT + pending_wait[tag])) begin
      $error("tb_ceu_fpu: %s tag %0d took %0d cycles", op_name[op], tag,
             cycle - pending_cycle[tag]);
      failed[op]++;
    end
    if (out_lane_en !== pending_lanes[tag]) begin
      $error("tb_ceu_fpu: %s tag %0d lane enables %b, expected %b", op_name[op], tag, out_lane_en,
             pending_lanes[tag]);
      failed[op]++;
    end
    for (int lane = 0; lane < 4; lane++) begin
      if (!pending_lanes[tag][lane]) continue;
      if (op_long[op])
        got = (op_code[op] == `CEU_OP_D2F) ? {32'h0, out_data[31:0]} : out_data[63:0];
      else got = {32'h0, out_data[32*lane+:32]};
      want = pending_result[tag][lane];
      if (got === want) begin
        passed[op]++;
      end else begin
        failed[op]++;
        if (failed[op] <= 10) begin
          $error("tb_ceu_fpu: %s lane %0d vector %0d: A %h B %h C %h gives %h, expected %h",
                 op_name[op], lane, pending_vec[tag][lane], vec_a[op][pending_vec[tag][lane]],
                 vec_b[op][pending_vec[tag][lane]], vec_c[op][pending_vec[tag][lane]], got, want);
        end
      end
    end
    if (op_code[op] == `CEU_OP_D2F && out_data[127:32] !== '0) begin
      $error("tb_ceu_fpu: D2F tag %0d leaves upper bits %h", tag, out_data[127:32]);
      failed[op]++;
    end
    pending[tag] = 1'b0;
    pending_count--;
  endtask

  task automatic record_accept();
    int tag;
    tag = int'(in_tag);
    if (pending[tag]) $fatal(1, "tb_ceu_fpu: tag %0d reused while in flight", tag);
    pending[tag] = 1'b1;
    pending_op[tag] = hold_op;
    pending_cycle[tag] = cycle;
    pending_wait[tag] = 0;
    last_tag = tag;
    pending_lanes[tag] = in_lane_en;
    for (int lane = 0; lane < 4; lane++) begin
      pending_vec[tag][lane] = hold_vec[lane];
      if (hold_vec[lane] >= 0) begin
        pending_result[tag][lane] = vec_result[hold_op][hold_vec[lane]];
        remaining--;
      end
    end
    pending_count++;
    if (op_long[hold_op]) accepted_long++;
    else accepted_short++;
    holding = 1'b0;
  endtask

  // Reset in mid-traffic and give the discarded vectors back
  task automatic reset_pipe(input int cycles);
    for (int tag = 0; tag < TAGS; tag++) begin
      if (pending[tag]) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (pending_vec[tag][lane] >= 0) begin
            retry_vec[pending_op[tag]].push_back(pending_vec[tag][lane]);
            remaining++;
          end
        end
        pending[tag] = 1'b0;
      end
    end
    pending_count = 0;
    last_tag = -1;
    if (holding) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (hold_vec[lane] >= 0) retry_vec[hold_op].push_back(hold_vec[lane]);
      end
      holding = 1'b0;
    end
    // The unit registers rst_n, so its logic runs one more edge after rst_n
    // falls and stays in reset one edge after rst_n rises
    rst_n = 1'b0;
    idle_inputs();
    for (int k = 0; k < cycles; k++) begin
      @(negedge clk);
      if (k != 0 && out_valid !== 1'b0) begin
        $error("tb_ceu_fpu: out_valid %b during reset at cycle %0d", out_valid, cycle);
        other_failed++;
      end
    end
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  function automatic bit any_work();
    for (int op = 0; op < OPS; op++) if (has_work(op)) return 1'b1;
    return 1'b0;
  endfunction

  initial begin
    string dir;
    int seed;
    int limit;
    int reset_at;
    bit reset_done;

    if (!$value$plusargs("VEC_DIR=%s", dir)) $fatal(1, "tb_ceu_fpu: +VEC_DIR=folder is required");
    if (!$value$plusargs("SEED=%d", seed)) $fatal(1, "tb_ceu_fpu: +SEED=number is required");
    void'($urandom(seed));
    $display("tb_ceu_fpu: variant %s, seed %0d, vectors from %s", (VARIANT != 0) ? "C" : "G", seed,
             dir);

    cycle = 0;
    other_failed = 0;
    remaining = 0;
    tag_counter = '0;
    holding = 1'b0;
    last_tag = -1;
    load_vectors(dir);
    limit = 4 * remaining + 1000;
    reset_at = remaining / 8;
    reset_done = 1'b0;

    // Reset from an unknown state
    rst_n = 1'b0;
    idle_inputs();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // The first operation arrives in the first cycle after reset
    while (any_work() || holding || pending_count != 0) begin
      check_output();
      if (!reset_done && accepted_short + accepted_long >= reset_at) begin
        reset_done = 1'b1;
        $display("tb_ceu_fpu: reset in mid-traffic at cycle %0d, %0d results discarded", cycle,
                 pending_count);
        reset_pipe(3);
        continue;
      end
      if (holding) begin
        // Keep the stalled operation presented
      end else if (any_work() && $urandom_range(0, 9) != 0) begin
        present_new();
      end else begin
        idle_inputs();
      end
      #1;
      if ($urandom_range(0, 15) == 0) probe_ready();
      // A low ready holds the last accepted operation in the pipe
      if (!in_ready && last_tag >= 0) pending_wait[last_tag]++;
      if (in_valid && in_ready) record_accept();
      else if (in_valid) stalls++;
      @(negedge clk);
      if (cycle % PROGRESS_CYCLES == 0) begin
        total_passed = 0;
        total_failed = other_failed;
        foreach (passed[op]) begin
          total_passed += passed[op];
          total_failed += failed[op];
        end
        $display("tb_ceu_fpu: cycle %0d, %0d passed, %0d failed, %0d to go", cycle, total_passed,
                 total_failed, remaining);
      end
      if (cycle > limit) $fatal(1, "tb_ceu_fpu: watchdog expired at cycle %0d", cycle);
    end

    total_passed = 0;
    total_failed = other_failed;
    for (int op = 0; op < OPS; op++) begin
      if (!op_used[op]) continue;
      $display("tb_ceu_fpu: %s, %0d passed, %0d failed", op_name[op], passed[op], failed[op]);
      total_passed += passed[op];
      total_failed += failed[op];
    end
    $display("tb_ceu_fpu: %0d FP32 and %0d FP64 operations, %0d stall cycles, %0d ready probes",
             accepted_short, accepted_long, stalls, ready_probes);
    if (VARIANT == int'(`CEU_VARIANT_C) && stalls == 0) begin
      $error("tb_ceu_fpu: the reservation never stalled an operation");
      other_failed++;
      total_failed++;
    end
    $display("tb_ceu_fpu: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "tb_ceu_fpu: FAIL");
    else $display("tb_ceu_fpu: PASS");
    $finish;
  end

endmodule
