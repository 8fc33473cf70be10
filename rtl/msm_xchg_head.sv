module msm_xchg_head
  import msm_pkg::*;
  import msm_xchg_pkg::*;
#(
    parameter  int PART_LINES = XCHG_PART_LINES,
    localparam int PTR_W      = $clog2(PART_LINES),
    localparam int USED_W     = $clog2(PART_LINES + 1),
    localparam int BUF_ADDR_W = INST_W + PTR_W
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [XTIMEOUT_W-1:0] i_timeout,

    // combine requests and responses
    input  logic  i_req_valid,
    output logic  o_req_ready,
    input  xreq_t i_req,
    output logic  o_rsp_valid,
    input  logic  i_rsp_ready,
    output xrsp_t o_rsp,

    // partition events from the receive port
    input logic                i_done_valid,
    input logic [  INST_W-1:0] i_done_src,
    input logic                i_clear_valid,
    input logic [  INST_W-1:0] i_clear_src,
    input logic [   PTR_W-1:0] i_clear_ptr,
    input logic [NUM_INST-1:0] i_sync_ahead,
    input logic [NUM_INST-1:0] i_started_upd,
    input logic [NUM_INST-1:0] i_started_valid,
    input logic [  XSEQ_W-1:0] i_started_seq  [NUM_INST],

    output logic [NUM_INST-1:0] o_started_retire,
    output logic [NUM_INST-1:0] o_fail_valid,
    output logic [XSEQ_W-1:0] o_fail_seq[NUM_INST],

    // packet being read, and lines released
    output logic              o_hold_valid,
    output logic [INST_W-1:0] o_hold_src,
    output logic [ PTR_W-1:0] o_hold_end,
    output logic [USED_W-1:0] o_hold_lines,
    output logic              o_free_valid,
    output logic [INST_W-1:0] o_free_src,
    output logic [USED_W-1:0] o_free_lines,
    output logic              o_free_ret,

    // receive buffer read, data one cycle after the enable
    output logic                  o_rd_en,
    output logic [BUF_ADDR_W-1:0] o_rd_addr,
    input  logic [    LINE_W-1:0] i_rd_data,

    output logic                   o_fail_log_valid,
    output xlog_t                  o_fail_log,
    output logic                   o_sync_log_valid,
    output xlog_t                  o_sync_log,
    output logic                   o_home_wait,
    output logic  [    INST_W-1:0] o_wait_src,
    output logic                   o_timeout,
    output logic  [XEVT_CNT_W-1:0] o_fails,
    output logic                   o_drop
);

  localparam int RSP_DEPTH = 4;

  // partition pointers wrap at their width
  if (PART_LINES != 2 ** PTR_W) begin : g_part_pow2
    $error("PART_LINES must be a power of two");
  end

  localparam int RSP_CNT_W = $clog2(RSP_DEPTH + 3) + 1;
  localparam int REM_W = XLINES_W;

  // request input
  logic  req_head_valid;
  logic  req_pop;
  logic  req_skid_ready;
  xreq_t req_head;

  msm_skid #(
      .WIDTH($bits(xreq_t))
  ) u_req_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_req_valid),
      .o_ready(req_skid_ready),
      .i_data (i_req),
      .o_valid(req_head_valid),
      .i_ready(req_pop),
      .o_data (req_head)
  );

  assign o_req_ready = req_skid_ready && i_rst_n;

  // request in progress, and the home's current job
  logic                 req_active_r;
  // the source mask is kept in todo_r
  /* verilator lint_off UNUSEDSIGNAL */
  xreq_t                req_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [NUM_INST-1:0] todo_r;
  logic                 cur_valid_r;
  logic  [  XSEQ_W-1:0] cur_seq_r;

  assign req_pop = req_head_valid && !req_active_r;

  // per-partition head state, with the head packet's size and end
  logic  [  USED_W-1:0] avail_r      [NUM_INST];
  logic  [  USED_W-1:0] avail_more   [NUM_INST];
  logic  [  USED_W-1:0] avail_less   [NUM_INST];
  logic  [   PTR_W-1:0] rd_ptr_r     [NUM_INST];
  logic  [   PTR_W-1:0] next_ptr_r   [NUM_INST];
  logic  [  USED_W-1:0] lines_one_r  [NUM_INST];
  logic  [NUM_INST-1:0] hdr_valid_r;
  logic  [NUM_INST-1:0] fetch_pend_r;
  // only the sequence, sample, position, length and flags of a cached header are read
  /* verilator lint_off UNUSEDSIGNAL */
  xhdr_t                hdr_r        [NUM_INST];
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [NUM_INST-1:0] fail_valid_r;
  logic  [  XSEQ_W-1:0] fail_seq_r   [NUM_INST];

  // sources with a sync on the way in are left alone
  logic  [NUM_INST-1:0] clear_hit;
  logic  [NUM_INST-1:0] block;

  for (genvar s = 0; s < NUM_INST; s++) begin : g_block
    assign clear_hit[s] = i_clear_valid && i_clear_src == INST_W'(s);
  end

  assign block = i_sync_ahead | clear_hit;

  // per-source checks against the request, registered
  // a flag is used only once its inputs have held still for a cycle
  logic [NUM_INST-1:0] f_older_r;
  logic [NUM_INST-1:0] f_same_r;
  logic [NUM_INST-1:0] f_match_r;
  logic [NUM_INST-1:0] f_failreq_r;
  logic [NUM_INST-1:0] f_st_newer_r;
  logic [NUM_INST-1:0] f_st_same_r;
  logic [NUM_INST-1:0] f_bg_r;
  logic [NUM_INST-1:0] fresh_r;
  logic [NUM_INST-1:0] change;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_INST; s++) begin
      f_older_r[s] <= seq_older(hdr_r[s].seq, req_r.seq);
      f_same_r[s] <= hdr_r[s].seq == req_r.seq;
      f_match_r[s] <= hdr_r[s].sample == req_r.sample && hdr_r[s].tpos == req_r.tpos
          && (hdr_r[s].empty || hdr_r[s].poison || hdr_r[s].lines == req_r.lines);
      f_failreq_r[s] <= fail_valid_r[s] && fail_seq_r[s] == req_r.seq;
      f_st_newer_r[s] <= i_started_valid[s] && seq_older(req_r.seq, i_started_seq[s]);
      f_st_same_r[s] <= i_started_valid[s] && i_started_seq[s] == req_r.seq;
      f_bg_r[s] <= (cur_valid_r && seq_older(
          hdr_r[s].seq, cur_seq_r
      )) || (fail_valid_r[s] && fail_seq_r[s] == hdr_r[s].seq);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
    end else begin
      fresh_r <= ~change;
    end
  end

  // failures and starts older than a newly taken request are retired, so
  // that neither is read backwards once the numbers wrap, starts a cycle
  // later against the start then held
  logic [NUM_INST-1:0] fail_retire;
  logic [NUM_INST-1:0] start_retire;
  logic                retire_r;
  logic [  XSEQ_W-1:0] retire_seq_r;

  for (genvar s = 0; s < NUM_INST; s++) begin : g_retire
    assign fail_retire[s]  = seq_older(fail_seq_r[s], req_head.seq);
    assign start_retire[s] = i_started_valid[s] && seq_older(i_started_seq[s], retire_seq_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_r <= 1'b0;
    end else begin
      retire_r <= req_pop;
    end
    retire_seq_r <= req_head.seq;
  end

  assign o_started_retire = retire_r ? start_retire : '0;

  // current source, and the one after it found ahead
  logic [  INST_W-1:0] cs_r;
  logic [NUM_INST-1:0] cs_hot;
  logic                last_src;
  logic [  INST_W-1:0] cs_after;
  logic [  INST_W-1:0] cs_first;

  always_comb begin
    cs_after = '0;
    cs_first = '0;
    for (int s = NUM_INST - 1; s >= 0; s--) begin
      if (todo_r[s] && !cs_hot[s]) begin
        cs_after = INST_W'(s);
      end
      if (req_head.sources[s]) begin
        cs_first = INST_W'(s);
      end
    end
  end

  assign cs_hot   = NUM_INST'(1) << cs_r;
  assign last_src = (todo_r & ~cs_hot) == '0;

  // response queue and the beats on their way to it
  logic                  rsp_push;
  xrsp_t                 rsp_push_data;
  logic                  rsp_push_ready;
  logic                  rsp_pop_valid;
  logic  [RSP_CNT_W-1:0] rsp_count;
  logic                  p1_rsp_r;
  logic                  p2_rsp_r;
  logic                  rsp_credit;

  assign rsp_credit = RSP_CNT_W'(rsp_count) + RSP_CNT_W'(p1_rsp_r) + RSP_CNT_W'(p2_rsp_r)
      < RSP_CNT_W'(RSP_DEPTH);

  // data reads of the packet being consumed
  logic              cons_active_r;
  logic [INST_W-1:0] cons_src_r;
  logic [ PTR_W-1:0] cons_addr_r;
  logic [ REM_W-1:0] cons_left_r;
  logic              cons_first_r;
  logic              cons_done_r;
  logic [USED_W-1:0] cons_lines_r;
  logic [ PTR_W-1:0] cons_end_r;
  logic              cons_void_r;
  logic              cons_issue;
  logic              cons_last;

  assign cons_issue   = cons_active_r && rsp_credit;
  assign cons_last    = cons_issue && cons_left_r == REM_W'(1);

  assign o_hold_valid = cons_active_r;
  assign o_hold_src   = cons_src_r;
  assign o_hold_end   = cons_end_r;
  assign o_hold_lines = cons_lines_r;

  // the head rules for the current source
  logic                h;
  logic                empty_part;
  logic                can_decide;
  logic                d_fail_req;
  logic                d_old;
  logic                d_use;
  logic                d_mismatch;
  logic                d_newer;
  logic                d_timeout;
  logic                d_data;
  logic                d_beat;
  logic                d_take;
  logic                d_fail;
  logic                timed_wait;
  logic                waiting;
  logic                at_limit_r;
  logic                limit_on_r;
  logic [XLINES_W-1:0] cs_lines;
  logic                cs_empty;
  logic                cs_poison;

  assign cs_lines   = hdr_r[cs_r].lines;
  assign cs_empty   = hdr_r[cs_r].empty;
  assign cs_poison  = hdr_r[cs_r].poison;
  assign h          = hdr_valid_r[cs_r];
  assign empty_part = !h && avail_r[cs_r] == '0;
  assign can_decide = req_active_r && !cons_active_r && fresh_r[cs_r] && !block[cs_r];

  always_comb begin
    d_fail_req = 1'b0;
    d_old      = 1'b0;
    d_use      = 1'b0;
    d_mismatch = 1'b0;
    d_newer    = 1'b0;
    d_timeout  = 1'b0;
    if (f_failreq_r[cs_r]) begin
      d_fail_req = 1'b1;
    end else if (h && f_older_r[cs_r]) begin
      d_old = 1'b1;
    end else if (h && f_same_r[cs_r] && f_match_r[cs_r]) begin
      d_use = 1'b1;
    end else if (h && f_same_r[cs_r]) begin
      d_mismatch = 1'b1;
    end else if (h || (empty_part && f_st_newer_r[cs_r])) begin
      d_newer = 1'b1;
    end else if (empty_part && f_st_same_r[cs_r] && at_limit_r) begin
      d_timeout = 1'b1;
    end
  end

  assign timed_wait = req_active_r && !cons_active_r && empty_part && !f_failreq_r[cs_r]
      && !f_st_newer_r[cs_r] && f_st_same_r[cs_r] && limit_on_r;
  assign waiting = req_active_r && !cons_active_r && empty_part && !f_failreq_r[cs_r];

  // a decision that answers at once needs room for its beat
  logic act;
  logic act_fail;

  assign d_data   = d_use && !cs_empty && !cs_poison;
  assign d_fail   = d_mismatch || d_newer || d_timeout;
  assign d_beat   = d_fail_req || d_fail || (d_use && !d_data);
  assign d_take   = d_old || d_use || d_mismatch;
  assign act      = can_decide && (d_old || d_data || (d_beat && rsp_credit));
  assign act_fail = act && d_fail;

  // wait on a source that has started the job, the count saturating and
  // compared with the limit less one
  logic [XTIMEOUT_W-1:0] wait_count_r;
  logic [XTIMEOUT_W-1:0] limit_r;
  logic [XTIMEOUT_W-1:0] limit_less_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r      <= '0;
      limit_on_r   <= 1'b0;
      limit_less_r <= '0;
    end else begin
      limit_r      <= i_timeout;
      limit_on_r   <= limit_r != '0;
      limit_less_r <= limit_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_count_r <= '0;
      at_limit_r   <= 1'b0;
    end else if (!timed_wait || act || req_pop) begin
      wait_count_r <= '0;
      at_limit_r   <= 1'b0;
    end else if (fresh_r[cs_r]) begin
      if (wait_count_r != '1) begin
        wait_count_r <= wait_count_r + 1'b1;
      end
      at_limit_r <= wait_count_r >= limit_less_r;
    end
  end

  // background drain of stale and failed packets while no decision acts
  logic [NUM_INST-1:0] bg_cand;
  logic                bg;
  logic [  INST_W-1:0] bg_src;

  assign bg_cand = f_bg_r & fresh_r & hdr_valid_r & ~block;

  always_comb begin
    bg_src = '0;
    for (int s = NUM_INST - 1; s >= 0; s--) begin
      if (bg_cand[s]) begin
        bg_src = INST_W'(s);
      end
    end
  end

  assign bg = bg_cand != '0 && !act && !cons_last;

  // header fetch while the data reads leave the port free
  logic [NUM_INST-1:0] fetch_cand;
  logic                fetch;
  logic [  INST_W-1:0] fetch_src;

  for (genvar s = 0; s < NUM_INST; s++) begin : g_fetch
    assign fetch_cand[s] = !hdr_valid_r[s] && !fetch_pend_r[s] && avail_r[s] != '0 && !block[s];
  end

  always_comb begin
    fetch_src = '0;
    for (int s = NUM_INST - 1; s >= 0; s--) begin
      if (fetch_cand[s]) begin
        fetch_src = INST_W'(s);
      end
    end
  end

  assign fetch     = fetch_cand != '0 && !cons_issue;

  assign o_rd_en   = cons_issue || fetch;
  assign o_rd_addr = cons_issue ? {cons_src_r, cons_addr_r} : {fetch_src, rd_ptr_r[fetch_src]};

  // take the head packet of a source
  logic                take;
  logic [  INST_W-1:0] take_src;
  logic [  USED_W-1:0] take_lines;
  logic [NUM_INST-1:0] take_hit;

  assign take       = (act && d_take) || bg;
  assign take_src   = bg ? bg_src : cs_r;
  assign take_lines = lines_one_r[take_src];
  assign take_hit   = (act && d_take ? cs_hot : '0) | (bg ? NUM_INST'(1) << bg_src : '0);

  // read pipeline: issue, RAM output, registered data
  logic               p1_valid_r;
  logic  [INST_W-1:0] p1_src_r;
  xrsp_t              p1_beat_r;
  logic               p1_read_r;
  logic               p2_valid_r;
  logic               p2_void_r;
  logic  [INST_W-1:0] p2_src_r;
  xrsp_t              p2_beat_r;
  logic               p2_read_r;
  logic  [LINE_W-1:0] rdata_r;
  xrsp_t              p0_beat;
  logic               p2_load;

  always_comb begin
    p0_beat        = '0;
    p0_beat.src    = cons_issue ? cons_src_r : cs_r;
    p0_beat.first  = cons_issue ? cons_first_r : 1'b1;
    p0_beat.last   = cons_issue ? cons_left_r == REM_W'(1) : 1'b1;
    p0_beat.done   = cons_issue ? cons_left_r == REM_W'(1) && cons_done_r : last_src;
    p0_beat.empty  = !cons_issue && d_use && cs_empty && !cs_poison;
    p0_beat.poison = !cons_issue && d_use && cs_poison;
    p0_beat.fail   = !cons_issue && (d_fail_req || d_fail);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
      p1_rsp_r   <= 1'b0;
      p1_read_r  <= 1'b0;
      p2_valid_r <= 1'b0;
      p2_rsp_r   <= 1'b0;
      p2_read_r  <= 1'b0;
      p2_void_r  <= 1'b0;
    end else begin
      p1_valid_r <= fetch;
      p1_rsp_r   <= cons_issue || (act && d_beat);
      p1_read_r  <= cons_issue;
      p2_valid_r <= p1_valid_r;
      p2_rsp_r   <= p1_rsp_r;
      p2_read_r  <= p1_read_r;
      p2_void_r  <= clear_hit[p1_src_r];
    end
  end

  always_ff @(posedge i_clk) begin
    p1_src_r  <= fetch_src;
    p1_beat_r <= p0_beat;
    p2_src_r  <= p1_src_r;
    p2_beat_r <= p1_beat_r;
    if (p1_valid_r || p1_read_r) begin
      rdata_r <= i_rd_data;
    end
  end

  // a fetched header lands unless its partition was cleared on the way
  xhdr_t p2_hdr;

  assign p2_load = p2_valid_r && !p2_void_r && !clear_hit[p2_src_r];
  assign p2_hdr  = xhdr_t'(rdata_r[XHDR_W-1:0]);

  always_comb begin
    rsp_push_data      = p2_beat_r;
    rsp_push_data.data = p2_read_r ? rdata_r : '0;
  end

  assign rsp_push = p2_rsp_r;

  msm_fifo #(
      .WIDTH($bits(xrsp_t)),
      .DEPTH(RSP_DEPTH)
  ) u_rsp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(rsp_push),
      .o_push_ready(rsp_push_ready),
      .i_push_data (rsp_push_data),
      .o_pop_valid (rsp_pop_valid),
      .i_pop_ready (i_rsp_ready),
      .o_pop_data  (o_rsp),
      .o_count     (rsp_count)
  );

  assign o_rsp_valid = rsp_pop_valid && i_rst_n;

  // a sync is logged every time but fails its source once per job
  logic sync_fail;

  assign sync_fail = i_clear_valid && cur_valid_r
      && !(fail_valid_r[i_clear_src] && fail_seq_r[i_clear_src] == cur_seq_r);

  // what changes a source's flags
  for (genvar s = 0; s < NUM_INST; s++) begin : g_change
    assign change[s] = req_pop || clear_hit[s] || i_started_upd[s]
        || take_hit[s] || (p2_load && p2_src_r == INST_W'(s))
        || (act_fail && cs_r == INST_W'(s));
  end

  for (genvar s = 0; s < NUM_INST; s++) begin : g_avail
    assign avail_more[s] = avail_r[s] + USED_W'(i_done_valid && i_done_src == INST_W'(s));
    assign avail_less[s] = avail_more[s] - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cs_r <= '0;
    end else if (req_pop) begin
      cs_r <= cs_first;
    end else if (act && !d_old) begin
      cs_r <= cs_after;
    end
  end

  // request, partition and failure state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_active_r  <= 1'b0;
      todo_r        <= '0;
      cur_valid_r   <= 1'b0;
      hdr_valid_r   <= '0;
      fetch_pend_r  <= '0;
      fail_valid_r  <= '0;
      cons_active_r <= 1'b0;
      for (int s = 0; s < NUM_INST; s++) begin
        avail_r[s]  <= '0;
        rd_ptr_r[s] <= '0;
      end
    end else begin
      if (req_pop) begin
        req_active_r <= req_head.sources != '0;
        todo_r       <= req_head.sources;
        cur_valid_r  <= 1'b1;
        fail_valid_r <= fail_valid_r & ~fail_retire;
      end

      if (act && !d_old) begin
        todo_r[cs_r] <= 1'b0;
        if (last_src) begin
          req_active_r <= 1'b0;
        end
      end

      if (act_fail) begin
        fail_valid_r[cs_r] <= 1'b1;
      end
      if (sync_fail) begin
        fail_valid_r[i_clear_src] <= 1'b1;
      end

      if (fetch) begin
        fetch_pend_r[fetch_src] <= 1'b1;
      end
      if (p2_load) begin
        fetch_pend_r[p2_src_r] <= 1'b0;
        hdr_valid_r[p2_src_r]  <= 1'b1;
      end

      for (int s = 0; s < NUM_INST; s++) begin
        if (clear_hit[s]) begin
          avail_r[s]      <= '0;
          rd_ptr_r[s]     <= i_clear_ptr;
          hdr_valid_r[s]  <= 1'b0;
          fetch_pend_r[s] <= 1'b0;
        end else begin
          avail_r[s] <= take_hit[s] ? avail_less[s] : avail_more[s];
          if (take_hit[s]) begin
            rd_ptr_r[s]    <= next_ptr_r[s];
            hdr_valid_r[s] <= 1'b0;
          end
        end
      end

      if (cons_last) begin
        cons_active_r <= 1'b0;
      end
      if (act && d_data) begin
        cons_active_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_pop) begin
      req_r     <= req_head;
      cur_seq_r <= req_head.seq;
    end
    if (act_fail) begin
      fail_seq_r[cs_r] <= req_r.seq;
    end
    if (sync_fail) begin
      fail_seq_r[i_clear_src] <= cur_seq_r;
    end
    if (p2_load) begin
      hdr_r[p2_src_r]       <= p2_hdr;
      lines_one_r[p2_src_r] <= USED_W'(p2_hdr.lines) + 1'b1;
      next_ptr_r[p2_src_r]  <= rd_ptr_r[p2_src_r] + PTR_W'(p2_hdr.lines) + 1'b1;
    end
  end

  // consume: data lines one a cycle as the response queue has room
  always_ff @(posedge i_clk) begin
    if (act && d_data) begin
      cons_src_r   <= cs_r;
      cons_addr_r  <= rd_ptr_r[cs_r] + 1'b1;
      cons_left_r  <= cs_lines;
      cons_first_r <= 1'b1;
      cons_done_r  <= last_src;
      cons_lines_r <= take_lines;
      cons_end_r   <= next_ptr_r[cs_r];
    end else if (cons_issue) begin
      cons_addr_r  <= cons_addr_r + 1'b1;
      cons_left_r  <= cons_left_r - 1'b1;
      cons_first_r <= 1'b0;
    end
  end

  // a clear of the source being read keeps its lines from the credit return
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (act && d_data)) begin
      cons_void_r <= 1'b0;
    end else if (cons_active_r && clear_hit[cons_src_r]) begin
      cons_void_r <= 1'b1;
    end
  end

  // released lines: the last read of a packet, a drop, or a one-beat answer
  logic              free_r;
  logic [INST_W-1:0] free_src_r;
  logic [USED_W-1:0] free_lines_r;
  logic              free_ret_r;
  logic              free_now;

  assign free_now = cons_last || (take && !(act && d_data));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= 1'b0;
    end else begin
      free_r <= free_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cons_last) begin
      free_src_r   <= cons_src_r;
      free_lines_r <= cons_lines_r;
      free_ret_r   <= !cons_void_r && !clear_hit[cons_src_r];
    end else begin
      free_src_r   <= take_src;
      free_lines_r <= take_lines;
      free_ret_r   <= 1'b1;
    end
  end

  assign o_free_valid = free_r;
  assign o_free_src   = free_src_r;
  assign o_free_lines = free_lines_r;
  assign o_free_ret   = free_ret_r;
  assign o_fail_valid = fail_valid_r;
  assign o_fail_seq   = fail_seq_r;

  // logs and events
  logic                         fail_log_r;
  xlog_t                        fail_log_data_r;
  logic                         sync_log_r;
  xlog_t                        sync_log_data_r;
  logic                         home_wait_r;
  logic        [    INST_W-1:0] wait_src_r;
  logic                         timeout_r;
  logic        [XEVT_CNT_W-1:0] fails_r;
  logic                         drop_r;
  xlog_cause_e                  fail_cause;

  assign fail_cause = d_timeout ? XL_TIMEOUT : d_mismatch ? XL_MISMATCH : XL_NEWER;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_log_r  <= 1'b0;
      sync_log_r  <= 1'b0;
      home_wait_r <= 1'b0;
      timeout_r   <= 1'b0;
      fails_r     <= '0;
      drop_r      <= 1'b0;
      wait_src_r  <= '0;
    end else begin
      wait_src_r  <= cs_r;
      fail_log_r  <= act_fail;
      sync_log_r  <= i_clear_valid;
      home_wait_r <= waiting;
      timeout_r   <= act && d_timeout;
      fails_r     <= XEVT_CNT_W'(act_fail) + XEVT_CNT_W'(sync_fail);
      drop_r      <= (act && (d_old || d_mismatch)) || bg;
    end
  end

  always_ff @(posedge i_clk) begin
    fail_log_data_r.cause  <= fail_cause;
    fail_log_data_r.src    <= cs_r;
    fail_log_data_r.seq    <= req_r.seq;
    fail_log_data_r.sample <= req_r.sample;
    fail_log_data_r.tpos   <= req_r.tpos;
    sync_log_data_r.cause  <= XL_SYNC;
    sync_log_data_r.src    <= i_clear_src;
    sync_log_data_r.seq    <= cur_valid_r ? cur_seq_r : '0;
    sync_log_data_r.sample <= '0;
    sync_log_data_r.tpos   <= '0;
  end

  assign o_fail_log_valid = fail_log_r;
  assign o_fail_log       = fail_log_data_r;
  assign o_sync_log_valid = sync_log_r;
  assign o_sync_log       = sync_log_data_r;
  assign o_home_wait      = home_wait_r;
  assign o_wait_src       = wait_src_r;
  assign o_timeout        = timeout_r;
  assign o_fails          = fails_r;
  assign o_drop           = drop_r;

