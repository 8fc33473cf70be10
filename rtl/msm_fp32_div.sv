module msm_fp32_div
  import msm_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_en,
    input  logic [31:0] i_a,
    input  logic [31:0] i_b,
    output logic [31:0] o_quot
);

  localparam int EXP_W = 8;
  localparam int FRAC_W = 23;
  localparam int SIG_W = FRAC_W + 1;
  localparam int LZC_W = $clog2(SIG_W + 1);
  localparam int SCALE_W = EXP_W + 3;
  localparam int BIAS = 127;
  localparam int DIGIT_W = 2;
  localparam int QUOT_W = SIG_W + 2;
  localparam int STEPS = QUOT_W / DIGIT_W;
  localparam int REM_W = SIG_W + 1;
  localparam int TRIAL_W = REM_W + DIGIT_W + 1;
  localparam int RIGHT_MAX = QUOT_W + 1;
  localparam int SHIFT_W = $clog2(RIGHT_MAX + 1);
  localparam int WIDE_W = QUOT_W + RIGHT_MAX;
  localparam int EXP_INF = 255;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;

  // The divisor D is twice the normalized significand of b and the first
  // remainder the normalized significand of a, which is below D. Each step
  // appends one radix-4 quotient digit, so the quotient is
  // floor(a_sig * 2**25 / b_sig), from 2**24 to below 2**26.

  // stage 0: classify, normalize, plan the exponent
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
  logic [LZC_W-1:0] a_zeros;
  logic [LZC_W-1:0] b_zeros;
  logic [SIG_W-1:0] a_norm;
  logic [SIG_W-1:0] b_norm;
  logic signed [SCALE_W-1:0] scale;
  logic [SHIFT_W-1:0] right_shift;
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

  assign a_norm = a_sig << a_zeros;
  assign b_norm = b_sig << b_zeros;

  // scale is the biased exponent of the result when the quotient's leading
  // one sits at the top. A result at or below zero is shifted right into the
  // subnormal range, by the same amount wherever the leading one sits.
  assign scale = SCALE_W'(a_exp == '0 ? 1 : a_exp) - SCALE_W'(a_zeros)
      - SCALE_W'(b_exp == '0 ? 1 : b_exp) + SCALE_W'(b_zeros) + SCALE_W'(BIAS);

  always_comb begin
    if (scale > 0) begin
      right_shift = '0;
    end else if (scale <= SCALE_W'(1 - RIGHT_MAX)) begin
      right_shift = SHIFT_W'(RIGHT_MAX);
    end else begin
      right_shift = SHIFT_W'(SCALE_W'(1) - scale);
    end
  end

  always_comb begin
    special = 1'b1;
    special_value = FP32_QNAN;
    if (a_nan || b_nan || (a_inf && b_inf) || (a_zero && b_zero)) begin
      special_value = FP32_QNAN;
    end else if (a_inf || b_zero) begin
      special_value = {sign, EXP_MAX, FRAC_W'(0)};
    end else if (a_zero || b_inf) begin
      special_value = {sign, 31'd0};
    end else begin
      special = 1'b0;
    end
  end

  logic step_special_r[STEPS+1];
  logic [31:0] step_special_value_r[STEPS+1];
  logic step_sign_r[STEPS+1];
  logic signed [SCALE_W-1:0] step_scale_r[STEPS+1];
  logic [SHIFT_W-1:0] step_shift_r[STEPS+1];
  logic [SIG_W-1:0] step_div_r[STEPS+1];
  logic [QUOT_W-1:0] step_quot_r[STEPS+1];
  logic [REM_W-1:0] step_rem_r[STEPS+1];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      step_special_r[0] <= special;
      step_special_value_r[0] <= special_value;
      step_sign_r[0] <= sign;
      step_scale_r[0] <= scale;
      step_shift_r[0] <= right_shift;
      step_div_r[0] <= b_norm;
      step_quot_r[0] <= '0;
      step_rem_r[0] <= REM_W'(a_norm);
    end
  end

  // stages 1 to STEPS: one radix-4 digit each
  for (genvar step = 1; step <= STEPS; step++) begin : g_step
    logic [TRIAL_W-1:0] divisor;
    logic [TRIAL_W-1:0] trial;
    logic [TRIAL_W-1:0] less_one;
    logic [TRIAL_W-1:0] less_two;
    logic [TRIAL_W-1:0] three_w;
    logic [TRIAL_W-1:0] three_x;
    logic [TRIAL_W-1:0] three_y;
    logic [DIGIT_W-1:0] digit;
    // the chosen trial is below the divisor, so its top bits are zero
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TRIAL_W-1:0] rem_next;
    /* verilator lint_on UNUSEDSIGNAL */

    // 4R - 3D is a carry-save sum of 4R + 2, ~2D and ~D. The +2 fills the
    // two zero bits at the bottom of 4R.
    assign divisor = TRIAL_W'({step_div_r[step-1], 1'b0});
    assign trial = TRIAL_W'({step_rem_r[step-1], 2'b00});
    assign less_one = trial - divisor;
    assign less_two = trial - (divisor << 1);
    assign three_x = ~(divisor << 1);
    assign three_y = ~divisor;
    assign three_w = trial | TRIAL_W'(2);

    msm_radix4_digit #(
        .WIDTH(TRIAL_W)
    ) u_digit (
        .i_trial   (trial),
        .i_less_one(less_one),
        .i_less_two(less_two),
        .i_three_w (three_w),
        .i_three_x (three_x),
        .i_three_y (three_y),
        .o_digit   (digit),
        .o_rem     (rem_next)
    );

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        step_special_r[step] <= step_special_r[step-1];
        step_special_value_r[step] <= step_special_value_r[step-1];
        step_sign_r[step] <= step_sign_r[step-1];
        step_scale_r[step] <= step_scale_r[step-1];
        step_shift_r[step] <= step_shift_r[step-1];
        step_div_r[step] <= step_div_r[step-1];
        step_quot_r[step] <= {step_quot_r[step-1][QUOT_W-DIGIT_W-1:0], digit};
        step_rem_r[step] <= rem_next[REM_W-1:0];
      end
    end
  end

  // last stage: normalize or denormalize, round to nearest even
  logic [QUOT_W-1:0] quot;
  logic signed [SCALE_W-1:0] last_scale;
  logic [WIDE_W-1:0] right_wide;
  logic right_sticky;
  logic [QUOT_W-1:0] shifted;
  logic extra;
  logic [QUOT_W-1:0] norm;
  logic signed [SCALE_W-1:0] norm_exp;
  logic [EXP_W-1:0] exp_field;
  logic [FRAC_W-1:0] frac;
  logic guard;
  logic sticky;
  logic round_up;
  logic overflow;
  logic [30:0] magnitude;
  logic [31:0] result;

  assign quot = step_quot_r[STEPS];
  assign last_scale = step_scale_r[STEPS];
  assign right_wide = {quot, RIGHT_MAX'(0)} >> step_shift_r[STEPS];
  assign right_sticky = right_wide[RIGHT_MAX-1:0] != '0;
  assign shifted = right_wide[WIDE_W-1-:QUOT_W];
  assign extra = !quot[QUOT_W-1] && last_scale >= SCALE_W'(2);
  assign norm = extra ? shifted << 1 : shifted;
  assign norm_exp = extra ? last_scale - SCALE_W'(1) : last_scale;

  assign exp_field = norm[QUOT_W-1] ? norm_exp[EXP_W-1:0] : '0;
  assign frac = norm[QUOT_W-2-:FRAC_W];
  assign guard = norm[1];
  assign sticky = norm[0] || right_sticky || step_rem_r[STEPS] != '0;
  assign round_up = guard && (sticky || frac[0]);
  assign overflow = norm[QUOT_W-1] && norm_exp >= SCALE_W'(EXP_INF);
  assign magnitude = {exp_field, frac} + 31'(round_up);

  always_comb begin
    if (step_special_r[STEPS]) begin
      result = step_special_value_r[STEPS];
    end else if (overflow) begin
      result = {step_sign_r[STEPS], EXP_MAX, FRAC_W'(0)};
    end else begin
      result = {step_sign_r[STEPS], magnitude};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      o_quot <= result;
    end
  end

endmodule
