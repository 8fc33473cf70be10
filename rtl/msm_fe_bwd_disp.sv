module msm_fe_bwd_disp
  import msm_pkg::*;
  import msm_fe_pkg::*;
#(
    parameter int OFF_DEPTH   = 8,
    parameter int ON_DEPTH    = 2,
    parameter int CLOSE_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // walk records
    input  logic  i_rec_valid,
    output logic  o_rec_ready,
    input  brec_t i_rec,

    // references and factors, in pairs
    input  logic        i_ref_valid,
    output logic        o_ref_ready,
    input  logic [31:0] i_ref_data [2],
    input  logic [ 1:0] i_ref_err,
    input  logic        i_ref_two,
    input  logic        i_fac_valid,
    output logic        o_fac_ready,
    input  logic [31:0] i_fac_data [2],
    input  logic [ 1:0] i_fac_err,

    // job order and bag slots
    input  logic [ JOB_CNT_W-1:0] i_done_cnt,
    input  logic                  i_slot_avail,
    input  logic [BAG_SLOT_W-1:0] i_slot_seq,
    output logic                  o_slot_take,

    // update records to the optimizer
    output logic o_upd_valid,
    input  logic i_upd_ready,
    output upd_t o_upd,

    // rows per tier and close records
    output logic   o_off_valid,
    input  logic   i_off_ready,
    output row_t   o_off_row,
    output logic   o_on_valid,
    input  logic   i_on_ready,
    output row_t   o_on_row,
    output logic   o_close_valid,
    input  logic   i_close_ready,
    output close_t o_close,

    // rows skipped before their bag is made; the log port is shared with the job log
    input  logic    i_log_busy,
    output logic    o_log_valid,
    output errlog_t o_log,
    output logic    o_skip,

    output logic o_idle
);

  localparam int SEQ_W = 16;
  localparam int OFF_PTR_W = $clog2(OFF_DEPTH);
  localparam int OFF_CNT_W = OFF_PTR_W + 1;
  localparam int LINE_SEG_W = (LINE_ADDR_W + 2) / 3;
  localparam int LINE_TOP_W = LINE_ADDR_W - 2 * LINE_SEG_W;

  typedef enum logic {
    PH_REC,
    PH_GRAD
  } phase_e;

  typedef struct packed {
    close_t           rec;
    logic [SEQ_W-1:0] target_off;
    logic [SEQ_W-1:0] target_on;
  } close_ent_t;

  phase_e                               phase_r;
  // the completion count is used only while the job record waits
  /* verilator lint_off UNUSEDSIGNAL */
  rjob_t                                job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  rtable_t                              tab_r;
  logic       [           LINE_SEG_W:0] tab_mid_inc_r;
  logic       [         LINE_TOP_W-1:0] tab_top_inc_r;
  logic       [         BAG_SLOT_W-1:0] bag_r;
  logic       [             UNIQ_W-1:0] uniq_r;
  logic       [          ROW_CNT_W-1:0] rem_r;
  logic       [          ROW_CNT_W-1:0] ord_r;
  err_t                                 err_r;
  logic                                 held_valid_r;
  row_t                                 held_r;
  logic                                 elem_idx_r;
  logic       [              SEQ_W-1:0] off_push_r;
  logic       [              SEQ_W-1:0] off_pop_r;
  logic       [              SEQ_W-1:0] on_push_r;
  logic       [              SEQ_W-1:0] on_pop_r;
  logic                                 log_valid_r;
  errlog_t                              log_r;

  rjob_t                                rec_job;
  rtable_t                              rec_tab;
  rbag_t                                rec_bag;
  rskip_t                               rec_skip;
  logic                                 job_go;
  logic                                 bag_go;
  logic                                 upd_fire;
  logic                                 target_room;
  logic                                 elem_ok;
  logic                                 elem_take;
  logic                                 elem_last;
  logic       [                   31:0] elem_ref;
  logic       [                   31:0] elem_factor;
  logic                                 elem_err;
  logic                                 elem_bad;
  logic                                 elem_grad;
  logic       [        LINE_ADDR_W-1:0] grad_offset;
  logic       [           LINE_SEG_W:0] grad_low;
  logic       [           LINE_SEG_W:0] grad_mid         [        2];
  logic       [         LINE_TOP_W-1:0] grad_top         [        2];
  logic                                 grad_mid_carry;
  logic       [        LINE_ADDR_W-1:0] grad_line;
  row_t                                 grad_row;
  row_t                                 target_row;
  row_t                                 state_row;
  logic       [                    1:0] off_push_n;
  row_t                                 off_push_row     [        2];
  row_t                                 off_q_r          [OFF_DEPTH];
  logic       [          OFF_PTR_W-1:0] off_wr_r;
  logic       [          OFF_PTR_W-1:0] off_rd_r;
  logic       [          OFF_CNT_W-1:0] off_cnt_r;
  logic       [          OFF_CNT_W-1:0] off_cnt_push;
  logic                                 off_pop;
  logic                                 off_room;
  row_t                                 last_row;
  err_t                                 elem_cause;
  logic                                 on_push;
  logic                                 on_push_ready;
  logic                                 close_push;
  logic                                 close_push_ready;
  close_ent_t                           close_push_data;
  logic                                 close_valid;
  close_ent_t                           close_head;
  logic       [              SEQ_W-1:0] off_gap;
  logic       [              SEQ_W-1:0] on_gap;
  // fill levels are not needed, the ready outputs are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [   $clog2(ON_DEPTH+3):0] on_count;
  logic       [$clog2(CLOSE_DEPTH+3):0] close_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rec_job = rjob_t'(i_rec.payload[$bits(rjob_t)-1:0]);
  assign rec_tab = rtable_t'(i_rec.payload[$bits(rtable_t)-1:0]);
  assign rec_bag = rbag_t'(i_rec.payload);
  assign rec_skip = rskip_t'(i_rec.payload[$bits(rskip_t)-1:0]);

  // A job starts once every earlier job has completed. A bag's update record is taken
  // in the cycle its target enters the tier queue, so the optimizer always holds the
  // record of a target that reaches it.
  assign job_go = count_reached(i_done_cnt, rec_job.need);
  assign target_room = off_room && (rec_bag.tier == TIER_OFF || on_push_ready);
  assign bag_go = i_slot_avail && target_room;

  always_comb begin
    o_upd_valid = 1'b0;
    o_upd       = '0;
    o_upd.tag   = job_r.tag;
    o_upd.optim = job_r.optim;
    o_upd.lr    = job_r.lr;
    o_upd.eps   = job_r.eps;
    if (phase_r == PH_REC && i_rec_valid) begin
      unique case (i_rec.kind)
        BR_JOB: begin
          o_upd_valid = job_go;
          o_upd.kind  = UPD_JOB;
          o_upd.tag   = rec_job.tag;
          o_upd.optim = rec_job.optim;
          o_upd.lr    = rec_job.lr;
          o_upd.eps   = rec_job.eps;
        end
        BR_BAG: begin
          o_upd_valid      = bag_go;
          o_upd.kind       = UPD_ROW;
          o_upd.bag        = i_slot_seq;
          o_upd.table_id   = tab_r.table_id;
          o_upd.uniq       = rec_bag.uniq;
          o_upd.tier       = rec_bag.tier;
          o_upd.fmt        = rec_bag.fmt;
          o_upd.dim        = tab_r.dim;
          o_upd.line       = rec_bag.line;
          o_upd.lines      = rec_bag.lines;
          o_upd.state_line = job_r.optim == OPT_ADAGRAD ? rec_bag.state_line : '0;
          o_upd.state_word = job_r.optim == OPT_ADAGRAD ? rec_bag.state_word : '0;
        end
        BR_END: begin
          o_upd_valid = 1'b1;
          o_upd.kind  = UPD_END;
        end
        default: ;
      endcase
    end
  end

  assign upd_fire = o_upd_valid && i_upd_ready;

  always_comb begin
    o_rec_ready = 1'b0;
    if (phase_r == PH_REC && i_rec_valid) begin
      unique case (i_rec.kind)
        BR_JOB, BR_BAG, BR_END: o_rec_ready = upd_fire;
        BR_TABLE: o_rec_ready = 1'b1;
        BR_SKIP: o_rec_ready = !i_log_busy;
        default: o_rec_ready = 1'b1;
      endcase
    end
  end

  assign o_slot_take = upd_fire && i_rec.kind == BR_BAG;

  // The gradient line adds in three segments, the upper two for either carry
  // in. The segments of the base plus one are kept in registers of their own
  // so that synthesis does not chain the two sums of a segment into one ripple.
  assign grad_offset = LINE_ADDR_W'(elem_ref) << tab_r.pitch_log;
  assign grad_low = (LINE_SEG_W + 1)'(tab_r.grad_line[LINE_SEG_W-1:0]) +
      (LINE_SEG_W + 1)'(grad_offset[LINE_SEG_W-1:0]);
  assign grad_mid[0] = (LINE_SEG_W + 1)'(tab_r.grad_line[2*LINE_SEG_W-1:LINE_SEG_W]) +
      (LINE_SEG_W + 1)'(grad_offset[2*LINE_SEG_W-1:LINE_SEG_W]);
  assign grad_mid[1] = tab_mid_inc_r + (LINE_SEG_W + 1)'(grad_offset[2*LINE_SEG_W-1:LINE_SEG_W]);
  assign grad_top[0] = tab_r.grad_line[LINE_ADDR_W-1:2*LINE_SEG_W] +
      grad_offset[LINE_ADDR_W-1:2*LINE_SEG_W];
  assign grad_top[1] = tab_top_inc_r + grad_offset[LINE_ADDR_W-1:2*LINE_SEG_W];
  assign grad_mid_carry = grad_mid[grad_low[LINE_SEG_W]][LINE_SEG_W];
  assign grad_line = {
    grad_top[grad_mid_carry],
    grad_mid[grad_low[LINE_SEG_W]][LINE_SEG_W-1:0],
    grad_low[LINE_SEG_W-1:0]
  };

  // rows of the bag
  always_comb begin
    target_row                 = '0;
    target_row.meta.kind       = ROW_TARGET;
    target_row.meta.tpos       = tab_r.pos;
    target_row.meta.bag        = i_slot_seq;
    target_row.meta.fmt        = rec_bag.fmt;
    target_row.meta.dim        = tab_r.dim;
    target_row.meta.exp_offset = tab_r.exp_offset;
    target_row.meta.weight     = FP32_ONE;
    target_row.line            = rec_bag.line;
    target_row.lines           = rec_bag.lines;

    state_row                  = '0;
    state_row.meta.kind        = ROW_STATE;
    state_row.meta.tpos        = tab_r.pos;
    state_row.meta.bag         = i_slot_seq;
    state_row.meta.fmt         = FMT_FP32;
    state_row.meta.dim         = DIM_W'(PART_LANES);
    state_row.meta.weight      = FP32_ONE;
    state_row.line             = rec_bag.state_line;
    state_row.lines            = ROW_LINES_W'(1);

    grad_row                   = '0;
    grad_row.meta.kind         = ROW_GRAD;
    grad_row.meta.tpos         = tab_r.pos;
    grad_row.meta.bag          = bag_r;
    grad_row.meta.ord          = ord_r;
    grad_row.meta.fmt          = job_r.gfmt == GFMT_BF16 ? FMT_BF16 : FMT_FP32;
    grad_row.meta.dim          = tab_r.dim;
    grad_row.meta.weighted     = tab_r.factors;
    grad_row.meta.weight       = tab_r.factors ? elem_factor : FP32_ONE;
    grad_row.line              = grad_line;
    grad_row.lines             = tab_r.grad_lines;
  end

  // references one a cycle; a bad one is left out and marks the bag
  assign elem_ref = i_ref_data[elem_idx_r];
  assign elem_factor = i_fac_data[elem_idx_r];
  assign elem_err = i_ref_err[elem_idx_r] || (tab_r.factors && i_fac_err[elem_idx_r]);
  assign elem_bad = !elem_err && elem_ref >= tab_r.grad_rows;
  assign elem_last = rem_r == ROW_CNT_W'(1);
  assign elem_ok     = i_ref_valid && (!tab_r.factors || i_fac_valid) && off_room &&
      (!elem_last || close_push_ready);
  assign elem_take = phase_r == PH_GRAD && elem_ok;
  assign elem_grad = elem_take && !elem_err && !elem_bad;
  assign o_ref_ready = elem_take && (!i_ref_two || elem_idx_r);
  assign o_fac_ready = o_ref_ready && tab_r.factors;

  always_comb begin
    elem_cause          = err_r;
    elem_cause.csr_resp = err_r.csr_resp || elem_err;
    elem_cause.ref_bad  = err_r.ref_bad || elem_bad;
  end

  // The newest gradient row is held until the next one or the bag end sets its last
  // flag. The off-chip queue takes two rows a cycle, so a target and its state line
  // go in together, and so do the held row and the bag's last row.
  always_comb begin
    last_row           = grad_row;
    last_row.meta.last = 1'b1;
    off_push_n         = '0;
    off_push_row[0]    = held_r;
    off_push_row[1]    = last_row;
    on_push            = 1'b0;
    if (upd_fire && i_rec.kind == BR_BAG) begin
      if (rec_bag.tier == TIER_ON) begin
        on_push         = 1'b1;
        off_push_n      = 2'(job_r.optim == OPT_ADAGRAD);
        off_push_row[0] = state_row;
      end else begin
        off_push_n      = job_r.optim == OPT_ADAGRAD ? 2'd2 : 2'd1;
        off_push_row[0] = target_row;
        off_push_row[1] = state_row;
      end
    end else if (elem_take) begin
      if (elem_last && !elem_grad) begin
        off_push_n                = 2'(held_valid_r);
        off_push_row[0].meta.last = 1'b1;
      end else if (elem_last) begin
        off_push_n = held_valid_r ? 2'd2 : 2'd1;
        if (!held_valid_r) begin
          off_push_row[0] = last_row;
        end
      end else if (elem_grad) begin
        off_push_n = 2'(held_valid_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r      <= PH_REC;
      held_valid_r <= 1'b0;
      elem_idx_r   <= 1'b0;
      log_valid_r  <= 1'b0;
      off_push_r   <= '0;
      off_pop_r    <= '0;
      on_push_r    <= '0;
      on_pop_r     <= '0;
    end else begin
      log_valid_r <= o_rec_ready && i_rec.kind == BR_SKIP;
      off_push_r  <= off_push_r + SEQ_W'(off_push_n);
      on_push_r   <= on_push_r + SEQ_W'(on_push);
      off_pop_r   <= off_pop_r + SEQ_W'(off_pop);
      on_pop_r    <= on_pop_r + SEQ_W'(o_on_valid && i_on_ready);
      if (elem_take) begin
        elem_idx_r <= i_ref_two && !elem_idx_r;
      end
      if (elem_take && elem_last) begin
        held_valid_r <= 1'b0;
      end else if (elem_grad) begin
        held_valid_r <= 1'b1;
      end
      if (upd_fire && i_rec.kind == BR_BAG) begin
        phase_r <= PH_GRAD;
      end else if (elem_take && elem_last) begin
        phase_r <= PH_REC;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_rec_ready && i_rec.kind == BR_JOB) begin
      job_r <= rec_job;
    end
    if (o_rec_ready && i_rec.kind == BR_TABLE) begin
      tab_r         <= rec_tab;
      tab_mid_inc_r <= (LINE_SEG_W + 1)'(rec_tab.grad_line[2*LINE_SEG_W-1:LINE_SEG_W]) + 1'b1;
      tab_top_inc_r <= rec_tab.grad_line[LINE_ADDR_W-1:2*LINE_SEG_W] + 1'b1;
    end
    if (upd_fire && i_rec.kind == BR_BAG) begin
      bag_r  <= i_slot_seq;
      uniq_r <= rec_bag.uniq;
      rem_r  <= rec_bag.refs;
      ord_r  <= '0;
      err_r  <= '0;
    end else if (elem_take) begin
      rem_r <= rem_r - 1'b1;
      if (elem_err) begin
        err_r.csr_resp <= 1'b1;
      end
      if (elem_bad) begin
        err_r.ref_bad <= 1'b1;
      end
      if (elem_grad) begin
        ord_r <= ord_r + 1'b1;
      end
    end
    if (elem_grad) begin
      held_r <= grad_row;
    end
    if (o_rec_ready && i_rec.kind == BR_SKIP) begin
      log_r.tag      <= job_r.tag;
      log_r.sample   <= BATCH_W'(rec_skip.uniq);
      log_r.table_id <= tab_r.table_id;
      log_r.cause    <= rec_skip.cause;
    end
  end

  // off-chip queue, two pushes and one pop a cycle; the late ready only selects
  // between counts formed without it
  assign off_pop      = o_off_valid && i_off_ready;
  assign off_room     = off_cnt_r <= OFF_CNT_W'(OFF_DEPTH - 2);
  assign off_cnt_push = off_cnt_r + OFF_CNT_W'(off_push_n);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      off_wr_r  <= '0;
      off_rd_r  <= '0;
      off_cnt_r <= '0;
    end else begin
      off_wr_r  <= off_wr_r + OFF_PTR_W'(off_push_n);
      off_cnt_r <= off_pop ? off_cnt_push - 1'b1 : off_cnt_push;
      if (off_pop) begin
        off_rd_r <= off_rd_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (off_push_n != '0) begin
      off_q_r[off_wr_r] <= off_push_row[0];
    end
    if (off_push_n == 2'd2) begin
      off_q_r[off_wr_r+1'b1] <= off_push_row[1];
    end
  end

  assign o_off_valid = off_cnt_r != '0;
  assign o_off_row   = off_q_r[off_rd_r];

  // on-chip targets
  msm_fifo #(
      .WIDTH($bits(row_t)),
      .DEPTH(ON_DEPTH)
  ) u_on_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(on_push),
      .o_push_ready(on_push_ready),
      .i_push_data (target_row),
      .o_pop_valid (o_on_valid),
      .i_pop_ready (i_on_ready),
      .o_pop_data  (o_on_row),
      .o_count     (on_count)
  );

  // a bag closes once its rows have left both queues
  always_comb begin
    close_push_data              = '0;
    close_push_data.rec.bag      = bag_r;
    close_push_data.rec.tag      = job_r.tag;
    close_push_data.rec.sample   = BATCH_W'(uniq_r);
    close_push_data.rec.table_id = tab_r.table_id;
    close_push_data.rec.dim      = tab_r.dim;
    close_push_data.rec.pool     = POOL_SUM;
    close_push_data.rec.ofmt     = OFMT_FP32;
    close_push_data.rec.rows_off = ord_r + ROW_CNT_W'(elem_grad);
    close_push_data.rec.bwd      = 1'b1;
    close_push_data.rec.err      = elem_cause;
    close_push_data.target_off   = off_push_r + SEQ_W'(off_push_n);
    close_push_data.target_on    = on_push_r;
  end

  assign close_push = elem_take && elem_last;

  msm_fifo #(
      .WIDTH($bits(close_ent_t)),
      .DEPTH(CLOSE_DEPTH)
  ) u_close_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(close_push),
      .o_push_ready(close_push_ready),
      .i_push_data (close_push_data),
      .o_pop_valid (close_valid),
      .i_pop_ready (o_close_valid && i_close_ready),
      .o_pop_data  (close_head),
      .o_count     (close_count)
  );

  assign off_gap = off_pop_r - close_head.target_off;
  assign on_gap = on_pop_r - close_head.target_on;
  assign o_close_valid = close_valid && !off_gap[SEQ_W-1] && !on_gap[SEQ_W-1];
  assign o_close = close_head.rec;

  assign o_log_valid = log_valid_r;
  assign o_log = log_r;
  assign o_skip = log_valid_r;

  assign o_idle = phase_r == PH_REC && !o_off_valid && !o_on_valid && !close_valid && !log_valid_r;

