module fpu_tb_top (
    input  logic        i_clk,
    input  logic        i_en,
    input  logic [31:0] i_a,
    input  logic [31:0] i_b,
    output logic [31:0] o_sum,
    output logic [31:0] o_prod
);

  msm_fp32_add u_add (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  (i_a),
      .i_b  (i_b),
      .o_sum(o_sum)
  );

  msm_fp32_mul u_mul (
      .i_clk (i_clk),
      .i_en  (i_en),
      .i_a   (i_a),
      .i_b   (i_b),
      .o_prod(o_prod)
  );

endmodule
