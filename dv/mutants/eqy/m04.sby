# the planted compare reads bit SEQ_W-2 of the distance from the head bag's close target to the
# off-chip pop count. With at most eight bags in the result queue and at most MAX_BAG_LEN rows
# a bag, the specification's limit, the distance stays within -TIER_DEPTH to 8,206, where bits
# SEQ_W-1 and SEQ_W-2 agree, so the planted close decision equals the design's in every reachable
# state and the unit's ports cannot tell the two apart.
# eqy drops assumptions and cannot carry the distance invariant across its cut points, so this
# proof reads the planted copy, assumes only the front end's bag framing and length limit, and
# proves the agreement by induction over the invariant below.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang msm_pkg.sv msm_fifo.sv msm_fe_dispatch.sv msm_fe_dispatch_m04.sv --top msm_fe_dispatch_m04
prep -top msm_fe_dispatch_m04

[files]
gate/rtl/msm_pkg.sv
gate/rtl/common/msm_fifo.sv
gate/rtl/msm_fe_dispatch.sv

[file msm_fe_dispatch_m04.sv]
module msm_fe_dispatch_m04
  import msm_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_info_valid,
    input close_t                i_info,
    input logic                  i_loc_valid,
    input logic                  i_loc_first,
    input logic                  i_loc_last,
    input logic                  i_loc_new_sample,
    input logic                  i_loc_new_job,
    input logic     [       1:0] i_loc_use,
    input tier_e    [       1:0] i_loc_tier,
    input row_t     [       1:0] i_loc_row,
    input err_t                  i_loc_err,
    input logic                  i_off_ready,
    input logic                  i_on_ready,
    input logic                  i_close_ready
);

  localparam int SEQ_W = 16;
  localparam int RESULT_DEPTH = 8;
  localparam int PTR_W = $clog2(RESULT_DEPTH);
  // a flush in the cycle of the next bag's first entry can count one of its rows in the old target
  localparam int GAP_MAX = MAX_BAG_LEN + 2;

  tier_e tier_unpacked[2];
  row_t  row_unpacked [2];
  logic  info_ready;
  logic  loc_ready;
  logic  off_valid;
  row_t  off_row;
  logic  on_valid;
  row_t  on_row;
  logic  close_valid;
  close_t close;
  logic  idle;

  assign tier_unpacked[0] = i_loc_tier[0];
  assign tier_unpacked[1] = i_loc_tier[1];
  assign row_unpacked[0]  = i_loc_row[0];
  assign row_unpacked[1]  = i_loc_row[1];

  msm_fe_dispatch u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_info_valid    (i_info_valid),
      .o_info_ready    (info_ready),
      .i_info          (i_info),
      .i_loc_valid     (i_loc_valid),
      .o_loc_ready     (loc_ready),
      .i_loc_first     (i_loc_first),
      .i_loc_last      (i_loc_last),
      .i_loc_new_sample(i_loc_new_sample),
      .i_loc_new_job   (i_loc_new_job),
      .i_loc_use       (i_loc_use),
      .i_loc_tier      (tier_unpacked),
      .i_loc_row       (row_unpacked),
      .i_loc_err       (i_loc_err),
      .o_off_valid     (off_valid),
      .i_off_ready     (i_off_ready),
      .o_off_row       (off_row),
      .o_on_valid      (on_valid),
      .i_on_ready      (i_on_ready),
      .o_on_row        (on_row),
      .o_close_valid   (close_valid),
      .i_close_ready   (i_close_ready),
      .o_close         (close),
      .o_idle          (idle)
  );

  // reset in the first cycle only
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  e_reset :
  assume property (@(posedge i_clk) i_rst_n == !first_r);

  // front end row stream: bags follow each other, at most MAX_BAG_LEN rows each
  logic                 take;
  logic [          1:0] entry_rows;
  logic [BAG_LEN_W-1:0] bag_base;
  logic [BAG_LEN_W-1:0] bag_rows_r;
  logic                 after_last_r;

  assign take       = i_loc_valid && loc_ready;
  assign entry_rows = 2'(i_loc_use[0]) + 2'(i_loc_use[1]);
  assign bag_base   = i_loc_first ? '0 : bag_rows_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bag_rows_r   <= '0;
      after_last_r <= 1'b1;
    end else if (take) begin
      bag_rows_r   <= bag_base + BAG_LEN_W'(entry_rows);
      after_last_r <= i_loc_last;
    end
  end

  e_first :
  assume property (@(posedge i_clk) !i_loc_valid || i_loc_first == after_last_r);
  e_bag_len :
  assume property (@(posedge i_clk)
    !i_loc_valid || bag_base + BAG_LEN_W'(entry_rows) <= BAG_LEN_W'(MAX_BAG_LEN));

  // off-chip tier counters and the result queue behind the close compare
  logic [    SEQ_W-1:0] push_seq;
  logic [    SEQ_W-1:0] pop_seq;
  logic [          3:0] tier_count;
  logic [    PTR_W-1:0] result_rd;
  logic [    PTR_W-1:0] result_wr;
  logic [$clog2(RESULT_DEPTH+3):0] result_count;
  logic [    SEQ_W-1:0] target     [RESULT_DEPTH];
  logic [    SEQ_W-1:0] open_pushes;
  logic [BAG_LEN_W-1:0] open_rows;
  logic [  BAG_LEN_W:0] tier_rows;

  assign push_seq     = u_dut.push_seq_r[TIER_OFF];
  assign pop_seq      = u_dut.pop_seq_r[TIER_OFF];
  assign tier_count   = 4'(u_dut.count_r[TIER_OFF]);
  assign result_rd    = u_dut.u_result_queue.g_flops.rd_ptr_r;
  assign result_wr    = u_dut.u_result_queue.g_flops.wr_ptr_r;
  assign result_count = u_dut.u_result_queue.g_flops.count_r;
  assign open_rows    = u_dut.rows_r[TIER_OFF];
  assign tier_rows    = (BAG_LEN_W + 1)'(u_dut.rows_r[TIER_OFF])
                      + (BAG_LEN_W + 1)'(u_dut.rows_r[TIER_ON]);

  // queued bags in queue order; target_off is the last field of the result record
  always_comb begin
    for (int j = 0; j < RESULT_DEPTH; j++) begin
      target[j] = u_dut.u_result_queue.g_flops.mem_r[PTR_W'(result_rd + PTR_W'(j))][SEQ_W-1:0];
    end
    open_pushes = push_seq - target[PTR_W'(result_count - 1'b1)];
  end

  // the planted compare agrees with the design's
  f_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !u_dut.result_valid || u_dut.off_reached == !u_dut.seq_off_diff[SEQ_W-1]);

  // distance invariant
  f_tier_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tier_count <= 4'd8 && push_seq - pop_seq == SEQ_W'(tier_count));
  f_result_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    result_count <= $bits(result_count)'(RESULT_DEPTH)
        && result_wr == PTR_W'(result_rd + PTR_W'(result_count)));
  f_result_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_dut.result_valid == (result_count != '0));
  f_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    result_count == '0 || open_pushes <= SEQ_W'(open_rows));
  f_bag_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tier_rows <= (BAG_LEN_W + 1)'(bag_rows_r) && bag_rows_r <= BAG_LEN_W'(MAX_BAG_LEN));
  f_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !u_dut.flush_pending_r || after_last_r);
  f_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !after_last_r || u_dut.flush_pending_r || tier_rows == '0);

  for (genvar j = 0; j + 1 < RESULT_DEPTH; j++) begin : g_gap
    f_gap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $bits(result_count)'(j + 1) >= result_count || target[j+1] - target[j] <= SEQ_W'(GAP_MAX));
  end

endmodule
