module msm_fp_pack
  import msm_pkg::*;
(
    input  fmt_e        i_fmt,
    input  logic [31:0] i_value,
    output logic [15:0] o_half
);

  localparam int EXP_W = 8;
  localparam int FRAC_W = 23;
  localparam int SIG_W = FRAC_W + 1;
  localparam int HALF_EXP_W = 5;
  localparam int HALF_FRAC_W = 10;
  localparam int HALF_DROP_W = FRAC_W - HALF_FRAC_W;
  localparam int SINGLE_TO_HALF_BIAS = 112;
  localparam int HALF_EXP_INF = 31;
  localparam int SUB_SHIFT_BASE = 126;
  localparam int RIGHT_MAX = SIG_W + 2;
  localparam int SHIFT_W = $clog2(RIGHT_MAX + 1);
  localparam int WIDE_W = SIG_W + RIGHT_MAX;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;
  localparam logic [15:0] FP16_QNAN = 16'h7E00;

  logic sign;
  logic [EXP_W-1:0] value_exp;
  logic [FRAC_W-1:0] value_frac;
  logic value_nan;
  logic value_inf;

  assign sign = i_value[31];
  assign value_exp = i_value[30:23];
  assign value_frac = i_value[22:0];
  assign value_nan = value_exp == EXP_MAX && value_frac != '0;
  assign value_inf = value_exp == EXP_MAX && value_frac == '0;

  // bfloat16: drop the low half, a carry out of the fraction raises the
  // exponent and can reach infinity
  logic bf16_round_up;
  logic [15:0] bf16;

  assign bf16_round_up = i_value[15] && (i_value[14:0] != '0 || i_value[16]);
  assign bf16 = value_nan ? BF16_QNAN : i_value[31:16] + 16'(bf16_round_up);

  // half precision: normal results keep the top ten fraction bits, and below
  // the normal range the significand is shifted right into the subnormal field
  logic normal;
  logic overflow;
  logic [SIG_W-1:0] value_sig;
  logic [EXP_W-1:0] sub_shift_full;
  logic [SHIFT_W-1:0] sub_shift;
  logic [WIDE_W-1:0] sub_wide;
  logic [HALF_EXP_W-1:0] half_exp;
  logic [HALF_FRAC_W-1:0] half_frac;
  logic half_guard;
  logic half_sticky;
  logic half_round_up;
  logic [14:0] half_magnitude;
  logic [15:0] fp16;

  assign normal = value_exp > EXP_W'(SINGLE_TO_HALF_BIAS);
  assign overflow = value_exp >= EXP_W'(SINGLE_TO_HALF_BIAS + HALF_EXP_INF);
  assign value_sig = {value_exp != '0, value_frac};
  assign sub_shift_full = EXP_W'(SUB_SHIFT_BASE) - value_exp;
  assign sub_shift = sub_shift_full >= EXP_W'(RIGHT_MAX) ? SHIFT_W'(RIGHT_MAX)
      : sub_shift_full[SHIFT_W-1:0];
  assign sub_wide = {value_sig, RIGHT_MAX'(0)} >> sub_shift;

  always_comb begin
    if (normal) begin
      half_exp = HALF_EXP_W'(value_exp - EXP_W'(SINGLE_TO_HALF_BIAS));
      half_frac = value_frac[FRAC_W-1-:HALF_FRAC_W];
      half_guard = value_frac[HALF_DROP_W-1];
      half_sticky = value_frac[HALF_DROP_W-2:0] != '0;
    end else begin
      half_exp = '0;
      half_frac = sub_wide[WIDE_W-SIG_W+HALF_FRAC_W-1-:HALF_FRAC_W];
      half_guard = sub_wide[WIDE_W-SIG_W-1];
      half_sticky = sub_wide[WIDE_W-SIG_W-2:0] != '0;
    end
  end

  assign half_round_up  = half_guard && (half_sticky || half_frac[0]);
  assign half_magnitude = {half_exp, half_frac} + 15'(half_round_up);

  always_comb begin
    if (value_nan) begin
      fp16 = FP16_QNAN;
    end else if (value_inf || overflow) begin
      fp16 = {sign, HALF_EXP_W'(HALF_EXP_INF), HALF_FRAC_W'(0)};
    end else begin
      fp16 = {sign, half_magnitude};
    end
  end

  // any format but FP16 selects BF16
  assign o_half = i_fmt == FMT_FP16 ? fp16 : bf16;

endmodule
