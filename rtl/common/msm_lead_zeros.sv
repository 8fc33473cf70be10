module msm_lead_zeros #(
    parameter  int WIDTH   = 24,
    localparam int COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [  WIDTH-1:0] i_value,
    output logic [COUNT_W-1:0] o_count
);

  // an all-zero value counts WIDTH
  always_comb begin
    logic found;
    o_count = COUNT_W'(WIDTH);
    found   = 1'b0;
    for (int bit_index = WIDTH - 1; bit_index >= 0; bit_index--) begin
      if (!found && i_value[bit_index]) begin
        o_count = COUNT_W'(WIDTH - 1 - bit_index);
        found   = 1'b1;
      end
    end
  end

endmodule
