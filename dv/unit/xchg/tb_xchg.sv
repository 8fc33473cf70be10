module tb_xchg;
  import msm_pkg::*;
  import msm_xchg_pkg::*;

  localparam int SLOTS = NUM_INST;
  localparam int PART = XCHG_PART_LINES;
  localparam int MAX_LINES = 16;
  localparam int MAX_JOBS = 12;
  localparam int MAX_TABLES = 6;
  localparam int SEQ_SPAN = 1 << XSEQ_W;

  // a pipeline allowance between an event at a port and its effect at another
  localparam int LAG = 8;
  localparam int SENT_LAG = 2;
  localparam int QUIET_CYCLES = 300;

  localparam int K_PARTIAL = 0;
  localparam int K_CREDIT = 1;
  localparam int K_MARKER = 2;
  localparam int K_SYNC = 3;

  localparam int A_DATA = 0;
  localparam int A_EMPTY = 1;
  localparam int A_POISON = 2;
  localparam int A_FAIL = 3;

  localparam int C_NONE = -1;
  localparam int C_TIMEOUT = int'(XL_TIMEOUT);
  localparam int C_MISMATCH = int'(XL_MISMATCH);
  localparam int C_NEWER = int'(XL_NEWER);
  localparam int C_SYNC = int'(XL_SYNC);
  localparam int C_OVERFLOW = int'(XL_OVERFLOW);
  localparam int C_CUT = int'(XL_CUT);

  // receive modes of an open packet
  localparam int RX_WRITE = 0;
  localparam int RX_DISCARD = 1;
  localparam int RX_OVERFLOW = 2;

  // model decisions
  localparam int D_CONSUME = 0;
  localparam int D_FAIL = 1;
  localparam int D_WAIT = 2;
  localparam int D_WAIT_TIMED = 3;

  typedef struct {
    bit marker;
    int dest;
    int seq;
    int sample;
    int tpos;
    int lines;
    bit empty;
    bit poison;
    int base;
    int job;
    int dim;
  } item_t;

  typedef struct {
    int seq;
    int sample;
    int tpos;
    int sources;
    int lines;
    int job;
    int dim;
  } request_t;

  typedef struct {
    int index;
    int accepted;
  } accepted_t;

  // a packet in a home's partition
  typedef struct {
    int  uid;
    int  seq;
    int  sample;
    int  tpos;
    int  lines;
    bit  empty;
    bit  poison;
    int  base;
    int  got;
    bit  complete;
    int  done;
    bit  stale;
  } record_t;

  typedef struct {
    logic [LINE_W-1:0] data;
    logic              user;
    logic              last;
    logic [INST_W-1:0] tid;
    logic [INST_W-1:0] dest;
    int                ready;
    int                epoch;
    bit                counted;
  } beat_t;

  typedef struct {
    int cause;
    int alt_causes;
    int src;
    int seq;
    bit seq_known;
    int sample;
    int tpos;
    bit pos_known;
    int at;
  } logrec_t;

  typedef struct {
    int job;
    int sample;
    int tpos;
    int src;
    int answer;
    int cause;
  } outcome_t;

  typedef struct {
    int seq;
    int samples;
    int sample_base;
    int tables;
    bit sharded[MAX_TABLES];
    int home[MAX_TABLES];
    int members[MAX_TABLES];
    int lines[MAX_TABLES];
    int dim[MAX_TABLES];
  } job_t;

  logic                 clk;
  logic                 rst_n       [SLOTS];
  logic [ INST_W-1:0]   inst_id     [SLOTS];
  xcfg_t                cfg         [SLOTS];
  logic                 mem_valid   [SLOTS];
  logic                 mem_ready   [SLOTS];
  xmem_t                mem         [SLOTS];
  logic                 mem_sent    [SLOTS];
  logic                 req_valid   [SLOTS];
  logic                 req_ready   [SLOTS];
  xreq_t                req         [SLOTS];
  logic                 rsp_valid   [SLOTS];
  logic                 rsp_ready   [SLOTS];
  xrsp_t                rsp         [SLOTS];
  logic [ LINE_W-1:0]   m_tdata     [SLOTS];
  logic [ INST_W-1:0]   m_tdest     [SLOTS];
  logic [ INST_W-1:0]   m_tid       [SLOTS];
  logic                 m_tlast     [SLOTS];
  logic                 m_tuser     [SLOTS];
  logic                 m_tvalid    [SLOTS];
  logic                 m_tready    [SLOTS];
  logic [ LINE_W-1:0]   s_tdata     [SLOTS];
  logic [ INST_W-1:0]   s_tdest     [SLOTS];
  logic [ INST_W-1:0]   s_tid       [SLOTS];
  logic                 s_tlast     [SLOTS];
  logic                 s_tuser     [SLOTS];
  logic                 s_tvalid    [SLOTS];
  logic                 s_tready    [SLOTS];
  xevt_t                evt         [SLOTS];
  logic                 log_valid   [SLOTS];
  xlog_t                log_rec     [SLOTS];
  xstat_t               status      [SLOTS];
  logic                 idle        [SLOTS];

  for (genvar g = 0; g < SLOTS; g++) begin : g_inst
    msm_xchg #(
        .PART_LINES(PART)
    ) dut (
        .i_clk              (clk),
        .i_rst_n            (rst_n[g]),
        .i_instance_id      (inst_id[g]),
        .i_cfg              (cfg[g]),
        .i_mem_valid        (mem_valid[g]),
        .o_mem_ready        (mem_ready[g]),
        .i_mem              (mem[g]),
        .o_mem_sent         (mem_sent[g]),
        .i_req_valid        (req_valid[g]),
        .o_req_ready        (req_ready[g]),
        .i_req              (req[g]),
        .o_rsp_valid        (rsp_valid[g]),
        .i_rsp_ready        (rsp_ready[g]),
        .o_rsp              (rsp[g]),
        .m_axis_xchg_tdata  (m_tdata[g]),
        .m_axis_xchg_tdest  (m_tdest[g]),
        .m_axis_xchg_tid    (m_tid[g]),
        .m_axis_xchg_tlast  (m_tlast[g]),
        .m_axis_xchg_tuser  (m_tuser[g]),
        .m_axis_xchg_tvalid (m_tvalid[g]),
        .m_axis_xchg_tready (m_tready[g]),
        .s_axis_xchg_tdata  (s_tdata[g]),
        .s_axis_xchg_tdest  (s_tdest[g]),
        .s_axis_xchg_tid    (s_tid[g]),
        .s_axis_xchg_tlast  (s_tlast[g]),
        .s_axis_xchg_tuser  (s_tuser[g]),
        .s_axis_xchg_tvalid (s_tvalid[g]),
        .s_axis_xchg_tready (s_tready[g]),
        .o_evt              (evt[g]),
        .o_log_valid        (log_valid[g]),
        .o_log              (log_rec[g]),
        .o_status           (status[g]),
        .o_idle             (idle[g])
    );
  end

  initial clk = 1'b0;
  always #5 clk = !clk;

  // group
  int n_inst;
  bit active[SLOTS];
  int id_of[SLOTS];
  int slot_of[SLOTS];
  int cycle;
  int errors;
  string test_name;

  // scenario
  job_t jobs[MAX_JOBS];
  int n_jobs;
  int order[SLOTS][$];
  item_t items[SLOTS][$];
  request_t requests[SLOTS][$];
  logic [LINE_W-1:0] pool[$];

  // test controls, written by the sequencer on the falling edge
  bit rst_req[SLOTS];
  bit enable_req[SLOTS];
  int timeout_cfg[SLOTS];
  int item_pos[SLOTS];
  int item_xfer[SLOTS];
  int item_stop[SLOTS];
  int req_pos[SLOTS];
  int req_stop[SLOTS];
  int p_item[SLOTS];
  int p_req[SLOTS];
  int p_rsp[SLOTS];
  int p_mready[SLOTS];
  int p_svalid;
  int lat_min;
  int lat_max;
  bit hold_pair[SLOTS][SLOTS];
  int cut_item[SLOTS];
  int cut_beats[SLOTS];
  bit cut_stalled[SLOTS];

  // network
  beat_t netq[SLOTS][SLOTS][$];
  int pair_last_ready[SLOTS][SLOTS];
  int pair_epoch[SLOTS][SLOTS];
  int pair_current[SLOTS][SLOTS];
  int send_latency[SLOTS];
  bit pres_valid[SLOTS];
  beat_t pres[SLOTS];
  int pres_src[SLOTS];
  int net_activity;

  // sender side, by sending slot
  int exp_pair[SLOTS][SLOTS][$];
  int bag_order[SLOTS][$];
  int sent_done[SLOTS][$];
  int item_got[SLOTS][$];
  int marker_left[SLOTS][$];
  int accepted_items[SLOTS];
  int completed_items[SLOTS];
  int outstanding_prev[SLOTS];
  bit wire_open_prev[SLOTS];
  bit w_open[SLOTS];
  int w_item[SLOTS];
  int w_dest[SLOTS];
  int w_beat[SLOTS];
  int w_lines[SLOTS];
  bit has_synced[SLOTS][SLOTS];
  bit answered[SLOTS][SLOTS];
  bit answer_pending[SLOTS][SLOTS];
  bit enable_pending[SLOTS][SLOTS];
  bit enable_seen[SLOTS];
  int credit[SLOTS][SLOTS];
  int credit_short_at[SLOTS];
  int return_at[SLOTS][SLOTS][$];
  int return_lines[SLOTS][SLOTS][$];
  int inflight[SLOTS][SLOTS];
  int ret_inflight[SLOTS][SLOTS];
  int syncs_inflight[SLOTS][SLOTS];
  int pkts_sent[SLOTS];
  int beats_sent[SLOTS];
  int pkts_sent_kind[SLOTS][4];

  // receiver side (home model), by receiving slot and source slot
  bit synced_at[SLOTS][SLOTS];
  record_t part[SLOTS][SLOTS][$];
  bit rx_open[SLOTS][SLOTS];
  int rx_mode[SLOTS][SLOTS];
  int rx_left[SLOTS][SLOTS];
  int held[SLOTS][SLOTS];
  bit started_valid[SLOTS][SLOTS];
  int started[SLOTS][SLOTS];
  int started_time[SLOTS][SLOTS];
  int started_log_seq[SLOTS][SLOTS][$];
  int started_log_time[SLOTS][SLOTS][$];
  bit failed_valid[SLOTS][SLOTS];
  int failed_seq[SLOTS][SLOTS];
  bit current_valid[SLOTS];
  bit accepted_valid[SLOTS];
  int accepted_newest[SLOTS];
  int rsp_prev_done[SLOTS];
  int current_recent[SLOTS];
  accepted_t req_q[SLOTS][$];
  int rsp_src_index[SLOTS];
  int rsp_beat[SLOTS];
  int rsp_answer[SLOTS];
  int rsp_lines[SLOTS];
  int rsp_base[SLOTS];
  int rsp_uid[SLOTS];
  int next_uid;
  int rsp_since[SLOTS];
  bit rsp_pending_prev[SLOTS];
  xrsp_t rsp_prev[SLOTS];
  bit m_pending_prev[SLOTS];
  logic [LINE_W-1:0] m_data_prev[SLOTS];
  logic [INST_W-1:0] m_dest_prev[SLOTS];
  logic [INST_W-1:0] m_tid_prev[SLOTS];
  logic m_last_prev[SLOTS];
  logic m_user_prev[SLOTS];
  bit rst_prev[SLOTS];
  outcome_t outcomes[SLOTS][$];
  logrec_t exp_logs[SLOTS][$];
  logrec_t seen_logs[SLOTS][$];

  // expected and seen event counts of the current life of each instance
  int x_pkt_recv[SLOTS];
  int x_beat_recv[SLOTS];
  int x_timeouts[SLOTS];
  int x_failures[SLOTS];
  int x_syncs[SLOTS];
  int x_drops[SLOTS];
  int e_pkt_sent[SLOTS];
  int e_beat_sent[SLOTS];
  int e_pkt_recv[SLOTS];
  int e_beat_recv[SLOTS];
  int e_home_wait[SLOTS];
  int e_credit_wait[SLOTS];
  int e_timeouts[SLOTS];
  int e_failures[SLOTS];
  int e_syncs[SLOTS];
  int e_drops[SLOTS];
  int overflows[SLOTS];
  int cuts[SLOTS];
  int req_busy_at[SLOTS];
  int timeout_wait[SLOTS][SLOTS];
  int timeout_wait_late[SLOTS][SLOTS];
  int rate_first;
  int rate_last;
  bit rate_check;
  int rsp_last_beat[SLOTS];
  bit trace;

  // sums over the whole run for the summary line
  int total_rsp_beats;
  int total_fail_answers;
  int total_pkts;
  int first_cycle_beats;

  task automatic fail(string message);
    errors++;
    if (errors <= 40) $display("error at cycle %0d (%s): %s", cycle, test_name, message);
  endtask

  // serial sequence arithmetic
  function automatic bit older(int a, int b);
    int diff;
    diff = (b - a) & (SEQ_SPAN - 1);
    return diff != 0 && diff < SEQ_SPAN / 2;
  endfunction

  function automatic int ones(int mask);
    int n;
    n = 0;
    for (int i = 0; i < 32; i++) if (mask[i]) n++;
    return n;
  endfunction

  function automatic int peers_of(int s);
    int mask;
    mask = 0;
    for (int d = 0; d < SLOTS; d++) if (active[d] && d != s) mask |= 1 << d;
    return mask;
  endfunction

  function automatic int id_mask(int slot_mask);
    int mask;
    mask = 0;
    for (int d = 0; d < SLOTS; d++) if (slot_mask[d]) mask |= 1 << id_of[d];
    return mask;
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] line;
    for (int k = 0; k < LINE_W / 32; k++) line[32*k+:32] = $urandom;
    return line;
  endfunction

  // elements at and above the row length in a partial's last line carry no meaning
  function automatic int meaningful(int dim, int line);
    int n;
    n = dim - MAX_LINES * line;
    return n < 0 ? 0 : n > MAX_LINES ? MAX_LINES : n;
  endfunction

  function automatic bit same_line(logic [LINE_W-1:0] a, logic [LINE_W-1:0] b, int elements);
    for (int k = 0; k < elements; k++) if (a[32*k+:32] != b[32*k+:32]) return 1'b0;
    return 1'b1;
  endfunction

  // header encoding, as the specification places the fields
  function automatic logic [LINE_W-1:0] header(int kind, int src, int dest, int seq, int sample, int tpos,
                                                bit empty, bit poison, int lines, int credits);
    logic [LINE_W-1:0] word;
    word = '0;
    word[1:0] = 2'(kind);
    word[4:2] = 3'(src);
    word[7:5] = 3'(dest);
    word[23:8] = 16'(seq);
    word[47:24] = 24'(sample);
    word[55:48] = 8'(tpos);
    word[56] = empty;
    word[57] = poison;
    word[62:58] = 5'(lines);
    word[71:64] = 8'(credits);
    return word;
  endfunction

  function automatic int h_kind(logic [LINE_W-1:0] w);
    return int'(w[1:0]);
  endfunction
  function automatic int h_src(logic [LINE_W-1:0] w);
    return int'(w[4:2]);
  endfunction
  function automatic int h_dest(logic [LINE_W-1:0] w);
    return int'(w[7:5]);
  endfunction
  function automatic int h_seq(logic [LINE_W-1:0] w);
    return int'(w[23:8]);
  endfunction
  function automatic int h_sample(logic [LINE_W-1:0] w);
    return int'(w[47:24]);
  endfunction
  function automatic int h_tpos(logic [LINE_W-1:0] w);
    return int'(w[55:48]);
  endfunction
  function automatic int h_lines(logic [LINE_W-1:0] w);
    return int'(w[62:58]);
  endfunction
  function automatic int h_credit(logic [LINE_W-1:0] w);
    return int'(w[71:64]);
  endfunction

  // sender wire checks

  // credit ledger of a pair restarts: beats already in flight belong to the old epoch
  task automatic new_epoch(int s, int d);
    pair_epoch[s][d]++;
    pair_current[s][d] = 0;
    inflight[s][d] = 0;
    ret_inflight[s][d] = 0;
    syncs_inflight[s][d] = 0;
  endtask

  task automatic item_done(int s);
    completed_items[s]++;
  endtask

  task automatic mon_send(int s);
    logic [LINE_W-1:0] w;
    int d;
    int kind;
    beat_t b;
    if (!(m_tvalid[s] && m_tready[s])) return;
    w = m_tdata[s];
    net_activity = cycle;
    beats_sent[s]++;
    b.data = w;
    b.user = m_tuser[s];
    b.last = m_tlast[s];
    b.tid = m_tid[s];
    b.dest = m_tdest[s];
    b.counted = 1'b0;
    d = slot_of[int'(m_tdest[s])];
    if (int'(m_tid[s]) != id_of[s]) fail($sformatf("slot %0d sent tid %0d", s, m_tid[s]));
    if (d < 0 || !active[d] || d == s) begin
      fail($sformatf("slot %0d sent to instance %0d, which is no peer", s, m_tdest[s]));
      return;
    end
    if (!w_open[s]) begin
      if (!m_tuser[s]) begin
        fail($sformatf("slot %0d sent a data beat outside a packet", s));
        return;
      end
      pkts_sent[s]++;
      total_pkts++;
      kind = h_kind(w);
      pkts_sent_kind[s][kind]++;
      send_latency[s] = $urandom_range(lat_min, lat_max);
      if (h_src(w) != id_of[s] || h_dest(w) != int'(m_tdest[s]))
        fail($sformatf("slot %0d header src %0d dest %0d, tdest %0d", s, h_src(w), h_dest(w), m_tdest[s]));
      if (w[LINE_W-1:72] != '0 || w[63]) fail($sformatf("slot %0d header unused bits set: %h", s, w[127:0]));
      if (kind != K_SYNC && !has_synced[s][d])
        fail($sformatf("slot %0d sent kind %0d to slot %0d before its sync", s, kind, d));
      if (trace)
        $display("%0d: slot %0d sends kind %0d to slot %0d, lines %0d credit field %0d, credit %0d", cycle, s, kind, d,
                 h_lines(w), h_credit(w), credit[s][d]);
      case (kind)
        K_SYNC: begin
          if (w[71:8] != '0) fail($sformatf("slot %0d sync with fields set: %h", s, w[71:0]));
          if (!m_tlast[s]) fail("sync without tlast");
          // one sync serves both an answer owed and the enable
          if (!answer_pending[s][d] && !enable_pending[s][d])
            fail($sformatf("slot %0d sent a sync to slot %0d that nothing called for", s, d));
          answer_pending[s][d] = 1'b0;
          enable_pending[s][d] = 1'b0;
          new_epoch(s, d);
          credit[s][d] = PART;
          has_synced[s][d] = 1'b1;
          answered[s][d] = 1'b1;
          syncs_inflight[s][d]++;
          b.counted = 1'b1;
        end
        K_CREDIT: begin
          int c;
          c = h_credit(w);
          if (w[62:8] != '0) fail($sformatf("slot %0d credit return with fields set: %h", s, w[71:0]));
          if (c < 1 || c > PART) fail($sformatf("slot %0d credit return of %0d lines", s, c));
          if (!m_tlast[s]) fail("credit return without tlast");
          if (answered[s][d]) begin
            held[s][d] -= c;
            ret_inflight[s][d] += c;
            b.counted = 1'b1;
            if (held[s][d] < 0)
              fail($sformatf("slot %0d returned %0d lines to slot %0d beyond what it holds", s, -held[s][d], d));
            else if (held[s][d] < locked_lines(s, d))
              fail($sformatf("slot %0d returned lines of packets to slot %0d that no combine has reached (held %0d, locked %0d)",
                             s, d, held[s][d], locked_lines(s, d)));
          end
        end
        K_MARKER: begin
          if (w[71:24] != '0) fail($sformatf("slot %0d marker with fields set: %h", s, w[71:0]));
          if (!m_tlast[s]) fail("marker without tlast");
          if (exp_pair[s][d].size() == 0) begin
            fail($sformatf("slot %0d sent a marker to slot %0d with no marker item", s, d));
          end else begin
            int k;
            k = exp_pair[s][d][0];
            if (!items[s][k].marker) begin
              fail($sformatf("slot %0d sent a marker to slot %0d where item %0d (a bag) was due", s, d, k));
            end else begin
              void'(exp_pair[s][d].pop_front());
              if (h_seq(w) != (items[s][k].seq & 16'hffff))
                fail($sformatf("slot %0d marker seq %0d, item seq %0d", s, h_seq(w), items[s][k].seq));
              marker_left[s][k]--;
              if (marker_left[s][k] == 0) item_done(s);
            end
          end
        end
        default: begin
          int k;
          int need;
          if (w[71:64] != '0) fail($sformatf("slot %0d partial with credit field set", s));
          if (exp_pair[s][d].size() == 0 || bag_order[s].size() == 0) begin
            fail($sformatf("slot %0d sent a partial to slot %0d with no bag item", s, d));
          end else begin
            k = exp_pair[s][d][0];
            if (items[s][k].marker) begin
              fail($sformatf("slot %0d sent a partial to slot %0d where marker item %0d was due", s, d, k));
            end else if (bag_order[s][0] != k) begin
              fail($sformatf("slot %0d sent bag item %0d ahead of bag item %0d", s, k, bag_order[s][0]));
            end else begin
              item_t it;
              it = items[s][k];
              void'(exp_pair[s][d].pop_front());
              void'(bag_order[s].pop_front());
              if (h_seq(w) != (it.seq & 16'hffff) || h_sample(w) != it.sample || h_tpos(w) != it.tpos
                  || w[56] != (it.empty && !it.poison) || w[57] != it.poison || h_lines(w) != it.lines)
                fail($sformatf("slot %0d item %0d header seq %0d sample %0d tpos %0d empty %0d poison %0d lines %0d, item %0d %0d %0d %0d %0d %0d",
                               s, k, h_seq(w), h_sample(w), h_tpos(w), w[56], w[57], h_lines(w),
                               it.seq, it.sample, it.tpos, it.empty, it.poison, it.lines));
              if (m_tlast[s] != (it.lines == 0)) fail($sformatf("slot %0d item %0d header tlast %0d", s, k, m_tlast[s]));
              need = 1 + it.lines;
              if (credit[s][d] < need)
                fail($sformatf("slot %0d sent %0d lines to slot %0d with %0d lines of credit", s, need, d, credit[s][d]));
              credit[s][d] -= need;
              inflight[s][d] += need;
              b.counted = 1'b1;
              if (it.lines == 0) begin
                item_done(s);
                sent_done[s].push_back(cycle);
              end else begin
                w_open[s] = 1'b1;
                w_item[s] = k;
                w_dest[s] = d;
                w_beat[s] = 0;
                w_lines[s] = it.lines;
              end
            end
          end
        end
      endcase
    end else begin
      int k;
      k = w_item[s];
      if (m_tuser[s]) fail($sformatf("slot %0d started a packet inside a packet (item %0d beat %0d)", s, k, w_beat[s]));
      if (d != w_dest[s]) fail($sformatf("slot %0d data beat tdest %0d inside a packet to slot %0d", s, m_tdest[s], w_dest[s]));
      if (w_beat[s] >= item_got[s][k])
        fail($sformatf("slot %0d sent line %0d of item %0d before the merger gave it", s, w_beat[s], k));
      else if (!same_line(w, pool[items[s][k].base+w_beat[s]], meaningful(items[s][k].dim, w_beat[s])))
        fail($sformatf("slot %0d item %0d line %0d data differs", s, k, w_beat[s]));
      if (m_tlast[s] != (w_beat[s] == w_lines[s] - 1)) fail($sformatf("slot %0d item %0d line %0d tlast %0d", s, k, w_beat[s], m_tlast[s]));
      w_beat[s]++;
      if (w_beat[s] == w_lines[s]) begin
        w_open[s] = 1'b0;
        item_done(s);
        sent_done[s].push_back(cycle);
      end
      d = w_dest[s];
    end

    if (rate_check && (!m_tuser[s] || h_kind(w) == K_PARTIAL)) begin
      if (rate_first == 0) rate_first = cycle;
      rate_last = cycle;
    end

    // into the network, one latency per packet and the pair's order kept
    b.epoch = pair_epoch[s][d];
    b.ready = cycle + send_latency[s];
    if (b.ready < pair_last_ready[s][d]) b.ready = pair_last_ready[s][d];
    pair_last_ready[s][d] = b.ready;
    pair_current[s][d]++;
    netq[s][d].push_back(b);
  endtask

  // lines of packets buffered at d from s that belong to jobs no combine at d has reached
  function automatic int locked_lines(int d, int s);
    int n;
    n = 0;
    foreach (part[d][s][i]) begin
      if (!accepted_valid[d] || older(accepted_newest[d], part[d][s][i].seq)) n += 1 + part[d][s][i].lines;
    end
    return n;
  endfunction

  // receive side: the home model follows every beat accepted at s_axis

  task automatic add_log(int d, int cause, int src, int seq, bit seq_known, int sample, int tpos, bit pos_known,
                         int alt_causes = 0);
    logrec_t l;
    l.cause = cause;
    l.alt_causes = alt_causes;
    l.src = src;
    l.seq = seq & 16'hffff;
    l.seq_known = seq_known;
    l.sample = sample;
    l.tpos = tpos;
    l.pos_known = pos_known;
    l.at = cycle;
    foreach (seen_logs[d][i]) begin
      if (((1 << seen_logs[d][i].cause) & ((1 << cause) | alt_causes)) != 0 && seen_logs[d][i].src == src
          && (!seq_known || seen_logs[d][i].seq == l.seq)) begin
        check_log_fields(d, l, seen_logs[d][i]);
        seen_logs[d].delete(i);
        return;
      end
    end
    exp_logs[d].push_back(l);
  endtask

  task automatic check_log_fields(int d, logrec_t e, logrec_t s);
    if (e.pos_known && s.sample != e.sample)
      fail($sformatf("slot %0d log cause %0d src %0d: sample %0d, expected %0d", d, e.cause, e.src, s.sample, e.sample));
  endtask

  task automatic drop_record(int d, int s, int i);
    part[d][s].delete(i);
    x_drops[d]++;
  endtask

  task automatic mon_recv(int d);
    beat_t b;
    int s;
    logic [LINE_W-1:0] w;
    if (!(s_tvalid[d] && s_tready[d] && pres_valid[d])) return;
    b = pres[d];
    s = pres_src[d];
    w = b.data;
    net_activity = cycle;
    if (!rst_prev[d]) first_cycle_beats++;
    if (b.epoch == pair_epoch[s][d]) pair_current[s][d]--;
    if (trace && b.user) $display("%0d: slot %0d receives kind %0d from slot %0d, credit field %0d", cycle, d, h_kind(w), s, h_credit(w));
    if (b.user && b.counted && b.epoch == pair_epoch[s][d]) begin
      case (h_kind(w))
        K_PARTIAL: inflight[s][d] -= 1 + h_lines(w);
        K_CREDIT: ret_inflight[s][d] -= h_credit(w);
        K_SYNC: syncs_inflight[s][d]--;
        default: ;
      endcase
    end
    pres_valid[d] = 1'b0;

    if (!synced_at[d][s]) begin
      // everything from an unsynced source is discarded, up to its sync
      if (b.user && h_kind(w) == K_SYNC) begin
        synced_at[d][s] = 1'b1;
        rx_open[d][s] = 1'b0;
        x_pkt_recv[d]++;
        x_beat_recv[d]++;
      end
      return;
    end
    x_beat_recv[d]++;

    if (!b.user) begin
      if (!rx_open[d][s]) return;
      rx_left[d][s]--;
      if (rx_mode[d][s] == RX_WRITE) begin
        int t;
        t = part[d][s].size() - 1;
        pool[part[d][s][t].base+part[d][s][t].got] = w;
        part[d][s][t].got++;
        if (part[d][s][t].got == part[d][s][t].lines) begin
          part[d][s][t].complete = 1'b1;
          part[d][s][t].done = cycle;
        end
      end
      if (rx_left[d][s] == 0) rx_open[d][s] = 1'b0;
      return;
    end

    x_pkt_recv[d]++;

    // a header while a packet of the same source is open cuts that packet
    if (rx_open[d][s]) begin
      rx_open[d][s] = 1'b0;
      if (rx_mode[d][s] == RX_WRITE) begin
        int t;
        t = part[d][s].size() - 1;
        add_log(d, C_CUT, id_of[s], part[d][s][t].seq, 1'b1, part[d][s][t].sample, part[d][s][t].tpos, 1'b1);
        held[d][s] -= 1 + part[d][s][t].lines;
        part[d][s].delete(t);
        x_drops[d]++;
        cuts[d]++;
      end
    end

    case (h_kind(w))
      K_SYNC: begin
        // a sync outside the wait: the source was reset
        x_syncs[d]++;
        add_log(d, C_SYNC, id_of[s], current_valid[d] ? current_recent[d] : 0, 1'b1, 0, 0, 1'b1);
        if (current_valid[d] && !(failed_valid[d][s] && failed_seq[d][s] == current_recent[d])) begin
          x_failures[d]++;
          failed_valid[d][s] = 1'b1;
          failed_seq[d][s] = current_recent[d];
        end
        part[d][s].delete();
        held[d][s] = 0;
        started_valid[d][s] = 1'b0;
        started_log_seq[d][s].delete();
        started_log_time[d][s].delete();
        answered[d][s] = 1'b0;
        answer_pending[d][s] = 1'b1;
      end
      K_CREDIT: begin
        credit[d][s] += h_credit(w);
        return_at[d][s].push_back(cycle);
        return_lines[d][s].push_back(h_credit(w));
        if (b.epoch == pair_epoch[s][d] && credit[d][s] > PART)
          fail($sformatf("slot %0d holds %0d lines of credit toward slot %0d", d, credit[d][s], s));
      end
      K_MARKER: begin
        if (!started_valid[d][s] || older(started[d][s], h_seq(w))) begin
          started[d][s] = h_seq(w);
          started_time[d][s] = cycle;
          started_log_seq[d][s].push_back(started[d][s]);
          started_log_time[d][s].push_back(cycle);
        end
        started_valid[d][s] = 1'b1;
      end
      default: begin
        int lines;
        int need;
        int free_low;
        lines = h_lines(w);
        need = 1 + lines;
        free_low = PART - held[d][s];
        if (need > free_low && need > PART - locked_lines(d, s)) begin
          overflows[d]++;
          x_drops[d]++;
          add_log(d, C_OVERFLOW, id_of[s], h_seq(w), 1'b1, h_sample(w), h_tpos(w), 1'b1);
          rx_mode[d][s] = RX_OVERFLOW;
        end else begin
          record_t r;
          r.uid = next_uid++;
          if (need > free_low) fail($sformatf("slot %0d: packet from slot %0d of %0d lines may or may not fit (tb)", d, s, need));
          r.seq = h_seq(w);
          r.sample = h_sample(w);
          r.tpos = h_tpos(w);
          r.lines = lines;
          r.empty = w[56] && !w[57];
          r.poison = w[57];
          r.base = pool.size();
          for (int k = 0; k < lines; k++) pool.push_back('0);
          r.got = 0;
          r.complete = lines == 0;
          r.done = cycle;
          r.stale = current_valid[d] && older(r.seq, current_recent[d]);
          part[d][s].push_back(r);
          held[d][s] += need;
          rx_mode[d][s] = RX_WRITE;
        end
        rx_open[d][s] = lines != 0;
        rx_left[d][s] = lines;
      end
    endcase
  endtask

  // the home model's answer for source s of the oldest request at d
  task automatic decide(int d, int s, output int decision, output int cause);
    request_t r;
    r = requests[d][req_q[d][0].index];
    decision = D_WAIT;
    cause = C_NONE;
    forever begin
      if (failed_valid[d][s] && failed_seq[d][s] == (r.seq & 16'hffff)) begin
        decision = D_FAIL;
        return;
      end
      if (part[d][s].size() == 0) begin
        if (started_valid[d][s] && older(r.seq, started[d][s])) begin
          decision = D_FAIL;
          cause = C_NEWER;
        end else if (started_valid[d][s] && started[d][s] == (r.seq & 16'hffff)) begin
          decision = D_WAIT_TIMED;
        end else begin
          decision = D_WAIT;
        end
        return;
      end
      // a packet still arriving is not yet at the head
      if (!part[d][s][0].complete) begin
        if (older(r.seq, part[d][s][0].seq) || (started_valid[d][s] && older(r.seq, started[d][s]))) begin
          decision = D_FAIL;
          cause = C_NEWER;
        end else if (started_valid[d][s] && started[d][s] == (r.seq & 16'hffff)) begin
          decision = D_WAIT_TIMED;
        end else begin
          decision = D_WAIT;
        end
        return;
      end
      if (older(part[d][s][0].seq, r.seq) || (failed_valid[d][s] && failed_seq[d][s] == part[d][s][0].seq)) begin
        drop_record(d, s, 0);
        continue;
      end
      if (part[d][s][0].seq == (r.seq & 16'hffff)) begin
        record_t h;
        h = part[d][s][0];
        if (h.sample == r.sample && h.tpos == r.tpos && (h.empty || h.poison || h.lines == r.lines)) begin
          decision = D_CONSUME;
        end else begin
          decision = D_FAIL;
          cause = C_MISMATCH;
        end
        return;
      end
      decision = D_FAIL;
      cause = C_NEWER;
      return;
    end
  endtask

  task automatic new_failure(int d, int s, int cause, request_t r, int alt_causes = 0);
    x_failures[d]++;
    if (cause == C_TIMEOUT) x_timeouts[d]++;
    failed_valid[d][s] = 1'b1;
    failed_seq[d][s] = r.seq & 16'hffff;
    add_log(d, cause, id_of[s], r.seq, 1'b1, r.sample, r.tpos, 1'b1, alt_causes);
  endtask

  // A packet of the request's job that completed after a newer job's marker: only
  // a repeated sequence number does this, and the unit may not yet see the packet.
  function automatic bit after_newer(int d, int s, record_t h, request_t r);
    for (int i = started_log_time[d][s].size() - 1; i >= 0; i--)
      if (started_log_time[d][s][i] < h.done) return older(r.seq, started_log_seq[d][s][i]);
    return 1'b0;
  endfunction

  function automatic bit fits_bag(record_t h, request_t r);
    return h.seq == (r.seq & 16'hffff) && h.sample == r.sample && h.tpos == r.tpos
        && (h.empty || h.poison || h.lines == r.lines);
  endfunction

  // the n-th source of a request in ascending instance number
  function automatic int source_at(int slot_mask, int n);
    int ids;
    int k;
    ids = id_mask(slot_mask);
    k = 0;
    for (int i = 0; i < SLOTS; i++) begin
      if (ids[i]) begin
        if (k == n) return i;
        k++;
      end
    end
    return -1;
  endfunction

  // combine responses
  task automatic mon_rsp(int d);
    request_t r;
    xrsp_t b;
    int src_id;
    int s;
    int n_src;
    int answer;
    if (!(rsp_valid[d] && rsp_ready[d])) return;
    b = rsp[d];
    total_rsp_beats++;
    if (req_q[d].size() == 0) begin
      fail($sformatf("slot %0d response with no request", d));
      return;
    end
    r = requests[d][req_q[d][0].index];
    n_src = ones(r.sources);
    src_id = source_at(r.sources, rsp_src_index[d]);
    s = slot_of[src_id];
    if (int'(b.src) != src_id)
      fail($sformatf("slot %0d request %0d: response from source %0d, expected %0d", d, req_q[d][0].index, b.src, src_id));
    answer = b.fail ? A_FAIL : b.poison ? A_POISON : b.empty ? A_EMPTY : A_DATA;
    if (int'(b.fail) + int'(b.poison) + int'(b.empty) > 1) fail($sformatf("slot %0d response with several flags", d));

    if (rsp_beat[d] == 0) begin
      int decision;
      int cause;
      int alt;
      bit timed_out;
      outcome_t o;
      if (!b.first) fail($sformatf("slot %0d request %0d source %0d: first beat without first", d, req_q[d][0].index, src_id));
      // Packets that were older than the current job at some time may have gone
      // to the background drain, any number of them from the head. With fewer
      // drained, a stale packet of the request's job can be the head and mismatch.
      // alt holds the other causes that the unit's log entry may then give.
      alt = 0;
      if (answer == A_FAIL) begin
        for (int i = 0; i < part[d][s].size() && part[d][s][i].complete && part[d][s][i].stale; i++)
          if (part[d][s][i].seq == (r.seq & 16'hffff) && !fits_bag(part[d][s][i], r)) alt |= 1 << C_MISMATCH;
        while (part[d][s].size() != 0 && part[d][s][0].complete && part[d][s][0].stale) drop_record(d, s, 0);
      end
      decide(d, s, decision, cause);
      if (decision == D_CONSUME && answer == A_FAIL && alt[C_MISMATCH]) begin
        decision = D_FAIL;
        cause = C_MISMATCH;
      end
      timed_out = answer == A_FAIL && timeout_cfg[d] != 0 && rsp_since[d] - wait_start(d, s) >= timeout_cfg[d] - 1;
      if (trace)
        $display("%0d: home slot %0d job %0d sample %0d tpos %0d source slot %0d answer %0d, model %0d cause %0d, head %0d",
                 cycle, d, r.job, r.sample, r.tpos, s, answer, decision, cause,
                 part[d][s].size() == 0 ? -1 : part[d][s][0].sample);
      o.job = r.job;
      o.sample = r.sample;
      o.tpos = r.tpos;
      o.src = s;
      o.answer = answer;
      o.cause = C_NONE;
      case (decision)
        D_CONSUME: begin
          record_t h;
          h = part[d][s][0];
          // The packet completed while the request was open, or after a newer job's
          // marker, so the unit may have decided before it was whole.
          if (answer == A_FAIL && timed_out && h.done > req_q[d][0].accepted) begin
            new_failure(d, s, C_TIMEOUT, r);
            o.cause = C_TIMEOUT;
          end else if (answer == A_FAIL && after_newer(d, s, h, r)) begin
            drop_record(d, s, 0);
            new_failure(d, s, C_NEWER, r, alt);
            o.cause = C_NEWER;
          end else begin
            int want;
            want = h.poison ? A_POISON : h.empty ? A_EMPTY : A_DATA;
            if (answer != want)
              fail($sformatf("slot %0d job %0d sample %0d tpos %0d source %0d: answer %0d, the packet at the head gives %0d",
                             d, r.job, r.sample, r.tpos, src_id, answer, want));
            rsp_lines[d] = want == A_DATA ? h.lines : 1;
            rsp_base[d] = h.base;
            rsp_uid[d] = h.uid;
          end
        end
        D_FAIL: begin
          if (answer != A_FAIL) begin
            fail($sformatf("slot %0d job %0d sample %0d tpos %0d source %0d: answer %0d, expected fail (cause %0d)",
                           d, r.job, r.sample, r.tpos, src_id, answer, cause));
          end else if (cause != C_NONE) begin
            if (cause == C_MISMATCH && part[d][s].size() != 0 && part[d][s][0].seq == (r.seq & 16'hffff)) begin
              if (after_newer(d, s, part[d][s][0], r)) alt |= 1 << C_NEWER;
              drop_record(d, s, 0);
            end
            new_failure(d, s, cause, r, alt);
            o.cause = cause;
          end
        end
        default: begin
          if (decision == D_WAIT_TIMED && timed_out) begin
            new_failure(d, s, C_TIMEOUT, r);
            o.cause = C_TIMEOUT;
          end else begin
            fail($sformatf("slot %0d job %0d sample %0d tpos %0d source %0d: answer %0d while the home must still wait (%s)",
                           d, r.job, r.sample, r.tpos, src_id, answer,
                           decision == D_WAIT_TIMED ? "timeout not reached" : "source has not started the job"));
          end
        end
      endcase
      if (o.cause == C_TIMEOUT) begin
        timeout_wait[d][s] = rsp_since[d] - wait_start(d, s);
        timeout_wait_late[d][s] = rsp_since[d] - (rsp_prev_done[d] > wait_start(d, s) ? rsp_prev_done[d] : wait_start(d, s));
      end
      if (answer == A_FAIL) total_fail_answers++;
      outcomes[d].push_back(o);
      rsp_answer[d] = answer;
      if (answer != A_DATA) rsp_lines[d] = 1;
      else if (decision != D_CONSUME) rsp_lines[d] = r.lines;
    end else begin
      if (b.first) fail($sformatf("slot %0d request %0d source %0d: first flag on beat %0d", d, req_q[d][0].index, src_id, rsp_beat[d]));
      if (rate_check && cycle - rsp_last_beat[d] != 1)
        fail($sformatf("slot %0d response gap of %0d cycles inside an answer", d, cycle - rsp_last_beat[d] - 1));
      if (answer != A_DATA || rsp_answer[d] != A_DATA) fail($sformatf("slot %0d flag beat inside a data answer", d));
    end

    if (rsp_answer[d] == A_DATA && answer == A_DATA && rsp_beat[d] < rsp_lines[d]
        && !same_line(b.data, pool[rsp_base[d]+rsp_beat[d]], meaningful(r.dim, rsp_beat[d])))
      fail($sformatf("slot %0d job %0d sample %0d tpos %0d source %0d line %0d data differs", d, r.job, r.sample, r.tpos,
                     src_id, rsp_beat[d]));
    if (b.last != (rsp_beat[d] == rsp_lines[d] - 1))
      fail($sformatf("slot %0d request %0d source %0d beat %0d: last %0d", d, req_q[d][0].index, src_id, rsp_beat[d], b.last));
    if (b.done != (rsp_beat[d] == rsp_lines[d] - 1 && rsp_src_index[d] == n_src - 1))
      fail($sformatf("slot %0d request %0d source %0d beat %0d: done %0d", d, req_q[d][0].index, src_id, rsp_beat[d], b.done));
    rsp_beat[d]++;
    rsp_last_beat[d] = cycle;
    if (b.last || rsp_beat[d] >= rsp_lines[d]) begin
      if (rsp_answer[d] != A_FAIL && part[d][s].size() != 0 && part[d][s][0].uid == rsp_uid[d]) part[d][s].delete(0);
      rsp_beat[d] = 0;
      rsp_src_index[d]++;
      rsp_prev_done[d] = cycle;
      if (rsp_src_index[d] >= n_src || b.done) begin
        void'(req_q[d].pop_front());
        rsp_src_index[d] = 0;
        if (req_q[d].size() != 0) start_combine(d);
      end
    end
  endtask

  function automatic int wait_start(int d, int s);
    int t;
    t = req_q[d][0].accepted;
    if (started_time[d][s] > t) t = started_time[d][s];
    return t;
  endfunction

  task automatic mon_log(int d);
    logrec_t l;
    if (!log_valid[d]) return;
    l.cause = int'(log_rec[d].cause);
    l.alt_causes = 0;
    l.src = int'(log_rec[d].src);
    l.seq = int'(log_rec[d].seq);
    l.sample = int'(log_rec[d].sample);
    l.tpos = int'(log_rec[d].tpos);
    l.at = cycle;
    foreach (exp_logs[d][i]) begin
      if (((1 << l.cause) & ((1 << exp_logs[d][i].cause) | exp_logs[d][i].alt_causes)) != 0 && exp_logs[d][i].src == l.src
          && (!exp_logs[d][i].seq_known || exp_logs[d][i].seq == l.seq)) begin
        check_log_fields(d, exp_logs[d][i], l);
        exp_logs[d].delete(i);
        return;
      end
    end
    seen_logs[d].push_back(l);
  endtask

  task automatic mon_evt(int d);
    if (evt[d].pkt_sent) e_pkt_sent[d]++;
    if (evt[d].beat_sent) e_beat_sent[d]++;
    if (evt[d].pkt_recv) e_pkt_recv[d]++;
    if (evt[d].beat_recv) e_beat_recv[d]++;
    if (evt[d].home_wait) e_home_wait[d]++;
    if (evt[d].credit_wait) e_credit_wait[d]++;
    if (trace && evt[d].credit_wait)
      $display("%0d: slot %0d credit wait, %0d partials queued, first to slot %0d with %0d lines of credit, port valid %0b",
               cycle, d, bag_order[d].size(), bag_order[d].size() ? items[d][bag_order[d][0]].dest : -1,
               bag_order[d].size() ? credit[d][items[d][bag_order[d][0]].dest] : -1, m_tvalid[d]);
    if (evt[d].timeout) e_timeouts[d]++;
    e_failures[d] += int'(evt[d].fail);
    if (evt[d].sync) e_syncs[d]++;
    e_drops[d] += int'(evt[d].drop);
    if (evt[d].home_wait && cycle - req_busy_at[d] > 2)
      fail($sformatf("slot %0d home wait event with no combine request", d));
    // the partial waiting at the head of the member stream must have lacked credit lately
    if (evt[d].credit_wait && rst_n[d] && rst_prev[d] && cycle - credit_short_at[d] > LAG)
      fail($sformatf("slot %0d credit wait event while the waiting partial has had its credit for %0d cycles", d,
                     cycle - credit_short_at[d]));
  endtask

  // merger side of each instance

  task automatic mon_mem(int s);
    item_t it;
    int k;
    if (!(mem_valid[s] && mem_ready[s])) return;
    k = item_pos[s];
    it = items[s][k];
    if (trace)
      $display("%0d: slot %0d item %0d transfer %0d taken (lines %0d, to slot %0d)", cycle, s, k, item_xfer[s], it.lines, it.dest);
    if (item_xfer[s] == 0) begin
      accepted_items[s]++;
      while (item_got[s].size() <= k) item_got[s].push_back(0);
      while (marker_left[s].size() <= k) marker_left[s].push_back(0);
      if (it.marker) begin
        int peers;
        peers = peers_of(s);
        marker_left[s][k] = ones(peers);
        for (int d = 0; d < SLOTS; d++) if (peers[d]) exp_pair[s][d].push_back(k);
        if (peers == 0) item_done(s);
      end else begin
        exp_pair[s][it.dest].push_back(k);
        bag_order[s].push_back(k);
      end
    end
    if (!it.marker && it.lines != 0) item_got[s][k]++;
    item_xfer[s]++;
    if (it.marker || item_xfer[s] >= (it.lines == 0 ? 1 : it.lines)) begin
      item_pos[s]++;
      item_xfer[s] = 0;
    end
  endtask

  task automatic mon_req(int d);
    accepted_t a;
    request_t r;
    if (!(req_valid[d] && req_ready[d])) return;
    a.index = req_pos[d];
    a.accepted = cycle;
    r = requests[d][a.index];
    req_q[d].push_back(a);
    req_pos[d]++;
    if (!accepted_valid[d] || older(accepted_newest[d], r.seq)) accepted_newest[d] = r.seq & 16'hffff;
    accepted_valid[d] = 1'b1;
    if (req_q[d].size() == 1) start_combine(d);
  endtask

  // the current job is that of the latest bag to start a combine; packets older
  // than it may go to the background drain from then on
  task automatic start_combine(int d);
    request_t r;
    r = requests[d][req_q[d][0].index];
    rsp_prev_done[d] = cycle;
    current_recent[d] = r.seq & 16'hffff;
    current_valid[d] = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      foreach (part[d][s][i]) begin
        if (older(part[d][s][i].seq, current_recent[d])) part[d][s][i].stale = 1'b1;
      end
    end
  endtask

  task automatic mon_sent(int s);
    if (!mem_sent[s]) return;
    if (sent_done[s].size() == 0) begin
      fail($sformatf("slot %0d member sent pulse with no bag packet completed", s));
    end else begin
      int t;
      t = sent_done[s].pop_front();
      if (cycle - t > SENT_LAG) fail($sformatf("slot %0d member sent pulse %0d cycles after the last beat", s, cycle - t));
    end
  endtask

  // ports in reset and the handshake rules
  task automatic check_ports(int s);
    // before the first edge nothing has sampled the reset
    if (cycle < 2) return;
    if (s_tready[s] !== rst_n[s])
      fail($sformatf("slot %0d s_axis tready %0b with reset %0s", s, s_tready[s], rst_n[s] ? "released" : "asserted"));
    if (!rst_n[s] && (mem_ready[s] || req_ready[s]))
      fail($sformatf("slot %0d takes merger transfers in reset", s));
    if (!rst_n[s] && m_tvalid[s]) fail($sformatf("slot %0d m_axis tvalid in reset", s));
    if (!rst_prev[s] && !rst_n[s]) begin
      if (rsp_valid[s] || log_valid[s] || mem_sent[s] || evt[s] != '0)
        fail($sformatf("slot %0d drives valid or events in reset", s));
    end
    if (rst_n[s] && rst_prev[s]) begin
      if (m_pending_prev[s] && (!m_tvalid[s] || m_tdata[s] != m_data_prev[s] || m_tdest[s] != m_dest_prev[s]
                                || m_tid[s] != m_tid_prev[s] || m_tlast[s] != m_last_prev[s] || m_tuser[s] != m_user_prev[s]))
        fail($sformatf("slot %0d m_axis beat changed while stalled", s));
      if (rsp_pending_prev[s] && (!rsp_valid[s] || rsp[s] != rsp_prev[s]))
        fail($sformatf("slot %0d response changed while stalled", s));
    end
    // an idle unit has no member item left to send
    if (rst_n[s] && rst_prev[s] && idle[s] && (outstanding_prev[s] != 0 || wire_open_prev[s]))
      fail($sformatf("slot %0d idle with %0d member items unsent%s", s, outstanding_prev[s],
                     wire_open_prev[s] ? " and a packet partly sent" : ""));
  endtask

  task automatic keep_prev(int s);
    m_pending_prev[s] = m_tvalid[s] && !m_tready[s];
    m_data_prev[s] = m_tdata[s];
    m_dest_prev[s] = m_tdest[s];
    m_tid_prev[s] = m_tid[s];
    m_last_prev[s] = m_tlast[s];
    m_user_prev[s] = m_tuser[s];
    rsp_pending_prev[s] = rsp_valid[s] && !rsp_ready[s];
    rsp_prev[s] = rsp[s];
    rst_prev[s] = rst_n[s];
    outstanding_prev[s] = accepted_items[s] - completed_items[s] + (item_xfer[s] != 0 ? 1 : 0);
    wire_open_prev[s] = w_open[s];
    if (req_q[s].size() != 0 || req_valid[s]) req_busy_at[s] = cycle;
  endtask

  // The partial that waits is the first queued one whose header is not on the
  // port, or the one after it when the unit has already taken the first in hand
  // behind another packet; a partial taken in hand has spent its credit. Returns
  // of the last few cycles are left out here, since the credit edge case times them.
  function automatic int recent_returns(int s, int d);
    int n;
    n = 0;
    while (return_at[s][d].size() != 0 && cycle - return_at[s][d][0] > LAG) begin
      void'(return_at[s][d].pop_front());
      void'(return_lines[s][d].pop_front());
    end
    foreach (return_lines[s][d][i]) n += return_lines[s][d][i];
    return n;
  endfunction

  task automatic track_credit(int s);
    int first;
    int spent[SLOTS];
    first = 0;
    spent = '{default: 0};
    if (m_tvalid[s] && m_tuser[s] && h_kind(m_tdata[s]) == K_PARTIAL && bag_order[s].size() != 0) begin
      first = 1;
      spent[items[s][bag_order[s][0]].dest] = 1 + items[s][bag_order[s][0]].lines;
    end
    for (int n = first; n < first + 2 && n < bag_order[s].size(); n++) begin
      int k;
      int d;
      k = bag_order[s][n];
      d = items[s][k].dest;
      if (credit[s][d] - recent_returns(s, d) - spent[d] < 1 + items[s][k].lines) credit_short_at[s] = cycle;
      spent[d] += 1 + items[s][k].lines;
    end
  endtask

  // credit is conserved on every pair whose both ends are synced and whose old beats have drained
  function automatic bit stable(int s, int d);
    return rst_n[s] && rst_n[d] && synced_at[d][s] && synced_at[s][d] && answered[s][d] && answered[d][s]
        && !answer_pending[s][d] && !answer_pending[d][s]
        && pair_current[s][d] == netq[s][d].size() + (pres_valid[d] && pres_src[d] == s ? 1 : 0)
        && pair_current[d][s] == netq[d][s].size() + (pres_valid[s] && pres_src[s] == d ? 1 : 0)
        && syncs_inflight[s][d] == 0 && syncs_inflight[d][s] == 0;
  endfunction

  task automatic check_conservation();
    for (int s = 0; s < SLOTS; s++) begin
      for (int d = 0; d < SLOTS; d++) begin
        if (!active[s] || !active[d] || s == d) continue;
        if (!stable(s, d)) continue;
        if (credit[s][d] + inflight[s][d] + held[d][s] + ret_inflight[d][s] != PART)
          fail($sformatf("pair %0d to %0d: credit %0d + in flight %0d + held %0d + returns in flight %0d != %0d",
                         s, d, credit[s][d], inflight[s][d], held[d][s], ret_inflight[d][s], PART));
      end
    end
  endtask

  // reset of one instance: its own view of everything restarts
  task automatic reset_slot(int s);
    for (int d = 0; d < SLOTS; d++) begin
      new_epoch(s, d);
      exp_pair[s][d].delete();
      has_synced[s][d] = 1'b0;
      answered[s][d] = 1'b0;
      answer_pending[s][d] = 1'b0;
      enable_pending[s][d] = 1'b0;
      credit[s][d] = PART;
      synced_at[s][d] = 1'b0;
      part[s][d].delete();
      rx_open[s][d] = 1'b0;
      held[s][d] = 0;
      started_valid[s][d] = 1'b0;
      started_time[s][d] = 0;
      started_log_seq[s][d].delete();
      started_log_time[s][d].delete();
      failed_valid[s][d] = 1'b0;
    end
    bag_order[s].delete();
    sent_done[s].delete();
    item_got[s].delete();
    marker_left[s].delete();
    accepted_items[s] = 0;
    completed_items[s] = 0;
    w_open[s] = 1'b0;
    item_xfer[s] = 0;
    enable_seen[s] = 1'b0;
    current_valid[s] = 1'b0;
    accepted_valid[s] = 1'b0;
    current_recent[s] = 0;
    req_q[s].delete();
    rsp_src_index[s] = 0;
    rsp_beat[s] = 0;
    foreach (exp_logs[s][i]) begin
      if (cycle - exp_logs[s][i].at > 4 * LAG)
        fail($sformatf("slot %0d reset with log cause %0d src %0d never seen", s, exp_logs[s][i].cause, exp_logs[s][i].src));
    end
    foreach (seen_logs[s][i]) begin
      if (cycle - seen_logs[s][i].at > 4 * LAG)
        fail($sformatf("slot %0d reset with log cause %0d src %0d that the model did not expect", s, seen_logs[s][i].cause,
                       seen_logs[s][i].src));
    end
    exp_logs[s].delete();
    seen_logs[s].delete();
    clear_counts(s);
  endtask

  task automatic clear_counts(int s);
    x_pkt_recv[s] = 0;
    x_beat_recv[s] = 0;
    x_timeouts[s] = 0;
    x_failures[s] = 0;
    x_syncs[s] = 0;
    x_drops[s] = 0;
    e_pkt_sent[s] = 0;
    e_beat_sent[s] = 0;
    e_pkt_recv[s] = 0;
    e_beat_recv[s] = 0;
    e_home_wait[s] = 0;
    e_credit_wait[s] = 0;
    e_timeouts[s] = 0;
    e_failures[s] = 0;
    e_syncs[s] = 0;
    e_drops[s] = 0;
    pkts_sent[s] = 0;
    beats_sent[s] = 0;
    overflows[s] = 0;
    cuts[s] = 0;
    for (int k = 0; k < 4; k++) pkts_sent_kind[s][k] = 0;
  endtask

  // drivers: the merger of each instance, the network and the registers

  // host software queues a job with sharded tables only once the instance shows
  // every peer synced
  function automatic bit all_peers_synced(int s);
    for (int d = 0; d < SLOTS; d++) if (active[d] && d != s && !synced_at[s][d]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic drive_mem(int s);
    item_t it;
    xmem_t m;
    if (mem_valid[s] && !mem_ready[s] && rst_n[s]) return;
    if (rst_req[s] || !all_peers_synced(s) || item_pos[s] >= items[s].size() || (item_stop[s] >= 0 && item_pos[s] >= item_stop[s])
        || $urandom_range(0, 99) >= p_item[s]) begin
      mem_valid[s] <= 1'b0;
      return;
    end
    it = items[s][item_pos[s]];
    m = '0;
    m.marker = it.marker;
    m.seq = XSEQ_W'(it.seq);
    if (it.marker) begin
      m.first = 1'b1;
      m.last = 1'b1;
    end else begin
      m.first = item_xfer[s] == 0;
      m.last = it.lines == 0 || item_xfer[s] == it.lines - 1;
      m.dest = INST_W'(id_of[it.dest]);
      m.sample = BATCH_W'(it.sample);
      m.tpos = TABLE_W'(it.tpos);
      m.lines = XLINES_W'(it.lines);
      m.empty = it.empty;
      m.poison = it.poison;
      m.data = it.lines == 0 ? random_line() : pool[it.base+item_xfer[s]];
    end
    mem_valid[s] <= 1'b1;
    mem[s] <= m;
  endtask

  task automatic drive_req(int d);
    request_t r;
    xreq_t x;
    if (req_valid[d] && !req_ready[d] && rst_n[d]) return;
    if (rst_req[d] || !all_peers_synced(d) || req_pos[d] >= requests[d].size() || (req_stop[d] >= 0 && req_pos[d] >= req_stop[d])
        || $urandom_range(0, 99) >= p_req[d]) begin
      req_valid[d] <= 1'b0;
      return;
    end
    r = requests[d][req_pos[d]];
    x.seq = XSEQ_W'(r.seq);
    x.sample = BATCH_W'(r.sample);
    x.tpos = TABLE_W'(r.tpos);
    x.sources = NUM_INST'(id_mask(r.sources));
    x.lines = XLINES_W'(r.lines);
    req_valid[d] <= 1'b1;
    req[d] <= x;
  endtask

  task automatic drive_net(int d);
    int choice[$];
    if (!pres_valid[d] && $urandom_range(0, 99) < p_svalid) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (netq[s][d].size() != 0 && netq[s][d][0].ready <= cycle && !hold_pair[s][d]) choice.push_back(s);
      end
      if (choice.size() != 0) begin
        int s;
        s = choice[$urandom_range(0, choice.size() - 1)];
        pres[d] = netq[s][d].pop_front();
        pres_src[d] = s;
        pres_valid[d] = 1'b1;
      end
    end
    s_tvalid[d] <= pres_valid[d];
    s_tdata[d] <= pres[d].data;
    s_tdest[d] <= pres[d].dest;
    s_tid[d] <= pres[d].tid;
    s_tlast[d] <= pres[d].last;
    s_tuser[d] <= pres[d].user;
  endtask

  task automatic drive_send_ready(int s);
    bit ready;
    ready = $urandom_range(0, 99) < p_mready[s];
    // a cut: the packet of one item stalls after a few beats
    if (cut_item[s] >= 0) begin
      if (w_open[s] && w_item[s] == cut_item[s] && w_beat[s] + 1 >= cut_beats[s]) begin
        ready = 1'b0;
        cut_stalled[s] = 1'b1;
      end
    end
    m_tready[s] <= ready;
  endtask

  task automatic drive_cfg(int s);
    xcfg_t c;
    bit enable_now;
    enable_now = !rst_req[s] && enable_req[s];
    c.enable = enable_now;
    c.peers = NUM_INST'(id_mask(peers_of(s)));
    c.timeout = XTIMEOUT_W'(timeout_cfg[s]);
    cfg[s] <= c;
    rst_n[s] <= !rst_req[s];
  endtask

  // the unit sees enable rise at the edge after cfg changes
  task automatic track_enable(int s);
    if (rst_n[s] && cfg[s].enable && !enable_seen[s]) begin
      enable_seen[s] = 1'b1;
      for (int d = 0; d < SLOTS; d++) if (active[d] && d != s) enable_pending[s][d] = 1'b1;
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    for (int s = 0; s < SLOTS; s++) begin
      if (!active[s]) continue;
      check_ports(s);
      if (rsp_valid[s] && !rsp_pending_prev[s]) rsp_since[s] = cycle;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (!active[s]) continue;
      track_credit(s);
      mon_send(s);
    end
    for (int d = 0; d < SLOTS; d++) if (active[d] && rst_n[d]) mon_recv(d);
    for (int s = 0; s < SLOTS; s++) begin
      if (!active[s]) continue;
      mon_evt(s);
      if (!rst_n[s]) continue;
      track_enable(s);
      mon_mem(s);
      mon_req(s);
      mon_rsp(s);
      mon_log(s);
      mon_sent(s);
    end
    check_conservation();
    for (int s = 0; s < SLOTS; s++) begin
      if (!active[s]) continue;
      if (!rst_n[s]) reset_slot(s);
      keep_prev(s);
    end
    for (int s = 0; s < SLOTS; s++) begin
      drive_cfg(s);
      if (!active[s]) begin
        mem_valid[s] <= 1'b0;
        req_valid[s] <= 1'b0;
        rsp_ready[s] <= 1'b0;
        m_tready[s] <= 1'b0;
        s_tvalid[s] <= 1'b0;
        continue;
      end
      drive_mem(s);
      drive_req(s);
      rsp_ready[s] <= !rst_req[s] && $urandom_range(0, 99) < p_rsp[s];
      drive_send_ready(s);
      drive_net(s);
    end
  end

  // scenarios

  task automatic add_item(int s, bit marker, int dest, int seq, int sample, int tpos, int lines, bit empty, bit poison,
                          int job, int dim);
    item_t it;
    it.marker = marker;
    it.dest = dest;
    it.seq = seq & 16'hffff;
    it.sample = sample;
    it.tpos = tpos;
    it.empty = empty;
    it.poison = poison;
    it.lines = (marker || empty || poison) ? 0 : lines;
    it.base = pool.size();
    it.job = job;
    it.dim = dim;
    for (int k = 0; k < it.lines; k++) pool.push_back(random_line());
    items[s].push_back(it);
  endtask

  // member items and combine requests of every instance, in its own job order
  task automatic build_streams(int p_empty, int p_poison);
    for (int n = 0; n < n_jobs; n++) begin
      for (int t = 0; t < MAX_TABLES; t++) begin
        if ((jobs[n].dim[t] + MAX_LINES - 1) / MAX_LINES != jobs[n].lines[t])
          jobs[n].dim[t] = (jobs[n].lines[t] - 1) * MAX_LINES + $urandom_range(1, MAX_LINES);
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      items[s].delete();
      requests[s].delete();
      if (!active[s]) continue;
      foreach (order[s][n]) begin
        job_t j;
        bit any;
        j = jobs[order[s][n]];
        any = 1'b0;
        for (int t = 0; t < j.tables; t++) if (j.sharded[t]) any = 1'b1;
        if (!any) continue;
        add_item(s, 1'b1, 0, j.seq, 0, 0, 0, 1'b0, 1'b0, order[s][n], 0);
        for (int b = 0; b < j.samples; b++) begin
          for (int t = 0; t < j.tables; t++) begin
            if (!j.sharded[t] || !j.members[t][s]) continue;
            if (j.home[t] == s) begin
              request_t r;
              r.seq = j.seq & 16'hffff;
              r.sample = j.sample_base + b;
              r.tpos = t;
              r.sources = j.members[t] & ~(1 << s);
              r.lines = j.lines[t];
              r.job = order[s][n];
              r.dim = j.dim[t];
              requests[s].push_back(r);
            end else begin
              int pick;
              bit both;
              // a bag with no rows can be poisoned too, and goes as poisoned
              pick = $urandom_range(0, 99);
              both = pick < p_poison / 2;
              add_item(s, 1'b0, j.home[t], j.seq, j.sample_base + b, t, j.lines[t], pick < p_empty || both,
                       both || (pick >= p_empty && pick < p_empty + p_poison), order[s][n], j.dim[t]);
            end
          end
        end
      end
    end
  endtask

  function automatic int random_members(int home, int count);
    int mask;
    int others[$];
    mask = 1 << home;
    for (int s = 0; s < SLOTS; s++) if (active[s] && s != home) others.push_back(s);
    others.shuffle();
    for (int k = 0; k < count - 1 && k < others.size(); k++) mask |= 1 << others[k];
    return mask;
  endfunction

  function automatic int group_mask();
    int mask;
    mask = 0;
    for (int s = 0; s < SLOTS; s++) if (active[s]) mask |= 1 << s;
    return mask;
  endfunction

  // random jobs: sharded tables with random homes, member masks and row lengths
  task automatic make_jobs(int count, int seq_first, int samples_max, int tables_max, bit full_masks);
    n_jobs = count;
    for (int n = 0; n < count; n++) begin
      bit any;
      jobs[n].seq = (seq_first + n) & 16'hffff;
      jobs[n].samples = $urandom_range(1, samples_max);
      jobs[n].sample_base = $urandom_range(0, 3) == 0 ? $urandom_range(0, (1 << BATCH_W) - 1 - samples_max) : 0;
      jobs[n].tables = $urandom_range(1, tables_max);
      any = 1'b0;
      for (int t = 0; t < MAX_TABLES; t++) begin
        jobs[n].sharded[t] = t < jobs[n].tables && $urandom_range(0, 4) != 0;
        jobs[n].home[t] = slot_at($urandom_range(0, n_inst - 1));
        jobs[n].members[t] = full_masks ? group_mask() : random_members(jobs[n].home[t], $urandom_range(2, n_inst));
        jobs[n].lines[t] = $urandom_range(0, 2) == 0 ? MAX_LINES : $urandom_range(1, MAX_LINES);
        if (jobs[n].sharded[t]) any = 1'b1;
      end
      if (!any) jobs[n].sharded[0] = 1'b1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      order[s].delete();
      for (int n = 0; n < count; n++) order[s].push_back(n);
    end
  endtask

  function automatic int slot_at(int n);
    int k;
    k = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (active[s]) begin
        if (k == n) return s;
        k++;
      end
    end
    return -1;
  endfunction

  // the group: instance numbers drawn at random for fewer than eight instances
  task automatic setup(int count);
    int ids[$];
    n_inst = count;
    for (int i = 0; i < SLOTS; i++) ids.push_back(i);
    ids.shuffle();
    for (int s = 0; s < SLOTS; s++) begin
      active[s] = s < count;
      id_of[s] = ids[s];
      slot_of[ids[s]] = s;
      inst_id[s] = INST_W'(ids[s]);
      rst_req[s] = 1'b1;
      enable_req[s] = 1'b0;
      timeout_cfg[s] = 0;
      item_pos[s] = 0;
      item_stop[s] = -1;
      req_pos[s] = 0;
      req_stop[s] = -1;
      p_item[s] = 80;
      p_req[s] = 70;
      p_rsp[s] = 80;
      p_mready[s] = 80;
      cut_item[s] = -1;
      cut_stalled[s] = 1'b0;
      for (int d = 0; d < SLOTS; d++) begin
        hold_pair[s][d] = 1'b0;
        pair_last_ready[s][d] = 0;
        pair_epoch[s][d] = 0;
      end
    end
    p_svalid = 85;
    lat_min = 1;
    lat_max = 40;
  endtask

  // reset of a set of instances; enable rises in the first cycle after reset
  task automatic reset_group(int mask, int cycles);
    @(negedge clk);
    for (int s = 0; s < SLOTS; s++) if (mask[s]) rst_req[s] = 1'b1;
    repeat (cycles) @(negedge clk);
    for (int s = 0; s < SLOTS; s++) begin
      if (!mask[s]) continue;
      rst_req[s] = 1'b0;
      enable_req[s] = 1'b1;
      item_xfer[s] = 0;
    end
  endtask

  function automatic bit drivers_done();
    for (int s = 0; s < SLOTS; s++) begin
      if (!active[s]) continue;
      if (item_pos[s] < items[s].size() && !(item_stop[s] >= 0 && item_pos[s] >= item_stop[s])) return 1'b0;
      if (req_pos[s] < requests[s].size() && !(req_stop[s] >= 0 && req_pos[s] >= req_stop[s])) return 1'b0;
      if (req_q[s].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit network_empty();
    for (int d = 0; d < SLOTS; d++) begin
      if (pres_valid[d]) return 1'b0;
      for (int s = 0; s < SLOTS; s++) if (netq[s][d].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_quiet(int limit);
    int start;
    start = cycle;
    forever begin
      @(negedge clk);
      if (drivers_done() && network_empty() && cycle - net_activity > QUIET_CYCLES) break;
      if (cycle - start > limit) begin
        fail($sformatf("no quiet point within %0d cycles", limit));
        dump_state();
        break;
      end
    end
  endtask

  task automatic dump_state();
    for (int s = 0; s < SLOTS; s++) begin
      if (!active[s]) continue;
      $display("  slot %0d (instance %0d): items %0d/%0d stop %0d, requests %0d/%0d stop %0d, open requests %0d, idle %0b, status wait %0b src %0d synced %b",
               s, id_of[s], item_pos[s], items[s].size(), item_stop[s], req_pos[s], requests[s].size(), req_stop[s],
               req_q[s].size(), idle[s], status[s].home_wait, status[s].wait_src, status[s].synced);
      for (int d = 0; d < SLOTS; d++) begin
        if (!active[d] || d == s) continue;
        $display("    to slot %0d: credit %0d in flight %0d queued beats %0d, buffered at %0d: %0d packets held %0d",
                 d, credit[s][d], inflight[s][d], netq[s][d].size(), d, part[d][s].size(), held[d][s]);
      end
    end
  endtask

  // what must hold once everything has drained
  task automatic check_quiet();
    for (int d = 0; d < SLOTS; d++) begin
      int synced_mask;
      if (!active[d]) continue;
      if (!idle[d]) fail($sformatf("slot %0d not idle at the end", d));
      if (status[d].home_wait) fail($sformatf("slot %0d status shows a home wait at the end", d));
      synced_mask = 0;
      for (int s = 0; s < SLOTS; s++) begin
        if (!active[s] || s == d) continue;
        if (synced_at[d][s]) synced_mask |= 1 << id_of[s];
        if (answer_pending[d][s]) fail($sformatf("slot %0d never answered the sync of slot %0d", d, s));
        if (enable_pending[d][s]) fail($sformatf("slot %0d never sent its sync to slot %0d", d, s));
        // stale heads are dropped by the background drain
        while (part[d][s].size() != 0 && part[d][s][0].complete
               && (part[d][s][0].stale || older(part[d][s][0].seq, current_recent[d])
                   || (failed_valid[d][s] && failed_seq[d][s] == part[d][s][0].seq)))
          drop_record(d, s, 0);
        begin
          int left;
          left = 0;
          foreach (part[d][s][i]) left += 1 + part[d][s][i].lines;
          if (held[d][s] != left)
            fail($sformatf("slot %0d holds %0d lines from slot %0d unreturned, %0d lines still buffered", d,
                           held[d][s], s, left));
          if (stable(s, d) && credit[s][d] != PART - left)
            fail($sformatf("slot %0d ends with %0d lines of credit toward slot %0d", s, credit[s][d], d));
          if (!stable(s, d)) fail($sformatf("pair %0d to %0d not back in step at the end", s, d));
        end
      end
      if (int'(status[d].synced) != synced_mask)
        fail($sformatf("slot %0d status synced %b, expected %b", d, status[d].synced, synced_mask));
      if (sent_done[d].size() != 0) fail($sformatf("slot %0d: %0d bag packets without a member sent pulse", d, sent_done[d].size()));
      foreach (exp_logs[d][i])
        fail($sformatf("slot %0d: log cause %0d src %0d seq %0d expected, never seen", d, exp_logs[d][i].cause,
                       exp_logs[d][i].src, exp_logs[d][i].seq));
      foreach (seen_logs[d][i])
        fail($sformatf("slot %0d: log cause %0d src %0d seq %0d sample %0d tpos %0d not expected", d, seen_logs[d][i].cause,
                       seen_logs[d][i].src, seen_logs[d][i].seq, seen_logs[d][i].sample, seen_logs[d][i].tpos));
      exp_logs[d].delete();
      seen_logs[d].delete();
      check_count(d, "packets sent", e_pkt_sent[d], pkts_sent[d]);
      check_count(d, "beats sent", e_beat_sent[d], beats_sent[d]);
      check_count(d, "packets received", e_pkt_recv[d], x_pkt_recv[d]);
      check_count(d, "beats received", e_beat_recv[d], x_beat_recv[d]);
      check_count(d, "timeouts", e_timeouts[d], x_timeouts[d]);
      check_count(d, "failures", e_failures[d], x_failures[d]);
      check_count(d, "syncs", e_syncs[d], x_syncs[d]);
      check_count(d, "drops", e_drops[d], x_drops[d]);
    end
  endtask

  task automatic check_count(int d, string name, int seen, int expected);
    if (seen != expected) fail($sformatf("slot %0d %s counted %0d, expected %0d", d, name, seen, expected));
  endtask

  // outcomes of the combine answers, for the directed cases
  function automatic int count_answers(int d, int job, int src, int answer, int cause);
    int n;
    n = 0;
    foreach (outcomes[d][i]) begin
      if ((job < 0 || outcomes[d][i].job == job) && (src < 0 || outcomes[d][i].src == src)
          && (answer < 0 || outcomes[d][i].answer == answer) && (cause == C_NONE || outcomes[d][i].cause == cause))
        n++;
    end
    return n;
  endfunction

  function automatic int all_fails(int job);
    int n;
    n = 0;
    for (int d = 0; d < SLOTS; d++) if (active[d]) n += count_answers(d, job, -1, A_FAIL, C_NONE);
    return n;
  endfunction

  // every request answered for every source, and the count of each kind of answer as sent
  task automatic check_complete(int job);
    for (int d = 0; d < SLOTS; d++) begin
      int expected;
      if (!active[d]) continue;
      expected = 0;
      foreach (requests[d][i]) if (job < 0 || requests[d][i].job == job) expected += ones(requests[d][i].sources);
      if (count_answers(d, job, -1, -1, C_NONE) != expected)
        fail($sformatf("slot %0d job %0d: %0d answers, expected %0d", d, job, count_answers(d, job, -1, -1, C_NONE), expected));
    end
  endtask

  // answers of a clean job: each source's answer is what that member sent for the bag
  task automatic check_clean(int job);
    for (int d = 0; d < SLOTS; d++) begin
      if (!active[d]) continue;
      for (int s = 0; s < SLOTS; s++) begin
        int sent_empty;
        int sent_poison;
        int sent_data;
        if (!active[s]) continue;
        sent_empty = 0;
        sent_poison = 0;
        sent_data = 0;
        foreach (items[s][k]) begin
          if (items[s][k].marker || items[s][k].dest != d || items[s][k].job != job) continue;
          if (items[s][k].poison) sent_poison++;
          else if (items[s][k].empty) sent_empty++;
          else sent_data++;
        end
        if (count_answers(d, job, s, A_FAIL, C_NONE) != 0)
          fail($sformatf("job %0d: slot %0d failed source slot %0d %0d times", job, d, s, count_answers(d, job, s, A_FAIL, C_NONE)));
        if (count_answers(d, job, s, A_EMPTY, C_NONE) != sent_empty || count_answers(d, job, s, A_POISON, C_NONE) != sent_poison
            || count_answers(d, job, s, A_DATA, C_NONE) != sent_data)
          fail($sformatf("job %0d: slot %0d answered source slot %0d with %0d data %0d empty %0d poison, sent %0d %0d %0d",
                         job, d, s, count_answers(d, job, s, A_DATA, C_NONE), count_answers(d, job, s, A_EMPTY, C_NONE),
                         count_answers(d, job, s, A_POISON, C_NONE), sent_data, sent_empty, sent_poison));
      end
    end
  endtask

  // start: the whole group out of reset, everything running
  task automatic start_group();
    for (int s = 0; s < SLOTS; s++) begin
      for (int d = 0; d < SLOTS; d++) begin
        netq[s][d].delete();
        credit[s][d] = PART;
        inflight[s][d] = 0;
        ret_inflight[s][d] = 0;
        pair_current[s][d] = 0;
      end
      outcomes[s].delete();
      pres_valid[s] = 1'b0;
    end
    reset_group(group_mask(), 5);
  endtask

  `include "tb_xchg_tests.svh"

  initial begin
    int seed;
    int insts;
    cycle = 0;
    errors = 0;
    net_activity = 0;
    total_rsp_beats = 0;
    total_fail_answers = 0;
    total_pkts = 0;
    first_cycle_beats = 0;
    next_uid = 0;
    rate_first = 0;
    rate_check = 1'b0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("insts=%d", insts)) insts = 3;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    trace = $test$plusargs("trace");
    for (int s = 0; s < SLOTS; s++) begin
      rst_req[s] = 1'b1;
      rst_n[s] = 1'b0;
      rst_prev[s] = 1'b0;
      active[s] = 1'b0;
      enable_req[s] = 1'b0;
      mem_valid[s] = 1'b0;
      req_valid[s] = 1'b0;
      rsp_ready[s] = 1'b0;
      m_tready[s] = 1'b0;
      s_tvalid[s] = 1'b0;
      inst_id[s] = INST_W'(s);
      pres_valid[s] = 1'b0;
      cut_item[s] = -1;
    end
    run_test(test_name, insts);
    $display("xchg %s, %0d instances: %0d cycles, %0d packets, %0d response beats, %0d fail answers: %s", test_name, n_inst,
             cycle, total_pkts, total_rsp_beats, total_fail_answers, errors == 0 ? "pass" : "FAIL");
    if (errors != 0) $fatal(1, "exchange unit test failed");
    $finish;
  end

endmodule
