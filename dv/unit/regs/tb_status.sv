module tb_status;
  import msm_pkg::*;

  localparam int LOG_DEPTH = 32;
  localparam int SOURCES = 4;
  localparam int ROUNDS = 6;

  logic       clk;
  logic       rst_n;
  sreg_req_t  sreg_req;
  sreg_rsp_t  sreg_rsp;
  stat_term_t term;
  logic       log_valid[SOURCES];
  errlog_t    log_entry[SOURCES];
  logic       irq;

  msm_status dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_sreg_req     (sreg_req),
      .o_sreg_rsp     (sreg_rsp),
      .i_term         (term),
      .i_ecc_addr     ('0),
      .i_fe_log_valid (log_valid[0]),
      .i_fe_log       (log_entry[0]),
      .i_mg_log_valid (log_valid[1]),
      .i_mg_log       (log_entry[1]),
      .i_out_log_valid(log_valid[2]),
      .i_out_log      (log_entry[2]),
      .i_opt_log_valid(log_valid[3]),
      .i_opt_log      (log_entry[3]),
      .i_job_irq      (1'b0),
      .i_land_lines   ('0),
      .o_irq          (irq)
  );

  // reference counts and log, kept from the terms the testbench drives
  longint  rows_updated;
  longint  rows_skipped;
  longint  tbl0_writes;
  longint  tbl1_writes;
  longint  errors_offered;
  longint  overflow;
  errlog_t log_model    [$];
  int      multi_cycles;
  int      errors;

  initial clk = 1'b0;
  always #5 clk = !clk;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("error at %0t: %s", $time, message);
  endtask

  // status window access, the response one cycle after the request
  task automatic sreg(input logic write, input logic [9:0] addr, input logic [31:0] wdata,
                      output logic [31:0] rdata, output logic err);
    @(negedge clk);
    sreg_req.valid = 1'b1;
    sreg_req.write = write;
    sreg_req.addr  = addr;
    sreg_req.wdata = wdata;
    @(negedge clk);
    sreg_req = '0;
    rdata    = sreg_rsp.rdata;
    err      = sreg_rsp.err;
  endtask

  task automatic expect_reg(input logic [9:0] addr, input longint value, input string name);
    logic [31:0] data;
    logic        err;
    sreg(1'b0, addr, '0, data, err);
    if (err || data != 32'(value))
      fail($sformatf("%s reads 0x%08x err %0d, expected 0x%08x", name, data, err, 32'(value)));
    sreg(1'b1, addr, 32'h1, data, err);
    if (!err) fail($sformatf("write to %s accepted", name));
  endtask

  function automatic errlog_t rand_entry();
    errlog_t e;
    e.tag      = JOB_TAG_W'($urandom);
    e.sample   = BATCH_W'($urandom);
    e.table_id = TABLE_W'($urandom);
    e.cause    = err_t'($urandom);
    if (e.cause == '0) e.cause.wr_resp = 1'b1;
    return e;
  endfunction

  // random terms for a number of cycles; every source may log in the same cycle
  task automatic traffic(input int cycles, input int log_pct);
    for (int c = 0; c < cycles; c++) begin
      int offered;
      @(negedge clk);
      term              = stat_term_t'({$urandom, $urandom, $urandom});
      term.row_updated  = $urandom_range(0, 1);
      term.fe_skip      = $urandom_range(0, 1);
      term.opt_skip     = $urandom_range(0, 1);
      term.tbl0_awvalid = $urandom_range(0, 1);
      term.tbl0_awready = $urandom_range(0, 1);
      term.tbl1_awvalid = $urandom_range(0, 1);
      term.tbl1_awready = $urandom_range(0, 1);
      rows_updated += term.row_updated;
      rows_skipped += term.fe_skip + term.opt_skip;
      tbl0_writes += term.tbl0_awvalid && term.tbl0_awready;
      tbl1_writes += term.tbl1_awvalid && term.tbl1_awready;
      multi_cycles += term.fe_skip && term.opt_skip;
      offered = 0;
      for (int s = 0; s < SOURCES; s++) begin
        log_valid[s] = $urandom_range(1, 100) <= log_pct;
        log_entry[s] = rand_entry();
      end
      // entries of one cycle go in source order while the log has room
      for (int s = 0; s < SOURCES; s++) begin
        if (log_valid[s]) begin
          offered++;
          if (log_model.size() < LOG_DEPTH) begin
            log_model.push_back(log_entry[s]);
          end else begin
            overflow++;
          end
        end
      end
      errors_offered += offered;
    end
    @(negedge clk);
    term = '0;
    for (int s = 0; s < SOURCES; s++) begin
      log_valid[s] = 1'b0;
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic check_counters();
    expect_reg(SREG_ROWS_UPDATED, rows_updated, "ROWS_UPDATED");
    expect_reg(SREG_ROWS_SKIPPED, rows_skipped, "ROWS_SKIPPED");
    expect_reg(SREG_TBL0_WRITES, tbl0_writes, "TBL0_WRITES");
    expect_reg(SREG_TBL1_WRITES, tbl1_writes, "TBL1_WRITES");
    expect_reg(SREG_ERRORS, errors_offered, "ERRORS");
    expect_reg(SREG_ERRLOG_OVERFLOW, overflow, "ERRLOG_OVERFLOW");
    expect_reg(SREG_ERRLOG_COUNT, log_model.size(), "ERRLOG_COUNT");
  endtask

  // pop the log to empty: table in HEAD0[7:0], sample in [31:8], causes in
  // HEAD1[12:0], bits 15:13 zero, tag in [31:16]
  task automatic drain_log();
    logic [31:0] head0;
    logic [31:0] head1;
    logic [31:0] data;
    logic        err;
    while (log_model.size() != 0) begin
      errlog_t e;
      e = log_model.pop_front();
      sreg(1'b0, SREG_ERRLOG_HEAD0, '0, head0, err);
      sreg(1'b0, SREG_ERRLOG_HEAD1, '0, head1, err);
      if (head0 != {e.sample, e.table_id})
        fail($sformatf("HEAD0 0x%08x, expected 0x%08x", head0, {e.sample, e.table_id}));
      if (head1 != {e.tag, 3'b000, 13'(e.cause)})
        fail($sformatf("HEAD1 0x%08x, expected 0x%08x", head1, {e.tag, 3'b000, 13'(e.cause)}));
      sreg(1'b1, SREG_ERRLOG_POP, 32'h1, data, err);
    end
    expect_reg(SREG_ERRLOG_COUNT, 0, "ERRLOG_COUNT after the pops");
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    sreg_req = '0;
    term     = '0;
    for (int s = 0; s < SOURCES; s++) begin
      log_valid[s] = 1'b0;
      log_entry[s] = '0;
    end
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    check_counters();

    // a light log first, then bursts that fill it and overflow
    for (int r = 0; r < ROUNDS; r++) begin
      traffic($urandom_range(20, 400), r == 0 ? 2 : r % 2 == 0 ? 60 : 8);
      check_counters();
      drain_log();
    end

    if (multi_cycles == 0) fail("no cycle with both skip terms");
    if (overflow == 0) fail("the log never overflowed");
    $display("status: %0d rows updated, %0d skipped (%0d cycles with two), %0d log entries, %0d dropped: %s",
             rows_updated, rows_skipped, multi_cycles, errors_offered, overflow,
             errors == 0 ? "pass" : "FAIL");
    if (errors != 0) $fatal(1, "status unit test failed");
    $finish;
  end

endmodule
