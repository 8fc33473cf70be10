module msm_landing_read
  import msm_pkg::*;
#(
    parameter int LINES = 1024,
    parameter int SLOTS = LINES / 4,
    parameter int BANKS = 8,
    parameter int RING_W = $clog2(LINES),
    parameter int SLOT_W = $clog2(SLOTS),
    parameter int BANK_SEL_W = $clog2(BANKS),
    parameter int WORD_W = RING_W - BANK_SEL_W,
    parameter int OUT_DEPTH = 3
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_queue_valid,
    input  row_meta_t                               i_queue_meta,
    input  logic      [     SLOT_W-1:0]             i_queue_slot,
    input  logic      [     RING_W-1:0]             i_queue_base,
    input  logic      [ROW_LINES_W-1:0]             i_queue_lines,
    output logic                                    o_check_valid,
    output logic      [      BANKS-1:0][WORD_W-1:0] o_check_word0,
    output logic      [      BANKS-1:0][WORD_W-1:0] o_check_word1,
    output logic      [      BANKS-1:0]             o_check_use0,
    output logic      [      BANKS-1:0]             o_check_use1,
    output logic      [     SLOT_W-1:0]             o_check_slot,
    input  logic                                    i_check_landed,
    input  logic                                    i_check_poison,
    output logic      [      BANKS-1:0]             o_rd_en,
    output logic      [      BANKS-1:0][WORD_W-1:0] o_rd_word,
    input  logic      [      BANKS-1:0][LINE_W-1:0] i_rd_data,
    output logic                                    o_done_valid,
    output logic      [     SLOT_W-1:0]             o_done_slot,
    output logic                                    o_rb_valid,
    input  logic                                    i_rb_ready,
    output rbeat_t                                  o_rb,
    output logic                                    o_reader_credit,
    output logic                                    o_wait,
    output logic                                    o_idle
);

  localparam int QUEUE_CNT_W = $clog2(SLOTS + 3) + 1;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 3) + 1;

  typedef struct packed {
    row_meta_t              meta;
    logic [SLOT_W-1:0]      slot;
    logic [RING_W-1:0]      base;
    logic [ROW_LINES_W-1:0] lines;
  } queue_entry_t;

  queue_entry_t                               queue_push;
  logic                                       queue_push_ready;
  logic                                       queue_valid;
  logic                                       queue_pop;
  queue_entry_t                               queue_head;
  logic         [QUEUE_CNT_W-1:0]             queue_count;
  logic         [      BANKS-1:0][WORD_W-1:0] next_word0;
  logic         [      BANKS-1:0][WORD_W-1:0] next_word1;
  logic         [      BANKS-1:0]             next_use0;
  logic         [      BANKS-1:0]             next_use1;

  // head row, waiting for its slot to land
  logic                                       head_valid_r;
  queue_entry_t                               head_entry_r;
  logic         [      BANKS-1:0][WORD_W-1:0] head_word0_r;
  logic         [      BANKS-1:0][WORD_W-1:0] head_word1_r;
  logic         [      BANKS-1:0]             head_use0_r;
  logic         [      BANKS-1:0]             head_use1_r;
  logic                                       head_take;

  // row being read, two lines a beat
  logic                                       row_valid_r;
  row_meta_t                                  row_meta_r;
  logic         [     SLOT_W-1:0]             row_slot_r;
  logic         [     RING_W-1:0]             row_line_r;
  logic         [RBEAT_IDX_W-1:0]             row_beat_r;
  logic         [RBEAT_IDX_W-1:0]             row_last_beat_r;
  logic                                       row_odd_r;
  logic                                       row_poison_r;
  logic                                       row_issue;
  logic                                       row_final;
  logic                                       row_second;
  logic         [     RING_W-1:0]             row_line1;
  logic         [ BANK_SEL_W-1:0]             row_bank0;
  logic         [ BANK_SEL_W-1:0]             row_bank1;

  // bank read data return
  logic                                       data_valid_r;
  logic         [ BANK_SEL_W-1:0]             data_bank0_r;
  logic         [ BANK_SEL_W-1:0]             data_bank1_r;
  row_meta_t                                  data_meta_r;
  logic         [RBEAT_IDX_W-1:0]             data_beat_r;
  logic                                       data_last_r;
  logic                                       data_poison_r;
  rbeat_t                                     out_push;
  logic                                       out_push_ready;
  logic         [  OUT_CNT_W-1:0]             out_count;
  logic                                       out_room;

  assign queue_push.meta  = i_queue_meta;
  assign queue_push.slot  = i_queue_slot;
  assign queue_push.base  = i_queue_base;
  assign queue_push.lines = i_queue_lines;

  msm_fifo #(
      .WIDTH($bits(queue_entry_t)),
      .DEPTH(SLOTS)
  ) u_reader_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_queue_valid),
      .o_push_ready(queue_push_ready),
      .i_push_data (queue_push),
      .o_pop_valid (queue_valid),
      .i_pop_ready (!head_valid_r || head_take),
      .o_pop_data  (queue_head),
      .o_count     (queue_count)
  );

  assign queue_pop = queue_valid && (!head_valid_r || head_take);

  msm_landing_span #(
      .LINES(LINES),
      .BANKS(BANKS)
  ) u_next_span (
      .i_base (queue_head.base),
      .i_lines(queue_head.lines),
      .o_word0(next_word0),
      .o_word1(next_word1),
      .o_use0 (next_use0),
      .o_use1 (next_use1)
  );

  // landing check of the head row
  assign o_check_valid = head_valid_r;
  assign o_check_word0 = head_word0_r;
  assign o_check_word1 = head_word1_r;
  assign o_check_use0 = head_use0_r;
  assign o_check_use1 = head_use1_r;
  assign o_check_slot = head_entry_r.slot;
  assign o_wait = head_valid_r && !i_check_landed;

  // the output queue is reserved at the bank read, so ready never reaches the banks
  assign out_room = out_count + OUT_CNT_W'(data_valid_r) < OUT_CNT_W'(OUT_DEPTH);
  assign row_issue = row_valid_r && out_room;
  assign row_final = row_beat_r == row_last_beat_r;
  assign head_take = head_valid_r && i_check_landed && (!row_valid_r || (row_issue && row_final));

  // bank reads
  assign row_second = !(row_final && row_odd_r);
  assign row_line1 = row_line_r + 1'b1;
  assign row_bank0 = row_line_r[BANK_SEL_W-1:0];
  assign row_bank1 = row_line1[BANK_SEL_W-1:0];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign o_rd_en[bank] = row_issue && (row_bank0 == BANK_SEL_W'(bank)
                                    || (row_second && row_bank1 == BANK_SEL_W'(bank)));
    assign o_rd_word[bank] = row_bank0 == BANK_SEL_W'(bank) ? row_line_r[RING_W-1:BANK_SEL_W]
                                                          : row_line1[RING_W-1:BANK_SEL_W];
  end

  assign o_done_valid = row_issue && row_final;
  assign o_done_slot  = row_slot_r;

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      row_valid_r  <= 1'b0;
      data_valid_r <= 1'b0;
    end else begin
      if (!head_valid_r || head_take) begin
        head_valid_r <= queue_valid;
      end
      if (head_take) begin
        row_valid_r <= 1'b1;
      end else if (row_issue && row_final) begin
        row_valid_r <= 1'b0;
      end
      data_valid_r <= row_issue;
    end
  end

  // payload
  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      head_entry_r <= queue_head;
      head_word0_r <= next_word0;
      head_word1_r <= next_word1;
      head_use0_r  <= next_use0;
      head_use1_r  <= next_use1;
    end
    if (head_take) begin
      row_meta_r      <= head_entry_r.meta;
      row_slot_r      <= head_entry_r.slot;
      row_line_r      <= head_entry_r.base;
      row_beat_r      <= '0;
      row_last_beat_r <= RBEAT_IDX_W'((head_entry_r.lines - 1'b1) >> 1);
      row_odd_r       <= head_entry_r.lines[0];
      row_poison_r    <= i_check_poison;
    end else if (row_issue) begin
      row_beat_r <= row_beat_r + 1'b1;
      row_line_r <= row_line_r + RING_W'(RBEAT_LINES);
    end
    if (row_issue) begin
      data_bank0_r  <= row_bank0;
      data_bank1_r  <= row_bank1;
      data_meta_r   <= row_meta_r;
      data_beat_r   <= row_beat_r;
      data_last_r   <= row_final;
      data_poison_r <= row_poison_r;
    end
  end

  always_comb begin
    out_push.meta         = data_meta_r;
    out_push.beat         = data_beat_r;
    out_push.beat_last    = data_last_r;
    out_push.err          = '0;
    out_push.err.row_resp = data_poison_r;
    out_push.data         = {i_rd_data[data_bank1_r], i_rd_data[data_bank0_r]};
  end

  msm_fifo #(
      .WIDTH($bits(rbeat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(data_valid_r),
      .o_push_ready(out_push_ready),
      .i_push_data (out_push),
      .o_pop_valid (o_rb_valid),
      .i_pop_ready (i_rb_ready),
      .o_pop_data  (o_rb),
      .o_count     (out_count)
  );

  assign o_reader_credit = o_rb_valid && i_rb_ready && o_rb.beat_last;
  assign o_idle = queue_count == '0 && !head_valid_r && !row_valid_r && !data_valid_r && !o_rb_valid;

`ifndef SYNTHESIS
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_queue_valid |-> queue_push_ready);
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_valid_r |-> out_push_ready);
  a_read_landed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_take |-> i_check_landed);
  a_queue_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_queue_valid |-> i_queue_lines != '0 && i_queue_lines <= ROW_LINES_W'(MAX_ROW_LINES));
  a_rb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rb_valid && !i_rb_ready |=> o_rb_valid && $stable(
      o_rb
  ));

  c_poison_mid_bag :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rb_valid && i_rb_ready && o_rb.beat_last && o_rb.err.row_resp && !o_rb.meta.last);
`endif

endmodule
