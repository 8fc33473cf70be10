module msm_landing_check
  import msm_pkg::*;
#(
    parameter int LINES = 1024,
    parameter int SLOTS = LINES / 4,
    parameter int BANKS = 8,
    parameter int TAG_W = ORD_W,
    parameter int DRAIN_BOUND = 64,
    parameter int RING_W = $clog2(LINES),
    parameter int SLOT_W = $clog2(SLOTS),
    parameter int BANK_SEL_W = $clog2(BANKS),
    parameter int WORD_W = RING_W - BANK_SEL_W
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic                                  i_issue,
    input logic       [   ROW_LINES_W-1:0]       i_issue_lines,
    input logic       [         TAG_W-1:0]       i_issue_tag,
    input logic                                  i_alloc_valid,
    input logic       [        SLOT_W-1:0]       i_alloc_slot,
    input logic       [        RING_W-1:0]       i_alloc_base,
    input logic       [   ROW_LINES_W-1:0]       i_alloc_lines,
    input logic       [   LINE_ADDR_W-1:0]       i_row_line,
    input logic       [   ROW_LINES_W-1:0]       i_row_lines,
    input logic                                  i_merge_valid,
    input logic       [        SLOT_W-1:0]       i_merge_slot,
    input logic                                  i_push_valid,
    input logic       [        SLOT_W-1:0]       i_push_slot,
    input logic       [        RING_W-1:0]       i_push_base,
    input logic       [   ROW_LINES_W-1:0]       i_push_lines,
    input logic                                  i_free_valid,
    input logic       [        SLOT_W-1:0]       i_free_slot,
    input logic                                  i_take_valid,
    input logic       [        SLOT_W-1:0]       i_take_slot,
    input logic       [         BANKS-1:0]       i_bank_write,
    input logic       [         BANKS-1:0][WORD_W-1:0] i_write_word,
    input logic       [         BANKS-1:0]       i_bank_read,
    input logic       [         BANKS-1:0][WORD_W-1:0] i_read_word,
    input logic       [        SLOT_W-1:0]       i_read_slot,
    input logic                                  i_done_valid,
    input logic       [        SLOT_W-1:0]       i_done_slot,
    input logic                                  i_rb_take,
    input logic       [         TAG_W-1:0]       i_rb_tag,
    input logic       [   RBEAT_IDX_W-1:0]       i_rb_beat,
    input logic                                  i_rb_last,
    input cred_t                                 i_cred,
    input logic                                  i_quiet
);

  localparam int REFS_W = $clog2(MAX_WAITERS + 2) + 1;
  localparam int MERGES_W = $clog2(MAX_WAITERS + 1) + 1;
  localparam int OUT_W = RING_W + 2;
  localparam int ROWS_W = SLOT_W + 2;
  localparam int DRAIN_W = $clog2(DRAIN_BOUND + 1);

  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [ROW_LINES_W-1:0] lines;
  } row_t;

  // slot shadow, written at allocation
  logic [SLOTS-1:0]                  live_r;
  logic [SLOTS-1:0][     RING_W-1:0] base_r;
  logic [SLOTS-1:0][ROW_LINES_W-1:0] lines_r;
  logic [SLOTS-1:0][LINE_ADDR_W-1:0] addr_r;
  logic [SLOTS-1:0][   MERGES_W-1:0] merges_r;
  logic [SLOTS-1:0][     REFS_W-1:0] refs_r;
  logic [SLOT_W-1:0]                 alloc_seq_r;
  logic [SLOT_W-1:0]                 free_seq_r;

  // lines written to their bank since the allocation
  logic [LINES-1:0]                  landed_r;

  // rows owed to the reducer, in issue order
  row_t                              rows_r        [SLOTS];
  logic [SLOT_W-1:0]                 rows_head_r;
  logic [ROWS_W-1:0]                 rows_count_r;
  logic [RBEAT_IDX_W-1:0]            rows_beat_r;
  row_t                              rows_head;

  // credits held by the unit
  logic [OUT_W-1:0]                  lines_out_r;
  logic [OUT_W-1:0]                  slots_out_r;
  logic [OUT_W-1:0]                  readers_out_r;
  logic [OUT_W-1:0]                  lines_out_nxt;
  logic [OUT_W-1:0]                  slots_out_nxt;
  logic [OUT_W-1:0]                  readers_out_nxt;
  logic [DRAIN_W-1:0]                quiet_r;

  logic                              take_landed;
  logic                              read_landed;
  logic [BANKS-1:0]                  read_owned;
  logic [BANKS-1:0]                  write_fresh;
  logic                              alloc_apart;

  function automatic logic in_span(input logic [RING_W-1:0] line, input logic [RING_W-1:0] base,
                                   input logic [ROW_LINES_W-1:0] lines);
    logic [RING_W-1:0] offset;
    offset = line - base;
    return {1'b0, offset} < (RING_W + 1)'(lines);
  endfunction

  // every line of the slot has landed
  function automatic logic slot_landed(input logic [SLOT_W-1:0] slot);
    logic landed;
    landed = 1'b1;
    for (int offset = 0; offset < MAX_ROW_LINES; offset++) begin
      if (ROW_LINES_W'(offset) < lines_r[slot] && !landed_r[base_r[slot]+RING_W'(offset)]) begin
        landed = 1'b0;
      end
    end
    return landed;
  endfunction

  assign take_landed = slot_landed(i_take_slot);
  assign read_landed = slot_landed(i_read_slot);

  // a fresh row's lines overlap no live slot
  always_comb begin
    alloc_apart = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (live_r[slot] && (in_span(i_alloc_base, base_r[slot], lines_r[slot])
                           || in_span(base_r[slot], i_alloc_base, i_alloc_lines))) begin
        alloc_apart = 1'b0;
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [RING_W-1:0] read_line;
    logic [RING_W-1:0] write_line;
    logic              write_owned;

    assign read_line = {i_read_word[bank], BANK_SEL_W'(bank)};
    assign write_line = {i_write_word[bank], BANK_SEL_W'(bank)};
    assign read_owned[bank] = in_span(read_line, base_r[i_read_slot], lines_r[i_read_slot]);

    always_comb begin
      write_owned = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (live_r[slot] && in_span(write_line, base_r[slot], lines_r[slot])) begin
          write_owned = 1'b1;
        end
      end
    end

    assign write_fresh[bank] = write_owned && !landed_r[write_line];
  end

  // shadow updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r      <= '0;
      refs_r      <= '0;
      alloc_seq_r <= '0;
      free_seq_r  <= '0;
      landed_r    <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        refs_r[slot] <= refs_r[slot] + REFS_W'(i_push_valid && i_push_slot == SLOT_W'(slot))
                      - REFS_W'(i_done_valid && i_done_slot == SLOT_W'(slot));
        if (i_merge_valid && i_merge_slot == SLOT_W'(slot)) begin
          merges_r[slot] <= merges_r[slot] + 1'b1;
        end
        if (i_free_valid && i_free_slot == SLOT_W'(slot)) begin
          live_r[slot] <= 1'b0;
        end
        if (i_alloc_valid && i_alloc_slot == SLOT_W'(slot)) begin
          live_r[slot]   <= 1'b1;
          base_r[slot]   <= i_alloc_base;
          lines_r[slot]  <= i_alloc_lines;
          addr_r[slot]   <= i_row_line;
          merges_r[slot] <= '0;
        end
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (i_bank_write[bank]) begin
          landed_r[{i_write_word[bank], BANK_SEL_W'(bank)}] <= 1'b1;
        end
      end
      if (i_alloc_valid) begin
        for (int offset = 0; offset < MAX_ROW_LINES; offset++) begin
          if (ROW_LINES_W'(offset) < i_alloc_lines) begin
            landed_r[i_alloc_base+RING_W'(offset)] <= 1'b0;
          end
        end
      end
      alloc_seq_r <= alloc_seq_r + SLOT_W'(i_alloc_valid);
      free_seq_r  <= free_seq_r + SLOT_W'(i_free_valid);
    end
  end

  // expected rows at the reducer
  assign rows_head = rows_r[rows_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rows_head_r  <= '0;
      rows_count_r <= '0;
      rows_beat_r  <= '0;
    end else begin
      if (i_issue) begin
        rows_r[rows_head_r+SLOT_W'(rows_count_r)] <= '{tag: i_issue_tag, lines: i_issue_lines};
      end
      rows_head_r  <= rows_head_r + SLOT_W'(i_rb_take && i_rb_last);
      rows_count_r <= rows_count_r + ROWS_W'(i_issue) - ROWS_W'(i_rb_take && i_rb_last);
      if (i_rb_take) begin
        rows_beat_r <= i_rb_last ? '0 : rows_beat_r + 1'b1;
      end
    end
  end

  // credits taken at issue and handed back
  assign lines_out_nxt = lines_out_r + OUT_W'(i_issue ? i_issue_lines : '0) - OUT_W'(i_cred.lines);
  assign slots_out_nxt = slots_out_r + OUT_W'(i_issue) - OUT_W'(i_cred.slots);
  assign readers_out_nxt = readers_out_r + OUT_W'(i_issue) - OUT_W'(i_cred.readers);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lines_out_r   <= '0;
      slots_out_r   <= '0;
      readers_out_r <= '0;
      quiet_r       <= '0;
    end else begin
      lines_out_r   <= lines_out_nxt;
      slots_out_r   <= slots_out_nxt;
      readers_out_r <= readers_out_nxt;
      if (!i_quiet) begin
        quiet_r <= '0;
      end else if (quiet_r != DRAIN_W'(DRAIN_BOUND)) begin
        quiet_r <= quiet_r + 1'b1;
      end
    end
  end

  // each property is one expression, so the proof tool reads it as written
  logic ok_alloc_slot;
  logic ok_alloc_lines;
  logic ok_free;
  logic ok_push;
  logic ok_waiters;
  logic ok_done;
  logic ok_take;
  logic ok_read;
  logic ok_write;
  logic ok_order;
  logic ok_credits;
  logic ok_drain;

  assign ok_alloc_slot = !i_alloc_valid || (!live_r[i_alloc_slot] && i_alloc_slot == alloc_seq_r);
  assign ok_alloc_lines = !i_alloc_valid || alloc_apart;
  assign ok_free = !i_free_valid || (live_r[i_free_slot] && i_free_slot == free_seq_r
                                     && refs_r[i_free_slot] == '0
                                     && !(i_push_valid && i_push_slot == i_free_slot));
  assign ok_push = i_push_valid == (i_alloc_valid ^ i_merge_valid)
      && (!i_push_valid || i_push_lines == i_row_lines)
      && (!i_alloc_valid || (i_push_slot == i_alloc_slot && i_push_base == i_alloc_base
                             && i_alloc_lines == i_row_lines))
      && (!i_merge_valid || (i_push_slot == i_merge_slot && live_r[i_merge_slot]
                             && addr_r[i_merge_slot] == i_row_line
                             && lines_r[i_merge_slot] >= i_row_lines
                             && i_push_base == base_r[i_merge_slot]));
  assign ok_waiters = !i_merge_valid || merges_r[i_merge_slot] < MERGES_W'(MAX_WAITERS);
  assign ok_done = !i_done_valid || (live_r[i_done_slot] && refs_r[i_done_slot] != '0);
  assign ok_take = !i_take_valid || (live_r[i_take_slot] && take_landed);
  assign ok_read = i_bank_read == '0 || (live_r[i_read_slot] && read_landed
                                         && (read_owned | ~i_bank_read) == '1);
  assign ok_write = (write_fresh | ~i_bank_write) == '1;
  assign ok_order = !i_rb_take || (rows_count_r != '0 && i_rb_tag == rows_head.tag
                                   && i_rb_beat == rows_beat_r
                                   && i_rb_last == (rows_beat_r == RBEAT_IDX_W'((rows_head.lines - 1'b1) >> 1)));
  assign ok_credits = lines_out_nxt <= OUT_W'(LINES) && slots_out_nxt <= OUT_W'(SLOTS)
      && readers_out_nxt <= OUT_W'(SLOTS)
      && !(OUT_W'(i_cred.lines) > lines_out_r + OUT_W'(i_issue ? i_issue_lines : '0))
      && !(OUT_W'(i_cred.slots) > slots_out_r + OUT_W'(i_issue))
      && !(OUT_W'(i_cred.readers) > readers_out_r + OUT_W'(i_issue));
  assign ok_drain = quiet_r != DRAIN_W'(DRAIN_BOUND)
      || (lines_out_r == '0 && slots_out_r == '0 && readers_out_r == '0);

  // a fresh row takes a free slot, next in issue order, on lines no live slot holds
  a_alloc_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_alloc_slot);
  a_alloc_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_alloc_lines);
  // frees in issue order, never under a waiter
  a_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_free);
  // a merged row reads the slot of the row it joined
  a_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_push);
  a_waiters :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_waiters);
  a_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_done);
  // no slot read before its last beat lands
  a_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_take);
  a_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_read);
  a_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_write);
  // rows reach the reducer in issue order, each beat once
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_order);
  // credits come back once, and all of them once the inputs are quiet
  a_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_credits);
  a_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_drain);

endmodule
