module msm_fp32_add
  import msm_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_en,
    input  logic [31:0] i_a,
    input  logic [31:0] i_b,
    output logic [31:0] o_sum
);

  localparam int EXP_W = 8;
  localparam int FRAC_W = 23;
  localparam int SIG_W = FRAC_W + 1;
  localparam int ALIGN_W = SIG_W + 3;
  localparam int SUM_W = ALIGN_W + 1;
  localparam int LZC_W = $clog2(SUM_W + 1);
  localparam int WIDE_W = SIG_W + ALIGN_W - 1;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;

  // stage 1: classify, order by magnitude, align
  logic [EXP_W-1:0] a_exp;
  logic [EXP_W-1:0] b_exp;
  logic [FRAC_W-1:0] a_frac;
  logic [FRAC_W-1:0] b_frac;
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic exp_equal;
  logic b_exp_larger;
  logic b_frac_larger;
  logic b_larger;
  logic [EXP_W-1:0] a_eff_exp;
  logic [EXP_W-1:0] b_eff_exp;
  logic [SIG_W-1:0] a_sig;
  logic [SIG_W-1:0] b_sig;
  logic [EXP_W-1:0] diff_ab;
  logic [EXP_W-1:0] diff_ba;
  logic [EXP_W-1:0] exp_diff;
  logic [SIG_W-1:0] shift_sig;
  logic [WIDE_W-1:0] shift_wide;
  logic [ALIGN_W-1:0] shift_aligned;
  logic [SIG_W-1:0] equal_sig;
  logic [ALIGN_W-1:0] small_aligned;
  logic special;
  logic [31:0] special_value;

  assign a_exp = i_a[30:23];
  assign b_exp = i_b[30:23];
  assign a_frac = i_a[22:0];
  assign b_frac = i_b[22:0];
  assign a_nan = a_exp == EXP_MAX && a_frac != '0;
  assign b_nan = b_exp == EXP_MAX && b_frac != '0;
  assign a_inf = a_exp == EXP_MAX && a_frac == '0;
  assign b_inf = b_exp == EXP_MAX && b_frac == '0;

  // subnormals use exponent 1 without the hidden bit
  assign a_eff_exp = a_exp == '0 ? EXP_W'(1) : a_exp;
  assign b_eff_exp = b_exp == '0 ? EXP_W'(1) : b_exp;
  assign a_sig = {a_exp != '0, a_frac};
  assign b_sig = {b_exp != '0, b_frac};

  // magnitude order of the raw fields
  assign exp_equal = a_exp == b_exp;
  assign b_exp_larger = b_exp > a_exp;
  assign b_frac_larger = b_frac > a_frac;
  assign b_larger = exp_equal ? b_frac_larger : b_exp_larger;

  // The aligner is ordered by the exponents alone, so it does not wait for the
  // fraction compare. With equal exponents the shift is zero and the fraction
  // compare picks the smaller significand beside it.
  assign diff_ab = a_eff_exp - b_eff_exp;
  assign diff_ba = b_eff_exp - a_eff_exp;
  assign exp_diff = b_exp_larger ? diff_ba : diff_ab;
  assign shift_sig = b_exp_larger ? a_sig : b_sig;

  // shifted-out bits collapse into the sticky bit
  assign shift_wide = {shift_sig, (ALIGN_W - 1)'(0)} >> exp_diff[4:0];
  always_comb begin
    if (exp_diff >= EXP_W'(ALIGN_W - 1)) begin
      shift_aligned = {(ALIGN_W - 1)'(0), shift_sig != '0};
    end else begin
      shift_aligned = {shift_wide[WIDE_W-1-:ALIGN_W-1], shift_wide[WIDE_W-ALIGN_W:0] != '0};
    end
  end

  assign equal_sig = b_frac_larger ? a_sig : b_sig;
  assign small_aligned = exp_equal ? {equal_sig, 3'b000} : shift_aligned;

  always_comb begin
    special = 1'b1;
    special_value = FP32_QNAN;
    if (a_nan || b_nan || (a_inf && b_inf && i_a[31] != i_b[31])) begin
      special_value = FP32_QNAN;
    end else if (a_inf) begin
      special_value = i_a;
    end else if (b_inf) begin
      special_value = i_b;
    end else begin
      special = 1'b0;
    end
  end

  logic s1_special;
  logic [31:0] s1_special_value;
  logic s1_sign;
  logic s1_sub;
  logic [EXP_W-1:0] s1_exp;
  logic [SIG_W-1:0] s1_big_sig;
  logic [ALIGN_W-1:0] s1_small;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s1_special <= special;
      s1_special_value <= special_value;
      s1_sign <= b_larger ? i_b[31] : i_a[31];
      s1_sub <= i_a[31] ^ i_b[31];
      s1_exp <= b_exp_larger ? b_eff_exp : a_eff_exp;
      s1_big_sig <= b_larger ? b_sig : a_sig;
      s1_small <= small_aligned;
    end
  end

  // stage 2: add or subtract, count leading zeros
  logic [SUM_W-1:0] big_ext;
  logic [SUM_W-1:0] small_ext;
  logic [SUM_W-1:0] sum;
  logic [SUM_W-1:0] limit_mask;
  logic [LZC_W-1:0] sum_zeros;

  assign big_ext = {1'b0, s1_big_sig, 3'b000};
  assign small_ext = {1'b0, s1_small};
  assign sum = s1_sub ? big_ext - small_ext : big_ext + small_ext;

  // the mask caps the shift so the exponent never drops below 1
  assign limit_mask = s1_exp < EXP_W'(SUM_W) ? SUM_W'(1) << (EXP_W'(SUM_W - 1) - s1_exp) : '0;

  msm_lead_zeros #(
      .WIDTH(SUM_W)
  ) u_sum_zeros (
      .i_value(sum | limit_mask),
      .o_count(sum_zeros)
  );

  logic s2_special;
  logic [31:0] s2_special_value;
  logic s2_sign;
  logic s2_sub;
  logic s2_zero;
  logic [EXP_W-1:0] s2_exp;
  logic [SUM_W-1:0] s2_sum;
  logic [LZC_W-1:0] s2_lzc;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s2_special <= s1_special;
      s2_special_value <= s1_special_value;
      s2_sign <= s1_sign;
      s2_sub <= s1_sub;
      s2_zero <= sum == '0;
      s2_exp <= s1_exp;
      s2_sum <= sum;
      s2_lzc <= sum_zeros;
    end
  end

  // stage 3: normalize and round to nearest even
  logic [SUM_W-1:0] norm;
  logic [EXP_W-1:0] norm_exp;
  logic [EXP_W-1:0] exp_field;
  logic [FRAC_W-1:0] frac;
  logic guard;
  logic sticky;
  logic round_up;
  logic overflow;
  logic [30:0] magnitude;
  logic [31:0] result;

  assign norm = s2_sum << s2_lzc;
  assign norm_exp = s2_exp + 1'b1 - EXP_W'(s2_lzc);
  assign exp_field = norm[SUM_W-1] ? norm_exp : '0;
  assign frac = norm[SUM_W-2-:FRAC_W];
  assign guard = norm[3];
  assign sticky = norm[2:0] != '0;
  assign round_up = guard && (sticky || frac[0]);
  assign overflow = norm[SUM_W-1] && norm_exp == EXP_MAX;
  assign magnitude = {exp_field, frac} + 31'(round_up);

  always_comb begin
    if (s2_special) begin
      result = s2_special_value;
    end else if (s2_zero) begin
      result = {s2_sign && !s2_sub, 31'd0};
    end else if (overflow) begin
      result = {s2_sign, EXP_MAX, FRAC_W'(0)};
    end else begin
      result = {s2_sign, magnitude};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      o_sum <= result;
    end
  end

endmodule
