module msm_onchip_update
  import msm_pkg::*;
#(
    parameter int NUM_BANKS = 16,
    localparam int WORDS = LINE_W / 64,
    localparam int CODE_LINE_W = WORDS * 72,
    localparam int BANK_W = $clog2(NUM_BANKS),
    localparam int TIER_LINE_W = BANK_W + $clog2(BANK_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_live,

    // optimizer writes
    input  logic    i_tw_valid,
    output logic    o_tw_ready,
    input  twrite_t i_tw,

    // line writes into the maintenance slot
    output logic                   o_req_valid,
    output logic                   o_req_rmw,
    output logic [TIER_LINE_W-1:0] o_req_line,
    output logic [CODE_LINE_W-1:0] o_req_code,
    input  logic                   i_req_grant,

    // merged line of a read-modify-write, granted in the cycle it is offered
    output logic                   o_rmw_valid,
    output logic [TIER_LINE_W-1:0] o_rmw_line,
    output logic [CODE_LINE_W-1:0] o_rmw_code,

    // decoded read of this unit's read-modify-write, in grant order
    input  logic                   i_res_rmw,
    input  logic [TIER_LINE_W-1:0] i_res_line,
    input  logic [CODE_LINE_W-1:0] i_res_code,
    input  logic [     LINE_W-1:0] i_res_data,
    input  logic [      WORDS-1:0] i_res_uncorr,
    output logic                   o_idle
);

  // seven entries cover the read latency and keep the queue in flops
  localparam int RMW_DEPTH = 7;
  localparam int RMW_CNT_W = $clog2(RMW_DEPTH + 3) + 1;
  localparam int TIER_LINES = NUM_BANKS * BANK_WORDS;

  typedef struct packed {
    logic [TIER_LINE_W-1:0] line;
    logic [AXI_STRB_W-1:0] strb;
    logic [LINE_W-1:0] data;
  } line_write_t;

  typedef struct packed {
    logic [AXI_STRB_W-1:0] strb;
    logic [LINE_W-1:0] data;
  } rmw_entry_t;

  // input staging
  logic                          skid_ready;
  logic                          skid_valid;
  line_write_t                   skid_in;
  line_write_t                   skid_out;
  logic                          take;
  logic                          take_full;
  logic        [CODE_LINE_W-1:0] take_code;
  logic                          req_valid_r;
  logic                          req_rmw_r;
  logic        [TIER_LINE_W-1:0] req_line_r;
  logic        [CODE_LINE_W-1:0] req_code_r;

  // read-modify-write
  logic                          rmw_push;
  logic                          rmw_push_ready;
  logic                          rmw_pop_valid;
  rmw_entry_t                    rmw_head;
  logic        [  RMW_CNT_W-1:0] rmw_count;
  logic        [CODE_LINE_W-1:0] merged_code;
  logic                          rmw_lost;
  logic                          rmw_valid_r;
  logic        [TIER_LINE_W-1:0] rmw_line_r;
  logic        [CODE_LINE_W-1:0] rmw_code_r;

  // input staging; ready comes from a flop
  assign skid_in.line = i_tw.line[TIER_LINE_W-1:0];
  assign skid_in.strb = i_tw.strb;
  assign skid_in.data = i_tw.data;
  assign o_tw_ready   = i_live && skid_ready;

  msm_skid #(
      .WIDTH($bits(line_write_t))
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_tw_valid && i_live),
      .o_ready(skid_ready),
      .i_data (skid_in),
      .o_valid(skid_valid),
      .i_ready(take),
      .o_data (skid_out)
  );

  // request register; a whole-line strobe is written with fresh check bits,
  // any other pattern reads the line first
  assign take_full = &skid_out.strb;
  assign take      = skid_valid && (!req_valid_r || i_req_grant) && rmw_push_ready;
  assign rmw_push  = take && !take_full;

  msm_onchip_enc u_enc (
      .i_data(skid_out.data),
      .o_code(take_code)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (take) begin
      req_valid_r <= 1'b1;
    end else if (i_req_grant) begin
      req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      req_rmw_r  <= !take_full;
      req_line_r <= skid_out.line;
      req_code_r <= take_code;
    end
  end

  assign o_req_valid = req_valid_r;
  assign o_req_rmw   = req_rmw_r;
  assign o_req_line  = req_line_r;
  assign o_req_code  = req_code_r;

  // pending read-modify-writes, in grant order
  msm_fifo #(
      .WIDTH($bits(rmw_entry_t)),
      .DEPTH(RMW_DEPTH)
  ) u_rmw_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(rmw_push),
      .o_push_ready(rmw_push_ready),
      .i_push_data ({skid_out.strb, skid_out.data}),
      .o_pop_valid (rmw_pop_valid),
      .i_pop_ready (i_res_rmw),
      .o_pop_data  (rmw_head),
      .o_count     (rmw_count)
  );

  // merge
  msm_onchip_merge u_merge (
      .i_strb      (rmw_head.strb),
      .i_data      (rmw_head.data),
      .i_old_code  (i_res_code),
      .i_old_data  (i_res_data),
      .i_old_uncorr(i_res_uncorr),
      .o_code      (merged_code),
      .o_lost      (rmw_lost)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rmw_valid_r <= 1'b0;
    end else begin
      rmw_valid_r <= i_res_rmw;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_res_rmw) begin
      rmw_line_r <= i_res_line;
      rmw_code_r <= merged_code;
    end
  end

  assign o_rmw_valid = rmw_valid_r;
  assign o_rmw_line  = rmw_line_r;
  assign o_rmw_code  = rmw_code_r;

  assign o_idle      = !skid_valid && !req_valid_r && rmw_count == '0 && !rmw_valid_r;

`ifndef SYNTHESIS
  a_tw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tw_valid && !o_tw_ready |=> i_tw_valid && $stable(
      i_tw
  ));
  a_tw_in_tier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tw_valid |-> i_tw.line < LINE_ADDR_W'(TIER_LINES));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_grant |-> req_valid_r);
  a_rmw_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_rmw |-> rmw_pop_valid);
  a_rmw_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid_r && req_rmw_r && i_req_grant |-> rmw_count != '0);
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n || !i_live |-> !o_tw_ready);

  // the optimizer only writes lines it read clean, so a word lost to a new
  // uncorrectable error is worth a cover point, not a response
  c_rmw_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_res_rmw && rmw_lost);
`endif

endmodule
