module tb_regs;
  import msm_pkg::*;

  localparam int STEPS = 40;
  localparam int WATCHDOG = 2000000;
  localparam int MAP_RSP_DELAY = 3;
  localparam int IDLE_UNITS = 10;
  localparam logic [31:0] ID_EXPECTED = 32'h4D53_4D03;

  logic                        clk;
  logic                        rst_n;
  logic      [AXIL_ADDR_W-1:0] awaddr;
  logic                        awvalid;
  logic                        awready;
  logic      [AXIL_DATA_W-1:0] wdata;
  logic      [            3:0] wstrb;
  logic                        wvalid;
  logic                        wready;
  logic      [            1:0] bresp;
  logic                        bvalid;
  logic                        bready;
  logic      [AXIL_ADDR_W-1:0] araddr;
  logic                        arvalid;
  logic                        arready;
  logic      [AXIL_DATA_W-1:0] rdata;
  logic      [            1:0] rresp;
  logic                        rvalid;
  logic                        rready;
  cfg_t                        cfg;
  logic                        job_valid;
  logic                        job_ready;
  job_desc_t                   job;
  logic                        done_valid;
  err_t                        done_err;
  logic      [ IDLE_UNITS-1:0] units_idle;
  logic                        map_cmd_valid;
  logic                        map_cmd_ready;
  map_cmd_t                    map_cmd;
  logic                        map_rsp_valid;
  sreg_req_t                   sreg_req;

  msm_regs dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .s_axil_awaddr  (awaddr),
      .s_axil_awvalid (awvalid),
      .s_axil_awready (awready),
      .s_axil_wdata   (wdata),
      .s_axil_wstrb   (wstrb),
      .s_axil_wvalid  (wvalid),
      .s_axil_wready  (wready),
      .s_axil_bresp   (bresp),
      .s_axil_bvalid  (bvalid),
      .s_axil_bready  (bready),
      .s_axil_araddr  (araddr),
      .s_axil_arvalid (arvalid),
      .s_axil_arready (arready),
      .s_axil_rdata   (rdata),
      .s_axil_rresp   (rresp),
      .s_axil_rvalid  (rvalid),
      .s_axil_rready  (rready),
      .o_cfg          (cfg),
      .o_job_valid    (job_valid),
      .i_job_ready    (job_ready),
      .o_job          (job),
      .i_done_valid   (done_valid),
      .i_done_err     (done_err),
      .o_map_cmd_valid(map_cmd_valid),
      .i_map_cmd_ready(map_cmd_ready),
      .o_map_cmd      (map_cmd),
      .i_map_rsp_valid(map_rsp_valid),
      .i_map_rsp_meta ('0),
      .i_map_rsp_word ('0),
      .o_sreg_req     (sreg_req),
      .i_sreg_rsp     ('0),
      .i_units_idle   (units_idle)
  );

  // host's view of the ring
  int            produced;
  int            consumed;
  int            taken;
  bit            entry_copy    [RING_ENTRIES];
  logic   [31:0] entry_word1   [RING_ENTRIES];
  int            taken_tag     [           $];
  logic   [31:0] job_status    [int];
  int            statuses_read;
  int            map_cmds;
  int            map_commits;
  int            refused_owned;
  int            refused_copy;
  int            errors;
  longint        cycle;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) cycle++;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("error at cycle %0d: %s", cycle, message);
  endtask

  // register port, driven and sampled on the falling edge
  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    @(negedge clk);
    awaddr  = addr;
    awvalid = 1'b1;
    wdata   = data;
    wstrb   = 4'hF;
    wvalid  = 1'b1;
    while (awvalid || wvalid) begin
      bit aw_taken;
      bit w_taken;
      aw_taken = awvalid && awready;
      w_taken  = wvalid && wready;
      @(negedge clk);
      if (aw_taken) awvalid = 1'b0;
      if (w_taken) wvalid = 1'b0;
    end
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    while (!rvalid) @(negedge clk);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  function automatic logic [15:0] ring_addr(int entry, int word);
    return REG_RING_BASE + 16'(entry * LINE_BYTES + word * 4);
  endfunction

  // ownership as the specification states it, from the host's own indices
  function automatic bit owned(int entry);
    int count;
    int distance;
    count = produced - consumed;
    distance = (entry - consumed % RING_ENTRIES + RING_ENTRIES) % RING_ENTRIES;
    return distance < count;
  endfunction

  function automatic bit copy_in_use(int copy);
    for (int e = 0; e < RING_ENTRIES; e++) begin
      if (owned(e) && entry_copy[e] == copy[0]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // job intake and map port, played by the rest of the engine
  always @(negedge clk) begin
    if (rst_n && job_valid && job_ready) begin
      taken_tag.push_back(int'(job.tag));
      taken++;
    end
  end

  initial begin
    map_rsp_valid = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && map_cmd_valid && map_cmd_ready) begin
        map_cmds++;
        if (!map_cmd.write) fail("map command is a read");
        repeat (MAP_RSP_DELAY) @(negedge clk);
        map_rsp_valid = 1'b1;
        @(negedge clk);
        map_rsp_valid = 1'b0;
      end
    end
  end

  // publish count new entries, each named with its job number and the given copy
  task automatic publish(int count, int copy);
    logic [1:0] resp;
    for (int n = 0; n < count; n++) begin
      int entry;
      int c;
      entry = (produced + n) % RING_ENTRIES;
      c = copy < 0 ? $urandom_range(0, 1) : copy;
      axil_write(ring_addr(entry, 0), 32'(((produced + n) & 16'hFFFF) | (c << JD_COPY_BIT)), resp);
      if (resp != AXI_RESP_OKAY) fail($sformatf("write of free entry %0d word 0 refused", entry));
      entry_copy[entry] = c[0];
    end
    axil_write(REG_RING_PROD, 32'((produced + count) % 128), resp);
    if (resp != AXI_RESP_OKAY) fail($sformatf("RING_PROD advance by %0d refused", count));
    produced += count;
  endtask

  // the engine completes count jobs in order, each with random error causes
  task automatic complete(int count);
    for (int n = 0; n < count; n++) begin
      while (taken <= consumed) @(negedge clk);
      done_err   = $urandom_range(0, 3) == 0 ? '0 : err_t'($urandom);
      done_valid = 1'b1;
      job_status[consumed % RING_ENTRIES] = {16'(consumed & 16'hFFFF), 3'b000, 13'(done_err)};
      @(negedge clk);
      done_valid = 1'b0;
      done_err   = '0;
      consumed++;
    end
  endtask

  // JOB_STATUS of every entry completed so far: tag in 31:16, causes in 12:0
  task automatic check_job_status();
    logic [ 1:0] resp;
    logic [31:0] data;
    foreach (job_status[e]) begin
      axil_read(REG_JOB_STATUS + 16'(4 * e), data, resp);
      statuses_read++;
      if (resp != AXI_RESP_OKAY || data != job_status[e])
        fail($sformatf("JOB_STATUS %0d reads 0x%08x resp %0d, expected 0x%08x", e, data, resp,
                       job_status[e]));
    end
  endtask

  // ID, and STATUS.idle following every unit's idle, the optimizer's included
  task automatic check_id_idle();
    logic [ 1:0] resp;
    logic [31:0] data;
    axil_read(REG_ID, data, resp);
    if (resp != AXI_RESP_OKAY || data != ID_EXPECTED)
      fail($sformatf("ID reads 0x%08x resp %0d, expected 0x%08x", data, resp, ID_EXPECTED));
    axil_write(REG_ID, 32'h0, resp);
    if (resp != AXI_RESP_SLVERR) fail("write to ID accepted");
    for (int u = -1; u < IDLE_UNITS; u++) begin
      units_idle = '1;
      if (u >= 0) units_idle[u] = 1'b0;
      repeat (3) @(negedge clk);
      axil_read(REG_STATUS, data, resp);
      if (data[STATUS_IDLE] != (u < 0 && produced == consumed))
        fail($sformatf("STATUS 0x%08x with unit %0d busy, %0d jobs in flight", data, u,
                       produced - consumed));
    end
    units_idle = '1;
  endtask

  // a word-1 write to every entry: owned entries refuse it and keep their word
  task automatic check_entries();
    logic [ 1:0] resp;
    logic [31:0] value;
    logic [31:0] data;
    for (int e = 0; e < RING_ENTRIES; e++) begin
      value = $urandom;
      axil_write(ring_addr(e, 1), value, resp);
      if (owned(e)) begin
        refused_owned++;
        if (resp != AXI_RESP_SLVERR)
          fail($sformatf(
               "write to owned entry %0d accepted, RING_PROD %0d RING_CONS %0d",
               e,
               produced % 128,
               consumed % 128
               ));
        axil_read(ring_addr(e, 1), data, resp);
        if (data != entry_word1[e]) fail($sformatf("owned entry %0d word 1 changed", e));
      end else begin
        if (resp != AXI_RESP_OKAY)
          fail($sformatf(
               "write to free entry %0d refused, RING_PROD %0d RING_CONS %0d",
               e,
               produced % 128,
               consumed % 128
               ));
        entry_word1[e] = value;
      end
    end
  endtask

  // a commit to a copy that an owned entry names is refused and issues nothing
  task automatic check_commits();
    logic [1:0] resp;
    for (int copy = 0; copy < MAP_COPIES; copy++) begin
      int issued;
      issued = map_cmds;
      axil_write(REG_MAP_CMD, 32'((1 << MAP_CMD_WRITE) | (copy << MAP_CMD_COPY)), resp);
      if (copy_in_use(copy)) begin
        refused_copy++;
        if (resp != AXI_RESP_SLVERR)
          fail($sformatf(
               "commit to copy %0d in use accepted, RING_PROD %0d RING_CONS %0d",
               copy,
               produced % 128,
               consumed % 128
               ));
      end else begin
        map_commits++;
        if (resp != AXI_RESP_OKAY) fail($sformatf("commit to free copy %0d refused", copy));
      end
      repeat (MAP_RSP_DELAY + 4) @(negedge clk);
      if (map_cmds != issued + (resp == AXI_RESP_OKAY))
        fail($sformatf("%0d map commands for one commit", map_cmds - issued));
    end
  endtask

  task automatic check_indices();
    logic [ 1:0] resp;
    logic [31:0] data;
    axil_read(REG_RING_CONS, data, resp);
    if (data != 32'(consumed % 128))
      fail($sformatf("RING_CONS %0d, expected %0d", data, consumed % 128));
    axil_read(REG_RING_PROD, data, resp);
    if (data != 32'(produced % 128))
      fail($sformatf("RING_PROD %0d, expected %0d", data, produced % 128));
  endtask

  task automatic check_all();
    check_indices();
    check_entries();
    check_commits();
    check_job_status();
  endtask

  initial begin
    int seed;
    logic [1:0] resp;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    awvalid       = 1'b0;
    wvalid        = 1'b0;
    bready        = 1'b0;
    arvalid       = 1'b0;
    rready        = 1'b0;
    awaddr        = '0;
    wdata         = '0;
    wstrb         = '0;
    araddr        = '0;
    job_ready     = 1'b1;
    done_valid    = 1'b0;
    done_err      = '0;
    units_idle    = '1;
    map_cmd_ready = 1'b1;
    rst_n         = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    check_id_idle();
    axil_write(REG_CTRL, 32'(1 << CTRL_ENABLE), resp);
    for (int e = 0; e < RING_ENTRIES; e++) begin
      entry_copy[e] = 1'b0;
      axil_write(ring_addr(e, 1), 32'(e), resp);
      entry_word1[e] = 32'(e);
    end

    // the owned window wraps past entry 63 with the copy only wrapped jobs name
    publish(60, 0);
    check_all();
    complete(60);
    check_all();
    publish(4, 0);
    publish(6, 1);
    check_all();
    complete(4);
    check_all();
    complete(6);
    check_all();

    // random steps over several wraps, with the ring full at times
    for (int step = 0; step < STEPS && cycle < WATCHDOG; step++) begin
      int room;
      room = RING_ENTRIES - (produced - consumed);
      if (room > 0 && $urandom_range(0, 1)) begin
        publish($urandom_range(1, room), $urandom_range(0, 3) == 0 ? -1 : $urandom_range(0, 1));
      end else if (produced > consumed) begin
        complete($urandom_range(1, produced - consumed));
      end
      check_all();
    end

    complete(produced - consumed);
    repeat (10) @(negedge clk);
    check_all();
    check_id_idle();

    // every job was taken once, in order, with its own descriptor
    if (taken != produced) fail($sformatf("%0d jobs taken, %0d published", taken, produced));
    for (int n = 0; n < taken_tag.size(); n++) begin
      if (taken_tag[n] != (n & 16'hFFFF))
        fail($sformatf("job %0d taken with tag %0d", n, taken_tag[n]));
    end
    if (job_status.size() != RING_ENTRIES) fail("a ring entry never completed a job");
    if (cycle >= WATCHDOG) fail("watchdog");
    $display(
        "regs: %0d jobs, %0d owned-entry writes refused, %0d in-use commits refused, %0d commits, %0d job statuses read, %0d cycles: %s",
        produced, refused_owned, refused_copy, map_commits, statuses_read, cycle,
        errors == 0 ? "pass" : "FAIL");
    if (errors != 0) $fatal(1, "register unit test failed");
    $finish;
  end

endmodule
