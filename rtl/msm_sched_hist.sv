module msm_sched_hist
  import msm_pkg::*;
#(
    parameter int LANDING_LINES = LND_LINES_MAX
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_issue,
    input  logic [    TABLE_W-1:0] i_table,
    input  logic                   i_sample_first,
    input  logic                   i_job_first,
    input  logic                   i_bag_first,
    input  logic [LINE_ADDR_W-1:0] i_line,
    input  logic [ROW_LINES_W-1:0] i_lines,
    input  logic [            9:0] i_latency,
    input  logic [   LND_LINE_W:0] i_margin,
    output logic [   LND_LINE_W:0] o_window,
    output logic                   o_idle
);

  localparam int HIST_DEPTH = 256;
  localparam int HIST_W = $clog2(HIST_DEPTH);
  localparam int POS_W = 20;
  localparam int SEQ_W = 16;
  localparam int TAG_W = SEQ_W - HIST_W;
  localparam int NEXT_W = 8;
  localparam int GEN_W = 4;
  localparam int BAG_LINES_W = 15;
  localparam int INTERVAL_W = 16;
  localparam int GAP_W = NEXT_W + ROW_LINES_W;
  localparam int PERIOD_W = INTERVAL_W + 1;
  localparam int SPAN_W = PERIOD_W + 3;
  localparam int REM_W = 19;
  localparam int PRED_W = 18;
  localparam int DEG_W = 3;
  localparam int WIN_W = LND_LINE_W + 1;
  localparam int WINDOW_MIN = 4 * MAX_ROW_LINES;
  localparam int STEP_W = TABLE_W + 1;
  localparam int MAX_DEGREE = 8;
  localparam int MAX_DEGREE_SPANS = MAX_DEGREE - 1;
  localparam int WALK_STAGES = 6;

  // per-table state across samples; ptr is the newest history entry, prev_ptr the one before
  typedef struct packed {
    logic [BAG_LINES_W-1:0] bag_lines;
    logic [INTERVAL_W-1:0]  interval;
    logic [POS_W-1:0]       last_end;
    logic [SEQ_W-1:0]       ptr;
    logic [SEQ_W-1:0]       prev_ptr;
    logic                   prev_valid;
    logic                   same_sample;
    logic [GEN_W-1:0]       gen;
  } it_entry_t;

  typedef struct packed {
    logic [TABLE_W-1:0]     table_id;
    logic [LINE_ADDR_W-1:0] line;
    logic [ROW_LINES_W-1:0] lines;
    logic [GEN_W-1:0]       gen;
  } ghb_entry_t;

  // NextInterval of a history entry, tagged with the upper sequence bits of the entry it annotates
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [NEXT_W-1:0] interval;
  } next_entry_t;

  typedef enum logic [1:0] {
    CASE_FIRST   = 2'd0,
    CASE_SAME    = 2'd1,
    CASE_CHANGED = 2'd2,
    CASE_NEW     = 2'd3
  } case_e;

  typedef enum logic {
    WALK_IDLE = 1'b0,
    WALK_RUN  = 1'b1
  } walk_e;

  // issue stream position
  logic        [      POS_W-1:0] pos_r;
  logic        [      SEQ_W-1:0] seq_r;
  logic        [      GEN_W-1:0] gen_r;
  logic        [      GEN_W-1:0] gen_cur;
  logic                          bag_start;
  logic                          sample_start;
  logic                          reinit;

  // open bag
  logic                          bag_open_r;
  logic        [    TABLE_W-1:0] bag_table_r;
  logic        [BAG_LINES_W-1:0] bag_lines_r;
  logic        [ INTERVAL_W-1:0] bag_interval_r;
  logic        [ INTERVAL_W-1:0] bag_interval;
  logic        [      GEN_W-1:0] bag_gen_r;
  logic                          bag_same_r;
  logic        [      SEQ_W-1:0] bag_prev_ptr_r;
  logic        [      SEQ_W-1:0] bag_prev_ptr;
  logic                          bag_prev_valid_r;
  logic                          bag_prev_valid;
  logic        [      POS_W-1:0] start_pos_r;
  logic                          start_pending_r;
  logic                          start_known_r;
  logic                          start_bypass_r;
  logic        [      SEQ_W-1:0] start_prev_seq_r;
  logic        [      POS_W-1:0] gap;

  // back-annotation of the table's newest history entry
  logic        [      SEQ_W-1:0] old_ptr;
  logic                          old_ok;
  logic        [      SEQ_W-1:0] old_distance;
  logic                          ann_valid_r;
  logic        [     HIST_W-1:0] ann_addr_r;
  next_entry_t                   ann_data_r;

  // per-table state
  logic        [ NUM_TABLES-1:0] seen_r;
  logic        [ NUM_TABLES-1:0] prev_seen_r;
  logic        [ NUM_TABLES-1:0] valid_r;
  logic        [      DEG_W-1:0] deg_r            [        NUM_TABLES];
  logic                          started_r;
  logic                          first_sample_r;
  logic                          new_table_r;
  logic        [    TABLE_W-1:0] max_table_r;
  case_e                         sample_case;

  // index table and history arrays
  logic                          it_re;
  logic        [    TABLE_W-1:0] it_raddr;
  it_entry_t                     it_rdata;
  logic                          it_we;
  it_entry_t                     it_wdata;
  logic                          ghb_re;
  /* verilator lint_off UNUSEDSIGNAL */
  // the walk takes only the generation and line count of a history entry
  ghb_entry_t                    ghb_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  ghb_entry_t                    ghb_wdata;
  next_entry_t                   next_rdata;

  // walk
  walk_e                         walk_state_r;
  logic                          walk_req_r;
  logic        [    TABLE_W-1:0] walk_from_r;
  logic        [    TABLE_W-1:0] walk_idx_r;
  logic        [     STEP_W-1:0] walk_left_r;
  logic signed [      REM_W-1:0] rem_r;
  logic                          rem_open;
  logic                          walk_step;
  logic                          walk_read;
  logic                          walk_any_r;
  logic                          walk_start;
  logic                          walk_kill;
  logic                          walk_busy;
  logic                          walk_done;
  logic        [     PRED_W-1:0] pred_r;
  logic        [     PRED_W-1:0] pred_hold_r;
  logic        [      WIN_W-1:0] window_r;

  logic        [  WALK_STAGES:1] wv_r;
  logic        [      DEG_W-1:0] w1_deg_r;
  logic        [      DEG_W-1:0] w2_deg_r;
  logic        [BAG_LINES_W-1:0] w2_bag_r;
  logic        [ INTERVAL_W-1:0] w2_interval_r;
  logic                          w2_use_next_r;
  logic        [      TAG_W-1:0] w2_prev_tag_r;
  logic        [      DEG_W-1:0] w3_deg_r;
  logic        [BAG_LINES_W-1:0] w3_bag_r;
  logic        [ INTERVAL_W-1:0] w3_gap_r;
  logic        [      DEG_W-1:0] w4_deg_r;
  logic        [BAG_LINES_W-1:0] w4_bag_r;
  logic        [   PERIOD_W-1:0] w4_period_r;
  logic        [      DEG_W-1:0] w5_deg_r;
  logic        [BAG_LINES_W-1:0] w5_bag_r;
  logic        [     SPAN_W-1:0] w5_span_r        [1:MAX_DEGREE_SPANS];
  logic        [     PRED_W-1:0] w5_lines_r       [      1:MAX_DEGREE];
  logic        [     PRED_W-1:0] w6_contrib_r;
  logic        [      DEG_W-1:0] w2_deg_eff;
  logic                          w2_next_ok;
  logic        [      GAP_W-1:0] w2_next_gap;
  logic        [     SPAN_W-1:0] span             [1:MAX_DEGREE_SPANS];
  logic        [     PRED_W-1:0] bag_mult         [      1:MAX_DEGREE];
  logic        [   MAX_DEGREE:0] hit;
  logic        [     PRED_W-1:0] contrib;
  logic        [       PRED_W:0] pred_sum;
  logic        [       PRED_W:0] window_sum;

  assign bag_start    = i_issue && i_bag_first;
  assign sample_start = i_issue && i_sample_first;

  // sample boundary: which of the four update cases closes the sample
  always_comb begin
    if (i_job_first || !started_r || first_sample_r) begin
      sample_case = CASE_FIRST;
    end else if (new_table_r) begin
      sample_case = CASE_NEW;
    end else if (seen_r != prev_seen_r) begin
      sample_case = CASE_CHANGED;
    end else begin
      sample_case = CASE_SAME;
    end
  end

  // a new job or a new table restarts the history under a fresh generation
  assign reinit  = sample_start && (i_job_first || !started_r || sample_case == CASE_NEW);
  assign gen_cur = reinit ? gen_r + 1'b1 : gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r          <= '0;
      seq_r          <= '0;
      gen_r          <= '0;
      started_r      <= 1'b0;
      first_sample_r <= 1'b0;
      new_table_r    <= 1'b0;
      max_table_r    <= '0;
    end else begin
      if (i_issue) begin
        pos_r <= pos_r + POS_W'(i_lines);
        seq_r <= seq_r + 1'b1;
      end
      gen_r <= gen_cur;
      if (sample_start) begin
        started_r      <= 1'b1;
        first_sample_r <= i_job_first || !started_r;
        new_table_r    <= started_r && !i_job_first && !valid_r[i_table] && !seen_r[i_table];
      end else if (bag_start && !first_sample_r && !valid_r[i_table] && !seen_r[i_table]) begin
        new_table_r <= 1'b1;
      end
      if (sample_start && (i_job_first || !started_r)) begin
        max_table_r <= i_table;
      end else if (bag_start && i_table > max_table_r) begin
        max_table_r <= i_table;
      end
    end
  end

  // open bag: lines, and its interval once the index-table read returns
  assign gap = start_pos_r - it_rdata.last_end;

  always_comb begin
    bag_interval = bag_interval_r;
    if (start_pending_r) begin
      if (!start_known_r || it_rdata.gen != bag_gen_r) begin
        bag_interval = '0;
      end else if (gap[POS_W-1:INTERVAL_W] != '0) begin
        bag_interval = '1;
      end else begin
        bag_interval = gap[INTERVAL_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bag_open_r      <= 1'b0;
      start_pending_r <= 1'b0;
    end else begin
      if (bag_start) begin
        bag_open_r <= 1'b1;
      end
      start_pending_r <= bag_start;
    end
  end

  always_ff @(posedge i_clk) begin
    bag_interval_r   <= bag_interval;
    bag_prev_ptr_r   <= bag_prev_ptr;
    bag_prev_valid_r <= bag_prev_valid;
    if (bag_start) begin
      bag_table_r      <= i_table;
      bag_lines_r      <= BAG_LINES_W'(i_lines);
      bag_gen_r        <= gen_cur;
      bag_same_r       <= seen_r[i_table] && !i_sample_first;
      start_pos_r      <= pos_r;
      start_prev_seq_r <= seq_r - 1'b1;
      // back-to-back bags of one table have no lines between them
      start_bypass_r   <= bag_open_r && bag_table_r == i_table && !reinit;
      start_known_r    <= valid_r[i_table] && !(bag_open_r && bag_table_r == i_table) && !reinit;
    end else if (i_issue && bag_lines_r != '1) begin
      bag_lines_r <= bag_lines_r + BAG_LINES_W'(i_lines);
    end
  end

  // newest history entry of the table whose bag just started; a back-to-back bag of
  // the same table is still being closed, so its last row is the row just before
  assign old_ptr      = start_bypass_r ? start_prev_seq_r : it_rdata.ptr;
  assign old_ok       = start_bypass_r || (start_known_r && it_rdata.gen == bag_gen_r);
  assign old_distance = start_prev_seq_r - old_ptr;

  always_comb begin
    bag_prev_ptr   = bag_prev_ptr_r;
    bag_prev_valid = bag_prev_valid_r;
    if (start_pending_r) begin
      bag_prev_ptr   = old_ptr;
      bag_prev_valid = old_ok;
    end
  end

  // back-annotate NextInterval, the rows issued between the entry and this bag's first row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ann_valid_r <= 1'b0;
    end else begin
      ann_valid_r <= start_pending_r && old_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_pending_r) begin
      ann_addr_r     <= old_ptr[HIST_W-1:0];
      ann_data_r.tag <= old_ptr[SEQ_W-1:HIST_W];
      if (old_distance[SEQ_W-1:NEXT_W] != '0) begin
        ann_data_r.interval <= '1;
      end else begin
        ann_data_r.interval <= old_distance[NEXT_W-1:0];
      end
    end
  end

  // index table: a bag start closes the open bag and reads its own entry
  assign it_we                = bag_start && bag_open_r;
  assign it_wdata.bag_lines   = bag_lines_r;
  assign it_wdata.interval    = bag_interval;
  assign it_wdata.last_end    = pos_r;
  assign it_wdata.ptr         = seq_r - 1'b1;
  assign it_wdata.prev_ptr    = bag_prev_ptr;
  assign it_wdata.prev_valid  = bag_prev_valid;
  assign it_wdata.same_sample = bag_same_r;
  assign it_wdata.gen         = bag_gen_r;
  assign it_re                = bag_start || walk_read;
  assign it_raddr             = bag_start ? i_table : walk_idx_r;

  msm_ram_1r1w #(
      .DEPTH(NUM_TABLES),
      .WIDTH($bits(it_entry_t))
  ) u_index (
      .i_clk  (i_clk),
      .i_re   (it_re),
      .i_raddr(it_raddr),
      .o_rdata(it_rdata),
      .i_we   (it_we),
      .i_waddr(bag_table_r),
      .i_wdata(it_wdata)
  );

  // global history ring of issued rows
  assign ghb_wdata.table_id = i_table;
  assign ghb_wdata.line     = i_line;
  assign ghb_wdata.lines    = i_lines;
  assign ghb_wdata.gen      = gen_cur;
  assign ghb_re             = wv_r[1];

  msm_ram_1r1w #(
      .DEPTH(HIST_DEPTH),
      .WIDTH($bits(ghb_entry_t))
  ) u_history (
      .i_clk  (i_clk),
      .i_re   (ghb_re),
      .i_raddr(it_rdata.ptr[HIST_W-1:0]),
      .o_rdata(ghb_rdata),
      .i_we   (i_issue),
      .i_waddr(seq_r[HIST_W-1:0]),
      .i_wdata(ghb_wdata)
  );

  // NextInterval field of the history ring, kept apart so the annotation has its own write port
  msm_ram_1r1w #(
      .DEPTH(HIST_DEPTH),
      .WIDTH($bits(next_entry_t))
  ) u_next (
      .i_clk  (i_clk),
      .i_re   (ghb_re),
      .i_raddr(it_rdata.prev_ptr[HIST_W-1:0]),
      .o_rdata(next_rdata),
      .i_we   (ann_valid_r),
      .i_waddr(ann_addr_r),
      .i_wdata(ann_data_r)
  );

  // per-table presence, validity and degree (stored as degree minus one)
  for (genvar t = 0; t < NUM_TABLES; t++) begin : g_table
    logic bag_hit;
    logic close_hit;

    assign bag_hit   = bag_start && i_table == TABLE_W'(t);
    assign close_hit = it_we && bag_table_r == TABLE_W'(t);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        seen_r[t]      <= 1'b0;
        prev_seen_r[t] <= 1'b0;
        valid_r[t]     <= 1'b0;
        deg_r[t]       <= '0;
      end else if (sample_start) begin
        seen_r[t] <= bag_hit;
        if (i_job_first || !started_r) begin
          prev_seen_r[t] <= 1'b0;
          valid_r[t]     <= 1'b0;
          deg_r[t]       <= '0;
        end else if (sample_case == CASE_NEW) begin
          prev_seen_r[t] <= seen_r[t];
          valid_r[t]     <= seen_r[t];
          deg_r[t]       <= '0;
        end else begin
          prev_seen_r[t] <= seen_r[t];
          valid_r[t]     <= valid_r[t] || close_hit;
          if (seen_r[t]) begin
            if (deg_r[t] != '1) begin
              deg_r[t] <= deg_r[t] + 1'b1;
            end
          end else if (deg_r[t] != '0) begin
            deg_r[t] <= deg_r[t] - 1'b1;
          end
        end
      end else begin
        if (bag_hit) begin
          seen_r[t] <= 1'b1;
        end
        if (close_hit) begin
          valid_r[t] <= 1'b1;
        end
      end
    end
  end

  // walk, started at each sample boundary from the table of the row just issued
  assign walk_busy  = wv_r != '0;
  assign walk_start = walk_state_r == WALK_IDLE && walk_req_r && i_latency != '0 && !walk_busy;
  assign rem_open   = !rem_r[REM_W-1] && rem_r != '0;
  assign walk_step  = walk_state_r == WALK_RUN && walk_left_r != '0 && rem_open && !bag_start;
  assign walk_read  = walk_step && valid_r[walk_idx_r];
  assign walk_done  = walk_state_r == WALK_RUN && (walk_left_r == '0 || !rem_open) && !walk_busy;

  // a sample boundary during a walk drops it and starts over from the newest entries
  assign walk_kill  = sample_start && walk_state_r == WALK_RUN;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_state_r <= WALK_IDLE;
      walk_req_r   <= 1'b0;
      walk_from_r  <= '0;
      walk_idx_r   <= '0;
      walk_left_r  <= '0;
      walk_any_r   <= 1'b0;
      pred_hold_r  <= PRED_W'(LANDING_LINES);
      pred_r       <= '0;
      rem_r        <= '0;
    end else begin
      if (walk_start) begin
        pred_r <= '0;
        rem_r  <= REM_W'({i_latency, 1'b0});
      end else begin
        if (wv_r[6]) begin
          pred_r <= pred_sum[PRED_W] ? '1 : pred_sum[PRED_W-1:0];
        end
        if (wv_r[5]) begin
          rem_r <= rem_r - REM_W'(w5_bag_r);
        end
      end

      // a reinitialized history has nothing to predict from, so credits alone decide
      if (reinit) begin
        walk_req_r  <= 1'b0;
        pred_hold_r <= PRED_W'(LANDING_LINES);
      end else if (sample_start) begin
        walk_req_r  <= 1'b1;
        walk_from_r <= i_table;
      end else if (walk_start || (walk_req_r && i_latency == '0)) begin
        walk_req_r <= 1'b0;
      end

      unique case (walk_state_r)
        WALK_IDLE: begin
          if (walk_start) begin
            walk_state_r <= WALK_RUN;
            walk_idx_r   <= walk_from_r;
            walk_left_r  <= STEP_W'(max_table_r) + 1'b1;
            walk_any_r   <= 1'b0;
          end
        end
        WALK_RUN: begin
          if (walk_step) begin
            walk_idx_r  <= walk_idx_r == max_table_r ? '0 : walk_idx_r + 1'b1;
            walk_left_r <= walk_left_r - 1'b1;
          end
          if (walk_read) begin
            walk_any_r <= 1'b1;
          end
          if (walk_done || walk_kill) begin
            walk_state_r <= WALK_IDLE;
          end
          if (walk_done && !walk_kill) begin
            // with no history behind it the walk predicts nothing, so credits alone decide
            pred_hold_r <= walk_any_r ? pred_r : PRED_W'(LANDING_LINES);
          end
        end
        default: walk_state_r <= WALK_IDLE;
      endcase
    end
  end

  // walk pipeline valids, cleared when the walk is dropped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wv_r <= '0;
    end else if (walk_kill) begin
      wv_r <= '0;
    end else begin
      wv_r <= {wv_r[WALK_STAGES-1:1], walk_read};
    end
  end

  // stage 1: index entry back, history and NextInterval reads issued
  always_ff @(posedge i_clk) begin
    if (walk_read) begin
      w1_deg_r <= deg_r[walk_idx_r];
    end
    if (wv_r[1]) begin
      w2_deg_r      <= w1_deg_r;
      w2_bag_r      <= it_rdata.bag_lines;
      w2_interval_r <= it_rdata.interval;
      w2_use_next_r <= it_rdata.prev_valid && it_rdata.same_sample;
      w2_prev_tag_r <= it_rdata.prev_ptr[SEQ_W-1:HIST_W];
    end
  end

  // stage 2: history of an older generation is ignored; spacing inside a sample comes
  // from NextInterval when it is valid, otherwise from the cross-sample interval
  assign w2_deg_eff  = ghb_rdata.gen == gen_r ? w2_deg_r : '0;
  assign w2_next_ok  = w2_use_next_r && next_rdata.tag == w2_prev_tag_r;
  assign w2_next_gap = GAP_W'(next_rdata.interval) * GAP_W'(ghb_rdata.lines);

  always_ff @(posedge i_clk) begin
    if (wv_r[2]) begin
      w3_deg_r <= w2_deg_eff;
      w3_bag_r <= w2_bag_r;
      w3_gap_r <= w2_next_ok ? INTERVAL_W'(w2_next_gap) : w2_interval_r;
    end
  end

  // stage 3: period of the table's bags
  always_ff @(posedge i_clk) begin
    if (wv_r[3]) begin
      w4_deg_r    <= w3_deg_r;
      w4_bag_r    <= w3_bag_r;
      w4_period_r <= PERIOD_W'(w3_bag_r) + PERIOD_W'(w3_gap_r);
    end
  end

  // stage 4: multiples of the period and of the bag
  assign span[1] = SPAN_W'(w4_period_r);
  assign span[2] = SPAN_W'(w4_period_r) << 1;
  assign span[3] = SPAN_W'(w4_period_r) + (SPAN_W'(w4_period_r) << 1);
  assign span[4] = SPAN_W'(w4_period_r) << 2;
  assign span[5] = SPAN_W'(w4_period_r) + (SPAN_W'(w4_period_r) << 2);
  assign span[6] = (SPAN_W'(w4_period_r) << 1) + (SPAN_W'(w4_period_r) << 2);
  assign span[7] = (SPAN_W'(w4_period_r) << 3) - SPAN_W'(w4_period_r);

  assign bag_mult[1] = PRED_W'(w4_bag_r);
  assign bag_mult[2] = PRED_W'(w4_bag_r) << 1;
  assign bag_mult[3] = PRED_W'(w4_bag_r) + (PRED_W'(w4_bag_r) << 1);
  assign bag_mult[4] = PRED_W'(w4_bag_r) << 2;
  assign bag_mult[5] = PRED_W'(w4_bag_r) + (PRED_W'(w4_bag_r) << 2);
  assign bag_mult[6] = (PRED_W'(w4_bag_r) << 1) + (PRED_W'(w4_bag_r) << 2);
  assign bag_mult[7] = (PRED_W'(w4_bag_r) << 3) - PRED_W'(w4_bag_r);
  assign bag_mult[8] = PRED_W'(w4_bag_r) << 3;

  always_ff @(posedge i_clk) begin
    if (wv_r[4]) begin
      w5_deg_r <= w4_deg_r;
      w5_bag_r <= w4_bag_r;
      for (int k = 1; k <= MAX_DEGREE_SPANS; k++) begin
        w5_span_r[k] <= span[k];
      end
      for (int k = 1; k <= MAX_DEGREE; k++) begin
        w5_lines_r[k] <= bag_mult[k];
      end
    end
  end

  // stage 5: future bags that start inside the horizon, up to the degree
  always_comb begin
    hit    = '0;
    hit[0] = 1'b1;
    hit[1] = rem_open;
    for (int k = 1; k <= MAX_DEGREE_SPANS; k++) begin
      hit[k+1] = rem_open && DEG_W'(k) <= w5_deg_r && w5_span_r[k] < SPAN_W'(rem_r);
    end
  end

  always_comb begin
    contrib = '0;
    for (int k = 1; k <= MAX_DEGREE; k++) begin
      if (hit[k]) begin
        contrib = w5_lines_r[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wv_r[5]) begin
      w6_contrib_r <= contrib;
    end
  end

  // stage 6: accumulate
  assign pred_sum   = {1'b0, pred_r} + {1'b0, w6_contrib_r};

  // issue window: prediction plus margin, inside the landing buffer
  assign window_sum = {1'b0, pred_hold_r} + (PRED_W + 1)'(i_margin);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= WIN_W'(LANDING_LINES);
    end else if (window_sum > (PRED_W + 1)'(LANDING_LINES)) begin
      window_r <= WIN_W'(LANDING_LINES);
    end else if (window_sum < (PRED_W + 1)'(WINDOW_MIN)) begin
      window_r <= WIN_W'(WINDOW_MIN);
    end else begin
      window_r <= WIN_W'(window_sum);
    end
  end

  assign o_window = window_r;
  assign o_idle   = walk_state_r == WALK_IDLE && !walk_req_r && !start_pending_r && !ann_valid_r;

`ifndef SYNTHESIS
  a_walk_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bag_start && walk_read));
  a_window_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_window >= WIN_W'(WINDOW_MIN) && o_window <= WIN_W'(LANDING_LINES));
  a_degree_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reinit |=> deg_r[0] == '0 && deg_r[NUM_TABLES-1] == '0);
  a_sample_opens_bag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sample_start |-> i_bag_first);
  a_walk_thermometer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wv_r[5] |-> ((hit + 1'b1) & hit) == '0);
  a_walk_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_state_r == WALK_IDLE |-> wv_r[WALK_STAGES:2] == '0);
  a_walk_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_kill && !reinit |=> walk_state_r == WALK_IDLE && walk_req_r && wv_r == '0);

  // update cases at a sample boundary
  c_case_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sample_start && sample_case == CASE_FIRST);
  c_case_same :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sample_start && sample_case == CASE_SAME);
  c_case_changed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sample_start && sample_case == CASE_CHANGED);
  c_case_new :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sample_start && sample_case == CASE_NEW);
  c_degree_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    wv_r[5] && w5_deg_r == DEG_W'(MAX_DEGREE - 1));
`endif

endmodule
