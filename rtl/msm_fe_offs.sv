module msm_fe_offs
  import msm_pkg::*;
#(
    parameter int BEATS_W = 7,
    parameter int ROUND_W = BATCH_W - 3,
    parameter int WORD_ADDR_W = ADDR_W - 2,
    parameter int EXPECT_DEPTH = 32,
    parameter int JOB_SEQ_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // offsets addresses from the table list
    input logic                   i_desc_we,
    input logic [      TABLE_W:0] i_desc_addr,
    input logic [WORD_ADDR_W-1:0] i_desc_offsets,

    // jobs, fetched ahead of the bag walk
    input  logic               i_job_valid,
    output logic               o_job_ready,
    input  logic [BATCH_W-1:0] i_job_batch,
    input  logic [NUM_T_W-1:0] i_job_tables,
    input  logic               i_job_half,

    // bag walk: last bag of a job, and the sample of the latest bag
    input logic               i_walk_done,
    input logic [BATCH_W-1:0] i_sample,

    // offsets stream
    output logic               o_req_valid,
    input  logic               i_req_ready,
    output logic [ ADDR_W-1:0] o_req_addr,
    output logic [BEATS_W-1:0] o_req_beats,
    input  logic               i_beat_valid,
    output logic               o_beat_ready,
    input  logic [ LINE_W-1:0] i_beat_data,
    input  logic               i_beat_err,

    // next line to land, in job, round and table-list order
    output logic [JOB_SEQ_W-1:0] o_landed_seq,
    output logic [  ROUND_W-1:0] o_landed_round,
    output logic [  NUM_T_W-1:0] o_landed_pos,

    // line reads of both round parities at {half, position}
    output logic              o_wr_busy,
    input  logic              i_rd_en,
    input  logic [ TABLE_W:0] i_rd_pos,
    output logic [LINE_W-1:0] o_rd_data[2],
    output logic              o_rd_err [2],

    output logic o_idle
);

  localparam int LINE_NUM_W = ADDR_W - 6;
  localparam int BANK_W = LINE_W + 1;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_DRAIN
  } state_e;

  typedef struct packed {
    logic               skip;
    logic               half;
    logic               parity;
    logic [TABLE_W-1:0] pos;
    logic               round_end;
    logic               job_end;
  } expect_t;

  state_e                             state_r;
  logic    [             BATCH_W-1:0] batch_r;
  logic    [             NUM_T_W-1:0] tables_r;
  logic                               half_r;
  logic    [             ROUND_W-1:0] last_round_r;
  logic    [             ROUND_W-1:0] round_r;
  logic    [             NUM_T_W-1:0] pos_r;
  logic    [             BATCH_W-1:0] sample_r;
  logic                               walk_done_r;
  logic                               walk_half_r;

  logic                               o1_valid_r;
  logic    [             ROUND_W-1:0] o1_round_r;
  logic    [             TABLE_W-1:0] o1_pos_r;
  logic                               o1_round_end_r;
  logic                               o1_job_end_r;
  logic                               ow_valid_r;
  logic    [         WORD_ADDR_W-1:0] ow_word_addr_r;
  logic    [             ROUND_W-1:0] ow_round_r;
  logic    [             TABLE_W-1:0] ow_pos_r;
  logic                               ow_round_end_r;
  logic                               ow_job_end_r;
  logic                               o2_valid_r;
  logic                               o2_need_r;
  logic    [                     3:0] o2_word_r;
  logic    [             ROUND_W-1:0] o2_round_r;
  logic    [             TABLE_W-1:0] o2_pos_r;
  logic                               o2_round_end_r;
  logic                               o2_job_end_r;
  logic    [          LINE_NUM_W-1:0] o2_line_r;

  logic    [           JOB_SEQ_W-1:0] landed_seq_r;
  logic    [             ROUND_W-1:0] landed_round_r;
  logic    [             NUM_T_W-1:0] landed_pos_r;
  logic                               wr_valid_r;
  logic                               wr_parity_r;
  logic    [               TABLE_W:0] wr_addr_r;
  logic                               wr_round_end_r;
  logic                               wr_job_end_r;
  logic    [              BANK_W-1:0] wr_data_r;

  logic                               rd_issue;
  logic                               last_step;
  logic    [         WORD_ADDR_W-1:0] o1_word_addr;
  logic                               ow_carry;
  logic    [             ROUND_W-1:0] ow_last;
  logic                               o2_carry;
  logic    [             ROUND_W-1:0] o2_reach;
  logic                               o2_permit;
  logic                               o2_skip;
  logic                               o2_fire;
  logic                               expect_push;
  logic                               expect_push_ready;
  expect_t                            expect_push_data;
  logic                               expect_valid;
  logic                               expect_pop;
  expect_t                            expect_head;
  // requests wait for room in the expect queue, so its fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [$clog2(EXPECT_DEPTH+3):0] expect_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               landed_step;
  logic                               step_round_end;
  logic                               step_job_end;

  // a job is taken once every line of the previous one is asked for
  assign o_job_ready = state_r == ST_IDLE;

  // addresses of this job's offsets arrays, reads yield to list writes
  assign rd_issue = state_r == ST_RUN && !i_desc_we && !o1_valid_r && !ow_valid_r &&
      (!o2_valid_r || o2_fire);
  assign last_step = round_r == last_round_r && pos_r == tables_r - 1'b1;

  msm_ram_sp #(
      .DEPTH(2 * NUM_TABLES),
      .WIDTH(WORD_ADDR_W)
  ) u_addr_ram (
      .i_clk  (i_clk),
      .i_ce   (i_desc_we || rd_issue),
      .i_we   (i_desc_we),
      .i_addr (i_desc_we ? i_desc_addr : {half_r, pos_r[TABLE_W-1:0]}),
      .i_wdata(i_desc_offsets),
      .o_rdata(o1_word_addr)
  );

  // last line of a table: (w0 + B) / 16
  assign ow_carry = 5'(ow_word_addr_r[3:0]) + 5'(batch_r[3:0]) >= 5'd16;
  assign ow_last = ROUND_W'(batch_r[BATCH_W-1:4]) + ROUND_W'(ow_carry);

  // A line may overwrite its parity once the walk of its own job has left the line two
  // rounds back. Rounds 0 and 1 go to the job's own half, which the job two back has left.
  assign o2_carry = 5'(o2_word_r) + 5'(sample_r[3:0]) >= 5'd16;
  assign o2_reach = ROUND_W'(sample_r[BATCH_W-1:4]) + ROUND_W'(o2_carry) + 1'b1;
  assign o2_permit = o2_round_r < ROUND_W'(2) || (walk_half_r == half_r && o2_reach >= o2_round_r);
  assign o2_skip = !o2_need_r;
  assign o_req_valid = o2_valid_r && o2_need_r && o2_permit && expect_push_ready;
  assign o_req_addr = {o2_line_r, 6'd0};
  assign o_req_beats = BEATS_W'(1);
  assign o2_fire = o2_valid_r && expect_push_ready && (o2_skip || (o2_permit && i_req_ready));

  assign expect_push = o2_fire;
  assign expect_push_data = '{
          skip: o2_skip,
          half: half_r,
          parity: o2_round_r[0],
          pos: o2_pos_r,
          round_end: o2_round_end_r,
          job_end: o2_job_end_r
      };

  msm_fifo #(
      .WIDTH($bits(expect_t)),
      .DEPTH(EXPECT_DEPTH)
  ) u_expect (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(expect_push),
      .o_push_ready(expect_push_ready),
      .i_push_data (expect_push_data),
      .o_pop_valid (expect_valid),
      .i_pop_ready (expect_pop),
      .o_pop_data  (expect_head),
      .o_count     (expect_count)
  );

  // one landing every other cycle, so a skip never meets a write
  assign expect_pop = expect_valid && !wr_valid_r && (expect_head.skip || i_beat_valid);
  assign o_beat_ready = expect_valid && !wr_valid_r && !expect_head.skip;
  assign landed_step = (expect_pop && expect_head.skip) || wr_valid_r;
  assign step_round_end = wr_valid_r ? wr_round_end_r : expect_head.round_end;
  assign step_job_end = wr_valid_r ? wr_job_end_r : expect_head.job_end;

  // issue sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ST_IDLE;
      round_r        <= '0;
      pos_r          <= '0;
      o1_valid_r     <= 1'b0;
      ow_valid_r     <= 1'b0;
      o2_valid_r     <= 1'b0;
      landed_seq_r   <= '0;
      landed_round_r <= '0;
      landed_pos_r   <= '0;
      wr_valid_r     <= 1'b0;
      sample_r       <= '0;
      walk_done_r    <= 1'b0;
      walk_half_r    <= 1'b0;
    end else begin
      // the walk's half turns with the sample reset, both a cycle after the last bag
      sample_r    <= i_sample;
      walk_done_r <= i_walk_done;
      if (walk_done_r) begin
        walk_half_r <= !walk_half_r;
      end

      unique case (state_r)
        ST_IDLE: begin
          if (i_job_valid) begin
            state_r <= ST_RUN;
            round_r <= '0;
            pos_r   <= '0;
          end
        end
        ST_RUN: begin
          if (rd_issue) begin
            if (last_step) begin
              state_r <= ST_DRAIN;
            end else if (pos_r == tables_r - 1'b1) begin
              pos_r   <= '0;
              round_r <= round_r + 1'b1;
            end else begin
              pos_r <= pos_r + 1'b1;
            end
          end
        end
        ST_DRAIN: begin
          if (!o1_valid_r && !ow_valid_r && !o2_valid_r) begin
            state_r <= ST_IDLE;
          end
        end
        default: state_r <= ST_IDLE;
      endcase

      o1_valid_r <= rd_issue;
      ow_valid_r <= o1_valid_r;
      if (ow_valid_r) begin
        o2_valid_r <= 1'b1;
      end else if (o2_fire) begin
        o2_valid_r <= 1'b0;
      end

      wr_valid_r <= expect_pop && !expect_head.skip;
      if (landed_step) begin
        if (step_job_end) begin
          landed_seq_r   <= landed_seq_r + 1'b1;
          landed_round_r <= '0;
          landed_pos_r   <= '0;
        end else if (step_round_end) begin
          landed_pos_r   <= '0;
          landed_round_r <= landed_round_r + 1'b1;
        end else begin
          landed_pos_r <= landed_pos_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_job_ready && i_job_valid) begin
      batch_r      <= i_job_batch;
      tables_r     <= i_job_tables;
      half_r       <= i_job_half;
      // rounded up from the upper bits, because B + 15 overflows at the largest batches
      last_round_r <= ROUND_W'(i_job_batch[BATCH_W-1:4]) + ROUND_W'(i_job_batch[3:0] != '0);
    end
    if (rd_issue) begin
      o1_round_r     <= round_r;
      o1_pos_r       <= pos_r[TABLE_W-1:0];
      o1_round_end_r <= pos_r == tables_r - 1'b1;
      o1_job_end_r   <= last_step;
    end
    // the RAM output is registered before the line add, because the macros
    // sit far from the request logic
    if (o1_valid_r) begin
      ow_word_addr_r <= o1_word_addr;
      ow_round_r     <= o1_round_r;
      ow_pos_r       <= o1_pos_r;
      ow_round_end_r <= o1_round_end_r;
      ow_job_end_r   <= o1_job_end_r;
    end
    if (ow_valid_r) begin
      o2_need_r      <= ow_round_r <= ow_last;
      o2_word_r      <= ow_word_addr_r[3:0];
      o2_round_r     <= ow_round_r;
      o2_pos_r       <= ow_pos_r;
      o2_line_r      <= ow_word_addr_r[WORD_ADDR_W-1:4] + LINE_NUM_W'(ow_round_r);
      o2_round_end_r <= ow_round_end_r;
      o2_job_end_r   <= ow_job_end_r;
    end
    if (expect_pop && !expect_head.skip) begin
      wr_parity_r    <= expect_head.parity;
      wr_addr_r      <= {expect_head.half, expect_head.pos};
      wr_round_end_r <= expect_head.round_end;
      wr_job_end_r   <= expect_head.job_end;
      wr_data_r      <= {i_beat_err, i_beat_data};
    end
  end

  // Line banks by round parity, each with a half per job in flight. The error bit
  // sits in its own flop array to keep the line a whole number of macro columns.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic bank_we;

    assign bank_we = wr_valid_r && wr_parity_r == 1'(b);

    msm_ram_sp #(
        .DEPTH(2 * NUM_TABLES),
        .WIDTH(LINE_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_ce   (bank_we || i_rd_en),
        .i_we   (bank_we),
        .i_addr (bank_we ? wr_addr_r : i_rd_pos),
        .i_wdata(wr_data_r[LINE_W-1:0]),
        .o_rdata(o_rd_data[b])
    );

    msm_ram_sp #(
        .DEPTH(2 * NUM_TABLES),
        .WIDTH(1)
    ) u_bank_err (
        .i_clk  (i_clk),
        .i_ce   (bank_we || i_rd_en),
        .i_we   (bank_we),
        .i_addr (bank_we ? wr_addr_r : i_rd_pos),
        .i_wdata(wr_data_r[LINE_W]),
        .o_rdata(o_rd_err[b])
    );
  end

  assign o_wr_busy      = wr_valid_r;
  assign o_landed_seq   = landed_seq_r;
  assign o_landed_round = landed_round_r;
  assign o_landed_pos   = landed_pos_r;
  assign o_idle         = state_r == ST_IDLE && !expect_valid && !wr_valid_r;

