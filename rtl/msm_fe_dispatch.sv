module msm_fe_dispatch
  import msm_pkg::*;
#(
    parameter int TIER_DEPTH   = 8,
    parameter int INFO_DEPTH   = 16,
    parameter int RESULT_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // bag records in bag order
    input  logic   i_info_valid,
    output logic   o_info_ready,
    input  close_t i_info,

    // located rows
    input  logic    i_loc_valid,
    output logic    o_loc_ready,
    input  logic    i_loc_first,
    input  logic    i_loc_last,
    input  logic    i_loc_new_sample,
    input  logic    i_loc_new_job,
    input  logic [1:0] i_loc_use,
    input  tier_e   i_loc_tier [2],
    input  row_t    i_loc_row  [2],
    input  err_t    i_loc_err,

    // rows per tier
    output logic o_off_valid,
    input  logic i_off_ready,
    output row_t o_off_row,
    output logic o_on_valid,
    input  logic i_on_ready,
    output row_t o_on_row,

    // close records
    output logic   o_close_valid,
    input  logic   i_close_ready,
    output close_t o_close,

    output logic o_idle
);

  localparam int NUM_TIERS = 2;
  localparam int SEQ_W = 16;
  localparam int PTR_W = $clog2(TIER_DEPTH);
  localparam int CNT_W = $clog2(TIER_DEPTH) + 1;

  typedef struct packed {
    logic [BAG_LEN_W-1:0] rows_on;
    logic [BAG_LEN_W-1:0] rows_off;
    err_t                 err;
    logic [SEQ_W-1:0]     target_on;
    logic [SEQ_W-1:0]     target_off;
  } result_t;

  // row tagging
  logic                               held_valid_r      [NUM_TIERS];
  row_t                               held_row_r        [NUM_TIERS];
  logic    [           BAG_LEN_W-1:0] rows_r            [NUM_TIERS];
  err_t                               bag_err_r;
  logic                               sample_open_r     [NUM_TIERS];
  logic                               job_open_r        [NUM_TIERS];
  logic                               flush_pending_r;

  // tier queues, two pushes and one pop a cycle
  row_t                               queue_r           [NUM_TIERS] [TIER_DEPTH];
  logic    [               PTR_W-1:0] wr_ptr_r          [NUM_TIERS];
  logic    [               PTR_W-1:0] rd_ptr_r          [NUM_TIERS];
  logic    [               CNT_W-1:0] count_r           [NUM_TIERS];
  logic    [               SEQ_W-1:0] push_seq_r        [NUM_TIERS];
  logic    [               SEQ_W-1:0] pop_seq_r         [NUM_TIERS];

  logic                               result_push_ready;
  logic                               result_valid;
  result_t                            result_head;
  result_t                            result_push;
  // queue fill levels are not needed, the ready outputs are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [$clog2(RESULT_DEPTH+3):0] result_count;
  logic                               info_valid;
  close_t                             info_head;
  logic    [  $clog2(INFO_DEPTH+3):0] info_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                               room;
  logic                               do_flush;
  logic                               take;
  logic                               tier_valid        [NUM_TIERS];
  logic                               tier_pop          [NUM_TIERS];
  logic    [                     1:0] push_n            [NUM_TIERS];
  logic    [               CNT_W-1:0] count_push        [NUM_TIERS];
  row_t                               push_row          [NUM_TIERS] [         2];
  logic                               held_valid_nxt    [NUM_TIERS];
  row_t                               held_row_nxt      [NUM_TIERS];
  logic    [           BAG_LEN_W-1:0] rows_nxt          [NUM_TIERS];
  logic                               sample_open_nxt   [NUM_TIERS];
  logic                               job_open_nxt      [NUM_TIERS];
  logic                               close_ok;
  logic                               on_reached;
  logic                               off_reached;
  logic    [               SEQ_W-1:0] seq_on_diff;
  logic    [               SEQ_W-1:0] seq_off_diff;

  // an entry goes in only when both queues can take two rows
  assign room        = count_r[0] <= CNT_W'(TIER_DEPTH - 2) && count_r[1] <= CNT_W'(TIER_DEPTH - 2);
  assign do_flush    = flush_pending_r && result_push_ready && room;
  assign take        = i_loc_valid && room && (!flush_pending_r || do_flush);
  assign o_loc_ready = take;

  // flush of the finished bag, then the rows of the entry, in index order;
  // each tier keeps its newest row back until the next row or the bag end.
  // a sample or job opened by a bag stays open on a tier until that tier's next row,
  // because a tier may carry no row of the sample's first bags.
  always_comb begin
    for (int x = 0; x < NUM_TIERS; x++) begin
      held_valid_nxt[x]  = held_valid_r[x];
      held_row_nxt[x]    = held_row_r[x];
      rows_nxt[x]        = rows_r[x];
      sample_open_nxt[x] = sample_open_r[x];
      job_open_nxt[x]    = job_open_r[x];
      push_n[x]          = '0;
      push_row[x][0]     = held_row_r[x];
      push_row[x][1]     = held_row_r[x];

      if (do_flush) begin
        if (held_valid_r[x]) begin
          push_row[x][0]           = held_row_r[x];
          push_row[x][0].meta.last = 1'b1;
          push_n[x]                = 2'd1;
        end
        held_valid_nxt[x] = 1'b0;
        rows_nxt[x]       = '0;
      end

      if (take && i_loc_first) begin
        sample_open_nxt[x] = sample_open_nxt[x] || i_loc_new_sample;
        job_open_nxt[x]    = job_open_nxt[x] || i_loc_new_job;
      end

      if (take) begin
        for (int k = 0; k < 2; k++) begin
          if (i_loc_use[k] && i_loc_tier[k] == tier_e'(x)) begin
            if (held_valid_nxt[x]) begin
              push_row[x][push_n[x][0]] = held_row_nxt[x];
              push_n[x]                 = push_n[x] + 1'b1;
            end
            held_valid_nxt[x]                 = 1'b1;
            held_row_nxt[x]                   = i_loc_row[k];
            held_row_nxt[x].meta.ord          = ORD_W'(rows_nxt[x]);
            held_row_nxt[x].meta.last         = 1'b0;
            held_row_nxt[x].meta.sample_start = sample_open_nxt[x];
            held_row_nxt[x].meta.job_start    = job_open_nxt[x];
            rows_nxt[x]                       = rows_nxt[x] + 1'b1;
            sample_open_nxt[x]                = 1'b0;
            job_open_nxt[x]                   = 1'b0;
          end
        end
      end
    end
  end

  // bag result at the flush
  always_comb begin
    result_push            = '0;
    result_push.rows_off   = rows_r[TIER_OFF];
    result_push.rows_on    = rows_r[TIER_ON];
    result_push.err        = bag_err_r;
    result_push.target_off = push_seq_r[TIER_OFF] + SEQ_W'(push_n[TIER_OFF]);
    result_push.target_on  = push_seq_r[TIER_ON] + SEQ_W'(push_n[TIER_ON]);
  end

  msm_fifo #(
      .WIDTH($bits(result_t)),
      .DEPTH(RESULT_DEPTH)
  ) u_result_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(do_flush),
      .o_push_ready(result_push_ready),
      .i_push_data (result_push),
      .o_pop_valid (result_valid),
      .i_pop_ready (o_close_valid && i_close_ready),
      .o_pop_data  (result_head),
      .o_count     (result_count)
  );

  msm_fifo #(
      .WIDTH($bits(close_t)),
      .DEPTH(INFO_DEPTH)
  ) u_info_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_info_valid),
      .o_push_ready(o_info_ready),
      .i_push_data (i_info),
      .o_pop_valid (info_valid),
      .i_pop_ready (o_close_valid && i_close_ready),
      .o_pop_data  (info_head),
      .o_count     (info_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_pending_r <= 1'b0;
      bag_err_r       <= '0;
      for (int x = 0; x < NUM_TIERS; x++) begin
        held_valid_r[x]  <= 1'b0;
        rows_r[x]        <= '0;
        sample_open_r[x] <= 1'b0;
        job_open_r[x]    <= 1'b0;
      end
    end else begin
      if (take) begin
        flush_pending_r <= i_loc_last;
      end else if (do_flush) begin
        flush_pending_r <= 1'b0;
      end
      if (take) begin
        bag_err_r <= (do_flush ? '0 : bag_err_r) | i_loc_err;
      end else if (do_flush) begin
        bag_err_r <= '0;
      end
      for (int x = 0; x < NUM_TIERS; x++) begin
        held_valid_r[x]  <= held_valid_nxt[x];
        rows_r[x]        <= rows_nxt[x];
        sample_open_r[x] <= sample_open_nxt[x];
        job_open_r[x]    <= job_open_nxt[x];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int x = 0; x < NUM_TIERS; x++) begin
      held_row_r[x] <= held_row_nxt[x];
    end
  end

  // tier queues
  for (genvar x = 0; x < NUM_TIERS; x++) begin : g_tier
    assign tier_valid[x] = count_r[x] != '0;
    assign tier_pop[x]   = tier_valid[x] && (x == int'(TIER_ON) ? i_on_ready : i_off_ready);
    assign count_push[x] = count_r[x] + CNT_W'(push_n[x]);

    // the ready comes late from the tier, so it only selects between sums
    // formed without it
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r[x]   <= '0;
        rd_ptr_r[x]   <= '0;
        count_r[x]    <= '0;
        push_seq_r[x] <= '0;
        pop_seq_r[x]  <= '0;
      end else begin
        wr_ptr_r[x]   <= wr_ptr_r[x] + PTR_W'(push_n[x]);
        count_r[x]    <= tier_pop[x] ? count_push[x] - 1'b1 : count_push[x];
        push_seq_r[x] <= push_seq_r[x] + SEQ_W'(push_n[x]);
        if (tier_pop[x]) begin
          rd_ptr_r[x]  <= rd_ptr_r[x] + 1'b1;
          pop_seq_r[x] <= pop_seq_r[x] + 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (push_n[x] != '0) begin
        queue_r[x][wr_ptr_r[x]] <= push_row[x][0];
      end
      if (push_n[x] == 2'd2) begin
        queue_r[x][wr_ptr_r[x]+1'b1] <= push_row[x][1];
      end
    end

`ifndef SYNTHESIS
    a_queue_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[x] <= CNT_W'(TIER_DEPTH));
    a_push_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) push_n[x] <= 2'd2);
`endif
  end

  assign o_off_valid  = tier_valid[TIER_OFF];
  assign o_off_row    = queue_r[TIER_OFF][rd_ptr_r[TIER_OFF]];
  assign o_on_valid   = tier_valid[TIER_ON];
  assign o_on_row     = queue_r[TIER_ON][rd_ptr_r[TIER_ON]];

  // a bag closes once its last row has left both queues
  assign seq_on_diff  = pop_seq_r[TIER_ON] - result_head.target_on;
  assign seq_off_diff = pop_seq_r[TIER_OFF] - result_head.target_off;
  assign on_reached   = !seq_on_diff[SEQ_W-1];
  assign off_reached  = !seq_off_diff[SEQ_W-1];
  assign close_ok     = result_valid && info_valid && on_reached && off_reached;

  always_comb begin
    o_close          = info_head;
    o_close.rows_on  = ROW_CNT_W'(result_head.rows_on);
    o_close.rows_off = ROW_CNT_W'(result_head.rows_off);
    o_close.err      = info_head.err | result_head.err;
  end
  assign o_close_valid = close_ok;

  assign o_idle = !flush_pending_r && !held_valid_r[0] && !held_valid_r[1] &&
      count_r[0] == '0 && count_r[1] == '0 && !result_valid && !info_valid;

`ifndef SYNTHESIS
  logic [ORD_W-1:0] off_ord_r;
  logic [ORD_W-1:0] on_ord_r;
  logic             off_open_r;
  logic             on_open_r;

  // ordinals count up by one per tier within a bag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      off_open_r <= 1'b0;
      on_open_r  <= 1'b0;
    end else begin
      if (o_off_valid && i_off_ready) begin
        off_open_r <= !o_off_row.meta.last;
        off_ord_r  <= o_off_row.meta.ord + 1'b1;
      end
      if (o_on_valid && i_on_ready) begin
        on_open_r <= !o_on_row.meta.last;
        on_ord_r  <= o_on_row.meta.ord + 1'b1;
      end
    end
  end

  a_off_ord :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_off_valid |-> o_off_row.meta.ord == (off_open_r ? off_ord_r : '0));
  a_on_ord :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_on_valid |-> o_on_row.meta.ord == (on_open_r ? on_ord_r : '0));
  a_close_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_close_valid |-> o_close.rows_on + o_close.rows_off <= ROW_CNT_W'(o_close.len));
  a_close_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_close_valid && !i_close_ready |=> o_close_valid && $stable(
      o_close
  ));
  a_off_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_off_valid && !i_off_ready |=> o_off_valid && $stable(
      o_off_row
  ));
  a_on_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_on_valid && !i_on_ready |=> o_on_valid && $stable(
      o_on_row
  ));
  a_loc_job_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_loc_valid && i_loc_first && i_loc_new_job |-> i_loc_new_sample);
  a_off_job_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_off_valid && o_off_row.meta.job_start |-> o_off_row.meta.sample_start);
  a_on_job_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_on_valid && o_on_row.meta.job_start |-> o_on_row.meta.sample_start);
  a_result_info :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_valid |-> info_valid);
  a_flush_before_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && !i_loc_first |-> !flush_pending_r);
  a_first_follows_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && i_loc_first |-> (!held_valid_r[0] && !held_valid_r[1]) || do_flush);

  // rows per tier in the close record equal the rows dispatched for the bag
  logic [BAG_LEN_W-1:0] sent_off_r[BAG_SLOTS];
  logic [BAG_LEN_W-1:0] sent_on_r [BAG_SLOTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < BAG_SLOTS; b++) begin
        sent_off_r[b] <= '0;
        sent_on_r[b]  <= '0;
      end
    end else begin
      if (o_off_valid && i_off_ready) begin
        sent_off_r[o_off_row.meta.bag] <= sent_off_r[o_off_row.meta.bag] + 1'b1;
      end
      if (o_on_valid && i_on_ready) begin
        sent_on_r[o_on_row.meta.bag] <= sent_on_r[o_on_row.meta.bag] + 1'b1;
      end
      if (o_close_valid && i_close_ready) begin
        sent_off_r[o_close.bag] <= '0;
        sent_on_r[o_close.bag]  <= '0;
      end
    end
  end

  a_close_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_close_valid |-> ROW_CNT_W'(sent_off_r[o_close.bag]) == o_close.rows_off &&
        ROW_CNT_W'(sent_on_r[o_close.bag]) == o_close.rows_on);
`endif

endmodule
