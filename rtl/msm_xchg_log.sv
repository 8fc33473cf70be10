module msm_xchg_log
  import msm_pkg::*;
  import msm_xchg_pkg::*;
#(
    parameter int INPUTS = 4,
    parameter int DEPTH  = 8
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic  [INPUTS-1:0] i_log_valid,
    input  xlog_t              i_log       [INPUTS],
    input  logic  [       1:0] i_drops_recv,
    input  logic               i_drop_head,
    input  logic  [       1:0] i_fails,
    output logic               o_log_valid,
    output xlog_t              o_log,
    output logic               o_drop,
    output logic               o_fail
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int RANK_W = $clog2(INPUTS + 1);
  localparam int PEND_W = 8;

  // Logs from both sides merge into a short queue that drains one a cycle.
  // Entries that find the queue full are lost; the counters still see them.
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

  // drops and failures from several places in one cycle leave one a cycle
  logic [PEND_W-1:0] drop_pend_r;
  logic [PEND_W-1:0] fail_pend_r;
  logic [PEND_W-1:0] drop_sum;
  logic [PEND_W-1:0] fail_sum;

  assign drop_sum = drop_pend_r + PEND_W'(i_drops_recv) + PEND_W'(i_drop_head);
  assign fail_sum = fail_pend_r + PEND_W'(i_fails);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_pend_r <= '0;
      fail_pend_r <= '0;
    end else begin
      drop_pend_r <= drop_sum - PEND_W'(drop_pend_r != '0);
      fail_pend_r <= fail_sum - PEND_W'(fail_pend_r != '0);
    end
  end

  assign o_drop = drop_pend_r != '0 && i_rst_n;
  assign o_fail = fail_pend_r != '0 && i_rst_n;

`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));
  a_count_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_ptr_r == rd_ptr_r + PTR_W'(count_r));
  a_drop_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drop_pend_r < PEND_W'(DEPTH) && fail_pend_r < PEND_W'(DEPTH));

  c_log_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_log_valid != '0 && accept != i_log_valid);
`endif

endmodule
