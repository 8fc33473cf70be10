module msm_optim_step
  import msm_pkg::*;
#(
    parameter int SIDE_W = 1
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  optim_e              i_optim,
    input  logic   [      31:0] i_q,
    input  logic   [      31:0] i_state,
    input  logic   [      31:0] i_recip,
    input  logic   [      31:0] i_lr,
    input  logic   [      31:0] i_eps,
    input  logic   [SIDE_W-1:0] i_side,
    output logic                o_valid,
    output logic   [SIDE_W-1:0] o_side,
    output logic   [      31:0] o_state,
    output logic   [      31:0] o_rate
);

  localparam int SQRT_STAGES = 14;
  localparam int DIV_STAGES = 15;

  // cycle at which each result leaves its unit
  localparam int PROD_AT = FP_MUL_STAGES;
  localparam int STATE_AT = PROD_AT + FP_ADD_STAGES;
  localparam int ROOT_AT = STATE_AT + SQRT_STAGES;
  localparam int DENOM_AT = ROOT_AT + FP_ADD_STAGES;
  localparam int RATE_AT = DENOM_AT + DIV_STAGES;
  localparam int OUT_AT = RATE_AT + 1;

  // The optimizer, lr and eps are the job's own and hold still while any of
  // its rows is in the step, so they are read where used and not carried.
  logic sgd;

  assign sgd = i_optim == OPT_SGD;

  // row delay lines, entry k delayed by k+1 cycles
  logic [31:0] state_pipe_r[STATE_AT];
  logic [SIDE_W-1:0] side_pipe_r[RATE_AT];
  logic valid_pipe_r[RATE_AT];

  always_ff @(posedge i_clk) begin
    state_pipe_r[0] <= i_state;
    side_pipe_r[0]  <= i_side;
    for (int k = 1; k < STATE_AT; k++) begin
      state_pipe_r[k] <= state_pipe_r[k-1];
    end
    for (int k = 1; k < RATE_AT; k++) begin
      side_pipe_r[k] <= side_pipe_r[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < RATE_AT; k++) begin
        valid_pipe_r[k] <= 1'b0;
      end
    end else begin
      valid_pipe_r[0] <= i_valid;
      for (int k = 1; k < RATE_AT; k++) begin
        valid_pipe_r[k] <= valid_pipe_r[k-1];
      end
    end
  end

  // accumulator: a' = a + q * R[D]
  logic [31:0] product;
  logic [31:0] state_sum;

  msm_fp32_mul u_scale (
      .i_clk (i_clk),
      .i_en  (1'b1),
      .i_a   (i_q),
      .i_b   (i_recip),
      .o_prod(product)
  );

  msm_fp32_add u_accum (
      .i_clk(i_clk),
      .i_en (1'b1),
      .i_a  (state_pipe_r[PROD_AT-1]),
      .i_b  (product),
      .o_sum(state_sum)
  );

  // rate: m = lr / (sqrt(a') + eps)
  logic [31:0] root;
  logic [31:0] denom;
  logic [31:0] rate;

  msm_fp32_sqrt u_root (
      .i_clk (i_clk),
      .i_en  (1'b1),
      .i_a   (state_sum),
      .o_root(root)
  );

  msm_fp32_add u_denom (
      .i_clk(i_clk),
      .i_en (1'b1),
      .i_a  (root),
      .i_b  (i_eps),
      .o_sum(denom)
  );

  msm_fp32_div u_rate (
      .i_clk (i_clk),
      .i_en  (1'b1),
      .i_a   (i_lr),
      .i_b   (denom),
      .o_quot(rate)
  );

  // SGD keeps the state and takes lr as the rate. The state is chosen as
  // soon as a' is known, so only one state word travels on.
  logic [31:0] state_next_pipe_r[OUT_AT-STATE_AT];

  always_ff @(posedge i_clk) begin
    state_next_pipe_r[0] <= sgd ? state_pipe_r[STATE_AT-1] : state_sum;
    for (int k = 1; k < OUT_AT - STATE_AT; k++) begin
      state_next_pipe_r[k] <= state_next_pipe_r[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    o_rate <= sgd ? i_lr : rate;
    o_side <= side_pipe_r[RATE_AT-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= valid_pipe_r[RATE_AT-1];
    end
  end

  assign o_state = state_next_pipe_r[OUT_AT-STATE_AT-1];

`ifndef SYNTHESIS
  if (OUT_AT != OPT_STEP_STAGES) begin : g_stage_count
    $error("OPT_STEP_STAGES is %0d, the units add up to %0d", OPT_STEP_STAGES, OUT_AT);
  end

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_optim, i_state, i_lr}
  ));
  a_adagrad_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_optim == OPT_ADAGRAD |-> !$isunknown(
      {i_q, i_recip, i_eps}
  ));
  // the job's operands hold while a row is in the step
  logic busy;

  always_comb begin
    busy = 1'b0;
    for (int k = 0; k < RATE_AT; k++) begin
      busy = busy || valid_pipe_r[k];
    end
  end

  a_job_operands_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy |-> $stable(
      {i_optim, i_lr, i_eps}
  ));
  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_state, o_rate}
  ));
  a_reset_clears :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid);
`endif

endmodule
