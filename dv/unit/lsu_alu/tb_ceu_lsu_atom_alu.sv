// Atomic ALU unit test

`include "ceu_defs.vh"

module tb_ceu_lsu_atom_alu;

  logic clk = 1'b0;
  logic [3:0] func;
  logic [31:0] old_value;
  logic [31:0] src1;
  logic [31:0] src2;
  logic [31:0] new_value;

  int passed = 0;
  int failed = 0;
  int seed;
  string vec_dir;

  always #5 clk = ~clk;

  ceu_lsu_atom_alu u_dut (
      .clk      (clk),
      .func     (func),
      .old_value(old_value),
      .src1     (src1),
      .src2     (src2),
      .new_value(new_value)
  );

  // Integer operations from the instruction set rules
  function automatic logic [31:0] int_model(input logic [3:0] op, input logic [31:0] old,
                                            input logic [31:0] a, input logic [31:0] b);
    case (op)
      `CEU_ATOM_ADD:  return old + a;
      `CEU_ATOM_MIN:  return ($signed(old) <= $signed(a)) ? old : a;
      `CEU_ATOM_MAX:  return ($signed(old) >= $signed(a)) ? old : a;
      `CEU_ATOM_MINU: return (old <= a) ? old : a;
      `CEU_ATOM_MAXU: return (old >= a) ? old : a;
      `CEU_ATOM_AND:  return old & a;
      `CEU_ATOM_OR:   return old | a;
      `CEU_ATOM_XOR:  return old ^ a;
      `CEU_ATOM_XCHG: return a;
      default:        return (old == a) ? b : old;
    endcase
  endfunction

  task automatic check(input string what, input logic [3:0] op, input logic [31:0] old,
                       input logic [31:0] a, input logic [31:0] b, input logic [31:0] want);
    func = op;
    old_value = old;
    src1 = a;
    src2 = b;
    #1;

    // Wait out the two stages of the FP32 add
    if (op == `CEU_ATOM_FADD) begin
      repeat (2) @(posedge clk);
      #1;
    end
    if (new_value === want) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $error("%s func %0d old %08h src1 %08h src2 %08h: got %08h, expected %08h", what, op, old,
               a, b, new_value, want);
      end
    end
  endtask

  // Run every vector of one softfloat file
  task automatic run_vectors(input string name, input logic [3:0] op);
    int fd;
    int fields;
    int count = 0;
    string tag;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [31:0] r;
    string path = {vec_dir, "/", name, ".vec"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_ceu_lsu_atom_alu: cannot open %s", path);
    while (1) begin
      fields = $fscanf(fd, "%s %h %h %h %h\n", tag, a, b, c, r);
      if (fields != 5) break;
      check(name, op, a, b, $urandom(), r);
      count++;
    end
    if (!$feof(fd)) $fatal(1, "tb_ceu_lsu_atom_alu: unparsed line in %s", path);
    $fclose(fd);
    if (count == 0) $fatal(1, "tb_ceu_lsu_atom_alu: no vectors in %s", path);
    $display("tb_ceu_lsu_atom_alu: %s, %0d vectors", name, count);
  endtask

  function automatic logic [31:0] corner_or_random();
    logic [31:0] corners[10] = '{
        32'h0,
        32'h1,
        32'h7FFF_FFFF,
        32'h8000_0000,
        32'h8000_0001,
        32'hFFFF_FFFF,
        32'hFFFF_FFFE,
        32'h0000_FFFF,
        32'h7FC0_0000,
        32'h5555_AAAA
    };
    if ($urandom_range(0, 3) == 0) return corners[$urandom_range(0, 9)];
    return $urandom();
  endfunction

  initial begin
    logic [31:0] old;
    logic [31:0] a;
    logic [31:0] b;
    logic [ 3:0] op;
    if (!$value$plusargs("SEED=%d", seed)) $fatal(1, "tb_ceu_lsu_atom_alu: +SEED missing");
    if (!$value$plusargs("VEC_DIR=%s", vec_dir)) $fatal(1, "tb_ceu_lsu_atom_alu: +VEC_DIR missing");
    void'($urandom(seed));

    // FP32 operations, bit-exact against softfloat
    run_vectors("fadd", `CEU_ATOM_FADD);
    run_vectors("fmin", `CEU_ATOM_FMIN);
    run_vectors("fmax", `CEU_ATOM_FMAX);

    // Integer operations, corners and random values
    for (int i = 0; i < 20000; i++) begin
      op  = 4'($urandom_range(0, 9));
      old = corner_or_random();
      a   = ($urandom_range(0, 7) == 0) ? old : corner_or_random();
      b   = corner_or_random();
      check("integer", op, old, a, b, int_model(op, old, a, b));
    end
    $display("tb_ceu_lsu_atom_alu: integer operations, 20000 random sets");

    // Unused codes keep the old value
    for (int code = 13; code < 16; code++) begin
      old = $urandom();
      check("unused code", 4'(code), old, $urandom(), $urandom(), old);
    end

    $display("tb_ceu_lsu_atom_alu: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
