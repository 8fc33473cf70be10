module msm_onchip_merge
  import msm_pkg::*;
#(
    localparam int WORDS = LINE_W / 64,
    localparam int CODE_LINE_W = WORDS * 72
) (
    input  logic [ AXI_STRB_W-1:0] i_strb,
    input  logic [     LINE_W-1:0] i_data,
    input  logic [CODE_LINE_W-1:0] i_old_code,
    input  logic [     LINE_W-1:0] i_old_data,
    input  logic [      WORDS-1:0] i_old_uncorr,
    output logic [CODE_LINE_W-1:0] o_code,
    output logic                   o_lost
);

  logic [     LINE_W-1:0] merged_data;
  logic [CODE_LINE_W-1:0] merged_code;
  logic [      WORDS-1:0] word_full;
  logic [      WORDS-1:0] word_touched;

  always_comb begin
    for (int b = 0; b < AXI_STRB_W; b++) begin
      merged_data[b*8+:8] = i_strb[b] ? i_data[b*8+:8] : i_old_data[b*8+:8];
    end
    for (int w = 0; w < WORDS; w++) begin
      word_full[w]    = &i_strb[w*8+:8];
      word_touched[w] = |i_strb[w*8+:8];
    end
  end

  msm_onchip_enc u_enc (
      .i_data(merged_data),
      .o_code(merged_code)
  );

  // an uncorrectable word that the strobes do not fully cover is written back
  // raw instead of re-encoded, so that it stays uncorrectable
  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      o_code[w*72+:72] = i_old_uncorr[w] && !word_full[w] ? i_old_code[w*72+:72]
          : merged_code[w*72+:72];
    end
  end

  assign o_lost = |(i_old_uncorr & word_touched & ~word_full);

endmodule
