module msm_frontend
  import msm_pkg::*;
  import msm_fe_pkg::bdesc_t;
  import msm_fe_pkg::bjob_t;
  import msm_fe_pkg::JOB_CNT_W;
#(
    parameter int TIER_LINES = 32768
) (
    input logic i_clk,
    input logic i_rst_n,
    // the regs gate job intake with CTRL.enable and CTRL.stop, so no field is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // jobs from the ring
    input  logic      i_job_valid,
    output logic      o_job_ready,
    input  job_desc_t i_job,

    // host read channels
    output logic [ HOST_ID_W-1:0] m_axi_arid,
    output logic [    ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [ HOST_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // placement lookup
    output logic                    o_pl_req_valid,
    input  logic                    i_pl_req_ready,
    output logic                    o_pl_req_copy,
    output logic      [TABLE_W-1:0] o_pl_req_table,
    input  logic                    i_pl_rsp_valid,
    input  map_meta_t               i_pl_rsp_meta,
    input  map_word_t               i_pl_rsp_word,

    // rows
    output logic o_off_valid,
    input  logic i_off_ready,
    output row_t o_off_row,
    output logic o_on_valid,
    input  logic i_on_ready,
    output row_t o_on_row,

    // bag close records and job records
    output logic     o_close_valid,
    input  logic     i_close_ready,
    output close_t   o_close,
    output logic     o_jout_valid,
    input  logic     i_jout_ready,
    output job_out_t o_jout,
    input  logic     i_slot_free,

    // backward update records, and jobs completed by the output stage
    output logic o_upd_valid,
    input  logic i_upd_ready,
    output upd_t o_upd,
    input  logic i_job_done,

    // error log, and rows skipped by the backward walk
    output logic    o_log_valid,
    output errlog_t o_log,
    output logic    o_skip,

    output logic o_idle
);

  localparam int BEATS_W = 7;
  localparam int ROUND_W = BATCH_W - 3;
  localparam int WORD_ADDR_W = ADDR_W - 2;
  localparam int JOB_SEQ_W = 3;

  // handshakes before the reset gate
  logic                      job_ready;
  logic                      ar_valid;
  logic                      r_ready;
  logic                      pl_valid;
  logic                      off_valid;
  logic                      on_valid;
  logic                      close_valid;
  logic                      jout_valid;
  logic                      log_valid;
  logic                      upd_valid;

  // host streams
  logic                      tlist_req_valid;
  logic                      tlist_req_ready;
  logic    [     ADDR_W-1:0] tlist_req_addr;
  logic    [    BEATS_W-1:0] tlist_req_beats;
  logic                      tlist_beat_valid;
  logic                      tlist_beat_ready;
  logic    [     LINE_W-1:0] tlist_beat_data;
  logic                      tlist_beat_err;
  logic                      rows_req_valid;
  logic                      rows_req_ready;
  logic    [     ADDR_W-1:0] rows_req_addr;
  logic    [    BEATS_W-1:0] rows_req_beats;
  logic                      rows_beat_valid;
  logic                      rows_beat_ready;
  logic    [     LINE_W-1:0] rows_beat_data;
  logic                      rows_beat_err;
  logic                      fo_req_valid;
  logic                      fo_req_ready;
  logic    [     ADDR_W-1:0] fo_req_addr;
  logic    [    BEATS_W-1:0] fo_req_beats;
  logic                      fo_beat_valid;
  logic                      fo_beat_ready;
  logic                      bo_req_valid;
  logic                      bo_req_ready;
  logic    [     ADDR_W-1:0] bo_req_addr;
  logic    [    BEATS_W-1:0] bo_req_beats;
  logic                      bo_beat_valid;
  logic                      bo_beat_ready;
  logic    [     LINE_W-1:0] offs_beat_data;
  logic                      offs_beat_err;
  logic                      streams_idle;

  // job intake
  logic                      chk_valid;
  logic                      chk_ready;
  logic                      chk_copy;
  logic    [    TABLE_W-1:0] chk_table;
  logic                      chk_rsp_valid;
  logic                      desc_we;
  logic    [      TABLE_W:0] desc_addr;
  logic    [    TABLE_W-1:0] desc_table;
  pool_e                     desc_pool;
  logic    [WORD_ADDR_W-1:0] desc_offsets;
  logic    [WORD_ADDR_W-1:0] desc_indices;
  logic    [WORD_ADDR_W-1:0] desc_weights;
  logic                      walk_valid;
  logic                      walk_ready;
  logic    [  JOB_TAG_W-1:0] walk_tag;
  logic                      walk_copy;
  ofmt_e                     walk_ofmt;
  logic    [    BATCH_W-1:0] walk_batch;
  logic    [    NUM_T_W-1:0] walk_tables;
  logic                      walk_half;
  logic                      walk_hold;
  logic    [  JOB_CNT_W-1:0] walk_need;
  logic                      walk_done;
  logic                      job_idle;
  logic                      bdesc_we;
  logic    [    TABLE_W-1:0] bdesc_addr;
  bdesc_t                    bdesc;
  logic                      bwalk_valid;
  logic                      bwalk_ready;
  bjob_t                     bwalk_job;
  logic                      bwalk_done;
  logic    [  JOB_CNT_W-1:0] done_cnt;

  // forward bags and their elements
  logic                      offs_idle;
  logic                      bag_walk_idle;
  logic                      fwd_idle;
  logic                      idx_valid;
  logic                      idx_ready;
  logic    [LINE_ADDR_W-1:0] idx_line;
  logic    [    BEATS_W-1:0] idx_beats;
  logic    [    BEATS_W-1:0] idx_first;
  logic    [  BAG_LEN_W-1:0] idx_len;
  logic    [            3:0] idx_word;
  logic                      wgt_valid;
  logic                      wgt_ready;
  logic    [LINE_ADDR_W-1:0] wgt_line;
  logic    [    BEATS_W-1:0] wgt_beats;
  logic    [    BEATS_W-1:0] wgt_first;
  logic    [  BAG_LEN_W-1:0] wgt_len;
  logic    [            3:0] wgt_word;
  logic                      ipair_valid;
  logic                      ipair_ready;
  logic    [           31:0] ipair_data       [2];
  logic    [            1:0] ipair_err;
  logic                      ipair_two;
  logic                      ipair_last;
  logic                      wpair_valid;
  logic                      wpair_ready;
  logic    [           31:0] wpair_data       [2];
  logic    [            1:0] wpair_err;
  logic                      ipair_cls_ready;
  logic                      wpair_cls_ready;
  logic                      cls_pl_valid;
  logic                      cls_pl_ready;
  logic                      cls_pl_copy;
  logic    [    TABLE_W-1:0] cls_pl_table;
  logic                      cls_rsp_valid;
  row_t                      fwd_off_row;
  row_t                      fwd_on_row;
  close_t                    fwd_close;

  // backward walk
  logic                      bwd_pl_valid;
  logic                      bwd_pl_ready;
  logic                      bwd_pl_copy;
  logic    [    TABLE_W-1:0] bwd_pl_table;
  logic                      bwd_rsp_valid;
  logic                      ref_valid;
  logic                      ref_ready;
  logic    [LINE_ADDR_W-1:0] ref_line;
  logic    [    BEATS_W-1:0] ref_beats;
  logic    [    BEATS_W-1:0] ref_first;
  logic    [  BAG_LEN_W-1:0] ref_len;
  logic    [            3:0] ref_word;
  logic                      fac_valid;
  logic                      fac_ready;
  logic    [LINE_ADDR_W-1:0] fac_line;
  logic    [    BEATS_W-1:0] fac_beats;
  logic    [    BEATS_W-1:0] fac_first;
  logic    [  BAG_LEN_W-1:0] fac_len;
  logic    [            3:0] fac_word;
  logic                      fetch_end;
  logic                      offs_end;
  logic                      ipair_bwd_ready;
  logic                      wpair_bwd_ready;
  logic                      slot_avail;
  logic    [ BAG_SLOT_W-1:0] slot_seq;
  logic                      slot_take;
  logic                      bwd_off_valid;
  row_t                      bwd_off_row;
  logic                      bwd_on_valid;
  row_t                      bwd_on_row;
  logic                      bwd_close_valid;
  close_t                    bwd_close;
  logic                      bwd_log_valid;
  errlog_t                   bwd_log;
  logic                      bwd_skip;
  logic                      bwd_idle;
  logic                      bwd_job_ready;

  // job log entry
  errlog_t                   job_log;
  logic                      log_valid_r;
  errlog_t                   log_r;

  msm_fe_streams #(
      .BEATS_W(BEATS_W)
  ) u_streams (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_tlist_req_valid    (tlist_req_valid),
      .o_tlist_req_ready    (tlist_req_ready),
      .i_tlist_req_addr     (tlist_req_addr),
      .i_tlist_req_beats    (tlist_req_beats),
      .o_tlist_beat_valid   (tlist_beat_valid),
      .i_tlist_beat_ready   (tlist_beat_ready),
      .o_tlist_beat_data    (tlist_beat_data),
      .o_tlist_beat_err     (tlist_beat_err),
      .i_rows_req_valid     (rows_req_valid),
      .o_rows_req_ready     (rows_req_ready),
      .i_rows_req_addr      (rows_req_addr),
      .i_rows_req_beats     (rows_req_beats),
      .o_rows_beat_valid    (rows_beat_valid),
      .i_rows_beat_ready    (rows_beat_ready),
      .o_rows_beat_data     (rows_beat_data),
      .o_rows_beat_err      (rows_beat_err),
      .i_fwd_offs_req_valid (fo_req_valid),
      .o_fwd_offs_req_ready (fo_req_ready),
      .i_fwd_offs_req_addr  (fo_req_addr),
      .i_fwd_offs_req_beats (fo_req_beats),
      .o_fwd_offs_beat_valid(fo_beat_valid),
      .i_fwd_offs_beat_ready(fo_beat_ready),
      .i_bwd_offs_req_valid (bo_req_valid),
      .o_bwd_offs_req_ready (bo_req_ready),
      .i_bwd_offs_req_addr  (bo_req_addr),
      .i_bwd_offs_req_beats (bo_req_beats),
      .o_bwd_offs_beat_valid(bo_beat_valid),
      .i_bwd_offs_beat_ready(bo_beat_ready),
      .o_offs_beat_data     (offs_beat_data),
      .o_offs_beat_err      (offs_beat_err),
      .i_idx_valid          (idx_valid),
      .o_idx_ready          (idx_ready),
      .i_idx_line           (idx_line),
      .i_idx_beats          (idx_beats),
      .i_idx_first          (idx_first),
      .i_idx_len            (idx_len),
      .i_idx_word           (idx_word),
      .i_wgt_valid          (wgt_valid),
      .o_wgt_ready          (wgt_ready),
      .i_wgt_line           (wgt_line),
      .i_wgt_beats          (wgt_beats),
      .i_wgt_first          (wgt_first),
      .i_wgt_len            (wgt_len),
      .i_wgt_word           (wgt_word),
      .i_ref_valid          (ref_valid),
      .o_ref_ready          (ref_ready),
      .i_ref_line           (ref_line),
      .i_ref_beats          (ref_beats),
      .i_ref_first          (ref_first),
      .i_ref_len            (ref_len),
      .i_ref_word           (ref_word),
      .i_fac_valid          (fac_valid),
      .o_fac_ready          (fac_ready),
      .i_fac_line           (fac_line),
      .i_fac_beats          (fac_beats),
      .i_fac_first          (fac_first),
      .i_fac_len            (fac_len),
      .i_fac_word           (fac_word),
      .i_bwd_start          (bwalk_valid && bwalk_ready),
      .i_fetch_end          (fetch_end),
      .i_offs_end           (offs_end),
      .o_ipair_valid        (ipair_valid),
      .i_ipair_ready        (ipair_ready),
      .o_ipair_data         (ipair_data),
      .o_ipair_err          (ipair_err),
      .o_ipair_two          (ipair_two),
      .o_ipair_last         (ipair_last),
      .o_wpair_valid        (wpair_valid),
      .i_wpair_ready        (wpair_ready),
      .o_wpair_data         (wpair_data),
      .o_wpair_err          (wpair_err),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arvalid        (ar_valid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (r_ready),
      .o_idle               (streams_idle)
  );

  msm_fe_job #(
      .BEATS_W    (BEATS_W),
      .WORD_ADDR_W(WORD_ADDR_W)
  ) u_job (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job_valid    (i_job_valid),
      .o_job_ready    (job_ready),
      .i_job          (i_job),
      .o_req_valid    (tlist_req_valid),
      .i_req_ready    (tlist_req_ready),
      .o_req_addr     (tlist_req_addr),
      .o_req_beats    (tlist_req_beats),
      .i_beat_valid   (tlist_beat_valid),
      .o_beat_ready   (tlist_beat_ready),
      .i_beat_data    (tlist_beat_data),
      .i_beat_err     (tlist_beat_err),
      .o_chk_valid    (chk_valid),
      .i_chk_ready    (chk_ready),
      .o_chk_copy     (chk_copy),
      .o_chk_table    (chk_table),
      .i_chk_rsp_valid(chk_rsp_valid),
      .i_chk_rsp_meta (i_pl_rsp_meta),
      .o_desc_we      (desc_we),
      .o_desc_addr    (desc_addr),
      .o_desc_table   (desc_table),
      .o_desc_pool    (desc_pool),
      .o_desc_offsets (desc_offsets),
      .o_desc_indices (desc_indices),
      .o_desc_weights (desc_weights),
      .o_bdesc_we     (bdesc_we),
      .o_bdesc_addr   (bdesc_addr),
      .o_bdesc        (bdesc),
      .o_walk_valid   (walk_valid),
      .i_walk_ready   (walk_ready),
      .o_walk_tag     (walk_tag),
      .o_walk_copy    (walk_copy),
      .o_walk_ofmt    (walk_ofmt),
      .o_walk_batch   (walk_batch),
      .o_walk_tables  (walk_tables),
      .o_walk_half    (walk_half),
      .o_walk_hold    (walk_hold),
      .o_walk_need    (walk_need),
      .i_walk_done    (walk_done),
      .o_bwalk_valid  (bwalk_valid),
      .i_bwalk_ready  (bwalk_ready),
      .o_bwalk_job    (bwalk_job),
      .i_bwalk_done   (bwalk_done),
      .i_job_done     (i_job_done),
      .o_done_cnt     (done_cnt),
      .o_jout_valid   (jout_valid),
      .i_jout_ready   (i_jout_ready),
      .o_jout         (o_jout),
      .o_log_valid    (log_valid),
      .o_log          (job_log),
      .o_idle         (job_idle)
  );

  msm_fe_fwd #(
      .TIER_LINES (TIER_LINES),
      .BEATS_W    (BEATS_W),
      .ROUND_W    (ROUND_W),
      .WORD_ADDR_W(WORD_ADDR_W),
      .JOB_SEQ_W  (JOB_SEQ_W)
  ) u_fwd (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_desc_we        (desc_we),
      .i_desc_addr      (desc_addr),
      .i_desc_table     (desc_table),
      .i_desc_pool      (desc_pool),
      .i_desc_offsets   (desc_offsets),
      .i_desc_indices   (desc_indices),
      .i_desc_weights   (desc_weights),
      .i_walk_valid     (walk_valid),
      .o_walk_ready     (walk_ready),
      .i_walk_tag       (walk_tag),
      .i_walk_copy      (walk_copy),
      .i_walk_ofmt      (walk_ofmt),
      .i_walk_batch     (walk_batch),
      .i_walk_tables    (walk_tables),
      .i_walk_half      (walk_half),
      .i_walk_hold      (walk_hold),
      .i_walk_need      (walk_need),
      .o_walk_done      (walk_done),
      .o_walk_idle      (bag_walk_idle),
      .i_done_cnt       (done_cnt),
      .o_offs_req_valid (fo_req_valid),
      .i_offs_req_ready (fo_req_ready),
      .o_offs_req_addr  (fo_req_addr),
      .o_offs_req_beats (fo_req_beats),
      .i_offs_beat_valid(fo_beat_valid),
      .o_offs_beat_ready(fo_beat_ready),
      .i_offs_beat_data (offs_beat_data),
      .i_offs_beat_err  (offs_beat_err),
      .o_offs_idle      (offs_idle),
      .o_idx_valid      (idx_valid),
      .i_idx_ready      (idx_ready),
      .o_idx_line       (idx_line),
      .o_idx_beats      (idx_beats),
      .o_idx_first      (idx_first),
      .o_idx_len        (idx_len),
      .o_idx_word       (idx_word),
      .o_wgt_valid      (wgt_valid),
      .i_wgt_ready      (wgt_ready),
      .o_wgt_line       (wgt_line),
      .o_wgt_beats      (wgt_beats),
      .o_wgt_first      (wgt_first),
      .o_wgt_len        (wgt_len),
      .o_wgt_word       (wgt_word),
      .i_idx_pair_valid (ipair_valid),
      .o_idx_pair_ready (ipair_cls_ready),
      .i_idx_pair_data  (ipair_data),
      .i_idx_pair_err   (ipair_err),
      .i_idx_pair_two   (ipair_two),
      .i_idx_pair_last  (ipair_last),
      .i_wgt_pair_valid (wpair_valid),
      .o_wgt_pair_ready (wpair_cls_ready),
      .i_wgt_pair_data  (wpair_data),
      .i_wgt_pair_err   (wpair_err),
      .i_slot_free      (i_slot_free),
      .i_slot_take      (slot_take),
      .o_slot_avail     (slot_avail),
      .o_slot_seq       (slot_seq),
      .o_pl_req_valid   (cls_pl_valid),
      .i_pl_req_ready   (cls_pl_ready),
      .o_pl_req_copy    (cls_pl_copy),
      .o_pl_req_table   (cls_pl_table),
      .i_pl_rsp_valid   (cls_rsp_valid),
      .i_pl_rsp_meta    (i_pl_rsp_meta),
      .i_pl_rsp_word    (i_pl_rsp_word),
      .o_off_valid      (off_valid),
      .i_off_ready      (i_off_ready),
      .o_off_row        (fwd_off_row),
      .o_on_valid       (on_valid),
      .i_on_ready       (i_on_ready),
      .o_on_row         (fwd_on_row),
      .o_close_valid    (close_valid),
      .i_close_ready    (i_close_ready),
      .o_close          (fwd_close),
      .o_idle           (fwd_idle)
  );

  msm_fe_pl_select u_pl_select (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_chk_valid    (chk_valid),
      .o_chk_ready    (chk_ready),
      .i_chk_copy     (chk_copy),
      .i_chk_table    (chk_table),
      .o_chk_rsp_valid(chk_rsp_valid),
      .i_bwd_valid    (bwd_pl_valid),
      .o_bwd_ready    (bwd_pl_ready),
      .i_bwd_copy     (bwd_pl_copy),
      .i_bwd_table    (bwd_pl_table),
      .o_bwd_rsp_valid(bwd_rsp_valid),
      .i_cls_valid    (cls_pl_valid),
      .o_cls_ready    (cls_pl_ready),
      .i_cls_copy     (cls_pl_copy),
      .i_cls_table    (cls_pl_table),
      .o_cls_rsp_valid(cls_rsp_valid),
      .o_pl_req_valid (pl_valid),
      .i_pl_req_ready (i_pl_req_ready),
      .o_pl_req_copy  (o_pl_req_copy),
      .o_pl_req_table (o_pl_req_table),
      .i_pl_rsp_valid (i_pl_rsp_valid)
  );

  // A backward job is handed on once the forward walk has handed on every fetch of
  // the jobs before it and taken their offsets.
  assign bwalk_ready = bwd_job_ready && bag_walk_idle && offs_idle;

  // Elements reach whichever side holds the head bag: jobs before a backward job have
  // completed before it takes elements, and jobs after it wait for its completion.
  assign ipair_ready = ipair_cls_ready || ipair_bwd_ready;
  assign wpair_ready = wpair_cls_ready || wpair_bwd_ready;

  msm_fe_bwd #(
      .TIER_LINES(TIER_LINES),
      .BEATS_W   (BEATS_W)
  ) u_bwd (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_bdesc_we       (bdesc_we),
      .i_bdesc_addr     (bdesc_addr),
      .i_bdesc          (bdesc),
      .i_job_valid      (bwalk_valid && bag_walk_idle && offs_idle),
      .o_job_ready      (bwd_job_ready),
      .i_job            (bwalk_job),
      .o_walk_done      (bwalk_done),
      .o_rows_req_valid (rows_req_valid),
      .i_rows_req_ready (rows_req_ready),
      .o_rows_req_addr  (rows_req_addr),
      .o_rows_req_beats (rows_req_beats),
      .i_rows_beat_valid(rows_beat_valid),
      .o_rows_beat_ready(rows_beat_ready),
      .i_rows_beat_data (rows_beat_data),
      .i_rows_beat_err  (rows_beat_err),
      .o_offs_req_valid (bo_req_valid),
      .i_offs_req_ready (bo_req_ready),
      .o_offs_req_addr  (bo_req_addr),
      .o_offs_req_beats (bo_req_beats),
      .i_offs_beat_valid(bo_beat_valid),
      .o_offs_beat_ready(bo_beat_ready),
      .i_offs_beat_data (offs_beat_data),
      .i_offs_beat_err  (offs_beat_err),
      .o_pl_req_valid   (bwd_pl_valid),
      .i_pl_req_ready   (bwd_pl_ready),
      .o_pl_req_copy    (bwd_pl_copy),
      .o_pl_req_table   (bwd_pl_table),
      .i_pl_rsp_valid   (bwd_rsp_valid),
      .i_pl_rsp_meta    (i_pl_rsp_meta),
      .i_pl_rsp_word    (i_pl_rsp_word),
      .o_ref_valid      (ref_valid),
      .i_ref_ready      (ref_ready),
      .o_ref_line       (ref_line),
      .o_ref_beats      (ref_beats),
      .o_ref_first      (ref_first),
      .o_ref_len        (ref_len),
      .o_ref_word       (ref_word),
      .o_fac_valid      (fac_valid),
      .i_fac_ready      (fac_ready),
      .o_fac_line       (fac_line),
      .o_fac_beats      (fac_beats),
      .o_fac_first      (fac_first),
      .o_fac_len        (fac_len),
      .o_fac_word       (fac_word),
      .o_fetch_end      (fetch_end),
      .o_offs_end       (offs_end),
      .i_ref_pair_valid (ipair_valid),
      .o_ref_pair_ready (ipair_bwd_ready),
      .i_ref_pair_data  (ipair_data),
      .i_ref_pair_err   (ipair_err),
      .i_ref_pair_two   (ipair_two),
      .i_fac_pair_valid (wpair_valid),
      .o_fac_pair_ready (wpair_bwd_ready),
      .i_fac_pair_data  (wpair_data),
      .i_fac_pair_err   (wpair_err),
      .i_done_cnt       (done_cnt),
      .i_slot_avail     (slot_avail),
      .i_slot_seq       (slot_seq),
      .o_slot_take      (slot_take),
      .o_upd_valid      (upd_valid),
      .i_upd_ready      (i_upd_ready),
      .o_upd            (o_upd),
      .o_off_valid      (bwd_off_valid),
      .i_off_ready      (i_off_ready),
      .o_off_row        (bwd_off_row),
      .o_on_valid       (bwd_on_valid),
      .i_on_ready       (i_on_ready),
      .o_on_row         (bwd_on_row),
      .o_close_valid    (bwd_close_valid),
      .i_close_ready    (i_close_ready),
      .o_close          (bwd_close),
      .i_log_busy       (log_valid),
      .o_log_valid      (bwd_log_valid),
      .o_log            (bwd_log),
      .o_skip           (bwd_skip),
      .o_idle           (bwd_idle)
  );

  // the two walks never have rows or close records out at once
  assign o_off_row = bwd_off_valid ? bwd_off_row : fwd_off_row;
  assign o_on_row = bwd_on_valid ? bwd_on_row : fwd_on_row;
  assign o_close = bwd_close_valid ? bwd_close : fwd_close;

  // reset is synchronous, so the flops behind these outputs only clear at the first
  // edge of reset; the gate keeps every port from offering or taking a transfer in reset
  assign o_job_ready = job_ready && i_rst_n;
  assign m_axi_arvalid = ar_valid && i_rst_n;
  assign m_axi_rready = r_ready && i_rst_n;
  assign o_pl_req_valid = pl_valid && i_rst_n;
  assign o_off_valid = (off_valid || bwd_off_valid) && i_rst_n;
  assign o_on_valid = (on_valid || bwd_on_valid) && i_rst_n;
  assign o_close_valid = (close_valid || bwd_close_valid) && i_rst_n;
  assign o_jout_valid = jout_valid && i_rst_n;
  assign o_log_valid = (log_valid_r || bwd_log_valid) && i_rst_n;
  assign o_upd_valid = upd_valid && i_rst_n;
  assign o_skip = bwd_skip && i_rst_n;

  // The log entry of a job is due when its record is taken. It is registered
  // here so that the record's ready never reaches the log outputs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r <= 1'b0;
    end else begin
      log_valid_r <= log_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (log_valid) begin
      log_r <= job_log;
    end
  end

  // a skip waits for a cycle without a job entry
  assign o_log  = bwd_log_valid ? bwd_log : log_r;

  assign o_idle = streams_idle && job_idle && fwd_idle && !log_valid_r && bwd_idle;

`ifndef SYNTHESIS
  a_jout_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_jout_valid && !i_jout_ready |=> o_jout_valid && $stable(
      o_jout
  ));
  a_log_after_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    log_valid_r |-> log_r.cause != '0 && $past(
      o_jout_valid && i_jout_ready
  ));
  a_log_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(log_valid_r && bwd_log_valid));
  a_rows_one_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(off_valid && bwd_off_valid) && !(on_valid && bwd_on_valid) &&
        !(close_valid && bwd_close_valid));
  a_pairs_one_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(ipair_cls_ready && ipair_bwd_ready) && !(wpair_cls_ready && wpair_bwd_ready));
  a_upd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_upd_valid && !i_upd_ready |=> o_upd_valid && $stable(
      o_upd
  ));
  a_closed_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_job_ready && !m_axi_arvalid && !m_axi_rready && !o_pl_req_valid
    && !o_off_valid && !o_on_valid && !o_close_valid && !o_jout_valid && !o_log_valid
    && !o_upd_valid && !o_skip);
`endif

endmodule