`ifndef SYNTHESIS
  // jobs taken whose walk has not ended, for the half check
  logic [JOB_SEQ_W-1:0] check_taken_r;
  logic [JOB_SEQ_W-1:0] check_walked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_taken_r  <= '0;
      check_walked_r <= '0;
    end else begin
      check_taken_r  <= check_taken_r + JOB_SEQ_W'(o_job_ready && i_job_valid);
      check_walked_r <= check_walked_r + JOB_SEQ_W'(i_walk_done);
    end
  end

  a_half_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_job_ready && i_job_valid |-> JOB_SEQ_W'(check_taken_r - check_walked_r) <= JOB_SEQ_W'(1));
  a_read_yields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rd_en && wr_valid_r));
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid && !i_req_ready |=> $stable(
      o_req_addr
  ));
  a_no_stray_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> expect_valid);
  a_job_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid && o_job_ready |-> !o1_valid_r && !ow_valid_r && !o2_valid_r);
  a_late_round_own_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && o2_round_r >= ROUND_W'(2) |-> walk_half_r == half_r);
  a_last_round :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_RUN |-> (ROUND_W + 4)'({last_round_r, 4'd0}) >= (ROUND_W + 4)'(batch_r) &&
        (ROUND_W + 4)'({last_round_r, 4'd0}) < (ROUND_W + 4)'(batch_r) + (ROUND_W + 4)'(16));
  a_job_end_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    expect_push && expect_push_data.job_end |-> expect_push_data.round_end);
`endif

endmodule
