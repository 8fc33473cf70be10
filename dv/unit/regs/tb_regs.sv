module tb_regs;
  import msm_pkg::*;

  localparam int STEPS = 40;
  localparam int WATCHDOG = 2000000;
  localparam int MAP_SETTLE = 7;
  localparam int LOOKUP_WAIT = 10;
  localparam int IDLE_UNITS = 10;
  localparam logic [31:0] ID_EXPECTED = 32'h4D53_4D03;

  // map entry layout as the specification gives it
  localparam int META_COUNT_LSB = 0;
  localparam int META_DIM_LSB = 5;
  localparam int META_EXP_OFFSET_LSB = 14;
  localparam int STAGE_WORDS = 48;
  localparam int WORD_BITS = 32 * STAGE_WORDS;
  localparam int RANGE_BITS = 96;
  localparam int RANGE_FMT_LSB = 91;
  localparam int RANGE_RSVD_LSB = 94;
  localparam int RANGES = 16;
  localparam int MAP_TABLES = 256;
  localparam int DIM_LIMIT = 256;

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
  map_meta_t                   map_rsp_meta;
  map_word_t                   map_rsp_word;
  logic                        lkp_req_valid;
  logic                        lkp_req_ready;
  logic                        lkp_req_copy;
  logic      [    TABLE_W-1:0] lkp_req_table;
  logic                        lkp_valid;
  map_meta_t                   lkp_meta;
  map_word_t                   lkp_word;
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
      .i_map_rsp_meta (map_rsp_meta),
      .i_map_rsp_word (map_rsp_word),
      .o_sreg_req     (sreg_req),
      .i_sreg_rsp     ('0),
      .i_units_idle   (units_idle)
  );

  msm_placement u_placement (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cmd_valid(map_cmd_valid),
      .o_cmd_ready(map_cmd_ready),
      .i_cmd      (map_cmd),
      .o_rsp_valid(map_rsp_valid),
      .o_rsp_meta (map_rsp_meta),
      .o_rsp_word (map_rsp_word),
      .i_req_valid(lkp_req_valid),
      .o_req_ready(lkp_req_ready),
      .i_req_copy (lkp_req_copy),
      .i_req_table(lkp_req_table),
      .o_lkp_valid(lkp_valid),
      .o_lkp_meta (lkp_meta),
      .o_lkp_word (lkp_word)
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
  int            refused_entry;
  int            map_readbacks;
  int            lookups;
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

  always @(negedge clk) begin
    if (rst_n && map_cmd_valid && map_cmd_ready) map_cmds++;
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
      repeat (MAP_SETTLE) @(negedge clk);
      if (map_cmds != issued + (resp == AXI_RESP_OKAY))
        fail($sformatf("%0d map commands for one commit", map_cmds - issued));
    end
  endtask

  // map entries as the host committed them, meta as MAP_META bits
  logic [         31:0] model_meta   [MAP_COPIES][MAP_TABLES];
  logic [WORD_BITS-1:0] model_word   [MAP_COPIES][MAP_TABLES];
  bit                   model_written[MAP_COPIES][MAP_TABLES];

  function automatic logic [31:0] meta_value(int offset, int dim, int count);
    logic [31:0] value;
    value = '0;
    value[META_EXP_OFFSET_LSB+:5] = 5'(offset);
    value[META_DIM_LSB+:9] = 9'(dim);
    value[META_COUNT_LSB+:5] = 5'(count);
    return value;
  endfunction

  // valid ranges get formats 0 to 5, the others any format
  function automatic logic [WORD_BITS-1:0] random_word(int count);
    logic [WORD_BITS-1:0] word;
    for (int w = 0; w < STAGE_WORDS; w++) word[32*w+:32] = $urandom;
    for (int r = 0; r < RANGES; r++) begin
      word[RANGE_BITS*r+RANGE_FMT_LSB+:3] =
          3'(r < count ? $urandom_range(0, 5) : $urandom_range(0, 7));
      word[RANGE_BITS*r+RANGE_RSVD_LSB+:2] = 2'b00;
    end
    return word;
  endfunction

  function automatic logic [WORD_BITS-1:0] set_fmt(logic [WORD_BITS-1:0] word, int r, int fmt);
    word[RANGE_BITS*r+RANGE_FMT_LSB+:3] = 3'(fmt);
    return word;
  endfunction

  task automatic stage_entry(logic [31:0] meta, logic [WORD_BITS-1:0] word);
    logic [ 1:0] resp;
    logic [31:0] data;
    axil_write(REG_MAP_META, meta, resp);
    if (resp != AXI_RESP_OKAY) fail("MAP_META write refused");
    axil_read(REG_MAP_META, data, resp);
    if (resp != AXI_RESP_OKAY || data != meta)
      fail($sformatf("staged MAP_META reads 0x%08x, expected 0x%08x", data, meta));
    for (int w = 0; w < STAGE_WORDS; w++) begin
      axil_write(REG_MAP_STAGE + 16'(4 * w), word[32*w+:32], resp);
      if (resp != AXI_RESP_OKAY) fail($sformatf("MAP_STAGE %0d write refused", w));
    end
  endtask

  // commit the staged entry, which the model takes only when it is accepted
  task automatic commit_entry(int copy, int table_id, logic [31:0] meta, logic [WORD_BITS-1:0] word,
                              bit accept, string what);
    logic [1:0] resp;
    int issued;
    issued = map_cmds;
    axil_write(REG_MAP_CMD, 32'((1 << MAP_CMD_WRITE) | (copy << MAP_CMD_COPY) | table_id), resp);
    repeat (MAP_SETTLE) @(negedge clk);
    if (accept) begin
      map_commits++;
      if (resp != AXI_RESP_OKAY)
        fail($sformatf("%s: commit to copy %0d table %0d refused", what, copy, table_id));
      model_meta[copy][table_id]    = meta;
      model_word[copy][table_id]    = word;
      model_written[copy][table_id] = 1'b1;
    end else begin
      refused_entry++;
      if (resp != AXI_RESP_SLVERR)
        fail($sformatf("%s: commit to copy %0d table %0d accepted", what, copy, table_id));
    end
    if (map_cmds != issued + int'(accept))
      fail($sformatf("%s: %0d map commands for one commit", what, map_cmds - issued));
  endtask

  task automatic lookup(int copy, int table_id, output map_meta_t meta, output map_word_t word);
    int wait_cycles;
    @(negedge clk);
    lkp_req_valid = 1'b1;
    lkp_req_copy  = copy[0];
    lkp_req_table = TABLE_W'(table_id);
    wait_cycles   = 0;
    while (!lkp_req_ready && wait_cycles < LOOKUP_WAIT) begin
      @(negedge clk);
      wait_cycles++;
    end
    @(negedge clk);
    lkp_req_valid = 1'b0;
    while (!lkp_valid && wait_cycles < LOOKUP_WAIT) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (!lkp_valid) fail($sformatf("no lookup result for copy %0d table %0d", copy, table_id));
    lookups++;
    meta = lkp_meta;
    word = lkp_word;
  endtask

  // read the entry back through MAP_CMD and through a lookup, against the model
  task automatic check_entry(int copy, int table_id);
    logic      [ 1:0] resp;
    logic      [31:0] data;
    logic      [31:0] meta;
    map_meta_t        found_meta;
    map_word_t        found_word;
    meta = model_written[copy][table_id] ? model_meta[copy][table_id] : '0;

    // scramble the staging first so that a read-back that did nothing shows
    axil_write(REG_MAP_META, ~meta & 32'h0007_FFFF, resp);
    axil_write(REG_MAP_STAGE, $urandom, resp);
    axil_write(REG_MAP_STAGE + 16'(4 * (STAGE_WORDS - 1)), $urandom, resp);
    axil_write(REG_MAP_CMD, 32'((copy << MAP_CMD_COPY) | table_id), resp);
    map_readbacks++;
    if (resp != AXI_RESP_OKAY)
      fail($sformatf("read-back of copy %0d table %0d refused", copy, table_id));
    axil_read(REG_MAP_META, data, resp);
    if (data != meta)
      fail($sformatf(
           "copy %0d table %0d MAP_META reads back 0x%08x, expected 0x%08x",
           copy,
           table_id,
           data,
           meta
           ));
    if (model_written[copy][table_id]) begin
      for (int w = 0; w < STAGE_WORDS; w++) begin
        axil_read(REG_MAP_STAGE + 16'(4 * w), data, resp);
        if (data != model_word[copy][table_id][32*w+:32])
          fail($sformatf(
               "copy %0d table %0d MAP_STAGE %0d reads back 0x%08x, expected 0x%08x",
               copy,
               table_id,
               w,
               data,
               model_word[copy][table_id][32*w+:32]
               ));
      end
    end

    lookup(copy, table_id, found_meta, found_word);
    if (found_meta.exp_offset != meta[META_EXP_OFFSET_LSB+:5] || found_meta.dim != meta[META_DIM_LSB+:9]
        || found_meta.count != meta[META_COUNT_LSB+:5])
      fail($sformatf(
           "copy %0d table %0d lookup meta 0x%0x, expected MAP_META 0x%08x",
           copy,
           table_id,
           found_meta,
           meta
           ));
    if (model_written[copy][table_id] && found_word != model_word[copy][table_id])
      fail($sformatf("copy %0d table %0d lookup word differs", copy, table_id));
  endtask

  // map entries with the ring idle: offsets, format checks and the meta limits
  task automatic check_map(bit after_reset);
    int offsets[3] = '{-16, 0, 15};
    int tables[3];
    logic [1:0] resp;
    logic [31:0] data;
    logic [31:0] meta;
    logic [WORD_BITS-1:0] word;
    int count;
    int table_id;

    if (after_reset) begin
      axil_read(REG_MAP_META, data, resp);
      if (data != '0) fail($sformatf("MAP_META reads 0x%08x after reset", data));
    end
    for (int n = 0; n < 3; n++) tables[n] = 1 + 85 * n + $urandom_range(0, 84);
    check_entry(0, tables[0]);
    check_entry(1, tables[0]);

    // every offset in both copies, the copies of one table different
    for (int copy = 0; copy < MAP_COPIES; copy++) begin
      for (int n = 0; n < 3; n++) begin
        count = $urandom_range(0, RANGES);
        meta  = meta_value(offsets[(n+copy)%3], $urandom_range(1, DIM_LIMIT), count);
        word  = random_word(count);
        stage_entry(meta, word);
        commit_entry(copy, tables[n], meta, word, 1'b1, "offset");
      end
    end
    for (int copy = 0; copy < MAP_COPIES; copy++) begin
      for (int n = 0; n < 3; n++) check_entry(copy, tables[n]);
    end

    // format 6 or 7 in a valid range refuses the commit, first and last valid range
    for (int n = 0; n < 4; n++) begin
      int copy;
      int r;
      copy     = n % 2;
      table_id = tables[$urandom_range(0, 2)];
      count    = n < 2 ? RANGES : $urandom_range(1, RANGES - 1);
      r        = n % 2 == 0 ? 0 : count - 1;
      meta     = meta_value(offsets[n%3], $urandom_range(1, DIM_LIMIT), count);
      word     = set_fmt(random_word(count), r, 6 + n % 2);
      stage_entry(meta, word);
      commit_entry(copy, table_id, meta, word, 1'b0, "reserved format");
      check_entry(copy, table_id);
    end

    // format 6 or 7 at or above count is not checked
    for (int n = 0; n < 4; n++) begin
      int copy;
      copy     = n % 2;
      table_id = tables[n%3];
      count    = n == 0 ? 0 : $urandom_range(1, RANGES - 1);
      meta     = meta_value($urandom_range(0, 31) - 16, $urandom_range(1, DIM_LIMIT), count);
      word     = set_fmt(random_word(count), count, 6 + n % 2);
      word     = set_fmt(word, RANGES - 1, 7 - n % 2);
      stage_entry(meta, word);
      commit_entry(copy, table_id, meta, word, 1'b1, "format beyond count");
      check_entry(copy, table_id);
    end

    // D above 256 or count above 16 refuses, the limits themselves commit
    table_id = tables[1];
    word = random_word(RANGES);
    meta = meta_value(15, DIM_LIMIT + $urandom_range(1, 255), RANGES);
    stage_entry(meta, word);
    commit_entry(1, table_id, meta, word, 1'b0, "D above 256");
    meta = meta_value(-16, DIM_LIMIT, RANGES + $urandom_range(1, 15));
    stage_entry(meta, word);
    commit_entry(0, table_id, meta, word, 1'b0, "count above 16");
    check_entry(0, table_id);
    check_entry(1, table_id);
    meta = meta_value(-1, DIM_LIMIT, RANGES);
    stage_entry(meta, word);
    commit_entry(1, table_id, meta, word, 1'b1, "D 256 and count 16");
    check_entry(1, table_id);

    // leave an empty entry staged for the ring's own commits to table 0
    axil_write(REG_MAP_META, '0, resp);
  endtask

  // a reset clears every entry's meta and MAP_META in both copies
  task automatic check_map_reset();
    logic [ 1:0] resp;
    logic [31:0] data;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    axil_read(REG_MAP_META, data, resp);
    if (data != '0) fail($sformatf("MAP_META reads 0x%08x after a second reset", data));
    for (int copy = 0; copy < MAP_COPIES; copy++) begin
      for (int t = 0; t < MAP_TABLES; t++) begin
        if (model_written[copy][t]) begin
          model_written[copy][t] = 1'b0;
          check_entry(copy, t);
        end
      end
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
    lkp_req_valid = 1'b0;
    lkp_req_copy  = 1'b0;
    lkp_req_table = '0;
    rst_n         = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    check_id_idle();
    check_map(1'b1);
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
    check_map(1'b0);
    check_map_reset();

    // every job was taken once, in order, with its own descriptor
    if (taken != produced) fail($sformatf("%0d jobs taken, %0d published", taken, produced));
    for (int n = 0; n < taken_tag.size(); n++) begin
      if (taken_tag[n] != (n & 16'hFFFF))
        fail($sformatf("job %0d taken with tag %0d", n, taken_tag[n]));
    end
    if (job_status.size() != RING_ENTRIES) fail("a ring entry never completed a job");
    if (cycle >= WATCHDOG) fail("watchdog");
    $display(
        "regs: %0d jobs, %0d owned-entry writes refused, %0d in-use commits refused, %0d bad entries refused, %0d commits, %0d map read-backs, %0d lookups, %0d job statuses read, %0d cycles: %s",
        produced, refused_owned, refused_copy, refused_entry, map_commits, map_readbacks, lookups,
        statuses_read, cycle, errors == 0 ? "pass" : "FAIL");
    if (errors != 0) $fatal(1, "register unit test failed");
    $finish;
  end

endmodule
