  // item of member s for a bag of a job, by sample index and table position
  function automatic int find_item(int s, int job, int sample, int tpos);
    foreach (items[s][k]) begin
      if (!items[s][k].marker && items[s][k].job == job && items[s][k].sample == jobs[job].sample_base + sample
          && items[s][k].tpos == tpos)
        return k;
    end
    return -1;
  endfunction

  function automatic int find_marker(int s, int job);
    foreach (items[s][k]) if (items[s][k].marker && items[s][k].job == job) return k;
    return -1;
  endfunction

  function automatic int first_request(int d, int job);
    foreach (requests[d][k]) if (requests[d][k].job == job) return k;
    return requests[d].size();
  endfunction

  // one job with fixed tables: every instance a member, homes and row lengths given
  task automatic fixed_job(int n, int seq, int samples, int tables, int home0, int home1, int home2, int lines0);
    jobs[n].seq = seq & 16'hffff;
    jobs[n].samples = samples;
    jobs[n].sample_base = 0;
    jobs[n].tables = tables;
    for (int t = 0; t < MAX_TABLES; t++) begin
      jobs[n].sharded[t] = t < tables;
      jobs[n].home[t] = t == 0 ? home0 : t == 1 ? home1 : home2;
      jobs[n].members[t] = group_mask();
      jobs[n].lines[t] = t == 0 ? lines0 : $urandom_range(1, MAX_LINES);
    end
  endtask

  task automatic same_order();
    for (int s = 0; s < SLOTS; s++) begin
      order[s].delete();
      for (int n = 0; n < n_jobs; n++) order[s].push_back(n);
    end
  endtask

  task automatic randomize_rates(int low);
    for (int s = 0; s < SLOTS; s++) begin
      p_item[s] = $urandom_range(low, 100);
      p_req[s] = $urandom_range(low, 100);
      p_rsp[s] = $urandom_range(low, 100);
      p_mready[s] = $urandom_range(low, 100);
    end
    p_svalid = $urandom_range(low, 100);
    lat_min = $urandom_range(1, 10);
    lat_max = lat_min + $urandom_range(0, 120);
  endtask

  task automatic finish_clean(int first_job, int last_job);
    wait_quiet(200000);
    check_quiet();
    for (int n = first_job; n <= last_job; n++) begin
      check_complete(n);
      check_clean(n);
    end
  endtask

  // random traffic of a group, every answer clean
  task automatic test_random(int insts, bit full);
    int seq_first;
    setup(insts);
    randomize_rates(40);
    for (int s = 0; s < SLOTS; s++) timeout_cfg[s] = $urandom_range(0, 1) ? 0 : int'(XTIMEOUT_RESET);
    // sequence numbers wrap in some runs
    seq_first = $urandom_range(0, 1) ? 16'hfffe : $urandom_range(0, 16'hffff);
    make_jobs(insts == 8 ? 5 : 10, seq_first, insts == 8 ? 8 : 16, MAX_TABLES, full);
    build_streams(10, 5);
    start_group();
    finish_clean(0, n_jobs - 1);
  endtask

  // a home holds its requests until its members wait on credit; a packet
  // beyond the credit is then put on the wire by the network itself
  task automatic test_credit();
    int home;
    int m1;
    int m2;
    bit waiting;
    int start;
    int forged;
    beat_t b;
    setup(3);
    home = 0;
    m1 = 1;
    m2 = 2;
    n_jobs = 2;
    fixed_job(0, 16'h0100, 12, 2, home, home, home, MAX_LINES);
    fixed_job(1, 16'h0101, 12, 2, home, home, home, MAX_LINES);
    same_order();
    build_streams(0, 0);
    for (int s = 0; s < SLOTS; s++) begin
      p_item[s] = 100;
      p_mready[s] = 90;
      p_rsp[s] = 100;
    end
    req_stop[home] = 0;
    start_group();

    waiting = 1'b0;
    start = cycle;
    while (!waiting && cycle - start < 20000) begin
      @(negedge clk);
      waiting = e_credit_wait[m1] > 50 && e_credit_wait[m2] > 50 && network_empty() && cycle - net_activity > 50;
    end
    if (!waiting) fail("members did not come to wait on credit");
    for (int m = 1; m <= 2; m++) begin
      if (credit[m][home] >= MAX_LINES + 1) fail($sformatf("slot %0d waits with %0d lines of credit", m, credit[m][home]));
      if (idle[m]) fail($sformatf("slot %0d idle while its partials wait on credit", m));
    end

    // a packet from m1 exactly one line beyond its credit
    @(negedge clk);
    forged = credit[m1][home];
    if (forged > MAX_LINES) forged = MAX_LINES;
    b.user = 1'b1;
    b.last = forged == 0;
    b.tid = INST_W'(id_of[m1]);
    b.dest = INST_W'(id_of[home]);
    b.ready = cycle;
    b.epoch = -1;
    b.counted = 1'b0;
    b.data = header(K_PARTIAL, id_of[m1], id_of[home], jobs[0].seq, 0, 0, forged == 0, 1'b0, forged, 0);
    netq[m1][home].push_back(b);
    for (int k = 0; k < forged; k++) begin
      b.user = 1'b0;
      b.last = k == forged - 1;
      b.data = random_line();
      netq[m1][home].push_back(b);
    end
    repeat (200) @(negedge clk);
    if (overflows[home] != 1) fail($sformatf("overflow drops at the home: %0d", overflows[home]));

    req_stop[home] = -1;
    finish_clean(0, 1);
    if (e_credit_wait[m1] == 0 || e_credit_wait[m2] == 0) fail("no credit wait counted");
    check_count(home, "overflow drops", overflows[home], 1);
  endtask

  // A member fills its home's partition to the last line with the home's
  // requests held: the credit before a partial equals its own line count and the
  // next one's, and the last partial leaves no credit at all.
  task automatic test_credit_edge();
    int home;
    int member;
    int start;
    int sent;
    int returned;
    setup(2);
    home = 1;
    member = 0;
    n_jobs = 1;
    fixed_job(0, 16'h0300, 14, 2, home, home, home, MAX_LINES);
    jobs[0].lines[1] = 1;
    same_order();
    build_streams(0, 0);
    // 6 samples of 17 + 2 lines leave 14; then empty partials shape the rest down to 0
    for (int b = 6; b <= 10; b++) items[member][find_item(member, 0, b, 0)].lines = 0;
    for (int b = 6; b <= 10; b++) items[member][find_item(member, 0, b, 0)].empty = 1'b1;
    items[member][find_item(member, 0, 9, 1)].lines = 0;
    items[member][find_item(member, 0, 9, 1)].empty = 1'b1;
    p_item[member] = 100;
    p_mready[member] = 100;
    req_stop[home] = 0;
    start_group();

    start = cycle;
    while (!(credit[member][home] == 0 && network_empty() && cycle - net_activity > 50) && cycle - start < 5000)
      @(negedge clk);
    if (credit[member][home] != 0) fail($sformatf("member stopped with %0d lines of credit", credit[member][home]));
    if (e_credit_wait[member] == 0) fail("the member with no credit left counted no credit wait");

    // returned lines can be spent from the cycle after the return arrives
    req_stop[home] = -1;
    sent = pkts_sent_kind[member][K_PARTIAL];
    start = cycle;
    while (credit[member][home] < 1 + MAX_LINES && cycle - start < 5000) @(negedge clk);
    returned = cycle;
    while (pkts_sent_kind[member][K_PARTIAL] == sent && cycle - start < 5000) @(negedge clk);
    if (cycle - returned > 2)
      fail($sformatf("the waiting partial started %0d cycles after the credit return that covers it", cycle - returned));
    finish_clean(0, 0);
  endtask

  // header mismatches by sample, row length and table position
  task automatic test_mismatch();
    int a;
    int b;
    int c;
    int k;
    setup(3);
    a = 0;
    b = 1;
    c = 2;
    n_jobs = 5;
    for (int n = 0; n < n_jobs; n++) fixed_job(n, 16'h2000 + n, 6, 2, a, b, c, $urandom_range(1, MAX_LINES));
    same_order();
    build_streams(0, 0);
    randomize_rates(50);

    // job 0: member b sends the next sample's number for sample 2 of table 0
    k = find_item(b, 0, 2, 0);
    items[b][k].sample++;
    // job 2: member c sends one line more or less for sample 0 of table 1
    k = find_item(c, 2, 0, 1);
    items[c][k].lines = items[c][k].lines == MAX_LINES ? MAX_LINES - 1 : items[c][k].lines + 1;
    items[c][k].base = pool.size();
    for (int l = 0; l < items[c][k].lines; l++) pool.push_back(random_line());
    // job 3: member a sends table position 0 for sample 3 of table 1
    k = find_item(a, 3, 3, 1);
    items[a][k].tpos = 0;

    start_group();
    wait_quiet(200000);
    check_quiet();
    for (int n = 0; n < n_jobs; n++) check_complete(n);
    check_clean(1);
    check_clean(4);
    expect_fails(a, 0, b, 4, 1, C_MISMATCH);
    expect_fails(a, 0, c, 0, 0, C_MISMATCH);
    expect_fails(b, 2, c, 6, 1, C_MISMATCH);
    expect_fails(b, 2, a, 0, 0, C_MISMATCH);
    expect_fails(b, 3, a, 3, 1, C_MISMATCH);
    expect_fails(b, 3, c, 0, 0, C_MISMATCH);
    for (int s = 0; s < SLOTS; s++) if (active[s]) check_count(s, "timeouts", x_timeouts[s], 0);
  endtask

  // fail answers of home d for source s in a job, and how many carried the cause
  task automatic expect_fails(int d, int job, int s, int count, int with_cause, int cause);
    if (count_answers(d, job, s, A_FAIL, C_NONE) != count)
      fail($sformatf("job %0d: home slot %0d failed source slot %0d %0d times, expected %0d", job, d, s,
                     count_answers(d, job, s, A_FAIL, C_NONE), count));
    if (count_answers(d, job, s, A_FAIL, cause) != with_cause)
      fail($sformatf("job %0d: home slot %0d failed source slot %0d with cause %0d %0d times, expected %0d", job, d, s, cause,
                     count_answers(d, job, s, A_FAIL, cause), with_cause));
  endtask

  function automatic int bags_of(int d, int job);
    int n;
    n = 0;
    foreach (requests[d][k]) if (requests[d][k].job == job) n++;
    return n;
  endfunction

  // members given jobs in different orders, then a job that repeats a sequence number
  task automatic test_stale();
    int total;
    setup(3);
    n_jobs = 5;
    fixed_job(0, 16'h7ffe, 5, 2, 1, 0, 0, $urandom_range(1, MAX_LINES));
    fixed_job(1, 16'h7fff, 5, 2, 1, 0, 0, $urandom_range(1, MAX_LINES));
    fixed_job(2, 16'h8000, 5, 2, 0, 2, 0, $urandom_range(1, MAX_LINES));
    fixed_job(3, 16'h7fff, 5, 2, 2, 1, 0, $urandom_range(1, MAX_LINES));
    fixed_job(4, 16'h8001, 5, 2, 1, 0, 0, $urandom_range(1, MAX_LINES));
    same_order();
    order[1][0] = 1;
    order[1][1] = 0;
    build_streams(10, 5);
    randomize_rates(50);
    start_group();
    wait_quiet(200000);
    check_quiet();
    for (int n = 0; n < n_jobs; n++) check_complete(n);
    // job 0 at home 0 fails source 1, at home 1 fails both sources, all for a newer job
    expect_fails(0, 0, 1, bags_of(0, 0), 1, C_NEWER);
    expect_fails(0, 0, 2, 0, 0, C_NEWER);
    expect_fails(1, 0, 0, bags_of(1, 0), 1, C_NEWER);
    expect_fails(1, 0, 2, bags_of(1, 0), 1, C_NEWER);
    check_clean(1);
    check_clean(2);
    check_clean(4);
    total = 0;
    for (int d = 0; d < SLOTS; d++) if (active[d]) total += x_drops[d];
    if (total == 0) fail("no stale packet dropped");
  endtask

  // a member that skips the rest of a job fails for the newer job it starts
  task automatic test_newer();
    int k;
    setup(3);
    n_jobs = 3;
    for (int n = 0; n < n_jobs; n++) fixed_job(n, 16'h0400 + n, 6, 2, 0, 2, 0, $urandom_range(1, MAX_LINES));
    same_order();
    build_streams(10, 5);
    randomize_rates(50);
    for (int s = 0; s < SLOTS; s++) timeout_cfg[s] = int'(XTIMEOUT_RESET);
    k = find_item(1, 0, 3, 0);
    while (k < items[1].size() && !items[1][k].marker) items[1].delete(k);
    start_group();
    wait_quiet(200000);
    check_quiet();
    for (int n = 0; n < n_jobs; n++) check_complete(n);
    expect_fails(0, 0, 1, 3, 1, C_NEWER);
    expect_fails(2, 0, 1, 3, 1, C_NEWER);
    expect_fails(0, 0, 2, 0, 0, C_NEWER);
    expect_fails(2, 0, 0, 0, 0, C_NEWER);
    check_clean(1);
    check_clean(2);
  endtask

  // a member that stops after its marker times out; one that starts late does not
  task automatic test_timeout();
    int home;
    int late;
    int start;
    bit seen_wait;
    int t;
    setup(3);
    home = 0;
    late = 1;
    t = 400;
    n_jobs = 3;
    for (int n = 0; n < n_jobs; n++) fixed_job(n, 16'h0500 + n, 8, 1, home, home, home, $urandom_range(1, MAX_LINES));
    same_order();
    build_streams(0, 0);
    randomize_rates(60);
    p_rsp[home] = 100;
    for (int s = 0; s < SLOTS; s++) timeout_cfg[s] = t;
    item_stop[late] = find_item(late, 0, 4, 0);
    start_group();

    // the home waits on the member that stopped, then gives up
    start = cycle;
    seen_wait = 1'b0;
    while (count_answers(home, 0, late, A_FAIL, C_NONE) == 0 && cycle - start < 20000) begin
      @(negedge clk);
      if (status[home].home_wait && int'(status[home].wait_src) == id_of[late]) seen_wait = 1'b1;
    end
    if (!seen_wait) fail("status never showed the home waiting on the stopped member");
    if (count_answers(home, 0, late, A_FAIL, C_TIMEOUT) != 1) fail("the stopped member did not time out");
    check_timeout_wait(home, late, t);

    // the member resumes, runs job 1, and holds back its marker of job 2
    item_stop[late] = find_marker(late, 2);
    start = cycle;
    while (!(req_q[home].size() != 0 && requests[home][req_q[home][0].index].job == 2) && cycle - start < 50000)
      @(negedge clk);
    start = cycle;
    seen_wait = 1'b0;
    while (cycle - start < 4 * t) begin
      @(negedge clk);
      if (status[home].home_wait && int'(status[home].wait_src) == id_of[late]) seen_wait = 1'b1;
    end
    if (!seen_wait) fail("status never showed the home waiting on the late member");
    if (count_answers(home, 2, -1, A_FAIL, C_NONE) != 0) fail("a source failed before its marker");
    item_stop[late] = -1;

    wait_quiet(200000);
    check_quiet();
    for (int n = 0; n < n_jobs; n++) check_complete(n);
    expect_fails(home, 0, late, 4, 1, C_TIMEOUT);
    expect_fails(home, 0, 2, 0, 0, C_TIMEOUT);
    check_clean(1);
    check_clean(2);
    check_count(home, "timeouts", x_timeouts[home], 1);
    if (e_home_wait[home] < 4 * t) fail($sformatf("home wait counted %0d cycles", e_home_wait[home]));
  endtask

  // the wait on a member starts at the latest once the sources before it are answered
  task automatic check_timeout_wait(int d, int s, int t);
    if (timeout_wait[d][s] < t - 1 || timeout_wait_late[d][s] > t + 64)
      fail($sformatf("timeout answered %0d to %0d cycles into the wait, timeout %0d", timeout_wait_late[d][s],
                     timeout_wait[d][s], t));
  endtask

  // one instance reset alone while its peers run; its packet to a home is cut
  task automatic test_lone_reset();
    int a;
    int b;
    int r;
    int k;
    bit answered_both;
    int start;
    setup(3);
    a = 0;
    b = 1;
    r = 2;
    n_jobs = 3;
    for (int n = 0; n < n_jobs; n++) fixed_job(n, 16'h0600 + n, 10, 3, a, b, r, 8);
    for (int n = 0; n < n_jobs; n++) jobs[n].lines[2] = MAX_LINES;
    same_order();
    build_streams(0, 0);
    randomize_rates(60);
    // r takes no combine of job 0, so the peers run out of credit toward it
    req_stop[r] = 0;
    k = find_item(r, 0, 3, 0);
    cut_item[r] = k;
    cut_beats[r] = 3;
    item_stop[r] = k + 1;
    item_stop[a] = find_marker(a, 1);
    item_stop[b] = find_marker(b, 1);
    start_group();

    start = cycle;
    while (!cut_stalled[r] && cycle - start < 50000) @(negedge clk);
    if (!cut_stalled[r]) begin
      fail("the packet to be cut never went out");
      dump_state();
    end
    repeat (3000) @(negedge clk);
    if (!(status[a].home_wait && int'(status[a].wait_src) == id_of[r])) fail("home a is not waiting on the stopped member");

    // reset r alone; enabled in its first cycle, it restarts at job 1 once its peers have answered
    rst_req[r] = 1'b1;
    repeat (8) @(negedge clk);
    item_pos[r] = find_marker(r, 1);
    req_pos[r] = first_request(r, 1);
    req_stop[r] = -1;
    item_stop[r] = -1;
    cut_item[r] = -1;
    rst_req[r] = 1'b0;
    enable_req[r] = 1'b1;
    item_xfer[r] = 0;

    // the peers start job 1 once they have answered the sync
    start = cycle;
    answered_both = 1'b0;
    while (!answered_both && cycle - start < 20000) begin
      @(negedge clk);
      answered_both = answered[a][r] && answered[b][r] && x_syncs[a] == 1 && x_syncs[b] == 1;
    end
    if (!answered_both) fail("the peers did not answer the sync of the reset instance");
    item_stop[a] = -1;
    item_stop[b] = -1;

    wait_quiet(100000);
    check_quiet();
    check_complete(1);
    check_complete(2);
    check_clean(1);
    check_clean(2);
    expect_fails(a, 0, r, 7, 0, C_SYNC);
    expect_fails(b, 0, r, 7, 0, C_SYNC);
    expect_fails(a, 0, b, 0, 0, C_SYNC);
    expect_fails(b, 0, a, 0, 0, C_SYNC);
    check_count(a, "cut drops", cuts[a], 1);
    check_count(a, "syncs", x_syncs[a], 1);
    check_count(b, "syncs", x_syncs[b], 1);
    check_count(r, "syncs", x_syncs[r], 0);
  endtask

  // the whole group reset with packets and credit returns in flight, then the same jobs again
  task automatic test_group_reset();
    bit ready;
    int start;
    setup(3);
    make_jobs(4, $urandom_range(0, 16'hffff), 12, 4, 1'b1);
    build_streams(10, 5);
    randomize_rates(60);
    lat_min = 80;
    lat_max = 200;
    start_group();

    start = cycle;
    ready = 1'b0;
    while (!ready && cycle - start < 50000) begin
      @(negedge clk);
      // the specification allows the reset only once every pair is synced both ways
      ready = total_rsp_beats > 20 && all_synced() && in_flight_kind(K_PARTIAL) && in_flight_kind(K_CREDIT);
    end
    if (!ready) fail("no partial and credit return in flight together");

    // the reset lasts until the network offers a beat to some instance
    rst_req = '{default: 1'b1};
    p_svalid = 100;
    start = cycle;
    repeat (6) @(negedge clk);
    while (!(pres_valid[0] || pres_valid[1] || pres_valid[2]) && cycle - start < 400) @(negedge clk);
    first_cycle_beats = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (!active[s]) continue;
      item_pos[s] = 0;
      req_pos[s] = 0;
      item_xfer[s] = 0;
      outcomes[s].delete();
      rst_req[s] = 1'b0;
      enable_req[s] = 1'b1;
    end
    repeat (2) @(negedge clk);
    // the network held beats for every instance through the reset
    if (first_cycle_beats == 0) fail("no beat taken in the first cycle after reset");

    finish_clean(0, n_jobs - 1);
    for (int s = 0; s < SLOTS; s++) begin
      if (!active[s]) continue;
      check_count(s, "drops after the reset", x_drops[s], 0);
      check_count(s, "syncs after the reset", x_syncs[s], 0);
      check_count(s, "failures after the reset", x_failures[s], 0);
    end
  endtask

  function automatic bit all_synced();
    for (int s = 0; s < SLOTS; s++)
      for (int d = 0; d < SLOTS; d++)
        if (active[s] && active[d] && s != d && (!synced_at[d][s] || syncs_inflight[s][d] != 0)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit in_flight_kind(int kind);
    for (int s = 0; s < SLOTS; s++)
      for (int d = 0; d < SLOTS; d++)
        foreach (netq[s][d][i]) if (netq[s][d][i].user && h_kind(netq[s][d][i].data) == kind) return 1'b1;
    return 1'b0;
  endfunction

  // full rate: a member streams to a home with nothing held back
  task automatic test_rate();
    int beats;
    int rsp_first_beat;
    setup(2);
    n_jobs = 1;
    jobs[0].seq = 16'h0900;
    jobs[0].samples = 60;
    jobs[0].sample_base = 0;
    jobs[0].tables = 1;
    for (int t = 0; t < MAX_TABLES; t++) begin
      jobs[0].sharded[t] = t == 0;
      jobs[0].home[t] = 1;
      jobs[0].members[t] = group_mask();
      jobs[0].lines[t] = MAX_LINES;
    end
    same_order();
    build_streams(0, 0);
    for (int s = 0; s < SLOTS; s++) begin
      p_item[s] = 100;
      p_req[s] = 100;
      p_rsp[s] = 100;
      p_mready[s] = 100;
    end
    p_svalid = 100;
    lat_min = 8;
    lat_max = 8;
    rate_check = 1'b1;
    start_group();
    while (total_rsp_beats == 0) @(negedge clk);
    rsp_first_beat = cycle;
    finish_clean(0, 0);
    // the member sends a beat in every cycle that its partial does not wait on credit
    beats = (MAX_LINES + 1) * jobs[0].samples;
    if ((rate_last - rate_first + 1 - e_credit_wait[0]) * 100 > beats * 105)
      fail($sformatf("%0d partial beats took %0d cycles, %0d of them waiting on credit", beats, rate_last - rate_first + 1,
                     e_credit_wait[0]));
    $display("xchg rate: %0d partial beats in %0d cycles, %0d cycles waiting on credit; %0d answer lines in %0d cycles",
             beats, rate_last - rate_first + 1, e_credit_wait[0], total_rsp_beats, rsp_last_beat[1] - rsp_first_beat + 1);
  endtask

  task automatic run_test(string name, int insts);
    case (name)
      "random": test_random(insts, 1'b0);
      "eight": test_random(8, 1'b1);
      "credit": test_credit();
      "credit_edge": test_credit_edge();
      "mismatch": test_mismatch();
      "stale": test_stale();
      "newer": test_newer();
      "timeout": test_timeout();
      "lone_reset": test_lone_reset();
      "group_reset": test_group_reset();
      "rate": test_rate();
      default: fail($sformatf("no test %s", name));
    endcase
  endtask
