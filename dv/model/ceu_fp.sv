// IEEE 754 reference arithmetic

typedef logic [511:0] ceu_wide_t;

typedef enum int {
  CEU_FMT_H = 0,
  CEU_FMT_S = 1,
  CEU_FMT_D = 2
} ceu_fmt_e;

// Exact significand and exponent of one operand: value = (-1)^sign * mant * 2^exp
typedef struct {
  bit sign;
  bit is_nan;
  bit is_inf;
  bit is_zero;
  logic [63:0] mant;
  int exp;
} ceu_fp_unpacked_t;

class ceu_fp;

  // Format parameters
  static function int exp_w(ceu_fmt_e fmt);
    case (fmt)
      CEU_FMT_H: return 5;
      CEU_FMT_S: return 8;
      default:   return 11;
    endcase
  endfunction

  static function int frac_w(ceu_fmt_e fmt);
    case (fmt)
      CEU_FMT_H: return 10;
      CEU_FMT_S: return 23;
      default:   return 52;
    endcase
  endfunction

  static function int bias(ceu_fmt_e fmt);
    return (1 << (exp_w(fmt) - 1)) - 1;
  endfunction

  static function logic [63:0] canon_nan(ceu_fmt_e fmt);
    case (fmt)
      CEU_FMT_H: return 64'h7E00;
      CEU_FMT_S: return 64'h7FC0_0000;
      default:   return 64'h7FF8_0000_0000_0000;
    endcase
  endfunction

  static function logic [63:0] infinity(ceu_fmt_e fmt, bit sign);
    int ew = exp_w(fmt);
    int fw = frac_w(fmt);
    logic [63:0] bits;
    bits = ((64'd1 << ew) - 1) << fw;
    bits[ew+fw] = sign;
    return bits;
  endfunction

  static function logic [63:0] zero(ceu_fmt_e fmt, bit sign);
    logic [63:0] bits = '0;
    bits[exp_w(fmt)+frac_w(fmt)] = sign;
    return bits;
  endfunction

  static function ceu_fp_unpacked_t unpack(ceu_fmt_e fmt, logic [63:0] bits);
    ceu_fp_unpacked_t u;
    int ew = exp_w(fmt);
    int fw = frac_w(fmt);
    logic [63:0] frac;
    int biased;
    frac = bits & ((64'd1 << fw) - 1);
    biased = int'((bits >> fw) & ((64'd1 << ew) - 1));
    u.sign = bits[ew+fw];
    u.is_nan = 0;
    u.is_inf = 0;
    u.is_zero = 0;
    u.mant = 0;
    u.exp = 0;
    if (biased == (1 << ew) - 1) begin
      if (frac != 0) u.is_nan = 1;
      else u.is_inf = 1;
    end else if (biased == 0) begin
      u.mant = frac;
      u.exp = 1 - bias(fmt) - fw;
      u.is_zero = (frac == 0);
    end else begin
      u.mant = frac | (64'd1 << fw);
      u.exp  = biased - bias(fmt) - fw;
    end
    return u;
  endfunction

  static function int msb(ceu_wide_t value);
    for (int i = $bits(ceu_wide_t) - 1; i >= 0; i--) if (value[i]) return i;
    return -1;
  endfunction

  // Round (-1)^sign * mant * 2^exp to nearest even in the format
  static function logic [63:0] round_pack(ceu_fmt_e fmt, bit sign, ceu_wide_t mant, int exp);
    int fw = frac_w(fmt);
    int prec = fw + 1;
    int emin = 1 - bias(fmt);
    int emax = bias(fmt);
    int top;
    int value_exp;
    int quantum;
    int shift;
    ceu_wide_t q;
    ceu_wide_t rem;
    ceu_wide_t half;
    logic [63:0] bits;
    if (mant == 0) return zero(fmt, sign);
    top = msb(mant);
    value_exp = top + exp;
    quantum = (value_exp < emin) ? emin - prec + 1 : value_exp - prec + 1;
    shift = quantum - exp;
    if (shift >= $bits(ceu_wide_t)) begin
      q = 0;
    end else if (shift > 0) begin
      q = mant >> shift;
      rem = mant & ((ceu_wide_t'(1) << shift) - 1);
      half = ceu_wide_t'(1) << (shift - 1);
      if (rem > half || (rem == half && q[0])) q = q + 1;
    end else begin
      q = mant << (-shift);
    end

    // Renormalize a carry out of rounding
    if (q == (ceu_wide_t'(1) << prec)) begin
      q = q >> 1;
      quantum++;
    end
    if (q == 0) return zero(fmt, sign);
    if (q >= (ceu_wide_t'(1) << fw)) begin
      value_exp = quantum + fw;
      if (value_exp > emax) return infinity(fmt, sign);
      bits = (64'(value_exp + bias(fmt)) << fw) | 64'(q[63:0] & ((64'd1 << fw) - 1));
    end else begin
      bits = 64'(q[63:0]);
    end
    bits[exp_w(fmt)+fw] = sign;
    return bits;
  endfunction

  // Exact signed sum of two scaled integers, then one rounding
  static function logic [63:0] sum_round(ceu_fmt_e fmt, bit sign_a, ceu_wide_t mant_a, int exp_a,
                                         bit sign_b, ceu_wide_t mant_b, int exp_b);
    ceu_wide_t aligned_a;
    ceu_wide_t aligned_b;
    int base;

    // Collapse a far smaller term to a sticky unit, which rounds identically
    if (mant_a != 0 && mant_b != 0 && exp_a - exp_b > 300) begin
      mant_b = 1;
      exp_b  = exp_a - 200;
    end else if (mant_a != 0 && mant_b != 0 && exp_b - exp_a > 300) begin
      mant_a = 1;
      exp_a  = exp_b - 200;
    end
    if (mant_a == 0)
      return (mant_b == 0) ? zero(fmt, sign_a & sign_b) : round_pack(fmt, sign_b, mant_b, exp_b);
    if (mant_b == 0) return round_pack(fmt, sign_a, mant_a, exp_a);

    base = (exp_a < exp_b) ? exp_a : exp_b;
    aligned_a = mant_a << (exp_a - base);
    aligned_b = mant_b << (exp_b - base);
    if (sign_a == sign_b) return round_pack(fmt, sign_a, aligned_a + aligned_b, base);
    if (aligned_a == aligned_b) return zero(fmt, 1'b0);
    if (aligned_a > aligned_b) return round_pack(fmt, sign_a, aligned_a - aligned_b, base);
    return round_pack(fmt, sign_b, aligned_b - aligned_a, base);
  endfunction

  static function logic [63:0] fma(ceu_fmt_e fmt, logic [63:0] a, logic [63:0] b, logic [63:0] c);
    ceu_fp_unpacked_t ua = unpack(fmt, a);
    ceu_fp_unpacked_t ub = unpack(fmt, b);
    ceu_fp_unpacked_t uc = unpack(fmt, c);
    bit product_sign = ua.sign ^ ub.sign;
    ceu_wide_t product;
    if (ua.is_nan || ub.is_nan || uc.is_nan) return canon_nan(fmt);
    if ((ua.is_inf && ub.is_zero) || (ua.is_zero && ub.is_inf)) return canon_nan(fmt);
    if (ua.is_inf || ub.is_inf) begin
      if (uc.is_inf && uc.sign != product_sign) return canon_nan(fmt);
      return infinity(fmt, product_sign);
    end
    if (uc.is_inf) return infinity(fmt, uc.sign);
    product = ceu_wide_t'(ua.mant) * ceu_wide_t'(ub.mant);
    return sum_round(
        fmt, product_sign, product, ua.exp + ub.exp, uc.sign, ceu_wide_t'(uc.mant), uc.exp
    );
  endfunction

  static function logic [63:0] add(ceu_fmt_e fmt, logic [63:0] a, logic [63:0] b);
    ceu_fp_unpacked_t ua = unpack(fmt, a);
    ceu_fp_unpacked_t ub = unpack(fmt, b);
    if (ua.is_nan || ub.is_nan) return canon_nan(fmt);
    if (ua.is_inf && ub.is_inf && ua.sign != ub.sign) return canon_nan(fmt);
    if (ua.is_inf) return infinity(fmt, ua.sign);
    if (ub.is_inf) return infinity(fmt, ub.sign);
    return sum_round(
        fmt, ua.sign, ceu_wide_t'(ua.mant), ua.exp, ub.sign, ceu_wide_t'(ub.mant), ub.exp
    );
  endfunction

  static function logic [63:0] mul(ceu_fmt_e fmt, logic [63:0] a, logic [63:0] b);
    ceu_fp_unpacked_t ua = unpack(fmt, a);
    ceu_fp_unpacked_t ub = unpack(fmt, b);
    bit sign = ua.sign ^ ub.sign;
    if (ua.is_nan || ub.is_nan) return canon_nan(fmt);
    if ((ua.is_inf && ub.is_zero) || (ua.is_zero && ub.is_inf)) return canon_nan(fmt);
    if (ua.is_inf || ub.is_inf) return infinity(fmt, sign);
    return round_pack(fmt, sign, ceu_wide_t'(ua.mant) * ceu_wide_t'(ub.mant), ua.exp + ub.exp);
  endfunction

  // Total order on non-NaN values with -0 below +0: -1, 0 or 1
  static function int order(ceu_fmt_e fmt, logic [63:0] a, logic [63:0] b);
    int width = exp_w(fmt) + frac_w(fmt) + 1;
    logic [63:0] mag_a = a & ((64'd1 << (width - 1)) - 1);
    logic [63:0] mag_b = b & ((64'd1 << (width - 1)) - 1);
    bit sign_a = a[width-1];
    bit sign_b = b[width-1];
    if (sign_a != sign_b) return sign_a ? -1 : 1;
    if (mag_a == mag_b) return 0;
    if (sign_a) return (mag_a > mag_b) ? -1 : 1;
    return (mag_a > mag_b) ? 1 : -1;
  endfunction

  static function logic [63:0] min_max(ceu_fmt_e fmt, logic [63:0] a, logic [63:0] b, bit want_max);
    ceu_fp_unpacked_t ua = unpack(fmt, a);
    ceu_fp_unpacked_t ub = unpack(fmt, b);
    int relation;
    if (ua.is_nan && ub.is_nan) return canon_nan(fmt);
    if (ua.is_nan) return b;
    if (ub.is_nan) return a;
    relation = order(fmt, a, b);
    if (want_max) return (relation >= 0) ? a : b;
    return (relation <= 0) ? a : b;
  endfunction

  // IEEE compare, -0 equal to +0, NaN unordered
  static function bit compare(logic [31:0] a, logic [31:0] b, logic [2:0] cond);
    ceu_fp_unpacked_t ua = unpack(CEU_FMT_S, 64'(a));
    ceu_fp_unpacked_t ub = unpack(CEU_FMT_S, 64'(b));
    int relation;
    if (ua.is_nan || ub.is_nan) return (cond == `CEU_CMP_NE);
    if (ua.is_zero && ub.is_zero) relation = 0;
    else relation = order(CEU_FMT_S, 64'(a), 64'(b));
    case (cond)
      `CEU_CMP_EQ: return relation == 0;
      `CEU_CMP_NE: return relation != 0;
      `CEU_CMP_LT: return relation < 0;
      `CEU_CMP_LE: return relation <= 0;
      `CEU_CMP_GT: return relation > 0;
      `CEU_CMP_GE: return relation >= 0;
      default:     return 1'b0;
    endcase
  endfunction

  // Format to format, rounded
  static function logic [63:0] convert(ceu_fmt_e from, ceu_fmt_e to, logic [63:0] a);
    ceu_fp_unpacked_t ua = unpack(from, a);
    if (ua.is_nan) return canon_nan(to);
    if (ua.is_inf) return infinity(to, ua.sign);
    return round_pack(to, ua.sign, ceu_wide_t'(ua.mant), ua.exp);
  endfunction

  static function logic [31:0] int_to_float(logic [31:0] value, bit is_signed);
    bit sign = is_signed && value[31];
    logic [31:0] magnitude = sign ? -value : value;
    return round_pack(CEU_FMT_S, sign, ceu_wide_t'(magnitude), 0);
  endfunction

  // FP32 to integer, nearest even, saturated, NaN to zero
  static function logic [31:0] float_to_int(logic [31:0] a, bit is_signed);
    ceu_fp_unpacked_t ua = unpack(CEU_FMT_S, 64'(a));
    ceu_wide_t q;
    ceu_wide_t rem;
    ceu_wide_t half;
    logic [63:0] limit;
    if (ua.is_nan) return 32'd0;
    if (!is_signed && ua.sign) return 32'd0;
    if (ua.is_inf) q = ceu_wide_t'(1) << 40;
    else if (ua.exp >= 0) q = ceu_wide_t'(ua.mant) << ua.exp;
    else if (-ua.exp >= 64) q = 0;
    else begin
      q = ceu_wide_t'(ua.mant) >> (-ua.exp);
      rem = ceu_wide_t'(ua.mant) & ((ceu_wide_t'(1) << (-ua.exp)) - 1);
      half = ceu_wide_t'(1) << (-ua.exp - 1);
      if (rem > half || (rem == half && q[0])) q = q + 1;
    end
    if (is_signed) begin
      limit = ua.sign ? 64'h8000_0000 : 64'h7FFF_FFFF;
      if (q > ceu_wide_t'(limit)) q = ceu_wide_t'(limit);
      return ua.sign ? -q[31:0] : q[31:0];
    end
    if (q > ceu_wide_t'(64'hFFFF_FFFF)) return 32'hFFFF_FFFF;
    return q[31:0];
  endfunction

  // Source modifiers: abs clears the sign, then neg flips it
  static function logic [63:0] modify(ceu_fmt_e fmt, logic [63:0] a, bit use_abs, bit use_neg);
    int sign_bit = exp_w(fmt) + frac_w(fmt);
    if (use_abs) a[sign_bit] = 1'b0;
    if (use_neg) a[sign_bit] = ~a[sign_bit];
    return a;
  endfunction

  static function logic [31:0] modify_half2(logic [31:0] a, bit use_abs, bit use_neg);
    if (use_abs) begin
      a[15] = 1'b0;
      a[31] = 1'b0;
    end
    if (use_neg) begin
      a[15] = ~a[15];
      a[31] = ~a[31];
    end
    return a;
  endfunction

  // Conversions to and from the simulator's real type
  static function real to_real(logic [31:0] a);
    return $bitstoreal(convert(CEU_FMT_S, CEU_FMT_D, 64'(a)));
  endfunction

  static function bit is_nan32(logic [31:0] a);
    return a[30:23] == 8'hFF && a[22:0] != 0;
  endfunction

  // Nearest FP32 of a real, used as the reference of an approximate result
  static function logic [31:0] from_real(real value);
    return convert(CEU_FMT_D, CEU_FMT_S, $realtobits(value));
  endfunction

endclass
