module msm_fp32_operand #(
    localparam int EXP_W  = 8,
    localparam int FRAC_W = 23,
    localparam int SIG_W  = FRAC_W + 1,
    localparam int FP32_W = 1 + EXP_W + FRAC_W
) (
    input  logic [FP32_W-1:0] i_value,
    output logic              o_sign,
    output logic [ EXP_W-1:0] o_exp,
    output logic [ SIG_W-1:0] o_sig,
    output logic              o_nan,
    output logic              o_inf,
    output logic              o_zero
);

  localparam logic [EXP_W-1:0] EXP_MAX = '1;

  logic [FRAC_W-1:0] frac;

  assign o_sign = i_value[FP32_W-1];
  assign o_exp  = i_value[FRAC_W+:EXP_W];
  assign frac   = i_value[FRAC_W-1:0];
  assign o_nan  = o_exp == EXP_MAX && frac != '0;
  assign o_inf  = o_exp == EXP_MAX && frac == '0;
  assign o_zero = i_value[FP32_W-2:0] == '0;
  assign o_sig  = {o_exp != '0, frac};

endmodule
