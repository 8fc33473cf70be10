module msm_xchg_log
  import msm_pkg::*;
  import msm_xchg_pkg::*;
#(
    parameter int INPUTS = 4,
    parameter int DEPTH  = 8
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic  [    INPUTS-1:0] i_log_valid,
    input  xlog_t                  i_log       [INPUTS],
    input  logic  [XEVT_CNT_W-1:0] i_drops_recv,
    input  logic                   i_drop_head,
    input  logic  [XEVT_CNT_W-1:0] i_fails,
    output logic                   o_log_valid,
    output xlog_t                  o_log,
    output logic  [XEVT_CNT_W-1:0] o_drops,
    output logic  [XEVT_CNT_W-1:0] o_fails
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int RANK_W = $clog2(INPUTS + 1);

  // entries merge into a short queue that drains one a cycle, which only
  // faulty peers can fill, and an entry that finds it full is lost
  xlog_t              mem_r    [ DEPTH];
  logic  [ PTR_W-1:0] rd_ptr_r;
  logic  [ PTR_W-1:0] wr_ptr_r;
  logic  [ CNT_W-1:0] count_r;
  logic               pop;
  logic  [ CNT_W-1:0] room;
  logic  [RANK_W-1:0] rank     [INPUTS];
  logic  [INPUTS-1:0] accept;
  logic  [ CNT_W-1:0] accepted;

  assign pop  = count_r != '0;
  assign room = CNT_W'(DEPTH) - count_r + CNT_W'(pop);

  always_comb begin
    accepted = '0;
    for (int k = 0; k < INPUTS; k++) begin
      rank[k]   = RANK_W'(accepted);
      accept[k] = i_log_valid[k] && CNT_W'(rank[k]) < room;
      accepted  = accepted + CNT_W'(accept[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      rd_ptr_r <= rd_ptr_r + PTR_W'(pop);
      wr_ptr_r <= wr_ptr_r + PTR_W'(accepted);
      count_r  <= count_r - CNT_W'(pop) + accepted;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < INPUTS; k++) begin
      if (accept[k]) begin
        mem_r[wr_ptr_r+PTR_W'(rank[k])] <= i_log[k];
      end
    end
  end

  assign o_log_valid = pop && i_rst_n;
  assign o_log       = mem_r[rd_ptr_r];

  // event counts
  logic [XEVT_CNT_W-1:0] drops_r;
  logic [XEVT_CNT_W-1:0] fails_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drops_r <= '0;
      fails_r <= '0;
    end else begin
      drops_r <= i_drops_recv + XEVT_CNT_W'(i_drop_head);
      fails_r <= i_fails;
    end
  end

  assign o_drops = drops_r;
  assign o_fails = fails_r;

`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));
  a_count_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_ptr_r == rd_ptr_r + PTR_W'(count_r));
  a_drops_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(i_drops_recv) + 32'(i_drop_head) < 2 ** XEVT_CNT_W);

  c_log_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) accept != i_log_valid);
`endif

endmodule
