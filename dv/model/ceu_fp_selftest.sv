// Reference arithmetic against SoftFloat vectors

`include "ceu_defs.vh"

module ceu_fp_selftest;

  import ceu_model_pkg::*;

  string vec_dir;
  int passed;
  int failed;

  function automatic logic [63:0] expect_for(string name, logic [63:0] a, logic [63:0] b,
                                             logic [63:0] c);
    logic [31:0] low;
    logic [31:0] high;
    case (name)
      "FADD": return ceu_fp::add(CEU_FMT_S, a, b);
      "FMUL": return ceu_fp::mul(CEU_FMT_S, a, b);
      "FFMA": return ceu_fp::fma(CEU_FMT_S, a, b, c);
      "FMIN": return ceu_fp::min_max(CEU_FMT_S, a, b, 1'b0);
      "FMAX": return ceu_fp::min_max(CEU_FMT_S, a, b, 1'b1);
      "FCMP": return 64'(ceu_fp::compare(a[31:0], b[31:0], c[2:0]));
      "I2F":  return 64'(ceu_fp::int_to_float(a[31:0], 1'b1));
      "U2F":  return 64'(ceu_fp::int_to_float(a[31:0], 1'b0));
      "F2I":  return 64'(ceu_fp::float_to_int(a[31:0], 1'b1));
      "F2U":  return 64'(ceu_fp::float_to_int(a[31:0], 1'b0));
      "F2H2": begin
        low  = ceu_fp::convert(CEU_FMT_S, CEU_FMT_H, 64'(a[31:0]));
        high = ceu_fp::convert(CEU_FMT_S, CEU_FMT_H, 64'(b[31:0]));
        return {32'd0, high[15:0], low[15:0]};
      end
      "H2F":  return ceu_fp::convert(CEU_FMT_H, CEU_FMT_S, 64'(c[0] ? a[31:16] : a[15:0]));
      "F2D":  return ceu_fp::convert(CEU_FMT_S, CEU_FMT_D, a);
      "D2F":  return ceu_fp::convert(CEU_FMT_D, CEU_FMT_S, a);
      "DADD": return ceu_fp::add(CEU_FMT_D, a, b);
      "DMUL": return ceu_fp::mul(CEU_FMT_D, a, b);
      "DFMA": return ceu_fp::fma(CEU_FMT_D, a, b, c);
      default: begin
        for (int half = 0; half < 2; half++) begin
          logic [63:0] x = 64'(a[16*half+:16]);
          logic [63:0] y = 64'(b[16*half+:16]);
          logic [63:0] z = 64'(c[16*half+:16]);
          logic [63:0] r;
          case (name)
            "HADD2": r = ceu_fp::add(CEU_FMT_H, x, y);
            "HMUL2": r = ceu_fp::mul(CEU_FMT_H, x, y);
            "HFMA2": r = ceu_fp::fma(CEU_FMT_H, x, y, z);
            "HMIN2": r = ceu_fp::min_max(CEU_FMT_H, x, y, 1'b0);
            "HMAX2": r = ceu_fp::min_max(CEU_FMT_H, x, y, 1'b1);
            default: r = 64'hX;
          endcase
          if (half == 0) low = r[31:0];
          else high = r[31:0];
        end
        return {32'd0, high[15:0], low[15:0]};
      end
    endcase
  endfunction

  task automatic run_file(string name);
    int fd;
    int fields;
    int lines;
    int misses;
    string op;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [63:0] result;
    logic [63:0] expected;
    fd = $fopen({vec_dir, "/", name, ".vec"}, "r");
    if (fd == 0) begin
      $error("cannot open %s/%s.vec", vec_dir, name);
      failed++;
      return;
    end
    lines  = 0;
    misses = 0;
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%s %h %h %h %h\n", op, a, b, c, result);
      if (fields <= 0) break;
      if (fields != 5) begin
        $error("%s.vec line %0d: unparsed", name, lines + 1);
        failed++;
        break;
      end
      lines++;
      expected = expect_for(op, a, b, c);
      if (expected !== result) begin
        misses++;
        if (misses <= 5) $error("%s %h %h %h: model %h, vector %h", op, a, b, c, expected, result);
      end
    end
    $fclose(fd);
    if (lines == 0) begin
      $error("%s.vec holds no vectors", name);
      failed++;
    end else if (misses == 0) begin
      passed++;
    end else begin
      failed++;
    end
    $display("fp-selftest %s: %0d vectors, %0d mismatches", name, lines, misses);
  endtask

  initial begin
    string names[$];
    if (!$value$plusargs("VEC_DIR=%s", vec_dir)) vec_dir = "vec";
    names = '{
        "fadd",
        "fmul",
        "ffma",
        "fmin",
        "fmax",
        "fcmp",
        "hadd2",
        "hmul2",
        "hfma2",
        "hmin2",
        "hmax2",
        "i2f",
        "u2f",
        "f2i",
        "f2u",
        "f2h2",
        "h2f",
        "dadd",
        "dmul",
        "dfma",
        "f2d",
        "d2f"
    };
    passed = 0;
    failed = 0;
    foreach (names[i]) run_file(names[i]);
    $display("fp-selftest: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "fp-selftest failed");
    $finish;
  end

endmodule
