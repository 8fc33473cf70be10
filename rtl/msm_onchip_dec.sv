module msm_onchip_dec
  import msm_pkg::*;
#(
    localparam int WORDS = LINE_W / 64,
    localparam int CODE_LINE_W = WORDS * 72
) (
    input  logic                   i_clk,
    input  logic [CODE_LINE_W-1:0] i_code,
    output logic [CODE_LINE_W-1:0] o_code,
    output logic [     LINE_W-1:0] o_data,
    output logic [      WORDS-1:0] o_corr,
    output logic [      WORDS-1:0] o_uncorr
);

  for (genvar w = 0; w < WORDS; w++) begin : g_word
    msm_secded_dec u_dec (
        .i_clk   (i_clk),
        .i_code  (i_code[w*72+:72]),
        .o_code  (o_code[w*72+:72]),
        .o_corr  (o_corr[w]),
        .o_uncorr(o_uncorr[w])
    );

    assign o_data[w*64+:64] = o_code[w*72+:64];
  end

endmodule
