module msm_secded_enc #(
    localparam int DATA_W  = 64,
    localparam int CHECK_W = 8
) (
    input  logic [ DATA_W-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  // hsiao code: the 56 weight-three columns in ascending order, then the
  // first eight weight-five columns; msm_secded_dec builds the same matrix
  function automatic logic [CHECK_W-1:0][DATA_W-1:0] h_rows();
    logic [CHECK_W-1:0][DATA_W-1:0] rows;
    int col;
    rows = '0;
    col  = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < 2 ** CHECK_W; value++) begin
        if ($countones(value) == weight && col < DATA_W) begin
          for (int r = 0; r < CHECK_W; r++) begin
            rows[r][col] = value[r];
          end
          col++;
        end
      end
    end
    return rows;
  endfunction

  localparam logic [CHECK_W-1:0][DATA_W-1:0] H_ROWS = h_rows();

  always_comb begin
    for (int r = 0; r < CHECK_W; r++) begin
      o_check[r] = ^(i_data & H_ROWS[r]);
    end
  end

endmodule
