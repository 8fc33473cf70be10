module msm_fe_bwd_walk
  import msm_pkg::*;
  import msm_fe_pkg::*;
#(
    parameter int TIER_LINES = 32768,
    parameter int BEATS_W = 7,
    parameter int REC_DEPTH = 128,
    parameter int REF_DEPTH = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // job, table and end entries
    input  logic  i_tab_valid,
    output logic  o_tab_ready,
    input  btab_t i_tab,

    // unique rows and offsets, in pairs
    input  logic        i_row_valid,
    output logic        o_row_ready,
    input  logic [31:0] i_row_data [2],
    input  logic [ 1:0] i_row_err,
    input  logic        i_row_two,
    input  logic        i_off_valid,
    output logic        o_off_ready,
    input  logic [31:0] i_off_data [2],
    input  logic [ 1:0] i_off_err,
    input  logic        i_off_two,

    // placement lookup, one per table
    output logic                    o_pl_req_valid,
    input  logic                    i_pl_req_ready,
    output logic                    o_pl_req_copy,
    output logic      [TABLE_W-1:0] o_pl_req_table,
    input  logic                    i_pl_rsp_valid,
    input  map_meta_t               i_pl_rsp_meta,
    input  map_word_t               i_pl_rsp_word,

    // reference and factor fetches
    output logic                   o_ref_valid,
    input  logic                   i_ref_ready,
    output logic [LINE_ADDR_W-1:0] o_ref_line,
    output logic [    BEATS_W-1:0] o_ref_beats,
    output logic [    BEATS_W-1:0] o_ref_first,
    output logic [  BAG_LEN_W-1:0] o_ref_len,
    output logic [            3:0] o_ref_word,
    output logic                   o_fac_valid,
    input  logic                   i_fac_ready,
    output logic [LINE_ADDR_W-1:0] o_fac_line,
    output logic [    BEATS_W-1:0] o_fac_beats,
    output logic [    BEATS_W-1:0] o_fac_first,
    output logic [  BAG_LEN_W-1:0] o_fac_len,
    output logic [            3:0] o_fac_word,
    output logic                   o_fetch_end,
    output logic                   o_offs_end,

    // walk records
    output logic  o_rec_valid,
    input  logic  i_rec_ready,
    output brec_t o_rec,

    output logic o_idle
);

  localparam int LOCATE_LAT = 7;
  localparam int INFLIGHT = LOCATE_LAT + 1;
  localparam int META_DEPTH = 4;
  localparam int OFF_HALF_W = 16;

  typedef enum logic [2:0] {
    W_IDLE,
    W_LOOK,
    W_WAIT,
    W_META,
    W_ROWS
  } state_e;

  typedef enum logic [1:0] {
    E_ROW,
    E_JOB,
    E_TABLE,
    E_END
  } entry_e;

  // a unique row through the locate lanes; job, table and end entries keep their place there
  typedef struct packed {
    entry_e                   kind;
    logic [UNIQ_W-1:0]        uniq;
    logic [OFF_HALF_W:0]      diff_low;
    logic [1:0][OFF_HALF_W:0] diff_high;
    logic                     diff_err;
    logic [31:0]              start;
    logic [31:0]              row;
    logic                     row_err;
    logic                     order_bad;
  } side_t;

  typedef struct packed {
    rtable_t                tab;
    logic [WORD_ADDR_W-1:0] refs;
    logic [WORD_ADDR_W-1:0] factors_addr;
    logic [WORD_ADDR_W-1:0] state;
  } tmeta_t;

  state_e                             state_r;
  logic                               par_r;
  logic      [            UNIQ_W-1:0] u_r;
  logic                               copy_r;
  gfmt_e                              gfmt_r;
  logic                               off0_r;
  logic      [                  31:0] prev_off_r;
  logic                               prev_off_err_r;
  logic      [          OFF_HALF_W:0] prev_high_neg_r;
  logic      [          OFF_HALF_W:0] prev_high_not_r;
  logic      [                  31:0] prev_row_r;
  logic                               prev_row_err_r;
  logic                               row_idx_r;
  logic                               off_idx_r;
  map_word_t                          word_r          [         2];
  map_meta_t                          meta_r          [         2];
  logic      [          INFLIGHT-1:0] inflight_r;
  logic      [        LOCATE_LAT-1:0] mpipe_valid_r;
  entry_e                             mpipe_kind_r    [LOCATE_LAT];
  tmeta_t                             tmeta_r;

  // output stage
  logic                               r_rec_valid_r;
  brec_t                              r_rec_r;
  logic                               r_run_valid_r;
  logic                               r_factors_r;
  logic                               r_end_r;
  logic      [       WORD_ADDR_W-1:0] r_ref_word_r;
  logic      [       WORD_ADDR_W-1:0] r_fac_word_r;
  logic      [         REF_CNT_W-1:0] r_count_r;

  logic      [                  31:0] row_val;
  logic                               row_err;
  logic      [                  31:0] off_val;
  logic                               off_err;
  logic      [          OFF_HALF_W:0] diff_low;
  logic      [          OFF_HALF_W:0] diff_high       [         2];
  logic                               loc_borrow;
  logic      [                  32:0] loc_diff;
  logic                               take_row;
  logic                               take_off;
  logic                               take_off0;
  logic                               room;
  logic                               meta_push;
  logic                               meta_push_ready;
  logic                               meta_valid;
  logic      [    $bits(tmeta_t)-1:0] meta_push_data;
  logic      [    $bits(tmeta_t)-1:0] meta_head;
  logic                               issue;
  side_t                              side;
  tmeta_t                             tab_meta;
  rjob_t                              job_meta;
  logic      [             DIM_W-1:0] dim;
  logic                               tab_last;

  logic                               loc_valid;
  logic                               row_valid;
  side_t                              row_side;
  tier_e                              loc_tier;
  fmt_e                               loc_fmt;
  logic      [       LINE_ADDR_W-1:0] loc_line;
  logic      [       ROW_LINES_W-1:0] loc_lines;
  logic                               loc_err;
  logic                               loc_miss;
  logic                               loc_short;
  side_t                              loc_side;
  tmeta_t                             out_tmeta;
  rbag_t                              out_bag;
  rskip_t                             out_skip;
  err_t                               out_cause;
  logic                               out_zero;
  logic      [       WORD_ADDR_W-1:0] out_state;
  logic                               meta_pop;

  logic                               rec_push_ready;
  logic                               run_push_ready;
  logic                               refs_idle;
  logic      [ $clog2(REC_DEPTH+3):0] rec_count;
  logic      [ $clog2(REF_DEPTH+3):0] run_count;
  // the meta fill level is not needed, the ready output is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [$clog2(META_DEPTH+3):0] meta_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // one element a cycle from each pair stream
  assign row_val = i_row_data[row_idx_r];
  assign row_err = i_row_err[row_idx_r];
  assign off_val = i_off_data[off_idx_r];
  assign off_err = i_off_err[off_idx_r];

  // The offset difference is taken in two halves, the high one for either
  // borrow, and the borrow picks the high half only past the locate lanes.
  // Picked here, synthesis would fold the two high sums into one add behind
  // the borrow.
  assign diff_low = {1'b0, off_val[OFF_HALF_W-1:0]} - {1'b0, prev_off_r[OFF_HALF_W-1:0]};
  assign diff_high[0] = {1'b0, off_val[31:OFF_HALF_W]} + prev_high_neg_r;
  assign diff_high[1] = {1'b0, off_val[31:OFF_HALF_W]} + prev_high_not_r;
  assign o_row_ready = take_row && (!i_row_two || row_idx_r);
  assign o_off_ready = take_off && (!i_off_two || off_idx_r);

  // every entry in the lanes or the output stage has room reserved downstream
  assign room = 32'(rec_count) + 32'($countones(
      inflight_r
  )) < REC_DEPTH && 32'(run_count) + 32'($countones(
      inflight_r
  )) < REF_DEPTH;

  assign dim = meta_r[par_r].dim;
  assign tab_last = u_r == i_tab.desc.uniq - 1'b1;

  // walk of the tables and their unique rows
  always_comb begin
    meta_push      = 1'b0;
    take_row       = 1'b0;
    take_off0      = 1'b0;
    issue          = 1'b0;
    o_tab_ready    = 1'b0;
    side           = '0;
    side.uniq      = u_r;
    side.row       = row_val;
    side.row_err   = row_err;
    side.start     = prev_off_r;
    side.diff_low  = diff_low;
    side.diff_high = {diff_high[1], diff_high[0]};
    side.diff_err  = off_err || prev_off_err_r;
    side.order_bad = u_r != '0 && !row_err && !prev_row_err_r && row_val <= prev_row_r;
    unique case (state_r)
      W_IDLE: begin
        if (i_tab_valid && i_tab.kind != BT_TABLE && room && meta_push_ready) begin
          meta_push   = 1'b1;
          issue       = 1'b1;
          side.kind   = i_tab.kind == BT_JOB ? E_JOB : E_END;
          o_tab_ready = 1'b1;
        end
      end
      W_META: begin
        if (room && meta_push_ready) begin
          meta_push = 1'b1;
          issue     = 1'b1;
          side.kind = E_TABLE;
        end
      end
      W_ROWS: begin
        if (off0_r && i_row_valid && i_off_valid && room) begin
          take_row    = 1'b1;
          issue       = 1'b1;
          side.kind   = E_ROW;
          o_tab_ready = tab_last;
        end
      end
      default: ;
    endcase
    if (state_r != W_IDLE && !off0_r && i_off_valid) begin
      take_off0 = 1'b1;
    end
  end

  assign take_off   = take_row || take_off0;

  // every offsets element of a job is taken once its end entry is reached
  assign o_offs_end = state_r == W_IDLE && i_tab_valid && i_tab.kind == BT_END && o_tab_ready;

  // table fields for the output stage, a job entry in the low bits
  always_comb begin
    tab_meta = '0;
    tab_meta.tab.table_id = i_tab.desc.table_id;
    tab_meta.tab.pos = i_tab.pos;
    tab_meta.tab.dim = dim;
    tab_meta.tab.exp_offset = meta_r[par_r].exp_offset;
    tab_meta.tab.grad_lines = grad_row_lines(gfmt_r, dim);
    tab_meta.tab.grad_line = i_tab.desc.grad_line;
    tab_meta.tab.pitch_log = i_tab.desc.pitch_log;
    tab_meta.tab.grad_rows = i_tab.desc.grad_rows;
    tab_meta.tab.factors = i_tab.desc.factors;
    tab_meta.refs = i_tab.desc.refs;
    tab_meta.factors_addr = i_tab.desc.factors_addr;
    tab_meta.state = i_tab.desc.state;
    job_meta = '{
        tag: i_tab.job.tag,
        optim: i_tab.job.optim,
        gfmt: i_tab.job.gfmt,
        lr: i_tab.job.lr,
        eps: i_tab.job.eps,
        need: i_tab.job.need
    };
    meta_push_data = state_r == W_IDLE ? $bits(tmeta_t)'(job_meta) : tab_meta;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= W_IDLE;
      par_r      <= 1'b0;
      off0_r     <= 1'b0;
      row_idx_r  <= 1'b0;
      off_idx_r  <= 1'b0;
      inflight_r <= '0;
    end else begin
      inflight_r <= {inflight_r[INFLIGHT-2:0], issue};
      if (take_row) begin
        row_idx_r <= i_row_two && !row_idx_r;
      end
      if (take_off) begin
        off_idx_r <= i_off_two && !off_idx_r;
      end
      if (take_off0) begin
        off0_r <= 1'b1;
      end
      unique case (state_r)
        W_IDLE: begin
          if (i_tab_valid && i_tab.kind == BT_TABLE) begin
            state_r <= W_LOOK;
          end
        end
        W_LOOK: begin
          if (i_pl_req_ready) begin
            state_r <= W_WAIT;
          end
        end
        W_WAIT: begin
          if (i_pl_rsp_valid) begin
            state_r <= W_META;
          end
        end
        W_META: begin
          if (issue) begin
            state_r <= W_ROWS;
          end
        end
        W_ROWS: begin
          if (take_row && tab_last) begin
            state_r <= W_IDLE;
            par_r   <= !par_r;
            off0_r  <= 1'b0;
          end
        end
        default: state_r <= W_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_tab_ready && i_tab.kind == BT_JOB) begin
      copy_r <= i_tab.job.copy;
      gfmt_r <= i_tab.job.gfmt;
    end
    if (state_r == W_META) begin
      u_r <= '0;
    end else if (take_row) begin
      u_r <= u_r + 1'b1;
    end
    if (take_off0 || take_row) begin
      prev_off_r      <= off_val;
      prev_off_err_r  <= off_err;
      prev_high_neg_r <= -{1'b0, off_val[31:OFF_HALF_W]};
      prev_high_not_r <= ~{1'b0, off_val[31:OFF_HALF_W]};
    end
    if (take_row) begin
      prev_row_r     <= row_val;
      prev_row_err_r <= row_err;
    end
    if (state_r == W_WAIT && i_pl_rsp_valid) begin
      word_r[par_r] <= i_pl_rsp_word;
      meta_r[par_r] <= i_pl_rsp_meta;
    end
  end

  assign o_pl_req_valid = state_r == W_LOOK;
  assign o_pl_req_copy  = copy_r;
  assign o_pl_req_table = i_tab.desc.table_id;

  msm_fifo #(
      .WIDTH($bits(tmeta_t)),
      .DEPTH(META_DEPTH)
  ) u_meta_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(meta_push),
      .o_push_ready(meta_push_ready),
      .i_push_data (meta_push_data),
      .o_pop_valid (meta_valid),
      .i_pop_ready (meta_pop),
      .o_pop_data  (meta_head),
      .o_count     (meta_count)
  );

  // target placement, the table's word chosen by its parity
  msm_row_locate #(
      .TIER_LINES(TIER_LINES),
      .NUM_WORDS (2),
      .SIDE_W    ($bits(side_t))
  ) u_locate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue && side.kind == E_ROW),
      .i_index(row_val),
      .i_sel  (par_r),
      .i_side (side),
      .i_words(word_r),
      .i_metas(meta_r),
      .o_valid(row_valid),
      .o_tier (loc_tier),
      .o_fmt  (loc_fmt),
      .o_line (loc_line),
      .o_lines(loc_lines),
      .o_err  (loc_err),
      .o_miss (loc_miss),
      .o_short(loc_short),
      .o_side (row_side)
  );

  // job, table and end entries keep their place beside the lanes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mpipe_valid_r <= '0;
    end else begin
      mpipe_valid_r <= {mpipe_valid_r[LOCATE_LAT-2:0], issue && side.kind != E_ROW};
    end
  end

  always_ff @(posedge i_clk) begin
    mpipe_kind_r[0] <= side.kind;
    for (int k = 1; k < LOCATE_LAT; k++) begin
      mpipe_kind_r[k] <= mpipe_kind_r[k-1];
    end
  end

  assign loc_valid = row_valid || mpipe_valid_r[LOCATE_LAT-1];
  always_comb begin
    loc_side = row_side;
    if (!row_valid) begin
      loc_side      = '0;
      loc_side.kind = mpipe_kind_r[LOCATE_LAT-1];
    end
  end

  // offsets difference, the high half picked by the low half's borrow
  assign loc_borrow = loc_side.diff_low[OFF_HALF_W];
  assign loc_diff   = {loc_side.diff_high[loc_borrow], loc_side.diff_low[OFF_HALF_W-1:0]};

  // row checks; offsets errors stand alone, the other causes are taken together
  assign meta_pop   = loc_valid && loc_side.kind != E_ROW;
  assign out_tmeta  = meta_head;
  assign out_zero   = !loc_side.diff_err && loc_diff == '0;
  assign out_state  = tmeta_r.state + WORD_ADDR_W'(loc_side.row);

  always_comb begin
    out_cause = '0;
    if (loc_side.row_err || loc_side.diff_err) begin
      out_cause.csr_resp = 1'b1;
    end else begin
      out_cause.bag_bad      = loc_diff[32] || loc_diff[31:0] > 32'(MAX_REFS);
      out_cause.row_order    = loc_side.order_bad;
      out_cause.row_addr     = loc_err;
      out_cause.target_fmt   = !loc_miss && !trainable(loc_fmt);
      out_cause.stride_short = loc_short;
    end
    out_skip = '{uniq: loc_side.uniq, cause: out_cause};
    out_bag = '{
        uniq: loc_side.uniq,
        refs: ROW_CNT_W'(loc_diff),
        tier: loc_tier,
        fmt: loc_fmt,
        line: loc_line,
        lines: loc_lines,
        state_line: out_state[WORD_ADDR_W-1:4],
        state_word: out_state[3:0]
    };
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_rec_valid_r <= 1'b0;
      r_run_valid_r <= 1'b0;
    end else begin
      r_rec_valid_r <= loc_valid && (loc_side.kind != E_ROW || !out_zero);
      r_run_valid_r <= loc_valid && (loc_side.kind == E_END ||
          (loc_side.kind == E_ROW && !out_zero && out_cause == '0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (meta_pop && loc_side.kind == E_TABLE) begin
      tmeta_r <= out_tmeta;
    end
    r_end_r      <= loc_side.kind == E_END;
    r_factors_r  <= tmeta_r.tab.factors;
    r_count_r    <= REF_CNT_W'(loc_diff);
    r_ref_word_r <= tmeta_r.refs + WORD_ADDR_W'(loc_side.start);
    r_fac_word_r <= tmeta_r.factors_addr + WORD_ADDR_W'(loc_side.start);
    r_rec_r      <= '0;
    unique case (loc_side.kind)
      E_JOB: begin
        r_rec_r.kind    <= BR_JOB;
        r_rec_r.payload <= BREC_PAYLOAD_W'(out_tmeta[$bits(rjob_t)-1:0]);
      end
      E_TABLE: begin
        r_rec_r.kind    <= BR_TABLE;
        r_rec_r.payload <= BREC_PAYLOAD_W'(out_tmeta.tab);
      end
      E_END: begin
        r_rec_r.kind <= BR_END;
      end
      default: begin
        if (out_cause != '0) begin
          r_rec_r.kind    <= BR_SKIP;
          r_rec_r.payload <= BREC_PAYLOAD_W'(out_skip);
        end else begin
          r_rec_r.kind    <= BR_BAG;
          r_rec_r.payload <= out_bag;
        end
      end
    endcase
  end

  msm_fifo #(
      .WIDTH($bits(brec_t)),
      .DEPTH(REC_DEPTH)
  ) u_rec_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(r_rec_valid_r),
      .o_push_ready(rec_push_ready),
      .i_push_data (r_rec_r),
      .o_pop_valid (o_rec_valid),
      .i_pop_ready (i_rec_ready),
      .o_pop_data  (o_rec),
      .o_count     (rec_count)
  );

  // references and factors of the bags in one stream of runs; the job's end entry
  // follows its last bag
  msm_fe_refs #(
      .CHUNK  (REF_CHUNK),
      .BEATS_W(BEATS_W),
      .DEPTH  (REF_DEPTH)
  ) u_refs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_arr_valid  (r_run_valid_r),
      .o_arr_ready  (run_push_ready),
      .i_arr_ref    (r_ref_word_r),
      .i_arr_fac    (r_fac_word_r),
      .i_arr_count  (r_count_r),
      .i_arr_factors(r_factors_r),
      .i_arr_end    (r_end_r),
      .o_arr_count  (run_count),
      .o_ref_valid  (o_ref_valid),
      .i_ref_ready  (i_ref_ready),
      .o_ref_line   (o_ref_line),
      .o_ref_beats  (o_ref_beats),
      .o_ref_first  (o_ref_first),
      .o_ref_len    (o_ref_len),
      .o_ref_word   (o_ref_word),
      .o_fac_valid  (o_fac_valid),
      .i_fac_ready  (i_fac_ready),
      .o_fac_line   (o_fac_line),
      .o_fac_beats  (o_fac_beats),
      .o_fac_first  (o_fac_first),
      .o_fac_len    (o_fac_len),
      .o_fac_word   (o_fac_word),
      .o_end        (o_fetch_end),
      .o_idle       (refs_idle)
  );

  assign o_idle = state_r == W_IDLE && inflight_r == '0 && !meta_valid && !r_rec_valid_r &&
      !o_rec_valid && refs_idle;

