module tb_landing;
  import msm_pkg::*;

  parameter int LANDING_BYTES = 16384;

  localparam int LINES = LANDING_BYTES / LINE_BYTES;
  localparam int SLOTS = LINES / 4;
  localparam int WATCHDOG = 20000;
  localparam int MERGE_WINDOW_DEFAULT = LINES * 3 / 16;

  typedef struct {
    logic [LINE_ADDR_W-1:0] line;
    int                     lines;
    row_meta_t              meta;
    bit                     poison;
  } expect_t;

  typedef struct {
    rd_req_t req;
    int      beat;
    longint  due;
  } burst_t;

  // scenario settings
  typedef struct {
    string name;
    int    rows;
    int    pool;
    int    copies;
    int    copy_pct;
    int    min_latency;
    int    merges_max;
    int    merges_min;
    int    fixed_lines;
    int    min_rate_pct;
    int    reorder_pct;
    int    issue_pct;
    int    rd_ready_pct;
    int    beat_pct;
    int    rb_ready_pct;
    int    poison_pct;
    int    window;
    int    max_latency;
    bit    expect_merges;
    bit    expect_no_merges;
    int    reset_at;
  } scenario_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic iss_valid;
  logic iss_ready;
  iss_t iss;
  logic rd_valid;
  logic rd_ready;
  rd_req_t rd;
  logic [TBL_PORTS-1:0] beat_valid;
  logic [TBL_PORTS-1:0] beat_ready;
  lbeat_t beat[TBL_PORTS];
  logic rb_valid;
  logic rb_ready;
  rbeat_t rb;
  cred_t cred;
  logic lnd_wait;
  logic merge;
  logic idle;

  msm_landing #(
      .LANDING_BYTES(LANDING_BYTES)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cfg       (cfg),
      .i_iss_valid (iss_valid),
      .o_iss_ready (iss_ready),
      .i_iss       (iss),
      .o_rd_valid  (rd_valid),
      .i_rd_ready  (rd_ready),
      .o_rd        (rd),
      .i_beat_valid(beat_valid),
      .o_beat_ready(beat_ready),
      .i_beat      (beat),
      .o_rb_valid  (rb_valid),
      .i_rb_ready  (rb_ready),
      .o_rb        (rb),
      .o_cred      (cred),
      .o_wait      (lnd_wait),
      .o_merge     (merge),
      .o_idle      (idle)
  );

  // the proof's properties, checked on every run
  msm_landing_check #(
      .LINES(LINES),
      .SLOTS(SLOTS)
  ) u_check (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_issue      (iss_valid && iss_ready),
      .i_issue_lines(iss.lines),
      .i_issue_tag  (iss.meta.ord),
      .i_alloc_valid(dut.alloc_valid),
      .i_alloc_slot (dut.alloc_slot),
      .i_alloc_base (dut.alloc_base),
      .i_alloc_lines(dut.alloc_lines),
      .i_row_line   (dut.u_issue.s2_row_r.line),
      .i_row_lines  (dut.u_issue.s2_row_r.lines),
      .i_merge_valid(dut.merge_valid),
      .i_merge_slot (dut.merge_slot),
      .i_push_valid (dut.queue_valid),
      .i_push_slot  (dut.queue_slot),
      .i_push_base  (dut.queue_base),
      .i_push_lines (dut.queue_lines),
      .i_free_valid (dut.free_valid),
      .i_free_slot  (dut.u_slots.free_ptr_r),
      .i_take_valid (dut.u_read.head_take),
      .i_take_slot  (dut.u_read.head_entry_r.slot),
      .i_bank_write (dut.wr_valid & ~dut.rd_en),
      .i_write_word (dut.wr_word),
      .i_bank_read  (dut.rd_en),
      .i_read_word  (dut.rd_word),
      .i_read_slot  (dut.u_read.row_slot_r),
      .i_done_valid (dut.done_valid),
      .i_done_slot  (dut.done_slot),
      .i_rb_take    (rb_valid && rb_ready),
      .i_rb_tag     (rb.meta.ord),
      .i_rb_beat    (rb.beat),
      .i_rb_last    (rb.beat_last),
      .i_cred       (cred),
      .i_quiet      (1'b0)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // random numbers, xorshift so that every simulator gives the same sequence
  longint unsigned rng_state;

  function automatic int unsigned rnd(input int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return range == 0 ? 0 : int'(rng_state[47:16] % range);
  endfunction

  function automatic bit chance(input int pct);
    return rnd(100) < pct;
  endfunction

  // memory image, a hash of the line address
  function automatic logic [31:0] mix(input logic [63:0] value);
    logic [63:0] x;
    x = value * 64'h9E37_79B9_7F4A_7C15;
    x ^= x >> 29;
    x *= 64'hBF58_476D_1CE4_E5B9;
    x ^= x >> 32;
    return x[31:0];
  endfunction

  function automatic logic [LINE_W-1:0] image(input logic [LINE_ADDR_W-1:0] line);
    logic [LINE_W-1:0] data;
    for (int word = 0; word < LINE_W / 32; word++) begin
      data[word*32+:32] = mix({line, 4'(word), 18'h2A5C3});
    end
    return data;
  endfunction

  // poisoned addresses and the beat that carries the error
  int poison_pct;

  function automatic bit bad_line(input logic [LINE_ADDR_W-1:0] line);
    return (mix({22'h1F00D, line}) % 100) < poison_pct;
  endfunction

  function automatic int bad_beat(input logic [LINE_ADDR_W-1:0] line, input int lines);
    return int'(mix({22'h0BEEF, line}) % lines);
  endfunction

  // test state
  scenario_t                   sc;
  int                          passed;
  int                          failed;
  int                          errors;
  longint                      cycle;
  longint                      last_progress;
  expect_t                     expect_q         [        $];
  burst_t                      bursts           [TBL_PORTS] [$];
  logic      [LINE_ADDR_W-1:0] pool             [       ];
  int                          pool_lines       [       ];

  // scheduler credits
  int                          cred_lines;
  int                          cred_slots;
  int                          cred_readers;
  int                          cred_ids         [TBL_PORTS];
  int                          issued;
  int                          delivered;
  int                          merges;
  int                          reads;
  int                          stalls;
  int                          copy_left;
  int                          beats_taken;
  int                          wait_cycles;
  longint                      first_beat_cycle;
  longint                      last_beat_cycle;
  logic      [LINE_ADDR_W-1:0] copy_line;
  int                          copy_lines;
  bit                          traffic_on;
  bit                          next_valid;
  logic      [LINE_ADDR_W-1:0] next_line;
  int                          next_lines;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 10) begin
      $display("[%0d] %s: %s", cycle, sc.name, msg);
    end
  endtask

  function automatic logic [LINE_ADDR_W-1:0] page_line(input int lines);
    logic [LINE_ADDR_W-1:0] line;
    line = {10'(rnd(1024)), 26'(rnd(1 << 26)), 6'(rnd(64))};
    if (int'(line[5:0]) + lines > 64) begin
      line[5:0] = 6'(64 - lines);
    end
    return line;
  endfunction

  function automatic void make_row(output logic [LINE_ADDR_W-1:0] line, output int lines);
    if (copy_left > 0) begin
      copy_left--;
      line  = copy_line;
      lines = copy_lines;
      return;
    end
    if (sc.copies > 0 && chance(sc.copy_pct)) begin
      copy_lines = 1 + rnd(16);
      copy_line  = sc.pool > 0 ? pool[rnd(pool.size())] : page_line(copy_lines);
      if (int'(copy_line[5:0]) + copy_lines > 64) begin
        copy_lines = 64 - int'(copy_line[5:0]);
      end
      copy_left = sc.copies - 1;
      line = copy_line;
      lines = copy_lines;
      return;
    end
    if (sc.pool > 0 && chance(70)) begin
      int index = int'(rnd(pool.size()));
      line  = pool[index];
      // same address with a different line count now and then
      lines = chance(25) ? 1 + int'(rnd(16)) : pool_lines[index];
      if (int'(line[5:0]) + lines > 64) begin
        lines = 64 - int'(line[5:0]);
      end
      return;
    end
    lines = sc.fixed_lines > 0 ? sc.fixed_lines : chance(50) ? 4 : 1 + int'(rnd(16));
    line  = page_line(lines);
  endfunction

  // scheduler: one row per cycle at most, only with every credit in hand
  always @(posedge clk) begin
    if (!rst_n) begin
      iss_valid <= 1'b0;
    end else begin
      logic taken;
      taken = iss_valid && iss_ready;
      if (taken) begin
        expect_t entry;
        entry.line   = iss.line;
        entry.lines  = int'(iss.lines);
        entry.meta   = iss.meta;
        entry.poison = bad_line(iss.line);
        expect_q.push_back(entry);
        issued++;
        last_progress = cycle;
      end
      if ((!iss_valid || taken) && traffic_on && issued + int'(taken) < sc.rows && chance(
              sc.issue_pct
          )) begin
        logic port;
        if (!next_valid) begin
          make_row(next_line, next_lines);
          next_valid = 1'b1;
        end
        port = port_hash(next_line);
        if (cred_lines >= next_lines && cred_slots > 0 && cred_readers > 0 && cred_ids[port] > 0) begin
          cred_lines -= next_lines;
          cred_slots--;
          cred_readers--;
          cred_ids[port]--;
          next_valid = 1'b0;
          iss_valid <= 1'b1;
          iss.line <= next_line;
          iss.lines <= ROW_LINES_W'(next_lines);
          iss.port <= port;
          iss.meta.bag <= BAG_SLOT_W'(rnd(64));
          iss.meta.ord <= ORD_W'(issued + int'(taken));
          iss.meta.last <= 1'(rnd(2));
          iss.meta.fmt <= fmt_e'(rnd(4));
          iss.meta.dim <= DIM_W'(rnd(512));
          iss.meta.weighted <= 1'(rnd(2));
          iss.meta.weight <= 32'(rnd(32'hFFFF_FFFF));
        end else begin
          iss_valid <= 1'b0;
        end
      end else if (taken) begin
        iss_valid <= 1'b0;
      end
    end
  end

  // credits from the landing buffer
  always @(posedge clk) begin
    if (rst_n) begin
      cred_lines += int'(cred.lines);
      cred_slots += int'(cred.slots);
      cred_readers += int'(cred.readers);
      for (int port = 0; port < TBL_PORTS; port++) begin
        cred_ids[port] += int'(cred.ids[port]);
      end
      if (merge) begin
        merges++;
      end
      if (lnd_wait) begin
        wait_cycles++;
      end
      for (int port = 0; port < TBL_PORTS; port++) begin
        if (beat_valid[port] && !beat_ready[port]) begin
          stalls++;
        end
      end
    end
  end

  // read engine: requests land after a random latency, beats return out of order across rows
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ready   <= 1'b0;
      beat_valid <= '0;
      for (int port = 0; port < TBL_PORTS; port++) begin
        bursts[port].delete();
      end
    end else begin
      if (rd_valid && rd_ready) begin
        burst_t burst;
        if ($test$plusargs("trace"))
          $display(
              "[%0d] rd slot %0d ring %0d line %h lines %0d port %0d",
              cycle,
              rd.slot,
              rd.ring,
              rd.line,
              rd.lines,
              rd.port
          );
        burst.req  = rd;
        burst.beat = 0;
        burst.due  = cycle + longint'(sc.min_latency) + longint'(rnd(sc.max_latency));
        bursts[rd.port].push_back(burst);
        reads++;
        if (rd.port != port_hash(rd.line)) begin
          fail("read request on the wrong port");
        end
      end
      rd_ready <= chance(sc.rd_ready_pct);
      for (int port = 0; port < TBL_PORTS; port++) begin
        if ($test$plusargs("trace") && beat_valid[port])
          $display(
              "[%0d] beat p%0d slot %0d ring %0d last %0d rdy %0d",
              cycle,
              port,
              beat[port].slot,
              beat[port].ring,
              beat[port].last,
              beat_ready[port]
          );
        if (!beat_valid[port] || beat_ready[port]) begin
          int choice[$];
          choice.delete();
          if (beat_valid[port]) begin
            last_progress = cycle;
            beats_taken++;
            if (beats_taken == 1) begin
              first_beat_cycle = cycle;
            end
            last_beat_cycle = cycle;
          end
          beat_valid[port] <= 1'b0;
          for (int index = 0; index < bursts[port].size(); index++) begin
            if (bursts[port][index].due <= cycle) begin
              choice.push_back(index);
            end
          end
          if (choice.size() > 0 && chance(sc.beat_pct)) begin
            int index;
            int k;
            rd_req_t req;
            index = chance(sc.reorder_pct) ? choice[rnd(choice.size())] : choice[0];
            req = bursts[port][index].req;
            k = bursts[port][index].beat;
            beat_valid[port] <= 1'b1;
            if ($test$plusargs("trace"))
              $display(
                  "[%0d] drive p%0d slot %0d ring %0d k %0d lines %0d",
                  cycle,
                  port,
                  req.slot,
                  (int'(req.ring) + k) % LINES,
                  k,
                  req.lines
              );
            beat[port].slot <= req.slot;
            beat[port].ring <= LND_LINE_W'((int'(req.ring) + k) % LINES);
            beat[port].last <= k == int'(req.lines) - 1;
            beat[port].err  <= bad_line(req.line) && k == bad_beat(req.line, int'(req.lines));
            beat[port].data <= image(req.line + LINE_ADDR_W'(k));
            if (k == int'(req.lines) - 1) begin
              bursts[port].delete(index);
              cred_ids[port]++;
            end else begin
              bursts[port][index].beat = k + 1;
            end
          end
        end
      end
    end
  end

  // reducer sink
  int beat_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_ready <= 1'b0;
      beat_index = 0;
    end else begin
      if (rb_valid && rb_ready) begin
        last_progress = cycle;
        if (expect_q.size() == 0) begin
          fail("row beat with no row expected");
        end else begin
          expect_t head;
          int beats;
          logic [LINE_W-1:0] low;
          head  = expect_q[0];
          beats = (head.lines + 1) / 2;
          low   = image(head.line + LINE_ADDR_W'(2 * beat_index));
          if (rb.meta != head.meta) begin
            fail($sformatf("meta mismatch on row %0d", delivered));
          end
          if (int'(rb.beat) != beat_index) begin
            fail($sformatf("beat index %0d, expected %0d", rb.beat, beat_index));
          end
          if (rb.beat_last != (beat_index == beats - 1)) begin
            fail($sformatf("beat_last wrong on row %0d beat %0d", delivered, beat_index));
          end
          if (rb.err.row_resp != head.poison || (rb.err & ~8'h01) != '0) begin
            fail($sformatf(
                 "err %02x, expected poison %0d on row %0d", rb.err, head.poison, delivered));
          end
          if (rb.data[LINE_W-1:0] != low) begin
            fail($sformatf(
                 "data mismatch, row %0d line %0d of %0d (line %h)",
                 delivered,
                 2 * beat_index,
                 head.lines,
                 head.line
                 ));
          end
          if (2 * beat_index + 1 < head.lines && rb.data[RBEAT_W-1:LINE_W] != image(
                  head.line + LINE_ADDR_W'(2 * beat_index + 1)
              )) begin
            fail($sformatf(
                 "data mismatch, row %0d line %0d of %0d (line %h)",
                 delivered,
                 2 * beat_index + 1,
                 head.lines,
                 head.line
                 ));
          end
          if (beat_index == beats - 1) begin
            void'(expect_q.pop_front());
            delivered++;
            beat_index = 0;
          end else begin
            beat_index++;
          end
        end
      end
      rb_ready <= chance(sc.rb_ready_pct);
    end
  end

  bit outstanding_r;
  logic [TBL_PORTS-1:0] held_r;
  lbeat_t held_beat_r[TBL_PORTS];

  // beats held under backpressure
  always @(posedge clk) begin
    for (int port = 0; port < TBL_PORTS; port++) begin
      if (rst_n && held_r[port] && (!beat_valid[port] || beat[port] != held_beat_r[port])) begin
        fail($sformatf("beat on port %0d changed while not ready", port));
      end
      held_r[port] <= rst_n && beat_valid[port] && !beat_ready[port];
      held_beat_r[port] <= beat[port];
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    outstanding_r <= expect_q.size() != 0;
  end

  // checks that hold every cycle
  always @(posedge clk) begin
    if (rst_n) begin
      if (cred_lines > LINES || cred_slots > SLOTS || cred_readers > SLOTS
          || cred_ids[0] > TBL_IDS || cred_ids[1] > TBL_IDS) begin
        fail($sformatf(
             "credits above reset value: lines %0d slots %0d readers %0d",
             cred_lines,
             cred_slots,
             cred_readers
             ));
      end
      if (idle && outstanding_r && expect_q.size() != 0) begin
        fail("idle with rows outstanding");
      end
    end
  end

  task automatic reset_models();
    expect_q.delete();
    cred_lines   = LINES;
    cred_slots   = SLOTS;
    cred_readers = SLOTS;
    for (int port = 0; port < TBL_PORTS; port++) begin
      cred_ids[port] = TBL_IDS;
    end
    issued      = 0;
    delivered   = 0;
    merges      = 0;
    reads       = 0;
    copy_left   = 0;
    beat_index  = 0;
    beats_taken = 0;
    wait_cycles = 0;
    stalls      = 0;
    next_valid  = 1'b0;
  endtask

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    traffic_on = 1'b0;
    repeat (cycles) @(posedge clk);
    reset_models();
    #0.5 rst_n = 1'b1;
  endtask

  task automatic run(input scenario_t setting);
    int unique_rows;
    longint start_cycle;
    sc = setting;
    errors = 0;
    poison_pct = sc.poison_pct;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.merge_window = (LND_LINE_W + 1)'(sc.window);
    pool = new[sc.pool > 0 ? sc.pool : 1];
    pool_lines = new[pool.size()];
    for (int index = 0; index < pool.size(); index++) begin
      pool_lines[index] = 1 + int'(rnd(16));
      pool[index] = page_line(pool_lines[index]);
    end

    apply_reset(4);
    traffic_on = 1'b1;
    last_progress = cycle;
    start_cycle = cycle;

    // mid-traffic reset, then the real run from the first cycle after it
    if (sc.reset_at > 0) begin
      repeat (sc.reset_at) @(posedge clk);
      apply_reset(3);
      traffic_on = 1'b1;
      last_progress = cycle;
    end

    while (!(issued == sc.rows && expect_q.size() == 0 && !iss_valid)) begin
      @(posedge clk);
      if (cycle - last_progress > WATCHDOG) begin
        fail($sformatf("hang: %0d of %0d rows issued, %0d delivered", issued, sc.rows, delivered));
        break;
      end
    end
    // frees drain one slot a cycle behind the last reader
    for (int wait_cycles = 0; wait_cycles < 2 * SLOTS + 20 && !idle; wait_cycles++) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);

    if (cred_lines != LINES || cred_slots != SLOTS || cred_readers != SLOTS
        || cred_ids[0] != TBL_IDS || cred_ids[1] != TBL_IDS) begin
      fail($sformatf(
           "credits not returned: lines %0d/%0d slots %0d/%0d readers %0d/%0d ids %0d %0d",
           cred_lines,
           LINES,
           cred_slots,
           SLOTS,
           cred_readers,
           SLOTS,
           cred_ids[0],
           cred_ids[1]
           ));
    end
    if (!idle) begin
      fail("not idle after the run");
    end
    if (reads + merges != sc.rows) begin
      fail($sformatf("%0d reads and %0d merges for %0d rows", reads, merges, sc.rows));
    end
    if (sc.expect_merges && merges == 0) begin
      fail("no merges");
    end
    if (sc.merges_max >= 0 && (merges > sc.merges_max || merges < sc.merges_min)) begin
      fail($sformatf("%0d merges, expected %0d to %0d", merges, sc.merges_min, sc.merges_max));
    end
    if (sc.expect_no_merges && merges != 0) begin
      fail($sformatf("%0d merges with a zero merge window", merges));
    end
    // a slot takes at most eight waiters, so a run of copies needs one read per nine rows
    if (sc.copies > 0) begin
      unique_rows = (sc.rows + MAX_WAITERS) / (MAX_WAITERS + 1);
      if (reads < unique_rows / sc.copies) begin
        fail($sformatf("only %0d reads", reads));
      end
    end
    // read-data rate over both ports, in percent of two beats a cycle
    if (sc.min_rate_pct > 0) begin
      int rate_pct;
      rate_pct = int'(longint'(beats_taken) * 50 / (last_beat_cycle - first_beat_cycle + 1));
      $display("%-14s %0d%% of the read-data peak, head row waiting %0d of %0d cycles, %0d stalls",
               sc.name, rate_pct, wait_cycles, cycle - start_cycle, stalls);
      if (rate_pct < sc.min_rate_pct) begin
        fail($sformatf("read-data rate %0d%%, below %0d%%", rate_pct, sc.min_rate_pct));
      end
    end
    if (errors == 0) begin
      passed++;
    end else begin
      failed++;
    end
    $display("%-14s %s: %0d rows, %0d reads, %0d merges, %0d cycles", sc.name,
             errors == 0 ? "pass" : "FAIL", sc.rows, reads, merges, cycle - start_cycle);
  endtask

  function automatic scenario_t base(input string name);
    scenario_t setting;
    setting.name = name;
    setting.rows = 3000;
    setting.pool = 0;
    setting.copies = 0;
    setting.copy_pct = 5;
    setting.min_latency = 2;
    setting.merges_max = -1;
    setting.merges_min = 0;
    setting.fixed_lines = 0;
    setting.min_rate_pct = 0;
    setting.reorder_pct = 100;
    setting.issue_pct = 90;
    setting.rd_ready_pct = 80;
    setting.beat_pct = 90;
    setting.rb_ready_pct = 90;
    setting.poison_pct = 0;
    setting.window = MERGE_WINDOW_DEFAULT;
    setting.max_latency = 60;
    setting.expect_merges = 1'b0;
    setting.expect_no_merges = 1'b0;
    setting.reset_at = 0;
    return setting;
  endfunction

  initial begin
    scenario_t setting;
    longint unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h2545_F491_4F6C_DD1D ^ seed;
    cycle = 0;
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    cfg = '0;
    iss = '0;
    traffic_on = 1'b0;
    for (int port = 0; port < TBL_PORTS; port++) begin
      beat[port] = '0;
    end
    reset_models();

    setting = base("unique");
    run(setting);

    setting = base("duplicates");
    setting.pool = 12;
    setting.expect_merges = 1'b1;
    run(setting);

    setting = base("bag_copies");
    setting.pool = 4;
    setting.copies = 40;
    setting.expect_merges = 1'b1;
    run(setting);

    setting = base("full_window");
    setting.pool = 24;
    setting.window = LINES;
    setting.max_latency = 300;
    setting.expect_merges = 1'b1;
    run(setting);

    setting = base("no_window");
    setting.pool = 6;
    setting.copies = 10;
    setting.window = 0;
    setting.expect_no_merges = 1'b1;
    run(setting);

    // every second row repeats the one before it, including rows one cycle apart
    setting = base("pairs");
    setting.copies = 2;
    setting.copy_pct = 100;
    setting.issue_pct = 100;
    setting.min_latency = 40;
    setting.merges_max = setting.rows / 2;
    setting.merges_min = setting.rows * 45 / 100;
    run(setting);

    // runs of ten copies: one read and eight waiters, then a second read
    setting = base("ten_copies");
    setting.copies = 10;
    setting.copy_pct = 100;
    setting.issue_pct = 100;
    setting.min_latency = 40;
    setting.merges_max = setting.rows * 8 / 10;
    setting.merges_min = setting.rows * 7 / 10;
    run(setting);

    setting = base("poison");
    setting.pool = 16;
    setting.poison_pct = 30;
    setting.expect_merges = 1'b1;
    run(setting);

    setting = base("backpressure");
    setting.pool = 8;
    setting.copies = 12;
    setting.poison_pct = 10;
    setting.rd_ready_pct = 30;
    setting.beat_pct = 40;
    setting.rb_ready_pct = 25;
    setting.expect_merges = 1'b1;
    run(setting);

    setting = base("full_rate");
    setting.issue_pct = 100;
    setting.rd_ready_pct = 100;
    setting.beat_pct = 100;
    setting.rb_ready_pct = 100;
    setting.max_latency = 400;
    run(setting);

    // 256-byte rows at 400 cycles of latency, which the full-size ring covers
    if (LINES >= 1024) begin
      setting = base("stream");
      setting.rows = 6000;
      setting.fixed_lines = 4;
      setting.issue_pct = 100;
      setting.rd_ready_pct = 100;
      setting.beat_pct = 100;
      setting.rb_ready_pct = 100;
      setting.min_latency = 400;
      void'($value$plusargs("stream_latency=%d", setting.min_latency));
      setting.max_latency  = 16;
      setting.min_rate_pct = 90;
      setting.reorder_pct  = 10;
      run(setting);
    end

    setting = base("reset");
    setting.pool = 8;
    setting.poison_pct = 10;
    setting.reset_at = 700;
    run(setting);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "landing buffer unit test failed");
    end
    $finish;
  end

endmodule
