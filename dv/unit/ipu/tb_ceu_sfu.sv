// SFU accuracy test

`include "ceu_defs.vh"

module tb_ceu_sfu;

  localparam int KindBound = 0;
  localparam int KindExact = 1;
  localparam int KindRange = 2;
  localparam int KindZeroOrBound = 3;

  typedef struct {
    logic [7:0]  opcode;
    logic [31:0] x;
    int          kind;
    logic [63:0] reference;
    logic [63:0] bound;
  } vector_t;

  logic clk = 1'b0;
  logic [7:0] in_opcode;
  logic [31:0] in_data;
  logic [31:0] out_data;

  vector_t pending[$];
  vector_t vectors[$];
  int passed = 0;
  int failed = 0;
  int per_op_failed[6];
  real worst_ratio[6];

  always #5 clk = ~clk;

  ceu_sfu u_dut (
      .clk(clk),
      .in_opcode(in_opcode),
      .in_data(in_data),
      .out_data(out_data)
  );

  // FP32 pattern to a real value
  function automatic real to_real(input logic [31:0] bits);
    logic [63:0] wide;
    logic [10:0] exponent = (bits[30:23] == 8'hFF) ? 11'h7FF : 11'(bits[30:23]) + 11'd896;
    if (bits[30:23] == 8'd0) return bits[31] ? -0.0 : 0.0;
    wide = {bits[31], exponent, bits[22:0], 29'd0};
    return $bitstoreal(wide);
  endfunction

  function automatic real magnitude(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic string op_name(input logic [7:0] opcode);
    case (opcode)
      `CEU_OP_RCP: return "RCP";
      `CEU_OP_RSQ: return "RSQ";
      `CEU_OP_LG2: return "LG2";
      `CEU_OP_EX2: return "EX2";
      `CEU_OP_SIN: return "SIN";
      default: return "COS";
    endcase
  endfunction

  // Judge one result
  task automatic check(input vector_t v, input logic [31:0] got);
    real value = to_real(got);
    real want = $bitstoreal(v.reference);
    real bound = $bitstoreal(v.bound);
    bit  is_inf = got[30:0] == 31'h7F80_0000;
    bit  is_nan = got[30:23] == 8'hFF && got[22:0] != 23'd0;
    bit  ok;
    case (v.kind)
      KindExact: ok = got == v.reference[31:0];
      KindRange: ok = !is_nan && !is_inf && value >= -1.0 && value <= 1.0;
      KindZeroOrBound:
      ok = (got[30:0] == 31'd0 && got[31] == v.reference[63]) ||
          (!is_nan && !is_inf && magnitude(value - want) <= bound);
      default: ok = !is_nan && !is_inf && magnitude(value - want) <= bound;
    endcase
    if ($isunknown(got)) ok = 1'b0;
    if (v.kind == KindBound && ok && magnitude(
            value - want
        ) / bound > worst_ratio[3'(v.opcode-`CEU_OP_RCP)])
      worst_ratio[3'(v.opcode-`CEU_OP_RCP)] = magnitude(value - want) / bound;
    if (ok) begin
      passed++;
    end else begin
      failed++;
      per_op_failed[3'(v.opcode-`CEU_OP_RCP)]++;
      if (failed <= 30) begin
        $error("%s(%h): got %h (%g), reference %g, bound %g, kind %0d", op_name(v.opcode), v.x,
               got, value, want, bound, v.kind);
      end
    end
  endtask

  initial begin
    string path;
    int file;
    int fields;
    vector_t v;
    int total;

    if (!$value$plusargs("VEC=%s", path)) $fatal(1, "tb_ceu_sfu: give +VEC=<vector file>");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb_ceu_sfu: cannot open %s", path);
    while (!$feof(
        file
    )) begin
      fields = $fscanf(file, "%h %h %d %h %h\n", v.opcode, v.x, v.kind, v.reference, v.bound);
      if (fields == 5) vectors.push_back(v);
      else if (fields > 0)
        $fatal(1, "tb_ceu_sfu: unreadable line after %0d vectors", vectors.size());
    end
    $fclose(file);
    total = vectors.size();
    if (total == 0) $fatal(1, "tb_ceu_sfu: no vectors in %s", path);
    $display("tb_ceu_sfu: %0d vectors from %s", total, path);

    in_opcode = `CEU_OP_RCP;
    in_data   = 32'd0;

    // One operation per cycle, each result checked exactly one cycle less than
    // CEU_SFU_LAT later, because the pipe's input register is not in the unit
    for (int i = 0; i < total + `CEU_SFU_LAT - 1; i++) begin
      @(negedge clk);
      if (i >= `CEU_SFU_LAT - 1) check(pending.pop_front(), out_data);
      if (i < total) begin
        in_opcode = vectors[i].opcode;
        in_data   = vectors[i].x;
        pending.push_back(vectors[i]);
      end else begin
        in_opcode = `CEU_OP_RCP;
        in_data   = $urandom();
      end
      if (i > 0 && i % 20000 == 0) $display("tb_ceu_sfu: %0d issued, %0d failed", i, failed);
    end

    for (int op = 0; op < 6; op++) begin
      $display("tb_ceu_sfu: %s %0d failed, worst error %.3f of the bound", op_name(
               8'(`CEU_OP_RCP + op)), per_op_failed[op], worst_ratio[op]);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ceu_sfu: FAIL");
    $finish;
  end

endmodule
