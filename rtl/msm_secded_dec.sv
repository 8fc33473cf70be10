module msm_secded_dec
  import msm_pkg::*;
#(
    localparam int DATA_W  = SECDED_DATA_W,
    localparam int CHECK_W = SECDED_CHECK_W,
    localparam int CODE_W  = DATA_W + CHECK_W
) (
    input  logic              i_clk,
    input  logic [CODE_W-1:0] i_code,
    output logic [CODE_W-1:0] o_code,
    output logic              o_corr,
    output logic              o_uncorr
);

  logic [CHECK_W-1:0] recomputed;
  logic [ CODE_W-1:0] code_r;
  logic [CHECK_W-1:0] syndrome_r;
  logic [ CODE_W-1:0] flip;
  logic               matched;

  // syndrome stage
  msm_secded_enc u_enc (
      .i_data (i_code[DATA_W-1:0]),
      .o_check(recomputed)
  );

  always_ff @(posedge i_clk) begin
    code_r     <= i_code;
    syndrome_r <= recomputed ^ i_code[CODE_W-1:DATA_W];
  end

  // correct stage
  always_comb begin
    for (int c = 0; c < DATA_W; c++) begin
      flip[c] = syndrome_r == SECDED_COLUMNS[c];
    end
    for (int r = 0; r < CHECK_W; r++) begin
      flip[DATA_W+r] = syndrome_r == CHECK_W'(1 << r);
    end
  end

  // every column has odd weight, so a match also means an odd syndrome
  assign matched = |flip;

  always_ff @(posedge i_clk) begin
    o_code   <= code_r ^ flip;
    o_corr   <= matched;
    o_uncorr <= syndrome_r != '0 && !matched;
  end

`ifndef SYNTHESIS
  a_one_flip :
  assert property (@(posedge i_clk) $onehot0(flip));
`endif

endmodule
