module msm_landing_span
  import msm_pkg::*;
#(
    parameter int LINES = 1024,
    parameter int BANKS = 8,
    parameter int RING_W = $clog2(LINES),
    parameter int BANK_SEL_W = $clog2(BANKS),
    parameter int WORD_W = RING_W - BANK_SEL_W
) (
    input  logic [     RING_W-1:0]             i_base,
    input  logic [ROW_LINES_W-1:0]             i_lines,
    output logic [      BANKS-1:0][WORD_W-1:0] o_word0,
    output logic [      BANKS-1:0][WORD_W-1:0] o_word1,
    output logic [      BANKS-1:0]             o_use0,
    output logic [      BANKS-1:0]             o_use1
);

  // a row of up to 16 lines touches at most two words of each bank
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [BANK_SEL_W-1:0] offset;
    logic [  BANK_SEL_W:0] sum;

    // the first line of the row in this bank, one word on when the bank lies behind the base
    assign offset = BANK_SEL_W'(bank) - i_base[BANK_SEL_W-1:0];
    assign sum = {1'b0, i_base[BANK_SEL_W-1:0]} + {1'b0, offset};
    assign o_word0[bank] = i_base[RING_W-1:BANK_SEL_W] + WORD_W'(sum[BANK_SEL_W]);
    assign o_word1[bank] = o_word0[bank] + 1'b1;
    assign o_use0[bank] = ROW_LINES_W'(offset) < i_lines;
    assign o_use1[bank] = ROW_LINES_W'(offset) + ROW_LINES_W'(BANKS) < i_lines;
  end

endmodule
