// Integer pipe unit test

`include "ceu_defs.vh"

module tb_ceu_ipu;

  localparam int Word = `CEU_DATA_W;

  typedef struct {
    longint           due;
    logic [3:0]       lane_en;
    logic [127:0]     data;
    logic [7:0]       tag;
    logic [7:0]       opcode;
    logic [31:0]      sfu_input;
  } result_t;

  logic clk = 1'b0;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [`CEU_POP_W-1:0] in_op;
  logic [3:0] in_lane_en;
  logic [127:0] in_a;
  logic [127:0] in_b;
  logic [127:0] in_c;
  logic [3:0] in_pred;
  logic [`CEU_PTAG_W-1:0] in_tag;
  logic out_valid;
  logic [3:0] out_lane_en;
  logic [127:0] out_data;
  logic [`CEU_PTAG_W-1:0] out_tag;

  longint cycle = 0;
  result_t expected[$];
  longint sfu_accepts[$];
  // Operation held in the pipe's input register, and whether the last edge was in reset
  result_t held;
  bit held_valid = 1'b0;
  bit held_sfu = 1'b0;
  bit reset_seen = 1'b0;
  // The unit registers rst_n, so its logic sees reset one edge later
  bit unit_rst_n = 1'b0;
  int passed = 0;
  int failed = 0;
  int int_count = 0;
  int sfu_count = 0;
  int stalls = 0;

  always #5 clk = ~clk;

  ceu_ipu u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_op(in_op),
      .in_lane_en(in_lane_en),
      .in_a(in_a),
      .in_b(in_b),
      .in_c(in_c),
      .in_pred(in_pred),
      .in_tag(in_tag),
      .out_valid(out_valid),
      .out_lane_en(out_lane_en),
      .out_data(out_data),
      .out_tag(out_tag)
  );

  bind ceu_ipu ceu_ipu_chk u_ipu_chk (
      .clk(clk),
      .rst_n(rst_n_reg),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_op(in_op),
      .in_lane_en(in_lane_en),
      .in_tag(in_tag),
      .out_valid(out_valid),
      .out_lane_en(out_lane_en),
      .out_tag(out_tag)
  );

  // Integer result of one channel, from the instruction set rules
  function automatic logic [31:0] int_model(input logic [7:0] opcode, input logic [3:0] func,
                                            input bit imm, input logic [31:0] a,
                                            input logic [31:0] b, input logic [31:0] c,
                                            input bit pred);
    bit unsigned_form = func[3];
    logic [63:0] wide;
    bit less;
    bit equal = (a == b);
    less = unsigned_form ? (a < b) : ($signed(a) < $signed(b));
    case (opcode)
      `CEU_OP_IADD: return a + b;
      `CEU_OP_ISUB: return a - b;
      `CEU_OP_IMUL: return a * b;
      `CEU_OP_IMULHI: begin
        if (unsigned_form) wide = {32'd0, a} * {32'd0, b};
        else wide = $signed({{32{a[31]}}, a}) * $signed({{32{b[31]}}, b});
        return wide[63:32];
      end
      `CEU_OP_IMAD: return a * b + c;
      `CEU_OP_AND: return a & b;
      `CEU_OP_OR: return a | b;
      `CEU_OP_XOR: return a ^ b;
      `CEU_OP_SHL: return a << b[4:0];
      `CEU_OP_SHR: return a >> b[4:0];
      `CEU_OP_SAR: return $signed(a) >>> b[4:0];
      `CEU_OP_IMIN: return less ? a : b;
      `CEU_OP_IMAX: return less ? b : a;
      `CEU_OP_ICMP: begin
        case (func[2:0])
          `CEU_CMP_EQ: return 32'(equal);
          `CEU_CMP_NE: return 32'(!equal);
          `CEU_CMP_LT: return 32'(less);
          `CEU_CMP_LE: return 32'(less || equal);
          `CEU_CMP_GT: return 32'(!less && !equal);
          default: return 32'(!less);
        endcase
      end
      `CEU_OP_SEL: return pred ? a : b;
      `CEU_OP_MOV: return imm ? b : a;
      default: return a;
    endcase
  endfunction

  function automatic real to_real(input logic [31:0] bits);
    logic [10:0] exponent = 11'(bits[30:23]) + 11'd896;
    if (bits[30:23] == 8'd0) return 0.0;
    return $bitstoreal({bits[31], exponent, bits[22:0], 29'd0});
  endfunction

  // Loose SFU check: accuracy has its own test, this one follows the data
  function automatic bit sfu_close(input logic [7:0] opcode, input logic [31:0] x,
                                   input logic [31:0] got);
    real value = to_real(x);
    real want;
    real error;
    if ($isunknown(got)) return 1'b0;
    case (opcode)
      `CEU_OP_RCP: want = 1.0 / value;
      `CEU_OP_RSQ: want = 1.0 / $sqrt(value);
      `CEU_OP_LG2: want = $ln(value) / $ln(2.0);
      `CEU_OP_EX2: want = $pow(2.0, value);
      `CEU_OP_SIN: want = $sin(value);
      default: want = $cos(value);
    endcase
    error = to_real(got) - want;
    if (error < 0.0) error = -error;
    if (opcode == `CEU_OP_SIN || opcode == `CEU_OP_COS) return error <= 1.0e-5;
    if (opcode == `CEU_OP_LG2) return error <= 1.0e-5;
    if (want < 0.0) want = -want;
    return error <= want * 1.0e-6;
  endfunction

  // Compare one result with the oldest expected one
  task automatic check_output();
    result_t want;
    bit ok = 1'b1;
    if (expected.size() != 0 && expected[0].due == cycle) begin
      want = expected.pop_front();
      if (!out_valid || out_tag !== want.tag || out_lane_en !== want.lane_en) begin
        ok = 1'b0;
      end else if (want.opcode >= `CEU_OP_RCP && want.opcode <= `CEU_OP_COS) begin
        if (want.lane_en[0] && !sfu_close(want.opcode, want.sfu_input, out_data[31:0])) ok = 1'b0;
      end else begin
        for (int l = 0; l < 4; l++) begin
          if (want.lane_en[l] && out_data[Word*l+:Word] !== want.data[Word*l+:Word]) ok = 1'b0;
        end
      end
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 20) begin
          $error("cycle %0d op %h: got valid %0b tag %h lanes %b data %h, expected tag %h lanes %b data %h",
                 cycle, want.opcode, out_valid, out_tag, out_lane_en, out_data, want.tag, want.lane_en,
                 want.data);
        end
      end
    end else if (out_valid) begin
      failed++;
      if (failed <= 20) $error("cycle %0d: result with nothing due", cycle);
    end
  endtask

  // Ready as the writeback slot rule gives it: low while a held integer
  // operation would meet the result of an SFU operation that left before it
  function automatic bit ready_model();
    if (!held_valid || held_sfu) return 1'b1;
    foreach (sfu_accepts[i]) begin
      if (sfu_accepts[i] + `CEU_SFU_LAT == cycle + `CEU_INT_LAT) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic [7:0] int_ops[17] = '{`CEU_OP_IADD, `CEU_OP_ISUB, `CEU_OP_IMUL, `CEU_OP_IMULHI,
                              `CEU_OP_IMAD, `CEU_OP_AND, `CEU_OP_OR, `CEU_OP_XOR, `CEU_OP_SHL,
                              `CEU_OP_SHR, `CEU_OP_SAR, `CEU_OP_IMIN, `CEU_OP_IMAX, `CEU_OP_ICMP,
                              `CEU_OP_SEL, `CEU_OP_MOV, `CEU_OP_S2R};

  function automatic logic [31:0] operand();
    case ($urandom_range(0, 5))
      0: return 32'h0000_0000;
      1: return 32'hFFFF_FFFF;
      2: return 32'h8000_0000 ^ $urandom_range(0, 3);
      3: return $urandom_range(0, 40);
      default: return $urandom();
    endcase
  endfunction

  // SFU inputs in ranges where the loose check applies
  function automatic logic [31:0] sfu_operand(input logic [7:0] opcode);
    logic [31:0] bits = $urandom();
    case (opcode)
      `CEU_OP_EX2: bits[30:23] = 8'($urandom_range(100, 132));
      `CEU_OP_SIN, `CEU_OP_COS: bits[30:23] = 8'($urandom_range(100, 128));
      `CEU_OP_RCP: bits[30:23] = 8'($urandom_range(2, 250));
      default: begin
        bits[31] = 1'b0;
        bits[30:23] = 8'($urandom_range(1, 254));
      end
    endcase
    return bits;
  endfunction

  // Draw a new operation onto the input
  task automatic draw(input int sfu_percent);
    logic [7:0] opcode;
    if ($urandom_range(0, 99) < sfu_percent) opcode = 8'(`CEU_OP_RCP + $urandom_range(0, 5));
    else opcode = int_ops[$urandom_range(0, 16)];
    in_op = '0;
    in_op[`CEU_POP_OP] = opcode;
    in_op[`CEU_POP_FUNC] = 4'($urandom());
    // Conditions above GE are illegal encodings and never reach the pipe
    if (opcode == `CEU_OP_ICMP) in_op[`CEU_POP_FUNC] = {1'($urandom()), 3'($urandom_range(0, 5))};
    in_op[`CEU_POP_NEG] = 3'($urandom());
    in_op[`CEU_POP_ABS] = 3'($urandom());
    in_op[`CEU_POP_IMM] = 1'($urandom());
    in_lane_en = 4'($urandom());
    for (int l = 0; l < 4; l++) begin
      in_a[Word*l+:Word] = operand();
      in_b[Word*l+:Word] = operand();
      in_c[Word*l+:Word] = operand();
    end
    if (opcode >= `CEU_OP_RCP && opcode <= `CEU_OP_COS) in_a[31:0] = sfu_operand(opcode);
    in_pred = 4'($urandom());
    in_tag = 8'($urandom());
  endtask

  // Record the operation taken at this edge
  task automatic take();
    result_t r;
    logic [7:0] opcode = in_op[`CEU_POP_OP];
    bit is_sfu = opcode >= `CEU_OP_RCP && opcode <= `CEU_OP_COS;
    r.due = 0;
    r.lane_en = in_lane_en;
    r.tag = in_tag;
    r.opcode = opcode;
    r.sfu_input = in_a[31:0];
    r.data = '0;
    for (int l = 0; l < 4; l++) begin
      r.data[Word*l+:Word] = int_model(opcode, in_op[`CEU_POP_FUNC], in_op[`CEU_POP_IMM],
                                       in_a[Word*l+:Word], in_b[Word*l+:Word],
                                       in_c[Word*l+:Word], in_pred[l]);
    end
    if (is_sfu) sfu_count++;
    else int_count++;
    held = r;
    held_valid = 1'b1;
    held_sfu = is_sfu;
  endtask

  // Expect the held operation one latency, less the input register, after it leaves
  task automatic leave();
    held.due = cycle + (held_sfu ? `CEU_SFU_LAT : `CEU_INT_LAT) - 1;
    if (held_sfu) sfu_accepts.push_back(cycle);
    expected.push_back(held);
    expected.sort() with (item.due);
    held_valid = 1'b0;
  endtask

  // One phase of traffic
  task automatic traffic(input int cycles, input int valid_percent, input int sfu_percent);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      if (!in_valid || in_ready) begin
        in_valid = $urandom_range(0, 99) < valid_percent;
        draw(sfu_percent);
      end
      #1;
      if (in_ready !== ready_model()) begin
        failed++;
        if (failed <= 20) $error("cycle %0d: in_ready %b for op %h", cycle, in_ready, in_op[7:0]);
      end else begin
        passed++;
      end
      if (in_valid && !in_ready) stalls++;
    end
  endtask

  // Count cycles and take operations at each edge
  always @(posedge clk) begin
    if (unit_rst_n) begin
      check_output();
      if (held_valid && in_ready) leave();
      if (in_valid && in_ready) take();
      reset_seen = 1'b0;
    end else begin
      // Results stop at the first edge in reset
      if (out_valid && reset_seen) begin
        failed++;
        $error("cycle %0d: result during reset", cycle);
      end
      held_valid = 1'b0;
      expected.delete();
      sfu_accepts.delete();
      reset_seen = 1'b1;
    end
    while (sfu_accepts.size() != 0 && sfu_accepts[0] + 2 * `CEU_SFU_LAT < cycle) begin
      void'(sfu_accepts.pop_front());
    end
    unit_rst_n = rst_n;
    cycle++;
  end

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    in_valid = 1'b0;
    draw(0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    $display("tb_ceu_ipu: back-to-back integer operations");
    traffic(3000, 100, 0);
    $display("tb_ceu_ipu: mixed with SFU operations");
    traffic(6000, 90, 30);
    $display("tb_ceu_ipu: sparse traffic");
    traffic(3000, 30, 50);
    $display("tb_ceu_ipu: SFU bursts");
    traffic(3000, 100, 80);

    // Reset with results in flight, then issue in the first cycle after it
    $display("tb_ceu_ipu: reset under traffic");
    for (int round = 0; round < 20; round++) begin
      traffic($urandom_range(3, 15), 100, 40);
      @(negedge clk);
      rst_n = 1'b0;
      in_valid = 1'b0;
      repeat ($urandom_range(1, 3)) @(negedge clk);
      rst_n = 1'b1;
      // Offer in the first cycle after the unit's own reset register clears
      @(negedge clk);
      in_valid = 1'b1;
      draw(50);
      traffic(20, 100, 40);
    end
    traffic(2000, 80, 30);

    in_valid = 1'b0;
    repeat (2 * `CEU_SFU_LAT) @(negedge clk);
    if (expected.size() != 0) begin
      failed++;
      $error("tb_ceu_ipu: %0d results never arrived", expected.size());
    end
    $display("tb_ceu_ipu: %0d integer and %0d SFU operations, %0d stalled cycles", int_count,
             sfu_count, stalls);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || int_count == 0 || sfu_count == 0 || stalls == 0) $fatal(1, "tb_ceu_ipu: FAIL");
    $finish;
  end

endmodule
