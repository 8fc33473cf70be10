module msm_fp32_sqrt
  import msm_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_en,
    input  logic [31:0] i_a,
    output logic [31:0] o_root
);

  localparam int EXP_W = 8;
  localparam int FRAC_W = 23;
  localparam int SIG_W = FRAC_W + 1;
  localparam int LZC_W = $clog2(SIG_W + 1);
  localparam int SUM_W = EXP_W + 1;
  localparam int BIAS = 127;
  localparam int DIGIT_W = 2;
  localparam int PAIR_W = 2 * DIGIT_W;
  localparam int RAD_W = SIG_W + 1;
  localparam int TAIL_W = RAD_W - PAIR_W;
  localparam int ROOT_W = SIG_W + 2;
  localparam int STEPS = ROOT_W / DIGIT_W;
  localparam int REM_W = ROOT_W + 1;
  localparam int TRIAL_W = REM_W + PAIR_W + 1;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;

  // The radicand significand is taken to [1, 4) with an even exponent and
  // extended by zeros to 2 * ROOT_W bits. Each step brings down its next four
  // bits and appends one radix-4 root digit. The root then holds the hidden
  // bit, the fraction, the guard bit and one more bit for the sticky.

  // stage 0: classify, normalize, first root digit
  logic [EXP_W-1:0] a_exp;
  logic [FRAC_W-1:0] a_frac;
  logic [SIG_W-1:0] a_sig;
  logic [LZC_W-1:0] a_zeros;
  logic [SIG_W-1:0] a_norm;
  logic [SUM_W-1:0] exp_sum;
  logic [RAD_W-1:0] radicand;
  logic [PAIR_W-1:0] first_pair;
  logic [DIGIT_W-1:0] first_digit;
  logic [PAIR_W-1:0] first_rem;
  logic special;
  logic [31:0] special_value;

  assign a_exp  = i_a[30:23];
  assign a_frac = i_a[22:0];
  assign a_sig  = {a_exp != '0, a_frac};

  msm_lead_zeros #(
      .WIDTH(SIG_W)
  ) u_a_zeros (
      .i_value(a_sig),
      .o_count(a_zeros)
  );

  // exp_sum is the unbiased exponent plus twice the bias, so its low bit is
  // the exponent's parity and its upper bits are the result's biased exponent
  assign a_norm = a_sig << a_zeros;
  assign exp_sum = SUM_W'(a_exp == '0 ? 1 : a_exp) + SUM_W'(BIAS) - SUM_W'(a_zeros);
  assign radicand = exp_sum[0] ? {a_norm, 1'b0} : {1'b0, a_norm};

  assign first_pair = radicand[RAD_W-1-:PAIR_W];
  always_comb begin
    if (first_pair >= PAIR_W'(9)) begin
      first_digit = DIGIT_W'(3);
    end else if (first_pair >= PAIR_W'(4)) begin
      first_digit = DIGIT_W'(2);
    end else if (first_pair != '0) begin
      first_digit = DIGIT_W'(1);
    end else begin
      first_digit = '0;
    end
  end
  assign first_rem = first_pair - PAIR_W'(first_digit) * PAIR_W'(first_digit);

  always_comb begin
    special = 1'b1;
    special_value = FP32_QNAN;
    if (a_exp == EXP_MAX && a_frac != '0) begin
      special_value = FP32_QNAN;
    end else if (i_a[30:0] == '0) begin
      special_value = i_a;
    end else if (i_a[31]) begin
      special_value = FP32_QNAN;
    end else if (a_exp == EXP_MAX) begin
      special_value = i_a;
    end else begin
      special = 1'b0;
    end
  end

  logic step_special_r[STEPS];
  logic [31:0] step_special_value_r[STEPS];
  logic [EXP_W-1:0] step_exp_r[STEPS];
  logic [TAIL_W-1:0] step_tail_r[STEPS];
  logic [ROOT_W-1:0] step_root_r[STEPS];
  logic [REM_W-1:0] step_rem_r[STEPS];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      step_special_r[0] <= special;
      step_special_value_r[0] <= special_value;
      step_exp_r[0] <= exp_sum[SUM_W-1:1];
      step_tail_r[0] <= radicand[TAIL_W-1:0];
      step_root_r[0] <= ROOT_W'(first_digit);
      step_rem_r[0] <= REM_W'(first_rem);
    end
  end

  // stages 1 to STEPS-1: one radix-4 digit each
  for (genvar step = 1; step < STEPS; step++) begin : g_step
    logic [ ROOT_W-1:0] root;
    logic [TRIAL_W-1:0] trial;
    logic [TRIAL_W-1:0] less_one;
    logic [TRIAL_W-1:0] less_two;
    logic [TRIAL_W-1:0] three_x;
    logic [TRIAL_W-1:0] three_y;
    logic [DIGIT_W-1:0] digit;
    // the chosen trial is at most twice the root, so its top bits are zero
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TRIAL_W-1:0] rem_next;
    /* verilator lint_on UNUSEDSIGNAL */

    // With root Q and remainder R, digit d leaves 16R + pair - (8Qd + d*d),
    // so the three trials subtract 8Q+1, 16Q+4 and 24Q+9. The last is a
    // carry-save sum of 16R + pair, -(16Q+8) and -(8Q+1).
    assign root = step_root_r[step-1];
    assign trial = TRIAL_W'({step_rem_r[step-1], step_tail_r[step-1][TAIL_W-1-:PAIR_W]});
    assign less_one = trial - TRIAL_W'({root, 3'b001});
    assign less_two = trial - TRIAL_W'({root, 4'b0100});
    assign three_x = ~TRIAL_W'({root, 4'b0111});
    assign three_y = ~TRIAL_W'({root, 3'b000});

    msm_radix4_digit #(
        .WIDTH(TRIAL_W)
    ) u_digit (
        .i_trial   (trial),
        .i_less_one(less_one),
        .i_less_two(less_two),
        .i_three_w (trial),
        .i_three_x (three_x),
        .i_three_y (three_y),
        .o_digit   (digit),
        .o_rem     (rem_next)
    );

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        step_special_r[step] <= step_special_r[step-1];
        step_special_value_r[step] <= step_special_value_r[step-1];
        step_exp_r[step] <= step_exp_r[step-1];
        step_tail_r[step] <= step_tail_r[step-1] << PAIR_W;
        step_root_r[step] <= {root[ROOT_W-DIGIT_W-1:0], digit};
        step_rem_r[step] <= rem_next[REM_W-1:0];
      end
    end
  end

  // last stage: round to nearest even
  // the leading root bit is always set
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROOT_W-1:0] root;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FRAC_W-1:0] frac;
  logic guard;
  logic sticky;
  logic round_up;
  logic [30:0] magnitude;

  assign root = step_root_r[STEPS-1];
  assign frac = root[ROOT_W-2-:FRAC_W];
  assign guard = root[1];
  assign sticky = root[0] || step_rem_r[STEPS-1] != '0;
  assign round_up = guard && (sticky || frac[0]);
  assign magnitude = {step_exp_r[STEPS-1], frac} + 31'(round_up);

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      o_root <= step_special_r[STEPS-1] ? step_special_value_r[STEPS-1] : {1'b0, magnitude};
    end
  end

endmodule
