module msm_onchip_enc
  import msm_pkg::*;
#(
    localparam int WORDS = LINE_W / 64,
    localparam int CODE_LINE_W = WORDS * 72
) (
    input  logic [     LINE_W-1:0] i_data,
    output logic [CODE_LINE_W-1:0] o_code
);

  // code word w at bits [72w +: 72], check bits above its data
  for (genvar w = 0; w < WORDS; w++) begin : g_word
    logic [7:0] check;

    msm_secded_enc u_enc (
        .i_data (i_data[w*64+:64]),
        .o_check(check)
    );

    assign o_code[w*72+:72] = {check, i_data[w*64+:64]};
  end

endmodule
