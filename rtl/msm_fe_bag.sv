module msm_fe_bag
  import msm_pkg::*;
#(
    parameter int BEATS_W = 7,
    parameter int ROUND_W = BATCH_W - 3,
    parameter int WORD_ADDR_W = ADDR_W - 2,
    parameter int OUT_DEPTH = 8,
    parameter int BAG_DEPTH = BAG_SLOTS,
    parameter int JOB_SEQ_W = 3,
    parameter int JOB_CNT_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // checked jobs
    input  logic                  i_walk_valid,
    output logic                  o_walk_ready,
    input  logic  [JOB_TAG_W-1:0] i_walk_tag,
    input  logic                  i_walk_copy,
    input  ofmt_e                 i_walk_ofmt,
    input  logic  [  BATCH_W-1:0] i_walk_batch,
    input  logic  [  NUM_T_W-1:0] i_walk_tables,
    input  logic                  i_walk_half,
    input  logic                  i_walk_hold,
    input  logic  [JOB_CNT_W-1:0] i_walk_need,
    output logic                  o_walk_done,
    output logic                  o_walk_idle,

    // table-descriptor writes
    input logic                    i_desc_we,
    input logic  [      TABLE_W:0] i_desc_addr,
    input logic  [    TABLE_W-1:0] i_desc_table,
    input pool_e                   i_desc_pool,
    input logic  [            3:0] i_desc_offsets_word,
    input logic  [WORD_ADDR_W-1:0] i_desc_indices,
    input logic  [WORD_ADDR_W-1:0] i_desc_weights,

    // offsets lines
    output logic                 o_offs_done,
    output logic [  BATCH_W-1:0] o_offs_sample,
    input  logic [JOB_SEQ_W-1:0] i_landed_seq,
    input  logic [  ROUND_W-1:0] i_landed_round,
    input  logic [  NUM_T_W-1:0] i_landed_pos,
    input  logic                 i_offs_wr_busy,
    output logic                 o_offs_rd_en,
    output logic [    TABLE_W:0] o_offs_rd_pos,
    input  logic [   LINE_W-1:0] i_offs_rd_data[2],
    input  logic                 i_offs_rd_err [2],


    // admitted bags
    output logic                   o_bag_valid,
    input  logic                   i_bag_ready,
    output close_t                 o_bag,
    output logic   [  TABLE_W-1:0] o_bag_tpos,
    output logic                   o_bag_copy,
    output logic                   o_bag_hold,
    output logic   [JOB_CNT_W-1:0] o_bag_need,

    // index and weight fetches
    output logic                   o_idx_valid,
    input  logic                   i_idx_ready,
    output logic [LINE_ADDR_W-1:0] o_idx_line,
    output logic [    BEATS_W-1:0] o_idx_beats,
    output logic [    BEATS_W-1:0] o_idx_first,
    output logic [  BAG_LEN_W-1:0] o_idx_len,
    output logic [            3:0] o_idx_word,
    output logic                   o_wgt_valid,
    input  logic                   i_wgt_ready,
    output logic [LINE_ADDR_W-1:0] o_wgt_line,
    output logic [    BEATS_W-1:0] o_wgt_beats,
    output logic [    BEATS_W-1:0] o_wgt_first,
    output logic [  BAG_LEN_W-1:0] o_wgt_len,
    output logic [            3:0] o_wgt_word,

    output logic o_idle
);

  localparam int A_DEPTH = 4;
  localparam int POS_W = BATCH_W + 1;
  localparam int JOB_DEPTH = 2;

  typedef struct packed {
    logic [JOB_TAG_W-1:0] tag;
    logic                 copy;
    ofmt_e                ofmt;
    logic [BATCH_W-1:0]   batch;
    logic [NUM_T_W-1:0]   tables;
    logic                 half;
    logic                 hold;
    logic [JOB_CNT_W-1:0] need;
  } job_t;

  typedef struct packed {
    logic [TABLE_W-1:0]     table_id;
    pool_e                  pool;
    logic [3:0]             offsets_word;
    logic [WORD_ADDR_W-1:0] indices;
    logic [WORD_ADDR_W-1:0] weights;
  } desc_t;

  // the walk runs into the next job while this one drains, so every entry names its job
  typedef struct packed {
    logic [JOB_TAG_W-1:0]       tag;
    logic                       copy;
    ofmt_e                      ofmt;
    logic                       half;
    logic                       hold;
    logic [JOB_CNT_W-1:0]       need;
    logic [JOB_SEQ_W-1:0]       seq;
    logic [BATCH_W-1:0] sample;
    logic [TABLE_W-1:0]         pos;
    logic [TABLE_W-1:0]         table_id;
    pool_e                      pool;
    logic [WORD_ADDR_W-1:0]     indices;
    logic [WORD_ADDR_W-1:0]     weights;
    logic [ROUND_W-1:0]         end_round;
    logic [3:0]                 start_word;
    logic                       start_parity;
    logic [3:0]                 end_word;
    logic                       end_parity;
    logic                       job_last;
  } walk_t;

  // the walk may already be on the next job, so every bag carries its own map copy
  // and the completion count that its job waits for
  typedef struct packed {
    close_t               bag;
    logic [TABLE_W-1:0]   tpos;
    logic                 copy;
    logic                 hold;
    logic [JOB_CNT_W-1:0] need;
  } bag_rec_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [BEATS_W-1:0]     beats;
    logic [BEATS_W-1:0]     first;
    logic [BAG_LEN_W-1:0]   len;
    logic [3:0]             word;
  } fetch_t;

  // jobs
  job_t                             walk_job;
  job_t                             job_head;
  logic                             job_valid;
  logic     [$clog2(JOB_DEPTH+3):0] job_count;
  job_t                             job_r;
  logic     [        JOB_SEQ_W-1:0] seq_r;
  logic     [        JOB_SEQ_W-1:0] seq_next_r;
  logic                             job_start;

  // part A: descriptor read and offsets position
  logic                             a_busy_r;
  logic     [          BATCH_W-1:0] a_sample_r;
  logic     [          TABLE_W-1:0] a_pos_r;
  logic                             a1_valid_r;
  logic     [          BATCH_W-1:0] a1_sample_r;
  logic     [          TABLE_W-1:0] a1_pos_r;
  logic                             a1_last_r;
  logic                             a_issue;
  logic                             a_last;
  desc_t                            desc_wdata;
  desc_t                            desc_rdata;
  logic     [            POS_W-1:0] a1_end_pos;
  logic     [                  4:0] a1_start_pos;
  walk_t                            a1_walk;
  logic                             fa_push_ready;
  logic                             fa_valid;
  walk_t                            fa_head;
  logic     [  $clog2(A_DEPTH+3):0] fa_count;

  // part B: offsets read, length and fetch addresses
  logic     [          BATCH_W-1:0] b_sample_r;
  logic                             b1_valid_r;
  walk_t                            b1_r;
  logic                             b2_valid_r;
  walk_t                            b2_r;
  logic     [                 31:0] b2_start_r;
  logic     [                 31:0] b2_end_r;
  logic                             b2_err_r;
  logic                             b3_valid_r;
  walk_t                            b3_r;
  logic                             b3_err_r;
  logic     [                 32:0] b3_len_r;
  logic     [      WORD_ADDR_W-1:0] b3_idx_start_r;
  logic     [                 10:0] b3_idx_end_r;
  logic     [      WORD_ADDR_W-1:0] b3_wgt_start_r;
  logic     [                 10:0] b3_wgt_end_r;
  logic                             b4_valid_r;
  // the last stage keeps the walk entry whole and reads only its job and bag fields
  /* verilator lint_off UNUSEDSIGNAL */
  walk_t                            b4_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             b4_err_r;
  logic                             b4_bad_r;
  logic     [        BAG_LEN_W-1:0] b4_len_r;
  logic     [      WORD_ADDR_W-1:0] b4_idx_start_r;
  logic     [                  6:0] b4_idx_last_r;
  logic     [      WORD_ADDR_W-1:0] b4_wgt_start_r;
  logic     [                  6:0] b4_wgt_last_r;
  logic     [                  6:0] b3_idx_last;
  logic     [                  6:0] b3_wgt_last;
  logic     [        JOB_SEQ_W-1:0] b_seq_gap;
  logic                             b_landed;
  logic                             b_room;
  logic                             b_issue;
  logic     [                  2:0] b_inflight;
  logic     [                 31:0] b1_start;
  logic     [                 31:0] b1_end;
  logic                             b1_err;
  logic                             b4_fetch;
  logic                             b4_wfetch;
  close_t                           b4_bag;
  fetch_t                           b4_idx;
  fetch_t                           b4_wgt;

  // output queues
  logic                             bag_push_ready;
  logic                             bag_head_valid;
  logic                             bag_head_ready;
  bag_rec_t                         b4_rec;
  bag_rec_t                         bag_head;
  bag_rec_t                         bag_out;
  logic                             idx_push_ready;
  logic                             wgt_push_ready;
  logic     [$clog2(BAG_DEPTH+3):0] bag_count;
  logic     [$clog2(OUT_DEPTH+3):0] idx_count;
  logic     [$clog2(OUT_DEPTH+3):0] wgt_count;
  fetch_t                           idx_head;
  fetch_t                           wgt_head;

  // fetch span of one bag: lines, and beats up to the 4 KB page
  function automatic fetch_t fetch_span(input logic [WORD_ADDR_W-1:0] first_word,
                                        input logic [6:0] last_line,
                                        input logic [BAG_LEN_W-1:0] len);
    fetch_t span;
    logic [BEATS_W-1:0] page_left;
    span.line  = first_word[WORD_ADDR_W-1:4];
    span.beats = BEATS_W'(last_line - first_word[10:4]) + 1'b1;
    page_left  = BEATS_W'(7'd64 - 7'(first_word[9:4]));
    span.first = span.beats < page_left ? span.beats : page_left;
    span.len   = len;
    span.word  = first_word[3:0];
    return span;
  endfunction

  // job queue, popped by part A once it has read the last descriptor
  assign walk_job = '{
          tag: i_walk_tag,
          copy: i_walk_copy,
          ofmt: i_walk_ofmt,
          batch: i_walk_batch,
          tables: i_walk_tables,
          half: i_walk_half,
          hold: i_walk_hold,
          need: i_walk_need
      };

  msm_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_walk_valid),
      .o_push_ready(o_walk_ready),
      .i_push_data (walk_job),
      .o_pop_valid (job_valid),
      .i_pop_ready (job_start),
      .o_pop_data  (job_head),
      .o_count     (job_count)
  );

  assign job_start = job_valid && !a_busy_r;

  always_ff @(posedge i_clk) begin
    if (job_start) begin
      job_r <= job_head;
      seq_r <= seq_next_r;
    end
  end

  // descriptor RAM, {half, position}; reads yield to list writes
  assign desc_wdata = '{
          table_id: i_desc_table,
          pool: i_desc_pool,
          offsets_word: i_desc_offsets_word,
          indices: i_desc_indices,
          weights: i_desc_weights
      };
  assign a_issue = a_busy_r && !i_desc_we && (32'(fa_count) + 32'(a1_valid_r) < A_DEPTH);
  assign a_last = a_sample_r == job_r.batch - 1'b1 && NUM_T_W'(a_pos_r) == job_r.tables - 1'b1;

  msm_ram_sp #(
      .DEPTH(2 * NUM_TABLES),
      .WIDTH($bits(desc_t))
  ) u_desc_ram (
      .i_clk  (i_clk),
      .i_ce   (i_desc_we || a_issue),
      .i_we   (i_desc_we),
      .i_addr (i_desc_we ? i_desc_addr : {job_r.half, a_pos_r}),
      .i_wdata(desc_wdata),
      .o_rdata(desc_rdata)
  );

  // offsets positions of the bag: start at w0 + s, end at w0 + s + 1
  assign a1_end_pos   = POS_W'(a1_sample_r) + POS_W'(desc_rdata.offsets_word) + 1'b1;
  assign a1_start_pos = 5'(a1_sample_r[4:0]) + 5'(desc_rdata.offsets_word);

  always_comb begin
    a1_walk              = '0;
    a1_walk.tag          = job_r.tag;
    a1_walk.copy         = job_r.copy;
    a1_walk.ofmt         = job_r.ofmt;
    a1_walk.half         = job_r.half;
    a1_walk.hold         = job_r.hold;
    a1_walk.need         = job_r.need;
    a1_walk.seq          = seq_r;
    a1_walk.sample       = a1_sample_r;
    a1_walk.pos          = a1_pos_r;
    a1_walk.table_id     = desc_rdata.table_id;
    a1_walk.pool         = desc_rdata.pool;
    a1_walk.indices      = desc_rdata.indices;
    a1_walk.weights      = desc_rdata.weights;
    a1_walk.end_round    = ROUND_W'(a1_end_pos[POS_W-1:4]);
    a1_walk.start_word   = a1_start_pos[3:0];
    a1_walk.start_parity = a1_start_pos[4];
    a1_walk.end_word     = a1_end_pos[3:0];
    a1_walk.end_parity   = a1_end_pos[4];
    a1_walk.job_last     = a1_last_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_next_r <= '0;
      a_busy_r   <= 1'b0;
      a_sample_r <= '0;
      a_pos_r    <= '0;
      a1_valid_r <= 1'b0;
    end else begin
      if (job_start) begin
        seq_next_r <= seq_next_r + 1'b1;
        a_busy_r   <= 1'b1;
        a_sample_r <= '0;
        a_pos_r    <= '0;
      end else if (a_issue) begin
        if (a_last) begin
          a_busy_r <= 1'b0;
        end else if (NUM_T_W'(a_pos_r) == job_r.tables - 1'b1) begin
          a_pos_r    <= '0;
          a_sample_r <= a_sample_r + 1'b1;
        end else begin
          a_pos_r <= a_pos_r + 1'b1;
        end
      end
      a1_valid_r <= a_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_issue) begin
      a1_sample_r <= a_sample_r;
      a1_pos_r    <= a_pos_r;
      a1_last_r   <= a_last;
    end
  end

  msm_fifo #(
      .WIDTH($bits(walk_t)),
      .DEPTH(A_DEPTH)
  ) u_walk_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(a1_valid_r),
      .o_push_ready(fa_push_ready),
      .i_push_data (a1_walk),
      .o_pop_valid (fa_valid),
      .i_pop_ready (b_issue),
      .o_pop_data  (fa_head),
      .o_count     (fa_count)
  );

  // part B issue: end offset landed and room downstream. The landing point is one job
  // behind the walk (trailing skips) up to two ahead (the next job landed whole), so the
  // job number difference is taken signed.
  assign b_seq_gap = fa_head.seq - i_landed_seq;
  assign b_landed = b_seq_gap[JOB_SEQ_W-1] || (b_seq_gap == '0 &&
      {fa_head.end_round, NUM_T_W'(fa_head.pos)} < {i_landed_round, i_landed_pos});
  assign b_inflight = 3'(b1_valid_r) + 3'(b2_valid_r) + 3'(b3_valid_r) + 3'(b4_valid_r);
  assign b_room = 32'(bag_count) + 32'(b_inflight) < BAG_DEPTH &&
      32'(idx_count) + 32'(b_inflight) < OUT_DEPTH &&
      32'(wgt_count) + 32'(b_inflight) < OUT_DEPTH;
  assign b_issue = fa_valid && b_landed && !i_offs_wr_busy && b_room;

  assign o_offs_rd_en = b_issue;
  assign o_offs_rd_pos = {fa_head.half, fa_head.pos};
  assign o_offs_sample = b_sample_r;
  assign o_offs_done = b_issue && fa_head.job_last;
  assign o_walk_done = o_offs_done;

  // offsets words of the bag
  assign b1_start = i_offs_rd_data[b1_r.start_parity][32*b1_r.start_word+:32];
  assign b1_end = i_offs_rd_data[b1_r.end_parity][32*b1_r.end_word+:32];
  assign b1_err = i_offs_rd_err[b1_r.start_parity] || i_offs_rd_err[b1_r.end_parity];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_sample_r <= '0;
      b1_valid_r <= 1'b0;
      b2_valid_r <= 1'b0;
      b3_valid_r <= 1'b0;
      b4_valid_r <= 1'b0;
    end else begin
      // the sample restarts at a job's last bag, so the next job's offsets wait for its own walk
      if (b_issue) begin
        b_sample_r <= fa_head.job_last ? '0 : fa_head.sample;
      end
      b1_valid_r <= b_issue;
      b2_valid_r <= b1_valid_r;
      b3_valid_r <= b2_valid_r;
      b4_valid_r <= b3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b1_r           <= fa_head;

    b2_r           <= b1_r;
    b2_start_r     <= b1_start;
    b2_end_r       <= b1_end;
    b2_err_r       <= b1_err;

    b3_r           <= b2_r;
    b3_err_r       <= b2_err_r;
    b3_len_r       <= {1'b0, b2_end_r} - {1'b0, b2_start_r};
    b3_idx_start_r <= b2_r.indices + WORD_ADDR_W'(b2_start_r);
    b3_idx_end_r   <= b2_r.indices[10:0] + b2_end_r[10:0];
    b3_wgt_start_r <= b2_r.weights + WORD_ADDR_W'(b2_start_r);
    b3_wgt_end_r   <= b2_r.weights[10:0] + b2_end_r[10:0];

    b4_r           <= b3_r;
    b4_err_r       <= b3_err_r;
    b4_bad_r       <= b3_len_r[32] || b3_len_r[31:0] > 32'(MAX_BAG_LEN);
    b4_len_r       <= BAG_LEN_W'(b3_len_r);
    b4_idx_start_r <= b3_idx_start_r;
    b4_idx_last_r  <= b3_idx_last;
    b4_wgt_start_r <= b3_wgt_start_r;
    b4_wgt_last_r  <= b3_wgt_last;
  end

  // line of the last element, low bits only
  assign b3_idx_last = b3_idx_end_r[10:4] - 7'(b3_idx_end_r[3:0] == 4'd0);
  assign b3_wgt_last = b3_wgt_end_r[10:4] - 7'(b3_wgt_end_r[3:0] == 4'd0);

  // bag record and fetches
  assign b4_fetch  = !b4_err_r && !b4_bad_r && b4_len_r != '0;
  assign b4_wfetch = b4_fetch && b4_r.pool == POOL_WSUM;
  assign b4_idx    = fetch_span(b4_idx_start_r, b4_idx_last_r, b4_len_r);
  assign b4_wgt    = fetch_span(b4_wgt_start_r, b4_wgt_last_r, b4_len_r);

  always_comb begin
    b4_bag          = '0;
    b4_bag.tag      = b4_r.tag;
    b4_bag.sample   = b4_r.sample;
    b4_bag.table_id = b4_r.table_id;
    b4_bag.pool     = b4_r.pool;
    b4_bag.ofmt     = b4_r.ofmt;
    if (b4_err_r) begin
      b4_bag.err.csr_resp = 1'b1;
    end else if (b4_bad_r) begin
      b4_bag.err.bag_bad = 1'b1;
    end else begin
      b4_bag.len = b4_len_r;
    end
  end

  assign b4_rec = '{
          bag: b4_bag,
          tpos: b4_r.pos,
          copy: b4_r.copy,
          hold: b4_r.hold,
          need: b4_r.need
      };

  // bag records wait here while their indices are read; they take a bag slot only
  // at classification, so the queue covers the host read latency
  msm_fifo #(
      .WIDTH($bits(bag_rec_t)),
      .DEPTH(BAG_DEPTH)
  ) u_bag_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(b4_valid_r),
      .o_push_ready(bag_push_ready),
      .i_push_data (b4_rec),
      .o_pop_valid (bag_head_valid),
      .i_pop_ready (bag_head_ready),
      .o_pop_data  (bag_head),
      .o_count     (bag_count)
  );

  // the lookup handshake ends at the skid, short of the queue's RAM read
  msm_skid #(
      .WIDTH($bits(bag_rec_t))
  ) u_bag_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(bag_head_valid),
      .o_ready(bag_head_ready),
      .i_data (bag_head),
      .o_valid(o_bag_valid),
      .i_ready(i_bag_ready),
      .o_data (bag_out)
  );

  assign o_bag      = bag_out.bag;
  assign o_bag_tpos = bag_out.tpos;
  assign o_bag_copy = bag_out.copy;
  assign o_bag_hold = bag_out.hold;
  assign o_bag_need = bag_out.need;

  msm_fifo #(
      .WIDTH($bits(fetch_t)),
      .DEPTH(OUT_DEPTH)
  ) u_idx_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(b4_valid_r && b4_fetch),
      .o_push_ready(idx_push_ready),
      .i_push_data (b4_idx),
      .o_pop_valid (o_idx_valid),
      .i_pop_ready (i_idx_ready),
      .o_pop_data  (idx_head),
      .o_count     (idx_count)
  );

  msm_fifo #(
      .WIDTH($bits(fetch_t)),
      .DEPTH(OUT_DEPTH)
  ) u_wgt_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(b4_valid_r && b4_wfetch),
      .o_push_ready(wgt_push_ready),
      .i_push_data (b4_wgt),
      .o_pop_valid (o_wgt_valid),
      .i_pop_ready (i_wgt_ready),
      .o_pop_data  (wgt_head),
      .o_count     (wgt_count)
  );

  assign o_idx_line = idx_head.line;
  assign o_idx_beats = idx_head.beats;
  assign o_idx_first = idx_head.first;
  assign o_idx_len = idx_head.len;
  assign o_idx_word = idx_head.word;
  assign o_wgt_line = wgt_head.line;
  assign o_wgt_beats = wgt_head.beats;
  assign o_wgt_first = wgt_head.first;
  assign o_wgt_len = wgt_head.len;
  assign o_wgt_word = wgt_head.word;

  // every fetch of the jobs taken so far is handed on
  assign o_walk_idle = !job_valid && !a_busy_r && !a1_valid_r && !fa_valid && b_inflight == '0 &&
      !o_idx_valid && !o_wgt_valid;

  assign o_idle = !job_valid && !a_busy_r && !a1_valid_r && !fa_valid && b_inflight == '0 &&
      bag_count == '0 && !o_bag_valid && !o_idx_valid && !o_wgt_valid;

`ifndef SYNTHESIS
  a_walk_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a1_valid_r |-> fa_push_ready);
  a_out_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b4_valid_r |-> bag_push_ready && idx_push_ready && wgt_push_ready);
  a_read_yields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(a_issue && i_desc_we));
  a_walk_job_tables :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_valid |-> i_walk_tables != '0 && i_walk_tables <= NUM_T_W'(NUM_TABLES) &&
        i_walk_batch != '0);
  a_job_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(job_count) <= JOB_DEPTH);
  a_landed_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fa_valid |-> b_seq_gap == JOB_SEQ_W'(1) || b_seq_gap == '0 || b_seq_gap == '1 ||
        b_seq_gap == JOB_SEQ_W'(-2));
  a_fetch_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b4_valid_r && b4_fetch |-> b4_idx.beats != '0 && b4_idx.beats <= BEATS_W'(65));
`endif

endmodule
