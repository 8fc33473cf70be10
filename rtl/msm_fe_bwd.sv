module msm_fe_bwd
  import msm_pkg::*;
  import msm_fe_pkg::*;
#(
    parameter int TIER_LINES = 32768,
    parameter int BEATS_W = 7
) (
    input logic i_clk,
    input logic i_rst_n,

    // descriptors and checked jobs
    input  logic                 i_bdesc_we,
    input  logic   [TABLE_W-1:0] i_bdesc_addr,
    input  bdesc_t               i_bdesc,
    input  logic                 i_job_valid,
    output logic                 o_job_ready,
    input  bjob_t                i_job,
    output logic                 o_walk_done,

    // unique-row and offsets streams
    output logic               o_rows_req_valid,
    input  logic               i_rows_req_ready,
    output logic [ ADDR_W-1:0] o_rows_req_addr,
    output logic [BEATS_W-1:0] o_rows_req_beats,
    input  logic               i_rows_beat_valid,
    output logic               o_rows_beat_ready,
    input  logic [ LINE_W-1:0] i_rows_beat_data,
    input  logic               i_rows_beat_err,
    output logic               o_offs_req_valid,
    input  logic               i_offs_req_ready,
    output logic [ ADDR_W-1:0] o_offs_req_addr,
    output logic [BEATS_W-1:0] o_offs_req_beats,
    input  logic               i_offs_beat_valid,
    output logic               o_offs_beat_ready,
    input  logic [ LINE_W-1:0] i_offs_beat_data,
    input  logic               i_offs_beat_err,

    // placement lookup
    output logic                    o_pl_req_valid,
    input  logic                    i_pl_req_ready,
    output logic                    o_pl_req_copy,
    output logic      [TABLE_W-1:0] o_pl_req_table,
    input  logic                    i_pl_rsp_valid,
    input  map_meta_t               i_pl_rsp_meta,
    input  map_word_t               i_pl_rsp_word,

    // reference and factor fetches on the index and weight streams
    output logic                   o_ref_valid,
    input  logic                   i_ref_ready,
    output logic [LINE_ADDR_W-1:0] o_ref_line,
    output logic [    BEATS_W-1:0] o_ref_beats,
    output logic [    BEATS_W-1:0] o_ref_first,
    output logic [  BAG_LEN_W-1:0] o_ref_len,
    output logic [            3:0] o_ref_word,
    output logic                   o_fac_valid,
    input  logic                   i_fac_ready,
    output logic [LINE_ADDR_W-1:0] o_fac_line,
    output logic [    BEATS_W-1:0] o_fac_beats,
    output logic [    BEATS_W-1:0] o_fac_first,
    output logic [  BAG_LEN_W-1:0] o_fac_len,
    output logic [            3:0] o_fac_word,
    output logic                   o_fetch_end,
    output logic                   o_offs_end,
    input  logic                   i_ref_pair_valid,
    output logic                   o_ref_pair_ready,
    input  logic [           31:0] i_ref_pair_data [2],
    input  logic [            1:0] i_ref_pair_err,
    input  logic                   i_ref_pair_two,
    input  logic                   i_fac_pair_valid,
    output logic                   o_fac_pair_ready,
    input  logic [           31:0] i_fac_pair_data [2],
    input  logic [            1:0] i_fac_pair_err,

    // job order and bag slots
    input  logic [ JOB_CNT_W-1:0] i_done_cnt,
    input  logic                  i_slot_avail,
    input  logic [BAG_SLOT_W-1:0] i_slot_seq,
    output logic                  o_slot_take,

    // optimizer records, rows, close records and skips
    output logic    o_upd_valid,
    input  logic    i_upd_ready,
    output upd_t    o_upd,
    output logic    o_off_valid,
    input  logic    i_off_ready,
    output row_t    o_off_row,
    output logic    o_on_valid,
    input  logic    i_on_ready,
    output row_t    o_on_row,
    output logic    o_close_valid,
    input  logic    i_close_ready,
    output close_t  o_close,
    input  logic    i_log_busy,
    output logic    o_log_valid,
    output errlog_t o_log,
    output logic    o_skip,

    output logic o_idle
);

  logic                    tab_valid;
  logic                    tab_ready;
  btab_t                   tab;
  logic                    rows_valid;
  logic                    rows_ready;
  logic  [LINE_ADDR_W-1:0] rows_line;
  logic  [    BEATS_W-1:0] rows_beats;
  logic  [    BEATS_W-1:0] rows_first;
  logic  [  BAG_LEN_W-1:0] rows_len;
  logic  [            3:0] rows_word;
  logic                    offs_valid;
  logic                    offs_ready;
  logic  [LINE_ADDR_W-1:0] offs_line;
  logic  [    BEATS_W-1:0] offs_beats;
  logic  [    BEATS_W-1:0] offs_first;
  logic  [  BAG_LEN_W-1:0] offs_len;
  logic  [            3:0] offs_word;
  logic                    row_pair_valid;
  logic                    row_pair_ready;
  logic  [           31:0] row_pair_data  [2];
  logic  [            1:0] row_pair_err;
  logic                    row_pair_two;
  logic                    off_pair_valid;
  logic                    off_pair_ready;
  logic  [           31:0] off_pair_data  [2];
  logic  [            1:0] off_pair_err;
  logic                    off_pair_two;
  // the walk counts its elements, so the chunk ends are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    row_pair_last;
  logic                    off_pair_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    rec_valid;
  logic                    rec_ready;
  brec_t                   rec;
  logic                    tables_idle;
  logic                    rows_idle;
  logic                    offs_idle;
  logic                    walk_idle;
  logic                    disp_idle;

  msm_fe_bwd_tables #(
      .BEATS_W(BEATS_W)
  ) u_tables (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bdesc_we  (i_bdesc_we),
      .i_bdesc_addr(i_bdesc_addr),
      .i_bdesc     (i_bdesc),
      .i_job_valid (i_job_valid),
      .o_job_ready (o_job_ready),
      .i_job       (i_job),
      .o_walk_done (o_walk_done),
      .o_rows_valid(rows_valid),
      .i_rows_ready(rows_ready),
      .o_rows_line (rows_line),
      .o_rows_beats(rows_beats),
      .o_rows_first(rows_first),
      .o_rows_len  (rows_len),
      .o_rows_word (rows_word),
      .o_offs_valid(offs_valid),
      .i_offs_ready(offs_ready),
      .o_offs_line (offs_line),
      .o_offs_beats(offs_beats),
      .o_offs_first(offs_first),
      .o_offs_len  (offs_len),
      .o_offs_word (offs_word),
      .o_tab_valid (tab_valid),
      .i_tab_ready (tab_ready),
      .o_tab       (tab),
      .o_idle      (tables_idle)
  );

  msm_fe_elem #(
      .BEATS_W  (BEATS_W),
      .BAG_DEPTH(16)
  ) u_rows (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bag_valid (rows_valid),
      .o_bag_ready (rows_ready),
      .i_bag_line  (rows_line),
      .i_bag_beats (rows_beats),
      .i_bag_first (rows_first),
      .i_bag_len   (rows_len),
      .i_bag_word  (rows_word),
      .o_req_valid (o_rows_req_valid),
      .i_req_ready (i_rows_req_ready),
      .o_req_addr  (o_rows_req_addr),
      .o_req_beats (o_rows_req_beats),
      .i_beat_valid(i_rows_beat_valid),
      .o_beat_ready(o_rows_beat_ready),
      .i_beat_data (i_rows_beat_data),
      .i_beat_err  (i_rows_beat_err),
      .o_pair_valid(row_pair_valid),
      .i_pair_ready(row_pair_ready),
      .o_pair_data (row_pair_data),
      .o_pair_err  (row_pair_err),
      .o_pair_two  (row_pair_two),
      .o_pair_last (row_pair_last),
      .o_idle      (rows_idle)
  );

  msm_fe_elem #(
      .BEATS_W  (BEATS_W),
      .BAG_DEPTH(16)
  ) u_offsets (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bag_valid (offs_valid),
      .o_bag_ready (offs_ready),
      .i_bag_line  (offs_line),
      .i_bag_beats (offs_beats),
      .i_bag_first (offs_first),
      .i_bag_len   (offs_len),
      .i_bag_word  (offs_word),
      .o_req_valid (o_offs_req_valid),
      .i_req_ready (i_offs_req_ready),
      .o_req_addr  (o_offs_req_addr),
      .o_req_beats (o_offs_req_beats),
      .i_beat_valid(i_offs_beat_valid),
      .o_beat_ready(o_offs_beat_ready),
      .i_beat_data (i_offs_beat_data),
      .i_beat_err  (i_offs_beat_err),
      .o_pair_valid(off_pair_valid),
      .i_pair_ready(off_pair_ready),
      .o_pair_data (off_pair_data),
      .o_pair_err  (off_pair_err),
      .o_pair_two  (off_pair_two),
      .o_pair_last (off_pair_last),
      .o_idle      (offs_idle)
  );

  msm_fe_bwd_walk #(
      .TIER_LINES(TIER_LINES),
      .BEATS_W   (BEATS_W)
  ) u_walk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tab_valid   (tab_valid),
      .o_tab_ready   (tab_ready),
      .i_tab         (tab),
      .i_row_valid   (row_pair_valid),
      .o_row_ready   (row_pair_ready),
      .i_row_data    (row_pair_data),
      .i_row_err     (row_pair_err),
      .i_row_two     (row_pair_two),
      .i_off_valid   (off_pair_valid),
      .o_off_ready   (off_pair_ready),
      .i_off_data    (off_pair_data),
      .i_off_err     (off_pair_err),
      .i_off_two     (off_pair_two),
      .o_pl_req_valid(o_pl_req_valid),
      .i_pl_req_ready(i_pl_req_ready),
      .o_pl_req_copy (o_pl_req_copy),
      .o_pl_req_table(o_pl_req_table),
      .i_pl_rsp_valid(i_pl_rsp_valid),
      .i_pl_rsp_meta (i_pl_rsp_meta),
      .i_pl_rsp_word (i_pl_rsp_word),
      .o_ref_valid   (o_ref_valid),
      .i_ref_ready   (i_ref_ready),
      .o_ref_line    (o_ref_line),
      .o_ref_beats   (o_ref_beats),
      .o_ref_first   (o_ref_first),
      .o_ref_len     (o_ref_len),
      .o_ref_word    (o_ref_word),
      .o_fac_valid   (o_fac_valid),
      .i_fac_ready   (i_fac_ready),
      .o_fac_line    (o_fac_line),
      .o_fac_beats   (o_fac_beats),
      .o_fac_first   (o_fac_first),
      .o_fac_len     (o_fac_len),
      .o_fac_word    (o_fac_word),
      .o_fetch_end   (o_fetch_end),
      .o_offs_end    (o_offs_end),
      .o_rec_valid   (rec_valid),
      .i_rec_ready   (rec_ready),
      .o_rec         (rec),
      .o_idle        (walk_idle)
  );

  msm_fe_bwd_disp u_disp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rec_valid  (rec_valid),
      .o_rec_ready  (rec_ready),
      .i_rec        (rec),
      .i_ref_valid  (i_ref_pair_valid),
      .o_ref_ready  (o_ref_pair_ready),
      .i_ref_data   (i_ref_pair_data),
      .i_ref_err    (i_ref_pair_err),
      .i_ref_two    (i_ref_pair_two),
      .i_fac_valid  (i_fac_pair_valid),
      .o_fac_ready  (o_fac_pair_ready),
      .i_fac_data   (i_fac_pair_data),
      .i_fac_err    (i_fac_pair_err),
      .i_done_cnt   (i_done_cnt),
      .i_slot_avail (i_slot_avail),
      .i_slot_seq   (i_slot_seq),
      .o_slot_take  (o_slot_take),
      .o_upd_valid  (o_upd_valid),
      .i_upd_ready  (i_upd_ready),
      .o_upd        (o_upd),
      .o_off_valid  (o_off_valid),
      .i_off_ready  (i_off_ready),
      .o_off_row    (o_off_row),
      .o_on_valid   (o_on_valid),
      .i_on_ready   (i_on_ready),
      .o_on_row     (o_on_row),
      .o_close_valid(o_close_valid),
      .i_close_ready(i_close_ready),
      .o_close      (o_close),
      .i_log_busy   (i_log_busy),
      .o_log_valid  (o_log_valid),
      .o_log        (o_log),
      .o_skip       (o_skip),
      .o_idle       (disp_idle)
  );

  assign o_idle = tables_idle && rows_idle && offs_idle && walk_idle && disp_idle;

endmodule
