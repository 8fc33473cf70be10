module msm_fe_fwd
  import msm_pkg::*;
  import msm_fe_pkg::JOB_CNT_W;
  import msm_fe_pkg::count_reached;
#(
    parameter int TIER_LINES = 32768,
    parameter int BEATS_W = 7,
    parameter int ROUND_W = BATCH_W - 3,
    parameter int WORD_ADDR_W = ADDR_W - 2,
    parameter int JOB_SEQ_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // table descriptors
    input logic                    i_desc_we,
    input logic  [      TABLE_W:0] i_desc_addr,
    input logic  [    TABLE_W-1:0] i_desc_table,
    input pool_e                   i_desc_pool,
    input logic  [WORD_ADDR_W-1:0] i_desc_offsets,
    input logic  [WORD_ADDR_W-1:0] i_desc_indices,
    input logic  [WORD_ADDR_W-1:0] i_desc_weights,

    // checked forward jobs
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
    input  logic  [JOB_CNT_W-1:0] i_done_cnt,

    // offsets stream
    output logic               o_offs_req_valid,
    input  logic               i_offs_req_ready,
    output logic [ ADDR_W-1:0] o_offs_req_addr,
    output logic [BEATS_W-1:0] o_offs_req_beats,
    input  logic               i_offs_beat_valid,
    output logic               o_offs_beat_ready,
    input  logic [ LINE_W-1:0] i_offs_beat_data,
    input  logic               i_offs_beat_err,
    output logic               o_offs_idle,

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

    // index and weight pairs
    input  logic        i_idx_pair_valid,
    output logic        o_idx_pair_ready,
    input  logic [31:0] i_idx_pair_data [2],
    input  logic [ 1:0] i_idx_pair_err,
    input  logic        i_idx_pair_two,
    input  logic        i_idx_pair_last,
    input  logic        i_wgt_pair_valid,
    output logic        o_wgt_pair_ready,
    input  logic [31:0] i_wgt_pair_data [2],
    input  logic [ 1:0] i_wgt_pair_err,

    // bag slots freed by the merger, and taken by backward bags
    input  logic                  i_slot_free,
    input  logic                  i_slot_take,
    output logic                  o_slot_avail,
    output logic [BAG_SLOT_W-1:0] o_slot_seq,

    // placement lookup
    output logic                    o_pl_req_valid,
    input  logic                    i_pl_req_ready,
    output logic                    o_pl_req_copy,
    output logic      [TABLE_W-1:0] o_pl_req_table,
    input  logic                    i_pl_rsp_valid,
    input  map_meta_t               i_pl_rsp_meta,
    input  map_word_t               i_pl_rsp_word,

    // rows and bag close records
    output logic   o_off_valid,
    input  logic   i_off_ready,
    output row_t   o_off_row,
    output logic   o_on_valid,
    input  logic   i_on_ready,
    output row_t   o_on_row,
    output logic   o_close_valid,
    input  logic   i_close_ready,
    output close_t o_close,

    output logic o_idle
);

  // offsets
  logic                   offs_job_ready;
  logic                   bag_job_ready;
  logic                   offs_done;
  logic   [  BATCH_W-1:0] offs_sample;
  logic   [JOB_SEQ_W-1:0] landed_seq;
  logic   [  ROUND_W-1:0] landed_round;
  logic   [  NUM_T_W-1:0] landed_pos;
  logic                   offs_wr_busy;
  logic                   offs_rd_en;
  logic   [    TABLE_W:0] offs_rd_pos;
  logic   [   LINE_W-1:0] offs_rd_data   [2];
  logic                   offs_rd_err    [2];

  // bags
  logic                   bag_valid;
  logic                   bag_ready;
  close_t                 bag;
  logic   [  TABLE_W-1:0] bag_tpos;
  logic                   bag_copy;
  logic                   bag_hold;
  logic   [JOB_CNT_W-1:0] bag_need;
  logic                   bag_gate;
  logic                   bag_idle;

  // classification and dispatch
  logic                   info_valid;
  logic                   info_ready;
  close_t                 info;
  logic                   loc_valid;
  logic                   loc_ready;
  logic                   loc_first;
  logic                   loc_last;
  logic                   loc_new_sample;
  logic                   loc_new_job;
  logic   [          1:0] loc_use;
  tier_e                  loc_tier       [2];
  row_t                   loc_row        [2];
  err_t                   loc_err;
  logic                   cls_idle;
  logic                   disp_idle;

  // checked jobs to the offsets fetch and the bag walk together
  assign o_walk_ready = offs_job_ready && bag_job_ready;

  msm_fe_offs #(
      .BEATS_W    (BEATS_W),
      .ROUND_W    (ROUND_W),
      .WORD_ADDR_W(WORD_ADDR_W),
      .JOB_SEQ_W  (JOB_SEQ_W)
  ) u_offs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_desc_we     (i_desc_we),
      .i_desc_addr   (i_desc_addr),
      .i_desc_offsets(i_desc_offsets),
      .i_job_valid   (i_walk_valid && bag_job_ready),
      .o_job_ready   (offs_job_ready),
      .i_job_batch   (i_walk_batch),
      .i_job_tables  (i_walk_tables),
      .i_job_half    (i_walk_half),
      .i_walk_done   (offs_done),
      .i_sample      (offs_sample),
      .o_req_valid   (o_offs_req_valid),
      .i_req_ready   (i_offs_req_ready),
      .o_req_addr    (o_offs_req_addr),
      .o_req_beats   (o_offs_req_beats),
      .i_beat_valid  (i_offs_beat_valid),
      .o_beat_ready  (o_offs_beat_ready),
      .i_beat_data   (i_offs_beat_data),
      .i_beat_err    (i_offs_beat_err),
      .o_landed_seq  (landed_seq),
      .o_landed_round(landed_round),
      .o_landed_pos  (landed_pos),
      .o_wr_busy     (offs_wr_busy),
      .i_rd_en       (offs_rd_en),
      .i_rd_pos      (offs_rd_pos),
      .o_rd_data     (offs_rd_data),
      .o_rd_err      (offs_rd_err),
      .o_idle        (o_offs_idle)
  );

  msm_fe_bag #(
      .BEATS_W    (BEATS_W),
      .ROUND_W    (ROUND_W),
      .WORD_ADDR_W(WORD_ADDR_W),
      .JOB_SEQ_W  (JOB_SEQ_W),
      .JOB_CNT_W  (JOB_CNT_W)
  ) u_bag (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_walk_valid       (i_walk_valid && offs_job_ready),
      .o_walk_ready       (bag_job_ready),
      .i_walk_tag         (i_walk_tag),
      .i_walk_copy        (i_walk_copy),
      .i_walk_ofmt        (i_walk_ofmt),
      .i_walk_batch       (i_walk_batch),
      .i_walk_tables      (i_walk_tables),
      .i_walk_half        (i_walk_half),
      .i_walk_hold        (i_walk_hold),
      .i_walk_need        (i_walk_need),
      .o_walk_done        (o_walk_done),
      .o_walk_idle        (o_walk_idle),
      .i_desc_we          (i_desc_we),
      .i_desc_addr        (i_desc_addr),
      .i_desc_table       (i_desc_table),
      .i_desc_pool        (i_desc_pool),
      .i_desc_offsets_word(i_desc_offsets[3:0]),
      .i_desc_indices     (i_desc_indices),
      .i_desc_weights     (i_desc_weights),
      .o_offs_done        (offs_done),
      .o_offs_sample      (offs_sample),
      .i_landed_seq       (landed_seq),
      .i_landed_round     (landed_round),
      .i_landed_pos       (landed_pos),
      .i_offs_wr_busy     (offs_wr_busy),
      .o_offs_rd_en       (offs_rd_en),
      .o_offs_rd_pos      (offs_rd_pos),
      .i_offs_rd_data     (offs_rd_data),
      .i_offs_rd_err      (offs_rd_err),
      .o_bag_valid        (bag_valid),
      .i_bag_ready        (bag_ready),
      .o_bag              (bag),
      .o_bag_tpos         (bag_tpos),
      .o_bag_copy         (bag_copy),
      .o_bag_hold         (bag_hold),
      .o_bag_need         (bag_need),
      .o_idx_valid        (o_idx_valid),
      .i_idx_ready        (i_idx_ready),
      .o_idx_line         (o_idx_line),
      .o_idx_beats        (o_idx_beats),
      .o_idx_first        (o_idx_first),
      .o_idx_len          (o_idx_len),
      .o_idx_word         (o_idx_word),
      .o_wgt_valid        (o_wgt_valid),
      .i_wgt_ready        (i_wgt_ready),
      .o_wgt_line         (o_wgt_line),
      .o_wgt_beats        (o_wgt_beats),
      .o_wgt_first        (o_wgt_first),
      .o_wgt_len          (o_wgt_len),
      .o_wgt_word         (o_wgt_word),
      .o_idle             (bag_idle)
  );

  // a bag held behind a backward job waits for the job's completion
  assign bag_gate = !bag_hold || count_reached(i_done_cnt, bag_need);

  msm_fe_classify #(
      .TIER_LINES(TIER_LINES)
  ) u_classify (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bag_valid     (bag_valid),
      .o_bag_ready     (bag_ready),
      .i_bag           (bag),
      .i_bag_tpos      (bag_tpos),
      .i_bag_copy      (bag_copy),
      .i_bag_gate      (bag_gate),
      .i_slot_free     (i_slot_free),
      .i_slot_take     (i_slot_take),
      .o_slot_avail    (o_slot_avail),
      .o_slot_seq      (o_slot_seq),
      .i_idx_valid     (i_idx_pair_valid),
      .o_idx_ready     (o_idx_pair_ready),
      .i_idx_data      (i_idx_pair_data),
      .i_idx_err       (i_idx_pair_err),
      .i_idx_two       (i_idx_pair_two),
      .i_idx_last      (i_idx_pair_last),
      .i_wgt_valid     (i_wgt_pair_valid),
      .o_wgt_ready     (o_wgt_pair_ready),
      .i_wgt_data      (i_wgt_pair_data),
      .i_wgt_err       (i_wgt_pair_err),
      .o_pl_req_valid  (o_pl_req_valid),
      .i_pl_req_ready  (i_pl_req_ready),
      .o_pl_req_copy   (o_pl_req_copy),
      .o_pl_req_table  (o_pl_req_table),
      .i_pl_rsp_valid  (i_pl_rsp_valid),
      .i_pl_rsp_meta   (i_pl_rsp_meta),
      .i_pl_rsp_word   (i_pl_rsp_word),
      .o_info_valid    (info_valid),
      .i_info_ready    (info_ready),
      .o_info          (info),
      .o_loc_valid     (loc_valid),
      .i_loc_ready     (loc_ready),
      .o_loc_first     (loc_first),
      .o_loc_last      (loc_last),
      .o_loc_new_sample(loc_new_sample),
      .o_loc_new_job   (loc_new_job),
      .o_loc_use       (loc_use),
      .o_loc_tier      (loc_tier),
      .o_loc_row       (loc_row),
      .o_loc_err       (loc_err),
      .o_idle          (cls_idle)
  );

  msm_fe_dispatch u_dispatch (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_info_valid    (info_valid),
      .o_info_ready    (info_ready),
      .i_info          (info),
      .i_loc_valid     (loc_valid),
      .o_loc_ready     (loc_ready),
      .i_loc_first     (loc_first),
      .i_loc_last      (loc_last),
      .i_loc_new_sample(loc_new_sample),
      .i_loc_new_job   (loc_new_job),
      .i_loc_use       (loc_use),
      .i_loc_tier      (loc_tier),
      .i_loc_row       (loc_row),
      .i_loc_err       (loc_err),
      .o_off_valid     (o_off_valid),
      .i_off_ready     (i_off_ready),
      .o_off_row       (o_off_row),
      .o_on_valid      (o_on_valid),
      .i_on_ready      (i_on_ready),
      .o_on_row        (o_on_row),
      .o_close_valid   (o_close_valid),
      .i_close_ready   (i_close_ready),
      .o_close         (o_close),
      .o_idle          (disp_idle)
  );

  assign o_idle = o_offs_idle && bag_idle && cls_idle && disp_idle;

`ifndef SYNTHESIS
  a_walk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_valid && !o_walk_ready |=> i_walk_valid && $stable(
      {i_walk_tag, i_walk_copy, i_walk_batch, i_walk_tables, i_walk_half}
  ));
`endif

endmodule
