module msm_fp32_mul
  import msm_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_en,
    input  logic [31:0] i_a,
    input  logic [31:0] i_b,
    output logic [31:0] o_prod
);

  localparam int EXP_W = 8;
  localparam int FRAC_W = 23;
  localparam int SIG_W = FRAC_W + 1;
  localparam int PROD_W = 2 * SIG_W;
  localparam int SHIFT_W = $clog2(PROD_W + 3);
  localparam int SCALE_W = EXP_W + 3;
  localparam int LZC_W = $clog2(SIG_W + 1);
  localparam int RIGHT_MAX = PROD_W + 2;
  localparam int WIDE_W = PROD_W + RIGHT_MAX;
  localparam int BIAS = 127;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;

  // stage 1: partial products to carry-save form, plan the normalization
  logic [EXP_W-1:0] a_exp;
  logic [EXP_W-1:0] b_exp;
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic a_zero;
  logic b_zero;
  logic a_sign;
  logic b_sign;
  logic sign;
  logic [SIG_W-1:0] a_sig;
  logic [SIG_W-1:0] b_sig;
  logic [PROD_W-1:0] partials[SIG_W];
  logic [PROD_W-1:0] sum;
  logic [PROD_W-1:0] carry;
  logic [LZC_W-1:0] a_zeros;
  logic [LZC_W-1:0] b_zeros;
  logic signed [SCALE_W-1:0] zeros_sum;
  logic signed [SCALE_W-1:0] exp_sum;
  logic signed [SCALE_W-1:0] scale;
  logic signed [SCALE_W-1:0] partial_shift;
  logic [SHIFT_W-1:0] left_shift;
  logic [SHIFT_W-1:0] right_shift;
  logic extra_ok;
  logic special;
  logic [31:0] special_value;

  msm_fp32_operand u_a_operand (
      .i_value(i_a),
      .o_sign (a_sign),
      .o_exp  (a_exp),
      .o_sig  (a_sig),
      .o_nan  (a_nan),
      .o_inf  (a_inf),
      .o_zero (a_zero)
  );

  msm_fp32_operand u_b_operand (
      .i_value(i_b),
      .o_sign (b_sign),
      .o_exp  (b_exp),
      .o_sig  (b_sig),
      .o_nan  (b_nan),
      .o_inf  (b_inf),
      .o_zero (b_zero)
  );

  assign sign = a_sign ^ b_sign;

  always_comb begin
    for (int row = 0; row < SIG_W; row++) begin
      partials[row] = b_sig[row] ? PROD_W'(a_sig) << row : '0;
    end
  end

  msm_csa_tree #(
      .ROWS (SIG_W),
      .WIDTH(PROD_W)
  ) u_tree (
      .i_rows (partials),
      .o_sum  (sum),
      .o_carry(carry)
  );

  msm_lead_zeros #(
      .WIDTH(SIG_W)
  ) u_a_zeros (
      .i_value(a_sig),
      .o_count(a_zeros)
  );

  msm_lead_zeros #(
      .WIDTH(SIG_W)
  ) u_b_zeros (
      .i_value(b_sig),
      .o_count(b_zeros)
  );

  // The product's leading one sits at bit PROD_W-1-zeros_sum or one below it.
  // scale is the biased exponent when it sits at the top after the shift.
  // partial_shift takes a tiny result down to exponent 1 and needs no zero
  // count, so it is kept off the count's path.
  assign zeros_sum = SCALE_W'(a_zeros) + SCALE_W'(b_zeros);
  assign exp_sum = SCALE_W'(a_exp == '0 ? 1 : a_exp) + SCALE_W'(b_exp == '0 ? 1 : b_exp)
      - SCALE_W'(BIAS - 1);
  assign scale = exp_sum - zeros_sum;
  assign partial_shift = exp_sum - SCALE_W'(1);

  always_comb begin
    left_shift = '0;
    right_shift = '0;
    extra_ok = 1'b0;
    if (scale >= SCALE_W'(1)) begin
      left_shift = SHIFT_W'(zeros_sum);
      extra_ok   = scale >= SCALE_W'(2);
    end else if (partial_shift >= 0) begin
      left_shift = SHIFT_W'(partial_shift);
    end else if (partial_shift <= -SCALE_W'(RIGHT_MAX)) begin
      right_shift = SHIFT_W'(RIGHT_MAX);
    end else begin
      right_shift = SHIFT_W'(-partial_shift);
    end
  end

  always_comb begin
    special = 1'b1;
    special_value = FP32_QNAN;
    if (a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf)) begin
      special_value = FP32_QNAN;
    end else if (a_inf || b_inf) begin
      special_value = {sign, EXP_MAX, FRAC_W'(0)};
    end else if (a_zero || b_zero) begin
      special_value = {sign, 31'd0};
    end else begin
      special = 1'b0;
    end
  end

  logic s1_special;
  logic [31:0] s1_special_value;
  logic s1_sign;
  logic [PROD_W-1:0] s1_sum;
  logic [PROD_W-1:0] s1_carry;
  logic [SHIFT_W-1:0] s1_left_shift;
  logic [SHIFT_W-1:0] s1_right_shift;
  logic s1_extra_ok;
  logic signed [SCALE_W-1:0] s1_scale;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s1_special <= special;
      s1_special_value <= special_value;
      s1_sign <= sign;
      s1_sum <= sum;
      s1_carry <= carry;
      s1_left_shift <= left_shift;
      s1_right_shift <= right_shift;
      s1_extra_ok <= extra_ok;
      s1_scale <= scale;
    end
  end

  // stage 2: carry-propagate add, normalize, round to nearest even
  logic [PROD_W-1:0] product;
  logic [WIDE_W-1:0] right_wide;
  logic [PROD_W-1:0] shifted;
  logic right_sticky;
  logic extra;
  logic [PROD_W-1:0] norm;
  logic signed [SCALE_W-1:0] norm_exp;
  logic [EXP_W-1:0] exp_field;
  logic [FRAC_W-1:0] frac;
  logic guard;
  logic sticky;
  logic round_up;
  logic overflow;
  logic [30:0] magnitude;
  logic [31:0] result;

  // the product is below 2**PROD_W, so the add wraps exactly onto it
  assign product = s1_sum + s1_carry;

  assign right_wide = {product, RIGHT_MAX'(0)} >> s1_right_shift;
  assign right_sticky = right_wide[RIGHT_MAX-1:0] != '0;
  assign shifted = s1_right_shift != '0 ? right_wide[WIDE_W-1-:PROD_W] : product << s1_left_shift;
  assign extra = s1_extra_ok && !shifted[PROD_W-1];
  assign norm = extra ? shifted << 1 : shifted;
  assign norm_exp = extra ? s1_scale - SCALE_W'(1) : s1_scale;

  assign exp_field = norm[PROD_W-1] ? norm_exp[EXP_W-1:0] : '0;
  assign frac = norm[PROD_W-2-:FRAC_W];
  assign guard = norm[SIG_W-1];
  assign sticky = norm[SIG_W-2:0] != '0 || right_sticky;
  assign round_up = guard && (sticky || frac[0]);
  assign overflow = norm[PROD_W-1] && norm_exp >= SCALE_W'(EXP_MAX);
  assign magnitude = {exp_field, frac} + 31'(round_up);

  always_comb begin
    if (s1_special) begin
      result = s1_special_value;
    end else if (overflow) begin
      result = {s1_sign, EXP_MAX, FRAC_W'(0)};
    end else begin
      result = {s1_sign, magnitude};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      o_prod <= result;
    end
  end

endmodule
