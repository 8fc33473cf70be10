module msm_csa_tree #(
    parameter int ROWS  = 3,
    parameter int WIDTH = 8
) (
    input  logic [WIDTH-1:0] i_rows [ROWS],
    output logic [WIDTH-1:0] o_sum,
    output logic [WIDTH-1:0] o_carry
);

  localparam int SLOTS = 3 * ((ROWS + 2) / 3);
  localparam int LEVELS = tree_levels(ROWS);

  function automatic int tree_levels(input int rows);
    int levels;
    levels = 0;
    while (rows > 2) begin
      rows = 2 * (rows / 3) + rows % 3;
      levels++;
    end
    return levels;
  endfunction

  logic [WIDTH-1:0] rows     [SLOTS];
  logic [WIDTH-1:0] next_rows[SLOTS];

  // Slots past the live rows of a level hold zero, so each level compresses
  // every group of three and the live rows stay packed at the bottom.
  always_comb begin
    for (int slot = 0; slot < ROWS; slot++) begin
      rows[slot] = i_rows[slot];
    end
    for (int slot = ROWS; slot < SLOTS; slot++) begin
      rows[slot] = '0;
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int group = 0; group < SLOTS / 3; group++) begin
        logic [WIDTH-1:0] x;
        logic [WIDTH-1:0] y;
        logic [WIDTH-1:0] z;
        x = rows[3*group];
        y = rows[3*group+1];
        z = rows[3*group+2];
        next_rows[2*group] = x ^ y ^ z;
        next_rows[2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end
      for (int slot = 2 * (SLOTS / 3); slot < SLOTS; slot++) begin
        next_rows[slot] = '0;
      end
      rows = next_rows;
    end
  end

  assign o_sum   = rows[0];
  assign o_carry = rows[1];

endmodule
