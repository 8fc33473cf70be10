module msm_radix4_digit #(
    parameter int WIDTH = 32
) (
    input  logic [WIDTH-1:0] i_trial,
    input  logic [WIDTH-1:0] i_less_one,
    input  logic [WIDTH-1:0] i_less_two,
    input  logic [WIDTH-1:0] i_three_w,
    input  logic [WIDTH-1:0] i_three_x,
    input  logic [WIDTH-1:0] i_three_y,
    output logic [      1:0] o_digit,
    output logic [WIDTH-1:0] o_rem
);

  // the third trial is a carry-save sum of three terms, added once
  logic [WIDTH-1:0] three_sum;
  logic [WIDTH-1:0] three_carry;
  logic [WIDTH-1:0] less_three;

  assign three_sum = i_three_w ^ i_three_x ^ i_three_y;
  assign three_carry = {
    (i_three_w[WIDTH-2:0] & i_three_x[WIDTH-2:0]) | (i_three_w[WIDTH-2:0] & i_three_y[WIDTH-2:0])
        | (i_three_x[WIDTH-2:0] & i_three_y[WIDTH-2:0]),
    1'b0
  };
  assign less_three = three_sum + three_carry;

  // largest digit whose trial stays non-negative
  always_comb begin
    if (!less_three[WIDTH-1]) begin
      o_digit = 2'd3;
      o_rem   = less_three;
    end else if (!i_less_two[WIDTH-1]) begin
      o_digit = 2'd2;
      o_rem   = i_less_two;
    end else if (!i_less_one[WIDTH-1]) begin
      o_digit = 2'd1;
      o_rem   = i_less_one;
    end else begin
      o_digit = '0;
      o_rem   = i_trial;
    end
  end

endmodule
