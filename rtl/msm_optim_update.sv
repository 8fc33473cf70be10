module msm_optim_update
  import msm_pkg::*;
#(
    parameter  int BUF_BEATS = 128,
    parameter  int BAGS      = 64,
    localparam int WORD_W    = PART_LANES * 32,
    localparam int FREED_W   = $clog2(PART_BEATS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input optim_e                 i_optim,
    input logic   [JOB_TAG_W-1:0] i_tag,

    // bags from the first pass, in bag order
    input logic i_desc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // only bag records arrive, and their job fields come from the job record
    input upd_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_desc_skip,
    input err_t i_desc_cause,

    // step results, in bag order
    input logic                  i_rate_valid,
    input logic [          31:0] i_rate,
    input logic [          31:0] i_rate_state,
    input logic [BAG_SLOT_W-1:0] i_rate_bag,

    // gradient and target slices between the passes, g in the low half
    input  logic                i_buf_valid,
    input  logic [2*WORD_W-1:0] i_buf_data,
    output logic [ FREED_W-1:0] o_buf_freed,
    output logic                o_bag_freed,

    // bags and lines to write back, in bag order
    output logic                  o_bag_valid,
    input  logic                  i_bag_ready,
    output upd_t                  o_bag,
    output logic                  o_bag_state,
    output logic [          31:0] o_bag_state_value,
    output logic                  o_line_valid,
    input  logic                  i_line_ready,
    output logic [    LINE_W-1:0] o_line_data,
    output logic [AXI_STRB_W-1:0] o_line_strb,
    output logic                  o_line_last,

    // skipped bags
    output logic    o_skip_valid,
    input  logic    i_skip_ready,
    output errlog_t o_skip,

    output logic o_idle
);

  localparam int BUF_PTR_W = $clog2(BUF_BEATS);
  localparam int HALF_W = WORD_W / 2;
  localparam int LINE_DEPTH = 16;
  localparam int LINE_CNT_W = $clog2(LINE_DEPTH + 3) + 1;
  localparam int PIPE_STAGES = 2 + FP_MUL_STAGES + FP_ADD_STAGES + 1;
  localparam int FLIGHT_W = $clog2(PIPE_STAGES + 1);
  localparam int BAG_CNT_W = $clog2(BAGS + 3) + 1;

  typedef struct packed {
    logic [TABLE_W-1:0]     table_id;
    logic [UNIQ_W-1:0]      uniq;
    tier_e                  tier;
    fmt_e                   fmt;
    logic [DIM_W-1:0]       dim;
    logic [LINE_ADDR_W-1:0] line;
    logic [ROW_LINES_W-1:0] lines;
    logic [LINE_ADDR_W-1:0] state_line;
    logic [3:0]             state_word;
    logic [BAG_SLOT_W-1:0]  bag;
    logic                   skip;
    err_t                   cause;
  } desc_t;

  typedef struct packed {
    logic [31:0]           rate;
    logic [31:0]           state;
    logic [BAG_SLOT_W-1:0] bag;
  } rate_t;

  // bag queues
  desc_t                 desc_in;
  desc_t                 desc;
  logic                  desc_valid;
  logic                  desc_push_ready;
  rate_t                 rate_in;
  rate_t                 rate;
  logic                  rate_valid;
  logic                  rate_push_ready;
  logic                  pop;
  logic  [BAG_CNT_W-1:0] desc_count;
  logic  [BAG_CNT_W-1:0] rate_count;

  assign desc_in = '{
          table_id: i_desc.table_id,
          uniq: i_desc.uniq,
          tier: i_desc.tier,
          fmt: i_desc.fmt,
          dim: i_desc.dim,
          line: i_desc.line,
          lines: i_desc.lines,
          state_line: i_desc.state_line,
          state_word: i_desc.state_word,
          bag: i_desc.bag,
          skip: i_desc_skip,
          cause: i_desc_cause
      };
  assign rate_in = '{rate: i_rate, state: i_rate_state, bag: i_rate_bag};

  msm_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(BAGS)
  ) u_desc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_desc_valid),
      .o_push_ready(desc_push_ready),
      .i_push_data (desc_in),
      .o_pop_valid (desc_valid),
      .i_pop_ready (pop),
      .o_pop_data  (desc),
      .o_count     (desc_count)
  );

  msm_fifo #(
      .WIDTH($bits(rate_t)),
      .DEPTH(BAGS)
  ) u_rate (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_rate_valid),
      .o_push_ready(rate_push_ready),
      .i_push_data (rate_in),
      .o_pop_valid (rate_valid),
      .i_pop_ready (pop),
      .o_pop_data  (rate),
      .o_count     (rate_count)
  );

  // beat sequencer, one beat a cycle; a skipped bag frees its beats at once
  logic [PBEAT_IDX_W-1:0] beat_r;
  logic [PBEAT_IDX_W-1:0] beat_final;
  logic [      DIM_W-1:0] dim_less;
  logic [   FLIGHT_W-1:0] flight_r;
  logic [ LINE_CNT_W-1:0] line_count;
  logic                   credit_ok;
  logic                   head_ok;
  logic                   start;
  logic                   issue;
  logic                   issue_last;
  logic                   skip_fire;
  logic                   push_stage_valid;

  assign dim_less     = desc.dim - 1'b1;
  assign beat_final   = PBEAT_IDX_W'(dim_less >> 4);
  assign head_ok      = desc_valid && rate_valid;
  assign start        = beat_r == '0;
  assign credit_ok    = line_count + LINE_CNT_W'(flight_r) < LINE_CNT_W'(LINE_DEPTH);
  assign o_bag_valid  = head_ok && !desc.skip && start && credit_ok;
  assign o_skip_valid = head_ok && desc.skip;
  assign skip_fire    = o_skip_valid && i_skip_ready;
  assign issue        = head_ok && !desc.skip && credit_ok && (!start || i_bag_ready);
  assign issue_last   = issue && beat_r == beat_final;
  assign pop          = skip_fire || issue_last;
  assign o_bag_freed  = pop;
  assign o_buf_freed  = skip_fire ? FREED_W'(beat_final) + 1'b1 : FREED_W'(issue);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r   <= '0;
      flight_r <= '0;
    end else begin
      if (issue_last) begin
        beat_r <= '0;
      end else if (issue) begin
        beat_r <= beat_r + 1'b1;
      end
      flight_r <= flight_r + FLIGHT_W'(issue) - FLIGHT_W'(push_stage_valid);
    end
  end

  // bag record to the write-back
  always_comb begin
    o_bag            = '0;
    o_bag.kind       = UPD_ROW;
    o_bag.bag        = desc.bag;
    o_bag.table_id   = desc.table_id;
    o_bag.uniq       = desc.uniq;
    o_bag.tier       = desc.tier;
    o_bag.fmt        = desc.fmt;
    o_bag.dim        = desc.dim;
    o_bag.line       = desc.line;
    o_bag.lines      = desc.lines;
    o_bag.state_line = desc.state_line;
    o_bag.state_word = desc.state_word;
  end

  assign o_bag_state = i_optim == OPT_ADAGRAD;
  assign o_bag_state_value = rate.state;

  assign o_skip = '{
          tag: i_tag,
          sample : BATCH_W'(desc.uniq),
          table_id: desc.table_id,
          cause: desc.cause
      };

  // slices between the passes
  logic [BUF_PTR_W-1:0] wr_ptr_r;
  logic [BUF_PTR_W-1:0] rd_ptr_r;
  logic [ 2*WORD_W-1:0] buf_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
    end else begin
      if (i_buf_valid) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      rd_ptr_r <= rd_ptr_r + BUF_PTR_W'(o_buf_freed);
    end
  end

  msm_ram_1r1w #(
      .DEPTH(BUF_BEATS),
      .WIDTH(2 * WORD_W)
  ) u_buf (
      .i_clk  (i_clk),
      .i_re   (issue),
      .i_raddr(rd_ptr_r),
      .o_rdata(buf_rdata),
      .i_we   (i_buf_valid),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_buf_data)
  );

  // beat pipeline: read, operands, m * g, w - m * g, pack
  typedef struct packed {
    logic                   valid;
    logic [PBEAT_IDX_W-1:0] beat;
    logic                   last;
    fmt_e                   fmt;
    logic [DIM_W-1:0]       dim;
  } side_t;

  localparam int MUL_AT = 2;
  localparam int ADD_AT = MUL_AT + FP_MUL_STAGES;

  side_t              side_r      [  PIPE_STAGES];
  logic  [      31:0] read_rate_r;
  logic  [      31:0] op_rate_r;
  logic  [WORD_W-1:0] op_grad_r;
  logic  [WORD_W-1:0] op_row_r;
  logic  [WORD_W-1:0] row_delay_r [FP_MUL_STAGES];
  logic  [WORD_W-1:0] product;
  logic  [WORD_W-1:0] updated;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < PIPE_STAGES; stage++) begin
        side_r[stage].valid <= 1'b0;
      end
    end else begin
      side_r[0].valid <= issue;
      for (int stage = 1; stage < PIPE_STAGES; stage++) begin
        side_r[stage].valid <= side_r[stage-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    side_r[0].beat <= beat_r;
    side_r[0].last <= beat_r == beat_final;
    side_r[0].fmt  <= desc.fmt;
    side_r[0].dim  <= desc.dim;
    for (int stage = 1; stage < PIPE_STAGES; stage++) begin
      side_r[stage].beat <= side_r[stage-1].beat;
      side_r[stage].last <= side_r[stage-1].last;
      side_r[stage].fmt  <= side_r[stage-1].fmt;
      side_r[stage].dim  <= side_r[stage-1].dim;
    end
    read_rate_r    <= rate.rate;
    op_rate_r      <= read_rate_r;
    op_grad_r      <= buf_rdata[WORD_W-1:0];
    op_row_r       <= buf_rdata[2*WORD_W-1:WORD_W];
    row_delay_r[0] <= op_row_r;
    for (int stage = 1; stage < FP_MUL_STAGES; stage++) begin
      row_delay_r[stage] <= row_delay_r[stage-1];
    end
  end

  logic [HALF_W-1:0] half;

  for (genvar lane = 0; lane < PART_LANES; lane++) begin : g_lane
    logic [31:0] step;

    msm_fp32_mul u_mul (
        .i_clk (i_clk),
        .i_en  (1'b1),
        .i_a   (op_rate_r),
        .i_b   (op_grad_r[lane*32+:32]),
        .o_prod(product[lane*32+:32])
    );

    // subtraction adds the negated product
    assign step = {~product[lane*32+31], product[lane*32+:31]};

    msm_fp32_add u_sub (
        .i_clk(i_clk),
        .i_en (1'b1),
        .i_a  (row_delay_r[FP_MUL_STAGES-1][lane*32+:32]),
        .i_b  (step),
        .o_sum(updated[lane*32+:32])
    );

    msm_fp_pack u_pack (
        .i_fmt  (side_r[ADD_AT+FP_ADD_STAGES-1].fmt),
        .i_value(updated[lane*32+:32]),
        .o_half (half[lane*16+:16])
    );
  end

  // row format, registered ahead of the line assembly
  side_t              push_side;
  logic  [WORD_W-1:0] packed_r;

  assign push_side = side_r[PIPE_STAGES-1];
  assign push_stage_valid = push_side.valid;

  always_ff @(posedge i_clk) begin
    packed_r <= side_r[PIPE_STAGES-2].fmt == FMT_FP32 ? updated : {HALF_W'(0), half};
  end

  // two 16-bit beats make a line; strobes cover the row's bytes only
  logic                   push_fp32;
  logic                   push;
  logic [     HALF_W-1:0] low_r;
  logic [     LINE_W-1:0] push_data;
  logic [ROW_LINES_W-2:0] push_line;
  logic [           10:0] row_bytes;
  logic [           10:0] line_start;
  logic [           10:0] line_rest;
  logic [ AXI_STRB_W-1:0] push_strb;
  logic                   line_push_ready;

  assign push_fp32 = push_side.fmt == FMT_FP32;
  assign push = push_side.valid && (push_fp32 || push_side.beat[0] || push_side.last);
  assign push_data = push_fp32 ? packed_r
      : push_side.beat[0] ? {packed_r[HALF_W-1:0], low_r} : {HALF_W'(0), packed_r[HALF_W-1:0]};
  assign push_line = push_fp32 ? push_side.beat : {1'b0, push_side.beat[PBEAT_IDX_W-1:1]};
  assign row_bytes = push_fp32 ? {push_side.dim, 2'b00} : {1'b0, push_side.dim, 1'b0};
  assign line_start = 11'({push_line, 6'd0});
  assign line_rest = row_bytes - line_start;
  assign push_strb = line_rest >= 11'(LINE_BYTES) ? '1 : (AXI_STRB_W'(1) << line_rest[5:0]) - 1'b1;

  always_ff @(posedge i_clk) begin
    if (push_side.valid && !push_side.beat[0]) begin
      low_r <= packed_r[HALF_W-1:0];
    end
  end

  msm_fifo #(
      .WIDTH(1 + AXI_STRB_W + LINE_W),
      .DEPTH(LINE_DEPTH)
  ) u_lines (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(push),
      .o_push_ready(line_push_ready),
      .i_push_data ({push_side.last, push_strb, push_data}),
      .o_pop_valid (o_line_valid),
      .i_pop_ready (i_line_ready),
      .o_pop_data  ({o_line_last, o_line_strb, o_line_data}),
      .o_count     (line_count)
  );

  assign o_idle = !desc_valid && !rate_valid && flight_r == '0 && !o_line_valid;

`ifndef SYNTHESIS
  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_valid |-> desc_push_ready);
  a_rate_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rate_valid |-> rate_push_ready);
  a_rate_behind_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rate_count <= desc_count);
  a_rate_bag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_ok |-> rate.bag == desc.bag);
  a_line_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> line_push_ready);
  a_flight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r <= FLIGHT_W'(PIPE_STAGES));
  a_lines_of_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bag_valid |-> desc.lines == row_lines(
      desc.fmt, desc.dim
  ));
  a_trainable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bag_valid |-> desc.fmt inside {FMT_FP32, FMT_BF16, FMT_FP16} && desc.dim != '0);
  a_bag_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bag_valid && !i_bag_ready |=> o_bag_valid && $stable(
      o_bag
  ));
  a_skip_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_skip_valid && !i_skip_ready |=> o_skip_valid && $stable(
      o_skip
  ));
`endif

endmodule
