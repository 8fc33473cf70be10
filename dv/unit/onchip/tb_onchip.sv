`timescale 1ns / 1ps

module tb_onchip #(
    parameter int NB = 4
);

  import msm_pkg::*;

  localparam int TIER_LINES = NB * BANK_WORDS;
  localparam int MACRO_COLS = 15;
  localparam int MACRO_W = 39;
  localparam int CODE_LINE_W = 576;
  localparam int LOADED = 512;
  localparam int TIMEOUT = 2_000_000;

  logic                     clk;
  logic                     rst_n;

  logic                     row_valid;
  logic                     row_ready;
  row_t                     row;
  logic                     rb_valid;
  logic                     rb_ready;
  rbeat_t                   rb;
  logic   [  LOAD_ID_W-1:0] awid;
  logic   [LOAD_ADDR_W-1:0] awaddr;
  logic   [            7:0] awlen;
  logic   [            2:0] awsize;
  logic   [            1:0] awburst;
  logic                     awvalid;
  logic                     awready;
  logic   [ AXI_DATA_W-1:0] wdata;
  logic   [ AXI_STRB_W-1:0] wstrb;
  logic                     wlast;
  logic                     wvalid;
  logic                     wready;
  logic   [  LOAD_ID_W-1:0] bid;
  logic   [            1:0] bresp;
  logic                     bvalid;
  logic                     bready;
  logic   [  LOAD_ID_W-1:0] arid;
  logic   [LOAD_ADDR_W-1:0] araddr;
  logic   [            7:0] arlen;
  logic   [            2:0] arsize;
  logic   [            1:0] arburst;
  logic                     arvalid;
  logic                     arready;
  logic   [  LOAD_ID_W-1:0] rid;
  logic   [ AXI_DATA_W-1:0] rdata;
  logic   [            1:0] rresp;
  logic                     rlast;
  logic                     rvalid;
  logic                     rready;
  logic                     tw_valid;
  logic                     tw_ready;
  twrite_t                  tw;
  logic                     tw_done;
  logic   [   ECC_EV_W-1:0] ecc_corr;
  logic   [   ECC_EV_W-1:0] ecc_uncorr;
  logic   [LINE_ADDR_W-1:0] ecc_addr;
  logic                     idle;

  msm_onchip #(
      .NUM_BANKS(NB)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_row_valid  (row_valid),
      .o_row_ready  (row_ready),
      .i_row        (row),
      .o_rb_valid   (rb_valid),
      .i_rb_ready   (rb_ready),
      .o_rb         (rb),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .i_tw_valid   (tw_valid),
      .o_tw_ready   (tw_ready),
      .i_tw         (tw),
      .o_tw_done    (tw_done),
      .o_ecc_corr   (ecc_corr),
      .o_ecc_uncorr (ecc_uncorr),
      .o_ecc_addr   (ecc_addr),
      .o_idle       (idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // checks
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // reference image of the tier, logical data per loaded line
  logic [LINE_W-1:0] image[int];

  // lines a row may read before or after a racing load write
  logic [LINE_W-1:0] racing[int];

  // raw bank access through the macro models
  wire [MACRO_W-1:0] bd_col[NB][MACRO_COLS];
  int bd_word;
  int bd_bank;
  logic bd_poke;
  logic [MACRO_W*MACRO_COLS-1:0] bd_wdata;

  for (genvar b = 0; b < NB; b++) begin : g_bd
    for (genvar c = 0; c < MACRO_COLS; c++) begin : g_col
      assign bd_col[b][c] = dut.g_bank[b].u_ram.g_macros.g_row[0].g_col[c].g_2048x39.u_macro.mem[bd_word];
      always @(posedge bd_poke) begin
        if (bd_bank == b) begin
          dut.g_bank[b].u_ram.g_macros.g_row[0].g_col[c].g_2048x39.u_macro.mem[bd_word] <= bd_wdata[c*MACRO_W+:MACRO_W];
        end
      end
    end
  end

  task automatic raw_read(input int line, output logic [CODE_LINE_W-1:0] code);
    logic [MACRO_W*MACRO_COLS-1:0] all;
    bd_bank = line % NB;
    bd_word = line / NB;
    #0.1;
    for (int c = 0; c < MACRO_COLS; c++) begin
      all[c*MACRO_W+:MACRO_W] = bd_col[bd_bank][c];
    end
    code = all[CODE_LINE_W-1:0];
  endtask

  task automatic raw_write(input int line, input logic [CODE_LINE_W-1:0] code);
    bd_bank  = line % NB;
    bd_word  = line / NB;
    bd_wdata = {{(MACRO_W * MACRO_COLS - CODE_LINE_W) {1'b0}}, code};
    bd_poke  = 1'b1;
    #0.1;
    bd_poke = 1'b0;
    #0.1;
  endtask

  // flip bits of a raw code word: word w, bit positions within its 72 bits
  task automatic inject(input int line, input int word, input int bit_a, input int bit_b);
    logic [CODE_LINE_W-1:0] code;
    raw_read(line, code);
    code[word*72+bit_a] = !code[word*72+bit_a];
    if (bit_b >= 0) begin
      code[word*72+bit_b] = !code[word*72+bit_b];
    end
    raw_write(line, code);
  endtask

  // ecc event monitor
  int corr_events = 0;
  int uncorr_events = 0;
  int last_corr_addr = -1;

  always @(negedge clk) begin
    if (rst_n) begin
      if (ecc_corr != '0) begin
        corr_events += int'(ecc_corr);
        last_corr_addr = int'(ecc_addr);
      end
      uncorr_events += int'(ecc_uncorr);
    end
  end

  // one line watched at the bank ports and the scrub handshakes, each event
  // recorded with the cycle of the bank command or handshake
  int                cycle = 0;
  int                watch_line = -1;
  int                watch_start_line;
  int                watch_start;
  int                watch_read;
  int                watch_row_read;
  int                watch_corr;
  int                watch_held;
  int                watch_queued;
  int                watch_granted;
  int                watch_dropped;
  int                watch_beat;
  int                watch_write_cycle[$];
  logic [LINE_W-1:0] watch_write_data [$];

  always @(posedge clk) begin
    cycle++;
  end

  task automatic watch(input int line, input int start_line = -1);
    watch_start_line = start_line;
    watch_start      = -1;
    watch_read       = -1;
    watch_row_read   = -1;
    watch_corr       = -1;
    watch_held       = -1;
    watch_queued     = -1;
    watch_granted    = -1;
    watch_dropped    = -1;
    watch_beat       = -1;
    watch_write_cycle.delete();
    watch_write_data.delete();
    watch_line = line;
  endtask

  always @(negedge clk) begin
    if (rst_n && watch_line >= 0) begin
      int                bank;
      int                word;
      logic [LINE_W-1:0] data;
      bank = watch_line % NB;
      word = watch_line / NB;
      if (dut.bank_ce_r[bank] && int'(dut.bank_addr_r[bank]) == word) begin
        if (dut.bank_we_r[bank]) begin
          for (int w = 0; w < 8; w++) begin
            data[w*64+:64] = dut.bank_wdata_r[w*72+:64];
          end
          watch_write_cycle.push_back(cycle);
          watch_write_data.push_back(data);
        end else if (watch_read < 0) begin
          watch_read = cycle;
        end
      end
      for (int sl = 0; sl < 2; sl++) begin
        if (dut.tag_r[0][sl].valid && int'(dut.tag_r[0][sl].line) == watch_line
            && watch_row_read < 0) begin
          watch_row_read = cycle;
        end
        if (dut.tag_r[0][sl].valid && int'(dut.tag_r[0][sl].line) == watch_start_line
            && watch_start < 0) begin
          watch_start = cycle;
        end
      end
      for (int sl = 0; sl < 2; sl++) begin
        if (dut.res_corr[sl] && int'(dut.res[sl].line) == watch_line && watch_corr < 0) begin
          watch_corr = cycle;
        end
        if (dut.u_scrub.cand_load[sl] && int'(dut.scrub_cand_line[sl]) == watch_line
            && watch_held < 0) begin
          watch_held = cycle;
        end
      end
      if (dut.u_scrub.push && int'(dut.u_scrub.cand_line_r[dut.u_scrub.pick_idx]) == watch_line
          && watch_queued < 0) begin
        watch_queued = cycle;
      end
      if (dut.scrub_grant && int'(dut.scrub_line) == watch_line) begin
        watch_granted = cycle;
      end
      if (dut.u_scrub.pop && dut.u_scrub.head_dead
          && int'(dut.u_scrub.q_line_r[dut.u_scrub.rd_ptr_r]) == watch_line) begin
        watch_dropped = cycle;
      end
      if (dut.u_load.beat_take && int'(dut.u_load.w_line_r) == watch_line && watch_beat < 0) begin
        watch_beat = cycle;
      end
    end
  end

  // row stream: expected beats are built from the image when the row is sent
  typedef struct {
    rbeat_t beat;
    bit has_hi;
    bit check_data;
    int lo;
    int hi;
  } exp_beat_t;

  row_t      row_q              [$];
  exp_beat_t exp_q              [$];
  int        rb_ready_pct = 100;
  int        beats_seen = 0;
  bit        uncorr_lines       [int];

  task automatic send_row(input int line, input int lines, input row_kind_e kind = ROW_FWD);
    row_t r;
    r.meta        = '0;
    r.meta.tpos   = TABLE_W'($urandom);
    r.meta.bag    = BAG_SLOT_W'($urandom);
    r.meta.ord    = ORD_W'($urandom);
    r.meta.last   = 1'($urandom);
    r.meta.fmt    = fmt_e'($urandom_range(0, 3));
    r.meta.dim    = DIM_W'($urandom);
    r.meta.weight = $urandom;
    r.meta.kind   = kind;
    r.line        = LINE_ADDR_W'(line);
    r.lines       = ROW_LINES_W'(lines);
    row_q.push_back(r);
  endtask

  initial begin
    row_valid = 1'b0;
    row = '0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        row_valid = 1'b0;
      end else if (row_valid) begin
        // still offered, nothing to do until taken
      end else if (row_q.size() != 0) begin
        row       = row_q.pop_front();
        row_valid = 1'b1;
      end
      #1;
      if (row_valid && row_ready && rst_n) begin
        expect_row(row);
        @(posedge clk);
        #1;
        row_valid = 1'b0;
      end
    end
  end

  function automatic void expect_row(input row_t r);
    int beats;
    beats = (int'(r.lines) + 1) / 2;
    for (int k = 0; k < beats; k++) begin
      exp_beat_t e;
      int lo;
      int hi;
      lo                      = int'(r.line) + 2 * k;
      hi                      = lo + 1;
      e.beat                  = '0;
      e.beat.meta             = r.meta;
      e.beat.beat             = RBEAT_IDX_W'(k);
      e.beat.beat_last        = k == beats - 1;
      e.has_hi                = 2 * k + 1 < int'(r.lines);
      e.lo                    = lo;
      e.hi                    = hi;
      e.beat.err.ecc_uncorr   = uncorr_lines.exists(lo) || (e.has_hi && uncorr_lines.exists(hi));
      e.check_data            = !e.beat.err.ecc_uncorr;
      e.beat.data[LINE_W-1:0] = image.exists(lo) ? image[lo] : '0;
      if (e.has_hi) begin
        e.beat.data[RBEAT_W-1:LINE_W] = image.exists(hi) ? image[hi] : '0;
      end
      exp_q.push_back(e);
    end
  endfunction

  initial begin
    rb_ready = 1'b0;
    forever begin
      @(negedge clk);
      rb_ready = rst_n && ($urandom_range(1, 100) <= rb_ready_pct);
      #1;
      if (rb_valid && rb_ready) begin
        if (exp_q.size() == 0) begin
          check(0, "row beat with nothing expected");
        end else begin
          exp_beat_t e;
          e = exp_q.pop_front();
          beats_seen++;
          check(
              rb.meta == e.beat.meta && rb.beat == e.beat.beat && rb.beat_last == e.beat.beat_last,
              $sformatf("row beat meta/index (beat %0d)", e.beat.beat));
          check(rb.err == e.beat.err, $sformatf("row beat err %b expected %b", rb.err, e.beat.err));
          if (e.check_data) begin
            bit lo_ok;
            bit hi_ok;
            lo_ok = rb.data[LINE_W-1:0] == e.beat.data[LINE_W-1:0];
            hi_ok = rb.data[RBEAT_W-1:LINE_W] == e.beat.data[RBEAT_W-1:LINE_W];
            if (racing.exists(e.lo)) begin
              lo_ok = lo_ok || rb.data[LINE_W-1:0] == racing[e.lo];
            end
            if (racing.exists(e.hi)) begin
              hi_ok = hi_ok || rb.data[RBEAT_W-1:LINE_W] == racing[e.hi];
            end
            check(lo_ok, "row beat low line data");
            if (e.has_hi) begin
              check(hi_ok, "row beat high line data");
            end
          end
        end
      end
    end
  end

  // optimizer write port; the model takes a line when the port accepts it, and
  // the tests look at a line only once every accepted write is done
  typedef struct {
    int line;
    logic [LINE_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } tw_item_t;

  tw_item_t tw_q[$];
  int       tw_valid_pct = 100;
  int       tw_accepted = 0;
  int       tw_dones = 0;
  int       tw_first_accept = -1;
  int       tw_last_done = -1;

  task automatic send_tw(input int line, input logic [LINE_W-1:0] data,
                         input logic [AXI_STRB_W-1:0] strb);
    tw_item_t t;
    t.line = line;
    t.data = data;
    t.strb = strb;
    tw_q.push_back(t);
  endtask

  initial begin
    tw_item_t t;
    tw_valid = 1'b0;
    tw       = '0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        tw_valid = 1'b0;
      end else if (!tw_valid && tw_q.size() != 0
          && (tw_valid_pct >= 100 || $urandom_range(1, 100) <= tw_valid_pct)) begin
        t        = tw_q.pop_front();
        tw.line  = LINE_ADDR_W'(t.line);
        tw.strb  = t.strb;
        tw.data  = t.data;
        tw_valid = 1'b1;
      end
      #1;
      if (tw_valid && tw_ready && rst_n) begin
        model_write(t.line, t.data, t.strb);
        tw_accepted++;
        if (tw_first_accept < 0) begin
          tw_first_accept = cycle;
        end
        @(posedge clk);
        #1;
        tw_valid = 1'b0;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && tw_done) begin
      tw_dones++;
      tw_last_done = cycle;
      check(tw_dones <= tw_accepted, "optimizer write done with no write accepted");
    end
  end

  task automatic wait_tw_done();
    int guard;
    guard = 0;
    while ((tw_q.size() != 0 || tw_valid || tw_dones != tw_accepted) && guard < 200000) begin
      @(negedge clk);
      guard++;
    end
    check(guard < 200000 && tw_dones == tw_accepted, "every optimizer write done once");
  endtask

  task automatic wait_rows_done();
    int guard;
    guard = 0;
    while ((row_q.size() != 0 || row_valid || exp_q.size() != 0) && guard < 200000) begin
      @(negedge clk);
      guard++;
    end
    check(guard < 200000, "row stream drained");
  endtask

  // load port, write side
  int wvalid_pct = 100;
  int bready_pct = 100;
  int w_gap = 0;
  bit w_hold = 1'b0;

  task automatic axi_write(input int line, input int beats, input logic [LINE_W-1:0] data[],
                           input logic [AXI_STRB_W-1:0] strb[], input logic [2:0] size,
                           input logic [1:0] burst, output logic [1:0] resp);
    logic [LOAD_ID_W-1:0] id;
    id = LOAD_ID_W'($urandom);
    @(negedge clk);
    awid    = id;
    awaddr  = LOAD_ADDR_W'(line) << 6;
    awlen   = 8'(beats - 1);
    awsize  = size;
    awburst = burst;
    awvalid = 1'b1;
    #1;
    while (!awready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    awvalid = 1'b0;
    for (int i = 0; i < beats; i++) begin
      @(negedge clk);
      while (w_hold) begin
        @(negedge clk);
      end
      if (i > 0) begin
        repeat (w_gap) @(negedge clk);
      end
      while ($urandom_range(
          1, 100
      ) > wvalid_pct) begin
        wvalid = 1'b0;
        @(negedge clk);
      end
      wdata  = data[i];
      wstrb  = strb[i];
      wlast  = i == beats - 1;
      wvalid = 1'b1;
      #1;
      while (!wready) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
      #1;
      wvalid = 1'b0;
    end
    forever begin
      @(negedge clk);
      bready = $urandom_range(1, 100) <= bready_pct;
      #1;
      if (bvalid && bready) begin
        break;
      end
    end
    resp = bresp;
    check(bid == id, "write response id");
    @(posedge clk);
    #1;
    bready = 1'b0;
  endtask

  // model update for a write that the design accepted
  function automatic void model_write(input int line, input logic [LINE_W-1:0] data,
                                      input logic [AXI_STRB_W-1:0] strb);
    logic [LINE_W-1:0] old;
    old = image.exists(line) ? image[line] : '0;
    for (int b = 0; b < AXI_STRB_W; b++) begin
      if (strb[b]) begin
        old[b*8+:8] = data[b*8+:8];
      end
    end
    image[line] = old;
  endfunction

  // strobed bytes of a beat over a line, with the bytes of the kept words left out
  function automatic logic [LINE_W-1:0] merge(
      input logic [LINE_W-1:0] old, input logic [LINE_W-1:0] data,
      input logic [AXI_STRB_W-1:0] strb, input logic [7:0] kept);
    for (int b = 0; b < AXI_STRB_W; b++) begin
      if (strb[b] && !kept[b/8]) begin
        old[b*8+:8] = data[b*8+:8];
      end
    end
    return old;
  endfunction

  // load port, read side
  int rready_pct = 100;

  task automatic axi_read(input int line, input int beats, input logic [2:0] size,
                          input logic [1:0] burst, output logic [LINE_W-1:0] data[],
                          output logic [1:0] resp[]);
    logic [LOAD_ID_W-1:0] id;
    id   = LOAD_ID_W'($urandom);
    data = new[beats];
    resp = new[beats];
    @(negedge clk);
    arid    = id;
    araddr  = LOAD_ADDR_W'(line) << 6;
    arlen   = 8'(beats - 1);
    arsize  = size;
    arburst = burst;
    arvalid = 1'b1;
    #1;
    while (!arready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    arvalid = 1'b0;
    for (int i = 0; i < beats; i++) begin
      forever begin
        @(negedge clk);
        rready = $urandom_range(1, 100) <= rready_pct;
        #1;
        if (rvalid && rready) begin
          break;
        end
      end
      data[i] = rdata;
      resp[i] = rresp;
      check(rid == id, "read id");
      check(rlast == (i == beats - 1), "read last");
      @(posedge clk);
      #1;
      rready = 1'b0;
    end
  endtask

  function automatic logic [LINE_W-1:0] rand_line();
    logic [LINE_W-1:0] v;
    for (int i = 0; i < LINE_W / 32; i++) begin
      v[i*32+:32] = $urandom;
    end
    return v;
  endfunction

  function automatic logic [AXI_STRB_W-1:0] rand_strb(input int kind);
    logic [AXI_STRB_W-1:0] s;
    s = '0;
    unique case (kind)
      0: s = '1;
      1: begin
        // whole 64-bit words
        for (int w = 0; w < 8; w++) begin
          if ($urandom_range(0, 1) == 1) begin
            s[w*8+:8] = 8'hFF;
          end
        end
      end
      3: s = '0;
      default: begin
        for (int i = 0; i < AXI_STRB_W / 32; i++) begin
          s[i*32+:32] = $urandom;
        end
      end
    endcase
    return s;
  endfunction

  task automatic write_lines(input int line, input int beats, input int strb_kind,
                             input logic [1:0] want);
    logic [LINE_W-1:0] data[];
    logic [AXI_STRB_W-1:0] strb[];
    logic [1:0] resp;
    data = new[beats];
    strb = new[beats];
    for (int i = 0; i < beats; i++) begin
      data[i] = rand_line();
      strb[i] = rand_strb(strb_kind);
    end
    axi_write(line, beats, data, strb, AXI_SIZE_64B, AXI_BURST_INCR, resp);
    check(resp == want, $sformatf("write resp %0d expected %0d at line %0d", resp, want, line));
    for (int i = 0; i < beats; i++) begin
      if (line + i < TIER_LINES) begin
        model_write(line + i, data[i], strb[i]);
      end
    end
  endtask

  task automatic read_check(input int line, input int beats);
    logic [LINE_W-1:0] data[];
    logic [1:0] resp[];
    axi_read(line, beats, AXI_SIZE_64B, AXI_BURST_INCR, data, resp);
    for (int i = 0; i < beats; i++) begin
      if (line + i >= TIER_LINES) begin
        check(resp[i] == AXI_RESP_DECERR && data[i] == '0, "read beyond tier gives DECERR");
      end else begin
        check(resp[i] == AXI_RESP_OKAY, $sformatf("read resp line %0d", line + i));
        check(data[i] == image[line+i], $sformatf("read data line %0d", line + i));
      end
    end
  endtask

  task automatic settle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (!idle && guard < 10000) begin
      @(negedge clk);
      guard++;
    end
    check(idle, "unit returns to idle");
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      #1;
      check(!row_ready && !awready && !wready && !arready && !rb_valid && !bvalid && !rvalid
            && !tw_ready && !tw_done, "no handshake signal in reset");
      check(idle, "idle in reset");
    end
    row_q.delete();
    exp_q.delete();
    tw_q.delete();
    row_valid = 1'b0;
    tw_valid  = 1'b0;
    awvalid   = 1'b0;
    wvalid    = 1'b0;
    arvalid   = 1'b0;
    bready    = 1'b0;
    rready    = 1'b0;
    // release just after a rising edge, so the next falling edge lies in the
    // first cycle out of reset
    @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // tests
  task automatic test_load_full();
    $display("load: full-strobe bursts");
    for (int l = 0; l < LOADED; l += 16) begin
      write_lines(l, 16, 0, AXI_RESP_OKAY);
    end
    read_check(0, 64);
    read_check(100, 37);
    rready_pct = 40;
    read_check(200, 100);
    rready_pct = 100;
  endtask

  task automatic test_load_partial();
    $display("load: word and byte strobes");
    wvalid_pct = 70;
    for (int i = 0; i < 20; i++) begin
      int l;
      l = $urandom_range(0, LOADED - 8);
      write_lines(l, $urandom_range(1, 8), $urandom_range(1, 2), AXI_RESP_OKAY);
    end
    wvalid_pct = 100;
    write_lines(40, 3, 3, AXI_RESP_OKAY);
    read_check(0, 256);
    read_check(256, 256);
    check(corr_events == 0 && uncorr_events == 0, "no ecc events on clean data");
  endtask

  task automatic test_rows(input int count, input int ready_pct);
    $display("rows: %0d random rows, ready %0d%%", count, ready_pct);
    rb_ready_pct = ready_pct;
    for (int i = 0; i < count; i++) begin
      int lines;
      lines = $urandom_range(1, 16);
      send_row($urandom_range(0, LOADED - lines), lines);
    end
    wait_rows_done();
    rb_ready_pct = 100;
  endtask

  task automatic test_row_throughput();
    int start;
    int cycles;
    $display("rows: streaming rate");
    for (int i = 0; i < 64; i++) begin
      send_row((i * 4) % (LOADED - 4), 4);
    end
    start  = beats_seen;
    cycles = 0;
    while (exp_q.size() != 0 || row_q.size() != 0 || row_valid) begin
      @(negedge clk);
      cycles++;
    end
    $display("  sequential rows: 128 beats in %0d cycles", cycles);
    check(beats_seen - start == 128 && cycles < 128 + 40, "one beat per cycle on sequential rows");

    // random lines collide in the banks; the window keeps most cycles busy
    for (int i = 0; i < 256; i++) begin
      send_row($urandom_range(0, LOADED - 4), 4);
    end
    start  = beats_seen;
    cycles = 0;
    while (exp_q.size() != 0 || row_q.size() != 0 || row_valid) begin
      @(negedge clk);
      cycles++;
    end
    $display("  random rows: 512 beats in %0d cycles", cycles);
    check(beats_seen - start == 512 && cycles < 512 * 3 / 2,
          "random rows above 2/3 beat per cycle");
  endtask

  task automatic test_single_bit();
    logic [CODE_LINE_W-1:0] clean;
    logic [CODE_LINE_W-1:0] after;
    int corr0;
    $display("ecc: single-bit errors corrected and scrubbed");
    for (int i = 0; i < 24; i++) begin
      int l;
      int w;
      l = $urandom_range(0, LOADED - 1);
      w = $urandom_range(0, 7);
      settle(4);
      raw_read(l, clean);
      inject(l, w, $urandom_range(0, 71), -1);
      corr0 = corr_events;
      send_row(l, 1);
      wait_rows_done();
      settle(20);
      check(corr_events == corr0 + 1, "one corrected-error event");
      check(last_corr_addr == l, "corrected-error address");
      raw_read(l, after);
      check(after == clean, $sformatf("scrub restored line %0d", l));
    end
  endtask

  task automatic test_double_bit();
    int uncorr0;
    $display("ecc: double-bit errors poison the beat");
    for (int i = 0; i < 12; i++) begin
      int l;
      int a;
      int b;
      l = $urandom_range(0, LOADED - 1);
      a = $urandom_range(0, 71);
      do begin
        b = $urandom_range(0, 71);
      end while (b == a);
      settle(4);
      inject(l, $urandom_range(0, 7), a, b);
      uncorr_lines[l] = 1'b1;
      uncorr0 = uncorr_events;
      send_row(l, 1);
      wait_rows_done();
      settle(10);
      check(uncorr_events == uncorr0 + 1, "one uncorrectable-error event");
      // a row that reaches the line as its high half
      if (l > 0) begin
        send_row(l - 1, 2);
        wait_rows_done();
      end
      restore(l);
    end
  endtask

  // rewrite a line through the load port so it is clean again
  task automatic restore(input int l);
    logic [LINE_W-1:0] data[];
    logic [AXI_STRB_W-1:0] strb[];
    logic [1:0] resp;
    data    = new[1];
    strb    = new[1];
    data[0] = rand_line();
    strb[0] = '1;
    axi_write(l, 1, data, strb, AXI_SIZE_64B, AXI_BURST_INCR, resp);
    check(resp == AXI_RESP_OKAY, "restore write");
    image[l] = data[0];
    uncorr_lines.delete(l);
  endtask

  task automatic test_mixed_raw_writeback();
    logic [CODE_LINE_W-1:0] clean;
    logic [CODE_LINE_W-1:0] injected;
    logic [CODE_LINE_W-1:0] after;
    int l;
    $display("ecc: single in word 0 and double in word 3");
    l = 77;
    settle(4);
    raw_read(l, clean);
    inject(l, 0, 5, -1);
    inject(l, 3, 10, 40);
    raw_read(l, injected);
    uncorr_lines[l] = 1'b1;
    send_row(l, 1);
    wait_rows_done();
    settle(20);
    raw_read(l, after);
    check(after[0+:72] == clean[0+:72], "word 0 scrubbed to its clean code");
    check(after[3*72+:72] == injected[3*72+:72], "word 3 written back raw");
    check(after == (injected ^ (CODE_LINE_W'(1) << 5)), "only word 0 changed by the scrub");
    send_row(l, 1);
    wait_rows_done();
    restore(l);
  endtask

  task automatic test_stale_scrub();
    logic [LINE_W-1:0] data[];
    logic [AXI_STRB_W-1:0] strb[];
    logic [LINE_W-1:0] rd[];
    logic [1:0] rresp_q[];
    logic [1:0] resp;
    logic [LINE_W-1:0] old;
    int l;
    int corr0;
    $display("ecc: load read with a single-bit error, then a write of the line");
    // the write trails the read by 0 to 7 cycles, so the cancel meets the scrub
    // in each place between its read and the bank
    for (int i = 0; i < 16; i++) begin
      l = 300 + 3 * i;
      settle(4);
      inject(l, i % 8, 17 + i, -1);
      data    = new[1];
      strb    = new[1];
      data[0] = rand_line();
      strb[0] = i % 2 == 0 ? '1 : rand_strb(2);
      old     = image[l];
      fork
        axi_read(l, 1, AXI_SIZE_64B, AXI_BURST_INCR, rd, rresp_q);
        begin
          settle(i / 2);
          axi_write(l, 1, data, strb, AXI_SIZE_64B, AXI_BURST_INCR, resp);
        end
      join
      check(rresp_q[0] == AXI_RESP_OKAY && rd[0] == old, "read of the corrupted line is corrected");
      model_write(l, data[0], strb[0]);
      check(resp == AXI_RESP_OKAY, "write response");
      settle(30);
      corr0 = corr_events;
      read_check(l, 1);
      settle(10);
      check(corr_events == corr0, "line clean after the write");
    end
  endtask

  // a load read of the line lands between the read and the write of a
  // read-modify-write; its scrub must not outlive the write
  task automatic test_stale_scrub_rmw();
    logic [LINE_W-1:0] data[];
    logic [AXI_STRB_W-1:0] strb[];
    logic [LINE_W-1:0] rd[];
    logic [1:0] rresp_q[];
    logic [1:0] resp;
    int l;
    $display("ecc: load read inside a read-modify-write of the same line");
    for (int i = 0; i < 16; i++) begin
      l = 340 + 2 * i;
      settle(4);
      inject(l, i % 8, 30 + i, -1);
      data    = new[1];
      strb    = new[1];
      data[0] = rand_line();
      strb[0] = rand_strb(2);
      fork
        axi_write(l, 1, data, strb, AXI_SIZE_64B, AXI_BURST_INCR, resp);
        begin
          settle(i / 2);
          axi_read(l, 1, AXI_SIZE_64B, AXI_BURST_INCR, rd, rresp_q);
        end
      join
      check(resp == AXI_RESP_OKAY && rresp_q[0] == AXI_RESP_OKAY, "responses");
      model_write(l, data[0], strb[0]);
      settle(30);
      read_check(l, 1);
    end
  endtask

  // a read burst over corrupted lines fills the scrub queue while the load port
  // keeps the bank slot busy; a write then lands on a line queued behind others
  task automatic test_stale_scrub_queue();
    logic [LINE_W-1:0] data[];
    logic [AXI_STRB_W-1:0] strb[];
    logic [LINE_W-1:0] rd[];
    logic [1:0] rresp_q[];
    logic [1:0] resp;
    int base;
    int target;
    $display("ecc: write to a line whose scrub waits in the queue");
    base = 416;
    for (int i = 0; i < 24; i++) begin
      settle(4);
      for (int k = 0; k < 16; k++) begin
        inject(base + k, (k + i) % 8, (5 * k + i) % 72, -1);
      end
      target  = base + 2 + (i % 6);
      data    = new[1];
      strb    = new[1];
      data[0] = rand_line();
      strb[0] = '1;
      fork
        axi_read(base, 16, AXI_SIZE_64B, AXI_BURST_INCR, rd, rresp_q);
        begin
          settle(4 + i);
          axi_write(target, 1, data, strb, AXI_SIZE_64B, AXI_BURST_INCR, resp);
        end
      join
      check(resp == AXI_RESP_OKAY, "write response");
      model_write(target, data[0], strb[0]);
      settle(40);
      read_check(target, 1);
      write_lines(base, 16, 0, AXI_RESP_OKAY);
    end
  endtask

  // sweep the W gap so that the beyond-tier beat meets the refused read-modify-write
  // of the first beat in some cycle
  task automatic test_decerr_over_lost_rmw();
    logic [LINE_W-1:0] data[];
    logic [AXI_STRB_W-1:0] strb[];
    logic [1:0] resp;
    int l;
    $display("load: beyond-tier beat beside a refused partial write");
    l = TIER_LINES - 1;
    data = new[2];
    strb = new[2];
    for (int gap = 0; gap < 16; gap++) begin
      restore(l);
      settle(4);
      inject(l, 0, 9, 44);
      data[0] = rand_line();
      data[1] = rand_line();
      strb[0] = AXI_STRB_W'(1);
      strb[1] = '1;
      w_gap   = gap;
      axi_write(l, 2, data, strb, AXI_SIZE_64B, AXI_BURST_INCR, resp);
      w_gap = 0;
      check(resp == AXI_RESP_DECERR, $sformatf("write resp %0d with a W gap of %0d", resp, gap));
    end
    restore(l);
    wait_idle();
  endtask

  task automatic test_partial_on_uncorr();
    logic [CODE_LINE_W-1:0] injected;
    logic [CODE_LINE_W-1:0] after;
    logic [LINE_W-1:0] data[];
    logic [AXI_STRB_W-1:0] strb[];
    logic [LINE_W-1:0] rd[];
    logic [1:0] rresp_q[];
    logic [1:0] resp;
    int l;
    $display("ecc: partial writes to a line with an uncorrectable word");
    l = 150;
    settle(4);
    inject(l, 2, 3, 60);
    raw_read(l, injected);
    data = new[1];
    strb = new[1];

    // strobes away from the bad word: accepted, bad word stays raw
    data[0] = rand_line();
    strb[0] = 64'h0000_00FF_0000_FF00;
    axi_write(l, 1, data, strb, AXI_SIZE_64B, AXI_BURST_INCR, resp);
    check(resp == AXI_RESP_OKAY, "partial write beside an uncorrectable word");
    model_write(l, data[0], strb[0]);
    raw_read(l, after);
    check(after[2*72+:72] == injected[2*72+:72], "uncorrectable word kept raw");

    // one byte of the bad word: not applied, reported
    data[0] = rand_line();
    strb[0] = 64'h0000_0000_0001_0000;
    axi_write(l, 1, data, strb, AXI_SIZE_64B, AXI_BURST_INCR, resp);
    check(resp == AXI_RESP_SLVERR, "partial write into an uncorrectable word is refused");
    raw_read(l, after);
    check(after[2*72+:72] == injected[2*72+:72], "uncorrectable word still raw");
    axi_read(l, 1, AXI_SIZE_64B, AXI_BURST_INCR, rd, rresp_q);
    check(rresp_q[0] == AXI_RESP_SLVERR, "read reports the uncorrectable word");
    for (int w = 0; w < 8; w++) begin
      if (w != 2) begin
        check(rd[0][w*64+:64] == image[l][w*64+:64], "other words intact");
      end
    end
    uncorr_lines[l] = 1'b1;
    send_row(l, 1);
    wait_rows_done();

    // the whole bad word overwritten: clean again
    data[0] = rand_line();
    strb[0] = 64'h0000_0000_00FF_0000;
    axi_write(l, 1, data, strb, AXI_SIZE_64B, AXI_BURST_INCR, resp);
    check(resp == AXI_RESP_OKAY, "full overwrite of the bad word");
    model_write(l, data[0], strb[0]);
    uncorr_lines.delete(l);
    read_check(l, 1);
    send_row(l, 1);
    wait_rows_done();
  endtask

  // A row over sixteen lines, the first eight with single-bit errors, fills
  // the scrub queue while a load read burst of other lines competes for the
  // maintenance slot, so the scrub of a later line of the row waits. A load
  // write of that line is held back and released 0 to 15 cycles after the
  // row read of a line two beats earlier (a full-line write) or after the row
  // is sent (a read-modify-write, which takes longer to reach the bank). The
  // row may return the line before or after the write. The watch then
  // tells where the line's scrub stood when the write took the bank, and the
  // bank writes of the line show that none came after it with older data.
  task automatic test_scrub_race_forced();
    logic [     LINE_W-1:0] data               [];
    logic [ AXI_STRB_W-1:0] strb               [];
    logic [     LINE_W-1:0] written;
    logic [CODE_LINE_W-1:0] after;
    logic [            1:0] resp;
    int                     base;
    int                     target;
    int                     landed;
    int                     cancel_at;
    int                     corr0;
    bit                     full;
    int                     in_flight = 0;
    int                     in_candidate = 0;
    int                     in_queue = 0;
    int                     scrubbed_first = 0;
    int                     unordered = 0;
    int                     not_held = 0;
    int                     queued_full = 0;
    int                     queued_partial = 0;
    $display("ecc: load write between a scrub's read and its write-back");
    data = new[1];
    strb = new[1];
    for (int i = 0; i < 128; i++) begin
      base   = 448 + 16 * (i / 32);
      target = base + 11 + 2 * (i / 16 % 3);
      full   = i / 16 % 2 == 0;
      settle(4);
      for (int k = 0; k < 8; k++) begin
        inject(base + k, (k + i) % 8, (7 * k + i) % 72, -1);
      end
      inject(target, i % 8, (5 * i + 3) % 72, -1);
      data[0] = rand_line();
      strb[0] = full ? '1 : rand_strb(2);
      written = merge(image[target], data[0], strb[0], '0);
      watch(target, target - 4);
      racing[target] = written;
      w_hold = 1'b1;
      fork
        axi_write(target, 1, data, strb, AXI_SIZE_64B, AXI_BURST_INCR, resp);
        read_check(256, 32);
        begin
          send_row(base, 16);
          while (full && watch_start < 0) begin
            @(negedge clk);
          end
          repeat (i % 16) @(negedge clk);
          w_hold = 1'b0;
        end
      join
      wait_rows_done();
      settle(40);
      watch_line = -1;
      racing.delete(target);
      check(resp == AXI_RESP_OKAY, "write response");
      model_write(target, data[0], strb[0]);

      // the write's bank command, and nothing older after it
      landed = -1;
      foreach (watch_write_cycle[k]) begin
        if (landed < 0 && watch_write_data[k] == written) begin
          landed = watch_write_cycle[k];
        end else if (landed >= 0) begin
          check(watch_write_data[k] == written, $sformatf(
                "bank write of line %0d after the load write carries other data", target));
        end
      end
      check(landed >= 0, "load write reached the bank");

      // where the scrub stood in the cycle the write held the maintenance slot
      cancel_at = landed - 1;
      if (watch_row_read < 0 || watch_row_read > cancel_at) begin
        unordered++;
      end else if (watch_granted >= 0 && watch_granted < cancel_at) begin
        scrubbed_first++;
      end else if (watch_queued >= 0 && watch_queued < cancel_at) begin
        in_queue++;
        queued_full += full;
        queued_partial += !full;
        check(watch_granted < 0 && watch_dropped >= cancel_at,
              "scrub queued before the write is dropped and never granted");
      end else if (watch_held >= 0 && watch_held < cancel_at) begin
        in_candidate++;
        check(watch_granted < 0, "scrub held as a candidate is never granted");
      end else if (watch_corr >= 0 && watch_corr < cancel_at) begin
        // the source's candidate register was full, so there was no scrub
        not_held++;
      end else begin
        in_flight++;
        check(watch_granted < 0, "scrub read before the write is never granted");
      end

      raw_read(target, after);
      for (int w = 0; w < 8; w++) begin
        check(after[w*72+:64] == written[w*64+:64], $sformatf(
              "stored word %0d of line %0d", w, target));
      end
      corr0 = corr_events;
      read_check(target, 1);
      settle(10);
      check(corr_events == corr0, "written line stored with a clean code");
      write_lines(base, 16, 0, AXI_RESP_OKAY);
    end
    $display(
        "  write landed with the scrub in flight %0d, held %0d, queued %0d (%0d by full-line writes)",
        in_flight, in_candidate, in_queue, queued_full);
    $display("  scrub written first %0d, not held %0d, read after the write %0d", scrubbed_first,
             not_held, unordered);
    check(in_flight >= 8 && in_candidate >= 2 && queued_full >= 8 && queued_partial >= 8,
          "the write landed in every place between a scrub's read and its write-back");
  endtask

  // a correctable and an uncorrectable word in one line, read through the load
  // port in the middle of a three-beat burst
  task automatic test_mixed_load_read();
    logic [CODE_LINE_W-1:0] clean;
    logic [CODE_LINE_W-1:0] injected;
    logic [CODE_LINE_W-1:0] after;
    logic [     LINE_W-1:0] stored;
    logic [     LINE_W-1:0] rd       [];
    logic [            1:0] rresp_q  [];
    int                     l;
    int                     good;
    int                     bad;
    int                     a;
    int                     b;
    int                     corr0;
    int                     uncorr0;
    $display("ecc: load read of a line with a correctable and an uncorrectable word");
    for (int i = 0; i < 8; i++) begin
      l    = 201 + 2 * i;
      good = $urandom_range(0, 7);
      bad  = (good + $urandom_range(1, 7)) % 8;
      a    = $urandom_range(0, 71);
      b    = (a + $urandom_range(1, 71)) % 72;
      settle(4);
      raw_read(l, clean);
      inject(l, good, $urandom_range(0, 71), -1);
      inject(l, bad, a, b);
      raw_read(l, injected);
      stored = image[l];
      stored[bad*64+:64] = injected[bad*72+:64];
      corr0 = corr_events;
      uncorr0 = uncorr_events;
      watch(l);
      axi_read(l - 1, 3, AXI_SIZE_64B, AXI_BURST_INCR, rd, rresp_q);
      settle(20);
      watch_line = -1;
      check(rresp_q[0] == AXI_RESP_OKAY && rd[0] == image[l-1], "clean beat before the mixed line");
      check(rresp_q[1] == AXI_RESP_SLVERR, "mixed line read gets SLVERR");
      check(rd[1] == stored, "correctable word corrected, uncorrectable word as stored");
      check(rresp_q[2] == AXI_RESP_OKAY && rd[2] == image[l+1], "clean beat after the mixed line");
      check(corr_events == corr0 + 1 && uncorr_events == uncorr0 + 1,
            "mixed line counted once as corrected and once as uncorrectable");
      check(last_corr_addr == l, "ECC address of the mixed line");
      check(watch_granted >= 0, "mixed line scrubbed");
      raw_read(l, after);
      for (int w = 0; w < 8; w++) begin
        check(after[w*72+:72] == (w == bad ? injected[w*72+:72] : clean[w*72+:72]), $sformatf(
              "word %0d after the scrub (correctable %0d, uncorrectable %0d)", w, good, bad));
      end

      // nothing left to correct, still uncorrectable, and a row read is poisoned
      corr0   = corr_events;
      uncorr0 = uncorr_events;
      axi_read(l, 1, AXI_SIZE_64B, AXI_BURST_INCR, rd, rresp_q);
      check(rresp_q[0] == AXI_RESP_SLVERR && rd[0] == stored, "second read of the mixed line");
      uncorr_lines[l] = 1'b1;
      send_row(l, 1);
      wait_rows_done();
      settle(10);
      check(corr_events == corr0 && uncorr_events == uncorr0 + 2,
            "second reads counted as uncorrectable only");
      restore(l);
    end
  endtask

  // zero-strobe and partial-strobe beats over lines with a correctable word,
  // an uncorrectable word, or both
  task automatic test_write_over_damaged();
    logic [CODE_LINE_W-1:0] clean;
    logic [CODE_LINE_W-1:0] injected;
    logic [CODE_LINE_W-1:0] after;
    logic [     LINE_W-1:0] data       [];
    logic [ AXI_STRB_W-1:0] strb       [];
    logic [     LINE_W-1:0] rd         [];
    logic [            1:0] rresp_q    [];
    logic [     LINE_W-1:0] expected;
    logic [            1:0] resp;
    logic [            1:0] want;
    logic [ AXI_STRB_W-1:0] word_strb;
    int                     l;
    int                     good;
    int                     bad;
    int                     corr0;
    int                     uncorr0;
    int                     zero_first;
    $display("ecc: zero-strobe and partial-strobe beats over damaged lines");
    data = new[1];
    strb = new[1];

    // zero strobes: the line is neither read nor written
    for (int i = 0; i < 4; i++) begin
      l = 230 + i;
      settle(4);
      raw_read(l, clean);
      if (i % 2 == 0) begin
        inject(l, i, 11 * i + 2, -1);
      end else begin
        inject(l, i, 11 * i + 2, 60 - i);
      end
      raw_read(l, injected);
      data[0] = rand_line();
      strb[0] = '0;
      corr0   = corr_events;
      uncorr0 = uncorr_events;
      watch(l);
      axi_write(l, 1, data, strb, AXI_SIZE_64B, AXI_BURST_INCR, resp);
      settle(10);
      watch_line = -1;
      check(resp == AXI_RESP_OKAY, "zero-strobe beat over a damaged line gets OKAY");
      check(watch_read < 0 && watch_write_cycle.size() == 0, "zero-strobe beat reaches no bank");
      check(corr_events == corr0 && uncorr_events == uncorr0, "zero-strobe beat counts nothing");
      raw_read(l, after);
      check(after == injected, "zero-strobe beat leaves the damaged line as stored");
      if (i % 2 == 0) begin
        read_check(l, 1);
        settle(20);
        check(corr_events == corr0 + 1, "error still there after the zero-strobe beat");
        raw_read(l, after);
        check(after == clean, "line scrubbed by the read that followed");
      end else begin
        axi_read(l, 1, AXI_SIZE_64B, AXI_BURST_INCR, rd, rresp_q);
        check(rresp_q[0] == AXI_RESP_SLVERR,
              "uncorrectable word still there after the zero-strobe beat");
        restore(l);
      end
    end

    // a zero-strobe beat between a read and its scrub cancels nothing
    zero_first = 0;
    for (int i = 0; i < 8; i++) begin
      l = 236 + i;
      settle(4);
      raw_read(l, clean);
      inject(l, i, 3 * i + 20, -1);
      data[0] = rand_line();
      strb[0] = '0;
      watch(l);
      fork
        read_check(l, 1);
        begin
          settle(i / 2);
          axi_write(l, 1, data, strb, AXI_SIZE_64B, AXI_BURST_INCR, resp);
        end
      join
      settle(30);
      watch_line = -1;
      check(resp == AXI_RESP_OKAY, "zero-strobe beat response");
      check(watch_beat >= 0 && watch_granted >= 0 && watch_dropped < 0,
            "scrub kept beside a zero-strobe beat");
      raw_read(l, after);
      check(after == clean, "line scrubbed beside a zero-strobe beat");
      zero_first += watch_read < watch_beat && watch_beat < watch_granted;
    end
    $display("  zero-strobe beat between the read and its scrub in %0d of 8", zero_first);
    check(zero_first >= 2, "zero-strobe beat taken between a read and its scrub");

    // partial strobes over a correctable word, touching it or not
    for (int i = 0; i < 8; i++) begin
      l    = 244 + i;
      good = i;
      settle(4);
      inject(l, good, 9 * i + 1, -1);
      data[0] = rand_line();
      strb[0] = rand_strb(2);
      word_strb = '0;
      word_strb[good*8+:8] = 8'hFF;
      strb[0] = i % 2 == 0 ? strb[0] | (word_strb & 64'h0F0F_0F0F_0F0F_0F0F) : strb[0] & ~word_strb;
      corr0 = corr_events;
      uncorr0 = uncorr_events;
      watch(l);
      axi_write(l, 1, data, strb, AXI_SIZE_64B, AXI_BURST_INCR, resp);
      settle(10);
      watch_line = -1;
      check(resp == AXI_RESP_OKAY, "partial write over a correctable word gets OKAY");
      check(corr_events == corr0 + 1 && uncorr_events == uncorr0 && last_corr_addr == l,
            "read of the read-modify-write counted as corrected");
      check(watch_queued < 0 && watch_write_cycle.size() == 1, "read-modify-write queues no scrub");
      model_write(l, data[0], strb[0]);
      raw_read(l, after);
      for (int w = 0; w < 8; w++) begin
        check(after[w*72+:64] == image[l][w*64+:64], $sformatf(
              "merged word %0d over a corrected line", w));
      end
      corr0 = corr_events;
      read_check(l, 1);
      settle(10);
      check(corr_events == corr0, "merged line stored with clean codes");
    end

    // partial strobes over an uncorrectable word: into it, beside it, over all of it
    for (int i = 0; i < 9; i++) begin
      l   = 252 + i;
      bad = (3 * i + 1) % 8;
      settle(4);
      inject(l, bad, i + 4, 40 + i);
      raw_read(l, injected);
      data[0] = rand_line();
      strb[0] = rand_strb(2);
      word_strb = '0;
      word_strb[bad*8+:8] = 8'hFF;
      unique case (i % 3)
        0: strb[0] = (strb[0] & ~word_strb) | (word_strb & 64'h5555_5555_5555_5555);
        1: strb[0] = strb[0] & ~word_strb;
        default: strb[0] = strb[0] | word_strb;
      endcase
      if (strb[0] == '1) begin
        strb[0][(bad+1)%8*8] = 1'b0;
      end
      want    = i % 3 == 0 ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      corr0   = corr_events;
      uncorr0 = uncorr_events;
      axi_write(l, 1, data, strb, AXI_SIZE_64B, AXI_BURST_INCR, resp);
      settle(10);
      check(resp == want, $sformatf(
            "partial write over an uncorrectable word: resp %0d expected %0d", resp, want));
      check(corr_events == corr0 && uncorr_events == uncorr0 + 1,
            "read of the read-modify-write counted as uncorrectable");
      expected = merge(image[l], data[0], strb[0], i % 3 == 2 ? 8'h00 : 8'h01 << bad);
      raw_read(l, after);
      for (int w = 0; w < 8; w++) begin
        if (w == bad && i % 3 != 2) begin
          check(after[w*72+:72] == injected[w*72+:72], "uncorrectable word kept as stored");
        end else begin
          check(after[w*72+:64] == expected[w*64+:64], $sformatf(
                "word %0d beside an uncorrectable word", w));
        end
      end
      image[l] = expected;
      if (i % 3 == 2) begin
        corr0   = corr_events;
        uncorr0 = uncorr_events;
        read_check(l, 1);
        settle(10);
        check(corr_events == corr0 && uncorr_events == uncorr0, "covered word repaired");
      end else begin
        restore(l);
      end
    end

    // a line with both: the correctable word merged, the uncorrectable one kept
    for (int i = 0; i < 4; i++) begin
      l    = 262 + i;
      good = i;
      bad  = 7 - i;
      settle(4);
      inject(l, good, 13 * i + 5, -1);
      inject(l, bad, 2 * i, 70 - i);
      raw_read(l, injected);
      data[0] = rand_line();
      word_strb = '0;
      word_strb[bad*8+:8] = 8'hFF;
      strb[0] = rand_strb(2) & ~word_strb;
      strb[0][good*8+2] = 1'b1;
      corr0 = corr_events;
      uncorr0 = uncorr_events;
      axi_write(l, 1, data, strb, AXI_SIZE_64B, AXI_BURST_INCR, resp);
      settle(10);
      check(resp == AXI_RESP_OKAY, "partial write beside the uncorrectable word of a mixed line");
      check(corr_events == corr0 + 1 && uncorr_events == uncorr0 + 1 && last_corr_addr == l,
            "mixed line counted in both by the read-modify-write");
      expected = merge(image[l], data[0], strb[0], '0);
      raw_read(l, after);
      for (int w = 0; w < 8; w++) begin
        if (w == bad) begin
          check(after[w*72+:72] == injected[w*72+:72], "uncorrectable word of the mixed line kept");
        end else begin
          check(after[w*72+:64] == expected[w*64+:64], $sformatf("word %0d of the mixed line", w));
        end
      end
      image[l] = expected;
      restore(l);
    end
  endtask

  task automatic test_errors();
    logic [LINE_W-1:0] data[];
    logic [AXI_STRB_W-1:0] strb[];
    logic [LINE_W-1:0] rd[];
    logic [1:0] rresp_q[];
    logic [1:0] resp;
    logic [LINE_W-1:0] keep;
    $display("load: error responses");
    data    = new[2];
    strb    = new[2];
    data[0] = rand_line();
    data[1] = rand_line();
    strb[0] = '1;
    strb[1] = '1;
    keep    = image[10];
    axi_write(10, 2, data, strb, 3'd5, AXI_BURST_INCR, resp);
    check(resp == AXI_RESP_SLVERR, "write with size 5 gets SLVERR");
    axi_write(10, 2, data, strb, AXI_SIZE_64B, 2'b10, resp);
    check(resp == AXI_RESP_SLVERR, "wrap write gets SLVERR");
    axi_write(10, 2, data, strb, AXI_SIZE_64B, 2'b00, resp);
    check(resp == AXI_RESP_SLVERR, "fixed write gets SLVERR");
    check(image[10] == keep, "image unchanged");
    read_check(10, 2);
    axi_read(10, 3, 3'd4, AXI_BURST_INCR, rd, rresp_q);
    for (int i = 0; i < 3; i++) begin
      check(rresp_q[i] == AXI_RESP_SLVERR && rd[i] == '0, "read with size 4 gets SLVERR");
    end
    axi_read(10, 2, AXI_SIZE_64B, 2'b00, rd, rresp_q);
    check(rresp_q[0] == AXI_RESP_SLVERR && rresp_q[1] == AXI_RESP_SLVERR, "fixed read gets SLVERR");

    // beyond the tier
    write_lines(TIER_LINES + 5, 2, 0, AXI_RESP_DECERR);
    read_check(TIER_LINES + 5, 2);
    write_lines(TIER_LINES - 2, 4, 0, AXI_RESP_DECERR);
    read_check(TIER_LINES - 2, 4);
  endtask

  task automatic test_mixed_traffic();
    $display("mixed: rows with loads to other lines and backpressure");
    rb_ready_pct = 60;
    rready_pct   = 70;
    for (int i = 0; i < 300; i++) begin
      int lines;
      lines = $urandom_range(1, 16);
      send_row($urandom_range(0, 255 - lines), lines);
    end
    // single-bit errors in the rows' lines raise scrubs while the load port is busy
    fork
      wait_rows_done();
      begin
        for (int i = 0; i < 12; i++) begin
          write_lines($urandom_range(256, LOADED - 16), $urandom_range(1, 16), $urandom_range(0, 2),
                      AXI_RESP_OKAY);
          read_check($urandom_range(256, LOADED - 16), $urandom_range(1, 16));
        end
      end
      begin
        // each line at most once, so no word collects a second error before its scrub
        bit hit[int];
        for (int i = 0; i < 40; i++) begin
          int l;
          settle($urandom_range(5, 30));
          do begin
            l = $urandom_range(0, 255);
          end while (hit.exists(
              l
          ));
          hit[l] = 1'b1;
          inject(l, $urandom_range(0, 7), $urandom_range(0, 71), -1);
        end
      end
    join
    check(corr_events > 0, "corrected errors seen under traffic");
    rb_ready_pct = 100;
    rready_pct   = 100;
    read_check(256, 256);
  endtask

  task automatic test_reset_mid_traffic();
    logic [LINE_W-1:0] rd[];
    logic [1:0] rresp_q[];
    $display("reset: mid-traffic, then access in the first cycle");
    rb_ready_pct = 50;
    for (int i = 0; i < 40; i++) begin
      send_row($urandom_range(0, LOADED - 16), $urandom_range(1, 16));
    end
    settle(25);
    fork
      begin
        fork
          axi_read(20, 16, AXI_SIZE_64B, AXI_BURST_INCR, rd, rresp_q);
          write_lines(400, 16, 2, AXI_RESP_OKAY);
        join_none
        settle(12);
        disable fork;
      end
    join
    do_reset(3);
    rb_ready_pct = 100;

    // first cycle after reset: a row, a read and a write offered at once
    send_row(33, 5);
    fork
      read_check(40, 4);
      write_lines(400, 16, 0, AXI_RESP_OKAY);
      wait_rows_done();
    join
    read_check(400, 16);
    wait_idle();
  endtask

  // optimizer writes
  function automatic logic [CODE_LINE_W-1:0] encode(input logic [LINE_W-1:0] data);
    logic [CODE_LINE_W-1:0] code;
    for (int w = 0; w < 8; w++) begin
      logic [7:0] check_bits;
      for (int r = 0; r < 8; r++) begin
        logic [63:0] row;
        for (int c = 0; c < 64; c++) begin
          row[c] = SECDED_COLUMNS[c][r];
        end
        check_bits[r] = ^(data[w*64+:64] & row);
      end
      code[w*72+:72] = {check_bits, data[w*64+:64]};
    end
    return code;
  endfunction

  task automatic raw_check(input int line, input logic [LINE_W-1:0] want, input string what);
    logic [CODE_LINE_W-1:0] code;
    raw_read(line, code);
    check(code == encode(want), $sformatf("%s: line %0d stored with fresh check bits", what, line));
  endtask

  task automatic test_tw_full();
    int corr0;
    int uncorr0;
    $display("optimizer: whole-line writes");
    corr0   = corr_events;
    uncorr0 = uncorr_events;
    for (int l = 512; l < 1536; l++) begin
      send_tw(l, rand_line(), '1);
    end
    tw_first_accept = -1;
    wait_tw_done();
    $display("  1024 sequential lines done in %0d cycles", tw_last_done - tw_first_accept + 1);
    check(tw_last_done - tw_first_accept < 1024 + 8, "one whole-line optimizer write per cycle");
    for (int i = 0; i < 200; i++) begin
      send_tw($urandom_range(640, 767), rand_line(), '1);
    end
    tw_valid_pct = 60;
    for (int i = 0; i < 100; i++) begin
      send_tw($urandom_range(512, 767), rand_line(), '1);
    end
    wait_tw_done();
    tw_valid_pct = 100;
    read_check(512, 256);
    for (int l = 512; l < 768; l += 37) begin
      raw_check(l, image[l], "whole-line write");
    end
    check(corr_events == corr0 && uncorr_events == uncorr0, "no ecc events on optimizer lines");
  endtask

  task automatic test_tw_partial();
    int corr0;
    $display("optimizer: partial strobes, read-modify-write");
    corr0 = corr_events;
    for (int i = 0; i < 300; i++) begin
      int kind;
      kind = $urandom_range(0, 9);
      send_tw($urandom_range(512, 767), rand_line(), rand_strb(kind < 2 ? 0 : kind < 5 ? 1 : 2));
    end
    // one line written again and again, and the same line from lines around it
    for (int i = 0; i < 40; i++) begin
      send_tw(700 + i % 3, rand_line(), rand_strb(i % 3 == 0 ? 0 : 2));
    end
    wait_tw_done();
    read_check(512, 256);
    for (int l = 698; l < 704; l++) begin
      raw_check(l, image[l], "merged write");
    end
    check(corr_events == corr0, "no ecc events on merged lines");

    // back-to-back partial lines, one a cycle into the read-modify-write queue
    for (int l = 0; l < 64; l++) begin
      send_tw(768 + l, rand_line(), rand_strb(2));
    end
    tw_first_accept = -1;
    wait_tw_done();
    $display("  64 partial lines done in %0d cycles", tw_last_done - tw_first_accept + 1);
    check(tw_last_done - tw_first_accept < 2 * 64 + 16, "partial lines at one slot per access");
    read_check(768, 64);
  endtask

  // the read of the read-modify-write follows the ECC rules of a load-port write
  task automatic test_tw_damaged();
    logic [CODE_LINE_W-1:0] injected;
    logic [CODE_LINE_W-1:0] after;
    logic [     LINE_W-1:0] data;
    logic [ AXI_STRB_W-1:0] strb;
    logic [ AXI_STRB_W-1:0] word_strb;
    logic [     LINE_W-1:0] expected;
    int                     l;
    int                     good;
    int                     bad;
    int                     corr0;
    int                     uncorr0;
    $display("optimizer: partial strobes over damaged lines");

    // a correctable word, touched or not
    for (int i = 0; i < 8; i++) begin
      l    = 840 + i;
      good = i;
      settle(4);
      inject(l, good, 7 * i + 3, -1);
      data = rand_line();
      strb = rand_strb(2);
      word_strb = '0;
      word_strb[good*8+:8] = 8'hFF;
      strb = i % 2 == 0 ? strb | (word_strb & 64'hF0F0_F0F0_F0F0_F0F0) : strb & ~word_strb;
      corr0 = corr_events;
      uncorr0 = uncorr_events;
      watch(l);
      send_tw(l, data, strb);
      wait_tw_done();
      settle(10);
      watch_line = -1;
      check(corr_events == corr0 + 1 && uncorr_events == uncorr0 && last_corr_addr == l,
            "read of the optimizer's read-modify-write counted as corrected");
      check(watch_queued < 0 && watch_write_cycle.size() == 1,
            "optimizer read-modify-write queues no scrub and writes once");
      raw_check(l, image[l], "merged over a corrected word");
    end

    // an uncorrectable word: beside it, partly into it, all of it
    for (int i = 0; i < 9; i++) begin
      l   = 850 + i;
      bad = (5 * i + 2) % 8;
      settle(4);
      inject(l, bad, i + 9, 50 + i);
      raw_read(l, injected);
      data = rand_line();
      strb = rand_strb(2);
      word_strb = '0;
      word_strb[bad*8+:8] = 8'hFF;
      unique case (i % 3)
        0: strb = (strb & ~word_strb) | (word_strb & 64'hAAAA_AAAA_AAAA_AAAA);
        1: strb = strb & ~word_strb;
        default: strb = strb | word_strb;
      endcase
      if (strb == '1) begin
        strb[(bad+1)%8*8] = 1'b0;
      end
      expected = merge(image[l], data, strb, i % 3 == 2 ? 8'h00 : 8'h01 << bad);
      corr0 = corr_events;
      uncorr0 = uncorr_events;
      send_tw(l, data, strb);
      wait_tw_done();
      settle(10);
      check(corr_events == corr0 && uncorr_events == uncorr0 + 1,
            "read of the optimizer's read-modify-write counted as uncorrectable");
      raw_read(l, after);
      for (int w = 0; w < 8; w++) begin
        if (w == bad && i % 3 != 2) begin
          check(after[w*72+:72] == injected[w*72+:72], "uncorrectable word kept as stored");
        end else begin
          check(after[w*72+:72] == encode(expected)[w*72+:72], $sformatf(
                "word %0d beside an uncorrectable word, optimizer write", w));
        end
      end
      image[l] = expected;
      if (i % 3 != 2) begin
        send_tw(l, rand_line(), '1);
        wait_tw_done();
        raw_check(l, image[l], "whole-line write over an uncorrectable word");
      end
      read_check(l, 1);
    end
  endtask

  // A correctable error is injected and the line read, by a row or through the
  // load port, then the optimizer writes the line 0 to 15 cycles later and the
  // line is read again. The bank writes of the line show that none after the
  // optimizer's write carries other data.
  task automatic test_tw_scrub();
    logic [LINE_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic [LINE_W-1:0] written;
    logic [LINE_W-1:0] rd[];
    logic [1:0] rresp_q[];
    int l;
    int landed;
    int corr0;
    int corr_read;
    int cancelled = 0;
    $display("optimizer: write of a line whose scrub is pending");
    for (int i = 0; i < 64; i++) begin
      l = 880 + 2 * i;
      settle(4);
      inject(l, i % 8, (11 * i + 5) % 72, -1);
      data    = rand_line();
      strb    = i % 4 < 2 ? '1 : rand_strb(2);
      written = merge(image[l], data, strb, '0);
      corr_read = corr_events;
      watch(l);
      if (i % 2 == 0) begin
        racing[l] = written;
        send_row(l, 1, ROW_TARGET);
        while (row_q.size() != 0 || row_valid) begin
          @(negedge clk);
        end
        settle(i / 4 % 16);
        send_tw(l, data, strb);
        wait_rows_done();
      end else begin
        fork
          axi_read(l, 1, AXI_SIZE_64B, AXI_BURST_INCR, rd, rresp_q);
          begin
            settle(i / 4 % 16);
            send_tw(l, data, strb);
          end
        join
        check(rresp_q[0] == AXI_RESP_OKAY, "load read of the corrupted line");
      end
      wait_tw_done();
      read_check(l, 1);
      settle(30);
      watch_line = -1;
      racing.delete(l);
      landed = -1;
      foreach (watch_write_cycle[k]) begin
        if (landed < 0 && watch_write_data[k] == written) begin
          landed = watch_write_cycle[k];
        end else if (landed >= 0) begin
          check(watch_write_data[k] == written, $sformatf(
                "bank write of line %0d after the optimizer write carries other data", l));
        end
      end
      check(landed >= 0, "optimizer write reached the bank");
      cancelled += corr_events > corr_read && watch_granted < 0;
      raw_check(l, written, "written over a pending scrub");
      corr0 = corr_events;
      read_check(l, 1);
      settle(10);
      check(corr_events == corr0, "line clean after the optimizer write");
    end
    $display("  scrub cancelled by the optimizer write in %0d of 64", cancelled);
    check(cancelled >= 16, "optimizer writes met pending scrubs");
  endtask

  // rows of every kind over lines the optimizer does not write, optimizer
  // writes and load traffic to their own lines, and scrubs, all at once
  task automatic test_tw_under_load();
    $display("optimizer: writes among row reads, load traffic and scrubs");
    rb_ready_pct = 70;
    rready_pct   = 80;
    tw_valid_pct = 80;
    for (int i = 0; i < 400; i++) begin
      int lines;
      lines = $urandom_range(1, 16);
      send_row($urandom_range(0, 255 - lines), lines, row_kind_e'($urandom_range(0, 3)));
    end
    for (int i = 0; i < 600; i++) begin
      int kind;
      kind = $urandom_range(0, 3);
      send_tw($urandom_range(512, 1023), rand_line(), rand_strb(kind == 3 ? 2 : kind));
    end
    fork
      wait_rows_done();
      wait_tw_done();
      begin
        for (int i = 0; i < 10; i++) begin
          write_lines($urandom_range(256, LOADED - 16), $urandom_range(1, 16), $urandom_range(0, 2),
                      AXI_RESP_OKAY);
          read_check($urandom_range(256, LOADED - 16), $urandom_range(1, 16));
        end
      end
      begin
        bit hit[int];
        for (int i = 0; i < 30; i++) begin
          int l;
          settle($urandom_range(5, 30));
          do begin
            l = $urandom_range(0, 255);
          end while (hit.exists(
              l
          ));
          hit[l] = 1'b1;
          inject(l, $urandom_range(0, 7), $urandom_range(0, 71), -1);
        end
      end
    join
    rb_ready_pct = 100;
    rready_pct   = 100;
    tw_valid_pct = 100;
    read_check(0, 256);
    read_check(256, 256);
    read_check(512, 256);
    read_check(768, 256);
  endtask

  // optimizer writes keep their rate while rows read every bank
  task automatic test_tw_rate();
    int row_cycles;
    int start;
    $display("optimizer: whole-line writes beside a full-rate row stream");
    for (int i = 0; i < 128; i++) begin
      send_row((i * 4) % 256, 4, i % 2 == 0 ? ROW_TARGET : ROW_FWD);
    end
    for (int l = 0; l < 256; l++) begin
      send_tw(1024 + l, rand_line(), '1);
    end
    tw_first_accept = -1;
    start = cycle;
    fork
      wait_rows_done();
      wait_tw_done();
    join
    row_cycles = cycle - start;
    $display("  256 optimizer lines in %0d cycles, 256 row beats in %0d cycles",
             tw_last_done - tw_first_accept + 1, row_cycles);
    check(tw_last_done - tw_first_accept < 256 + 8, "optimizer writes never wait on row reads");
    check(row_cycles < 2 * 256, "rows keep moving beside optimizer writes");
    read_check(1024, 256);
  endtask

  // load writes and optimizer writes to the same lines: either order, never a mix
  task automatic test_tw_load_same_line();
    logic [LINE_W-1:0] data[];
    logic [AXI_STRB_W-1:0] strb[];
    logic [LINE_W-1:0] tw_data;
    logic [AXI_STRB_W-1:0] tw_strb;
    logic [LINE_W-1:0] old;
    logic [LINE_W-1:0] load_first;
    logic [LINE_W-1:0] tw_first;
    logic [LINE_W-1:0] rd[];
    logic [1:0] rresp_q[];
    logic [1:0] resp;
    int l;
    int orders[2];
    $display("optimizer: load writes and optimizer writes of the same line");
    data = new[1];
    strb = new[1];
    orders[0] = 0;
    orders[1] = 0;
    for (int i = 0; i < 96; i++) begin
      l       = 1300 + i % 24;
      old     = image[l];
      data[0] = rand_line();
      strb[0] = rand_strb(i % 3 == 0 ? 0 : 2);
      tw_data = rand_line();
      tw_strb = rand_strb(i % 4 == 0 ? 0 : 2);
      load_first = merge(merge(old, data[0], strb[0], '0), tw_data, tw_strb, '0);
      tw_first = merge(merge(old, tw_data, tw_strb, '0), data[0], strb[0], '0);
      fork
        axi_write(l, 1, data, strb, AXI_SIZE_64B, AXI_BURST_INCR, resp);
        begin
          settle(i / 8 % 12);
          send_tw(l, tw_data, tw_strb);
          wait_tw_done();
        end
      join
      check(resp == AXI_RESP_OKAY, "load write response");
      axi_read(l, 1, AXI_SIZE_64B, AXI_BURST_INCR, rd, rresp_q);
      check(rresp_q[0] == AXI_RESP_OKAY && (rd[0] == load_first || rd[0] == tw_first),
            $sformatf("line %0d holds one of the two orders", l));
      orders[0] += rd[0] == load_first && rd[0] != tw_first;
      orders[1] += rd[0] == tw_first && rd[0] != load_first;
      image[l] = rd[0];
      raw_check(l, rd[0], "line written by both ports");
    end
    $display("  load write first %0d, optimizer write first %0d", orders[0], orders[1]);
    check(orders[0] >= 8 && orders[1] >= 8, "both orders seen");
  endtask

  task automatic test_tw_reset();
    $display("optimizer: reset with writes in flight, then a write in the first cycle");
    rb_ready_pct = 50;
    for (int i = 0; i < 40; i++) begin
      send_row($urandom_range(0, LOADED - 16), $urandom_range(1, 16), ROW_TARGET);
    end
    for (int i = 0; i < 100; i++) begin
      send_tw(1400 + i, rand_line(), rand_strb(i % 3));
    end
    settle(30);
    do_reset(2);
    rb_ready_pct = 100;
    tw_accepted  = 0;
    tw_dones     = 0;

    // the first cycle after reset: an optimizer write and a row offered at once
    for (int i = 0; i < 100; i++) begin
      send_tw(1400 + i, rand_line(), '1);
    end
    send_row(40, 3, ROW_TARGET);
    for (int i = 0; i < 20; i++) begin
      send_tw(1400 + 5 * i, rand_line(), rand_strb(2));
    end
    fork
      wait_tw_done();
      wait_rows_done();
    join
    check(tw_accepted == 120, "every optimizer write after reset accepted");
    read_check(1400, 100);
    wait_idle();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    rst_n   = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    awid    = '0;
    awaddr  = '0;
    awlen   = '0;
    awsize  = '0;
    awburst = '0;
    wdata   = '0;
    wstrb   = '0;
    wlast   = 1'b0;
    arid    = '0;
    araddr  = '0;
    arlen   = '0;
    arsize  = '0;
    arburst = '0;
    bd_poke = 1'b0;
    bd_bank = 0;
    bd_word = 0;
    do_reset(4);

    test_load_full();
    test_load_partial();
    test_rows(400, 100);
    test_rows(400, 35);
    test_row_throughput();
    test_single_bit();
    test_double_bit();
    test_mixed_raw_writeback();
    test_stale_scrub();
    test_stale_scrub_rmw();
    test_stale_scrub_queue();
    test_partial_on_uncorr();
    test_decerr_over_lost_rmw();
    test_scrub_race_forced();
    test_mixed_load_read();
    test_write_over_damaged();
    test_errors();
    test_mixed_traffic();
    wait_idle();
    test_reset_mid_traffic();
    test_rows(100, 80);
    wait_idle();

    test_tw_full();
    test_tw_partial();
    test_tw_damaged();
    test_tw_scrub();
    test_tw_under_load();
    test_tw_rate();
    test_tw_load_same_line();
    test_tw_reset();
    test_rows(100, 80);
    wait_idle();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "on-chip tier testbench failed");
    end
    $finish;
  end

  initial begin
    #(TIMEOUT * 10);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
