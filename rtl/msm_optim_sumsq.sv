module msm_optim_sumsq
  import msm_pkg::*;
#(
    parameter int SIDE_W = 1,
    localparam int STAGES = FP_MUL_STAGES + 3 * FP_ADD_STAGES + 1 + $clog2(
        PART_LANES
    ) * FP_ADD_STAGES
) (
    input logic i_clk,
    input logic i_rst_n,

    // gradient beats, lanes past the row already zero; the side word rides on the last beat
    input logic                     i_valid,
    input logic [  PBEAT_IDX_W-1:0] i_beat,
    input logic                     i_last,
    input logic [PART_LANES*32-1:0] i_grad,
    input logic [       SIDE_W-1:0] i_side,

    // sum of squares, STAGES cycles after the last beat
    output logic              o_valid,
    output logic [      31:0] o_sum,
    output logic [SIDE_W-1:0] o_side
);

  localparam int PARTS = 4;
  localparam int PART_W = 2;
  localparam int ACC_AT = FP_MUL_STAGES;
  localparam int WB_AT = ACC_AT + FP_ADD_STAGES;
  localparam int CAP_AT = WB_AT + 1;

  typedef struct packed {
    logic                   valid;
    logic                   last;
    logic [PBEAT_IDX_W-1:0] beat;
  } ctrl_t;

  // beat control beside the multiply and the accumulate
  ctrl_t                   ctrl_r   [CAP_AT];
  logic  [PBEAT_IDX_W-1:0] acc_beat;
  logic                    wb_valid;
  logic  [     PART_W-1:0] wb_part;
  ctrl_t                   cap_ctrl;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < CAP_AT; stage++) begin
        ctrl_r[stage].valid <= 1'b0;
      end
    end else begin
      ctrl_r[0].valid <= i_valid;
      for (int stage = 1; stage < CAP_AT; stage++) begin
        ctrl_r[stage].valid <= ctrl_r[stage-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ctrl_r[0].last <= i_last;
    ctrl_r[0].beat <= i_beat;
    for (int stage = 1; stage < CAP_AT; stage++) begin
      ctrl_r[stage].last <= ctrl_r[stage-1].last;
      ctrl_r[stage].beat <= ctrl_r[stage-1].beat;
    end
  end

  assign acc_beat = ctrl_r[ACC_AT-1].beat;
  assign wb_valid = ctrl_r[WB_AT-1].valid;
  assign wb_part  = ctrl_r[WB_AT-1].beat[PART_W-1:0];
  assign cap_ctrl = ctrl_r[CAP_AT-1];

  // squares, then beat b into partial b mod 4 of its lane; the first four beats
  // of a bag add to +0.0
  logic [PART_LANES*32-1:0] square;
  logic [PART_LANES*32-1:0] acc_sum;
  logic [PART_LANES*32-1:0] part_r    [PARTS];
  logic                     acc_fresh;

  assign acc_fresh = acc_beat < PBEAT_IDX_W'(PARTS);

  for (genvar lane = 0; lane < PART_LANES; lane++) begin : g_lane
    logic [31:0] acc_in;

    msm_fp32_mul u_square (
        .i_clk (i_clk),
        .i_en  (1'b1),
        .i_a   (i_grad[lane*32+:32]),
        .i_b   (i_grad[lane*32+:32]),
        .o_prod(square[lane*32+:32])
    );

    assign acc_in = acc_fresh ? 32'd0 : part_r[acc_beat[PART_W-1:0]][lane*32+:32];

    msm_fp32_add u_acc (
        .i_clk(i_clk),
        .i_en (1'b1),
        .i_a  (acc_in),
        .i_b  (square[lane*32+:32]),
        .o_sum(acc_sum[lane*32+:32])
    );
  end

  always_ff @(posedge i_clk) begin
    if (wb_valid) begin
      part_r[wb_part] <= acc_sum;
    end
  end

  // A bag's partials are read the cycle after its last write back. The next
  // bag's first write back lands a cycle later, so no copy is needed. Partials
  // that the bag never reached read +0.0.
  logic [PART_LANES*32-1:0] part_in[PARTS];

  assign part_in[0] = part_r[0];

  for (genvar part = 1; part < PARTS; part++) begin : g_part
    assign part_in[part] = cap_ctrl.beat >= PBEAT_IDX_W'(part) ? part_r[part] : '0;
  end

  // lane result (p0 + p1) + (p2 + p3)
  logic [PART_LANES*32-1:0] pair_low;
  logic [PART_LANES*32-1:0] pair_high;
  logic [PART_LANES*32-1:0] lane_sum;

  for (genvar lane = 0; lane < PART_LANES; lane++) begin : g_combine
    msm_fp32_add u_low (
        .i_clk(i_clk),
        .i_en (1'b1),
        .i_a  (part_in[0][lane*32+:32]),
        .i_b  (part_in[1][lane*32+:32]),
        .o_sum(pair_low[lane*32+:32])
    );

    msm_fp32_add u_high (
        .i_clk(i_clk),
        .i_en (1'b1),
        .i_a  (part_in[2][lane*32+:32]),
        .i_b  (part_in[3][lane*32+:32]),
        .o_sum(pair_high[lane*32+:32])
    );

    msm_fp32_add u_lane (
        .i_clk(i_clk),
        .i_en (1'b1),
        .i_a  (pair_low[lane*32+:32]),
        .i_b  (pair_high[lane*32+:32]),
        .o_sum(lane_sum[lane*32+:32])
    );
  end

  // balanced tree over the lanes in lane order, node n adds nodes 2n+1 and
  // 2n+2 and the lanes are the leaves
  localparam int NODES = 2 * PART_LANES - 1;

  logic [31:0] tree[NODES];

  for (genvar lane = 0; lane < PART_LANES; lane++) begin : g_leaf
    assign tree[PART_LANES-1+lane] = lane_sum[lane*32+:32];
  end

  for (genvar node = 0; node < PART_LANES - 1; node++) begin : g_tree
    msm_fp32_add u_add (
        .i_clk(i_clk),
        .i_en (1'b1),
        .i_a  (tree[2*node+1]),
        .i_b  (tree[2*node+2]),
        .o_sum(tree[node])
    );
  end

  assign o_sum = tree[0];

  // bag token from the last beat to the sum
  logic              token_valid_r[STAGES];
  logic [SIDE_W-1:0] token_side_r [STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        token_valid_r[stage] <= 1'b0;
      end
    end else begin
      token_valid_r[0] <= i_valid && i_last;
      for (int stage = 1; stage < STAGES; stage++) begin
        token_valid_r[stage] <= token_valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    token_side_r[0] <= i_side;
    for (int stage = 1; stage < STAGES; stage++) begin
      token_side_r[stage] <= token_side_r[stage-1];
    end
  end

  assign o_valid = token_valid_r[STAGES-1];
  assign o_side  = token_side_r[STAGES-1];

`ifndef SYNTHESIS
  // beats of a bag arrive in order, and a bag's last write back is at least a
  // beat ahead of the next bag's
  logic [PBEAT_IDX_W-1:0] expect_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_beat_r <= '0;
    end else if (i_valid) begin
      expect_beat_r <= i_last ? '0 : i_beat + 1'b1;
    end
  end

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_beat == expect_beat_r);
  a_token_at_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    token_valid_r[CAP_AT-1] == (cap_ctrl.valid && cap_ctrl.last));
`endif

endmodule