`ifndef SYNTHESIS
  a_rec_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_rec_valid_r |-> rec_push_ready);
  a_run_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_run_valid_r |-> run_push_ready);
  a_meta_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meta_pop |-> meta_valid);
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pl_rsp_valid |-> state_r == W_WAIT);
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pl_req_valid && !i_pl_req_ready |=> o_pl_req_valid && $stable(
      {o_pl_req_copy, o_pl_req_table}
  ));
  a_table_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != W_IDLE |-> i_tab_valid && i_tab.kind == BT_TABLE && i_tab.desc.uniq != '0);
  a_bag_refs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_run_valid_r && !r_end_r |-> r_count_r != '0 && r_count_r <= REF_CNT_W'(MAX_REFS));
  a_lanes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(row_valid && mpipe_valid_r[LOCATE_LAT-1]) && (!row_valid || row_side.kind == E_ROW));

  // row checks of a row with references, and long rows
  logic row_checked;

  assign row_checked = loc_valid && loc_side.kind == E_ROW && !out_zero;

  c_skip_csr_resp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) row_checked && out_cause.csr_resp);
  c_skip_bag_bad :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) row_checked && out_cause.bag_bad);
  c_skip_row_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) row_checked && out_cause.row_order);
  c_skip_row_addr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) row_checked && out_cause.row_addr);
  c_skip_target_fmt :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) row_checked && out_cause.target_fmt);
  c_skip_stride_short :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) row_checked && out_cause.stride_short);
  c_refs_1024 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    r_run_valid_r && !r_end_r && r_count_r >= REF_CNT_W'(1024));
`endif

endmodule
