module msm_frontend
  import msm_pkg::*;
  import msm_fe_pkg::bdesc_t;
  import msm_fe_pkg::bjob_t;
  import msm_fe_pkg::JOB_CNT_W;
  import msm_fe_pkg::count_reached;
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

  localparam int NUM_STREAMS = 5;
  localparam int BEATS_W = 7;
  localparam int ROUND_W = BATCH_W - 3;
  localparam int WORD_ADDR_W = ADDR_W - 2;
  localparam int PL_LAT = 2;
  localparam int JOB_SEQ_W = 3;
  localparam int STREAM_TLIST = int'(HOST_ID_TLIST);
  localparam int STREAM_OFFSETS = int'(HOST_ID_OFFSETS);
  localparam int STREAM_INDICES = int'(HOST_ID_INDICES);
  localparam int STREAM_WEIGHTS = int'(HOST_ID_WEIGHTS);
  localparam int STREAM_ROWS = int'(HOST_ID_ROWS);
  localparam int OWN_W = 2;

  typedef enum logic [1:0] {
    PL_CHK,
    PL_BWD,
    PL_CLS
  } pl_owner_e;

  // handshakes before the reset gate
  logic                        job_ready;
  logic                        ar_valid;
  logic                        r_ready;
  logic                        pl_valid;
  logic                        off_valid;
  logic                        on_valid;
  logic                        close_valid;
  logic                        jout_valid;
  logic                        log_valid;
  logic                        upd_valid;

  // host streams
  logic                        req_valid       [NUM_STREAMS];
  logic                        req_ready       [NUM_STREAMS];
  logic      [     ADDR_W-1:0] req_addr        [NUM_STREAMS];
  logic      [    BEATS_W-1:0] req_beats       [NUM_STREAMS];
  logic                        beat_valid      [NUM_STREAMS];
  logic                        beat_ready      [NUM_STREAMS];
  logic      [     LINE_W-1:0] beat_data       [NUM_STREAMS];
  logic                        beat_err        [NUM_STREAMS];
  logic                        fetch_idle;

  // job intake
  logic                        chk_valid;
  logic                        chk_ready;
  logic                        chk_copy;
  logic      [    TABLE_W-1:0] chk_table;
  logic                        chk_rsp_valid;
  logic                        desc_we;
  logic      [      TABLE_W:0] desc_addr;
  logic      [    TABLE_W-1:0] desc_table;
  pool_e                       desc_pool;
  logic      [WORD_ADDR_W-1:0] desc_offsets;
  logic      [WORD_ADDR_W-1:0] desc_indices;
  logic      [WORD_ADDR_W-1:0] desc_weights;
  logic                        walk_valid;
  logic                        walk_ready;
  logic      [  JOB_TAG_W-1:0] walk_tag;
  logic                        walk_copy;
  ofmt_e                       walk_ofmt;
  logic      [    BATCH_W-1:0] walk_batch;
  logic      [    NUM_T_W-1:0] walk_tables;
  logic                        walk_half;
  logic                        walk_hold;
  logic      [  JOB_CNT_W-1:0] walk_need;
  logic                        walk_done;
  logic                        job_idle;
  logic                        bdesc_we;
  logic      [    TABLE_W-1:0] bdesc_addr;
  bdesc_t                      bdesc;
  logic                        bwalk_valid;
  logic                        bwalk_ready;
  bjob_t                       bwalk_job;
  logic                        bwalk_done;
  logic      [  JOB_CNT_W-1:0] done_cnt;

  // offsets
  logic                        offs_idle;
  logic                        offs_job_ready;
  logic                        bag_job_ready;
  logic                        offs_done;
  logic      [    BATCH_W-1:0] offs_sample;
  logic      [  JOB_SEQ_W-1:0] landed_seq;
  logic      [    ROUND_W-1:0] landed_round;
  logic      [    NUM_T_W-1:0] landed_pos;
  logic                        offs_wr_busy;
  logic                        offs_rd_en;
  logic      [      TABLE_W:0] offs_rd_pos;
  logic      [     LINE_W-1:0] offs_rd_data    [          2];
  logic                        offs_rd_err     [          2];

  // bags and elements
  logic                        bag_valid;
  logic                        bag_ready;
  close_t                      bag;
  logic      [    TABLE_W-1:0] bag_tpos;
  logic                        bag_copy;
  logic                        bag_hold;
  logic      [  JOB_CNT_W-1:0] bag_need;
  logic                        bag_gate;
  logic                        bag_walk_idle;
  logic                        bag_idle;
  logic                        idx_valid;
  logic      [LINE_ADDR_W-1:0] idx_line;
  logic      [    BEATS_W-1:0] idx_beats;
  logic      [    BEATS_W-1:0] idx_first;
  logic      [  BAG_LEN_W-1:0] idx_len;
  logic      [            3:0] idx_word;
  logic                        wgt_valid;
  logic      [LINE_ADDR_W-1:0] wgt_line;
  logic      [    BEATS_W-1:0] wgt_beats;
  logic      [    BEATS_W-1:0] wgt_first;
  logic      [  BAG_LEN_W-1:0] wgt_len;
  logic      [            3:0] wgt_word;
  logic                        ipair_valid;
  logic                        ipair_ready;
  logic      [           31:0] ipair_data      [          2];
  logic      [            1:0] ipair_err;
  logic                        ipair_two;
  logic                        ipair_last;
  logic                        idx_idle;
  logic                        wpair_valid;
  logic                        wpair_ready;
  logic      [           31:0] wpair_data      [          2];
  logic      [            1:0] wpair_err;
  logic                        wpair_two;
  logic                        wpair_last;
  logic                        wgt_idle;
  logic                        ipair_cls_ready;
  logic                        wpair_cls_ready;

  // element fetches: the forward walk's or the backward walk's
  logic                        own_bwd;
  logic      [      OWN_W-1:0] own_r;
  logic                        offs_own;
  logic      [      OWN_W-1:0] offs_own_r;
  logic                        offs_end;
  logic                        fo_req_valid;
  logic      [     ADDR_W-1:0] fo_req_addr;
  logic      [    BEATS_W-1:0] fo_req_beats;
  logic                        fo_beat_ready;
  logic                        bo_req_valid;
  logic      [     ADDR_W-1:0] bo_req_addr;
  logic      [    BEATS_W-1:0] bo_req_beats;
  logic                        bo_beat_ready;
  logic                        idx_fwd_ready;
  logic                        wgt_fwd_ready;
  logic                        el_idx_valid;
  logic                        el_idx_ready;
  logic      [LINE_ADDR_W-1:0] el_idx_line;
  logic      [    BEATS_W-1:0] el_idx_beats;
  logic      [    BEATS_W-1:0] el_idx_first;
  logic      [  BAG_LEN_W-1:0] el_idx_len;
  logic      [            3:0] el_idx_word;
  logic                        el_wgt_valid;
  logic                        el_wgt_ready;
  logic      [LINE_ADDR_W-1:0] el_wgt_line;
  logic      [    BEATS_W-1:0] el_wgt_beats;
  logic      [    BEATS_W-1:0] el_wgt_first;
  logic      [  BAG_LEN_W-1:0] el_wgt_len;
  logic      [            3:0] el_wgt_word;

  // backward walk
  logic                        bwd_pl_valid;
  logic                        bwd_pl_ready;
  logic                        bwd_pl_copy;
  logic      [    TABLE_W-1:0] bwd_pl_table;
  logic                        bwd_rsp_valid;
  logic                        ref_valid;
  logic      [LINE_ADDR_W-1:0] ref_line;
  logic      [    BEATS_W-1:0] ref_beats;
  logic      [    BEATS_W-1:0] ref_first;
  logic      [  BAG_LEN_W-1:0] ref_len;
  logic      [            3:0] ref_word;
  logic                        fac_valid;
  logic      [LINE_ADDR_W-1:0] fac_line;
  logic      [    BEATS_W-1:0] fac_beats;
  logic      [    BEATS_W-1:0] fac_first;
  logic      [  BAG_LEN_W-1:0] fac_len;
  logic      [            3:0] fac_word;
  logic                        fetch_end;
  logic                        ipair_bwd_ready;
  logic                        wpair_bwd_ready;
  logic                        slot_avail;
  logic      [ BAG_SLOT_W-1:0] slot_seq;
  logic                        slot_take;
  logic                        bwd_off_valid;
  row_t                        bwd_off_row;
  logic                        bwd_on_valid;
  row_t                        bwd_on_row;
  logic                        bwd_close_valid;
  close_t                      bwd_close;
  logic                        bwd_log_valid;
  errlog_t                     bwd_log;
  logic                        bwd_skip;
  logic                        bwd_idle;
  logic                        bwd_job_ready;
  row_t                        fwd_off_row;
  row_t                        fwd_on_row;
  close_t                      fwd_close;

  // classification and dispatch
  logic                        cls_pl_valid;
  logic                        cls_pl_ready;
  logic                        cls_pl_copy;
  logic      [    TABLE_W-1:0] cls_pl_table;
  logic                        cls_rsp_valid;
  logic                        info_valid;
  logic                        info_ready;
  close_t                      info;
  logic                        loc_valid;
  logic                        loc_ready;
  logic                        loc_first;
  logic                        loc_last;
  logic                        loc_new_sample;
  logic                        loc_new_job;
  logic      [            1:0] loc_use;
  tier_e                       loc_tier        [          2];
  row_t                        loc_row         [          2];
  err_t                        loc_err;
  logic                        cls_idle;
  logic                        disp_idle;

  // placement arbitration
  pl_owner_e                   pl_sel;
  logic                        pl_lock_r;
  pl_owner_e                   pl_lock_sel_r;
  logic                        pl_owner_valid_r[     PL_LAT];
  pl_owner_e                   pl_owner_r      [     PL_LAT];

  msm_fe_fetch #(
      .NUM_STREAMS(NUM_STREAMS),
      .BEATS_W    (BEATS_W)
  ) u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (req_valid),
      .o_req_ready  (req_ready),
      .i_req_addr   (req_addr),
      .i_req_beats  (req_beats),
      .o_beat_valid (beat_valid),
      .i_beat_ready (beat_ready),
      .o_beat_data  (beat_data),
      .o_beat_err   (beat_err),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(ar_valid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (r_ready),
      .o_idle       (fetch_idle)
  );

  // job log entry
  errlog_t job_log;
  logic    log_valid_r;
  errlog_t log_r;

  msm_fe_job #(
      .BEATS_W    (BEATS_W),
      .WORD_ADDR_W(WORD_ADDR_W)
  ) u_job (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job_valid    (i_job_valid),
      .o_job_ready    (job_ready),
      .i_job          (i_job),
      .o_req_valid    (req_valid[STREAM_TLIST]),
      .i_req_ready    (req_ready[STREAM_TLIST]),
      .o_req_addr     (req_addr[STREAM_TLIST]),
      .o_req_beats    (req_beats[STREAM_TLIST]),
      .i_beat_valid   (beat_valid[STREAM_TLIST]),
      .o_beat_ready   (beat_ready[STREAM_TLIST]),
      .i_beat_data    (beat_data[STREAM_TLIST]),
      .i_beat_err     (beat_err[STREAM_TLIST]),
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

  // checked jobs to the offsets fetch and the bag walk together
  assign walk_ready = offs_job_ready && bag_job_ready;

  msm_fe_offs #(
      .BEATS_W    (BEATS_W),
      .ROUND_W    (ROUND_W),
      .WORD_ADDR_W(WORD_ADDR_W),
      .JOB_SEQ_W  (JOB_SEQ_W)
  ) u_offs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_desc_we     (desc_we),
      .i_desc_addr   (desc_addr),
      .i_desc_offsets(desc_offsets),
      .i_job_valid   (walk_valid && bag_job_ready),
      .o_job_ready   (offs_job_ready),
      .i_job_batch   (walk_batch),
      .i_job_tables  (walk_tables),
      .i_job_half    (walk_half),
      .i_walk_done   (offs_done),
      .i_sample      (offs_sample),
      .o_req_valid   (fo_req_valid),
      .i_req_ready   (!offs_own && req_ready[STREAM_OFFSETS]),
      .o_req_addr    (fo_req_addr),
      .o_req_beats   (fo_req_beats),
      .i_beat_valid  (!offs_own && beat_valid[STREAM_OFFSETS]),
      .o_beat_ready  (fo_beat_ready),
      .i_beat_data   (beat_data[STREAM_OFFSETS]),
      .i_beat_err    (beat_err[STREAM_OFFSETS]),
      .o_landed_seq  (landed_seq),
      .o_landed_round(landed_round),
      .o_landed_pos  (landed_pos),
      .o_wr_busy     (offs_wr_busy),
      .i_rd_en       (offs_rd_en),
      .i_rd_pos      (offs_rd_pos),
      .o_rd_data     (offs_rd_data),
      .o_rd_err      (offs_rd_err),
      .o_idle        (offs_idle)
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
      .i_walk_valid       (walk_valid && offs_job_ready),
      .o_walk_ready       (bag_job_ready),
      .i_walk_tag         (walk_tag),
      .i_walk_copy        (walk_copy),
      .i_walk_ofmt        (walk_ofmt),
      .i_walk_batch       (walk_batch),
      .i_walk_tables      (walk_tables),
      .i_walk_half        (walk_half),
      .i_walk_hold        (walk_hold),
      .i_walk_need        (walk_need),
      .o_walk_done        (walk_done),
      .o_walk_idle        (bag_walk_idle),
      .i_desc_we          (desc_we),
      .i_desc_addr        (desc_addr),
      .i_desc_table       (desc_table),
      .i_desc_pool        (desc_pool),
      .i_desc_offsets_word(desc_offsets[3:0]),
      .i_desc_indices     (desc_indices),
      .i_desc_weights     (desc_weights),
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
      .o_idx_valid        (idx_valid),
      .i_idx_ready        (idx_fwd_ready),
      .o_idx_line         (idx_line),
      .o_idx_beats        (idx_beats),
      .o_idx_first        (idx_first),
      .o_idx_len          (idx_len),
      .o_idx_word         (idx_word),
      .o_wgt_valid        (wgt_valid),
      .i_wgt_ready        (wgt_fwd_ready),
      .o_wgt_line         (wgt_line),
      .o_wgt_beats        (wgt_beats),
      .o_wgt_first        (wgt_first),
      .o_wgt_len          (wgt_len),
      .o_wgt_word         (wgt_word),
      .o_idle             (bag_idle)
  );

  msm_fe_elem #(
      .BEATS_W(BEATS_W)
  ) u_indices (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bag_valid (el_idx_valid),
      .o_bag_ready (el_idx_ready),
      .i_bag_line  (el_idx_line),
      .i_bag_beats (el_idx_beats),
      .i_bag_first (el_idx_first),
      .i_bag_len   (el_idx_len),
      .i_bag_word  (el_idx_word),
      .o_req_valid (req_valid[STREAM_INDICES]),
      .i_req_ready (req_ready[STREAM_INDICES]),
      .o_req_addr  (req_addr[STREAM_INDICES]),
      .o_req_beats (req_beats[STREAM_INDICES]),
      .i_beat_valid(beat_valid[STREAM_INDICES]),
      .o_beat_ready(beat_ready[STREAM_INDICES]),
      .i_beat_data (beat_data[STREAM_INDICES]),
      .i_beat_err  (beat_err[STREAM_INDICES]),
      .o_pair_valid(ipair_valid),
      .i_pair_ready(ipair_ready),
      .o_pair_data (ipair_data),
      .o_pair_err  (ipair_err),
      .o_pair_two  (ipair_two),
      .o_pair_last (ipair_last),
      .o_idle      (idx_idle)
  );

  msm_fe_elem #(
      .BEATS_W(BEATS_W)
  ) u_weights (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bag_valid (el_wgt_valid),
      .o_bag_ready (el_wgt_ready),
      .i_bag_line  (el_wgt_line),
      .i_bag_beats (el_wgt_beats),
      .i_bag_first (el_wgt_first),
      .i_bag_len   (el_wgt_len),
      .i_bag_word  (el_wgt_word),
      .o_req_valid (req_valid[STREAM_WEIGHTS]),
      .i_req_ready (req_ready[STREAM_WEIGHTS]),
      .o_req_addr  (req_addr[STREAM_WEIGHTS]),
      .o_req_beats (req_beats[STREAM_WEIGHTS]),
      .i_beat_valid(beat_valid[STREAM_WEIGHTS]),
      .o_beat_ready(beat_ready[STREAM_WEIGHTS]),
      .i_beat_data (beat_data[STREAM_WEIGHTS]),
      .i_beat_err  (beat_err[STREAM_WEIGHTS]),
      .o_pair_valid(wpair_valid),
      .i_pair_ready(wpair_ready),
      .o_pair_data (wpair_data),
      .o_pair_err  (wpair_err),
      .o_pair_two  (wpair_two),
      .o_pair_last (wpair_last),
      .o_idle      (wgt_idle)
  );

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
      .i_slot_take     (slot_take),
      .o_slot_avail    (slot_avail),
      .o_slot_seq      (slot_seq),
      .i_idx_valid     (ipair_valid),
      .o_idx_ready     (ipair_cls_ready),
      .i_idx_data      (ipair_data),
      .i_idx_err       (ipair_err),
      .i_idx_two       (ipair_two),
      .i_idx_last      (ipair_last),
      .i_wgt_valid     (wpair_valid),
      .o_wgt_ready     (wpair_cls_ready),
      .i_wgt_data      (wpair_data),
      .i_wgt_err       (wpair_err),
      .o_pl_req_valid  (cls_pl_valid),
      .i_pl_req_ready  (cls_pl_ready),
      .o_pl_req_copy   (cls_pl_copy),
      .o_pl_req_table  (cls_pl_table),
      .i_pl_rsp_valid  (cls_rsp_valid),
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
      .o_off_valid     (off_valid),
      .i_off_ready     (i_off_ready),
      .o_off_row       (fwd_off_row),
      .o_on_valid      (on_valid),
      .i_on_ready      (i_on_ready),
      .o_on_row        (fwd_on_row),
      .o_close_valid   (close_valid),
      .i_close_ready   (i_close_ready),
      .o_close         (fwd_close),
      .o_idle          (disp_idle)
  );

  // placement lookups: table checks first, then the backward walk; a request once
  // offered stays offered
  always_comb begin
    if (pl_lock_r) begin
      pl_sel = pl_lock_sel_r;
    end else if (chk_valid) begin
      pl_sel = PL_CHK;
    end else if (bwd_pl_valid) begin
      pl_sel = PL_BWD;
    end else begin
      pl_sel = PL_CLS;
    end
    unique case (pl_sel)
      PL_CHK: begin
        pl_valid       = chk_valid;
        o_pl_req_copy  = chk_copy;
        o_pl_req_table = chk_table;
      end
      PL_BWD: begin
        pl_valid       = bwd_pl_valid;
        o_pl_req_copy  = bwd_pl_copy;
        o_pl_req_table = bwd_pl_table;
      end
      default: begin
        pl_valid       = cls_pl_valid;
        o_pl_req_copy  = cls_pl_copy;
        o_pl_req_table = cls_pl_table;
      end
    endcase
  end

  assign chk_ready    = pl_sel == PL_CHK && i_pl_req_ready;
  assign bwd_pl_ready = pl_sel == PL_BWD && i_pl_req_ready;
  assign cls_pl_ready = pl_sel == PL_CLS && i_pl_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pl_lock_r <= 1'b0;
      for (int k = 0; k < PL_LAT; k++) begin
        pl_owner_valid_r[k] <= 1'b0;
      end
    end else begin
      pl_lock_r           <= pl_valid && !i_pl_req_ready;
      pl_owner_valid_r[0] <= pl_valid && i_pl_req_ready;
      for (int k = 1; k < PL_LAT; k++) begin
        pl_owner_valid_r[k] <= pl_owner_valid_r[k-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pl_lock_sel_r <= pl_sel;
    pl_owner_r[0] <= pl_sel;
    for (int k = 1; k < PL_LAT; k++) begin
      pl_owner_r[k] <= pl_owner_r[k-1];
    end
  end

  assign chk_rsp_valid = i_pl_rsp_valid && pl_owner_r[PL_LAT-1] == PL_CHK;
  assign bwd_rsp_valid = i_pl_rsp_valid && pl_owner_r[PL_LAT-1] == PL_BWD;
  assign cls_rsp_valid = i_pl_rsp_valid && pl_owner_r[PL_LAT-1] == PL_CLS;

  // A backward job is handed on once the forward walk has handed on every fetch of
  // the jobs before it and taken their offsets. It then owns the index and weight
  // fetches until it has handed on its own, and the offsets stream until it has taken
  // its last offset, so every host stream stays in job order.
  assign bwalk_ready   = bwd_job_ready && bag_walk_idle && offs_idle;
  assign own_bwd       = own_r != '0;
  assign offs_own      = offs_own_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_r      <= '0;
      offs_own_r <= '0;
    end else begin
      own_r      <= own_r + OWN_W'(bwalk_valid && bwalk_ready) - OWN_W'(fetch_end);
      offs_own_r <= offs_own_r + OWN_W'(bwalk_valid && bwalk_ready) - OWN_W'(offs_end);
    end
  end

  assign req_valid[STREAM_OFFSETS]  = offs_own ? bo_req_valid : fo_req_valid;
  assign req_addr[STREAM_OFFSETS]   = offs_own ? bo_req_addr : fo_req_addr;
  assign req_beats[STREAM_OFFSETS]  = offs_own ? bo_req_beats : fo_req_beats;
  assign beat_ready[STREAM_OFFSETS] = offs_own ? bo_beat_ready : fo_beat_ready;

  assign el_idx_valid  = own_bwd ? ref_valid : idx_valid;
  assign el_idx_line   = own_bwd ? ref_line : idx_line;
  assign el_idx_beats  = own_bwd ? ref_beats : idx_beats;
  assign el_idx_first  = own_bwd ? ref_first : idx_first;
  assign el_idx_len    = own_bwd ? ref_len : idx_len;
  assign el_idx_word   = own_bwd ? ref_word : idx_word;
  assign idx_fwd_ready = !own_bwd && el_idx_ready;
  assign el_wgt_valid  = own_bwd ? fac_valid : wgt_valid;
  assign el_wgt_line   = own_bwd ? fac_line : wgt_line;
  assign el_wgt_beats  = own_bwd ? fac_beats : wgt_beats;
  assign el_wgt_first  = own_bwd ? fac_first : wgt_first;
  assign el_wgt_len    = own_bwd ? fac_len : wgt_len;
  assign el_wgt_word   = own_bwd ? fac_word : wgt_word;
  assign wgt_fwd_ready = !own_bwd && el_wgt_ready;

  // Elements reach whichever side holds the head bag: jobs before a backward job have
  // completed before it takes elements, and jobs after it wait for its completion.
  assign ipair_ready = ipair_cls_ready || ipair_bwd_ready;
  assign wpair_ready = wpair_cls_ready || wpair_bwd_ready;
  assign bag_gate    = !bag_hold || count_reached(done_cnt, bag_need);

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
      .o_rows_req_valid (req_valid[STREAM_ROWS]),
      .i_rows_req_ready (req_ready[STREAM_ROWS]),
      .o_rows_req_addr  (req_addr[STREAM_ROWS]),
      .o_rows_req_beats (req_beats[STREAM_ROWS]),
      .i_rows_beat_valid(beat_valid[STREAM_ROWS]),
      .o_rows_beat_ready(beat_ready[STREAM_ROWS]),
      .i_rows_beat_data (beat_data[STREAM_ROWS]),
      .i_rows_beat_err  (beat_err[STREAM_ROWS]),
      .o_offs_req_valid (bo_req_valid),
      .i_offs_req_ready (offs_own && req_ready[STREAM_OFFSETS]),
      .o_offs_req_addr  (bo_req_addr),
      .o_offs_req_beats (bo_req_beats),
      .i_offs_beat_valid(offs_own && beat_valid[STREAM_OFFSETS]),
      .o_offs_beat_ready(bo_beat_ready),
      .i_offs_beat_data (beat_data[STREAM_OFFSETS]),
      .i_offs_beat_err  (beat_err[STREAM_OFFSETS]),
      .o_pl_req_valid   (bwd_pl_valid),
      .i_pl_req_ready   (bwd_pl_ready),
      .o_pl_req_copy    (bwd_pl_copy),
      .o_pl_req_table   (bwd_pl_table),
      .i_pl_rsp_valid   (bwd_rsp_valid),
      .i_pl_rsp_meta    (i_pl_rsp_meta),
      .i_pl_rsp_word    (i_pl_rsp_word),
      .o_ref_valid      (ref_valid),
      .i_ref_ready      (own_bwd && el_idx_ready),
      .o_ref_line       (ref_line),
      .o_ref_beats      (ref_beats),
      .o_ref_first      (ref_first),
      .o_ref_len        (ref_len),
      .o_ref_word       (ref_word),
      .o_fac_valid      (fac_valid),
      .i_fac_ready      (own_bwd && el_wgt_ready),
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
  assign o_log = bwd_log_valid ? bwd_log : log_r;

  assign o_idle = fetch_idle && job_idle && offs_idle && bag_idle && idx_idle && wgt_idle &&
      cls_idle && disp_idle && !log_valid_r && bwd_idle && own_r == '0 && offs_own_r == '0;

`ifndef SYNTHESIS
  a_pl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pl_req_valid && !i_pl_req_ready |=> o_pl_req_valid && $stable(
      {o_pl_req_copy, o_pl_req_table}
  ));
  a_pl_rsp_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pl_rsp_valid == pl_owner_valid_r[PL_LAT-1]);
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
  a_fetch_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (bwalk_valid && bwalk_ready |-> !idx_valid && !wgt_valid) and
        (own_bwd |-> !(idx_valid && idx_fwd_ready)));
  a_own_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    own_r != '1 && !(fetch_end && own_r == '0) && offs_own_r != '1 &&
        !(offs_end && offs_own_r == '0));
  a_offs_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !offs_own |-> !bo_req_valid);
  a_upd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_upd_valid && !i_upd_ready |=> o_upd_valid && $stable(
      o_upd
  ));
  a_weights_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wpair_valid && wpair_ready |-> ipair_valid && ipair_ready && wpair_two == ipair_two &&
        wpair_last == ipair_last);
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ));
  a_closed_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_job_ready && !m_axi_arvalid && !m_axi_rready && !o_pl_req_valid
    && !o_off_valid && !o_on_valid && !o_close_valid && !o_jout_valid && !o_log_valid
    && !o_upd_valid && !o_skip);
`endif

endmodule
