module msm_landing_write
  import msm_pkg::*;
#(
    parameter int LINES = 1024,
    parameter int SLOTS = LINES / 4,
    parameter int BANKS = 8,
    parameter int RING_W = $clog2(LINES),
    parameter int SLOT_W = $clog2(SLOTS),
    parameter int BANK_SEL_W = $clog2(BANKS),
    parameter int WORD_W = RING_W - BANK_SEL_W,
    parameter int QUEUE_DEPTH = 4
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic   [  TBL_PORTS-1:0]             i_beat_valid,
    output logic   [  TBL_PORTS-1:0]             o_beat_ready,
    input  lbeat_t                               i_beat        [TBL_PORTS],
    input  logic                                 i_alloc_valid,
    input  logic   [     SLOT_W-1:0]             i_alloc_slot,
    input  logic   [     RING_W-1:0]             i_alloc_base,
    input  logic   [ROW_LINES_W-1:0]             i_alloc_lines,
    output logic   [      BANKS-1:0]             o_wr_valid,
    output logic   [      BANKS-1:0][WORD_W-1:0] o_wr_word,
    output logic   [      BANKS-1:0][LINE_W-1:0] o_wr_data,
    input  logic   [      BANKS-1:0][WORD_W-1:0] i_check_word0,
    input  logic   [      BANKS-1:0][WORD_W-1:0] i_check_word1,
    input  logic   [      BANKS-1:0]             i_check_use0,
    input  logic   [      BANKS-1:0]             i_check_use1,
    input  logic                                 i_check_valid,
    input  logic   [     SLOT_W-1:0]             i_check_slot,
    output logic                                 o_check_landed,
    output logic                                 o_check_poison,
    input  logic   [      BANKS-1:0]             i_rd_en,
    input  logic   [      BANKS-1:0][WORD_W-1:0] i_rd_word,
    output logic                                 o_idle
);

  localparam int WORDS = LINES / BANKS;
  localparam int PTR_W = $clog2(QUEUE_DEPTH);
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [WORD_W-1:0] word;
    logic [LINE_W-1:0] data;
  } wr_entry_t;

  logic [  TBL_PORTS-1:0]                 accept;
  logic [  TBL_PORTS-1:0][BANK_SEL_W-1:0] beat_bank;
  logic [      BANKS-1:0]                 room;
  logic                                   room_all;
  logic [      BANKS-1:0]                 queue_empty;
  logic [      SLOTS-1:0]                 poison_r;
  logic [      BANKS-1:0][     WORDS-1:0] written;

  // allocation clears, a cycle after the allocation
  logic                                   clear_valid_r;
  logic [     SLOT_W-1:0]                 clear_slot_r;
  logic [     RING_W-1:0]                 clear_base_r;
  logic [ROW_LINES_W-1:0]                 clear_lines_r;
  logic [      BANKS-1:0][    WORD_W-1:0] clear_word0;
  logic [      BANKS-1:0][    WORD_W-1:0] clear_word1;
  logic [      BANKS-1:0]                 clear_use0;
  logic [      BANKS-1:0]                 clear_use1;
  logic [      BANKS-1:0]                 check_bank_ok;

  // Ready needs room for two pushes in every bank, not only in the beat's own
  // bank, so that it depends on registers alone and never on the beat.
  assign room_all = &room;

  for (genvar port = 0; port < TBL_PORTS; port++) begin : g_port
    assign beat_bank[port] = i_beat[port].ring[BANK_SEL_W-1:0];
    assign o_beat_ready[port] = room_all;
    assign accept[port] = i_beat_valid[port] && o_beat_ready[port];
  end

  // per-bank write queues
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    wr_entry_t               mem_r          [QUEUE_DEPTH];
    logic      [  PTR_W-1:0] wr_ptr_r;
    logic      [  PTR_W-1:0] rd_ptr_r;
    logic      [COUNT_W-1:0] count_r;
    logic      [COUNT_W-1:0] count_nxt;
    logic                    push0;
    logic                    push1;
    logic                    pop;
    wr_entry_t               entry0;
    wr_entry_t               entry1;
    logic                    bank_room_r;
    logic      [  WORDS-1:0] bank_written_r;

    assign push0 = accept[0] && beat_bank[0] == BANK_SEL_W'(bank);
    assign push1 = accept[1] && beat_bank[1] == BANK_SEL_W'(bank);
    assign pop = count_r != '0 && !i_rd_en[bank];
    assign count_nxt = count_r + COUNT_W'(push0) + COUNT_W'(push1) - COUNT_W'(pop);
    assign entry0.word = i_beat[0].ring[RING_W-1:BANK_SEL_W];
    assign entry0.data = i_beat[0].data;
    assign entry1.word = i_beat[1].ring[RING_W-1:BANK_SEL_W];
    assign entry1.data = i_beat[1].data;

    assign o_wr_valid[bank] = count_r != '0;
    assign o_wr_word[bank] = mem_r[rd_ptr_r].word;
    assign o_wr_data[bank] = mem_r[rd_ptr_r].data;
    assign queue_empty[bank] = count_r == '0;
    assign room[bank] = bank_room_r;
    assign written[bank] = bank_written_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
        count_r <= '0;
        bank_room_r <= 1'b0;
      end else begin
        wr_ptr_r <= wr_ptr_r + PTR_W'(push0) + PTR_W'(push1);
        rd_ptr_r <= rd_ptr_r + PTR_W'(pop);
        count_r <= count_nxt;
        bank_room_r <= count_nxt <= COUNT_W'(QUEUE_DEPTH - 2);
      end
    end

    always_ff @(posedge i_clk) begin
      if (push0) begin
        mem_r[wr_ptr_r] <= entry0;
      end
      if (push1) begin
        mem_r[wr_ptr_r+PTR_W'(push0)] <= entry1;
      end
    end

    // a line counts as written once its queue entry reaches the bank
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bank_written_r <= '0;
      end else begin
        for (int word = 0; word < WORDS; word++) begin
          if (pop && o_wr_word[bank] == WORD_W'(word)) begin
            bank_written_r[word] <= 1'b1;
          end else if (clear_valid_r && ((clear_use0[bank] && clear_word0[bank] == WORD_W'(word))
                                      || (clear_use1[bank] && clear_word1[bank] == WORD_W'(word)))) begin
            bank_written_r[word] <= 1'b0;
          end
        end
      end
    end

    assign check_bank_ok[bank] = (!i_check_use0[bank] || written[bank][i_check_word0[bank]])
                            && (!i_check_use1[bank] || written[bank][i_check_word1[bank]]);

`ifndef SYNTHESIS
    a_queue_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(QUEUE_DEPTH));
    a_set_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop && clear_valid_r |->
        !(clear_use0[bank] && clear_word0[bank] == o_wr_word[bank])
        && !(clear_use1[bank] && clear_word1[bank] == o_wr_word[bank]));
    a_read_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en[bank] |-> written[bank][i_rd_word[bank]]);
    a_push_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) + 32'(push0) + 32'(push1) <= QUEUE_DEPTH);
    a_read_holds_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid[bank] && i_rd_en[bank] |=> o_wr_valid[bank] && $stable(
        {o_wr_word[bank], o_wr_data[bank]}
    ));
`endif
  end

  msm_landing_span #(
      .LINES(LINES),
      .BANKS(BANKS)
  ) u_clear_span (
      .i_base (clear_base_r),
      .i_lines(clear_lines_r),
      .o_word0(clear_word0),
      .o_word1(clear_word1),
      .o_use0 (clear_use0),
      .o_use1 (clear_use1)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_valid_r <= 1'b0;
    end else begin
      clear_valid_r <= i_alloc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      clear_slot_r  <= i_alloc_slot;
      clear_base_r  <= i_alloc_base;
      clear_lines_r <= i_alloc_lines;
    end
  end

  // poison, set as an error beat arrives
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      poison_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if ((accept[0] && i_beat[0].err && i_beat[0].slot == LND_SLOT_W'(slot))
            || (accept[1] && i_beat[1].err && i_beat[1].slot == LND_SLOT_W'(slot))) begin
          poison_r[slot] <= 1'b1;
        end else if (clear_valid_r && clear_slot_r == SLOT_W'(slot)) begin
          poison_r[slot] <= 1'b0;
        end
      end
    end
  end

  assign o_check_landed = &check_bank_ok;
  assign o_check_poison = poison_r[i_check_slot];
  assign o_idle = &queue_empty;

`ifndef SYNTHESIS
  // shadow of each slot's lines and arrived beats, for the checks only
  logic [SLOTS-1:0][     RING_W-1:0] shadow_base_r;
  logic [SLOTS-1:0][ROW_LINES_W-1:0] shadow_lines_r;
  logic [SLOTS-1:0][ROW_LINES_W-1:0] shadow_beats_r;
  logic [SLOTS-1:0]                  shadow_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_last_r  <= '0;
      shadow_beats_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_alloc_valid && i_alloc_slot == SLOT_W'(slot)) begin
          shadow_base_r[slot]  <= i_alloc_base;
          shadow_lines_r[slot] <= i_alloc_lines;
          shadow_beats_r[slot] <= '0;
          shadow_last_r[slot]  <= 1'b0;
        end else begin
          shadow_beats_r[slot] <= shadow_beats_r[slot]
                                + ROW_LINES_W'(accept[0] && i_beat[0].slot == LND_SLOT_W'(slot))
                                + ROW_LINES_W'(accept[1] && i_beat[1].slot == LND_SLOT_W'(slot));
          if ((accept[0] && i_beat[0].last && i_beat[0].slot == LND_SLOT_W'(slot))
              || (accept[1] && i_beat[1].last && i_beat[1].slot == LND_SLOT_W'(slot))) begin
            shadow_last_r[slot] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar port = 0; port < TBL_PORTS; port++) begin : g_beat_check
    logic   [SLOT_W-1:0] beat_slot;
    logic   [RING_W-1:0] beat_offset;

    lbeat_t              beat;

    assign beat = i_beat[port];
    assign beat_slot = SLOT_W'(beat.slot);
    assign beat_offset = beat.ring[RING_W-1:0] - shadow_base_r[beat_slot];

    a_beat_slot_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept[port] |-> {1'b0, beat.slot} < (LND_SLOT_W + 1)'(SLOTS)
                   && {1'b0, beat.ring} < (LND_LINE_W + 1)'(LINES));
    a_beat_in_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept[port] |-> ROW_LINES_W'(beat_offset) < shadow_lines_r[beat_slot]
                   && beat_offset < RING_W'(MAX_ROW_LINES));
    a_beat_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept[port] |-> !shadow_last_r[beat_slot]
                   && shadow_beats_r[beat_slot] < shadow_lines_r[beat_slot]);
    a_beat_last :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept[port] && beat.last |->
        ROW_LINES_W'(beat_offset) == shadow_lines_r[beat_slot] - 1'b1);
    // held beats compared against an explicit copy of the last cycle
    logic   held_r;
    lbeat_t held_beat_r;

    always_ff @(posedge i_clk) begin
      held_r      <= i_rst_n && i_beat_valid[port] && !o_beat_ready[port];
      held_beat_r <= beat;
    end

    a_beat_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r |-> i_beat_valid[port] && beat == held_beat_r);
  end

  a_landed_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_check_valid && o_check_landed |-> shadow_last_r[i_check_slot]);
`endif

endmodule
