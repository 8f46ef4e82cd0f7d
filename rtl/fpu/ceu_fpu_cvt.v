// Integer conversions

`include "ceu_defs.vh"

module ceu_fpu_cvt (
    input         clk,
    input  [ 7:0] opcode,
    input  [31:0] source,
    output [31:0] result
);

  localparam [7:0] F2I_BIAS_TOP = 8'd158;
  localparam [5:0] MAX_SHIFT = 6'd63;
  localparam [31:0] INT_MAX = 32'h7FFF_FFFF;
  localparam [31:0] INT_MIN = 32'h8000_0000;
  localparam [31:0] UINT_MAX = 32'hFFFF_FFFF;

  // Take the integer magnitude and the float shift

  wire signed_s1 = (opcode == `CEU_OP_I2F) | (opcode == `CEU_OP_F2I);
  wire to_float_s1 = (opcode == `CEU_OP_I2F) | (opcode == `CEU_OP_U2F);
  wire int_neg_s1 = signed_s1 & source[31];
  wire [31:0] int_mag_s1 = int_neg_s1 ? (~source + 32'd1) : source;

  wire [7:0] exp_field = source[30:23];
  wire float_nan_s1 = (&exp_field) & (|source[22:0]);
  wire [23:0] float_man_s1 = {|exp_field, source[22:0]};

  // Magnitudes from 2^31 (signed) or 2^32 (unsigned) up saturate
  wire float_big_s1 = signed_s1 ? (exp_field >= F2I_BIAS_TOP) : (exp_field > F2I_BIAS_TOP);
  wire [7:0] shift_full = F2I_BIAS_TOP - exp_field;
  wire [5:0] float_shift_s1 = (exp_field > F2I_BIAS_TOP) ? 6'd0 :
      (shift_full > {2'b00, MAX_SHIFT}) ? MAX_SHIFT : shift_full[5:0];

  reg signed_s2_reg;
  reg to_float_s2_reg;
  reg int_neg_s2_reg;
  reg [31:0] int_mag_s2_reg;
  reg float_sign_s2_reg;
  reg float_nan_s2_reg;
  reg float_big_s2_reg;
  reg [23:0] float_man_s2_reg;
  reg [5:0] float_shift_s2_reg;

  always @(posedge clk) begin
    signed_s2_reg      <= signed_s1;
    to_float_s2_reg    <= to_float_s1;
    int_neg_s2_reg     <= int_neg_s1;
    int_mag_s2_reg     <= int_mag_s1;
    float_sign_s2_reg  <= source[31];
    float_nan_s2_reg   <= float_nan_s1;
    float_big_s2_reg   <= float_big_s1;
    float_man_s2_reg   <= float_man_s1;
    float_shift_s2_reg <= float_shift_s1;
  end

  // Count leading zeros and shift to the integer point

  wire [5:0] lead_zeros_s2;

  ceu_fpu_lzc #(
      .WIDTH  (32),
      .COUNT_W(6)
  ) u_lzc (
      .value(int_mag_s2_reg),
      .count(lead_zeros_s2)
  );

  wire [63:0] fixed_s2 = {float_man_s2_reg, 40'd0} >> float_shift_s2_reg;

  reg signed_s3_reg;
  reg to_float_s3_reg;
  reg int_neg_s3_reg;
  reg [31:0] int_mag_s3_reg;
  reg [5:0] lead_zeros_s3_reg;
  reg float_sign_s3_reg;
  reg float_nan_s3_reg;
  reg float_big_s3_reg;
  reg [31:0] fixed_int_s3_reg;
  reg fixed_guard_s3_reg;
  reg fixed_rest_s3_reg;

  always @(posedge clk) begin
    signed_s3_reg      <= signed_s2_reg;
    to_float_s3_reg    <= to_float_s2_reg;
    int_neg_s3_reg     <= int_neg_s2_reg;
    int_mag_s3_reg     <= int_mag_s2_reg;
    lead_zeros_s3_reg  <= lead_zeros_s2;
    float_sign_s3_reg  <= float_sign_s2_reg;
    float_nan_s3_reg   <= float_nan_s2_reg;
    float_big_s3_reg   <= float_big_s2_reg;
    fixed_int_s3_reg   <= fixed_s2[63:32];
    fixed_guard_s3_reg <= fixed_s2[31];
    fixed_rest_s3_reg  <= |fixed_s2[30:0];
  end

  // Normalise the integer and round the fixed-point value

  wire [31:0] int_norm_s3 = int_mag_s3_reg << lead_zeros_s3_reg;
  wire fixed_up = fixed_guard_s3_reg & (fixed_rest_s3_reg | fixed_int_s3_reg[0]);
  wire [32:0] fixed_round_s3 = {1'b0, fixed_int_s3_reg} + {32'd0, fixed_up};

  reg signed_s4_reg;
  reg to_float_s4_reg;
  reg int_neg_s4_reg;
  reg int_zero_s4_reg;
  reg [31:0] int_norm_s4_reg;
  reg [5:0] lead_zeros_s4_reg;
  reg float_sign_s4_reg;
  reg float_nan_s4_reg;
  reg float_big_s4_reg;
  reg [32:0] fixed_round_s4_reg;

  always @(posedge clk) begin
    signed_s4_reg      <= signed_s3_reg;
    to_float_s4_reg    <= to_float_s3_reg;
    int_neg_s4_reg     <= int_neg_s3_reg;
    int_zero_s4_reg    <= ~|int_mag_s3_reg;
    int_norm_s4_reg    <= int_norm_s3;
    lead_zeros_s4_reg  <= lead_zeros_s3_reg;
    float_sign_s4_reg  <= float_sign_s3_reg;
    float_nan_s4_reg   <= float_nan_s3_reg;
    float_big_s4_reg   <= float_big_s3_reg;
    fixed_round_s4_reg <= fixed_round_s3;
  end

  // Round to FP32, or saturate and sign the integer

  wire int_up = int_norm_s4_reg[7] & ((|int_norm_s4_reg[6:0]) | int_norm_s4_reg[8]);
  /* verilator lint_off UNUSEDSIGNAL */
  // Bit 23 is the hidden bit, which the packed result drops.
  wire [24:0] int_man_round = {1'b0, int_norm_s4_reg[31:8]} + {24'd0, int_up};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] int_exp = F2I_BIAS_TOP - {2'b00, lead_zeros_s4_reg} + {7'd0, int_man_round[24]};
  wire [31:0] float_value = int_zero_s4_reg ? 32'd0 : {int_neg_s4_reg, int_exp, int_man_round[22:0]};

  wire [31:0] fixed_low = fixed_round_s4_reg[31:0];
  wire signed_over = float_sign_s4_reg ? (fixed_round_s4_reg > {1'b0, INT_MIN}) : fixed_round_s4_reg[31];
  wire [31:0] signed_value = (float_big_s4_reg | signed_over) ? (float_sign_s4_reg ? INT_MIN : INT_MAX) :
      float_sign_s4_reg ? (~fixed_low + 32'd1) : fixed_low;
  wire [31:0] unsigned_value = float_sign_s4_reg ? 32'd0 :
      (float_big_s4_reg | fixed_round_s4_reg[32]) ? UINT_MAX : fixed_low;
  wire [31:0] int_value = float_nan_s4_reg ? 32'd0 : signed_s4_reg ? signed_value : unsigned_value;

  assign result = to_float_s4_reg ? float_value : int_value;

endmodule
