module msm_row_locate
  import msm_pkg::*;
#(
    parameter int TIER_LINES = 32768,
    parameter int NUM_WORDS = 2,
    parameter int SIDE_W = 1
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_valid,
    input  logic      [          INDEX_W-1:0] i_index,
    input  logic      [$clog2(NUM_WORDS)-1:0] i_sel,
    input  logic      [           SIDE_W-1:0] i_side,
    input  map_word_t                         i_words[NUM_WORDS],
    input  map_meta_t                         i_metas[NUM_WORDS],
    output logic                              o_valid,
    output tier_e                             o_tier,
    output fmt_e                              o_fmt,
    output logic      [      LINE_ADDR_W-1:0] o_line,
    output logic      [      ROW_LINES_W-1:0] o_lines,
    output logic                              o_err,
    output logic                              o_miss,
    output logic                              o_short,
    output logic      [           SIDE_W-1:0] o_side
);

  localparam int LOW_W = LINE_ADDR_W / 2;
  localparam int HIGH_W = LINE_ADDR_W - LOW_W;
  localparam int ROWS = STRIDE_W + 1;
  localparam int TIER_END_W = LINE_ADDR_W + 1;

  // stage 1: range compares
  logic                              s1_valid_r;
  logic      [          INDEX_W-1:0] s1_index_r;
  logic      [$clog2(NUM_WORDS)-1:0] s1_sel_r;
  logic      [           SIDE_W-1:0] s1_side_r;
  logic      [       NUM_RANGES-1:0] s1_le_r;

  // stage 2: range select
  logic                              s2_valid_r;
  logic      [          INDEX_W-1:0] s2_index_r;
  logic      [           SIDE_W-1:0] s2_side_r;
  logic                              s2_miss_r;
  tier_e                             s2_tier_r;
  fmt_e                              s2_fmt_r;
  logic      [      LINE_ADDR_W-1:0] s2_base_r;
  logic      [         STRIDE_W-1:0] s2_stride_r;
  logic      [          INDEX_W-1:0] s2_prev_r;
  logic      [      ROW_LINES_W-1:0] s2_lines_r;

  // stage 3: offset in range
  logic                              s3_valid_r;
  logic      [           SIDE_W-1:0] s3_side_r;
  logic                              s3_miss_r;
  tier_e                             s3_tier_r;
  fmt_e                              s3_fmt_r;
  logic      [      LINE_ADDR_W-1:0] s3_base_r;
  logic      [         STRIDE_W-1:0] s3_stride_r;
  logic      [          INDEX_W-1:0] s3_delta_r;
  logic      [      ROW_LINES_W-1:0] s3_lines_r;
  logic                              s3_short_r;

  // stage 4: base and partial products in carry-save form
  logic                              s4_valid_r;
  logic      [           SIDE_W-1:0] s4_side_r;
  logic                              s4_miss_r;
  tier_e                             s4_tier_r;
  fmt_e                              s4_fmt_r;
  logic      [      LINE_ADDR_W-1:0] s4_sum_r;
  logic      [      LINE_ADDR_W-1:0] s4_carry_r;
  logic      [      ROW_LINES_W-1:0] s4_lines_r;
  logic                              s4_short_r;

  // stage 5: low half of the line address
  logic                              s5_valid_r;
  logic      [           SIDE_W-1:0] s5_side_r;
  logic                              s5_miss_r;
  tier_e                             s5_tier_r;
  fmt_e                              s5_fmt_r;
  logic      [            LOW_W-1:0] s5_line_low_r;
  logic                              s5_line_cin_r;
  logic      [           HIGH_W-1:0] s5_sum_high_r;
  logic      [           HIGH_W-1:0] s5_carry_high_r;
  logic      [      ROW_LINES_W-1:0] s5_lines_r;
  logic                              s5_short_r;

  // stage 6: line address
  logic                              s6_valid_r;
  logic      [           SIDE_W-1:0] s6_side_r;
  logic                              s6_miss_r;
  tier_e                             s6_tier_r;
  fmt_e                              s6_fmt_r;
  logic      [      LINE_ADDR_W-1:0] s6_line_r;
  logic      [      ROW_LINES_W-1:0] s6_lines_r;
  logic                              s6_short_r;

  // stage 7: address checks
  logic                              s7_valid_r;
  logic      [           SIDE_W-1:0] s7_side_r;
  logic                              s7_err_r;
  tier_e                             s7_tier_r;
  fmt_e                              s7_fmt_r;
  logic      [      LINE_ADDR_W-1:0] s7_line_r;
  logic      [      ROW_LINES_W-1:0] s7_lines_r;
  logic                              s7_miss_r;
  logic                              s7_short_r;

  map_word_t                         s0_word;
  logic      [      RANGE_CNT_W-1:0] s0_count;
  logic      [       NUM_RANGES-1:0] s0_le;
  map_word_t                         s1_word;
  logic      [            DIM_W-1:0] s1_dim;
  logic      [       NUM_RANGES-1:0] s1_first;
  logic      [       NUM_RANGES-1:0] s1_prev_sel;
  tier_e                             s1_tier;
  fmt_e                              s1_fmt;
  logic      [      LINE_ADDR_W-1:0] s1_base;
  logic      [         STRIDE_W-1:0] s1_stride;
  logic      [          INDEX_W-1:0] s1_prev;
  logic      [      LINE_ADDR_W-1:0] s3_rows         [ROWS];
  logic      [      LINE_ADDR_W-1:0] s3_sum;
  logic      [      LINE_ADDR_W-1:0] s3_carry;
  logic      [              LOW_W:0] s4_line_low;
  logic      [                  7:0] s6_page_end;
  logic      [       TIER_END_W-1:0] s6_tier_end;
  logic                              s6_err;

  assign s0_word  = i_words[i_sel];
  assign s0_count = i_metas[i_sel].count;
  assign s1_word  = i_words[s1_sel_r];
  assign s1_dim   = i_metas[s1_sel_r].dim;

  // compare against every valid range
  always_comb begin
    for (int r = 0; r < NUM_RANGES; r++) begin
      s0_le[r] = i_index <= s0_word[r].last_row && RANGE_CNT_W'(r) < s0_count;
    end
  end

  // lowest matching range and the one before it
  assign s1_first    = s1_le_r & (~s1_le_r + 1'b1);
  assign s1_prev_sel = s1_first >> 1;

  always_comb begin
    s1_tier   = TIER_OFF;
    s1_fmt    = FMT_FP32;
    s1_base   = '0;
    s1_stride = '0;
    s1_prev   = '1;
    for (int r = 0; r < NUM_RANGES; r++) begin
      if (s1_first[r]) begin
        s1_tier   = s1_word[r].tier;
        s1_fmt    = s1_word[r].fmt;
        s1_base   = s1_word[r].base;
        s1_stride = s1_word[r].stride;
      end
      if (s1_prev_sel[r]) begin
        s1_prev = s1_word[r].last_row;
      end
    end
  end

  // partial products, then the base in the last row
  always_comb begin
    for (int row = 0; row < STRIDE_W; row++) begin
      s3_rows[row] = s3_stride_r[row] ? LINE_ADDR_W'(s3_delta_r) << row : '0;
    end
    s3_rows[STRIDE_W] = s3_base_r;
  end

  msm_csa_tree #(
      .ROWS (ROWS),
      .WIDTH(LINE_ADDR_W)
  ) u_tree (
      .i_rows (s3_rows),
      .o_sum  (s3_sum),
      .o_carry(s3_carry)
  );

  // the carry-propagate add is split over two stages
  assign s4_line_low = (LOW_W + 1)'(s4_sum_r[LOW_W-1:0]) + (LOW_W + 1)'(s4_carry_r[LOW_W-1:0]);

  // page and tier bounds
  assign s6_page_end = 8'(s6_line_r[5:0]) + 8'(s6_lines_r);
  assign s6_tier_end = TIER_END_W'(s6_line_r) + TIER_END_W'(s6_lines_r);
  assign s6_err = s6_miss_r ||
      (s6_tier_r == TIER_OFF && s6_page_end > 8'(PAGE_LINES)) ||
      (s6_tier_r == TIER_ON && s6_tier_end > TIER_END_W'(TIER_LINES));

  // valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
      s6_valid_r <= 1'b0;
      s7_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
      s6_valid_r <= s5_valid_r;
      s7_valid_r <= s6_valid_r;
    end
  end

  // datapath
  always_ff @(posedge i_clk) begin
    s1_index_r      <= i_index;
    s1_sel_r        <= i_sel;
    s1_side_r       <= i_side;
    s1_le_r         <= s0_le;

    s2_index_r      <= s1_index_r;
    s2_side_r       <= s1_side_r;
    s2_miss_r       <= s1_le_r == '0;
    s2_tier_r       <= s1_tier;
    s2_fmt_r        <= s1_fmt;
    s2_base_r       <= s1_base;
    s2_stride_r     <= s1_stride;
    s2_prev_r       <= s1_prev;
    s2_lines_r      <= row_lines(s1_fmt, s1_dim);

    s3_side_r       <= s2_side_r;
    s3_miss_r       <= s2_miss_r;
    s3_tier_r       <= s2_tier_r;
    s3_fmt_r        <= s2_fmt_r;
    s3_base_r       <= s2_base_r;
    s3_stride_r     <= s2_stride_r;
    s3_delta_r      <= s2_index_r + ~s2_prev_r;
    s3_lines_r      <= s2_lines_r;
    s3_short_r      <= s2_stride_r < STRIDE_W'(s2_lines_r);

    s4_side_r       <= s3_side_r;
    s4_miss_r       <= s3_miss_r;
    s4_tier_r       <= s3_tier_r;
    s4_fmt_r        <= s3_fmt_r;
    s4_sum_r        <= s3_sum;
    s4_carry_r      <= s3_carry;
    s4_lines_r      <= s3_lines_r;
    s4_short_r      <= s3_short_r;

    s5_side_r       <= s4_side_r;
    s5_miss_r       <= s4_miss_r;
    s5_tier_r       <= s4_tier_r;
    s5_fmt_r        <= s4_fmt_r;
    s5_line_low_r   <= s4_line_low[LOW_W-1:0];
    s5_line_cin_r   <= s4_line_low[LOW_W];
    s5_sum_high_r   <= s4_sum_r[LINE_ADDR_W-1:LOW_W];
    s5_carry_high_r <= s4_carry_r[LINE_ADDR_W-1:LOW_W];
    s5_lines_r      <= s4_lines_r;
    s5_short_r      <= s4_short_r;

    s6_side_r       <= s5_side_r;
    s6_miss_r       <= s5_miss_r;
    s6_tier_r       <= s5_tier_r;
    s6_fmt_r        <= s5_fmt_r;
    s6_line_r       <= {s5_sum_high_r + s5_carry_high_r + HIGH_W'(s5_line_cin_r), s5_line_low_r};
    s6_lines_r      <= s5_lines_r;
    s6_short_r      <= s5_short_r;

    s7_side_r       <= s6_side_r;
    s7_err_r        <= s6_err;
    s7_tier_r       <= s6_tier_r;
    s7_fmt_r        <= s6_fmt_r;
    s7_line_r       <= s6_line_r;
    s7_lines_r      <= s6_lines_r;
    s7_miss_r       <= s6_miss_r;
    s7_short_r      <= s6_short_r && !s6_miss_r;
  end

  assign o_valid = s7_valid_r;
  assign o_tier  = s7_tier_r;
  assign o_fmt   = s7_fmt_r;
  assign o_line  = s7_line_r;
  assign o_lines = s7_lines_r;
  assign o_err   = s7_err_r;
  assign o_miss  = s7_miss_r;
  assign o_short = s7_short_r;
  assign o_side  = s7_side_r;

`ifndef SYNTHESIS
  a_one_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> $onehot0(s1_first));
  a_lines_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s7_valid_r && !s7_err_r |-> s7_lines_r != '0 && s7_lines_r <= ROW_LINES_W'(MAX_ROW_LINES));
`endif

endmodule
