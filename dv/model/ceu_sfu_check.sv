// Special-function result bounds

class ceu_sfu_check;

  static function real pi();
    return 3.14159265358979323846;
  endfunction

  // Subnormal inputs are taken as zero of the same sign
  static function logic [31:0] flush_input(logic [31:0] x);
    if (x[30:23] == 0) return {x[31], 31'd0};
    return x;
  endfunction

  static function bit is_inf(logic [31:0] x);
    return x[30:0] == 31'h7F80_0000;
  endfunction

  static function bit is_zero(logic [31:0] x);
    return x[30:0] == 0;
  endfunction

  // Exact result in double precision, for a finite input outside the special cases
  static function real exact(logic [7:0] op, real x);
    case (op)
      `CEU_OP_RCP: return 1.0 / x;
      `CEU_OP_RSQ: return 1.0 / $sqrt(x);
      `CEU_OP_LG2: return $ln(x) / $ln(2.0);
      `CEU_OP_EX2: return $pow(2.0, x);
      `CEU_OP_SIN: return $sin(x);
      default:     return $cos(x);
    endcase
  endfunction

  // Special inputs: returns 1 with the required result when the input is one
  static function bit special(logic [7:0] op, logic [31:0] x, output logic [31:0] result);
    bit sign = x[31];
    result = 32'h7FC0_0000;
    if (ceu_fp::is_nan32(x)) return 1;
    case (op)
      `CEU_OP_RCP: begin
        if (is_zero(x)) result = {sign, 31'h7F80_0000};
        else if (is_inf(x)) result = {sign, 31'd0};
        else return 0;
        return 1;
      end
      `CEU_OP_RSQ: begin
        if (is_zero(x)) result = {sign, 31'h7F80_0000};
        else if (sign) result = 32'h7FC0_0000;
        else if (is_inf(x)) result = 32'd0;
        else return 0;
        return 1;
      end
      `CEU_OP_LG2: begin
        if (is_zero(x)) result = 32'hFF80_0000;
        else if (sign) result = 32'h7FC0_0000;
        else if (is_inf(x)) result = 32'h7F80_0000;
        else return 0;
        return 1;
      end
      `CEU_OP_EX2: begin
        if (is_inf(x)) result = sign ? 32'd0 : 32'h7F80_0000;
        else if (!sign && ceu_fp::to_real(x) >= 128.0) result = 32'h7F80_0000;
        else return 0;
        return 1;
      end
      default: begin
        if (is_inf(x)) return 1;
        return 0;
      end
    endcase
  endfunction

  // Nearest FP32 pattern of the exact result, with flush of tiny results
  static function logic [31:0] reference_bits(logic [7:0] op, logic [31:0] x);
    logic [31:0] result;
    real value;
    x = flush_input(x);
    if (special(op, x, result)) return result;
    value  = exact(op, ceu_fp::to_real(x));
    result = ceu_fp::from_real(value);
    if (result[30:23] == 0) result = (op == `CEU_OP_EX2) ? 32'd0 : {result[31], 31'd0};
    return result;
  endfunction

  static function real ulp_of(logic [31:0] y);
    int biased = y[30:23];
    if (biased == 0) biased = 1;
    return $pow(2.0, biased - 127 - 23);
  endfunction

  // Accept a design result within the bound of the operation
  static function bit accept(logic [7:0] op, logic [31:0] x, logic [31:0] got, output string why);
    logic [31:0] required;
    logic [31:0] nearest;
    real value;
    real error;
    real bound;
    real magnitude;
    x   = flush_input(x);
    why = "";
    if (special(op, x, required)) begin
      if (got === required) return 1;
      // SIN and COS of a large input need only lie in [-1, 1]
      why = $sformatf("special input %h needs %h", x, required);
      return 0;
    end
    if (ceu_fp::is_nan32(got)) begin
      why = "NaN for an ordinary input";
      return 0;
    end
    value = exact(op, ceu_fp::to_real(x));
    nearest = ceu_fp::from_real(value);
    magnitude = ceu_fp::to_real(x);
    if (magnitude < 0) magnitude = -magnitude;

    // Results below the smallest normal may be flushed to zero of the same sign
    if (is_zero(got) && (nearest[30:23] == 0 || nearest[30:0] == 0)) begin
      if (op == `CEU_OP_EX2 ? !got[31] : (got[31] == nearest[31])) return 1;
    end
    if (op inside {`CEU_OP_SIN, `CEU_OP_COS} && magnitude > 1024.0) begin
      value = ceu_fp::to_real(got);
      if (value >= -1.0 && value <= 1.0) return 1;
      why = "outside [-1, 1]";
      return 0;
    end
    if (is_inf(got) || is_inf(nearest)) begin
      if (got === nearest) return 1;
      why = $sformatf("infinity mismatch, nearest %h", nearest);
      return 0;
    end
    error = ceu_fp::to_real(got) - value;
    if (error < 0) error = -error;
    case (op)
      `CEU_OP_RCP: bound = 1.0 * ulp_of(nearest);
      `CEU_OP_LG2:
      bound = (ceu_fp::to_real(x) >= 0.5 && ceu_fp::to_real(x) <= 2.0) ? $pow(2.0, -21) :
          2.0 * ulp_of(nearest);
      `CEU_OP_SIN, `CEU_OP_COS: bound = (magnitude <= pi()) ? $pow(2.0, -20) : $pow(2.0, -14);
      default: bound = 2.0 * ulp_of(nearest);
    endcase
    if (error <= bound) return 1;
    why = $sformatf("error %g above bound %g (nearest %h)", error, bound, nearest);
    return 0;
  endfunction

endclass