`ifndef SYNTHESIS
  logic [RSP_CNT_W-1:0] rsp_in_flight;

  assign rsp_in_flight = RSP_CNT_W'(rsp_count) + RSP_CNT_W'(p1_rsp_r) + RSP_CNT_W'(p2_rsp_r);

  a_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_push |-> rsp_push_ready);
  a_rsp_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_in_flight <= RSP_CNT_W'(RSP_DEPTH));
  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ));
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ));
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(p1_valid_r && p1_read_r));
  a_take_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> hdr_valid_r[take_src] && avail_r[take_src] != '0 && !block[take_src]);
  a_fetch_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch |-> !hdr_valid_r[fetch_src] && !fetch_pend_r[fetch_src]);
  a_cons_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    act && d_data |-> cs_lines != '0 && cs_lines <= XLINES_W'(MAX_ROW_LINES));
  a_decide_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act |-> !cons_active_r);
  a_no_self :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(p2_load && hdr_valid_r[p2_src_r]));

  for (genvar s = 0; s < NUM_INST; s++) begin : g_src_assert
    a_avail_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) avail_r[s] <= USED_W'(PART_LINES));
    a_hdr_complete :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_valid_r[s] |-> avail_r[s] != '0);
  end

  // response framing: sources in ascending order, done on the last beat only
  logic              rsp_open_r;
  logic [INST_W-1:0] rsp_src_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_open_r <= 1'b0;
    end else if (rsp_push) begin
      rsp_open_r <= !rsp_push_data.last;
    end
    if (rsp_push) begin
      rsp_src_r <= rsp_push_data.src;
    end
  end

  a_rsp_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_push |-> rsp_push_data.first == !rsp_open_r);
  a_rsp_same_src :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_push && rsp_open_r |-> rsp_push_data.src == rsp_src_r);
  a_rsp_done_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_push && rsp_push_data.done |-> rsp_push_data.last);
  a_rsp_one_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_push |-> $onehot0(
      {rsp_push_data.fail, rsp_push_data.empty, rsp_push_data.poison}
  ));

  c_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) act && d_timeout);
  c_mismatch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) act && d_mismatch);
  c_background :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bg);
  c_void :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cons_last && cons_void_r);
`endif

endmodule
