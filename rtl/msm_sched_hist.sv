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
  localparam int GEN_W = 4;
  localparam int BAG_LINES_W = 15;
  localparam int INTERVAL_W = 16;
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

  typedef struct packed {
    logic [BAG_LINES_W-1:0] bag_lines;
    logic [INTERVAL_W-1:0]  interval;
    logic [POS_W-1:0]       last_end;
    logic [SEQ_W-1:0]       ptr;
  } it_entry_t;

  typedef struct packed {
    logic [TABLE_W-1:0]     table_id;
    logic [LINE_ADDR_W-1:0] line;
    logic [ROW_LINES_W-1:0] lines;
    logic [GEN_W-1:0]       gen;
  } ghb_entry_t;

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
  logic        [      POS_W-1:0] start_pos_r;
  logic                          start_pending_r;
  logic                          start_known_r;
  logic        [      POS_W-1:0] gap;

  // per-table state
  logic        [ NUM_TABLES-1:0] seen_r;
  logic        [ NUM_TABLES-1:0] prev_seen_r;
  logic        [ NUM_TABLES-1:0] valid_r;
  logic        [      DEG_W-1:0] deg_r           [        NUM_TABLES];
  logic                          started_r;
  logic                          first_sample_r;
  logic                          new_table_r;
  logic        [    TABLE_W-1:0] max_table_r;
  case_e                         sample_case;

  // index table and history ring
  logic                          it_re;
  logic        [    TABLE_W-1:0] it_raddr;
  it_entry_t                     it_rdata;
  logic                          it_we;
  it_entry_t                     it_wdata;
  logic                          ghb_re;
  /* verilator lint_off UNUSEDSIGNAL */
  // the walk checks only the generation of a history entry
  ghb_entry_t                    ghb_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  ghb_entry_t                    ghb_wdata;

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
  logic                          walk_done;
  logic        [     PRED_W-1:0] pred_r;
  logic        [     PRED_W-1:0] pred_hold_r;
  logic        [      WIN_W-1:0] window_r;

  logic                          w1_valid_r;
  logic        [      DEG_W-1:0] w1_deg_r;
  logic                          w2_valid_r;
  logic        [      DEG_W-1:0] w2_deg_r;
  logic        [BAG_LINES_W-1:0] w2_bag_r;
  logic        [   PERIOD_W-1:0] w2_period_r;
  logic                          w3_valid_r;
  logic        [      DEG_W-1:0] w3_deg_r;
  logic        [BAG_LINES_W-1:0] w3_bag_r;
  logic        [     SPAN_W-1:0] w3_span_r       [1:MAX_DEGREE_SPANS];
  logic        [     PRED_W-1:0] w3_lines_r      [      1:MAX_DEGREE];
  logic                          w4_valid_r;
  logic        [     PRED_W-1:0] w4_contrib_r;
  logic        [      DEG_W-1:0] w2_deg_eff;
  logic        [     SPAN_W-1:0] span            [1:MAX_DEGREE_SPANS];
  logic        [     PRED_W-1:0] bag_mult        [      1:MAX_DEGREE];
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
      if (!start_known_r) begin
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
    bag_interval_r <= bag_interval;
    if (bag_start) begin
      bag_table_r   <= i_table;
      bag_lines_r   <= BAG_LINES_W'(i_lines);
      start_pos_r   <= pos_r;
      // back-to-back bags of one table have no lines between them
      start_known_r <= valid_r[i_table] && !(bag_open_r && bag_table_r == i_table) && !reinit;
    end else if (i_issue && bag_lines_r != '1) begin
      bag_lines_r <= bag_lines_r + BAG_LINES_W'(i_lines);
    end
  end

  // index table: a bag start closes the open bag and reads its own entry
  assign it_we              = bag_start && bag_open_r;
  assign it_wdata.bag_lines = bag_lines_r;
  assign it_wdata.interval  = bag_interval;
  assign it_wdata.last_end  = pos_r;
  assign it_wdata.ptr       = seq_r - 1'b1;
  assign it_re              = bag_start || walk_read;
  assign it_raddr           = bag_start ? i_table : walk_idx_r;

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
  assign ghb_re             = w1_valid_r;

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
  assign walk_start = walk_state_r == WALK_IDLE && walk_req_r && i_latency != '0 && !w1_valid_r
                   && !w2_valid_r && !w3_valid_r && !w4_valid_r;
  assign rem_open = !rem_r[REM_W-1] && rem_r != '0;
  assign walk_step = walk_state_r == WALK_RUN && walk_left_r != '0 && rem_open && !bag_start;
  assign walk_read = walk_step && valid_r[walk_idx_r];
  assign walk_done  = walk_state_r == WALK_RUN && (walk_left_r == '0 || !rem_open)
                   && !w1_valid_r && !w2_valid_r && !w3_valid_r && !w4_valid_r;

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
        if (w4_valid_r) begin
          pred_r <= pred_sum[PRED_W] ? '1 : pred_sum[PRED_W-1:0];
        end
        if (w3_valid_r) begin
          rem_r <= rem_r - REM_W'(w3_bag_r);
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
          if (walk_done || reinit) begin
            walk_state_r <= WALK_IDLE;
          end
          if (walk_done && !reinit) begin
            // with no history behind it the walk predicts nothing, so credits alone decide
            pred_hold_r <= walk_any_r ? pred_r : PRED_W'(LANDING_LINES);
          end
        end
        default: walk_state_r <= WALK_IDLE;
      endcase
    end
  end

  // walk stage 1: entry read, history lookup at its newest row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_valid_r <= 1'b0;
      w2_valid_r <= 1'b0;
      w3_valid_r <= 1'b0;
      w4_valid_r <= 1'b0;
    end else begin
      w1_valid_r <= walk_read;
      w2_valid_r <= w1_valid_r;
      w3_valid_r <= w2_valid_r;
      w4_valid_r <= w3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_read) begin
      w1_deg_r <= deg_r[walk_idx_r];
    end
    if (w1_valid_r) begin
      w2_deg_r    <= w1_deg_r;
      w2_bag_r    <= it_rdata.bag_lines;
      w2_period_r <= PERIOD_W'(it_rdata.bag_lines) + PERIOD_W'(it_rdata.interval);
    end
  end

  // walk stage 2: multiples of the period and of the bag; history of an older generation is ignored
  assign w2_deg_eff = ghb_rdata.gen == gen_r ? w2_deg_r : '0;

  assign span[1] = SPAN_W'(w2_period_r);
  assign span[2] = SPAN_W'(w2_period_r) << 1;
  assign span[3] = SPAN_W'(w2_period_r) + (SPAN_W'(w2_period_r) << 1);
  assign span[4] = SPAN_W'(w2_period_r) << 2;
  assign span[5] = SPAN_W'(w2_period_r) + (SPAN_W'(w2_period_r) << 2);
  assign span[6] = (SPAN_W'(w2_period_r) << 1) + (SPAN_W'(w2_period_r) << 2);
  assign span[7] = (SPAN_W'(w2_period_r) << 3) - SPAN_W'(w2_period_r);

  assign bag_mult[1] = PRED_W'(w2_bag_r);
  assign bag_mult[2] = PRED_W'(w2_bag_r) << 1;
  assign bag_mult[3] = PRED_W'(w2_bag_r) + (PRED_W'(w2_bag_r) << 1);
  assign bag_mult[4] = PRED_W'(w2_bag_r) << 2;
  assign bag_mult[5] = PRED_W'(w2_bag_r) + (PRED_W'(w2_bag_r) << 2);
  assign bag_mult[6] = (PRED_W'(w2_bag_r) << 1) + (PRED_W'(w2_bag_r) << 2);
  assign bag_mult[7] = (PRED_W'(w2_bag_r) << 3) - PRED_W'(w2_bag_r);
  assign bag_mult[8] = PRED_W'(w2_bag_r) << 3;

  always_ff @(posedge i_clk) begin
    if (w2_valid_r) begin
      w3_deg_r <= w2_deg_eff;
      w3_bag_r <= w2_bag_r;
      for (int k = 1; k <= MAX_DEGREE_SPANS; k++) begin
        w3_span_r[k] <= span[k];
      end
      for (int k = 1; k <= MAX_DEGREE; k++) begin
        w3_lines_r[k] <= bag_mult[k];
      end
    end
  end

  // walk stage 3: future bags that start inside the horizon, up to the degree
  always_comb begin
    hit    = '0;
    hit[0] = 1'b1;
    hit[1] = rem_open;
    for (int k = 1; k <= MAX_DEGREE_SPANS; k++) begin
      hit[k+1] = rem_open && DEG_W'(k) <= w3_deg_r && w3_span_r[k] < SPAN_W'(rem_r);
    end
  end

  always_comb begin
    contrib = '0;
    for (int k = 1; k <= MAX_DEGREE; k++) begin
      if (hit[k]) begin
        contrib = w3_lines_r[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w3_valid_r) begin
      w4_contrib_r <= contrib;
    end
  end

  // walk stage 4: accumulate
  assign pred_sum   = {1'b0, pred_r} + {1'b0, w4_contrib_r};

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
  assign o_idle   = walk_state_r == WALK_IDLE && !walk_req_r;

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w3_valid_r |-> ((hit + 1'b1) & hit) == '0);
`endif

endmodule
