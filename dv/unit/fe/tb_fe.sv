module tb_fe;
  import msm_pkg::*;

  parameter int TIER_LINES = 4096;

  localparam int WATCHDOG = 400000;
  localparam int MAXREFS = 16777215;
  localparam longint ADDR_MASK = 64'hFFFF_FFFF_FFFF;

  // expected items carry the job they belong to
  typedef struct {
    int   job;
    row_t row;
  } exp_row_t;

  typedef struct {
    int     job;
    close_t rec;
  } exp_close_t;

  typedef struct {
    int   job;
    upd_t rec;
  } exp_upd_t;

  typedef struct {
    longint addr;
    int     beats;
    int     sent;
    longint ready_at;
  } burst_t;

  // job bookkeeping
  typedef struct {
    job_desc_t desc;
    bit        bwd;
    bit        aborted;
    err_t      err;
    int        closes;
    int        fwd_rows;
    bit        end_seen;
    int        closes_seen;
    bit        jout_seen;
    bit        done;
  } job_t;

  logic                       clk;
  logic                       rst_n;
  logic                       job_valid;
  logic                       job_ready;
  job_desc_t                  job;
  logic      [ HOST_ID_W-1:0] arid;
  logic      [    ADDR_W-1:0] araddr;
  logic      [           7:0] arlen;
  logic      [           2:0] arsize;
  logic      [           1:0] arburst;
  logic                       arvalid;
  logic                       arready;
  logic      [ HOST_ID_W-1:0] rid;
  logic      [AXI_DATA_W-1:0] rdata;
  logic      [           1:0] rresp;
  logic                       rlast;
  logic                       rvalid;
  logic                       rready;
  logic                       pl_req_valid;
  logic                       pl_req_ready;
  logic                       pl_req_copy;
  logic      [   TABLE_W-1:0] pl_req_table;
  logic                       pl_rsp_valid;
  map_meta_t                  pl_rsp_meta;
  map_word_t                  pl_rsp_word;
  logic                       off_valid;
  logic                       off_ready;
  row_t                       off_row;
  logic                       on_valid;
  logic                       on_ready;
  row_t                       on_row;
  logic                       close_valid;
  logic                       close_ready;
  close_t                     close_rec;
  logic                       jout_valid;
  logic                       jout_ready;
  job_out_t                   jout;
  logic                       slot_free;
  logic                       upd_valid;
  logic                       upd_ready;
  upd_t                       upd;
  logic                       job_done;
  logic                       log_valid;
  errlog_t                    log_entry;
  logic                       skip;
  logic                       idle;

  msm_frontend #(
      .TIER_LINES(TIER_LINES)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         ('0),
      .i_job_valid   (job_valid),
      .o_job_ready   (job_ready),
      .i_job         (job),
      .m_axi_arid    (arid),
      .m_axi_araddr  (araddr),
      .m_axi_arlen   (arlen),
      .m_axi_arsize  (arsize),
      .m_axi_arburst (arburst),
      .m_axi_arvalid (arvalid),
      .m_axi_arready (arready),
      .m_axi_rid     (rid),
      .m_axi_rdata   (rdata),
      .m_axi_rresp   (rresp),
      .m_axi_rlast   (rlast),
      .m_axi_rvalid  (rvalid),
      .m_axi_rready  (rready),
      .o_pl_req_valid(pl_req_valid),
      .i_pl_req_ready(pl_req_ready),
      .o_pl_req_copy (pl_req_copy),
      .o_pl_req_table(pl_req_table),
      .i_pl_rsp_valid(pl_rsp_valid),
      .i_pl_rsp_meta (pl_rsp_meta),
      .i_pl_rsp_word (pl_rsp_word),
      .o_off_valid   (off_valid),
      .i_off_ready   (off_ready),
      .o_off_row     (off_row),
      .o_on_valid    (on_valid),
      .i_on_ready    (on_ready),
      .o_on_row      (on_row),
      .o_close_valid (close_valid),
      .i_close_ready (close_ready),
      .o_close       (close_rec),
      .o_jout_valid  (jout_valid),
      .i_jout_ready  (jout_ready),
      .o_jout        (jout),
      .i_slot_free   (slot_free),
      .o_upd_valid   (upd_valid),
      .i_upd_ready   (upd_ready),
      .o_upd         (upd),
      .i_job_done    (job_done),
      .o_log_valid   (log_valid),
      .o_log         (log_entry),
      .o_skip        (skip),
      .o_idle        (idle)
  );

  // environment state
  logic       [       31:0] mem            [longint];
  bit                       bad_line       [longint];
  map_word_t                map_word       [    2]   [NUM_TABLES];
  map_meta_t                map_meta       [    2]   [NUM_TABLES];
  job_t                     jobs           [    $];
  job_desc_t                ring           [    $];
  exp_row_t                 exp_off        [    $];
  exp_row_t                 exp_on         [    $];
  exp_close_t               exp_close      [    $];
  exp_upd_t                 exp_upd        [    $];
  errlog_t                  exp_skip_log   [    $];
  errlog_t                  exp_job_log    [    $];
  burst_t                   bursts         [   16]   [         $];
  longint                   slot_at        [    $];
  longint                   next_free;
  int                       bag_seq;
  int                       errors;
  longint                   cycle;
  int                       done_count;
  int                       done_wait;
  int                       jout_count;
  int                       fwd_row_job;
  int                       fwd_row_count;
  int                       fwd_close_job;
  int                       skips_seen;
  int                       skips_expected;
  int                       rows_seen;
  int                       pct_ready;
  int                       latency;
  int                       slot_lat;
  bit                       perf;
  longint                   first_bwd_row;
  longint                   last_bwd_row;
  real                      bus_cycles;
  int                       cover_cause    [ERR_W];
  int                       cover_fp8_skip [    2];
  int                       cover_fwd_fp8;
  int                       cover_bag_err  [ERR_W];
  int                       cover_chunked;
  int                       cover_passed;
  int                       cover_on;
  int                       cover_off;
  int                       cover_factors;
  logic                     pl_pipe_valid  [    2];
  logic                     pl_pipe_copy   [    2];
  logic       [TABLE_W-1:0] pl_pipe_table  [    2];

  initial clk = 1'b0;
  always #5 clk = !clk;
  always @(posedge clk) cycle++;

  task automatic fail(string message);
    errors++;
    if (errors <= 30) $display("error at cycle %0d: %s", cycle, message);
  endtask

  // host memory
  function automatic longint alloc(longint bytes, longint align);
    longint addr;
    addr = (next_free + align - 1) / align * align;
    next_free = addr + bytes + 64 * $urandom_range(0, 3);
    return addr;
  endfunction

  function automatic logic [31:0] rd32(longint addr);
    longint w;
    w = (addr & ADDR_MASK) >> 2;
    return mem.exists(w) ? mem[w] : 32'h0;
  endfunction

  task automatic wr32(longint addr, logic [31:0] value);
    mem[(addr&ADDR_MASK)>>2] = value;
  endtask

  function automatic bit bad(longint addr);
    return bad_line.exists((addr & ADDR_MASK) >> 6);
  endfunction

  task automatic wr_line(longint addr, logic [511:0] line);
    for (int k = 0; k < 16; k++) wr32(addr + 4 * k, line[32*k+:32]);
  endtask

  // lines of a row as the specification lays it out
  function automatic int lines_of(fmt_e fmt, int dim);
    int bytes;
    unique case (fmt)
      FMT_FP32: bytes = 4 * dim;
      FMT_BF16, FMT_FP16: bytes = 2 * dim;
      FMT_E4M3, FMT_E5M2: bytes = dim;
      default: bytes = 4 * ((dim + 3) / 4) + 4;
    endcase
    return (bytes + 63) / 64;
  endfunction

  // exponent offset as a signed number for messages
  function automatic int offset_of(logic [EXP_OFFSET_W-1:0] k);
    return int'($signed(k));
  endfunction

  // placement: ranges follow one another from row 0
  task automatic set_range(int copy, int tbl, int r, int last_row, tier_e tier, fmt_e fmt,
                           int stride, longint base);
    map_word[copy][tbl][r].last_row = INDEX_W'(last_row);
    map_word[copy][tbl][r].tier     = tier;
    map_word[copy][tbl][r].fmt      = fmt;
    map_word[copy][tbl][r].stride   = STRIDE_W'(stride);
    map_word[copy][tbl][r].base     = LINE_ADDR_W'(base);
    map_word[copy][tbl][r].rsvd     = '0;
  endtask

  // target lookup: 0 ok, 1 outside the ranges, 2 address error; format and stride checks apart
  function automatic int locate(int copy, int tbl, longint x, output tier_e tier, output fmt_e fmt,
                                output longint line, output int lines, output bit frozen,
                                output bit short);
    longint first;
    int dim;
    dim    = int'(map_meta[copy][tbl].dim);
    first  = 0;
    tier   = TIER_OFF;
    fmt    = FMT_FP32;
    line   = 0;
    lines  = 0;
    frozen = 0;
    short  = 0;
    for (int r = 0; r < int'(map_meta[copy][tbl].count); r++) begin
      if (x <= longint'(map_word[copy][tbl][r].last_row)) begin
        tier = map_word[copy][tbl][r].tier;
        fmt = map_word[copy][tbl][r].fmt;
        lines = lines_of(fmt, dim);
        line  = (longint'(map_word[copy][tbl][r].base) +
                 (x - first) * longint'(map_word[copy][tbl][r].stride)) & ((64'd1 << 42) - 1);
        frozen = fmt inside {FMT_INT8, FMT_E4M3, FMT_E5M2};
        short = int'(map_word[copy][tbl][r].stride) < lines;
        if (tier == TIER_OFF && (line % 64) + lines > 64) return 2;
        if (tier == TIER_ON && line + lines > TIER_LINES) return 2;
        return 0;
      end
      first = longint'(map_word[copy][tbl][r].last_row) + 1;
    end
    return 1;
  endfunction

  // backward table descriptor, in the specification's bit layout
  task automatic write_bdesc(longint addr, int tbl, bit factors, int uniq, longint offs,
                             longint refs, longint facs, longint rows, longint grad, int grows,
                             int pitch, longint state);
    logic [511:0] d;
    d = '0;
    d[7:0] = 8'(tbl);
    d[10] = factors;
    d[9:8] = 2'(3);
    d[55:32] = 24'(uniq);
    d[111:64] = 48'(offs);
    d[175:128] = 48'(refs);
    d[239:192] = 48'(facs);
    d[303:256] = 48'(rows);
    d[367:320] = 48'(grad);
    d[415:384] = 32'(grows);
    d[420:416] = 5'(pitch);
    d[495:448] = 48'(state);
    wr_line(addr, d);
  endtask

  task automatic write_fdesc(longint addr, int tbl, longint offs, longint idx);
    logic [511:0] d;
    d = '0;
    d[7:0] = 8'(tbl);
    d[9:8] = 2'(POOL_SUM);
    d[111:64] = 48'(offs);
    d[175:128] = 48'(idx);
    wr_line(addr, d);
  endtask

  // a forward job over off-chip tables 200 and 201, two indices a bag
  task automatic add_forward(int tag, int batch, bit copy);
    job_t   j;
    longint tlist;
    tlist = alloc(64 * 2, 64);
    for (int t = 0; t < 2; t++) begin
      longint offs;
      longint idx;
      offs = alloc(4 * (batch + 1), 4);
      idx  = alloc(8 * batch, 4);
      for (int s = 0; s <= batch; s++) wr32(offs + 4 * s, 32'(2 * s));
      for (int k = 0; k < 2 * batch; k++) wr32(idx + 4 * k, 32'($urandom_range(0, 99)));
      write_fdesc(tlist + 64 * t, 200 + t, offs, idx);
    end
    j = '{default: '0};
    j.desc = '0;
    j.desc.tag = JOB_TAG_W'(tag);
    j.desc.kind = JOB_FWD;
    j.desc.copy = copy;
    j.desc.batch = BATCH_W'(batch);
    j.desc.tables = NUM_T_W'(2);
    j.desc.tlist_addr = ADDR_W'(tlist);
    j.closes = 2 * batch;
    j.fwd_rows = 4 * batch;
    bag_seq += 2 * batch;
    jobs.push_back(j);
  endtask

  function automatic upd_t job_upd(upd_kind_e kind, job_desc_t jd);
    upd_t u;
    u       = '0;
    u.kind  = kind;
    u.tag   = jd.tag;
    u.optim = jd.optim;
    u.lr    = jd.lr;
    u.eps   = jd.eps;
    return u;
  endfunction

  // expected outcome of one backward table, from memory and map contents
  task automatic expect_table(int jn, job_desc_t jd, int pos, int tbl, bit factors, int uniq,
                              longint offs, longint refs, longint facs, longint rows, longint grad,
                              int grows, int pitch, longint state);
    int     dim;
    int     glines;
    longint prev_row;
    bit     prev_err;
    dim    = int'(map_meta[jd.copy][tbl].dim);
    glines = jd.gfmt == GFMT_BF16 ? (2 * dim + 63) / 64 : (4 * dim + 63) / 64;
    prev_row = 0;
    prev_err = 1;
    for (int u = 0; u < uniq; u++) begin
      longint x;
      longint o0;
      longint o1;
      bit     r_err;
      bit     o_err;
      err_t   cause;
      tier_e  tier;
      fmt_e   fmt;
      longint line;
      int     lines;
      bit     frozen;
      bit     short;
      int     where;
      x     = longint'(rd32(rows + 4 * u));
      r_err = bad(rows + 4 * u);
      o0    = longint'(rd32(offs + 4 * u));
      o1    = longint'(rd32(offs + 4 * (u + 1)));
      o_err = bad(offs + 4 * u) || bad(offs + 4 * (u + 1));
      cause = '0;
      where = locate(jd.copy, tbl, x, tier, fmt, line, lines, frozen, short);
      if (!o_err && o1 == o0) begin
        cover_passed++;
        prev_row = x;
        prev_err = r_err;
        continue;
      end
      if (r_err || o_err) begin
        cause.csr_resp = 1'b1;
      end else begin
        cause.bag_bad      = o1 < o0 || o1 - o0 > MAXREFS;
        cause.row_order    = u > 0 && !prev_err && x <= prev_row;
        cause.row_addr     = where != 0;
        cause.target_fmt   = where != 1 && frozen;
        cause.stride_short = where != 1 && short;
      end
      prev_row = x;
      prev_err = r_err;
      for (int b = 0; b < ERR_W; b++) if (cause[b]) cover_cause[b]++;
      if (cause.target_fmt && fmt == FMT_E4M3) cover_fp8_skip[0]++;
      if (cause.target_fmt && fmt == FMT_E5M2) cover_fp8_skip[1]++;
      if (cause != '0) begin
        exp_skip_log.push_back('{tag: jd.tag, sample : BATCH_W'(u), table_id: TABLE_W'(tbl),
                               cause: cause});
        skips_expected++;
      end else begin
        upd_t   ur;
        row_t   r;
        close_t c;
        int     bag;
        int     ord;
        err_t   berr;
        longint sword;
        int     last_grad;
        bag = bag_seq % BAG_SLOTS;
        bag_seq++;
        sword = ((state >> 2) + x) & ((64'd1 << 46) - 1);
        ur = '0;
        ur.kind = UPD_ROW;
        ur.tag = jd.tag;
        ur.optim = jd.optim;
        ur.lr = jd.lr;
        ur.eps = jd.eps;
        ur.bag = BAG_SLOT_W'(bag);
        ur.table_id = TABLE_W'(tbl);
        ur.uniq = UNIQ_W'(u);
        ur.tier = tier;
        ur.fmt = fmt;
        ur.dim = DIM_W'(dim);
        ur.line = LINE_ADDR_W'(line);
        ur.lines = ROW_LINES_W'(lines);
        if (jd.optim == OPT_ADAGRAD) begin
          ur.state_line = LINE_ADDR_W'(sword >> 4);
          ur.state_word = 4'(sword);
        end
        exp_upd.push_back('{job: jn, rec: ur});
        r = '0;
        r.meta.kind = ROW_TARGET;
        r.meta.tpos = TABLE_W'(pos);
        r.meta.bag = BAG_SLOT_W'(bag);
        r.meta.fmt = fmt;
        r.meta.exp_offset = map_meta[jd.copy][tbl].exp_offset;
        r.meta.dim = DIM_W'(dim);
        r.meta.weight = FP32_ONE;
        r.line = LINE_ADDR_W'(line);
        r.lines = ROW_LINES_W'(lines);
        if (tier == TIER_ON) exp_on.push_back('{job: jn, row: r});
        else exp_off.push_back('{job: jn, row: r});
        if (jd.optim == OPT_ADAGRAD) begin
          r = '0;
          r.meta.kind = ROW_STATE;
          r.meta.tpos = TABLE_W'(pos);
          r.meta.bag = BAG_SLOT_W'(bag);
          r.meta.fmt = FMT_FP32;
          r.meta.dim = DIM_W'(16);
          r.meta.weight = FP32_ONE;
          r.line = LINE_ADDR_W'(sword >> 4);
          r.lines = ROW_LINES_W'(1);
          exp_off.push_back('{job: jn, row: r});
        end
        ord = 0;
        berr = '0;
        last_grad = -1;
        for (longint i = o0; i < o1; i++) begin
          longint ref_row;
          bit     e;
          ref_row = longint'(rd32(refs + 4 * i));
          e = bad(refs + 4 * i) || (factors && bad(facs + 4 * i));
          if (e) begin
            berr.csr_resp = 1'b1;
          end else if (ref_row >= longint'(grows)) begin
            berr.ref_bad = 1'b1;
          end else begin
            r = '0;
            r.meta.kind = ROW_GRAD;
            r.meta.tpos = TABLE_W'(pos);
            r.meta.bag = BAG_SLOT_W'(bag);
            r.meta.ord = ORD_W'(ord);
            r.meta.fmt = jd.gfmt == GFMT_BF16 ? FMT_BF16 : FMT_FP32;
            r.meta.dim = DIM_W'(dim);
            r.meta.weighted = factors;
            r.meta.weight = factors ? rd32(facs + 4 * i) : FP32_ONE;
            r.line = LINE_ADDR_W'((grad >> 6) + longint'(pitch) * ref_row);
            r.lines = ROW_LINES_W'(glines);
            exp_off.push_back('{job: jn, row: r});
            last_grad = exp_off.size() - 1;
            ord++;
          end
        end
        if (last_grad >= 0) exp_off[last_grad].row.meta.last = 1'b1;
        for (int b = 0; b < ERR_W; b++) if (berr[b]) cover_bag_err[b]++;
        if (o1 - o0 > 1024) cover_chunked++;
        if (tier == TIER_ON) cover_on++;
        else cover_off++;
        if (factors) cover_factors++;
        if (perf) bus_cycles += (5.0 + 8.0 * real'(o1 - o0)) / 2.0;
        c = '0;
        c.bag = BAG_SLOT_W'(bag);
        c.tag = jd.tag;
        c.sample = BATCH_W'(u);
        c.table_id = TABLE_W'(tbl);
        c.dim = DIM_W'(dim);
        c.pool = POOL_SUM;
        c.ofmt = OFMT_FP32;
        c.rows_off = ROW_CNT_W'(ord);
        c.bwd = 1'b1;
        c.err = berr;
        exp_close.push_back('{job: jn, rec: c});
        jobs[jn].closes++;
      end
    end
  endtask

  // random backward table: ascending rows with rare order faults, a few references each
  task automatic add_bwd_table(int jn, job_desc_t jd, int pos, longint tlist, int tbl, int uniq,
                               int max_refs, int err_pct, bit big);
    longint offs;
    longint refs;
    longint facs;
    longint rows;
    longint grad;
    longint state;
    int     dim;
    int     glines;
    int     pitch;
    int     grows;
    int     total;
    bit     factors;
    longint row;
    int     counts  [];
    dim    = int'(map_meta[jd.copy][tbl].dim);
    glines = jd.gfmt == GFMT_BF16 ? (2 * dim + 63) / 64 : (4 * dim + 63) / 64;
    pitch  = 1;
    while (pitch < glines) pitch = pitch * 2;
    if ($urandom_range(0, 2) == 0 && pitch < 16) pitch = pitch * 2;
    grows   = $urandom_range(20, 200);
    factors = $urandom_range(0, 1);
    counts  = new[uniq];
    total   = 0;
    for (int u = 0; u < uniq; u++) begin
      counts[u] = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, max_refs);
      if (big && u == uniq / 2) counts[u] = $urandom_range(1500, 2600);
      total += counts[u];
    end
    offs  = alloc(4 * (uniq + 1), 4);
    rows  = alloc(4 * uniq + 4, 4);
    refs  = alloc(4 * total + 4, 4);
    facs  = alloc(4 * total + 4, 4);
    grad  = alloc(64 * pitch * grows, 64 * pitch);
    state = alloc(4 * 300, 4);
    total = 0;
    row   = $urandom_range(0, 1) ? $urandom_range(0, 3) : $urandom_range(150, 240);
    for (int u = 0; u < uniq; u++) begin
      wr32(offs + 4 * u, 32'(total));
      wr32(rows + 4 * u, 32'(row));
      if ($urandom_range(0, 99) < 3) row = row - $urandom_range(0, 2);
      else row = row + $urandom_range(1, 5);
      if (row < 0) row = 0;
      for (int i = 0; i < counts[u]; i++) begin
        wr32(refs + 4 * (total + i), 32'($urandom_range(0, 99) < 4 ? grows + $urandom_range(0, 3
             ) : $urandom_range(0, grows - 1)));
        wr32(facs + 4 * (total + i), $urandom);
      end
      total += counts[u];
    end
    wr32(offs + 4 * uniq, 32'(total));
    // a decreasing offset now and then
    if (uniq > 4 && $urandom_range(0, 3) == 0) begin
      int u;
      u = $urandom_range(1, uniq - 2);
      wr32(offs + 4 * u, rd32(offs + 4 * (u + 1)) + 32'd1);
    end
    // error responses on a few lines of the arrays
    for (int k = 0; k < (uniq + 15) / 16 + 1; k++) begin
      if ($urandom_range(0, 99) < err_pct) bad_line[(rows>>6)+k] = 1'b1;
      if ($urandom_range(0, 99) < err_pct) bad_line[(offs>>6)+k] = 1'b1;
    end
    for (int k = 0; k < (total + 15) / 16 + 1; k++) begin
      if ($urandom_range(0, 99) < err_pct) bad_line[(refs>>6)+k] = 1'b1;
      if (factors && $urandom_range(0, 99) < err_pct) bad_line[(facs>>6)+k] = 1'b1;
    end
    write_bdesc(tlist + 64 * pos, tbl, factors, uniq, offs, refs, facs, rows, grad, grows, pitch,
                state);
    expect_table(jn, jd, pos, tbl, factors, uniq, offs, refs, facs, rows, grad, grows, pitch,
                 state);
  endtask

  // a backward job over the given tables; bad_kind spoils one descriptor's gradient layout
  task automatic add_backward(int tag, optim_e optim, gfmt_e gfmt, int tables[$], int uniq_max,
                              int max_refs, int err_pct, int bad_kind);
    job_t      j;
    job_desc_t jd;
    longint    tlist;
    int        jn;
    tlist = alloc(64 * tables.size(), 64);
    jd = '0;
    jd.tag = JOB_TAG_W'(tag);
    jd.kind = JOB_BWD;
    jd.optim = optim;
    jd.gfmt = gfmt;
    jd.lr = $urandom;
    jd.eps = $urandom;
    jd.batch = BATCH_W'($urandom_range(0, 3));
    jd.tables = NUM_T_W'(tables.size());
    jd.tlist_addr = ADDR_W'(tlist);
    j = '{default: '0};
    j.desc = jd;
    j.bwd = 1'b1;
    jobs.push_back(j);
    jn = jobs.size() - 1;
    if (bad_kind != 0) begin
      for (int p = 0; p < tables.size(); p++) begin
        write_bdesc(tlist + 64 * p, tables[p], 0, 3, alloc(16, 4), alloc(16, 4), alloc(16, 4),
                    alloc(16, 4), alloc(64 * 16, 1024), 4,
                    p == tables.size() - 1 ? (bad_kind == 1 ? 3 : bad_kind == 2 ? 16 : 1) : 16,
                    alloc(16, 4));
      end
      // misaligned gradient array in the last descriptor
      if (bad_kind == 2) wr32(tlist + 64 * (tables.size() - 1) + 40, 32'h40);
      jobs[jn].aborted = 1'b1;
      jobs[jn].err.table_bad = 1'b1;
      exp_job_log.push_back('{tag: jd.tag, sample : '0,
                            table_id: TABLE_W'(tables[tables.size()-1]), cause: jobs[jn].err});
      return;
    end
    exp_upd.push_back('{job: jn, rec: job_upd(UPD_JOB, jd)});
    for (int p = 0; p < tables.size(); p++) begin
      int uniq;
      uniq = $urandom_range(0, 4) == 0 ? 0 : $urandom_range(1, uniq_max);
      add_bwd_table(jn, jd, p, tlist, tables[p], uniq, max_refs, err_pct, p == 0 && $urandom_range(
                    0, 1) == 1);
    end
    exp_upd.push_back('{job: jn, rec: job_upd(UPD_END, jd)});
  endtask

  // One table of 20,000 unique rows, all but a few without references. The walk passes
  // over a row a cycle, so the row and offset fetches run more chunks ahead of it than the
  // element queues hold, and each array's chunker must hold its request.
  task automatic add_long_walk(int tag);
    int        with_refs[7] = '{0, 7, 150, 151, 225, 5000, 19999};
    job_t      j;
    job_desc_t jd;
    longint    tlist;
    longint    offs;
    longint    refs;
    longint    rows;
    longint    grad;
    longint    state;
    int        jn;
    int        uniq;
    int        total;
    int        next;
    uniq = 20000;
    tlist = alloc(64, 64);
    jd = '0;
    jd.tag = JOB_TAG_W'(tag);
    jd.kind = JOB_BWD;
    jd.optim = OPT_SGD;
    jd.gfmt = GFMT_FP32;
    jd.tables = NUM_T_W'(1);
    jd.tlist_addr = ADDR_W'(tlist);
    j = '{default: '0};
    j.desc = jd;
    j.bwd = 1'b1;
    jobs.push_back(j);
    jn = jobs.size() - 1;
    exp_upd.push_back('{job: jn, rec: job_upd(UPD_JOB, jd)});
    offs  = alloc(4 * (uniq + 1), 4);
    rows  = alloc(4 * uniq, 4);
    refs  = alloc(4 * 2 * 7 + 4, 4);
    grad  = alloc(64 * 4 * 32, 64 * 4);
    state = alloc(4 * 300, 4);
    total = 0;
    next  = 0;
    for (int u = 0; u < uniq; u++) begin
      wr32(offs + 4 * u, 32'(total));
      wr32(rows + 4 * u, 32'(u));
      if (next < 7 && u == with_refs[next]) begin
        for (int i = 0; i < 1 + next % 2; i++) begin
          wr32(refs + 4 * (total + i), 32'($urandom_range(0, 31)));
        end
        total += 1 + next % 2;
        next++;
      end
    end
    wr32(offs + 4 * uniq, 32'(total));
    write_bdesc(tlist, 1, 0, uniq, offs, refs, 0, rows, grad, 32, 4, state);
    expect_table(jn, jd, 0, 1, 0, uniq, offs, refs, 0, rows, grad, 32, 4, state);
    exp_upd.push_back('{job: jn, rec: job_upd(UPD_END, jd)});
  endtask

  // Targets in the E4M3 and E5M2 ranges of tables 1 and 2 (rows 220 to 229), between a
  // trainable row and a row whose stride is too short, every row with references.
  task automatic add_fp8_targets(int tag, bit copy);
    int        targets[5] = '{218, 220, 224, 229, 231};
    int        tables [2] = '{1, 2};
    job_t      j;
    job_desc_t jd;
    longint    tlist;
    int        jn;
    tlist = alloc(64 * 2, 64);
    jd = '0;
    jd.tag = JOB_TAG_W'(tag);
    jd.kind = JOB_BWD;
    jd.copy = copy;
    jd.optim = OPT_ADAGRAD;
    jd.gfmt = GFMT_FP32;
    jd.lr = $urandom;
    jd.eps = $urandom;
    jd.tables = NUM_T_W'(2);
    jd.tlist_addr = ADDR_W'(tlist);
    j = '{default: '0};
    j.desc = jd;
    j.bwd = 1'b1;
    jobs.push_back(j);
    jn = jobs.size() - 1;
    exp_upd.push_back('{job: jn, rec: job_upd(UPD_JOB, jd)});
    for (int p = 0; p < 2; p++) begin
      longint offs;
      longint refs;
      longint rows;
      longint grad;
      longint state;
      int     pitch;
      pitch = 1;
      while (pitch < (4 * int'(map_meta[copy][tables[p]].dim) + 63) / 64) pitch = pitch * 2;
      offs  = alloc(4 * 6, 4);
      rows  = alloc(4 * 5, 4);
      refs  = alloc(4 * 10, 4);
      grad  = alloc(64 * pitch * 32, 64 * pitch);
      state = alloc(4 * 300, 4);
      for (int u = 0; u < 5; u++) begin
        wr32(offs + 4 * u, 32'(2 * u));
        wr32(rows + 4 * u, 32'(targets[u]));
        wr32(refs + 4 * (2 * u), 32'($urandom_range(0, 31)));
        wr32(refs + 4 * (2 * u + 1), 32'($urandom_range(0, 31)));
      end
      wr32(offs + 4 * 5, 32'(10));
      write_bdesc(tlist + 64 * p, tables[p], 0, 5, offs, refs, 0, rows, grad, 32, pitch, state);
      expect_table(jn, jd, p, tables[p], 0, 5, offs, refs, 0, rows, grad, 32, pitch, state);
    end
    exp_upd.push_back('{job: jn, rec: job_upd(UPD_END, jd)});
  endtask

  // tables 0 to 7 for backward jobs: ranges on both tiers and every target fault, the
  // untrainable range in INT8, E4M3 or E5M2; tables 200 and 201 off-chip for forward jobs,
  // 201 in E4M3; exponent offsets apart in every table and copy
  task automatic make_map();
    int dims[8] = '{128, 64, 256, 16, 100, 32, 128, 8};
    int offsets[10] = '{-16, 15, 0, -1, 7, -9, 3, 12, -5, 9};
    fmt_e frozen[3] = '{FMT_INT8, FMT_E4M3, FMT_E5M2};
    fmt_e fmts[8] = '{
        FMT_BF16,
        FMT_FP32,
        FMT_FP32,
        FMT_FP16,
        FMT_BF16,
        FMT_FP32,
        FMT_FP16,
        FMT_BF16
    };
    for (int c = 0; c < 2; c++) begin
      for (int t = 0; t < NUM_TABLES; t++) begin
        map_word[c][t] = '0;
        map_meta[c][t] = '0;
      end
      for (int t = 0; t < 8; t++) begin
        int lines;
        lines = lines_of(fmts[t], dims[t]);
        map_meta[c][t].dim = DIM_W'(dims[t]);
        map_meta[c][t].count = RANGE_CNT_W'(7);
        map_meta[c][t].exp_offset = EXP_OFFSET_W'(offsets[c == 0 ? t : 9 - t]);
        set_range(c, t, 0, 99 + c, TIER_ON, fmts[t], lines, 0);
        set_range(c, t, 1, 219, TIER_OFF, fmts[t], 16, 64'h40_0000 + 64 * t);
        set_range(c, t, 2, 229, TIER_OFF, frozen[t % 3], 16, 64'h50_0000);
        set_range(c, t, 3, 239, TIER_OFF, fmts[t], lines > 1 ? lines - 1 : 0, 64'h60_0000);
        set_range(c, t, 4, 249, TIER_OFF, fmts[t], lines, 64'h70_0000 + 63 - lines / 2);
        set_range(c, t, 5, 269, TIER_ON, fmts[t], lines, TIER_LINES - 10 * lines - 2);
        set_range(c, t, 6, 299, TIER_OFF, fmts[t], 64, 64'hF_FFFF_FFC0);
      end
      for (int t = 200; t < 202; t++) begin
        map_meta[c][t].dim        = DIM_W'(128);
        map_meta[c][t].count      = RANGE_CNT_W'(1);
        map_meta[c][t].exp_offset = EXP_OFFSET_W'(offsets[8 + (t + c) % 2]);
        set_range(c, t, 0, 99, TIER_OFF, t == 201 ? FMT_E4M3 : FMT_BF16, 4, 64'h80_0000);
      end
    end
  endtask

  // performance job: 26 tables of 128-element BF16 rows off-chip, FP32 gradients, 1 to 8
  // references a row, all found by their checks
  task automatic add_perf(int tag, int uniq, int kmax);
    job_t      j;
    job_desc_t jd;
    longint    tlist;
    int        jn;
    for (int c = 0; c < 2; c++) begin
      for (int t = 0; t < 26; t++) begin
        map_meta[c][100+t].dim   = DIM_W'(128);
        map_meta[c][100+t].count = RANGE_CNT_W'(1);
        set_range(c, 100 + t, 0, 100000, TIER_OFF, FMT_BF16, 4, 64'h100_0000 + 64'h10_0000 * t);
      end
    end
    tlist = alloc(64 * 26, 64);
    jd = '0;
    jd.tag = JOB_TAG_W'(tag);
    jd.kind = JOB_BWD;
    jd.optim = OPT_ADAGRAD;
    jd.gfmt = GFMT_FP32;
    jd.tables = NUM_T_W'(26);
    jd.tlist_addr = ADDR_W'(tlist);
    j = '{default: '0};
    j.desc = jd;
    j.bwd = 1'b1;
    jobs.push_back(j);
    jn = jobs.size() - 1;
    exp_upd.push_back('{job: jn, rec: job_upd(UPD_JOB, jd)});
    for (int p = 0; p < 26; p++) begin
      longint offs;
      longint refs;
      longint rows;
      longint grad;
      longint state;
      int     total;
      offs  = alloc(4 * (uniq + 1), 64);
      rows  = alloc(4 * uniq, 64);
      refs  = alloc(4 * 8 * uniq, 64);
      grad  = alloc(64 * 8 * 2048, 512);
      state = alloc(4 * 100000, 64);
      total = 0;
      for (int u = 0; u < uniq; u++) begin
        int k;
        k = $urandom_range(1, kmax);
        wr32(offs + 4 * u, 32'(total));
        wr32(rows + 4 * u, 32'(u * 37 + 5));
        for (int i = 0; i < k; i++) wr32(refs + 4 * (total + i), 32'($urandom_range(0, 2047)));
        total += k;
      end
      wr32(offs + 4 * uniq, 32'(total));
      write_bdesc(tlist + 64 * p, 100 + p, 0, uniq, offs, refs, 0, rows, grad, 2048, 8, state);
      expect_table(jn, jd, p, 100 + p, 0, uniq, offs, refs, 0, rows, grad, 2048, 8, state);
    end
    exp_upd.push_back('{job: jn, rec: job_upd(UPD_END, jd)});
  endtask

  // job ring: an entry stays offered until it is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
    end else if (job_valid && job_ready) begin
      void'(ring.pop_front());
      job_valid <= 1'b0;
    end else if (ring.size() != 0) begin
      job_valid <= 1'b1;
      job       <= ring[0];
    end
  end

  // host port: in order per ID, interleaved across IDs, error lines answer SLVERR
  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        if (araddr[5:0] != '0 || arsize != AXI_SIZE_64B || arburst != AXI_BURST_INCR)
          fail("host read burst form");
        if ((int'(araddr[11:0]) + 64 * (int'(arlen) + 1)) > 4096) fail("host read crosses 4 KB");
        if (arid > HOST_ID_W'(4)) fail($sformatf("host read ID %0d", arid));
        bursts[int'(arid)].push_back('{addr: longint'(araddr), beats: int'(arlen) + 1, sent: 0,
                                     ready_at: cycle + latency + $urandom_range(0, latency / 4)});
      end
      arready <= perf || $urandom_range(0, 99) < 80;
      if (rvalid && rready) begin
        int id;
        id = int'(rid);
        begin
          burst_t b;
          b = bursts[id][0];
          b.sent = b.sent + 1;
          if (b.sent == b.beats) void'(bursts[id].pop_front());
          else bursts[id][0] = b;
        end
      end
      if (!rvalid || rready) begin
        int picks[$];
        picks.delete();
        for (int id = 0; id < 16; id++) begin
          if (bursts[id].size() != 0 && bursts[id][0].ready_at <= cycle) picks.push_back(id);
        end
        if (picks.size() != 0 && (perf || $urandom_range(0, 99) < 85)) begin
          int             id;
          longint         a;
          logic   [511:0] d;
          id = picks[$urandom_range(0, picks.size()-1)];
          a  = bursts[id][0].addr + 64 * bursts[id][0].sent;
          for (int k = 0; k < 16; k++) d[32*k+:32] = rd32(a + 4 * k);
          rvalid <= 1'b1;
          rid    <= HOST_ID_W'(id);
          rdata  <= d;
          rresp  <= bad(a) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          rlast  <= bursts[id][0].sent == bursts[id][0].beats - 1;
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  end

  // placement map: the answer comes two cycles after the request
  always @(posedge clk) begin
    if (!rst_n) begin
      pl_req_ready     <= 1'b0;
      pl_pipe_valid[0] <= 1'b0;
      pl_pipe_valid[1] <= 1'b0;
    end else begin
      pl_pipe_valid[0] <= pl_req_valid && pl_req_ready;
      pl_pipe_copy[0]  <= pl_req_copy;
      pl_pipe_table[0] <= pl_req_table;
      pl_pipe_valid[1] <= pl_pipe_valid[0];
      pl_pipe_copy[1]  <= pl_pipe_copy[0];
      pl_pipe_table[1] <= pl_pipe_table[0];
      pl_req_ready     <= perf || $urandom_range(0, 99) < 80;
    end
  end

  always_comb begin
    pl_rsp_valid = pl_pipe_valid[1];
    pl_rsp_meta  = map_meta[pl_pipe_copy[1]][pl_pipe_table[1]];
    pl_rsp_word  = map_word[pl_pipe_copy[1]][pl_pipe_table[1]];
  end

  // the next job expected to produce rows or records
  function automatic bit earlier_done(int jn);
    return done_count >= jn;
  endfunction

  function automatic bit bwd_before_done(int jn);
    for (int k = 0; k < jn; k++) begin
      if (jobs[k].bwd && !jobs[k].aborted && !jobs[k].done) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic check_row(row_t got, bit on);
    exp_row_t q[$];
    string    tier;
    tier = on ? "on-chip" : "off-chip";
    if (got.meta.kind == ROW_FWD) begin
      while (fwd_row_job < jobs.size() && (jobs[fwd_row_job].bwd ||
             fwd_row_count == jobs[fwd_row_job].fwd_rows)) begin
        fwd_row_job++;
        fwd_row_count = 0;
      end
      if (fwd_row_job >= jobs.size()) fail("forward row with no forward job left");
      else if (!bwd_before_done(fwd_row_job))
        fail($sformatf(
             "forward row of job %0d before an earlier backward job completed", fwd_row_job));
      else begin
        int        copy;
        int        tbl;
        map_meta_t meta;
        fmt_e      fmt;
        copy = int'(jobs[fwd_row_job].desc.copy);
        tbl  = 200 + int'(got.meta.tpos);
        meta = map_meta[copy][tbl];
        fmt  = map_word[copy][tbl][0].fmt;
        if (got.meta.fmt != fmt || got.meta.dim != meta.dim ||
            got.meta.exp_offset != meta.exp_offset ||
            int'(got.lines) != lines_of(fmt, int'(meta.dim)))
          fail($sformatf(
               "forward row of table %0d: fmt %0d dim %0d offset %0d lines %0d, expected fmt %0d dim %0d offset %0d lines %0d",
               tbl,
               got.meta.fmt,
               got.meta.dim,
               offset_of(got.meta.exp_offset),
               got.lines,
               fmt,
               meta.dim,
               offset_of(meta.exp_offset),
               lines_of(fmt, int'(meta.dim))
               ));
        if (fmt == FMT_E4M3) cover_fwd_fp8++;
      end
      fwd_row_count++;
      return;
    end
    rows_seen++;
    if (perf) begin
      if (first_bwd_row == 0) first_bwd_row = cycle;
      last_bwd_row = cycle;
    end
    if ((on ? exp_on.size() : exp_off.size()) == 0) begin
      fail($sformatf("unexpected %s row kind %0d line %h", tier, got.meta.kind, got.line));
      return;
    end
    q.push_back(on ? exp_on[0] : exp_off[0]);
    if (!earlier_done(q[0].job))
      fail($sformatf("backward row of job %0d before every earlier job completed", q[0].job));
    if (got !== q[0].row)
      fail($sformatf(
           "%s row: kind %0d bag %0d ord %0d last %0d fmt %0d offset %0d dim %0d w %0d/%h line %h lines %0d tpos %0d, expected kind %0d bag %0d ord %0d last %0d fmt %0d offset %0d dim %0d w %0d/%h line %h lines %0d tpos %0d",
           tier,
           got.meta.kind,
           got.meta.bag,
           got.meta.ord,
           got.meta.last,
           got.meta.fmt,
           offset_of(got.meta.exp_offset),
           got.meta.dim,
           got.meta.weighted,
           got.meta.weight,
           got.line,
           got.lines,
           got.meta.tpos,
           q[0].row.meta.kind,
           q[0].row.meta.bag,
           q[0].row.meta.ord,
           q[0].row.meta.last,
           q[0].row.meta.fmt,
           offset_of(q[0].row.meta.exp_offset),
           q[0].row.meta.dim,
           q[0].row.meta.weighted,
           q[0].row.meta.weight,
           q[0].row.line,
           q[0].row.lines,
           q[0].row.meta.tpos
           ));
    if (on) void'(exp_on.pop_front());
    else void'(exp_off.pop_front());
  endtask

  // rows, close records, update records, job records, log
  always @(posedge clk) begin
    if (!rst_n) begin
      off_ready   <= 1'b0;
      on_ready    <= 1'b0;
      close_ready <= 1'b0;
      upd_ready   <= 1'b0;
      jout_ready  <= 1'b0;
    end else begin
      if (off_valid && off_ready) check_row(off_row, 1'b0);
      if (on_valid && on_ready) check_row(on_row, 1'b1);
      if (close_valid && close_ready) begin
        slot_at.push_back(cycle + (perf ? slot_lat : $urandom_range(1, 60)));
        if (!close_rec.bwd) begin
          while (fwd_close_job < jobs.size() && (jobs[fwd_close_job].bwd ||
                 jobs[fwd_close_job].closes_seen == jobs[fwd_close_job].closes))
          fwd_close_job++;
          if (fwd_close_job >= jobs.size()) fail("forward close record with no job left");
          else begin
            if (close_rec.tag != jobs[fwd_close_job].desc.tag) fail("forward close record tag");
            jobs[fwd_close_job].closes_seen++;
          end
        end else if (exp_close.size() == 0) begin
          fail("unexpected backward close record");
        end else begin
          if (close_rec !== exp_close[0].rec)
            fail($sformatf(
                 "close: bag %0d sample %0d table %0d dim %0d rows %0d/%0d err %h, expected bag %0d sample %0d table %0d dim %0d rows %0d/%0d err %h",
                 close_rec.bag,
                 close_rec.sample,
                 close_rec.table_id,
                 close_rec.dim,
                 close_rec.rows_on,
                 close_rec.rows_off,
                 close_rec.err,
                 exp_close[0].rec.bag,
                 exp_close[0].rec.sample,
                 exp_close[0].rec.table_id,
                 exp_close[0].rec.dim,
                 exp_close[0].rec.rows_on,
                 exp_close[0].rec.rows_off,
                 exp_close[0].rec.err
                 ));
          jobs[exp_close[0].job].closes_seen++;
          void'(exp_close.pop_front());
        end
      end
      if (upd_valid && upd_ready) begin
        if (exp_upd.size() == 0) begin
          fail("unexpected update record");
        end else begin
          if (upd !== exp_upd[0].rec)
            fail($sformatf(
                 "update: kind %0d bag %0d table %0d uniq %0d tier %0d fmt %0d line %h lines %0d state %h/%0d, expected kind %0d bag %0d table %0d uniq %0d tier %0d fmt %0d line %h lines %0d state %h/%0d",
                 upd.kind,
                 upd.bag,
                 upd.table_id,
                 upd.uniq,
                 upd.tier,
                 upd.fmt,
                 upd.line,
                 upd.lines,
                 upd.state_line,
                 upd.state_word,
                 exp_upd[0].rec.kind,
                 exp_upd[0].rec.bag,
                 exp_upd[0].rec.table_id,
                 exp_upd[0].rec.uniq,
                 exp_upd[0].rec.tier,
                 exp_upd[0].rec.fmt,
                 exp_upd[0].rec.line,
                 exp_upd[0].rec.lines,
                 exp_upd[0].rec.state_line,
                 exp_upd[0].rec.state_word
                 ));
          if (exp_upd[0].rec.kind == UPD_JOB && !earlier_done(exp_upd[0].job))
            fail("job record of a backward job before every earlier job completed");
          if (exp_upd[0].rec.kind == UPD_END) jobs[exp_upd[0].job].end_seen = 1'b1;
          void'(exp_upd.pop_front());
        end
      end
      if (jout_valid && jout_ready) begin
        if (jout_count >= jobs.size()) begin
          fail("job record with no job");
        end else begin
          job_t j;
          j = jobs[jout_count];
          if (jout.tag != j.desc.tag || jout.err != j.err ||
              jout.kind != (j.bwd && !j.aborted ? JOB_BWD : JOB_FWD) ||
              jout.vectors != VEC_CNT_W'(j.bwd || j.aborted ? 0 : 2 * j.desc.batch))
            fail($sformatf(
                 "job record %0d: tag %0d kind %0d vectors %0d err %h",
                 jout_count,
                 jout.tag,
                 jout.kind,
                 jout.vectors,
                 jout.err
                 ));
          jobs[jout_count].jout_seen = 1'b1;
          jout_count++;
        end
      end
      if (log_valid) begin
        if (log_entry.cause.table_bad || log_entry.cause.tlist_resp) begin
          if (exp_job_log.size() == 0) fail("unexpected job log entry");
          else begin
            if (log_entry !== exp_job_log[0]) fail("job log entry");
            void'(exp_job_log.pop_front());
          end
        end else if (exp_skip_log.size() == 0) begin
          fail($sformatf(
               "unexpected log entry tag %0d u %0d table %0d cause %h",
               log_entry.tag,
               log_entry.sample,
               log_entry.table_id,
               log_entry.cause
               ));
        end else begin
          if (log_entry !== exp_skip_log[0])
            fail($sformatf(
                 "skip entry tag %0d u %0d table %0d cause %h, expected tag %0d u %0d table %0d cause %h",
                 log_entry.tag,
                 log_entry.sample,
                 log_entry.table_id,
                 log_entry.cause,
                 exp_skip_log[0].tag,
                 exp_skip_log[0].sample,
                 exp_skip_log[0].table_id,
                 exp_skip_log[0].cause
                 ));
          void'(exp_skip_log.pop_front());
        end
        if (skip != !(log_entry.cause.table_bad || log_entry.cause.tlist_resp))
          fail("skip pulse does not match the log entry");
      end else if (skip) begin
        fail("skip pulse without a log entry");
      end
      if (skip) skips_seen++;
      off_ready   <= perf || $urandom_range(0, 99) < pct_ready;
      on_ready    <= perf || $urandom_range(0, 99) < pct_ready;
      close_ready <= perf || $urandom_range(0, 99) < pct_ready;
      upd_ready   <= perf || $urandom_range(0, 99) < pct_ready;
      jout_ready  <= $urandom_range(0, 99) < 70;
    end
  end

  // merger slot release and output-stage completion, in order
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_free <= 1'b0;
      job_done  <= 1'b0;
      done_wait <= 0;
    end else begin
      slot_free <= 1'b0;
      if (slot_at.size() != 0 && slot_at[0] <= cycle) begin
        void'(slot_at.pop_front());
        slot_free <= 1'b1;
      end
      job_done <= 1'b0;
      if (done_count < jobs.size() && jobs[done_count].jout_seen && !job_done) begin
        job_t j;
        bit   complete;
        j = jobs[done_count];
        complete = j.aborted || (j.closes_seen == j.closes && (!j.bwd || j.end_seen));
        if (complete) begin
          // a backward job completes after its optimizer updates and writes
          if (done_wait == 0) done_wait = j.bwd && !j.aborted ? $urandom_range(60, 300) :
              $urandom_range(2, 30);
          else if (done_wait == 1) begin
            done_wait = 0;
            job_done <= 1'b1;
            jobs[done_count].done = 1'b1;
            done_count++;
          end else begin
            done_wait--;
          end
        end
      end
    end
  end

  initial begin
    int seed;
    int tags;
    int tlist_a[$];
    int tlist_b[$];
    int tlist_c[$];
    seed = 1;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    perf = $test$plusargs("perf");
    latency = perf ? 400 : 40;
    slot_lat = 450;
    void'($value$plusargs("slotlat=%d", slot_lat));
    pct_ready = 70;
    next_free = 64'h1000_0000;
    bag_seq = 0;
    make_map();
    tags = 1;
    if (perf) begin
      int kmax;
      kmax = 8;
      void'($value$plusargs("kmax=%d", kmax));
      add_perf(tags++, 40, kmax);
    end else begin
      tlist_a = '{0, 1, 2};
      tlist_b = '{3, 4, 5, 6, 7, 0};
      tlist_c = '{1, 7};
      add_forward(tags++, 3, 1'b0);
      add_backward(tags++, OPT_SGD, GFMT_FP32, tlist_a, 24, 6, 0, 0);
      add_forward(tags++, 2, 1'b1);
      add_fp8_targets(tags++, 1'b0);
      add_backward(tags++, OPT_ADAGRAD, GFMT_BF16, tlist_b, 40, 9, 6, 0);
      add_backward(tags++, OPT_ADAGRAD, GFMT_FP32, tlist_c, 30, 4, 3, 0);
      add_backward(tags++, OPT_SGD, GFMT_FP32, tlist_c, 4, 4, 0, 1);
      add_forward(tags++, 1, 1'b1);
      add_backward(tags++, OPT_SGD, GFMT_BF16, tlist_a, 4, 4, 0, 2);
      add_backward(tags++, OPT_SGD, GFMT_FP32, tlist_b, 60, 3, 2, 0);
      add_forward(tags++, 4, 1'b0);
      add_fp8_targets(tags++, 1'b1);
      add_long_walk(tags++);
    end
    foreach (jobs[k]) ring.push_back(jobs[k].desc);

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (done_count < jobs.size() && cycle < WATCHDOG) @(posedge clk);
    repeat (60) @(posedge clk);
    if (cycle >= WATCHDOG)
      fail($sformatf("watchdog: %0d of %0d jobs done", done_count, jobs.size()));
    if (exp_off.size() != 0) fail($sformatf("%0d off-chip rows missing", exp_off.size()));
    if (exp_on.size() != 0) fail($sformatf("%0d on-chip rows missing", exp_on.size()));
    if (exp_close.size() != 0) fail($sformatf("%0d close records missing", exp_close.size()));
    if (exp_upd.size() != 0) fail($sformatf("%0d update records missing", exp_upd.size()));
    if (exp_skip_log.size() != 0) fail($sformatf("%0d skip entries missing", exp_skip_log.size()));
    if (exp_job_log.size() != 0) fail($sformatf("%0d job entries missing", exp_job_log.size()));
    if (skips_seen != skips_expected) fail("skip pulses");
    if (!idle) fail("front end not idle at the end");
    if (!perf && (cover_fp8_skip[0] == 0 || cover_fp8_skip[1] == 0 || cover_fwd_fp8 == 0))
      fail("FP8 targets or forward FP8 rows not reached");
    $display("fe cover: passed over %0d, targets on %0d off %0d, with factors %0d, chunked %0d",
             cover_passed, cover_on, cover_off, cover_factors, cover_chunked);
    $display("fe cover: FP8 targets skipped E4M3 %0d E5M2 %0d, forward E4M3 rows %0d",
             cover_fp8_skip[0], cover_fp8_skip[1], cover_fwd_fp8);
    $display(
        "fe cover: skips csr %0d bag_bad %0d order %0d addr %0d format %0d stride %0d; bags csr %0d ref_bad %0d",
        cover_cause[4], cover_cause[3], cover_cause[9], cover_cause[2], cover_cause[10],
        cover_cause[11], cover_bag_err[4], cover_bag_err[8]);
    if (perf) begin
      real span;
      span = real'(last_bwd_row - first_bwd_row + 1);
      $display("fe perf: %0d rows in %0.0f cycles, read bus needs %0.0f (%0.2f)", rows_seen, span,
               bus_cycles, span / bus_cycles);
      if (span > 0.85 * bus_cycles) fail("backward dispatch slower than the read bus");
    end
    $display("fe seed %0d: %0d jobs, %0d backward rows, %0d skips, %0d cycles: %s", seed,
             jobs.size(), rows_seen, skips_seen, cycle, errors == 0 ? "pass" : "FAIL");
    if (errors != 0) $fatal(1, "front end unit test failed");
    $finish;
  end

endmodule
