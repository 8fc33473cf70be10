module msm_landing_formal
  import msm_pkg::*;
#(
    parameter int LANDING_BYTES = 2048,
    parameter int POOL_LINES = LANDING_BYTES / LINE_BYTES,
    parameter int POOL_SLOTS = POOL_LINES / 4,
    parameter int POOL_DRAIN = 0,
    parameter bit FROM_QUIET = 1'b0,
    parameter int START_QUIET = 0
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input cfg_t                   i_cfg,
    input logic                   i_iss_valid,
    input iss_t                   i_iss,
    input logic                   i_rd_ready,
    input logic   [TBL_PORTS-1:0] i_beat_valid,
    input lbeat_t                 i_beat      [TBL_PORTS],
    input logic                   i_rb_ready,
    input logic                   i_go_quiet
);

  localparam int LINES = LANDING_BYTES / LINE_BYTES;
  localparam int SLOTS = LINES / 4;
  localparam int BANKS = 8;
  localparam int RING_W = $clog2(LINES);
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int BANK_SEL_W = $clog2(BANKS);
  localparam int WORD_W = RING_W - BANK_SEL_W;
  localparam int WORDS = LINES / BANKS;
  localparam int TAG_W = 4;
  localparam int ADDR_BITS = 2;
  localparam int RD_DEPTH = 4;
  localparam int WQ_DEPTH = 4;
  localparam int OUT_DEPTH = 3;

  // Drain bound: the largest weighted work, as counted below. A scheduler held to a
  // smaller credit pool (POOL_LINES, POOL_SLOTS) comes with its own bound, POOL_DRAIN.
  localparam int ROW_WORK_MAX = 6 + 4 * ROW_BEATS_MAX + 2 * MAX_ROW_LINES;
  localparam int READ_WORK_MAX = 4 * ROW_BEATS_MAX;
  localparam int WORK_BOUND = 2 * ROW_WORK_MAX + 1 + RD_DEPTH + 2 * SLOTS + 3 * LINES
                            + SLOTS * (2 + READ_WORK_MAX) + 1 + READ_WORK_MAX + READ_WORK_MAX
                            + 3 + 2 * OUT_DEPTH + 1;
  localparam int DRAIN_BOUND = POOL_DRAIN != 0 ? POOL_DRAIN : WORK_BOUND;

  // drain phases at a reduced pool, in quiet cycles
  localparam int PHASE_REQUEST = 3;
  localparam int PHASE_BEATS = PHASE_REQUEST + POOL_LINES;
  localparam int PHASE_WRITTEN = PHASE_BEATS + 1;

  logic                   iss_ready;
  logic                   rd_valid;
  rd_req_t                rd;
  logic   [TBL_PORTS-1:0] beat_ready;
  logic                   rb_valid;
  rbeat_t                 rb;
  cred_t                  cred;
  logic                   lnd_wait;
  logic                   merge;
  logic                   idle;

  // Rows use four line addresses, so that they meet in the merge directory, and carry
  // their sequence tag in the tier ordinal. The other fields are tied off, which lets
  // synthesis drop the registers that only hold them.
  iss_t   iss;
  lbeat_t beat_in[TBL_PORTS];

  for (genvar port = 0; port < TBL_PORTS; port++) begin : g_beat_in
    always_comb begin
      beat_in[port]      = i_beat[port];
      beat_in[port].data = '0;
    end
  end

  always_comb begin
    iss          = '0;
    iss.line     = LINE_ADDR_W'(i_iss.line[ADDR_BITS-1:0]);
    iss.lines    = i_iss.lines;
    iss.port     = i_iss.port;
    iss.meta.ord = ORD_W'(i_iss.meta.ord[TAG_W-1:0]);
  end

  msm_landing #(
      .LANDING_BYTES(LANDING_BYTES)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_iss_valid (i_iss_valid),
      .o_iss_ready (iss_ready),
      .i_iss       (iss),
      .o_rd_valid  (rd_valid),
      .i_rd_ready  (i_rd_ready),
      .o_rd        (rd),
      .i_beat_valid(i_beat_valid),
      .o_beat_ready(beat_ready),
      .i_beat      (beat_in),
      .o_rb_valid  (rb_valid),
      .i_rb_ready  (i_rb_ready),
      .o_rb        (rb),
      .o_cred      (cred),
      .o_wait      (lnd_wait),
      .o_merge     (merge),
      .o_idle      (idle)
  );

  logic                            issue;
  logic                            rd_take;
  logic [TBL_PORTS-1:0]            beat_take;
  logic                            quiet_r;
  logic [BANKS-1:0]                bank_write;

  assign issue = i_iss_valid && iss_ready;
  assign rd_take = rd_valid && i_rd_ready;
  assign beat_take = i_beat_valid & beat_ready;
  assign bank_write = u_dut.wr_valid & ~u_dut.rd_en;

  msm_landing_check #(
      .LINES      (LINES),
      .SLOTS      (SLOTS),
      .BANKS      (BANKS),
      .TAG_W      (TAG_W),
      .DRAIN_BOUND(DRAIN_BOUND)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_issue      (issue),
      .i_issue_lines(iss.lines),
      .i_issue_tag  (i_iss.meta.ord[TAG_W-1:0]),
      .i_alloc_valid(u_dut.alloc_valid),
      .i_alloc_slot (u_dut.alloc_slot),
      .i_alloc_base (u_dut.alloc_base),
      .i_alloc_lines(u_dut.alloc_lines),
      .i_row_line   (u_dut.u_issue.s2_row_r.line),
      .i_row_lines  (u_dut.u_issue.s2_row_r.lines),
      .i_merge_valid(u_dut.merge_valid),
      .i_merge_slot (u_dut.merge_slot),
      .i_push_valid (u_dut.queue_valid),
      .i_push_slot  (u_dut.queue_slot),
      .i_push_base  (u_dut.queue_base),
      .i_push_lines (u_dut.queue_lines),
      .i_free_valid (u_dut.free_valid),
      .i_free_slot  (u_dut.u_slots.free_ptr_r),
      .i_take_valid (u_dut.u_read.head_take),
      .i_take_slot  (u_dut.u_read.head_entry_r.slot),
      .i_bank_write (bank_write),
      .i_write_word (u_dut.wr_word),
      .i_bank_read  (u_dut.rd_en),
      .i_read_word  (u_dut.rd_word),
      .i_read_slot  (u_dut.u_read.row_slot_r),
      .i_done_valid (u_dut.done_valid),
      .i_done_slot  (u_dut.done_slot),
      .i_rb_take    (rb_valid && i_rb_ready),
      .i_rb_tag     (rb.meta.ord[TAG_W-1:0]),
      .i_rb_beat    (rb.beat),
      .i_rb_last    (rb.beat_last),
      .i_cred       (cred),
      .i_quiet      (quiet_r)
  );

  // Reset in the first cycle only. With FROM_QUIET the run starts instead in a quiet
  // cycle (START_QUIET), from any state that the held assumptions of the second cycle
  // and the drain phases already passed allow.
  logic init_r = 1'b1;
  logic second_r = 1'b0;
  logic ok_quiet_phase;

  always_ff @(posedge i_clk) begin
    init_r   <= 1'b0;
    second_r <= init_r;
  end

  // The write queues report room from the second cycle after reset on, and the inputs
  // cannot turn quiet before then.
  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  always_comb begin
    if (init_r && FROM_QUIET) begin
      e_start :
      assume (i_rst_n && quiet_r && 32'(u_check.quiet_r) == START_QUIET && ok_quiet_phase);
    end else if (init_r) begin
      e_reset : assume (!i_rst_n);
    end else begin
      e_run : assume (i_rst_n);
    end
  end

  // scheduler: issues against the credits of its pool, one sequence tag per row
  logic [TAG_W-1:0] iss_tag_r;
  logic             iss_held_r;
  iss_t             iss_held_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_tag_r <= '0;
    end else begin
      iss_tag_r <= iss_tag_r + TAG_W'(issue);
    end
    iss_held_r      <= i_rst_n && i_iss_valid && !iss_ready;
    iss_held_data_r <= i_iss;
  end

  always_comb begin
    if (i_rst_n && i_iss_valid) begin
      e_iss_lines : assume (i_iss.lines != '0 && i_iss.lines <= ROW_LINES_W'(MAX_ROW_LINES));
      e_iss_credit :
      assume ((RING_W + 2)'(i_iss.lines) + u_check.lines_out_r <= (RING_W + 2)'(POOL_LINES)
              && u_check.slots_out_r < (RING_W + 2)'(POOL_SLOTS)
              && u_check.readers_out_r < (RING_W + 2)'(POOL_SLOTS));
      e_iss_tag : assume (i_iss.meta.ord[TAG_W-1:0] == iss_tag_r);
    end
    if (i_rst_n && iss_held_r) begin
      e_iss_stable :
      assume (i_iss_valid && i_iss.line[ADDR_BITS-1:0] == iss_held_data_r.line[ADDR_BITS-1:0]
              && i_iss.lines == iss_held_data_r.lines && i_iss.port == iss_held_data_r.port
              && i_iss.meta.ord[TAG_W-1:0] == iss_held_data_r.meta.ord[TAG_W-1:0]);
    end
  end

  // read engine: one burst per request, beats in order on the request's port
  logic [SLOTS-1:0]                  rde_pending_r;
  logic [SLOTS-1:0][     RING_W-1:0] rde_ring_r;
  logic [SLOTS-1:0][ROW_LINES_W-1:0] rde_lines_r;
  logic [SLOTS-1:0][ROW_LINES_W-1:0] rde_count_r;
  logic [SLOTS-1:0]                  rde_port_r;
  logic [TBL_PORTS-1:0]              beat_held_r;
  lbeat_t                            beat_held_data_r [TBL_PORTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rde_pending_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int port = 0; port < TBL_PORTS; port++) begin
          if (beat_take[port] && i_beat[port].slot == LND_SLOT_W'(slot)) begin
            rde_count_r[slot] <= rde_count_r[slot] + 1'b1;
            if (i_beat[port].last) begin
              rde_pending_r[slot] <= 1'b0;
            end
          end
        end
        if (rd_take && rd.slot == LND_SLOT_W'(slot)) begin
          rde_pending_r[slot] <= 1'b1;
          rde_ring_r[slot]    <= RING_W'(rd.ring);
          rde_lines_r[slot]   <= rd.lines;
          rde_count_r[slot]   <= '0;
          rde_port_r[slot]    <= rd.port;
        end
      end
    end
    for (int port = 0; port < TBL_PORTS; port++) begin
      beat_held_r[port]      <= i_rst_n && i_beat_valid[port] && !beat_ready[port];
      beat_held_data_r[port] <= i_beat[port];
    end
  end

  logic [TBL_PORTS-1:0] port_busy;

  always_comb begin
    for (int port = 0; port < TBL_PORTS; port++) begin
      port_busy[port] = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (rde_pending_r[slot] && rde_port_r[slot] == 1'(port)) begin
          port_busy[port] = 1'b1;
        end
      end
    end
  end

  for (genvar port = 0; port < TBL_PORTS; port++) begin : g_rde_port
    lbeat_t              beat;
    logic   [SLOT_W-1:0] slot;

    assign beat = i_beat[port];
    assign slot = SLOT_W'(beat.slot);

    always_comb begin
      if (i_rst_n && i_beat_valid[port]) begin
        e_beat_legal :
        assume (beat.slot < LND_SLOT_W'(SLOTS) && rde_pending_r[slot]
                && rde_port_r[slot] == 1'(port)
                && beat.ring == LND_LINE_W'(rde_ring_r[slot] + RING_W'(rde_count_r[slot]))
                && beat.last == (rde_count_r[slot] == rde_lines_r[slot] - 1'b1));
      end
      if (i_rst_n && beat_held_r[port]) begin
        e_beat_stable :
        assume (i_beat_valid[port] && beat.slot == beat_held_data_r[port].slot
                && beat.ring == beat_held_data_r[port].ring
                && beat.last == beat_held_data_r[port].last
                && beat.err == beat_held_data_r[port].err);
      end
      if (i_rst_n && quiet_r) begin
        e_quiet_beat : assume (!port_busy[port] || i_beat_valid[port]);
      end
    end
  end

  // quiet: from a free choice on, no issue and every other input serves the unit at once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= 1'b0;
    end else if (i_go_quiet && !(i_iss_valid && !iss_ready) && !(i_beat_valid & ~beat_ready)) begin
      quiet_r <= 1'b1;
    end
  end

  always_comb begin
    if (i_rst_n && quiet_r) begin
      e_quiet : assume (!i_iss_valid && i_rd_ready && i_rb_ready);
    end
  end

  // shadow views of the unit's queues
  typedef struct packed {
    row_meta_t              meta;
    logic [SLOT_W-1:0]      slot;
    logic [RING_W-1:0]      base;
    logic [ROW_LINES_W-1:0] lines;
  } reader_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [RING_W:0]        base;
    logic [ROW_LINES_W-1:0] lines;
  } slot_entry_t;

  logic    [SLOT_W-1:0]  queue_rd_ptr;
  logic    [SLOT_W+1:0]  queue_count;
  reader_t               queue_word   [SLOTS];
  logic    [SLOTS-1:0]   queue_live;
  logic    [       1:0]  out_rd_ptr;
  logic    [       3:0]  out_count;
  rbeat_t                out_word     [OUT_DEPTH];
  logic    [OUT_DEPTH-1:0] out_live;
  logic    [       1:0]  rdq_rd_ptr;
  logic    [       3:0]  rdq_count;
  rd_req_t               rdq_word     [RD_DEPTH];
  logic    [RD_DEPTH-1:0] rdq_live;

  assign queue_rd_ptr = u_dut.u_read.u_reader_queue.g_flops.rd_ptr_r;
  assign queue_count  = (SLOT_W + 2)'(u_dut.u_read.u_reader_queue.g_flops.count_r);
  assign out_rd_ptr   = u_dut.u_read.u_out_fifo.g_flops.rd_ptr_r;
  assign out_count    = 4'(u_dut.u_read.u_out_fifo.g_flops.count_r);
  assign rdq_rd_ptr   = u_dut.u_issue.u_rd_fifo.g_flops.rd_ptr_r;
  assign rdq_count    = 4'(u_dut.u_issue.u_rd_fifo.g_flops.count_r);

  for (genvar index = 0; index < SLOTS; index++) begin : g_queue_word
    assign queue_word[index] = reader_t'(
        u_dut.u_read.u_reader_queue.g_flops.mem_r[queue_rd_ptr+SLOT_W'(index)]);
    assign queue_live[index] = (SLOT_W + 2)'(index) < queue_count;
  end

  for (genvar index = 0; index < OUT_DEPTH; index++) begin : g_out_word
    logic [2:0] position;

    assign position = 3'(out_rd_ptr) + 3'(index);
    assign out_word[index] = rbeat_t'(u_dut.u_read.u_out_fifo.g_flops.mem_r[
        position >= 3'(OUT_DEPTH) ? 2'(position - 3'(OUT_DEPTH)) : 2'(position)]);
    assign out_live[index] = 4'(index) < out_count;
  end

  for (genvar index = 0; index < RD_DEPTH; index++) begin : g_rdq_word
    assign rdq_word[index] = rd_req_t'(u_dut.u_issue.u_rd_fifo.g_flops.mem_r[rdq_rd_ptr+2'(index)]);
    assign rdq_live[index] = 4'(index) < rdq_count;
  end

  function automatic logic in_span(input logic [RING_W-1:0] line, input logic [RING_W-1:0] base,
                                   input logic [ROW_LINES_W-1:0] lines);
    logic [RING_W-1:0] offset;
    offset = line - base;
    return {1'b0, offset} < (RING_W + 1)'(lines);
  endfunction

  // slot ring: the slot module and the issue stage agree with the shadow
  logic [SLOTS-1:0] ring_live;
  logic [SLOT_W-1:0] newest;
  logic ok_slot_ring;
  logic ok_slot_state;
  logic ok_slot_table;
  logic ok_slot_issue;
  logic ok_slot_shape;

  assign newest = u_check.alloc_seq_r - 1'b1;

  always_comb begin
    ok_slot_ring = u_dut.u_slots.live_r == u_check.live_r
        && u_dut.u_slots.used_r <= (SLOT_W + 1)'(SLOTS)
        && u_dut.u_slots.free_ptr_r == u_check.free_seq_r
        && u_dut.u_issue.alloc_slot_r == u_check.alloc_seq_r
        && u_check.alloc_seq_r == u_check.free_seq_r + SLOT_W'(u_dut.u_slots.used_r);
    for (int slot = 0; slot < SLOTS; slot++) begin
      automatic logic [SLOT_W-1:0] age = SLOT_W'(slot) - u_check.free_seq_r;
      ring_live[slot] = {1'b0, age} < u_dut.u_slots.used_r;
    end
    if (ring_live != u_check.live_r) begin
      ok_slot_ring = 1'b0;
    end
    ok_slot_state = 1'b1;
    ok_slot_table = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      automatic slot_entry_t entry = slot_entry_t'(u_dut.u_issue.u_slot.g_flops.mem_r[slot]);
      if (5'(u_dut.u_slots.readers_r[slot]) != 5'(u_check.refs_r[slot])) begin
        ok_slot_state = 1'b0;
      end
      if (!u_check.live_r[slot] && u_check.refs_r[slot] != '0) begin
        ok_slot_state = 1'b0;
      end
      if (u_check.live_r[slot]
          && (5'(u_dut.u_slots.waiters_r[slot]) != 5'(u_check.merges_r[slot])
              || u_check.merges_r[slot] > 5'(MAX_WAITERS)
              || 5'(u_check.refs_r[slot]) > 5'(u_check.merges_r[slot]) + 5'd1
              || u_check.lines_r[slot] == '0
              || u_check.lines_r[slot] > ROW_LINES_W'(MAX_ROW_LINES)
              || u_check.addr_r[slot] >= LINE_ADDR_W'(1 << ADDR_BITS))) begin
        ok_slot_state = 1'b0;
      end
      if (u_check.live_r[slot]
          && (entry.line != u_check.addr_r[slot] || RING_W'(entry.base) != u_check.base_r[slot]
              || entry.lines != u_check.lines_r[slot]
              || u_dut.u_slots.u_lines.g_flops.mem_r[slot] != u_check.lines_r[slot])) begin
        ok_slot_table = 1'b0;
      end
    end
    if (u_check.live_r[u_check.free_seq_r] && u_dut.u_slots.readers_r[u_check.free_seq_r] == '0
        && u_dut.u_slots.free_lines != u_check.lines_r[u_check.free_seq_r]) begin
      ok_slot_table = 1'b0;
    end
  end

  // the issue stages: rows in flight, the last insert and the slot table read
  slot_entry_t insert_entry;
  slot_entry_t read_entry;

  assign insert_entry = slot_entry_t'(u_dut.u_issue.insert_entry_r);
  assign read_entry   = slot_entry_t'(u_dut.u_issue.slot_rdata);

  always_comb begin
    ok_slot_issue = 1'b1;
    if (u_dut.u_issue.s1_valid_r
        && (u_dut.u_issue.s1_row_r.lines == '0
            || u_dut.u_issue.s1_row_r.lines > ROW_LINES_W'(MAX_ROW_LINES)
            || u_dut.u_issue.s1_row_r.line >= LINE_ADDR_W'(1 << ADDR_BITS))) begin
      ok_slot_issue = 1'b0;
    end
    if (u_dut.u_issue.s2_valid_r
        && (u_dut.u_issue.s2_row_r.lines == '0
            || u_dut.u_issue.s2_row_r.lines > ROW_LINES_W'(MAX_ROW_LINES)
            || u_dut.u_issue.s2_row_r.line >= LINE_ADDR_W'(1 << ADDR_BITS))) begin
      ok_slot_issue = 1'b0;
    end
    if (u_dut.u_issue.insert_valid_r
        && (u_dut.u_issue.insert_slot_r != newest || !u_check.live_r[newest]
            || insert_entry.line != u_check.addr_r[newest]
            || RING_W'(insert_entry.base) != u_check.base_r[newest]
            || insert_entry.lines != u_check.lines_r[newest])) begin
      ok_slot_issue = 1'b0;
    end
    if (u_dut.u_issue.s2_valid_r && u_dut.u_issue.s2_hit_r
        && u_check.live_r[u_dut.u_issue.s2_slot_r]
        && !(u_dut.u_issue.insert_valid_r
             && u_dut.u_issue.insert_slot_r == u_dut.u_issue.s2_slot_r)
        && (read_entry.line != u_check.addr_r[u_dut.u_issue.s2_slot_r]
            || RING_W'(read_entry.base) != u_check.base_r[u_dut.u_issue.s2_slot_r]
            || read_entry.lines != u_check.lines_r[u_dut.u_issue.s2_slot_r])) begin
      ok_slot_issue = 1'b0;
    end
  end

  // the row sizes the ring rests on, a part of the two sets above
  always_comb begin
    ok_slot_shape = !(u_dut.u_issue.s1_valid_r
                      && (u_dut.u_issue.s1_row_r.lines == '0
                          || u_dut.u_issue.s1_row_r.lines > ROW_LINES_W'(MAX_ROW_LINES)))
        && !(u_dut.u_issue.s2_valid_r
             && (u_dut.u_issue.s2_row_r.lines == '0
                 || u_dut.u_issue.s2_row_r.lines > ROW_LINES_W'(MAX_ROW_LINES)));
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (u_check.live_r[slot]
          && (u_check.lines_r[slot] == '0
              || u_check.lines_r[slot] > ROW_LINES_W'(MAX_ROW_LINES))) begin
        ok_slot_shape = 1'b0;
      end
    end
  end

  // line ring: live slots sit back to back from the oldest, in ring positions that carry
  // one bit more than a line number, so that a full ring is told apart from an empty one
  logic [SLOTS-1:0][RING_W:0] position_r;
  logic [RING_W:0]            span;
  logic                       ok_ring_chain;
  logic                       ok_ring_order;
  logic                       ok_ring_pairs;
  logic                       ok_ring_apart;
  logic                       ok_ring_credit;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (u_dut.alloc_valid && u_dut.alloc_slot == SLOT_W'(slot)) begin
        position_r[slot] <= u_dut.u_issue.alloc_line_r;
      end
    end
  end

  assign span = u_dut.u_slots.used_r == '0 ? '0
              : u_dut.u_issue.alloc_line_r - position_r[u_check.free_seq_r];

  // Distances are taken back from the next allocation, so that a free changes none of
  // them and an allocation moves all of them alike.
  always_comb begin
    ok_ring_chain = span <= (RING_W + 1)'(LINES);
    ok_ring_order = 1'b1;
    ok_ring_pairs = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      automatic logic [RING_W:0] back = u_dut.u_issue.alloc_line_r - position_r[slot];
      automatic logic [SLOT_W-1:0] age = SLOT_W'(slot) - u_check.free_seq_r;
      if (u_check.live_r[slot]) begin
        if (RING_W'(position_r[slot]) != u_check.base_r[slot]
            || (SLOT_W'(slot) != newest
                && u_dut.u_issue.alloc_line_r - position_r[SLOT_W'(slot)+1'b1]
                   != back - (RING_W + 1)'(u_check.lines_r[slot]))
            || (SLOT_W'(slot) == newest && back != (RING_W + 1)'(u_check.lines_r[slot]))) begin
          ok_ring_chain = 1'b0;
        end
        if (back < (RING_W + 1)'(u_check.lines_r[slot]) || back > span) begin
          ok_ring_order = 1'b0;
        end
        // an older slot ends before a younger one starts
        for (int other = 0; other < SLOTS; other++) begin
          automatic logic [RING_W:0] other_back = u_dut.u_issue.alloc_line_r - position_r[other];
          automatic logic [SLOT_W-1:0] other_age = SLOT_W'(other) - u_check.free_seq_r;
          if (u_check.live_r[other] && age < other_age
              && {1'b0, other_back} + (RING_W + 2)'(u_check.lines_r[slot]) > {1'b0, back}) begin
            ok_ring_pairs = 1'b0;
          end
        end
      end
    end
    ok_ring_credit = u_check.lines_out_r
        == (RING_W + 2)'(span)
           + (RING_W + 2)'(u_dut.u_issue.s1_valid_r ? u_dut.u_issue.s1_row_r.lines : '0)
           + (RING_W + 2)'(u_dut.u_issue.s2_valid_r ? u_dut.u_issue.s2_row_r.lines : '0)
           + (RING_W + 2)'(u_dut.cred_r.lines)
        && u_check.slots_out_r
           == (RING_W + 2)'(u_dut.u_slots.used_r) + (RING_W + 2)'(u_dut.u_issue.s1_valid_r)
              + (RING_W + 2)'(u_dut.u_issue.s2_valid_r) + (RING_W + 2)'(u_dut.cred_r.slots);
  end

  // no two live slots share a line, which follows from the order above
  always_comb begin
    ok_ring_apart = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int other = 0; other < SLOTS; other++) begin
        if (other != slot && u_check.live_r[slot] && u_check.live_r[other]
            && in_span(u_check.base_r[other], u_check.base_r[slot], u_check.lines_r[slot])) begin
          ok_ring_apart = 1'b0;
        end
      end
    end
  end

  // reader pipeline: walking from the reducer end back to the issue stage, every row and
  // beat matches the rows owed, and each entry points at a live slot
  logic ok_order_walk;
  logic ok_order_rows;
  logic ok_order_refs;

  function automatic logic beat_final(input logic [RBEAT_IDX_W-1:0] beat,
                                      input logic [ROW_LINES_W-1:0] lines);
    return beat == RBEAT_IDX_W'((lines - 1'b1) >> 1);
  endfunction

  always_comb begin
    automatic logic [SLOT_W+1:0] row = '0;
    automatic logic [RBEAT_IDX_W-1:0] beat = u_check.rows_beat_r;
    automatic logic [TAG_W-1:0] tag;
    automatic logic [ROW_LINES_W-1:0] lines;
    ok_order_rows = u_check.rows_count_r <= (SLOT_W + 2)'(SLOTS)
        && u_check.readers_out_r
           == (RING_W + 2)'(u_check.rows_count_r) + (RING_W + 2)'(u_dut.cred_r.readers)
        && (u_check.rows_count_r == '0
            || iss_tag_r == u_check.rows_head.tag + TAG_W'(u_check.rows_count_r))
        && queue_count <= (SLOT_W + 2)'(SLOTS)
        && u_dut.u_read.u_reader_queue.g_flops.wr_ptr_r == queue_rd_ptr + SLOT_W'(queue_count)
        && out_count <= 4'(OUT_DEPTH) && out_rd_ptr < 2'(OUT_DEPTH)
        && u_dut.u_read.u_out_fifo.g_flops.wr_ptr_r < 2'(OUT_DEPTH)
        && 4'(u_dut.u_read.u_out_fifo.g_flops.wr_ptr_r)
           == (4'(out_rd_ptr) + out_count >= 4'(OUT_DEPTH)
               ? 4'(out_rd_ptr) + out_count - 4'(OUT_DEPTH) : 4'(out_rd_ptr) + out_count)
        && out_count + 4'(u_dut.u_read.data_valid_r) <= 4'(OUT_DEPTH);
    for (int index = 0; index < SLOTS; index++) begin
      tag = u_check.rows_r[u_check.rows_head_r+SLOT_W'(index)].tag;
      lines = u_check.rows_r[u_check.rows_head_r+SLOT_W'(index)].lines;
      if ((SLOT_W + 2)'(index) < u_check.rows_count_r
          && (tag != u_check.rows_head.tag + TAG_W'(index) || lines == '0
              || lines > ROW_LINES_W'(MAX_ROW_LINES))) begin
        ok_order_rows = 1'b0;
      end
    end
    ok_order_walk = 1'b1;
    // beats waiting for the reducer
    for (int index = 0; index < OUT_DEPTH; index++) begin
      if (out_live[index]) begin
        tag = u_check.rows_r[u_check.rows_head_r+SLOT_W'(row)].tag;
        lines = u_check.rows_r[u_check.rows_head_r+SLOT_W'(row)].lines;
        if (row >= u_check.rows_count_r || out_word[index].meta.ord[TAG_W-1:0] != tag
            || out_word[index].beat != beat
            || out_word[index].beat_last != beat_final(beat, lines)) begin
          ok_order_walk = 1'b0;
        end
        if (out_word[index].beat_last) begin
          row  = row + 1'b1;
          beat = '0;
        end else begin
          beat = beat + 1'b1;
        end
      end
    end
    // the beat read from the banks last cycle
    if (u_dut.u_read.data_valid_r) begin
      tag = u_check.rows_r[u_check.rows_head_r+SLOT_W'(row)].tag;
      lines = u_check.rows_r[u_check.rows_head_r+SLOT_W'(row)].lines;
      if (row >= u_check.rows_count_r || u_dut.u_read.data_meta_r.ord[TAG_W-1:0] != tag
          || u_dut.u_read.data_beat_r != beat
          || u_dut.u_read.data_last_r != beat_final(beat, lines)) begin
        ok_order_walk = 1'b0;
      end
      if (u_dut.u_read.data_last_r) begin
        row  = row + 1'b1;
        beat = '0;
      end else begin
        beat = beat + 1'b1;
      end
    end
    // the row being read
    if (u_dut.u_read.row_valid_r) begin
      tag = u_check.rows_r[u_check.rows_head_r+SLOT_W'(row)].tag;
      lines = u_check.rows_r[u_check.rows_head_r+SLOT_W'(row)].lines;
      if (row >= u_check.rows_count_r || u_dut.u_read.row_meta_r.ord[TAG_W-1:0] != tag
          || u_dut.u_read.row_beat_r != beat
          || u_dut.u_read.row_beat_r > u_dut.u_read.row_last_beat_r
          || u_dut.u_read.row_last_beat_r != RBEAT_IDX_W'((lines - 1'b1) >> 1)
          || u_dut.u_read.row_odd_r != lines[0]) begin
        ok_order_walk = 1'b0;
      end
      row  = row + 1'b1;
      beat = '0;
    end else if (beat != '0) begin
      ok_order_walk = 1'b0;
    end
    // rows not yet read: head, reader queue, then the issue stages
    if (u_dut.u_read.head_valid_r) begin
      tag = u_check.rows_r[u_check.rows_head_r+SLOT_W'(row)].tag;
      lines = u_check.rows_r[u_check.rows_head_r+SLOT_W'(row)].lines;
      if (row >= u_check.rows_count_r || u_dut.u_read.head_entry_r.meta.ord[TAG_W-1:0] != tag
          || u_dut.u_read.head_entry_r.lines != lines) begin
        ok_order_walk = 1'b0;
      end
      row = row + 1'b1;
    end
    for (int index = 0; index < SLOTS; index++) begin
      if (queue_live[index]) begin
        tag = u_check.rows_r[u_check.rows_head_r+SLOT_W'(row)].tag;
        lines = u_check.rows_r[u_check.rows_head_r+SLOT_W'(row)].lines;
        if (row >= u_check.rows_count_r || queue_word[index].meta.ord[TAG_W-1:0] != tag
            || queue_word[index].lines != lines) begin
          ok_order_walk = 1'b0;
        end
        row = row + 1'b1;
      end
    end
    if (u_dut.u_issue.s2_valid_r) begin
      tag = u_check.rows_r[u_check.rows_head_r+SLOT_W'(row)].tag;
      lines = u_check.rows_r[u_check.rows_head_r+SLOT_W'(row)].lines;
      if (row >= u_check.rows_count_r || u_dut.u_issue.s2_row_r.meta.ord[TAG_W-1:0] != tag
          || u_dut.u_issue.s2_row_r.lines != lines) begin
        ok_order_walk = 1'b0;
      end
      row = row + 1'b1;
    end
    if (u_dut.u_issue.s1_valid_r) begin
      tag = u_check.rows_r[u_check.rows_head_r+SLOT_W'(row)].tag;
      lines = u_check.rows_r[u_check.rows_head_r+SLOT_W'(row)].lines;
      if (row >= u_check.rows_count_r || u_dut.u_issue.s1_row_r.meta.ord[TAG_W-1:0] != tag
          || u_dut.u_issue.s1_row_r.lines != lines) begin
        ok_order_walk = 1'b0;
      end
      row = row + 1'b1;
    end
    if (row != u_check.rows_count_r) begin
      ok_order_walk = 1'b0;
    end
  end

  // reader entries per slot match the outstanding reads, and point into their slot
  logic [SLOTS-1:0][4:0] pipe_refs;

  always_comb begin
    ok_order_refs = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      pipe_refs[slot] = 5'(u_dut.u_read.head_valid_r
                           && u_dut.u_read.head_entry_r.slot == SLOT_W'(slot))
                      + 5'(u_dut.u_read.row_valid_r && u_dut.u_read.row_slot_r == SLOT_W'(slot));
      for (int index = 0; index < SLOTS; index++) begin
        pipe_refs[slot] += 5'(queue_live[index] && queue_word[index].slot == SLOT_W'(slot));
      end
      if (pipe_refs[slot] != 5'(u_check.refs_r[slot])) begin
        ok_order_refs = 1'b0;
      end
    end
    for (int index = 0; index < SLOTS; index++) begin
      if (queue_live[index]
          && (queue_word[index].base != u_check.base_r[queue_word[index].slot]
              || queue_word[index].lines > u_check.lines_r[queue_word[index].slot])) begin
        ok_order_refs = 1'b0;
      end
    end
    if (u_dut.u_read.head_valid_r
        && (u_dut.u_read.head_entry_r.base != u_check.base_r[u_dut.u_read.head_entry_r.slot]
            || u_dut.u_read.head_entry_r.lines
               > u_check.lines_r[u_dut.u_read.head_entry_r.slot])) begin
      ok_order_refs = 1'b0;
    end
    if (u_dut.u_read.row_valid_r
        && (u_dut.u_read.row_line_r
            != u_check.base_r[u_dut.u_read.row_slot_r] + RING_W'({u_dut.u_read.row_beat_r, 1'b0})
            || ROW_LINES_W'({u_dut.u_read.row_last_beat_r, 1'b0}) + 2'd2
               - ROW_LINES_W'(u_dut.u_read.row_odd_r)
               > u_check.lines_r[u_dut.u_read.row_slot_r])) begin
      ok_order_refs = 1'b0;
    end
  end

  // landing: each line of a live slot is requested, then arrives, is queued for its bank
  // and lands, in that order, and a slot is taken by its first reader only once landed
  logic [SLOTS-1:0]  taken_r;
  logic [SLOTS-1:0]  slot_requested;
  logic [SLOTS-1:0]  slot_delivered;
  logic [LINES-1:0]  line_arrived;
  logic [LINES-1:0]  line_queued;
  logic [LINES-1:0]  line_written;
  logic [LINES-1:0]  line_clearing;
  logic [BANKS-1:0]  ok_land_queue;
  logic [BANKS-1:0][2:0] wq_count;
  logic              ok_land_request;
  logic              ok_land_lines;
  logic              ok_land_arrival;
  logic              ok_land_beats;
  logic              ok_land_written;
  logic              ok_land_clear;
  logic              ok_land_taken;
  logic              ok_land_reader;
  logic [SLOTS-1:0]  slot_landed;
  logic [LINES-1:0]  arrival_ok;
  logic [LINES-1:0]  beats_ok;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!i_rst_n || (u_dut.alloc_valid && u_dut.alloc_slot == SLOT_W'(slot))) begin
        taken_r[slot] <= 1'b0;
      end else if (u_dut.u_read.head_take && u_dut.u_read.head_entry_r.slot == SLOT_W'(slot)) begin
        taken_r[slot] <= 1'b1;
      end
    end
  end

  // lines whose beat has been taken since their allocation
  logic [LINES-1:0] arrived_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrived_r <= '0;
    end else begin
      for (int port = 0; port < TBL_PORTS; port++) begin
        if (beat_take[port]) begin
          arrived_r[RING_W'(i_beat[port].ring)] <= 1'b1;
        end
      end
      if (u_dut.alloc_valid) begin
        for (int offset = 0; offset < MAX_ROW_LINES; offset++) begin
          if (ROW_LINES_W'(offset) < u_dut.alloc_lines) begin
            arrived_r[u_dut.alloc_base+RING_W'(offset)] <= 1'b0;
          end
        end
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_wq
    typedef struct packed {
      logic [WORD_W-1:0] word;
      logic [LINE_W-1:0] data;
    } wq_word_t;

    wq_word_t                entry  [WQ_DEPTH];
    logic     [WQ_DEPTH-1:0] live;
    logic     [         1:0] rd_ptr;
    logic     [         2:0] count;

    assign rd_ptr = u_dut.u_write.g_bank[bank].rd_ptr_r;
    assign count  = u_dut.u_write.g_bank[bank].count_r;
    assign wq_count[bank] = count;

    for (genvar index = 0; index < WQ_DEPTH; index++) begin : g_entry
      assign entry[index] = wq_word_t'(u_dut.u_write.g_bank[bank].mem_r[rd_ptr+2'(index)]);
      assign live[index]  = 3'(index) < count;
    end

    always_comb begin
      ok_land_queue[bank] = count <= 3'(WQ_DEPTH)
          && u_dut.u_write.g_bank[bank].wr_ptr_r == rd_ptr + 2'(count)
          && (!u_dut.u_write.g_bank[bank].bank_room_r || count <= 3'(WQ_DEPTH - 2))
          && (!run_r || u_dut.u_write.g_bank[bank].bank_room_r || count > 3'(WQ_DEPTH - 2))
          && (!quiet_r || run_r);
      for (int index = 0; index < WQ_DEPTH; index++) begin
        for (int other = index + 1; other < WQ_DEPTH; other++) begin
          if (live[index] && live[other] && entry[index].word == entry[other].word) begin
            ok_land_queue[bank] = 1'b0;
          end
        end
      end
    end

    for (genvar word = 0; word < WORDS; word++) begin : g_word
      always_comb begin
        line_queued[word*BANKS+bank] = 1'b0;
        for (int index = 0; index < WQ_DEPTH; index++) begin
          if (live[index] && entry[index].word == WORD_W'(word)) begin
            line_queued[word*BANKS+bank] = 1'b1;
          end
        end
      end
      assign line_written[word*BANKS+bank] = u_dut.u_write.g_bank[bank].bank_written_r[word];
    end
  end

  // the head row's bank words, as the span unit computes them
  logic [BANKS-1:0][WORD_W-1:0] head_span_word0;
  logic [BANKS-1:0][WORD_W-1:0] head_span_word1;
  logic [BANKS-1:0]             head_span_use0;
  logic [BANKS-1:0]             head_span_use1;

  msm_landing_span #(
      .LINES(LINES),
      .BANKS(BANKS)
  ) u_head_span (
      .i_base (u_dut.u_read.head_entry_r.base),
      .i_lines(u_dut.u_read.head_entry_r.lines),
      .o_word0(head_span_word0),
      .o_word1(head_span_word1),
      .o_use0 (head_span_use0),
      .o_use1 (head_span_use1)
  );

  // the live slot holding each line, and no line held twice
  logic [LINES-1:0][SLOTS-1:0]  line_holders;
  logic [LINES-1:0]             line_owned;
  logic [LINES-1:0][SLOT_W-1:0] line_owner;
  logic                         ok_ring_single;

  always_comb begin
    ok_ring_single = 1'b1;
    for (int line = 0; line < LINES; line++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        line_holders[line][slot] = u_check.live_r[slot]
            && in_span(RING_W'(line), u_check.base_r[slot], u_check.lines_r[slot]);
      end
      if ((line_holders[line] & (line_holders[line] - 1'b1)) != '0) begin
        ok_ring_single = 1'b0;
      end
    end
  end

  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      line_owned[line] = 1'b0;
      line_owner[line] = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (line_holders[line][slot]) begin
          line_owned[line] = 1'b1;
          line_owner[line] = SLOT_W'(slot);
        end
      end
    end
  end

  always_comb begin
    // requests: each live slot is queued for the read engine, in flight there, or delivered
    ok_land_request = u_dut.u_issue.u_rd_fifo.g_flops.wr_ptr_r == rdq_rd_ptr + 2'(rdq_count)
        && 32'(rdq_count) + 32'(u_dut.u_issue.s1_valid_r) + 32'(u_dut.u_issue.s2_valid_r) <= 4
        && (!u_dut.u_issue.iss_ready_r
            || 32'(rdq_count) + 32'(u_dut.u_issue.s1_valid_r) + 32'(u_dut.u_issue.s2_valid_r) <= 3);
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_requested[slot] = 1'b0;
      for (int index = 0; index < RD_DEPTH; index++) begin
        if (rdq_live[index] && rdq_word[index].slot == LND_SLOT_W'(slot)) begin
          slot_requested[slot] = 1'b1;
        end
      end
      slot_delivered[slot] = !slot_requested[slot] && !rde_pending_r[slot];
      if (u_check.live_r[slot]) begin
        if ((slot_requested[slot] && rde_pending_r[slot])
            || (!slot_requested[slot]
                && (rde_ring_r[slot] != u_check.base_r[slot]
                    || rde_lines_r[slot] != u_check.lines_r[slot]
                    || rde_count_r[slot] > u_check.lines_r[slot]
                    || (rde_pending_r[slot] && rde_count_r[slot] == u_check.lines_r[slot])
                    || (!rde_pending_r[slot] && rde_count_r[slot] != u_check.lines_r[slot])))) begin
          ok_land_request = 1'b0;
        end
      end else if (slot_requested[slot] || rde_pending_r[slot]) begin
        ok_land_request = 1'b0;
      end
    end
    for (int index = 0; index < RD_DEPTH; index++) begin
      if (rdq_live[index]
          && (rdq_word[index].slot >= LND_SLOT_W'(SLOTS)
              || !u_check.live_r[SLOT_W'(rdq_word[index].slot)]
              || rdq_word[index].ring >= LND_LINE_W'(LINES)
              || RING_W'(rdq_word[index].ring) != u_check.base_r[SLOT_W'(rdq_word[index].slot)]
              || rdq_word[index].lines != u_check.lines_r[SLOT_W'(rdq_word[index].slot)])) begin
        ok_land_request = 1'b0;
      end
      for (int other = index + 1; other < RD_DEPTH; other++) begin
        if (rdq_live[index] && rdq_live[other] && rdq_word[index].slot == rdq_word[other].slot) begin
          ok_land_request = 1'b0;
        end
      end
    end
    // lines: an arrived line is queued or written, never both; a cleared line is empty
    ok_land_written = 1'b1;
    for (int line = 0; line < LINES; line++) begin
      automatic logic [SLOT_W-1:0] owner = line_owner[line];
      line_arrived[line] = line_owned[line] && !slot_requested[owner]
          && {1'b0, RING_W'(RING_W'(line) - u_check.base_r[owner])}
             < (RING_W + 1)'(rde_count_r[owner]);
      line_clearing[line] = u_dut.u_write.clear_valid_r &&
          in_span(RING_W'(line), u_dut.u_write.clear_base_r, u_dut.u_write.clear_lines_r);
      arrival_ok[line] = !line_queued[line];
      beats_ok[line] = 1'b1;
      if (line_owned[line]) begin
        arrival_ok[line] = arrived_r[line] == (line_queued[line] || u_check.landed_r[line])
            && !(line_queued[line] && u_check.landed_r[line]);
        beats_ok[line] = arrived_r[line] == line_arrived[line];
        if ((!line_clearing[line] && line_written[line] != u_check.landed_r[line])
            || (line_clearing[line] && u_check.landed_r[line])) begin
          ok_land_written = 1'b0;
        end
      end
    end
    ok_land_arrival = &arrival_ok;
    ok_land_beats = &beats_ok;
    ok_land_clear = !(u_dut.u_write.clear_valid_r
                      && (u_dut.u_write.clear_slot_r != newest || !u_check.live_r[newest]
                          || !slot_requested[newest]
                          || u_dut.u_write.clear_base_r != u_check.base_r[newest]
                          || u_dut.u_write.clear_lines_r != u_check.lines_r[newest]));
    ok_land_lines = ok_land_arrival && ok_land_beats && ok_land_written && ok_land_clear;
    // readers: a slot is taken by its first reader, which checks every line
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_landed[slot] = u_check.slot_landed(SLOT_W'(slot));
    end
    ok_land_taken = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (u_check.live_r[slot] && ((taken_r[slot] && (!slot_landed[slot] || slot_requested[slot]))
                                   || (!taken_r[slot] && u_check.refs_r[slot] == '0))) begin
        ok_land_taken = 1'b0;
      end
    end
    ok_land_reader = 1'b1;
    if (u_dut.u_read.head_valid_r
        && ((u_dut.u_write.clear_valid_r
             && u_dut.u_read.head_entry_r.slot == u_dut.u_write.clear_slot_r)
            || u_dut.u_read.head_entry_r.lines == '0
            || (!taken_r[u_dut.u_read.head_entry_r.slot]
                && u_dut.u_read.head_entry_r.lines
                   != u_check.lines_r[u_dut.u_read.head_entry_r.slot])
            || u_dut.u_read.head_word0_r != head_span_word0
            || u_dut.u_read.head_word1_r != head_span_word1
            || u_dut.u_read.head_use0_r != head_span_use0
            || u_dut.u_read.head_use1_r != head_span_use1)) begin
      ok_land_reader = 1'b0;
    end
    for (int index = 0; index < SLOTS; index++) begin
      automatic logic first = queue_live[index] && !taken_r[queue_word[index].slot]
          && !(u_dut.u_read.head_valid_r
               && u_dut.u_read.head_entry_r.slot == queue_word[index].slot);
      for (int older = 0; older < index; older++) begin
        if (queue_word[older].slot == queue_word[index].slot) begin
          first = 1'b0;
        end
      end
      if (queue_live[index] && (queue_word[index].lines == '0
                                || (first && queue_word[index].lines
                                             != u_check.lines_r[queue_word[index].slot]))) begin
        ok_land_reader = 1'b0;
      end
    end
    if (u_dut.u_read.row_valid_r && !taken_r[u_dut.u_read.row_slot_r]) begin
      ok_land_reader = 1'b0;
    end
  end

  // Work left, weighted so that every quiet cycle removes at least one unit: a line at
  // the read engine costs more than one in a write queue, a beat still to read more than
  // one in the output queue, and a row in the issue stages covers all it can cause. The
  // sum is kept wide enough that it cannot wrap, whatever the fields hold.
  localparam int WORK_W = 12;

  function automatic logic [WORK_W-1:0] row_work(input logic [ROW_LINES_W-1:0] lines);
    return WORK_W'(6) + WORK_W'(4) * WORK_W'((lines + 1'b1) >> 1) + WORK_W'(2) * WORK_W'(lines);
  endfunction

  function automatic logic [WORK_W-1:0] read_work(input logic [ROW_LINES_W-1:0] lines);
    return WORK_W'(4) * WORK_W'((lines + 1'b1) >> 1);
  endfunction

  logic [WORK_W-1:0] work;
  logic              ok_drain_bound;
  logic              ok_drain_step;
  logic              ok_drain_done;

  always_comb begin
    work = '0;
    if (u_dut.u_issue.s1_valid_r) begin
      work += row_work(u_dut.u_issue.s1_row_r.lines) + 1'b1;
    end
    if (u_dut.u_issue.s2_valid_r) begin
      work += row_work(u_dut.u_issue.s2_row_r.lines);
    end
    work += WORK_W'(rdq_count);
    for (int slot = 0; slot < SLOTS; slot++) begin
      work += WORK_W'(2) * WORK_W'(u_check.live_r[slot]);
    end
    for (int line = 0; line < LINES; line++) begin
      work += WORK_W'(2) * WORK_W'(line_owned[line] && !line_arrived[line])
            + WORK_W'(line_queued[line]);
    end
    for (int index = 0; index < SLOTS; index++) begin
      if (queue_live[index]) begin
        work += WORK_W'(2) + read_work(queue_word[index].lines);
      end
    end
    if (u_dut.u_read.head_valid_r) begin
      work += WORK_W'(1) + read_work(u_dut.u_read.head_entry_r.lines);
    end
    if (u_dut.u_read.row_valid_r) begin
      work += WORK_W'(4) * WORK_W'(u_dut.u_read.row_last_beat_r - u_dut.u_read.row_beat_r + 1'b1);
    end
    if (u_dut.u_read.data_valid_r) begin
      work += WORK_W'(3);
    end
    work += WORK_W'(2) * WORK_W'(out_count);
    if (u_dut.cred_r != '0) begin
      work += WORK_W'(1);
    end
    ok_drain_bound = work <= WORK_W'(DRAIN_BOUND);
    // once quiet, the work left bounds the cycles left
    ok_drain_step = !quiet_r || work == '0
        || WORK_W'(u_check.quiet_r) + work <= WORK_W'(DRAIN_BOUND);
    ok_drain_done = work != '0
        || (u_check.lines_out_r == '0 && u_check.slots_out_r == '0
            && u_check.readers_out_r == '0);
  end

  // Reduced pool: the credits held stay within the pool. Once quiet, the drain passes
  // three points in turn: the rows have left the issue stages and their requests have
  // gone to the read engine, every line has been delivered, and every line is written.
  logic ok_credit_pool;
  logic ok_quiet_request;
  logic ok_quiet_beats;
  logic ok_quiet_written;

  always_comb begin
    ok_credit_pool = u_check.lines_out_r <= (RING_W + 2)'(POOL_LINES)
        && u_check.slots_out_r <= (RING_W + 2)'(POOL_SLOTS)
        && u_check.readers_out_r <= (RING_W + 2)'(POOL_SLOTS);
    ok_quiet_request = 32'(u_check.quiet_r) < PHASE_REQUEST
        || (!u_dut.u_issue.s1_valid_r && !u_dut.u_issue.s2_valid_r && rdq_count == '0
            && (queue_count == '0 || u_dut.u_read.head_valid_r));
    ok_quiet_beats = 32'(u_check.quiet_r) < PHASE_BEATS || rde_pending_r == '0;
    ok_quiet_written = 32'(u_check.quiet_r) < PHASE_WRITTEN || u_dut.write_idle;
    ok_quiet_phase = ok_quiet_request && ok_quiet_beats && ok_quiet_written;
  end

  // Each property is proved assuming the properties it rests on held in all earlier
  // cycles, which is sound by induction over time: the first cycle in which any of them
  // fails would contradict its own proof. A task drops the assumptions it does not need.
  // Some tasks also assume helpers of the same cycle. Those helpers are ranked below the
  // property in landing.sby and never rest on it in the same cycle, so the argument
  // still holds for the lowest-ranked property that fails first. A run from a quiet
  // cycle assumes them of its start state only, since the drain checks rest on no more.
  localparam int HELD = 37;

  logic [HELD-1:0] held_ok;
  logic [HELD-1:0] held_r;

  assign held_ok = {
      u_check.ok_alloc_slot,
      u_check.ok_alloc_lines,
      u_check.ok_free,
      u_check.ok_push,
      u_check.ok_waiters,
      u_check.ok_done,
      u_check.ok_take,
      u_check.ok_read,
      u_check.ok_write,
      u_check.ok_order,
      u_check.ok_credits,
      u_check.ok_drain,
      ok_slot_ring,
      ok_slot_state,
      ok_slot_table,
      ok_slot_issue,
      ok_slot_shape,
      ok_ring_chain,
      ok_ring_order,
      ok_ring_pairs,
      ok_ring_apart,
      ok_ring_credit,
      ok_order_rows,
      ok_order_walk,
      ok_order_refs,
      ok_land_queue == '1,
      ok_land_request,
      ok_land_lines,
      ok_land_arrival,
      ok_land_beats,
      ok_land_written,
      ok_land_clear,
      ok_land_taken,
      ok_land_reader,
      ok_drain_bound,
      ok_drain_step,
      ok_drain_done
  };

  always_ff @(posedge i_clk) begin
    held_r <= {HELD{!i_rst_n}} | held_ok;
  end

  always_comb begin
    if (!init_r && (!FROM_QUIET || second_r)) begin
      held_alloc_slot : assume (held_r[36]);
      held_alloc_lines : assume (held_r[35]);
      held_free : assume (held_r[34]);
      held_push : assume (held_r[33]);
      held_waiters : assume (held_r[32]);
      held_done : assume (held_r[31]);
      held_take : assume (held_r[30]);
      held_read : assume (held_r[29]);
      held_write : assume (held_r[28]);
      held_order : assume (held_r[27]);
      held_credits : assume (held_r[26]);
      held_drain : assume (held_r[25]);
      held_slot_ring : assume (held_r[24]);
      held_slot_state : assume (held_r[23]);
      held_slot_table : assume (held_r[22]);
      held_slot_issue : assume (held_r[21]);
      held_slot_shape : assume (held_r[20]);
      held_ring_chain : assume (held_r[19]);
      held_ring_order : assume (held_r[18]);
      held_ring_pairs : assume (held_r[17]);
      held_ring_apart : assume (held_r[16]);
      held_ring_credit : assume (held_r[15]);
      held_order_rows : assume (held_r[14]);
      held_order_walk : assume (held_r[13]);
      held_order_refs : assume (held_r[12]);
      held_land_queue : assume (held_r[11]);
      held_land_request : assume (held_r[10]);
      held_land_lines : assume (held_r[9]);
      held_land_arrival : assume (held_r[8]);
      held_land_beats : assume (held_r[7]);
      held_land_written : assume (held_r[6]);
      held_land_clear : assume (held_r[5]);
      held_land_taken : assume (held_r[4]);
      held_land_reader : assume (held_r[3]);
      held_drain_bound : assume (held_r[2]);
      held_drain_step : assume (held_r[1]);
      held_drain_done : assume (held_r[0]);
    end
  end

  // The checker's properties are asserted again here in the same cycle as the helpers,
  // because a clocked assertion checks the value of the cycle before, which the held
  // assumptions of other properties already cover.
  always_comb begin
    if (i_rst_n) begin
      p_alloc_slot : assert (u_check.ok_alloc_slot);
      p_alloc_lines : assert (u_check.ok_alloc_lines);
      p_free : assert (u_check.ok_free);
      p_push : assert (u_check.ok_push);
      p_waiters : assert (u_check.ok_waiters);
      p_done : assert (u_check.ok_done);
      p_take : assert (u_check.ok_take);
      p_read : assert (u_check.ok_read);
      p_write : assert (u_check.ok_write);
      p_order : assert (u_check.ok_order);
      p_credits : assert (u_check.ok_credits);
      p_drain : assert (u_check.ok_drain);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      h_slot_ring : assert (ok_slot_ring);
      h_slot_state : assert (ok_slot_state);
      h_slot_table : assert (ok_slot_table);
      h_slot_issue : assert (ok_slot_issue);
      h_slot_shape : assert (ok_slot_shape);
      h_ring_chain : assert (ok_ring_chain);
      h_ring_order : assert (ok_ring_order);
      h_ring_pairs : assert (ok_ring_pairs);
      h_ring_apart : assert (ok_ring_apart);
      h_ring_single : assert (ok_ring_single);
      h_ring_credit : assert (ok_ring_credit);
      h_order_rows : assert (ok_order_rows);
      h_order_walk : assert (ok_order_walk);
      h_order_refs : assert (ok_order_refs);
      h_land_queue : assert (ok_land_queue == '1);
      h_land_request : assert (ok_land_request);
      h_land_lines : assert (ok_land_lines);
      h_land_arrival : assert (ok_land_arrival);
      h_land_beats : assert (ok_land_beats);
      h_land_written : assert (ok_land_written);
      h_land_clear : assert (ok_land_clear);
      h_land_taken : assert (ok_land_taken);
      h_land_reader : assert (ok_land_reader);
      h_drain_bound : assert (ok_drain_bound);
      h_drain_step : assert (ok_drain_step);
      h_drain_done : assert (ok_drain_done);
      h_credit_pool : assert (ok_credit_pool);
    end
  end

  always_comb begin
    if (i_rst_n && quiet_r) begin
      h_quiet_request : assert (ok_quiet_request);
      h_quiet_beats : assert (ok_quiet_beats);
      h_quiet_written : assert (ok_quiet_written);
    end
  end

  // The two slowest line invariants again in parts, each proved by a task of its own that
  // assumes the whole invariant in the cycles before.
  localparam int LINE_PART = LINES / 4;

  always_comb begin
    if (i_rst_n) begin
      h_beats_0 : assert (&beats_ok[0*LINE_PART+:LINE_PART]);
      h_beats_1 : assert (&beats_ok[1*LINE_PART+:LINE_PART]);
      h_beats_2 : assert (&beats_ok[2*LINE_PART+:LINE_PART]);
      h_beats_3 : assert (&beats_ok[3*LINE_PART+:LINE_PART]);
      h_arrival_0 : assert (&arrival_ok[0*LINE_PART+:LINE_PART]);
      h_arrival_1 : assert (&arrival_ok[1*LINE_PART+:LINE_PART]);
      h_arrival_2 : assert (&arrival_ok[2*LINE_PART+:LINE_PART]);
      h_arrival_3 : assert (&arrival_ok[3*LINE_PART+:LINE_PART]);
    end
  end

  // reachability of the states the proofs are about
  c_ring_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) span == (RING_W + 1)'(LINES));
  c_slots_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.u_slots.used_r == 4'(SLOTS));
  c_second_waiter :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    u_dut.merge_valid && u_check.merges_r[u_dut.merge_slot] == 5'd1);
  c_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.rd_en != '0);
  c_quiet_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    u_check.quiet_r == 10'd4 && u_check.readers_out_r != '0);
  c_drain_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    u_check.quiet_r == 10'(DRAIN_BOUND - 1)
    && (u_check.lines_out_r != '0 || u_check.slots_out_r != '0 || u_check.readers_out_r != '0));
  c_drain_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_check.quiet_r == 10'(DRAIN_BOUND));

endmodule
