module msm_secded_enc
  import msm_pkg::*;
#(
    localparam int DATA_W  = SECDED_DATA_W,
    localparam int CHECK_W = SECDED_CHECK_W
) (
    input  logic [ DATA_W-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  always_comb begin
    for (int r = 0; r < CHECK_W; r++) begin
      logic [DATA_W-1:0] row;
      for (int c = 0; c < DATA_W; c++) begin
        row[c] = SECDED_COLUMNS[c][r];
      end
      o_check[r] = ^(i_data & row);
    end
  end

endmodule