`ifndef SYNTHESIS
  a_upd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_upd_valid && !i_upd_ready |=> o_upd_valid && $stable(
      o_upd
  ));
  a_slot_free_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_take |-> i_slot_avail);
  a_pairs_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fac_ready |-> i_fac_valid && i_ref_valid && o_ref_ready);
  a_no_stray_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ref_ready |-> phase_r == PH_GRAD);
  a_bag_refs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    upd_fire && i_rec.kind == BR_BAG |-> rec_bag.refs != '0);
  a_off_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    off_cnt_r <= OFF_CNT_W'(OFF_DEPTH) && (off_push_n == '0 || off_room));
  a_off_pow2 :
  assert property (@(posedge i_clk) (OFF_DEPTH & (OFF_DEPTH - 1)) == 0 && OFF_DEPTH >= 4);
  a_held_in_bag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_valid_r |-> phase_r == PH_GRAD);
  a_on_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) on_push |-> on_push_ready);
  a_close_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_close_valid |-> o_close.bwd && o_close.rows_on == '0 && o_close.len == '0);
  a_log_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_log_valid |-> o_log.cause != '0 && !$past(
      i_log_busy
  ));
  a_off_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_off_valid && !i_off_ready |=> o_off_valid && $stable(
      o_off_row
  ));

  // gradient rows of a bag are numbered from 0, the last one flagged, and counted in its close
  logic [ROW_CNT_W-1:0] grads_r     [BAG_SLOTS];
  logic                 grad_open_r;
  logic [ROW_CNT_W-1:0] grad_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grad_open_r <= 1'b0;
      for (int b = 0; b < BAG_SLOTS; b++) begin
        grads_r[b] <= '0;
      end
    end else begin
      if (o_off_valid && i_off_ready && o_off_row.meta.kind == ROW_GRAD) begin
        grads_r[o_off_row.meta.bag] <= grads_r[o_off_row.meta.bag] + 1'b1;
        grad_open_r                 <= !o_off_row.meta.last;
        grad_next_r                 <= o_off_row.meta.ord + 1'b1;
      end
      if (o_close_valid && i_close_ready) begin
        grads_r[o_close.bag] <= '0;
      end
    end
  end

  a_grad_ord :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_off_valid && o_off_row.meta.kind == ROW_GRAD |-> o_off_row.meta.ord ==
        (grad_open_r ? grad_next_r : '0));
  a_close_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_close_valid |-> grads_r[o_close.bag] == o_close.rows_off);

  // causes of a made bag, and Adagrad state lines shared by consecutive rows of a table
  logic                   state_seen_r;
  logic [LINE_ADDR_W-1:0] state_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_seen_r <= 1'b0;
    end else if (o_rec_ready && i_rec.kind inside {BR_JOB, BR_TABLE}) begin
      state_seen_r <= 1'b0;
    end else if (upd_fire && i_rec.kind == BR_BAG) begin
      state_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (upd_fire && i_rec.kind == BR_BAG) begin
      state_line_r <= rec_bag.state_line;
    end
  end

  c_skip_ref_bad :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) elem_take && elem_bad);
  c_skip_ref_csr_resp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) elem_take && elem_err);
  c_state_line_shared :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    upd_fire && i_rec.kind == BR_BAG && job_r.optim == OPT_ADAGRAD && state_seen_r
      && rec_bag.state_line == state_line_r);
`endif

endmodule
