module msm_optim_formal
  import msm_pkg::*;
#(
    localparam int SLOTS_ALL = 2 ** BAG_SLOT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // choices of the environment in each cycle
    input logic      i_rec_offer,
    input upd_kind_e i_rec_kind,
    input logic      i_on_offer,
    input logic      i_off_offer,
    input logic      i_gb_offer,

    // choices held from the first cycle on
    input logic   [ BAG_SLOT_W-1:0] i_start,
    input optim_e                   i_optim,
    input logic   [  SLOTS_ALL-1:0] i_tier,
    input logic   [  SLOTS_ALL-1:0] i_fp32,
    input logic   [2*SLOTS_ALL-1:0] i_slices,
    input logic   [  SLOTS_ALL-1:0] i_state_first
);

  localparam int SEQ_W = BAG_SLOT_W + 1;

  // reset in the first cycle only
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  e_reset :
  assume property (@(posedge i_clk) i_rst_n == !first_r);

  // Per bag number: tier, FP32 or BF16, 16 to 64 elements in steps of 16,
  // and whether the state line comes before the target. Bag numbers count on
  // from any start, so the slots and the staging's entries wrap.
  logic   [ BAG_SLOT_W-1:0] start_r;
  optim_e                   optim_r;
  logic   [  SLOTS_ALL-1:0] tier_r;
  logic   [  SLOTS_ALL-1:0] fp32_r;
  logic   [2*SLOTS_ALL-1:0] slices_r;
  logic   [  SLOTS_ALL-1:0] state_first_r;

  always_ff @(posedge i_clk) begin
    if (first_r) begin
      start_r       <= i_start;
      optim_r       <= i_optim;
      tier_r        <= i_tier;
      fp32_r        <= i_fp32;
      slices_r      <= i_slices;
      state_first_r <= i_state_first;
    end
  end

  function automatic logic [BAG_SLOT_W-1:0] bag_of(input logic [SEQ_W-1:0] seq);
    return start_r + BAG_SLOT_W'(seq);
  endfunction

  function automatic logic [DIM_W-1:0] dim_of(input logic [BAG_SLOT_W-1:0] bag);
    return DIM_W'({slices_r[2*bag+:2], 4'd0}) + DIM_W'(16);
  endfunction

  function automatic fmt_e fmt_of(input logic [BAG_SLOT_W-1:0] bag);
    return fp32_r[bag] ? FMT_FP32 : FMT_BF16;
  endfunction

  // target beats of 64 lanes, 32 for FP32, and gradient beats of 16
  function automatic logic [RBEAT_IDX_W-1:0] target_last(input logic [BAG_SLOT_W-1:0] bag);
    return fp32_r[bag] ? RBEAT_IDX_W'(slices_r[2*bag+1]) : '0;
  endfunction

  function automatic logic [PBEAT_IDX_W-1:0] grad_last(input logic [BAG_SLOT_W-1:0] bag);
    return PBEAT_IDX_W'(slices_r[2*bag+:2]);
  endfunction

  // seq lies in the bags from first on, before limit
  function automatic logic in_span(input logic [SEQ_W-1:0] seq, input logic [SEQ_W-1:0] first,
                                   input logic [SEQ_W-1:0] limit);
    return SEQ_W'(seq - first) < SEQ_W'(limit - first);
  endfunction

  // The optimizer. Its record queue is cut, so the records come at its
  // output, and the datapath stages after pairing and the staging RAM are
  // cut as well, because the data of rows does not decide pairing.
  logic                    upd_ready;
  upd_t                    upd;
  logic                    on_tb_valid;
  logic                    on_tb_ready;
  tbeat_t                  on_tb;
  logic                    off_tb_valid;
  logic                    off_tb_ready;
  tbeat_t                  off_tb;
  logic                    gb_valid;
  logic                    gb_ready;
  gbeat_t                  gb;
  logic                    wr_valid;
  wbeat_t                  wr;
  logic                    tw_valid;
  twrite_t                 tw;
  logic                    bwd_done_valid;
  err_t                    bwd_done_err;
  logic                    log_valid;
  errlog_t                 log;
  logic                    row_updated;
  logic                    skip;
  logic                    idle;
  logic    [WR_INFO_W-1:0] wr_info        [TBL_PORTS];

  assign upd     = '0;
  assign wr_info = '{default: '0};

  msm_optim u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_upd_valid     (1'b0),
      .o_upd_ready     (upd_ready),
      .i_upd           (upd),
      .i_on_tb_valid   (on_tb_valid),
      .o_on_tb_ready   (on_tb_ready),
      .i_on_tb         (on_tb),
      .i_off_tb_valid  (off_tb_valid),
      .o_off_tb_ready  (off_tb_ready),
      .i_off_tb        (off_tb),
      .i_gb_valid      (gb_valid),
      .o_gb_ready      (gb_ready),
      .i_gb            (gb),
      .o_wr_valid      (wr_valid),
      .i_wr_ready      (1'b1),
      .o_wr            (wr),
      .i_wr_done       ('0),
      .i_wr_err        ('0),
      .i_wr_info       (wr_info),
      .o_tw_valid      (tw_valid),
      .i_tw_ready      (1'b1),
      .o_tw            (tw),
      .i_tw_done       (1'b0),
      .o_bwd_done_valid(bwd_done_valid),
      .o_bwd_done_err  (bwd_done_err),
      .o_log_valid     (log_valid),
      .o_log           (log),
      .o_row_updated   (row_updated),
      .o_skip          (skip),
      .o_idle          (idle)
  );

  // Records at the queue's output: a job record first, then rows in bag
  // order, jobs and ends in between, each held until taken. Every job has
  // the optimizer of the run, and fewer than 32 bags lie between a record
  // and its bag's retirement.
  logic                  rec_valid;
  upd_t                  rec;
  logic                  rec_take;
  logic                  job_seen_r;
  logic                  rec_held_r;
  upd_kind_e             rec_held_kind_r;
  logic      [SEQ_W-1:0] rec_seq_r;
  logic      [SEQ_W-1:0] retire_seq_r;
  logic      [SEQ_W-1:0] pair_seq_r;

  assign rec_valid = u_dut.fifo_rec_valid;
  assign rec       = u_dut.fifo_rec;
  assign rec_take  = rec_valid && u_dut.fifo_rec_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_seen_r <= 1'b0;
      rec_seq_r  <= '0;
    end else if (rec_take) begin
      job_seen_r <= job_seen_r || rec.kind == UPD_JOB;
      rec_seq_r  <= rec_seq_r + SEQ_W'(rec.kind == UPD_ROW);
    end
    rec_held_r      <= i_rst_n && rec_valid && !u_dut.fifo_rec_ready;
    rec_held_kind_r <= rec.kind;
  end

  e_rec :
  assume property (@(posedge i_clk)
    rec_valid == i_rec_offer && rec.kind == i_rec_kind
      && (!rec_valid || (rec.kind inside {UPD_JOB, UPD_ROW, UPD_END}
                         && (job_seen_r || rec.kind == UPD_JOB)
                         && (rec.kind != UPD_ROW || rec_seq_r - retire_seq_r < SEQ_W'(32))
                         && rec.optim == optim_r && rec.bag == bag_of(
      rec_seq_r
  ) && rec.tier == tier_e'(tier_r[rec.bag]) && rec.fmt == fmt_of(
      rec.bag
  ) && rec.dim == dim_of(
      rec.bag
  ))));
  e_rec_stable :
  assume property (@(posedge i_clk) !rec_held_r || (rec_valid && rec.kind == rec_held_kind_r));

  // The on-chip reducer sends the target beats of on-chip bags, the off-chip
  // reducer the target beats of off-chip bags and each Adagrad state line, in
  // the bag's own order, and each stream walks the bags in bag order once
  // their records are out of the queue. A bag with nothing on a stream costs
  // that stream a cycle.
  logic [      SEQ_W-1:0] on_seq_r;
  logic [RBEAT_IDX_W-1:0] on_beat_r;
  logic [ BAG_SLOT_W-1:0] on_bag;
  logic                   on_here;
  logic                   on_skip;
  logic                   on_take;
  logic                   on_held_r;
  logic [      SEQ_W-1:0] off_seq_r;
  logic [RBEAT_IDX_W-1:0] off_beat_r;
  logic                   off_tgt_done_r;
  logic                   off_st_done_r;
  logic [ BAG_SLOT_W-1:0] off_bag;
  logic                   off_here;
  logic                   off_has_tgt;
  logic                   off_has_st;
  logic                   off_want_st;
  logic                   off_want_tgt;
  logic                   off_take;
  logic                   off_held_r;

  assign on_bag = bag_of(on_seq_r);
  assign on_here = on_seq_r != rec_seq_r;
  assign on_skip = on_here && tier_e'(tier_r[on_bag]) != TIER_ON;
  assign on_take = on_tb_valid && on_tb_ready;

  assign off_bag = bag_of(off_seq_r);
  assign off_here = off_seq_r != rec_seq_r;
  assign off_has_tgt = tier_e'(tier_r[off_bag]) == TIER_OFF;
  assign off_has_st = optim_r == OPT_ADAGRAD;
  assign off_want_st = off_has_st && !off_st_done_r
      && (state_first_r[off_bag] || !off_has_tgt || off_tgt_done_r);
  assign off_want_tgt = off_has_tgt && !off_tgt_done_r
      && (!state_first_r[off_bag] || !off_has_st || off_st_done_r);
  assign off_take = off_tb_valid && off_tb_ready;

  always_comb begin
    on_tb            = '0;
    on_tb.bag        = on_bag;
    on_tb.fmt        = fmt_of(on_bag);
    on_tb.beat       = on_beat_r;
    on_tb.beat_last  = on_beat_r == target_last(on_bag);

    off_tb           = '0;
    off_tb.bag       = off_bag;
    off_tb.state     = off_want_st;
    off_tb.fmt       = fmt_of(off_bag);
    off_tb.beat      = off_want_st ? '0 : off_beat_r;
    off_tb.beat_last = off_want_st || off_beat_r == target_last(off_bag);
  end

  assign on_tb_valid  = on_here && !on_skip && i_on_offer;
  assign off_tb_valid = off_here && (off_want_st || off_want_tgt) && i_off_offer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      on_seq_r       <= '0;
      on_beat_r      <= '0;
      off_seq_r      <= '0;
      off_beat_r     <= '0;
      off_tgt_done_r <= 1'b0;
      off_st_done_r  <= 1'b0;
    end else begin
      if (on_skip || (on_take && on_tb.beat_last)) begin
        on_seq_r  <= on_seq_r + 1'b1;
        on_beat_r <= '0;
      end else if (on_take) begin
        on_beat_r <= on_beat_r + 1'b1;
      end
      if (off_here && !off_want_st && !off_want_tgt) begin
        off_seq_r      <= off_seq_r + 1'b1;
        off_beat_r     <= '0;
        off_tgt_done_r <= 1'b0;
        off_st_done_r  <= 1'b0;
      end else if (off_take && off_want_st) begin
        off_st_done_r <= 1'b1;
      end else if (off_take) begin
        off_beat_r     <= off_beat_r + 1'b1;
        off_tgt_done_r <= off_tb.beat_last;
      end
    end
    on_held_r  <= i_rst_n && on_tb_valid && !on_tb_ready;
    off_held_r <= i_rst_n && off_tb_valid && !off_tb_ready;
  end

  e_on_stable :
  assume property (@(posedge i_clk) !on_held_r || i_on_offer);
  e_off_stable :
  assume property (@(posedge i_clk) !off_held_r || i_off_offer);

  // gradients in bag order
  logic [      SEQ_W-1:0] gb_seq_r;
  logic [PBEAT_IDX_W-1:0] gb_beat_r;
  logic [ BAG_SLOT_W-1:0] gb_bag;
  logic                   gb_here;
  logic                   gb_take;
  logic                   gb_held_r;

  assign gb_bag   = bag_of(gb_seq_r);
  assign gb_here  = gb_seq_r != rec_seq_r;
  assign gb_valid = gb_here && i_gb_offer;
  assign gb_take  = gb_valid && gb_ready;

  always_comb begin
    gb           = '0;
    gb.bag       = gb_bag;
    gb.beat      = gb_beat_r;
    gb.beat_last = gb_beat_r == grad_last(gb_bag);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gb_seq_r  <= '0;
      gb_beat_r <= '0;
    end else if (gb_take) begin
      gb_seq_r  <= gb.beat_last ? gb_seq_r + 1'b1 : gb_seq_r;
      gb_beat_r <= gb.beat_last ? '0 : gb_beat_r + 1'b1;
    end
    gb_held_r <= i_rst_n && gb_valid && !gb_ready;
  end

  e_gb_stable :
  assume property (@(posedge i_clk) !gb_held_r || i_gb_offer);

  // The pair stage in bag order: each bag once, its beats in order and the
  // last flagged, each with the bag's own record, and only after the bag's
  // target and any state line have been taken from their reducers.
  logic                   pair_valid;
  upd_t                   pair_rec;
  logic [PBEAT_IDX_W-1:0] pair_beat;
  logic                   pair_last;
  logic [PBEAT_IDX_W-1:0] pair_expect_r;
  logic [ BAG_SLOT_W-1:0] pair_bag;

  assign pair_valid = u_dut.pair_valid_r;
  assign pair_rec   = u_dut.pair_rec_r;
  assign pair_beat  = u_dut.pair_beat_r;
  assign pair_last  = u_dut.pair_last_r;
  assign pair_bag   = bag_of(pair_seq_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_seq_r    <= '0;
      pair_expect_r <= '0;
      retire_seq_r  <= '0;
    end else begin
      if (pair_valid) begin
        pair_seq_r    <= pair_last ? pair_seq_r + 1'b1 : pair_seq_r;
        pair_expect_r <= pair_last ? '0 : pair_expect_r + 1'b1;
      end
      retire_seq_r <= retire_seq_r + SEQ_W'(u_dut.gb_last);
    end
  end

  logic ok_order;
  logic ok_record;
  logic ok_delivered;

  assign ok_order = !pair_valid || (in_span(
      pair_seq_r, retire_seq_r - 1'b1, rec_seq_r
  ) && pair_rec.bag == pair_bag && pair_beat == pair_expect_r &&
      pair_last == (pair_expect_r == grad_last(
      pair_bag
  )));
  assign ok_record = !pair_valid || (pair_rec.kind == UPD_ROW
                                     && pair_rec.tier == tier_e'(tier_r[pair_bag])
                                     && pair_rec.fmt == fmt_of(
      pair_bag
  ) && pair_rec.dim == dim_of(
      pair_bag
  ));
  assign ok_delivered = !pair_valid || ((tier_e'(tier_r[pair_bag]) != TIER_ON || in_span(
      pair_seq_r, retire_seq_r - 1'b1, on_seq_r
  )) && (tier_e'(tier_r[pair_bag]) != TIER_OFF && optim_r != OPT_ADAGRAD || in_span(
      pair_seq_r, retire_seq_r - 1'b1, off_seq_r
  )));

  f_pair_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_order);
  f_pair_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_record);
  f_pair_delivered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_delivered);

  // Helper invariants for the induction. The staging's window holds the
  // bags from the oldest unretired one on, the record slice the next ones,
  // and each entry's target and state flags are set exactly when its
  // reducers have sent the part and no beat of it waits in a slice. The
  // slices hold consecutive beats of their streams just behind each
  // stream's position.
  localparam int ITEM_W = RBEAT_IDX_W + 1;

  logic                   job_popped_r;
  logic [PBEAT_IDX_W-1:0] grad_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_popped_r <= 1'b0;
      grad_taken_r <= '0;
    end else begin
      job_popped_r <= job_popped_r || u_dut.job_take;
      if (u_dut.gb_take) begin
        grad_taken_r <= u_dut.gb.beat_last ? '0 : grad_taken_r + 1'b1;
      end
    end
  end

  logic [BAG_SLOT_W-1:0] oldest_bag;
  logic [     SEQ_W-1:0] window;
  logic [     SEQ_W-1:0] on_dist;
  logic [     SEQ_W-1:0] off_dist;
  logic [     SEQ_W-1:0] gb_dist;
  logic [     SEQ_W-1:0] staged;

  assign oldest_bag = bag_of(retire_seq_r);
  assign window     = rec_seq_r - retire_seq_r;
  assign on_dist    = on_seq_r - retire_seq_r;
  assign off_dist   = off_seq_r - retire_seq_r;
  assign gb_dist    = gb_seq_r - retire_seq_r;
  assign staged     = SEQ_W'(u_dut.u_stage.count_r);

  function automatic logic [SEQ_W-1:0] ahead_of(input logic [BAG_SLOT_W-1:0] bag);
    return SEQ_W'(BAG_SLOT_W'(bag - oldest_bag));
  endfunction

  function automatic logic record_ok(input upd_t record, input logic [SEQ_W-1:0] seq);
    return record.kind == UPD_ROW && record.optim == optim_r && record.bag == bag_of(seq) &&
        record.tier == tier_e'(tier_r[record.bag]) && record.fmt == fmt_of(record.bag) &&
        record.dim == dim_of(record.bag);
  endfunction

  // record slice
  logic rec_out_valid;
  logic rec_spare_valid;
  upd_t rec_out;
  upd_t rec_spare;
  logic rec_out_row;
  logic rec_spare_row;
  logic rec_job_held;

  assign rec_out_valid = u_dut.u_rec_skid.out_valid_r;
  assign rec_spare_valid = u_dut.u_rec_skid.spare_valid_r;
  assign rec_out = u_dut.u_rec_skid.out_data_r;
  assign rec_spare = u_dut.u_rec_skid.spare_data_r;
  assign rec_out_row = rec_out_valid && rec_out.kind == UPD_ROW;
  assign rec_spare_row = rec_spare_valid && rec_spare.kind == UPD_ROW;
  assign rec_job_held    = (rec_out_valid && rec_out.kind == UPD_JOB)
      || (rec_spare_valid && rec_spare.kind == UPD_JOB);

  logic ok_h_records;

  assign ok_h_records = (!rec_spare_valid || rec_out_valid)
      && (!rec_out_valid || (rec_out.kind inside {UPD_JOB, UPD_ROW, UPD_END}
                             && rec_out.optim == optim_r))
      && (!rec_spare_valid || (rec_spare.kind inside {UPD_JOB, UPD_ROW, UPD_END}
                               && rec_spare.optim == optim_r))
      && window == staged + SEQ_W'(rec_out_row) + SEQ_W'(rec_spare_row)
      && (!rec_out_row || record_ok(
      rec_out, retire_seq_r + staged
  )) && (!rec_spare_row || record_ok(
      rec_spare, retire_seq_r + staged + SEQ_W'(rec_out_row)
  )) && (!job_popped_r || (job_seen_r && u_dut.job_r.optim == optim_r)) &&
      (!job_seen_r || job_popped_r || rec_job_held) && (!rec_out_valid || job_seen_r) &&
      (!rec_out_row || job_popped_r) &&
      (!rec_spare_row || job_popped_r || rec_out.kind == UPD_JOB) && (staged == '0 || job_popped_r);

  // target slices
  tbeat_t on_slot    [2];
  logic   on_slot_ok [2];
  tbeat_t off_slot   [2];
  logic   off_slot_ok[2];

  assign on_slot[0]     = u_dut.u_on_skid.out_data_r;
  assign on_slot[1]     = u_dut.u_on_skid.spare_data_r;
  assign on_slot_ok[0]  = u_dut.u_on_skid.out_valid_r;
  assign on_slot_ok[1]  = u_dut.u_on_skid.spare_valid_r;
  assign off_slot[0]    = u_dut.u_off_skid.out_data_r;
  assign off_slot[1]    = u_dut.u_off_skid.spare_data_r;
  assign off_slot_ok[0] = u_dut.u_off_skid.out_valid_r;
  assign off_slot_ok[1] = u_dut.u_off_skid.spare_valid_r;

  // place of an item in its bag's sequence on the off-chip stream
  function automatic logic [ITEM_W-1:0] off_place(input tbeat_t item);
    logic [BAG_SLOT_W-1:0] bag;

    bag = item.bag;
    if (item.state) begin
      return state_first_r[bag] || tier_e'(tier_r[bag]) != TIER_OFF ? '0 :
          ITEM_W'(target_last(bag)) + 1'b1;
    end
    return ITEM_W'(item.beat) + ITEM_W'(state_first_r[bag] && optim_r == OPT_ADAGRAD);
  endfunction

  logic [ITEM_W-1:0] off_env_place;

  assign off_env_place = ITEM_W'(off_st_done_r) + (off_tgt_done_r ? ITEM_W'(target_last(
      off_bag
  )) + 1'b1 : ITEM_W'(off_beat_r));

  logic ok_h_streams;

  always_comb begin
    ok_h_streams = on_dist <= window && off_dist <= window && gb_dist <= window;

    // on-chip stream position
    if (on_beat_r > target_last(on_bag) || (on_beat_r != '0 && (!on_here || on_skip))) begin
      ok_h_streams = 1'b0;
    end

    // off-chip stream position
    if (!off_here && (off_beat_r != '0 || off_tgt_done_r || off_st_done_r)) begin
      ok_h_streams = 1'b0;
    end
    if ((!off_has_tgt && (off_tgt_done_r || off_beat_r != '0)) || (!off_has_st && off_st_done_r)) begin
      ok_h_streams = 1'b0;
    end
    if (off_tgt_done_r ? off_beat_r != target_last(
            off_bag
        ) + 1'b1 : off_beat_r > target_last(
            off_bag
        )) begin
      ok_h_streams = 1'b0;
    end
    if (state_first_r[off_bag] && off_has_st && !off_st_done_r && (off_beat_r != '0 || off_tgt_done_r)) begin
      ok_h_streams = 1'b0;
    end
    if (!state_first_r[off_bag] && off_has_tgt && !off_tgt_done_r && off_st_done_r) begin
      ok_h_streams = 1'b0;
    end
    if (off_here && !off_want_st && !off_want_tgt && (off_has_tgt || off_has_st)
        && !(off_slot_ok[0] && off_slot[0].bag == off_bag)
        && !(off_slot_ok[1] && off_slot[1].bag == off_bag)) begin
      ok_h_streams = 1'b0;
    end

    // gradient stream position
    if (gb_beat_r > grad_last(gb_bag) || (gb_beat_r != '0 && !gb_here)) begin
      ok_h_streams = 1'b0;
    end
  end

  logic ok_h_on_slots;

  always_comb begin
    ok_h_on_slots = !on_slot_ok[1] || on_slot_ok[0];
    for (int slot = 0; slot < 2; slot++) begin
      tbeat_t beat;
      logic [SEQ_W-1:0] ahead;
      logic [SEQ_W-1:0] next_ahead;
      logic [RBEAT_IDX_W-1:0] next_beat;

      beat  = on_slot[slot];
      ahead = ahead_of(beat.bag);
      if (on_slot_ok[slot]) begin
        if (beat.state || tier_e'(tier_r[beat.bag]) != TIER_ON || beat.fmt != fmt_of(
                beat.bag
            ) || beat.beat > target_last(
                beat.bag
            ) || beat.beat_last != (beat.beat == target_last(
                beat.bag
            )) || ahead >= window ||
                !(ahead < on_dist || (ahead == on_dist && beat.beat < on_beat_r))) begin
          ok_h_on_slots = 1'b0;
        end

        // the next beat of the stream waits in the spare slot or is the stream's own
        if (slot == 0 && on_slot_ok[1]) begin
          next_ahead = ahead_of(on_slot[1].bag);
          next_beat  = on_slot[1].beat;
        end else begin
          next_ahead = on_dist;
          next_beat  = on_beat_r;
        end
        if (beat.beat_last ? !(next_ahead > ahead && next_beat == '0)
                           : !(next_ahead == ahead && next_beat == beat.beat + 1'b1)) begin
          ok_h_on_slots = 1'b0;
        end
      end
    end
  end

  logic ok_h_off_slots;

  always_comb begin
    ok_h_off_slots = !off_slot_ok[1] || off_slot_ok[0];
    for (int slot = 0; slot < 2; slot++) begin
      tbeat_t item;
      logic [SEQ_W-1:0] ahead;

      item  = off_slot[slot];
      ahead = ahead_of(item.bag);
      if (off_slot_ok[slot]) begin
        if (ahead >= window || !(ahead < off_dist || (ahead == off_dist && off_place(
                item
            ) < off_env_place))) begin
          ok_h_off_slots = 1'b0;
        end
        if (item.state ? optim_r != OPT_ADAGRAD || item.beat != '0 || !item.beat_last
                       : tier_e'(tier_r[item.bag]) != TIER_OFF || item.fmt != fmt_of(
                item.bag
            ) || item.beat > target_last(
                item.bag
            ) || item.beat_last != (item.beat == target_last(
                item.bag
            ))) begin
          ok_h_off_slots = 1'b0;
        end

        // a target beat that is not the last is followed by the next one
        if (!item.state && !item.beat_last) begin
          if (slot == 0 && off_slot_ok[1]) begin
            if (off_slot[1].bag != item.bag || off_slot[1].state
                || off_slot[1].beat != item.beat + 1'b1) begin
              ok_h_off_slots = 1'b0;
            end
          end else if (!(ahead == off_dist && !off_tgt_done_r && off_beat_r == item.beat + 1'b1)) begin
            ok_h_off_slots = 1'b0;
          end
        end
      end
    end
    if (off_slot_ok[1] && !(ahead_of(
            off_slot[0].bag
        ) < ahead_of(
            off_slot[1].bag
        ) || (off_slot[0].bag == off_slot[1].bag && off_place(
            off_slot[0]
        ) < off_place(
            off_slot[1]
        )))) begin
      ok_h_off_slots = 1'b0;
    end
  end

  // gradient slice: the oldest bag's next beat first, then consecutive beats
  gbeat_t gb_slot   [2];
  logic   gb_slot_ok[2];

  assign gb_slot[0]    = u_dut.u_gb_skid.out_data_r;
  assign gb_slot[1]    = u_dut.u_gb_skid.spare_data_r;
  assign gb_slot_ok[0] = u_dut.u_gb_skid.out_valid_r;
  assign gb_slot_ok[1] = u_dut.u_gb_skid.spare_valid_r;

  logic ok_h_gb_slots;

  always_comb begin
    logic [SEQ_W-1:0] ahead;
    logic [PBEAT_IDX_W-1:0] beat;

    ok_h_gb_slots = (!gb_slot_ok[1] || gb_slot_ok[0]) && grad_taken_r <= grad_last(oldest_bag);
    ahead = '0;
    beat = grad_taken_r;
    for (int slot = 0; slot < 2; slot++) begin
      if (gb_slot_ok[slot]) begin
        if (ahead_of(
                gb_slot[slot].bag
            ) != ahead || gb_slot[slot].beat != beat || ahead >= window ||
                gb_slot[slot].beat_last != (beat == grad_last(
                gb_slot[slot].bag
            ))) begin
          ok_h_gb_slots = 1'b0;
        end
        if (gb_slot[slot].beat_last) begin
          ahead = ahead + 1'b1;
          beat  = '0;
        end else begin
          beat = beat + 1'b1;
        end
      end
    end
    if (gb_dist != ahead || gb_beat_r != beat) begin
      ok_h_gb_slots = 1'b0;
    end
  end

  // staging window and flags, and no flag of a bag still in the record slice
  function automatic logic on_has(input logic [BAG_SLOT_W-1:0] bag);
    return (on_slot_ok[0] && on_slot[0].bag == bag) || (on_slot_ok[1] && on_slot[1].bag == bag);
  endfunction

  function automatic logic off_has(input logic [BAG_SLOT_W-1:0] bag, input logic state);
    return (off_slot_ok[0] && off_slot[0].bag == bag && off_slot[0].state == state)
        || (off_slot_ok[1] && off_slot[1].bag == bag && off_slot[1].state == state);
  endfunction

  logic ok_h_window;

  always_comb begin
    ok_h_window = staged <= SEQ_W'(STAGE_ENTRIES)
        && (staged == '0 || u_dut.u_stage.oldest_r == oldest_bag);
    for (int ahead = 0; ahead < 16; ahead++) begin
      logic [BAG_SLOT_W-1:0] bag;
      logic [STAGE_IDX_W-1:0] entry;
      logic tgt_in;
      logic st_in;

      bag = oldest_bag + BAG_SLOT_W'(ahead);
      entry = bag[STAGE_IDX_W-1:0];
      tgt_in = tier_e'(tier_r[bag]) == TIER_ON ? on_dist > SEQ_W'(ahead) && !on_has(bag) :
          (off_dist > SEQ_W'(ahead) || (off_dist == SEQ_W'(ahead) && off_tgt_done_r)) &&
          !off_has(bag, 1'b0);
      st_in = optim_r == OPT_ADAGRAD
          && (off_dist > SEQ_W'(ahead) || (off_dist == SEQ_W'(ahead) && off_st_done_r))
          && !off_has(bag, 1'b1);
      if (SEQ_W'(ahead) < staged) begin
        if (!u_dut.u_stage.ent_valid_r[entry] || u_dut.u_stage.ent_bag_r[entry] != bag
            || u_dut.u_stage.ent_rec_r[entry].tier != tier_e'(tier_r[bag])
            || u_dut.u_stage.ent_rec_r[entry].fmt != fmt_of(
                bag
            ) || u_dut.u_stage.ent_rec_r[entry].dim != dim_of(
                bag
            ) || u_dut.u_stage.ent_tgt_done_r[entry] != tgt_in ||
                u_dut.u_stage.ent_st_done_r[entry] != st_in) begin
          ok_h_window = 1'b0;
        end
      end else if (SEQ_W'(ahead) < window && (tgt_in || st_in)) begin
        ok_h_window = 1'b0;
      end
      if (ahead < STAGE_ENTRIES && SEQ_W'(ahead) >= staged && u_dut.u_stage.ent_valid_r[entry]) begin
        ok_h_window = 1'b0;
      end
    end
  end

  // pair stage against the gradient slice and the retired bags
  logic ok_h_pair;

  assign ok_h_pair = (pair_valid ? pair_beat == pair_expect_r
      && (pair_last ? grad_taken_r == '0 && pair_seq_r == retire_seq_r - 1'b1
                    : grad_taken_r == pair_beat + 1'b1 && pair_seq_r == retire_seq_r)
      : pair_expect_r == grad_taken_r && pair_seq_r == retire_seq_r)
      && (grad_taken_r == '0 || u_dut.head_valid);

  always_comb begin
    if (i_rst_n) begin
      h_records : assert (ok_h_records);
      h_streams : assert (ok_h_streams);
      h_on_slots : assert (ok_h_on_slots);
      h_off_slots : assert (ok_h_off_slots);
      h_gb_slots : assert (ok_h_gb_slots);
      h_window : assert (ok_h_window);
      h_pair : assert (ok_h_pair);
      h_properties : assert (ok_order && ok_record && ok_delivered);
    end
  end

  // The second pass is cut, so it frees buffer places and bags at will, but
  // never more than the first pass has put in.
  e_freed :
  assume property (@(posedge i_clk)
    32'(u_dut.buf_freed) <= 32'(u_dut.buf_used_r) && (!u_dut.bag_freed || u_dut.bags_r != '0));

  // reachability: the third bag of an Adagrad job pairs its last beat, and
  // the window fills with both reducers waiting
  c_paired :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pair_valid && pair_last && pair_seq_r == SEQ_W'(2) && optim_r == OPT_ADAGRAD);
  c_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    u_dut.u_stage.count_r == 4'(STAGE_ENTRIES) && on_tb_valid && off_tb_valid);

endmodule
