module opt_tb_top
  import msm_pkg::*;
#(
    parameter int SIDE_W = 32
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_sqrt_en,
    input  logic [      31:0] i_sqrt_a,
    output logic [      31:0] o_sqrt_root,
    input  logic              i_div_en,
    input  logic [      31:0] i_div_a,
    input  logic [      31:0] i_div_b,
    output logic [      31:0] o_div_quot,
    input  logic [      31:0] i_pack_value,
    input  logic              i_pack_swap,
    output logic [      15:0] o_pack_half0,
    output logic [      15:0] o_pack_half1,
    input  logic              i_step_valid,
    input  logic              i_step_optim,
    input  logic [      31:0] i_step_q,
    input  logic [      31:0] i_step_state,
    input  logic [      31:0] i_step_recip,
    input  logic [      31:0] i_step_lr,
    input  logic [      31:0] i_step_eps,
    input  logic [SIDE_W-1:0] i_step_side,
    output logic              o_step_valid,
    output logic [SIDE_W-1:0] o_step_side,
    output logic [      31:0] o_step_state,
    output logic [      31:0] o_step_rate
);

  msm_fp32_sqrt u_sqrt (
      .i_clk (i_clk),
      .i_en  (i_sqrt_en),
      .i_a   (i_sqrt_a),
      .o_root(o_sqrt_root)
  );

  msm_fp32_div u_div (
      .i_clk (i_clk),
      .i_en  (i_div_en),
      .i_a   (i_div_a),
      .i_b   (i_div_b),
      .o_quot(o_div_quot)
  );

  // two converters on the same value, the format of each chosen per cycle
  msm_fp_pack u_pack0 (
      .i_fmt  (i_pack_swap ? FMT_FP16 : FMT_BF16),
      .i_value(i_pack_value),
      .o_half (o_pack_half0)
  );

  msm_fp_pack u_pack1 (
      .i_fmt  (i_pack_swap ? FMT_BF16 : FMT_FP16),
      .i_value(i_pack_value),
      .o_half (o_pack_half1)
  );

  msm_optim_step #(
      .SIDE_W(SIDE_W)
  ) u_step (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_step_valid),
      .i_optim(optim_e'(i_step_optim)),
      .i_q    (i_step_q),
      .i_state(i_step_state),
      .i_recip(i_step_recip),
      .i_lr   (i_step_lr),
      .i_eps  (i_step_eps),
      .i_side (i_step_side),
      .o_valid(o_step_valid),
      .o_side (o_step_side),
      .o_state(o_step_state),
      .o_rate (o_step_rate)
  );

endmodule
