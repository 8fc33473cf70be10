module msm_optim
  import msm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // update records from the front end
    input  logic i_upd_valid,
    output logic o_upd_ready,
    input  upd_t i_upd,

    // targets and state lines
    input  logic   i_on_tb_valid,
    output logic   o_on_tb_ready,
    input  tbeat_t i_on_tb,
    input  logic   i_off_tb_valid,
    output logic   o_off_tb_ready,
    input  tbeat_t i_off_tb,

    // aggregated gradients from the merger
    input  logic   i_gb_valid,
    output logic   o_gb_ready,
    input  gbeat_t i_gb,

    // write-back to the table ports
    output logic                   o_wr_valid,
    input  logic                   i_wr_ready,
    output wbeat_t                 o_wr,
    input  logic   [TBL_PORTS-1:0] i_wr_done,
    input  logic   [TBL_PORTS-1:0] i_wr_err,
    input  logic   [WR_INFO_W-1:0] i_wr_info [TBL_PORTS],

    // write-back to the on-chip tier
    output logic    o_tw_valid,
    input  logic    i_tw_ready,
    output twrite_t o_tw,
    input  logic    i_tw_done,

    // job completion, log and counters
    output logic    o_bwd_done_valid,
    output err_t    o_bwd_done_err,
    output logic    o_log_valid,
    output errlog_t o_log,
    output logic    o_row_updated,
    output logic    o_skip,
    output logic    o_idle
);

  localparam int WORD_W = PART_LANES * 32;
  localparam int UPD_DEPTH = 64;
  localparam int UPD_CNT_W = $clog2(UPD_DEPTH + 3) + 1;
  localparam int SUMSQ_STAGES = FP_MUL_STAGES + 3 * FP_ADD_STAGES + 1 + $clog2(
      PART_LANES
  ) * FP_ADD_STAGES;

  // Bags and beats from a bag's last gradient beat to its first update beat;
  // the queues between the passes cover them at one bag or beat a cycle.
  localparam int PASS_GAP = 1 + SUMSQ_STAGES + 1 + OPT_STEP_STAGES + 2;
  localparam int BAGS = 16 * ((PASS_GAP + 8 + 15) / 16);
  localparam int BUF_BEATS = 2 ** $clog2(PASS_GAP + PART_BEATS + 8);
  localparam int BAG_CNT_W = $clog2(BAGS + 1) + 1;
  localparam int BUF_CNT_W = $clog2(BUF_BEATS + 1) + 1;
  localparam int LIVE_W = 8;
  localparam int FREED_W = $clog2(PART_BEATS + 1);
  localparam int SIDE_W = 32 + DIM_W + BAG_SLOT_W;

  typedef struct packed {
    logic [JOB_TAG_W-1:0] tag;
    optim_e               optim;
    logic [31:0]          lr;
    logic [31:0]          eps;
  } job_t;

  // update records
  logic                 rec_valid;
  upd_t                 rec;
  logic                 rec_pop;
  logic                 upd_push_ready;
  logic [UPD_CNT_W-1:0] upd_count;
  logic                 fifo_rec_valid;
  logic                 fifo_rec_ready;
  upd_t                 fifo_rec;

  assign o_upd_ready = upd_push_ready && i_rst_n;

  msm_fifo #(
      .WIDTH($bits(upd_t)),
      .DEPTH(UPD_DEPTH)
  ) u_upd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_upd_valid),
      .o_push_ready(upd_push_ready),
      .i_push_data (i_upd),
      .o_pop_valid (fifo_rec_valid),
      .i_pop_ready (fifo_rec_ready),
      .o_pop_data  (fifo_rec),
      .o_count     (upd_count)
  );

  // The slice keeps the admission compare of the staging off the FIFO's pop.
  msm_skid #(
      .WIDTH($bits(upd_t))
  ) u_rec_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_rec_valid),
      .o_ready(fifo_rec_ready),
      .i_data (fifo_rec),
      .o_valid(rec_valid),
      .i_ready(rec_pop),
      .o_data (rec)
  );

  // job records and completion; a job's end record waits until every bag
  // of the job has left and every write has completed
  job_t              job_r;
  err_t              job_err_r;
  logic              done_r;
  err_t              done_err_r;
  logic [LIVE_W-1:0] live_r;
  logic              write_idle;
  logic              update_idle;
  logic              job_take;
  logic              row_offer;
  logic              row_take;
  logic              end_take;
  logic              stage_rec_ready;
  logic              row_updated;
  logic              skip;
  logic              wr_fail;

  assign job_take = rec_valid && rec.kind == UPD_JOB;
  assign row_offer = rec_valid && rec.kind == UPD_ROW;
  assign row_take = row_offer && stage_rec_ready;
  assign end_take  = rec_valid && rec.kind == UPD_END && live_r == '0 && write_idle && update_idle
      && !done_r;
  assign rec_pop = job_take || row_take || end_take;
  assign wr_fail = |(i_wr_done & i_wr_err);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r.optim <= OPT_SGD;
      job_err_r   <= '0;
      done_r      <= 1'b0;
      live_r      <= '0;
    end else begin
      if (job_take) begin
        job_r.optim <= rec.optim;
      end
      if (end_take) begin
        job_err_r <= '0;
      end else if (wr_fail) begin
        job_err_r.wr_resp <= 1'b1;
      end
      done_r <= end_take;
      live_r <= live_r + LIVE_W'(row_take) - LIVE_W'(row_updated) - LIVE_W'(skip);
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_take) begin
      job_r.tag <= rec.tag;
      job_r.lr  <= rec.lr;
      job_r.eps <= rec.eps;
    end
    if (end_take) begin
      done_err_r <= job_err_r;
    end
  end

  assign o_bwd_done_valid = done_r && i_rst_n;
  assign o_bwd_done_err   = done_err_r;

  // The target and gradient streams enter through slices, so the ready to a
  // reducer or the merger comes from a register and not from the staging's
  // lookup of a beat's bag or from its head.
  logic   on_valid;
  logic   on_ready;
  tbeat_t on_beat;
  logic   on_slice_ready;
  logic   off_valid;
  logic   off_ready;
  tbeat_t off_beat;
  logic   off_slice_ready;

  assign o_on_tb_ready  = on_slice_ready && i_rst_n;
  assign o_off_tb_ready = off_slice_ready && i_rst_n;

  msm_skid #(
      .WIDTH($bits(tbeat_t))
  ) u_on_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_on_tb_valid),
      .o_ready(on_slice_ready),
      .i_data (i_on_tb),
      .o_valid(on_valid),
      .i_ready(on_ready),
      .o_data (on_beat)
  );

  msm_skid #(
      .WIDTH($bits(tbeat_t))
  ) u_off_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_off_tb_valid),
      .o_ready(off_slice_ready),
      .i_data (i_off_tb),
      .o_valid(off_valid),
      .i_ready(off_ready),
      .o_data (off_beat)
  );

  // gradient slice
  logic   gb_valid;
  logic   gb_ready;
  gbeat_t gb;
  logic   gb_slice_ready;

  assign o_gb_ready = gb_slice_ready && i_rst_n;

  msm_skid #(
      .WIDTH($bits(gbeat_t))
  ) u_gb_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_gb_valid),
      .o_ready(gb_slice_ready),
      .i_data (i_gb),
      .o_valid(gb_valid),
      .i_ready(gb_ready),
      .o_data (gb)
  );

  // target staging
  logic              head_valid;
  upd_t              head;
  logic [      31:0] head_state;
  logic              head_tgt_poison;
  logic              head_st_poison;
  logic              gb_take;
  logic              gb_last;

  logic [WORD_W-1:0] stage_rdata;

  msm_optim_stage u_stage (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rec_valid      (row_offer),
      .o_rec_ready      (stage_rec_ready),
      .i_rec            (rec),
      .i_optim          (job_r.optim),
      .i_on_tb_valid    (on_valid),
      .o_on_tb_ready    (on_ready),
      .i_on_tb          (on_beat),
      .i_off_tb_valid   (off_valid),
      .o_off_tb_ready   (off_ready),
      .i_off_tb         (off_beat),
      .o_head_valid     (head_valid),
      .o_head           (head),
      .o_head_state     (head_state),
      .o_head_tgt_poison(head_tgt_poison),
      .o_head_st_poison (head_st_poison),
      .i_retire         (gb_last),
      .i_rd_valid       (gb_take),
      .i_rd_beat        (gb.beat),
      .o_rd_data        (stage_rdata)
  );

  // first pass: pair the oldest staged bag with its gradient beats
  logic [ BUF_CNT_W-1:0] buf_used_r;
  logic [ BAG_CNT_W-1:0] bags_r;
  logic [   FREED_W-1:0] buf_freed;
  logic                  bag_freed;
  logic [       DIM_W:0] lanes_left;
  logic [PART_LANES-1:0] lane_mask;
  err_t                  grad_err_r;
  err_t                  cause;

  assign gb_ready = head_valid && buf_used_r < BUF_CNT_W'(BUF_BEATS) && bags_r < BAG_CNT_W'(BAGS);
  assign gb_take = gb_valid && gb_ready;
  assign gb_last = gb_take && gb.beat_last;

  // lanes at or past the row's length add nothing to the sum of squares
  assign lanes_left = {1'b0, head.dim} - (DIM_W + 1)'({gb.beat, 4'd0});
  assign lane_mask = lanes_left >= (DIM_W + 1)'(PART_LANES) ? '1
      : (PART_LANES'(1) << lanes_left[$clog2(
      PART_LANES
  )-1:0]) - 1'b1;

  always_comb begin
    cause = grad_err_r | gb.err;
    if (head_tgt_poison) begin
      if (head.tier == TIER_ON) begin
        cause.ecc_uncorr = 1'b1;
      end else begin
        cause.row_resp = 1'b1;
      end
    end
    if (job_r.optim == OPT_ADAGRAD && head_st_poison) begin
      cause.row_resp = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grad_err_r <= '0;
      buf_used_r <= '0;
      bags_r     <= '0;
    end else begin
      if (gb_last) begin
        grad_err_r <= '0;
      end else if (gb_take) begin
        grad_err_r <= grad_err_r | gb.err;
      end
      buf_used_r <= buf_used_r + BUF_CNT_W'(gb_take) - BUF_CNT_W'(buf_freed);
      bags_r     <= bags_r + BAG_CNT_W'(gb_last) - BAG_CNT_W'(bag_freed);
    end
  end

  // pairing stage, the staged slice arrives a cycle after the gradient beat
  // The target slice is carried to the second pass beside the gradient, so a
  // staging entry frees as soon as its bag has paired. Held until the update,
  // the eight entries would cover less than the scalar step's latency.
  logic                   pair_valid_r;
  logic                   pair_last_r;
  logic [PBEAT_IDX_W-1:0] pair_beat_r;
  logic [     WORD_W-1:0] pair_grad_r;
  logic [ PART_LANES-1:0] pair_mask_r;
  upd_t                   pair_rec_r;
  logic [           31:0] pair_state_r;
  err_t                   pair_cause_r;
  logic [     WORD_W-1:0] pair_masked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_valid_r <= 1'b0;
    end else begin
      pair_valid_r <= gb_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gb_take) begin
      pair_last_r  <= gb.beat_last;
      pair_beat_r  <= gb.beat;
      pair_grad_r  <= gb.data;
      pair_mask_r  <= lane_mask;
      pair_rec_r   <= head;
      pair_state_r <= head_state;
      pair_cause_r <= cause;
    end
  end

  for (genvar lane = 0; lane < PART_LANES; lane++) begin : g_mask
    assign pair_masked[lane*32+:32] = pair_mask_r[lane] ? pair_grad_r[lane*32+:32] : 32'd0;
  end

  // sum of squares, then the scalar step
  logic                  sum_valid;
  logic [          31:0] sum;
  logic [    SIDE_W-1:0] sum_side;
  logic [          31:0] sum_state;
  logic [     DIM_W-1:0] sum_dim;
  logic [BAG_SLOT_W-1:0] sum_bag;

  msm_optim_sumsq #(
      .SIDE_W(SIDE_W)
  ) u_sumsq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pair_valid_r),
      .i_beat (pair_beat_r),
      .i_last (pair_last_r),
      .i_grad (pair_masked),
      .i_side ({pair_state_r, pair_rec_r.dim, pair_rec_r.bag}),
      .o_valid(sum_valid),
      .o_sum  (sum),
      .o_side (sum_side)
  );

  assign {sum_state, sum_dim, sum_bag} = sum_side;

  // R[D] beside a register stage of the sum
  logic                  step_valid_r;
  logic [          31:0] step_sum_r;
  logic [          31:0] step_state_r;
  logic [BAG_SLOT_W-1:0] step_bag_r;
  logic [          31:0] recip;

  msm_recip_rom u_recip (
      .i_clk  (i_clk),
      .i_en   (1'b1),
      .i_len  (BAG_LEN_W'(sum_dim)),
      .o_recip(recip)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r <= 1'b0;
    end else begin
      step_valid_r <= sum_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    step_sum_r   <= sum;
    step_state_r <= sum_state;
    step_bag_r   <= sum_bag;
  end

  logic                  rate_valid;
  logic [          31:0] rate;
  logic [          31:0] rate_state;
  logic [BAG_SLOT_W-1:0] rate_bag;

  msm_optim_step #(
      .SIDE_W(BAG_SLOT_W)
  ) u_step (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(step_valid_r),
      .i_q    (step_sum_r),
      .i_state(step_state_r),
      .i_recip(recip),
      .i_lr   (job_r.lr),
      .i_eps  (job_r.eps),
      .i_optim(job_r.optim),
      .i_side (step_bag_r),
      .o_valid(rate_valid),
      .o_state(rate_state),
      .o_rate (rate),
      .o_side (rate_bag)
  );

  // second pass and write-back
  logic                     wbag_valid;
  logic                     wbag_ready;
  upd_t                     wbag;
  logic                     wbag_state;
  logic    [          31:0] wbag_state_value;
  logic                     line_valid;
  logic                     line_ready;
  logic    [    LINE_W-1:0] line_data;
  logic    [AXI_STRB_W-1:0] line_strb;
  logic                     line_last;
  logic                     skip_valid;
  logic                     skip_ready;
  errlog_t                  skip_log;

  msm_optim_update #(
      .BUF_BEATS(BUF_BEATS),
      .BAGS     (BAGS)
  ) u_update (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_optim          (job_r.optim),
      .i_tag            (job_r.tag),
      .i_desc_valid     (pair_valid_r && pair_last_r),
      .i_desc           (pair_rec_r),
      .i_desc_skip      (pair_cause_r != '0),
      .i_desc_cause     (pair_cause_r),
      .i_rate_valid     (rate_valid),
      .i_rate           (rate),
      .i_rate_state     (rate_state),
      .i_rate_bag       (rate_bag),
      .i_buf_valid      (pair_valid_r),
      .i_buf_data       ({stage_rdata, pair_grad_r}),
      .o_buf_freed      (buf_freed),
      .o_bag_freed      (bag_freed),
      .o_bag_valid      (wbag_valid),
      .i_bag_ready      (wbag_ready),
      .o_bag            (wbag),
      .o_bag_state      (wbag_state),
      .o_bag_state_value(wbag_state_value),
      .o_line_valid     (line_valid),
      .i_line_ready     (line_ready),
      .o_line_data      (line_data),
      .o_line_strb      (line_strb),
      .o_line_last      (line_last),
      .o_skip_valid     (skip_valid),
      .i_skip_ready     (skip_ready),
      .o_skip           (skip_log),
      .o_idle           (update_idle)
  );

  logic wr_valid;
  logic tw_valid;
  logic log_valid;

  msm_optim_write u_write (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_tag            (job_r.tag),
      .i_bag_valid      (wbag_valid),
      .o_bag_ready      (wbag_ready),
      .i_bag            (wbag),
      .i_bag_state      (wbag_state),
      .i_bag_state_value(wbag_state_value),
      .i_line_valid     (line_valid),
      .o_line_ready     (line_ready),
      .i_line_data      (line_data),
      .i_line_strb      (line_strb),
      .i_line_last      (line_last),
      .i_skip_valid     (skip_valid),
      .o_skip_ready     (skip_ready),
      .i_skip           (skip_log),
      .o_wr_valid       (wr_valid),
      .i_wr_ready       (i_wr_ready),
      .o_wr             (o_wr),
      .i_wr_done        (i_wr_done),
      .i_wr_err         (i_wr_err),
      .i_wr_info        (i_wr_info),
      .o_tw_valid       (tw_valid),
      .i_tw_ready       (i_tw_ready),
      .o_tw             (o_tw),
      .i_tw_done        (i_tw_done),
      .o_log_valid      (log_valid),
      .o_log            (o_log),
      .o_row_updated    (row_updated),
      .o_skip           (skip),
      .o_idle           (write_idle)
  );

  // no transfer and no event leaves while in reset
  assign o_wr_valid = wr_valid && i_rst_n;
  assign o_tw_valid = tw_valid && i_rst_n;
  assign o_log_valid = log_valid && i_rst_n;
  assign o_row_updated = row_updated && i_rst_n;
  assign o_skip = skip && i_rst_n;
  assign o_idle        = upd_count == '0 && !rec_valid && live_r == '0 && write_idle && update_idle
      && !done_r;

`ifndef SYNTHESIS
  // Shadow of the bags between staging and retirement, in record order, and
  // per bag slot the target beats and state word taken so far. The pairing
  // and admission checks below use it and not the staging's own window.
  localparam int SHADOW = 16;
  localparam int SHADOW_W = $clog2(SHADOW);
  localparam int SLOTS_ALL = 2 ** BAG_SLOT_W;

  logic [ BAG_SLOT_W-1:0] shadow_bag_r   [   SHADOW];
  logic [   SHADOW_W-1:0] shadow_rd_r;
  logic [   SHADOW_W-1:0] shadow_wr_r;
  logic [     SHADOW_W:0] shadow_count_r;
  logic [ BAG_SLOT_W-1:0] shadow_oldest;
  logic [RBEAT_IDX_W-1:0] tgt_next_r     [SLOTS_ALL];
  logic [  SLOTS_ALL-1:0] tgt_done_r;
  logic [  SLOTS_ALL-1:0] st_done_r;
  logic [PBEAT_IDX_W-1:0] grad_next_r;
  logic                   on_stage_take;
  logic                   off_stage_take;
  logic [ BAG_SLOT_W-1:0] on_stage_dist;
  logic [ BAG_SLOT_W-1:0] off_stage_dist;
  logic [ BAG_SLOT_W-1:0] rec_stage_dist;

  assign shadow_oldest  = shadow_bag_r[shadow_rd_r];
  assign on_stage_take  = on_valid && on_ready;
  assign off_stage_take = off_valid && off_ready;
  assign on_stage_dist  = on_beat.bag - shadow_oldest;
  assign off_stage_dist = off_beat.bag - shadow_oldest;
  assign rec_stage_dist = rec.bag - shadow_oldest;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_rd_r    <= '0;
      shadow_wr_r    <= '0;
      shadow_count_r <= '0;
      tgt_done_r     <= '0;
      st_done_r      <= '0;
      grad_next_r    <= '0;
      for (int slot = 0; slot < SLOTS_ALL; slot++) begin
        tgt_next_r[slot] <= '0;
      end
    end else begin
      if (row_take) begin
        shadow_bag_r[shadow_wr_r] <= rec.bag;
        shadow_wr_r               <= shadow_wr_r + 1'b1;
      end
      if (gb_last) begin
        shadow_rd_r <= shadow_rd_r + 1'b1;
      end
      shadow_count_r <= shadow_count_r + (SHADOW_W + 1)'(row_take) - (SHADOW_W + 1)'(gb_last);
      if (on_stage_take) begin
        tgt_next_r[on_beat.bag] <= tgt_next_r[on_beat.bag] + 1'b1;
        tgt_done_r[on_beat.bag] <= on_beat.beat_last;
      end
      if (off_stage_take && !off_beat.state) begin
        tgt_next_r[off_beat.bag] <= tgt_next_r[off_beat.bag] + 1'b1;
        tgt_done_r[off_beat.bag] <= off_beat.beat_last;
      end
      if (off_stage_take && off_beat.state) begin
        st_done_r[off_beat.bag] <= 1'b1;
      end
      if (gb_take) begin
        grad_next_r <= gb.beat_last ? '0 : grad_next_r + 1'b1;
      end
      if (gb_last) begin
        tgt_next_r[gb.bag] <= '0;
        tgt_done_r[gb.bag] <= 1'b0;
        st_done_r[gb.bag]  <= 1'b0;
      end
    end
  end

  // each gradient beat pairs with the oldest unretired bag, beats in order,
  // once its whole target and, for Adagrad, its state word are staged
  a_pair_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gb_take |-> shadow_count_r != '0 && gb.bag == shadow_oldest && head.bag == shadow_oldest);
  a_pair_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gb_take |-> gb.beat == grad_next_r);
  a_pair_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gb_take |-> tgt_done_r[gb.bag] && (job_r.optim == OPT_SGD || st_done_r[gb.bag]));

  // a bag's target beats enter once each and in order, its state word once,
  // and nothing of a bag enters before its record or after its last target beat
  a_target_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    on_stage_take |-> !tgt_done_r[on_beat.bag] && on_beat.beat == tgt_next_r[on_beat.bag]);
  a_off_target_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    off_stage_take && !off_beat.state |-> !tgt_done_r[off_beat.bag]
      && off_beat.beat == tgt_next_r[off_beat.bag]);
  a_state_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    off_stage_take && off_beat.state |-> !st_done_r[off_beat.bag]);
  a_record_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_take |-> shadow_count_r < (SHADOW_W + 1)'(SHADOW) && tgt_next_r[rec.bag] == '0
      && !tgt_done_r[rec.bag] && !st_done_r[rec.bag]);

  // the staging admits no record, target or state word at or beyond the
  // oldest unretired bag plus its size
  a_admit_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_take && shadow_count_r != '0 |-> rec_stage_dist < BAG_SLOT_W'(STAGE_ENTRIES));
  a_admit_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    on_stage_take |-> shadow_count_r != '0 && on_stage_dist < BAG_SLOT_W'(STAGE_ENTRIES));
  a_admit_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    off_stage_take |-> shadow_count_r != '0 && off_stage_dist < BAG_SLOT_W'(STAGE_ENTRIES));

  // every bag of the window meets its gradient exactly once, in bag order
  logic [BAG_SLOT_W-1:0] grad_bag_r;
  logic                  grad_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grad_open_r <= 1'b0;
    end else if (gb_take) begin
      grad_open_r <= !gb.beat_last;
      grad_bag_r  <= gb.bag;
    end
  end

  a_pair_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gb_take |-> gb.bag == head.bag);
  a_pair_continue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gb_take && grad_open_r |-> gb.bag == grad_bag_r);
  a_pair_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gb_take |-> gb.beat_last == (gb.beat == PBEAT_IDX_W'((head.dim - 1'b1) >> 4)));
  a_buf_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_used_r <= BUF_CNT_W'(BUF_BEATS));
  a_bags_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bags_r <= BAG_CNT_W'(BAGS));
  a_live_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_take |-> live_r != LIVE_W'(2 ** LIVE_W - 1));
  a_job_between_jobs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_take |-> live_r == '0);
  a_rec_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_valid |-> rec.kind inside {UPD_JOB, UPD_ROW, UPD_END});
  a_upd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_valid && !o_upd_ready |=> i_upd_valid && $stable(
      i_upd
  ));
  a_gb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_gb_valid && !o_gb_ready |=> i_gb_valid && $stable(
      i_gb
  ));
  a_reset_quiet :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_upd_ready && !o_on_tb_ready && !o_off_tb_ready && !o_gb_ready && !o_wr_valid
      && !o_tw_valid && !o_bwd_done_valid && !o_log_valid);

  // read causes of a bag, taken with its last gradient beat
  c_skip_row_resp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) gb_last && cause.row_resp);
  c_skip_ecc_uncorr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) gb_last && cause.ecc_uncorr);
`endif

endmodule
