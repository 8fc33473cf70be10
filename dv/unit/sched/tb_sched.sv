module tb_sched;
  import msm_pkg::*;

  parameter int LANDING_BYTES = 16384;

  localparam int LINES = LANDING_BYTES / LINE_BYTES;
  localparam int SLOTS = LINES / 4;
  localparam int HIST_DEPTH = 256;
  localparam int NEXT_MAX = 255;
  localparam int MAX_DEG = 8;
  localparam int WINDOW_MIN = 4 * MAX_ROW_LINES;
  localparam int WATCHDOG = 200000;

  // credit kinds, also the bits of the return hold mask
  localparam int RES_LINES = 0;
  localparam int RES_SLOTS = 1;
  localparam int RES_READERS = 2;
  localparam int RES_IDS = 3;

  typedef struct {
    int tpos;
    int lines;
    logic [LINE_ADDR_W-1:0] line;
    bit bag_first;
    bit sample_start;
    bit job_start;
  } row_spec_t;

  typedef struct {
    row_t   row;
    longint due;
  } flight_t;

  typedef struct {
    int addr;
    int tag;
    int interval;
    int tpos;
  } note_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic row_valid;
  logic row_ready;
  row_t row;
  logic iss_valid;
  logic iss_ready;
  iss_t iss;
  cred_t cred;
  logic [TBL_PORTS-1:0] id_ret;
  logic [9:0] latency;
  logic idle;

  msm_sched #(
      .LANDING_BYTES(LANDING_BYTES)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_row_valid(row_valid),
      .o_row_ready(row_ready),
      .i_row      (row),
      .o_iss_valid(iss_valid),
      .i_iss_ready(iss_ready),
      .o_iss      (iss),
      .i_cred     (cred),
      .i_id_ret   (id_ret),
      .i_latency  (latency),
      .o_idle     (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // results
  int            passed;
  int            failed;
  longint        cycle;

  // stimulus
  row_t          drive_q          [         $];
  int            push_gap;
  int            gap_left;
  int            ready_pct;
  int            seed;

  // scoreboard and credit model
  row_t          expect_q         [         $];
  flight_t       flight_q         [         $];
  int            ret_delay;
  bit      [3:0] hold;
  int            avail_lines;
  int            avail_slots;
  int            avail_readers;
  int            avail_ids        [ TBL_PORTS];
  int            owed_lines;
  int            owed_slots;
  int            owed_readers;
  int            owed_ids         [ TBL_PORTS];
  int            in_flight;
  int            issued_total;
  int            last_issue_cycle;
  int            order_errors;
  int            credit_errors;

  // history model
  int            m_seq;
  bit            m_started;
  bit            m_first_sample;
  bit            m_new_table;
  int            m_max_table;
  bit            m_has            [NUM_TABLES];
  int            m_newest         [NUM_TABLES];
  bit            m_valid          [NUM_TABLES];
  bit            m_seen           [NUM_TABLES];
  int            m_deg            [NUM_TABLES];
  note_t         note_expect_q    [         $];
  note_t         note_seen_q      [         $];
  int            note_errors;
  int            notes_checked;
  int            notes_saturated;
  int            deg_errors;
  int            degs_checked;
  int            walk_expect      [         $];
  int            walk_reads       [         $];
  int            walk_errors;
  int            walks_checked;
  bit            walk_on;
  bit            walk_check;
  int            deg_tables;
  int            deg_probe;
  int            deg_log          [         $];

  // window observation
  bit            watch_window;
  int            window_limit;
  int            max_in_flight;
  int            window_errors;

  function automatic row_t make_row(input row_spec_t spec);
    row_t r;
    r = '0;
    r.meta.tpos = TABLE_W'(spec.tpos);
    r.meta.job_start = spec.job_start;
    r.meta.sample_start = spec.sample_start;
    r.meta.ord = spec.bag_first ? '0 : ORD_W'(1);
    r.meta.last = 1'b1;
    r.meta.fmt = FMT_BF16;
    r.meta.dim = DIM_W'(32 * spec.lines);
    r.meta.weight = FP32_ONE;
    r.line = spec.line;
    r.lines = ROW_LINES_W'(spec.lines);
    return r;
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] rand_line(input int port);
    logic [LINE_ADDR_W-1:0] line;
    line = {$urandom(), $urandom()};
    line[5:0] = 6'd0;
    if (port >= 0 && port_hash(line) != 1'(port)) begin
      line[6] = ~line[6];
    end
    return line;
  endfunction

  // one bag of rows, appended to the drive queue
  task automatic add_bag(input int tpos, input int rows, input int lines, input bit sample_start,
                         input bit job_start, input int port);
    row_spec_t spec;
    for (int i = 0; i < rows; i++) begin
      spec.tpos = tpos;
      spec.lines = lines;
      spec.line = rand_line(port);
      spec.bag_first = i == 0;
      spec.sample_start = sample_start && i == 0;
      spec.job_start = job_start && i == 0;
      drive_q.push_back(make_row(spec));
    end
  endtask

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // model: sample boundary and bag start rules, in issue order
  task automatic model_issue(input row_t r);
    int t;
    t = int'(r.meta.tpos);
    if (r.meta.sample_start) begin
      bit new_next;
      new_next = m_started && !r.meta.job_start && !m_valid[t] && !m_seen[t];
      if (r.meta.job_start || !m_started) begin
        for (int i = 0; i < NUM_TABLES; i++) begin
          m_deg[i]   = 0;
          m_valid[i] = 0;
          m_has[i]   = 0;
        end
      end else if (m_new_table) begin
        for (int i = 0; i < NUM_TABLES; i++) begin
          m_deg[i]   = 0;
          m_valid[i] = m_seen[i];
          m_has[i]   = 0;
        end
      end else begin
        for (int i = 0; i < NUM_TABLES; i++) begin
          m_valid[i] = m_valid[i] || m_seen[i];
          if (m_seen[i]) m_deg[i] = m_deg[i] == MAX_DEG - 1 ? m_deg[i] : m_deg[i] + 1;
          else m_deg[i] = m_deg[i] == 0 ? 0 : m_deg[i] - 1;
        end
      end
      m_new_table = new_next;
      if (r.meta.job_start || !m_started) m_max_table = t;
      m_first_sample = r.meta.job_start || !m_started;
      m_started = 1;
      for (int i = 0; i < NUM_TABLES; i++) m_seen[i] = 0;
    end else if (r.meta.ord == '0 && !m_first_sample && !m_valid[t] && !m_seen[t]) begin
      m_new_table = 1;
    end

    if (r.meta.ord == '0) begin
      if (t > m_max_table) m_max_table = t;
      if (m_has[t]) begin
        note_t n;
        n.addr = m_newest[t] % HIST_DEPTH;
        n.tag = (m_newest[t] / HIST_DEPTH) % 256;
        n.interval = m_seq - 1 - m_newest[t];
        if (n.interval > NEXT_MAX) begin
          n.interval = NEXT_MAX;
          notes_saturated++;
        end
        n.tpos = t;
        note_expect_q.push_back(n);
      end
      m_seen[t] = 1;
    end
    m_has[t] = 1;
    m_newest[t] = m_seq;
    m_seq++;
  endtask

  // walk order: valid tables, cyclic from the table that opened the sample
  task automatic model_walk(input int from);
    walk_expect.delete();
    for (int k = 0; k <= m_max_table; k++) begin
      int i;
      i = (from + k) % (m_max_table + 1);
      if (m_valid[i]) walk_expect.push_back(i);
    end
  endtask

  task automatic check_degrees(input int tables);
    for (int t = 0; t < tables; t++) begin
      degs_checked++;
      if (int'(u_dut.u_hist.deg_r[t]) != m_deg[t]) begin
        deg_errors++;
        $display("degree mismatch table %0d: rtl %0d model %0d", t, u_dut.u_hist.deg_r[t] + 1,
                 m_deg[t] + 1);
      end
    end
  endtask

  // one cycle: sample at the falling edge, then drive for the next rising edge
  task automatic step();
    bit ready_next;
    bit valid_next;
    @(negedge clk);
    cycle++;

    // annotation writes and walk reads
    if (u_dut.u_hist.ann_valid_r) begin
      note_t n;
      logic [15:0] data;
      data = u_dut.u_hist.ann_data_r;
      n.addr = int'(u_dut.u_hist.ann_addr_r);
      n.tag = int'(data[15:8]);
      n.interval = int'(data[7:0]);
      n.tpos = -1;
      note_seen_q.push_back(n);
    end
    while (note_seen_q.size() != 0 && note_expect_q.size() != 0) begin
      note_t e;
      note_t s;
      e = note_expect_q.pop_front();
      s = note_seen_q.pop_front();
      notes_checked++;
      if (e.addr != s.addr || e.tag != s.tag || e.interval != s.interval) begin
        note_errors++;
        $display("annotation mismatch: rtl addr %0d tag %0d next %0d, model %0d %0d %0d", s.addr,
                 s.tag, s.interval, e.addr, e.tag, e.interval);
      end
    end
    if (u_dut.u_hist.walk_start) begin
      walk_on = 1;
      walk_reads.delete();
    end
    if (walk_on && u_dut.u_hist.walk_read) walk_reads.push_back(int'(u_dut.u_hist.walk_idx_r));
    if (walk_on && u_dut.u_hist.walk_done && !u_dut.u_hist.walk_kill) begin
      walk_on = 0;
      if (walk_check) begin
        walks_checked++;
        if (walk_reads != walk_expect) begin
          walk_errors++;
          $display("walk order mismatch: rtl %p model %p", walk_reads, walk_expect);
        end
      end
    end
    if (u_dut.u_hist.walk_kill) walk_on = 0;

    // issue handshake at the coming rising edge
    ready_next = $urandom_range(99) < ready_pct;
    iss_ready <= ready_next;
    if (iss_valid && ready_next) begin
      row_t e;
      int   p;
      if (expect_q.size() == 0) begin
        order_errors++;
        $display("issue with nothing outstanding");
      end else begin
        e = expect_q.pop_front();
        if (iss.meta != e.meta || iss.line != e.line || iss.lines != e.lines
            || iss.port != port_hash(
                e.line
            )) begin
          order_errors++;
          $display("issue order mismatch: line %h, expected %h", iss.line, e.line);
        end
      end
      p = int'(iss.port);
      if (int'(iss.lines) > avail_lines || avail_slots < 1 || avail_readers < 1
          || avail_ids[p] < 1) begin
        credit_errors++;
        $display("issue beyond credits: lines %0d/%0d slots %0d readers %0d ids %0d", iss.lines,
                 avail_lines, avail_slots, avail_readers, avail_ids[p]);
      end
      avail_lines -= int'(iss.lines);
      avail_slots--;
      avail_readers--;
      avail_ids[p]--;
      in_flight += int'(iss.lines);
      flight_q.push_back('{row: e, due: cycle + ret_delay});
      issued_total++;
      last_issue_cycle = int'(cycle);
      // backward rows stay out of the history, so the model skips them too
      if (e.meta.kind == ROW_FWD) model_issue(e);
      if (iss.meta.sample_start && e.meta.kind == ROW_FWD) begin
        model_walk(int'(e.meta.tpos));
        if (deg_tables != 0) check_degrees(deg_tables);
        deg_log.push_back(int'(u_dut.u_hist.deg_r[deg_probe]));
      end
    end
    if (in_flight > max_in_flight) max_in_flight = in_flight;
    if (watch_window && in_flight > window_limit) begin
      window_errors++;
      $display("in-flight lines %0d above the window %0d", in_flight, window_limit);
    end

    // row push at the coming rising edge
    valid_next = drive_q.size() != 0 && gap_left == 0;
    row_valid <= valid_next;
    if (drive_q.size() != 0) row <= drive_q[0];
    if (valid_next && row_ready) begin
      expect_q.push_back(drive_q.pop_front());
      gap_left = push_gap;
    end else if (gap_left > 0) begin
      gap_left--;
    end

    // landing model: rows come back after a delay, held resources stay owed
    if (flight_q.size() != 0 && flight_q[0].due <= cycle) begin
      flight_t f;
      f = flight_q.pop_front();
      owed_lines += int'(f.row.lines);
      owed_slots++;
      owed_readers++;
      owed_ids[int'(port_hash(f.row.line))]++;
      in_flight -= int'(f.row.lines);
    end
    cred   <= '0;
    id_ret <= '0;
    if (!hold[RES_LINES] && owed_lines != 0) begin
      int n;
      n = owed_lines > 63 ? 63 : owed_lines;
      cred.lines <= 6'(n);
      owed_lines -= n;
      avail_lines += n;
    end
    if (!hold[RES_SLOTS] && owed_slots != 0) begin
      int n;
      n = owed_slots > 3 ? 3 : owed_slots;
      cred.slots <= 2'(n);
      owed_slots -= n;
      avail_slots += n;
    end
    if (!hold[RES_READERS] && owed_readers != 0) begin
      int n;
      n = owed_readers > 3 ? 3 : owed_readers;
      cred.readers <= 2'(n);
      owed_readers -= n;
      avail_readers += n;
    end
    for (int p = 0; p < TBL_PORTS; p++) begin
      if (!hold[RES_IDS] && owed_ids[p] != 0) begin
        cred.ids[p] <= 1'b1;
        owed_ids[p]--;
        avail_ids[p]++;
      end
      if (!hold[RES_IDS] && owed_ids[p] != 0) begin
        id_ret[p] <= 1'b1;
        owed_ids[p]--;
        avail_ids[p]++;
      end
    end
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic drain(input string name);
    int start;
    start = int'(cycle);
    while ((drive_q.size() != 0 || expect_q.size() != 0 || flight_q.size() != 0
            || owed_lines != 0 || owed_slots != 0 || owed_readers != 0 || owed_ids[0] != 0
            || owed_ids[1] != 0) && int'(cycle) - start < WATCHDOG) begin
      step();
    end
    run(20);
    check(drive_q.size() == 0 && expect_q.size() == 0, {name, ": every row issued"});
    check(
        avail_lines == LINES && avail_slots == SLOTS && avail_readers == SLOTS
          && avail_ids[0] == TBL_IDS && avail_ids[1] == TBL_IDS,
        {name, ": credits back"});
    check(idle, {name, ": idle after drain"});
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    row_valid <= 1'b0;
    cred <= '0;
    id_ret <= '0;
    iss_ready <= 1'b0;
    drive_q.delete();
    expect_q.delete();
    flight_q.delete();
    note_expect_q.delete();
    note_seen_q.delete();
    avail_lines = LINES;
    avail_slots = SLOTS;
    avail_readers = SLOTS;
    avail_ids[0] = TBL_IDS;
    avail_ids[1] = TBL_IDS;
    owed_lines = 0;
    owed_slots = 0;
    owed_readers = 0;
    owed_ids[0] = 0;
    owed_ids[1] = 0;
    in_flight = 0;
    max_in_flight = 0;
    hold = '0;
    gap_left = 0;
    push_gap = 0;
    watch_window = 0;
    walk_on = 0;
    walk_check = 1;
    deg_tables = 4;
    deg_probe = 0;
    deg_log.delete();
    last_issue_cycle = int'(cycle);
    m_max_table = 0;
    m_seq = 0;
    m_started = 0;
    m_first_sample = 0;
    m_new_table = 0;
    for (int i = 0; i < NUM_TABLES; i++) begin
      m_has[i]   = 0;
      m_valid[i] = 0;
      m_seen[i]  = 0;
      m_deg[i]   = 0;
    end
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
  endtask

  // errors counted by the monitors since the last call
  task automatic check_monitors(input string name);
    check(order_errors == 0, {name, ": issue order equals arrival order"});
    check(credit_errors == 0, {name, ": no issue beyond credits"});
    check(note_errors == 0 && note_expect_q.size() == 0 && note_seen_q.size() == 0, {
          name, ": NextInterval annotations match the model"});
    check(walk_errors == 0, {name, ": walk visits the index table in order"});
    check(deg_errors == 0, {name, ": degrees match the model"});
    order_errors = 0;
    credit_errors = 0;
    note_errors = 0;
    walk_errors = 0;
    deg_errors = 0;
  endtask

  // paper walk-through: one sample A1 B1 C1 D1 A2 D2 A3 D3, then A B D with C absent
  task automatic test_paper();
    int a_notes[$];
    int walks_before;
    int notes_before;
    reset_dut();
    cfg.full_credit = 1'b1;
    latency = 10'd500;
    push_gap = 4;
    ready_pct = 100;
    ret_delay = 30;
    notes_before = notes_checked;
    walks_before = walks_checked;
    for (int s = 0; s < 5; s++) begin
      int order[$];
      if (s == 0) order = '{0, 1, 2, 3, 0, 3, 0, 3};
      else order = '{0, 1, 3, 0, 3, 0, 3};
      foreach (order[i]) add_bag(order[i], 1, 2, i == 0, s == 0 && i == 0, -1);
    end

    // rows 0, 4 and 6 are A's in the first sample; rows 0 and 4 are annotated once each
    while (drive_q.size() != 0 || expect_q.size() != 0) begin
      step();
      if (u_dut.u_hist.ann_valid_r) begin
        logic [15:0] data;
        data = u_dut.u_hist.ann_data_r;
        if (data[15:8] == 8'd0 && (u_dut.u_hist.ann_addr_r == 8'd0
            || u_dut.u_hist.ann_addr_r == 8'd4)) begin
          a_notes.push_back(int'(data[7:0]));
        end
      end
    end
    run(60);
    check(a_notes.size() == 2 && a_notes[0] == 3 && a_notes[1] == 1,
          "paper: A's NextInterval inside a sample is 3 then 1");
    check(deg_log.size() == 5 && deg_log[2] + 1 == 3,
          "paper: degree of A reaches 3 at the third sample");
    check(int'(u_dut.u_hist.deg_r[2]) == m_deg[2] && m_deg[2] == 0 && u_dut.u_hist.valid_r[2],
          "paper: C kept in the index table with its degree lowered");
    check(walk_expect.size() == 4 && walk_expect[2] == 2,
          "paper: walk order from A is A B C D with C kept");
    check(walks_checked - walks_before >= 3, "paper: walks completed and compared");
    check(notes_checked - notes_before >= 25, "paper: annotations compared");
    drain("paper");
    check_monitors("paper");
  endtask

  // tables dropping out of a sample and returning keep their entries
  task automatic test_dropout();
    int notes_before;
    reset_dut();
    cfg.full_credit = 1'b1;
    latency = 10'd300;
    push_gap = 3;
    ready_pct = 100;
    ret_delay = 40;
    deg_probe = 2;
    notes_before = notes_checked;
    // samples 0-3 every table, 4 and 5 without C, 6 without B and C, 7-9 every table
    for (int s = 0; s < 10; s++) begin
      bit first;
      first = 1;
      for (int t = 0; t < 4; t++) begin
        if ((s == 4 || s == 5 || s == 6) && t == 2) continue;
        if (s == 6 && t == 1) continue;
        add_bag(t, 2 + t, 1 + t, first, s == 0 && first, -1);
        first = 0;
      end
    end
    while (drive_q.size() != 0 || expect_q.size() != 0) step();
    run(40);
    check(deg_log.size() == 10, "dropout: every sample start seen");
    if (deg_log.size() == 10) begin
      check(deg_log[4] == 4 && deg_log[5] == 3 && deg_log[6] == 2 && deg_log[7] == 1,
            "dropout: degree of C lowered while absent");
      check(deg_log[8] == 2 && deg_log[9] == 3, "dropout: degree of C raised after return");
    end
    check(u_dut.u_hist.valid_r[2] && u_dut.u_hist.valid_r[1], "dropout: entries kept");
    check(notes_checked - notes_before == 32, "dropout: returning tables annotated");
    drain("dropout");
    check_monitors("dropout");
  endtask

  // first sample of a new job clears degrees and ignores the old history
  task automatic test_job_reset();
    int notes_before;
    reset_dut();
    cfg.full_credit = 1'b0;
    latency = 10'd200;
    push_gap = 2;
    ready_pct = 100;
    ret_delay = 40;
    deg_tables = 3;
    for (int s = 0; s < 6; s++) begin
      for (int t = 0; t < 3; t++) add_bag(t, 2, 2, t == 0, s == 0 && t == 0, -1);
    end
    while (drive_q.size() != 0 || expect_q.size() != 0) step();
    run(40);
    check(int'(u_dut.u_hist.deg_r[0]) == 5 && m_deg[0] == 5, "job reset: degree built up first");
    notes_before = notes_checked;
    for (int s = 0; s < 2; s++) begin
      for (int t = 0; t < 3; t++) add_bag(t, 2, 2, t == 0, s == 0 && t == 0, -1);
    end
    while (drive_q.size() != 0 || expect_q.size() != 0) step();
    run(40);
    // the new job's first sample annotates nothing, its second one entry per table
    check(notes_checked - notes_before == 3, "job reset: old generation not annotated");
    check(deg_log.size() == 8 && deg_log[6] == 0 && deg_log[7] == 1,
          "job reset: degree restarted at 1");
    drain("job reset");
    check_monitors("job reset");
  endtask

  // a bag start more than NEXT_MAX rows after the table's newest entry saturates NextInterval
  task automatic test_long_gap();
    int notes_before;
    int saturated_before;
    reset_dut();
    cfg.full_credit = 1'b1;
    latency = 10'd200;
    push_gap = 0;
    ready_pct = 100;
    ret_delay = 20;
    notes_before = notes_checked;
    saturated_before = notes_saturated;
    for (int s = 0; s < 3; s++) begin
      add_bag(0, 1, 1, 1'b1, s == 0, -1);
      add_bag(1, s == 0 ? NEXT_MAX + 45 : NEXT_MAX, 1, 1'b0, 1'b0, -1);
      add_bag(2, 2, 1, 1'b0, 1'b0, -1);
    end
    while (drive_q.size() != 0 || expect_q.size() != 0) step();
    run(40);
    check(notes_saturated - saturated_before == 4, "long gap: saturated NextInterval expected");
    check(notes_checked - notes_before == 6, "long gap: annotations compared");
    drain("long gap");
    check_monitors("long gap");
  endtask

  // hold one credit kind; issue stops exactly when it runs out and resumes on return
  task automatic test_credit(input int res, input string name);
    int   lines;
    int   rows;
    int   stall_start;
    bit   other_ok;
    bit   short_ok;
    row_t head;
    reset_dut();
    cfg.full_credit = 1'b1;
    latency = 10'd100;
    ready_pct = 100;
    ret_delay = 8;
    lines = res == RES_LINES ? 13 : 1;
    rows = res == RES_IDS ? 3 * TBL_IDS : 3 * SLOTS;
    hold = 4'(1 << res);
    for (int i = 0; i < rows; i++)
      add_bag(i % 3, 1, lines, i % 3 == 0, i == 0, res == RES_IDS ? 0 : -1);
    while (int'(cycle) - last_issue_cycle < 60) step();
    check(expect_q.size() + drive_q.size() != 0, {name, ": rows left when issue stopped"});
    head = expect_q.size() != 0 ? expect_q[0] : drive_q[0];
    case (res)
      RES_LINES: short_ok = avail_lines < int'(head.lines);
      RES_SLOTS: short_ok = avail_slots == 0;
      RES_READERS: short_ok = avail_readers == 0;
      default: short_ok = avail_ids[0] == 0;
    endcase
    other_ok = (res == RES_LINES || avail_lines >= int'(head.lines))
            && (res == RES_SLOTS || avail_slots > 0) && (res == RES_READERS || avail_readers > 0)
            && (res == RES_IDS || avail_ids[int'(port_hash(head.line))] > 0);
    check(short_ok, {name, ": stopped only once the held credit ran out"});
    check(other_ok, {name, ": every other credit still available"});
    stall_start = issued_total;
    hold = '0;
    run(12);
    check(issued_total > stall_start, {name, ": issue resumes on return"});
    drain(name);
    check_monitors(name);
  endtask

  // random traffic with random returns, ready and both window modes
  task automatic test_random(input bit full_credit);
    string name;
    name = full_credit ? "random full credit" : "random window";
    reset_dut();
    cfg.full_credit = full_credit;
    walk_check = 0;
    deg_tables = 6;
    latency = 10'($urandom_range(20, 300));
    ready_pct = 70;
    push_gap = 0;
    ret_delay = 20;
    for (int s = 0; s < 40; s++) begin
      bit first;
      first = 1;
      for (int t = 0; t < 6; t++) begin
        if ($urandom_range(3) == 0 && !(s == 0 && t == 0)) continue;
        add_bag(t, $urandom_range(1, 6), $urandom_range(1, MAX_ROW_LINES), first, s == 0 && first,
                -1);
        first = 0;
      end
    end
    for (int i = 0; i < 4000 && (drive_q.size() != 0 || expect_q.size() != 0); i++) begin
      step();
      hold = 4'($urandom_range(15)) & ($urandom_range(3) == 0 ? 4'hf : 4'h0);
      ret_delay = $urandom_range(5, 80);
    end
    hold = '0;
    drain(name);
    check_monitors(name);
  endtask

  // stationary traffic: the default window stays within prediction plus margin
  task automatic test_window(input bit full_credit);
    int tables;
    int rows;
    int row_lines;
    int bag;
    int sample_lines;
    int horizon;
    int pred;
    int margin;
    string name;
    name = full_credit ? "window full credit" : "window default";
    reset_dut();
    tables = 4;
    rows = 4;
    row_lines = 4;
    margin = 16;
    cfg.full_credit = full_credit;
    cfg.sched_margin = (LND_LINE_W + 1)'(margin);
    latency = 10'd60;
    ready_pct = 100;
    // with full credit the returns come late enough for the credits to be the limit
    ret_delay = full_credit ? LINES : 150;
    for (int s = 0; s < 24; s++)
      for (int t = 0; t < tables; t++) add_bag(t, rows, row_lines, t == 0, s == 0 && t == 0, -1);

    // model of the walk once every table is at degree 8: bags spaced by one sample
    bag = rows * row_lines;
    sample_lines = tables * bag;
    horizon = 2 * int'(latency);
    pred = 0;
    for (int t = 0; t < tables; t++) begin
      int rem;
      int count;
      rem = horizon - t * bag;
      if (rem > 0) begin
        count = 1;
        for (int k = 1; k < MAX_DEG; k++) if (k * sample_lines < rem) count++;
        pred += count * bag;
      end
    end
    window_limit = pred + margin;
    if (window_limit < WINDOW_MIN) window_limit = WINDOW_MIN;
    if (window_limit > LINES) window_limit = LINES;

    while (m_seq < 11 * tables * rows) step();
    run(ret_delay + 20);
    if (!full_credit) max_in_flight = 0;
    watch_window = !full_credit;
    while (drive_q.size() != 0 || expect_q.size() > 2 * tables * rows) step();
    watch_window = 0;
    $display("%s: model window %0d, rtl window %0d, most lines in flight %0d", name, window_limit,
             u_dut.u_hist.window_r, max_in_flight);
    if (full_credit) begin
      check(max_in_flight > window_limit + 2 * MAX_ROW_LINES, {
            name, ": full credit runs past prediction plus margin"});
    end else begin
      check(window_errors == 0, {name, ": in-flight lines within prediction plus margin"});
      check(max_in_flight >= window_limit - 3 * MAX_ROW_LINES, {
            name, ": the window is used up to its limit"});
      check(int'(u_dut.u_hist.window_r) == window_limit, {name, ": window equals the model"});
    end
    window_errors = 0;
    drain(name);
    check_monitors(name);
  endtask

  // Rows of a backward job in the default mode: they issue up to the credits,
  // past the window that forward traffic left, and leave the history as it was.
  task automatic test_backward();
    int   seq_before;
    int   pos_before;
    int   gen_before;
    int   window_before;
    int   rows;
    int   stall_start;
    row_spec_t spec;
    row_t r;
    reset_dut();
    cfg.full_credit = 1'b0;
    cfg.sched_margin = (LND_LINE_W + 1)'(16);
    latency = 10'd60;
    ready_pct = 100;
    ret_delay = 150;
    for (int s = 0; s < 12; s++)
      for (int t = 0; t < 4; t++) add_bag(t, 4, 4, t == 0, s == 0 && t == 0, -1);
    drain("backward: forward job before");
    seq_before = int'(u_dut.u_hist.seq_r);
    pos_before = int'(u_dut.u_hist.pos_r);
    gen_before = int'(u_dut.u_hist.gen_r);
    window_before = int'(u_dut.u_hist.window_r);
    check(window_before + 4 * MAX_ROW_LINES < LINES, "backward: forward traffic left a window below the credits");

    // targets, state lines and gradient rows with the forward tags set at random
    rows = 3 * LINES / 8;
    for (int i = 0; i < rows; i++) begin
      spec.tpos = i % 5;
      spec.lines = 8;
      spec.line = rand_line(-1);
      spec.bag_first = i % 3 == 0;
      spec.sample_start = $urandom_range(0, 3) == 0;
      spec.job_start = i == 0;
      r = make_row(spec);
      r.meta.kind = i % 3 == 0 ? ROW_TARGET : i % 3 == 1 ? ROW_STATE : ROW_GRAD;
      drive_q.push_back(r);
    end
    ret_delay = 4 * LINES;
    max_in_flight = 0;
    stall_start = issued_total;
    for (int i = 0; i < WATCHDOG && (int'(cycle) - last_issue_cycle < 60 || issued_total == stall_start); i++)
      step();
    $display("backward: forward window %0d, most backward lines in flight %0d of %0d", window_before,
             max_in_flight, LINES);
    check(max_in_flight >= LINES - MAX_ROW_LINES, "backward: rows issue up to the line credits");
    check(max_in_flight > window_before + 2 * MAX_ROW_LINES, "backward: rows run past the forward window");
    check(int'(u_dut.u_hist.seq_r) == seq_before && int'(u_dut.u_hist.pos_r) == pos_before
          && int'(u_dut.u_hist.gen_r) == gen_before, "backward: history position unchanged");
    check(int'(u_dut.u_hist.window_r) == window_before && !u_dut.u_hist.walk_req_r
          && int'(u_dut.u_hist.walk_state_r) == 0, "backward: no walk and the window kept");
    ret_delay = 20;
    drain("backward");
    check(int'(u_dut.u_hist.seq_r) == seq_before, "backward: no history entry written");

    // the next forward job starts its history afresh
    for (int s = 0; s < 6; s++)
      for (int t = 0; t < 3; t++) add_bag(t, 2, 2, t == 0, s == 0 && t == 0, -1);
    drain("backward: forward job after");
    check(int'(u_dut.u_hist.seq_r) == seq_before + 36, "backward: forward rows enter the history again");
    check_monitors("backward");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycle = 0;
    last_issue_cycle = 0;
    issued_total = 0;
    order_errors = 0;
    credit_errors = 0;
    note_errors = 0;
    notes_checked = 0;
    notes_saturated = 0;
    deg_errors = 0;
    degs_checked = 0;
    walk_errors = 0;
    walks_checked = 0;
    window_errors = 0;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.sched_margin = (LND_LINE_W + 1)'(32);
    latency = 10'd100;
    ready_pct = 100;
    ret_delay = 10;
    rst_n = 1'b0;
    row_valid = 1'b0;
    row = '0;
    cred = '0;
    id_ret = '0;
    iss_ready = 1'b0;

    test_paper();
    test_dropout();
    test_job_reset();
    test_long_gap();
    test_credit(RES_LINES, "credit lines");
    test_credit(RES_SLOTS, "credit slots");
    test_credit(RES_READERS, "credit readers");
    test_credit(RES_IDS, "credit ids");
    test_window(1'b0);
    test_window(1'b1);
    test_random(1'b1);
    test_random(1'b0);
    test_backward();

    $display("%0d degree checks, %0d annotations, %0d walks compared", degs_checked, notes_checked,
             walks_checked);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sched unit test failed");
    $finish;
  end

endmodule
