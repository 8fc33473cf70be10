module msm_fe_job
  import msm_pkg::*;
  import msm_fe_pkg::bdesc_t;
  import msm_fe_pkg::bjob_t;
  import msm_fe_pkg::JOB_CNT_W;
  import msm_fe_pkg::PITCH_LOG_W;
  import msm_fe_pkg::grad_row_lines;
#(
    parameter int BEATS_W = 7,
    parameter int TLIST_BURST = 16,
    parameter int WORD_ADDR_W = ADDR_W - 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // ring entries
    input  logic      i_job_valid,
    output logic      o_job_ready,
    input  job_desc_t i_job,

    // table-list stream
    output logic               o_req_valid,
    input  logic               i_req_ready,
    output logic [ ADDR_W-1:0] o_req_addr,
    output logic [BEATS_W-1:0] o_req_beats,
    input  logic               i_beat_valid,
    output logic               o_beat_ready,
    // reserved descriptor bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ LINE_W-1:0] i_beat_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               i_beat_err,

    // row-length checks through the placement lookup
    output logic                    o_chk_valid,
    input  logic                    i_chk_ready,
    output logic                    o_chk_copy,
    output logic      [TABLE_W-1:0] o_chk_table,
    input  logic                    i_chk_rsp_valid,
    // only D is checked, the range count may be zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  map_meta_t               i_chk_rsp_meta,
    /* verilator lint_on UNUSEDSIGNAL */

    // table-descriptor writes, {half, position}
    output logic                    o_desc_we,
    output logic  [      TABLE_W:0] o_desc_addr,
    output logic  [    TABLE_W-1:0] o_desc_table,
    output pool_e                   o_desc_pool,
    output logic  [WORD_ADDR_W-1:0] o_desc_offsets,
    output logic  [WORD_ADDR_W-1:0] o_desc_indices,
    output logic  [WORD_ADDR_W-1:0] o_desc_weights,

    // backward table-descriptor writes, by position
    output logic                 o_bdesc_we,
    output logic   [TABLE_W-1:0] o_bdesc_addr,
    output bdesc_t               o_bdesc,

    // checked jobs to the bag walk
    output logic                  o_walk_valid,
    input  logic                  i_walk_ready,
    output logic  [JOB_TAG_W-1:0] o_walk_tag,
    output logic                  o_walk_copy,
    output ofmt_e                 o_walk_ofmt,
    output logic  [  BATCH_W-1:0] o_walk_batch,
    output logic  [  NUM_T_W-1:0] o_walk_tables,
    output logic                  o_walk_half,
    output logic                  o_walk_hold,
    output logic  [JOB_CNT_W-1:0] o_walk_need,
    input  logic                  i_walk_done,

    // checked backward jobs to the backward walk
    output logic  o_bwalk_valid,
    input  logic  i_bwalk_ready,
    output bjob_t o_bwalk_job,
    input  logic  i_bwalk_done,

    // jobs completed by the output stage, counted for the backward job order
    input  logic                 i_job_done,
    output logic [JOB_CNT_W-1:0] o_done_cnt,

    // job record and log
    output logic     o_jout_valid,
    input  logic     i_jout_ready,
    output job_out_t o_jout,
    output logic     o_log_valid,
    output errlog_t  o_log,

    output logic o_idle
);

  // the lookup answers two cycles after the request, and its answer is
  // registered at the unit border before the checks
  localparam int CHK_PIPE = 3;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DECIDE,
    ST_FETCH,
    ST_DROP,
    ST_RESULT,
    ST_TAKE,
    ST_REPORT,
    ST_WALK
  } state_e;

  // a backward descriptor's pitch and gradient alignment are checked against D at the lookup
  typedef struct packed {
    logic [TABLE_W-1:0] table_id;
    logic [NUM_T_W-1:0] position;
    logic [PITCH_W-1:0] pitch;
    logic [3:0]         grad_low;
  } chk_t;

  state_e                      state_r;
  logic                        run_r;
  job_desc_t                   job_r;
  logic      [  VEC_CNT_W-1:0] vectors_r;
  logic      [  VEC_CNT_W-1:0] vec_sum_r;
  logic      [  VEC_CNT_W-1:0] vec_carry_r;
  logic      [  VEC_CNT_W-1:0] vec_rows        [ NUM_T_W];
  logic      [  VEC_CNT_W-1:0] vec_sum;
  logic      [  VEC_CNT_W-1:0] vec_carry;
  logic                        walk_r;
  logic                        half_r;
  logic      [            1:0] half_busy_r;
  logic                        done_half_r;
  logic      [     ADDR_W-7:0] req_line_r;
  logic      [    NUM_T_W-1:0] req_left_r;
  logic      [    NUM_T_W-1:0] beat_cnt_r;
  logic      [    NUM_T_W-1:0] rsp_cnt_r;
  logic                        list_err_r;
  logic                        bad_r;
  logic      [    NUM_T_W-1:0] bad_pos_r;
  logic      [    TABLE_W-1:0] bad_table_r;
  err_t                        err_r;
  logic      [    TABLE_W-1:0] log_table_r;
  logic                        chk_pipe_valid_r[CHK_PIPE];
  chk_t                        chk_pipe_r      [CHK_PIPE];
  logic                        chk_rsp_valid_r;
  logic      [      DIM_W-1:0] chk_rsp_dim_r;
  logic                        desc_we_r;
  logic      [      TABLE_W:0] desc_addr_r;
  logic      [    TABLE_W-1:0] desc_table_r;
  pool_e                       desc_pool_r;
  logic      [WORD_ADDR_W-1:0] desc_offsets_r;
  logic      [WORD_ADDR_W-1:0] desc_indices_r;
  logic      [WORD_ADDR_W-1:0] desc_weights_r;
  logic                        bdesc_we_r;
  logic      [    TABLE_W-1:0] bdesc_addr_r;
  bdesc_t                      bdesc_r;
  logic                        bbusy_r;
  logic      [  JOB_CNT_W-1:0] jout_cnt_r;
  logic      [  JOB_CNT_W-1:0] done_cnt_r;
  logic                        bwd_open_r;
  logic      [  JOB_CNT_W-1:0] bwd_end_r;
  logic                        hold_r;
  logic      [  JOB_CNT_W-1:0] need_r;

  logic                        tables_ok;
  logic      [    BEATS_W-1:0] page_left;
  logic      [    BEATS_W-1:0] burst;
  logic                        beat_pop;
  logic                        chk_push_ready;
  logic                        chk_fire;
  chk_t                        chk_head;
  chk_t                        beat_chk;
  logic      [    TABLE_W-1:0] beat_table;
  pool_e                       beat_pool;
  logic                        pool_bad;
  logic                        pitch_bad;
  logic                        beat_bad;
  logic                        bwd;
  logic      [    PITCH_W-1:0] beat_pitch;
  logic      [PITCH_LOG_W-1:0] beat_pitch_log;
  logic                        dim_bad;
  logic                        grad_bad;
  logic                        rsp_bad;
  logic      [ROW_LINES_W-1:0] rsp_grad_lines;
  logic                        jout_fire;
  logic                        fetch_done;
  logic                        list_reading;
  logic                        drop_done;
  logic                        bad_next;
  logic      [    NUM_T_W-1:0] bad_pos_next;
  logic      [    TABLE_W-1:0] bad_table_next;
  // beats are held off by the check queue's push ready, so its fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [  $clog2(4+3):0] chk_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tables_ok = job_r.tables != '0 && job_r.tables <= NUM_T_W'(NUM_TABLES);

  // table-list bursts, at most TLIST_BURST beats and never past a 4 KB page
  assign page_left = BEATS_W'(7'd64 - 7'(req_line_r[5:0]));
  always_comb begin
    burst = BEATS_W'(TLIST_BURST);
    if (BEATS_W'(req_left_r) < burst && req_left_r < NUM_T_W'(TLIST_BURST)) begin
      burst = BEATS_W'(req_left_r);
    end
    if (page_left < burst) begin
      burst = page_left;
    end
  end

  // no list request once the offer is withdrawn, so none goes out after a stop's response
  assign o_req_valid = state_r == ST_FETCH && req_left_r != '0 && i_job_valid;
  assign o_req_addr = {req_line_r, 6'd0};
  assign o_req_beats = burst;

  // descriptor beats
  assign beat_table = i_beat_data[TD_TABLE_LSB+:TABLE_W];
  assign beat_pool = pool_e'(i_beat_data[TD_POOL_LSB+:2]);
  assign beat_pop = i_beat_valid && chk_push_ready;
  assign o_beat_ready = chk_push_ready;
  assign bwd = job_r.kind == JOB_BWD;
  assign beat_pitch = i_beat_data[TD_PITCH_LSB+:PITCH_W];
  assign beat_chk = '{
          table_id: beat_table,
          position: beat_cnt_r,
          pitch: beat_pitch,
          grad_low: i_beat_data[TD_GRAD_LSB+6+:4]
      };
  assign pool_bad = beat_pop && !i_beat_err && beat_pool == POOL_RSVD;
  assign pitch_bad = beat_pop && !i_beat_err && !$onehot(beat_pitch);
  assign beat_bad = bwd ? pitch_bad : pool_bad;

  always_comb begin
    beat_pitch_log = '0;
    for (int k = 0; k < PITCH_W; k++) begin
      if (beat_pitch[k]) begin
        beat_pitch_log = PITCH_LOG_W'(k);
      end
    end
  end

  msm_fifo #(
      .WIDTH($bits(chk_t)),
      .DEPTH(4)
  ) u_chk_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(beat_pop),
      .o_push_ready(chk_push_ready),
      .i_push_data (beat_chk),
      .o_pop_valid (o_chk_valid),
      .i_pop_ready (i_chk_ready),
      .o_pop_data  (chk_head),
      .o_count     (chk_count)
  );

  assign o_chk_copy = job_r.copy;
  assign o_chk_table = chk_head.table_id;
  assign chk_fire = o_chk_valid && i_chk_ready;
  assign dim_bad = chk_rsp_valid_r && chk_rsp_dim_r == '0;

  // a gradient row spans at most its pitch, starting on a multiple of it
  assign rsp_grad_lines = grad_row_lines(job_r.gfmt, chk_rsp_dim_r);
  assign grad_bad = (ROW_LINES_W'(chk_pipe_r[CHK_PIPE-1].pitch) < rsp_grad_lines) ||
      ((chk_pipe_r[CHK_PIPE-1].grad_low & 4'(chk_pipe_r[CHK_PIPE-1].pitch - 1'b1)) != '0);
  assign rsp_bad = dim_bad || (chk_rsp_valid_r && bwd && grad_bad);
  // first bad descriptor in list order
  always_comb begin
    bad_next       = 1'b0;
    bad_pos_next   = bad_pos_r;
    bad_table_next = bad_table_r;
    if (beat_bad && (!bad_r || beat_cnt_r < bad_pos_r)) begin
      bad_next       = 1'b1;
      bad_pos_next   = beat_cnt_r;
      bad_table_next = beat_table;
    end
    if (rsp_bad && (!(bad_r || bad_next) || chk_pipe_r[CHK_PIPE-1].position < bad_pos_next)) begin
      bad_next       = 1'b1;
      bad_pos_next   = chk_pipe_r[CHK_PIPE-1].position;
      bad_table_next = chk_pipe_r[CHK_PIPE-1].table_id;
    end
  end

  assign fetch_done = req_left_r == '0 && beat_cnt_r == job_r.tables && rsp_cnt_r == job_r.tables;
  assign list_reading = state_r == ST_FETCH || state_r == ST_DROP;

  // a dropped list is done once every beat asked for has landed and been checked
  assign drop_done = beat_cnt_r == job_r.tables - req_left_r && rsp_cnt_r == beat_cnt_r;

  // job sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_IDLE;
      run_r           <= 1'b0;
      half_r          <= 1'b0;
      half_busy_r     <= '0;
      done_half_r     <= 1'b0;
      req_left_r      <= '0;
      beat_cnt_r      <= '0;
      rsp_cnt_r       <= '0;
      list_err_r      <= 1'b0;
      bad_r           <= 1'b0;
      walk_r          <= 1'b0;
      chk_rsp_valid_r <= 1'b0;
      for (int k = 0; k < CHK_PIPE; k++) begin
        chk_pipe_valid_r[k] <= 1'b0;
      end
    end else begin
      run_r               <= 1'b1;
      chk_rsp_valid_r     <= i_chk_rsp_valid;
      chk_pipe_valid_r[0] <= chk_fire;
      for (int k = 1; k < CHK_PIPE; k++) begin
        chk_pipe_valid_r[k] <= chk_pipe_valid_r[k-1];
      end

      if (i_walk_done) begin
        half_busy_r[done_half_r] <= 1'b0;
        done_half_r              <= !done_half_r;
      end

      unique case (state_r)
        ST_IDLE: begin
          if (run_r && i_job_valid) begin
            state_r <= ST_DECIDE;
          end
        end
        ST_DECIDE: begin
          list_err_r <= 1'b0;
          bad_r      <= 1'b0;
          beat_cnt_r <= '0;
          rsp_cnt_r  <= '0;
          req_left_r <= job_r.tables;
          if (!i_job_valid) begin
            state_r <= ST_IDLE;
          end else if (!tables_ok || (!bwd && job_r.batch == '0)) begin
            walk_r  <= 1'b0;
            state_r <= ST_RESULT;
          end else if (bwd ? !bbusy_r : !half_busy_r[half_r]) begin
            walk_r  <= 1'b1;
            state_r <= ST_FETCH;
          end
        end
        ST_FETCH, ST_DROP: begin
          if (o_req_valid && i_req_ready) begin
            req_left_r <= req_left_r - NUM_T_W'(burst);
          end
          if (beat_pop) begin
            beat_cnt_r <= beat_cnt_r + 1'b1;
            if (i_beat_err) begin
              list_err_r <= 1'b1;
            end
          end
          if (chk_pipe_valid_r[CHK_PIPE-1]) begin
            rsp_cnt_r <= rsp_cnt_r + 1'b1;
          end

          if (bad_next) begin
            bad_r       <= 1'b1;
            bad_pos_r   <= bad_pos_next;
            bad_table_r <= bad_table_next;
          end

          if (state_r == ST_DROP) begin
            if (drop_done) begin
              state_r <= ST_IDLE;
            end
          end else if (!i_job_valid) begin
            state_r <= ST_DROP;
          end else if (fetch_done) begin
            state_r <= ST_RESULT;
          end
        end
        ST_RESULT: begin
          if (walk_r && (list_err_r || bad_r)) begin
            walk_r <= 1'b0;
          end
          state_r <= ST_TAKE;
        end
        ST_TAKE: begin
          state_r <= i_job_valid ? ST_REPORT : ST_IDLE;
        end
        ST_REPORT: begin
          if (i_jout_ready) begin
            state_r <= walk_r ? ST_WALK : ST_IDLE;
          end
        end
        ST_WALK: begin
          if (bwd ? i_bwalk_ready : i_walk_ready) begin
            if (!bwd) begin
              half_busy_r[half_r] <= 1'b1;
              half_r              <= !half_r;
            end
            state_r <= ST_IDLE;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // batch times table count in carry-save form
  always_comb begin
    for (int row = 0; row < NUM_T_W; row++) begin
      vec_rows[row] = job_r.tables[row] ? VEC_CNT_W'(job_r.batch) << row : '0;
    end
  end

  msm_csa_tree #(
      .ROWS (NUM_T_W),
      .WIDTH(VEC_CNT_W)
  ) u_vec_tree (
      .i_rows (vec_rows),
      .o_sum  (vec_sum),
      .o_carry(vec_carry)
  );

  // job fields, outcome and lookup tracking
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_job_valid) begin
      job_r <= i_job;
    end
    // the vector count takes two cycles
    if (state_r == ST_DECIDE) begin
      req_line_r  <= job_r.tlist_addr[ADDR_W-1:6];
      vec_sum_r   <= vec_sum;
      vec_carry_r <= vec_carry;
    end else if (o_req_valid && i_req_ready) begin
      req_line_r <= req_line_r + (ADDR_W - 6)'(burst);
    end
    if (state_r == ST_RESULT) begin
      vectors_r   <= vec_sum_r + vec_carry_r;
      err_r       <= '0;
      log_table_r <= '0;
      if (!tables_ok) begin
        err_r.table_bad <= 1'b1;
      end else if (list_err_r && (bwd || job_r.batch != '0)) begin
        err_r.tlist_resp <= 1'b1;
      end else if (bad_r && (bwd || job_r.batch != '0)) begin
        err_r.table_bad <= 1'b1;
        log_table_r     <= bad_table_r;
      end
    end
    chk_rsp_dim_r <= i_chk_rsp_meta.dim;
    chk_pipe_r[0] <= chk_head;
    for (int k = 1; k < CHK_PIPE; k++) begin
      chk_pipe_r[k] <= chk_pipe_r[k-1];
    end
  end

  // descriptor write, registered so the readers can yield to it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_we_r <= 1'b0;
    end else begin
      desc_we_r <= beat_pop && state_r == ST_FETCH && !bwd;
    end
  end

  // backward descriptors go to the backward walk's own RAM, a job at a time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bdesc_we_r <= 1'b0;
      bbusy_r    <= 1'b0;
    end else begin
      bdesc_we_r <= beat_pop && state_r == ST_FETCH && bwd;
      if (state_r == ST_WALK && bwd && i_bwalk_ready) begin
        bbusy_r <= 1'b1;
      end else if (i_bwalk_done) begin
        bbusy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_pop) begin
      bdesc_addr_r         <= beat_cnt_r[TABLE_W-1:0];
      bdesc_r.table_id     <= beat_table;
      bdesc_r.factors      <= i_beat_data[TD_FACTORS_BIT];
      bdesc_r.uniq         <= i_beat_data[TD_UNIQ_LSB+:UNIQ_W];
      bdesc_r.offsets      <= i_beat_data[TD_OFFSETS_LSB+2+:WORD_ADDR_W];
      bdesc_r.refs         <= i_beat_data[TD_INDICES_LSB+2+:WORD_ADDR_W];
      bdesc_r.factors_addr <= i_beat_data[TD_WEIGHTS_LSB+2+:WORD_ADDR_W];
      bdesc_r.rows         <= i_beat_data[TD_ROWS_LSB+2+:WORD_ADDR_W];
      bdesc_r.grad_line    <= i_beat_data[TD_GRAD_LSB+6+:LINE_ADDR_W];
      bdesc_r.grad_rows    <= i_beat_data[TD_GROWS_LSB+:32];
      bdesc_r.pitch_log    <= beat_pitch_log;
      bdesc_r.state        <= i_beat_data[TD_STATE_LSB+2+:WORD_ADDR_W];
    end
  end

  assign o_bdesc_we   = bdesc_we_r;
  assign o_bdesc_addr = bdesc_addr_r;
  assign o_bdesc      = bdesc_r;

  // Job order for backward jobs. Records go out and complete in ring order, so a job
  // waits for a count of completions: a backward job for every record before its own,
  // and a job after it for the backward job itself.
  assign jout_fire    = o_jout_valid && i_jout_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jout_cnt_r <= '0;
      done_cnt_r <= '0;
      bwd_open_r <= 1'b0;
      bwd_end_r  <= '0;
      hold_r     <= 1'b0;
      need_r     <= '0;
    end else begin
      jout_cnt_r <= jout_cnt_r + JOB_CNT_W'(jout_fire);
      done_cnt_r <= done_cnt_r + JOB_CNT_W'(i_job_done);
      if (jout_fire && o_jout.kind == JOB_BWD) begin
        bwd_open_r <= 1'b1;
        bwd_end_r  <= jout_cnt_r + 1'b1;
        hold_r     <= 1'b1;
        need_r     <= jout_cnt_r;
      end else begin
        if (jout_fire) begin
          hold_r <= bwd_open_r;
          need_r <= bwd_end_r;
        end
        if (done_cnt_r == bwd_end_r) begin
          bwd_open_r <= 1'b0;
        end
      end
    end
  end

  assign o_walk_hold = hold_r;
  assign o_walk_need = need_r;
  assign o_done_cnt  = done_cnt_r;

  always_ff @(posedge i_clk) begin
    if (beat_pop) begin
      desc_addr_r    <= {half_r, beat_cnt_r[TABLE_W-1:0]};
      desc_table_r   <= beat_table;
      desc_pool_r    <= beat_pool;
      desc_offsets_r <= i_beat_data[TD_OFFSETS_LSB+2+:WORD_ADDR_W];
      desc_indices_r <= i_beat_data[TD_INDICES_LSB+2+:WORD_ADDR_W];
      desc_weights_r <= i_beat_data[TD_WEIGHTS_LSB+2+:WORD_ADDR_W];
    end
  end

  assign o_desc_we      = desc_we_r;
  assign o_desc_addr    = desc_addr_r;
  assign o_desc_table   = desc_table_r;
  assign o_desc_pool    = desc_pool_r;
  assign o_desc_offsets = desc_offsets_r;
  assign o_desc_indices = desc_indices_r;
  assign o_desc_weights = desc_weights_r;

  // job record and log entry
  always_comb begin
    o_jout             = '0;
    o_jout.tag         = job_r.tag;
    o_jout.omode       = job_r.omode;
    o_jout.irq_en      = job_r.irq_en;
    o_jout.out_addr    = job_r.out_addr;
    o_jout.bitmap_addr = job_r.bitmap_addr;
    o_jout.kind        = walk_r ? job_r.kind : JOB_FWD;
    o_jout.vectors     = walk_r && !bwd ? vectors_r : '0;
    o_jout.err         = err_r;
  end

  assign o_jout_valid = state_r == ST_REPORT;
  assign o_log_valid  = state_r == ST_REPORT && i_jout_ready && err_r != '0;
  always_comb begin
    o_log          = '0;
    o_log.tag      = job_r.tag;
    o_log.table_id = log_table_r;
    o_log.cause    = err_r;
  end

  // The entry is taken only after its table list is checked, so a stop that withdraws
  // the offer earlier leaves the job in the ring. No intake in the first cycle of reset.
  assign o_job_ready   = run_r && state_r == ST_TAKE;
  assign o_walk_valid  = state_r == ST_WALK && !bwd;
  assign o_bwalk_valid = state_r == ST_WALK && bwd;

  always_comb begin
    o_bwalk_job        = '0;
    o_bwalk_job.tag    = job_r.tag;
    o_bwalk_job.copy   = job_r.copy;
    o_bwalk_job.optim  = job_r.optim;
    o_bwalk_job.gfmt   = job_r.gfmt;
    o_bwalk_job.lr     = job_r.lr;
    o_bwalk_job.eps    = job_r.eps;
    o_bwalk_job.tables = job_r.tables;
    o_bwalk_job.need   = need_r;
  end
  assign o_walk_tag    = job_r.tag;
  assign o_walk_copy   = job_r.copy;
  assign o_walk_ofmt   = job_r.ofmt;
  assign o_walk_batch  = job_r.batch;
  assign o_walk_tables = job_r.tables;
  assign o_walk_half   = half_r;

  assign o_idle = state_r == ST_IDLE && !desc_we_r && !bdesc_we_r && !o_chk_valid;

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && !i_req_ready |=> state_r == ST_DROP || (o_req_valid && $stable(
      o_req_addr
  ) && $stable(
      o_req_beats
  )));
  a_jout_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_jout_valid && !i_jout_ready |=> o_jout_valid && $stable(
      o_jout
  ));
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chk_rsp_valid == chk_pipe_valid_r[CHK_PIPE-2]);
  a_beats_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_pop |-> list_reading && beat_cnt_r < job_r.tables);
  a_burst_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid |-> burst != '0 && burst <= BEATS_W'(TLIST_BURST));
  a_taken_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_job_ready && i_job_valid |=> state_r == ST_REPORT);
  a_half_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk_valid |-> !half_busy_r[half_r]);
  a_list_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> i_job_valid);
  a_list_half_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_we |-> !half_busy_r[o_desc_addr[TABLE_W]]);
  a_blist_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bdesc_we |-> !bbusy_r);
  a_bwalk_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bwalk_done |-> bbusy_r);
  a_bwalk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bwalk_valid && !i_bwalk_ready |=> o_bwalk_valid && $stable(
      o_bwalk_job
  ));
  a_done_behind_jout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    JOB_CNT_W'(jout_cnt_r - done_cnt_r) <= JOB_CNT_W'(2 * RING_ENTRIES));
  a_bwd_need_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bwalk_valid |-> hold_r && need_r == JOB_CNT_W'(jout_cnt_r - 1'b1));
`endif

endmodule
