module msm_top
  import msm_pkg::*;
#(
  parameter int NUM_BANKS = 16,
  parameter int LANDING_BYTES = 65536
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // registers
  input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
  input  logic                   s_axil_awvalid,
  output logic                   s_axil_awready,
  input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
  input  logic [3:0]             s_axil_wstrb,
  input  logic                   s_axil_wvalid,
  output logic                   s_axil_wready,
  output logic [1:0]             s_axil_bresp,
  output logic                   s_axil_bvalid,
  input  logic                   s_axil_bready,
  input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
  input  logic                   s_axil_arvalid,
  output logic                   s_axil_arready,
  output logic [AXIL_DATA_W-1:0] s_axil_rdata,
  output logic [1:0]             s_axil_rresp,
  output logic                   s_axil_rvalid,
  input  logic                   s_axil_rready,

  // host memory
  output logic [HOST_ID_W-1:0]   m_axi_host_arid,
  output logic [ADDR_W-1:0]      m_axi_host_araddr,
  output logic [7:0]             m_axi_host_arlen,
  output logic [2:0]             m_axi_host_arsize,
  output logic [1:0]             m_axi_host_arburst,
  output logic                   m_axi_host_arvalid,
  input  logic                   m_axi_host_arready,
  input  logic [HOST_ID_W-1:0]   m_axi_host_rid,
  input  logic [AXI_DATA_W-1:0]  m_axi_host_rdata,
  input  logic [1:0]             m_axi_host_rresp,
  input  logic                   m_axi_host_rlast,
  input  logic                   m_axi_host_rvalid,
  output logic                   m_axi_host_rready,
  output logic [HOST_ID_W-1:0]   m_axi_host_awid,
  output logic [ADDR_W-1:0]      m_axi_host_awaddr,
  output logic [7:0]             m_axi_host_awlen,
  output logic [2:0]             m_axi_host_awsize,
  output logic [1:0]             m_axi_host_awburst,
  output logic                   m_axi_host_awvalid,
  input  logic                   m_axi_host_awready,
  output logic [AXI_DATA_W-1:0]  m_axi_host_wdata,
  output logic [AXI_STRB_W-1:0]  m_axi_host_wstrb,
  output logic                   m_axi_host_wlast,
  output logic                   m_axi_host_wvalid,
  input  logic                   m_axi_host_wready,
  input  logic [HOST_ID_W-1:0]   m_axi_host_bid,
  input  logic [1:0]             m_axi_host_bresp,
  input  logic                   m_axi_host_bvalid,
  output logic                   m_axi_host_bready,

  // off-chip tables, port 0
  output logic [TBL_ID_W-1:0]    m_axi_tbl0_arid,
  output logic [ADDR_W-1:0]      m_axi_tbl0_araddr,
  output logic [7:0]             m_axi_tbl0_arlen,
  output logic [2:0]             m_axi_tbl0_arsize,
  output logic [1:0]             m_axi_tbl0_arburst,
  output logic                   m_axi_tbl0_arvalid,
  input  logic                   m_axi_tbl0_arready,
  input  logic [TBL_ID_W-1:0]    m_axi_tbl0_rid,
  input  logic [AXI_DATA_W-1:0]  m_axi_tbl0_rdata,
  input  logic [1:0]             m_axi_tbl0_rresp,
  input  logic                   m_axi_tbl0_rlast,
  input  logic                   m_axi_tbl0_rvalid,
  output logic                   m_axi_tbl0_rready,
  output logic [TBL_WID_W-1:0]   m_axi_tbl0_awid,
  output logic [ADDR_W-1:0]      m_axi_tbl0_awaddr,
  output logic [7:0]             m_axi_tbl0_awlen,
  output logic [2:0]             m_axi_tbl0_awsize,
  output logic [1:0]             m_axi_tbl0_awburst,
  output logic                   m_axi_tbl0_awvalid,
  input  logic                   m_axi_tbl0_awready,
  output logic [AXI_DATA_W-1:0]  m_axi_tbl0_wdata,
  output logic [AXI_STRB_W-1:0]  m_axi_tbl0_wstrb,
  output logic                   m_axi_tbl0_wlast,
  output logic                   m_axi_tbl0_wvalid,
  input  logic                   m_axi_tbl0_wready,
  input  logic [TBL_WID_W-1:0]   m_axi_tbl0_bid,
  input  logic [1:0]             m_axi_tbl0_bresp,
  input  logic                   m_axi_tbl0_bvalid,
  output logic                   m_axi_tbl0_bready,

  // off-chip tables, port 1
  output logic [TBL_ID_W-1:0]    m_axi_tbl1_arid,
  output logic [ADDR_W-1:0]      m_axi_tbl1_araddr,
  output logic [7:0]             m_axi_tbl1_arlen,
  output logic [2:0]             m_axi_tbl1_arsize,
  output logic [1:0]             m_axi_tbl1_arburst,
  output logic                   m_axi_tbl1_arvalid,
  input  logic                   m_axi_tbl1_arready,
  input  logic [TBL_ID_W-1:0]    m_axi_tbl1_rid,
  input  logic [AXI_DATA_W-1:0]  m_axi_tbl1_rdata,
  input  logic [1:0]             m_axi_tbl1_rresp,
  input  logic                   m_axi_tbl1_rlast,
  input  logic                   m_axi_tbl1_rvalid,
  output logic                   m_axi_tbl1_rready,
  output logic [TBL_WID_W-1:0]   m_axi_tbl1_awid,
  output logic [ADDR_W-1:0]      m_axi_tbl1_awaddr,
  output logic [7:0]             m_axi_tbl1_awlen,
  output logic [2:0]             m_axi_tbl1_awsize,
  output logic [1:0]             m_axi_tbl1_awburst,
  output logic                   m_axi_tbl1_awvalid,
  input  logic                   m_axi_tbl1_awready,
  output logic [AXI_DATA_W-1:0]  m_axi_tbl1_wdata,
  output logic [AXI_STRB_W-1:0]  m_axi_tbl1_wstrb,
  output logic                   m_axi_tbl1_wlast,
  output logic                   m_axi_tbl1_wvalid,
  input  logic                   m_axi_tbl1_wready,
  input  logic [TBL_WID_W-1:0]   m_axi_tbl1_bid,
  input  logic [1:0]             m_axi_tbl1_bresp,
  input  logic                   m_axi_tbl1_bvalid,
  output logic                   m_axi_tbl1_bready,

  // on-chip tier load
  input  logic [LOAD_ID_W-1:0]   s_axi_load_awid,
  input  logic [LOAD_ADDR_W-1:0] s_axi_load_awaddr,
  input  logic [7:0]             s_axi_load_awlen,
  input  logic [2:0]             s_axi_load_awsize,
  input  logic [1:0]             s_axi_load_awburst,
  input  logic                   s_axi_load_awvalid,
  output logic                   s_axi_load_awready,
  input  logic [AXI_DATA_W-1:0]  s_axi_load_wdata,
  input  logic [AXI_STRB_W-1:0]  s_axi_load_wstrb,
  input  logic                   s_axi_load_wlast,
  input  logic                   s_axi_load_wvalid,
  output logic                   s_axi_load_wready,
  output logic [LOAD_ID_W-1:0]   s_axi_load_bid,
  output logic [1:0]             s_axi_load_bresp,
  output logic                   s_axi_load_bvalid,
  input  logic                   s_axi_load_bready,
  input  logic [LOAD_ID_W-1:0]   s_axi_load_arid,
  input  logic [LOAD_ADDR_W-1:0] s_axi_load_araddr,
  input  logic [7:0]             s_axi_load_arlen,
  input  logic [2:0]             s_axi_load_arsize,
  input  logic [1:0]             s_axi_load_arburst,
  input  logic                   s_axi_load_arvalid,
  output logic                   s_axi_load_arready,
  output logic [LOAD_ID_W-1:0]   s_axi_load_rid,
  output logic [AXI_DATA_W-1:0]  s_axi_load_rdata,
  output logic [1:0]             s_axi_load_rresp,
  output logic                   s_axi_load_rlast,
  output logic                   s_axi_load_rvalid,
  input  logic                   s_axi_load_rready,

  // pooled vectors
  output logic [AXI_DATA_W-1:0]  m_axis_out_tdata,
  output logic [AXI_STRB_W-1:0]  m_axis_out_tkeep,
  output logic                   m_axis_out_tlast,
  output logic [TUSER_W-1:0]     m_axis_out_tuser,
  output logic                   m_axis_out_tvalid,
  input  logic                   m_axis_out_tready,

  output logic                   o_irq
);

  localparam int TIER_LINES = NUM_BANKS * BANK_WORDS;

  // configuration and jobs
  cfg_t      cfg;
  logic      job_valid;
  logic      job_ready;
  job_desc_t job;
  logic      done_valid;
  err_t      done_err;
  logic      done_irq;

  // placement map
  logic      map_cmd_valid;
  logic      map_cmd_ready;
  map_cmd_t  map_cmd;
  logic      map_rsp_valid;
  map_meta_t map_rsp_meta;
  map_word_t map_rsp_word;
  logic      pl_req_valid;
  logic      pl_req_ready;
  logic      pl_req_copy;
  logic [TABLE_W-1:0] pl_req_table;
  logic      pl_rsp_valid;
  map_meta_t pl_rsp_meta;
  map_word_t pl_rsp_word;

  // front end outputs
  logic      off_row_valid;
  logic      off_row_ready;
  row_t      off_row;
  logic      on_row_valid;
  logic      on_row_ready;
  row_t      on_row;
  logic      close_valid;
  logic      close_ready;
  close_t    close_rec;
  logic      jout_valid;
  logic      jout_ready;
  job_out_t  jout;
  logic      slot_free;

  // off-chip path
  logic      iss_valid;
  logic      iss_ready;
  iss_t      iss;
  cred_t     lnd_cred;
  logic [TBL_PORTS-1:0] rde_id_ret;
  logic [9:0] rde_latency;
  logic      rd_valid;
  logic      rd_ready;
  rd_req_t   rd_req;
  logic [TBL_PORTS-1:0] lbeat_valid;
  logic [TBL_PORTS-1:0] lbeat_ready;
  lbeat_t    lbeat [TBL_PORTS];

  // reducers and merger
  logic      off_rb_valid;
  logic      off_rb_ready;
  rbeat_t    off_rb;
  logic      on_rb_valid;
  logic      on_rb_ready;
  rbeat_t    on_rb;
  logic      off_pb_valid;
  logic      off_pb_ready;
  pbeat_t    off_pb;
  logic      on_pb_valid;
  logic      on_pb_ready;
  pbeat_t    on_pb;
  logic      vb_valid;
  logic      vb_ready;
  vbeat_t    vb;

  // status
  sreg_req_t sreg_req;
  sreg_rsp_t sreg_rsp;
  stat_term_t stat_term;
  logic [ECC_EV_W-1:0] ecc_corr;
  logic [ECC_EV_W-1:0] ecc_uncorr;
  logic [LINE_ADDR_W-1:0] ecc_addr;
  logic      off_wait;
  logic      merge_hit;
  logic [LND_LINE_W:0] land_lines;
  logic      on_busy;
  logic      off_busy;
  logic      bag_done;
  logic      fe_log_valid;
  errlog_t   fe_log;
  logic      mg_log_valid;
  errlog_t   mg_log;
  logic      out_log_valid;
  errlog_t   out_log;
  logic      fe_idle;
  logic      sched_idle;
  logic      landing_idle;
  logic      rde_idle;
  logic      onchip_idle;
  logic      on_red_idle;
  logic      off_red_idle;
  logic      merger_idle;
  logic      output_idle;
  logic      optim_idle;

  // training backward path
  logic      upd_valid;
  logic      upd_ready;
  upd_t      upd;
  logic      fe_skip;
  logic      on_tb_valid;
  logic      on_tb_ready;
  tbeat_t    on_tb;
  logic      off_tb_valid;
  logic      off_tb_ready;
  tbeat_t    off_tb;
  logic      gb_valid;
  logic      gb_ready;
  gbeat_t    gb;
  logic      wr_valid;
  logic      wr_ready;
  wbeat_t    wr;
  logic [TBL_PORTS-1:0] wr_done;
  logic [TBL_PORTS-1:0] wr_err;
  logic [WR_INFO_W-1:0] wr_info [TBL_PORTS];
  logic      tw_valid;
  logic      tw_ready;
  twrite_t   tw;
  logic      tw_done;
  logic      bwd_done_valid;
  err_t      bwd_done_err;
  logic      opt_log_valid;
  errlog_t   opt_log;
  logic      row_updated;
  logic      opt_skip;

  msm_regs #(
    .LANDING_BYTES (LANDING_BYTES)
  ) u_regs (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .s_axil_awaddr   (s_axil_awaddr),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_wdata    (s_axil_wdata),
    .s_axil_wstrb    (s_axil_wstrb),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_wready   (s_axil_wready),
    .s_axil_bresp    (s_axil_bresp),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_bready   (s_axil_bready),
    .s_axil_araddr   (s_axil_araddr),
    .s_axil_arvalid  (s_axil_arvalid),
    .s_axil_arready  (s_axil_arready),
    .s_axil_rdata    (s_axil_rdata),
    .s_axil_rresp    (s_axil_rresp),
    .s_axil_rvalid   (s_axil_rvalid),
    .s_axil_rready   (s_axil_rready),
    .o_cfg           (cfg),
    .o_job_valid     (job_valid),
    .i_job_ready     (job_ready),
    .o_job           (job),
    .i_done_valid    (done_valid),
    .i_done_err      (done_err),
    .o_map_cmd_valid (map_cmd_valid),
    .i_map_cmd_ready (map_cmd_ready),
    .o_map_cmd       (map_cmd),
    .i_map_rsp_valid (map_rsp_valid),
    .i_map_rsp_meta  (map_rsp_meta),
    .i_map_rsp_word  (map_rsp_word),
    .o_sreg_req      (sreg_req),
    .i_sreg_rsp      (sreg_rsp),
    .i_units_idle    ({optim_idle, fe_idle, sched_idle, landing_idle, rde_idle, onchip_idle,
                       on_red_idle, off_red_idle, merger_idle, output_idle})
  );

  msm_placement u_placement (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_cmd_valid     (map_cmd_valid),
    .o_cmd_ready     (map_cmd_ready),
    .i_cmd           (map_cmd),
    .o_rsp_valid     (map_rsp_valid),
    .o_rsp_meta      (map_rsp_meta),
    .o_rsp_word      (map_rsp_word),
    .i_req_valid     (pl_req_valid),
    .o_req_ready     (pl_req_ready),
    .i_req_copy      (pl_req_copy),
    .i_req_table     (pl_req_table),
    .o_lkp_valid     (pl_rsp_valid),
    .o_lkp_meta      (pl_rsp_meta),
    .o_lkp_word      (pl_rsp_word)
  );

  msm_frontend #(
    .TIER_LINES (TIER_LINES)
  ) u_frontend (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_cfg              (cfg),
    .i_job_valid        (job_valid),
    .o_job_ready        (job_ready),
    .i_job              (job),
    .m_axi_arid         (m_axi_host_arid),
    .m_axi_araddr       (m_axi_host_araddr),
    .m_axi_arlen        (m_axi_host_arlen),
    .m_axi_arsize       (m_axi_host_arsize),
    .m_axi_arburst      (m_axi_host_arburst),
    .m_axi_arvalid      (m_axi_host_arvalid),
    .m_axi_arready      (m_axi_host_arready),
    .m_axi_rid          (m_axi_host_rid),
    .m_axi_rdata        (m_axi_host_rdata),
    .m_axi_rresp        (m_axi_host_rresp),
    .m_axi_rlast        (m_axi_host_rlast),
    .m_axi_rvalid       (m_axi_host_rvalid),
    .m_axi_rready       (m_axi_host_rready),
    .o_pl_req_valid     (pl_req_valid),
    .i_pl_req_ready     (pl_req_ready),
    .o_pl_req_copy      (pl_req_copy),
    .o_pl_req_table     (pl_req_table),
    .i_pl_rsp_valid     (pl_rsp_valid),
    .i_pl_rsp_meta      (pl_rsp_meta),
    .i_pl_rsp_word      (pl_rsp_word),
    .o_off_valid        (off_row_valid),
    .i_off_ready        (off_row_ready),
    .o_off_row          (off_row),
    .o_on_valid         (on_row_valid),
    .i_on_ready         (on_row_ready),
    .o_on_row           (on_row),
    .o_close_valid      (close_valid),
    .i_close_ready      (close_ready),
    .o_close            (close_rec),
    .o_jout_valid       (jout_valid),
    .i_jout_ready       (jout_ready),
    .o_jout             (jout),
    .i_slot_free        (slot_free),
    .o_upd_valid        (upd_valid),
    .i_upd_ready        (upd_ready),
    .o_upd              (upd),
    .i_job_done         (done_valid),
    .o_skip             (fe_skip),
    .o_log_valid        (fe_log_valid),
    .o_log              (fe_log),
    .o_idle             (fe_idle)
  );

  msm_sched #(
    .LANDING_BYTES (LANDING_BYTES)
  ) u_sched (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (cfg),
    .i_row_valid  (off_row_valid),
    .o_row_ready  (off_row_ready),
    .i_row        (off_row),
    .o_iss_valid  (iss_valid),
    .i_iss_ready  (iss_ready),
    .o_iss        (iss),
    .i_cred       (lnd_cred),
    .i_id_ret     (rde_id_ret),
    .i_latency    (rde_latency),
    .o_idle       (sched_idle)
  );

  msm_landing #(
    .LANDING_BYTES (LANDING_BYTES)
  ) u_landing (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (cfg),
    .i_iss_valid   (iss_valid),
    .o_iss_ready   (iss_ready),
    .i_iss         (iss),
    .o_rd_valid    (rd_valid),
    .i_rd_ready    (rd_ready),
    .o_rd          (rd_req),
    .i_beat_valid  (lbeat_valid),
    .o_beat_ready  (lbeat_ready),
    .i_beat        (lbeat),
    .o_rb_valid    (off_rb_valid),
    .i_rb_ready    (off_rb_ready),
    .o_rb          (off_rb),
    .o_cred        (lnd_cred),
    .o_wait        (off_wait),
    .o_merge       (merge_hit),
    .o_lines_used  (land_lines),
    .o_idle        (landing_idle)
  );

  msm_rde #(
    .LANDING_BYTES (LANDING_BYTES)
  ) u_rde (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_rd_valid     (rd_valid),
    .o_rd_ready     (rd_ready),
    .i_rd           (rd_req),
    .m_axi0_arid    (m_axi_tbl0_arid),
    .m_axi0_araddr  (m_axi_tbl0_araddr),
    .m_axi0_arlen   (m_axi_tbl0_arlen),
    .m_axi0_arsize  (m_axi_tbl0_arsize),
    .m_axi0_arburst (m_axi_tbl0_arburst),
    .m_axi0_arvalid (m_axi_tbl0_arvalid),
    .m_axi0_arready (m_axi_tbl0_arready),
    .m_axi0_rid     (m_axi_tbl0_rid),
    .m_axi0_rdata   (m_axi_tbl0_rdata),
    .m_axi0_rresp   (m_axi_tbl0_rresp),
    .m_axi0_rlast   (m_axi_tbl0_rlast),
    .m_axi0_rvalid  (m_axi_tbl0_rvalid),
    .m_axi0_rready  (m_axi_tbl0_rready),
    .m_axi0_awid    (m_axi_tbl0_awid),
    .m_axi0_awaddr  (m_axi_tbl0_awaddr),
    .m_axi0_awlen   (m_axi_tbl0_awlen),
    .m_axi0_awsize  (m_axi_tbl0_awsize),
    .m_axi0_awburst (m_axi_tbl0_awburst),
    .m_axi0_awvalid (m_axi_tbl0_awvalid),
    .m_axi0_awready (m_axi_tbl0_awready),
    .m_axi0_wdata   (m_axi_tbl0_wdata),
    .m_axi0_wstrb   (m_axi_tbl0_wstrb),
    .m_axi0_wlast   (m_axi_tbl0_wlast),
    .m_axi0_wvalid  (m_axi_tbl0_wvalid),
    .m_axi0_wready  (m_axi_tbl0_wready),
    .m_axi0_bid     (m_axi_tbl0_bid),
    .m_axi0_bresp   (m_axi_tbl0_bresp),
    .m_axi0_bvalid  (m_axi_tbl0_bvalid),
    .m_axi0_bready  (m_axi_tbl0_bready),
    .m_axi1_arid    (m_axi_tbl1_arid),
    .m_axi1_araddr  (m_axi_tbl1_araddr),
    .m_axi1_arlen   (m_axi_tbl1_arlen),
    .m_axi1_arsize  (m_axi_tbl1_arsize),
    .m_axi1_arburst (m_axi_tbl1_arburst),
    .m_axi1_arvalid (m_axi_tbl1_arvalid),
    .m_axi1_arready (m_axi_tbl1_arready),
    .m_axi1_rid     (m_axi_tbl1_rid),
    .m_axi1_rdata   (m_axi_tbl1_rdata),
    .m_axi1_rresp   (m_axi_tbl1_rresp),
    .m_axi1_rlast   (m_axi_tbl1_rlast),
    .m_axi1_rvalid  (m_axi_tbl1_rvalid),
    .m_axi1_rready  (m_axi_tbl1_rready),
    .m_axi1_awid    (m_axi_tbl1_awid),
    .m_axi1_awaddr  (m_axi_tbl1_awaddr),
    .m_axi1_awlen   (m_axi_tbl1_awlen),
    .m_axi1_awsize  (m_axi_tbl1_awsize),
    .m_axi1_awburst (m_axi_tbl1_awburst),
    .m_axi1_awvalid (m_axi_tbl1_awvalid),
    .m_axi1_awready (m_axi_tbl1_awready),
    .m_axi1_wdata   (m_axi_tbl1_wdata),
    .m_axi1_wstrb   (m_axi_tbl1_wstrb),
    .m_axi1_wlast   (m_axi_tbl1_wlast),
    .m_axi1_wvalid  (m_axi_tbl1_wvalid),
    .m_axi1_wready  (m_axi_tbl1_wready),
    .m_axi1_bid     (m_axi_tbl1_bid),
    .m_axi1_bresp   (m_axi_tbl1_bresp),
    .m_axi1_bvalid  (m_axi_tbl1_bvalid),
    .m_axi1_bready  (m_axi_tbl1_bready),
    .o_beat_valid   (lbeat_valid),
    .i_beat_ready   (lbeat_ready),
    .o_beat         (lbeat),
    .i_wr_valid     (wr_valid),
    .o_wr_ready     (wr_ready),
    .i_wr           (wr),
    .o_wr_done      (wr_done),
    .o_wr_err       (wr_err),
    .o_wr_info      (wr_info),
    .o_id_ret       (rde_id_ret),
    .o_latency      (rde_latency),
    .o_idle         (rde_idle)
  );

  msm_onchip #(
    .NUM_BANKS (NUM_BANKS)
  ) u_onchip (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_row_valid       (on_row_valid),
    .o_row_ready       (on_row_ready),
    .i_row             (on_row),
    .o_rb_valid        (on_rb_valid),
    .i_rb_ready        (on_rb_ready),
    .o_rb              (on_rb),
    .i_tw_valid        (tw_valid),
    .o_tw_ready        (tw_ready),
    .i_tw              (tw),
    .o_tw_done         (tw_done),
    .s_axi_awid        (s_axi_load_awid),
    .s_axi_awaddr      (s_axi_load_awaddr),
    .s_axi_awlen       (s_axi_load_awlen),
    .s_axi_awsize      (s_axi_load_awsize),
    .s_axi_awburst     (s_axi_load_awburst),
    .s_axi_awvalid     (s_axi_load_awvalid),
    .s_axi_awready     (s_axi_load_awready),
    .s_axi_wdata       (s_axi_load_wdata),
    .s_axi_wstrb       (s_axi_load_wstrb),
    .s_axi_wlast       (s_axi_load_wlast),
    .s_axi_wvalid      (s_axi_load_wvalid),
    .s_axi_wready      (s_axi_load_wready),
    .s_axi_bid         (s_axi_load_bid),
    .s_axi_bresp       (s_axi_load_bresp),
    .s_axi_bvalid      (s_axi_load_bvalid),
    .s_axi_bready      (s_axi_load_bready),
    .s_axi_arid        (s_axi_load_arid),
    .s_axi_araddr      (s_axi_load_araddr),
    .s_axi_arlen       (s_axi_load_arlen),
    .s_axi_arsize      (s_axi_load_arsize),
    .s_axi_arburst     (s_axi_load_arburst),
    .s_axi_arvalid     (s_axi_load_arvalid),
    .s_axi_arready     (s_axi_load_arready),
    .s_axi_rid         (s_axi_load_rid),
    .s_axi_rdata       (s_axi_load_rdata),
    .s_axi_rresp       (s_axi_load_rresp),
    .s_axi_rlast       (s_axi_load_rlast),
    .s_axi_rvalid      (s_axi_load_rvalid),
    .s_axi_rready      (s_axi_load_rready),
    .o_ecc_corr        (ecc_corr),
    .o_ecc_uncorr      (ecc_uncorr),
    .o_ecc_addr        (ecc_addr),
    .o_idle            (onchip_idle)
  );

  msm_reducer u_reducer_on (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_rb_valid  (on_rb_valid),
    .o_rb_ready  (on_rb_ready),
    .i_rb        (on_rb),
    .o_pb_valid  (on_pb_valid),
    .i_pb_ready  (on_pb_ready),
    .o_pb        (on_pb),
    .o_tb_valid  (on_tb_valid),
    .i_tb_ready  (on_tb_ready),
    .o_tb        (on_tb),
    .o_busy      (on_busy),
    .o_idle      (on_red_idle)
  );

  msm_reducer u_reducer_off (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_rb_valid  (off_rb_valid),
    .o_rb_ready  (off_rb_ready),
    .i_rb        (off_rb),
    .o_pb_valid  (off_pb_valid),
    .i_pb_ready  (off_pb_ready),
    .o_pb        (off_pb),
    .o_tb_valid  (off_tb_valid),
    .i_tb_ready  (off_tb_ready),
    .o_tb        (off_tb),
    .o_busy      (off_busy),
    .o_idle      (off_red_idle)
  );

  msm_merger u_merger (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_close_valid   (close_valid),
    .o_close_ready   (close_ready),
    .i_close         (close_rec),
    .i_on_valid      (on_pb_valid),
    .o_on_ready      (on_pb_ready),
    .i_on            (on_pb),
    .i_off_valid     (off_pb_valid),
    .o_off_ready     (off_pb_ready),
    .i_off           (off_pb),
    .o_vb_valid      (vb_valid),
    .i_vb_ready      (vb_ready),
    .o_vb            (vb),
    .o_gb_valid      (gb_valid),
    .i_gb_ready      (gb_ready),
    .o_gb            (gb),
    .o_slot_free     (slot_free),
    .o_bag_done      (bag_done),
    .o_log_valid     (mg_log_valid),
    .o_log           (mg_log),
    .o_idle          (merger_idle)
  );

  msm_output u_output (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_jout_valid    (jout_valid),
    .o_jout_ready    (jout_ready),
    .i_jout          (jout),
    .i_vb_valid      (vb_valid),
    .o_vb_ready      (vb_ready),
    .i_vb            (vb),
    .i_bwd_done_valid(bwd_done_valid),
    .i_bwd_done_err  (bwd_done_err),
    .m_axis_tdata    (m_axis_out_tdata),
    .m_axis_tkeep    (m_axis_out_tkeep),
    .m_axis_tlast    (m_axis_out_tlast),
    .m_axis_tuser    (m_axis_out_tuser),
    .m_axis_tvalid   (m_axis_out_tvalid),
    .m_axis_tready   (m_axis_out_tready),
    .m_axi_awid      (m_axi_host_awid),
    .m_axi_awaddr    (m_axi_host_awaddr),
    .m_axi_awlen     (m_axi_host_awlen),
    .m_axi_awsize    (m_axi_host_awsize),
    .m_axi_awburst   (m_axi_host_awburst),
    .m_axi_awvalid   (m_axi_host_awvalid),
    .m_axi_awready   (m_axi_host_awready),
    .m_axi_wdata     (m_axi_host_wdata),
    .m_axi_wstrb     (m_axi_host_wstrb),
    .m_axi_wlast     (m_axi_host_wlast),
    .m_axi_wvalid    (m_axi_host_wvalid),
    .m_axi_wready    (m_axi_host_wready),
    .m_axi_bid       (m_axi_host_bid),
    .m_axi_bresp     (m_axi_host_bresp),
    .m_axi_bvalid    (m_axi_host_bvalid),
    .m_axi_bready    (m_axi_host_bready),
    .o_done_valid    (done_valid),
    .o_done_err      (done_err),
    .o_done_irq      (done_irq),
    .o_log_valid     (out_log_valid),
    .o_log           (out_log),
    .o_idle          (output_idle)
  );

  msm_optim u_optim (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_upd_valid      (upd_valid),
    .o_upd_ready      (upd_ready),
    .i_upd            (upd),
    .i_on_tb_valid    (on_tb_valid),
    .o_on_tb_ready    (on_tb_ready),
    .i_on_tb          (on_tb),
    .i_off_tb_valid   (off_tb_valid),
    .o_off_tb_ready   (off_tb_ready),
    .i_off_tb         (off_tb),
    .i_gb_valid       (gb_valid),
    .o_gb_ready       (gb_ready),
    .i_gb             (gb),
    .o_wr_valid       (wr_valid),
    .i_wr_ready       (wr_ready),
    .o_wr             (wr),
    .i_wr_done        (wr_done),
    .i_wr_err         (wr_err),
    .i_wr_info        (wr_info),
    .o_tw_valid       (tw_valid),
    .i_tw_ready       (tw_ready),
    .o_tw             (tw),
    .i_tw_done        (tw_done),
    .o_bwd_done_valid (bwd_done_valid),
    .o_bwd_done_err   (bwd_done_err),
    .o_log_valid      (opt_log_valid),
    .o_log            (opt_log),
    .o_row_updated    (row_updated),
    .o_skip           (opt_skip),
    .o_idle           (optim_idle)
  );

  // counted event terms
  always_comb begin
    stat_term               = '0;
    stat_term.on_busy       = on_busy;
    stat_term.on_rb_valid   = on_rb_valid;
    stat_term.off_busy      = off_busy;
    stat_term.off_rb_valid  = off_rb_valid;
    stat_term.off_wait      = off_wait;
    stat_term.on_row_valid  = on_row_valid;
    stat_term.on_row_ready  = on_row_ready;
    stat_term.off_row_valid = off_row_valid;
    stat_term.off_row_ready = off_row_ready;
    stat_term.bag_done      = bag_done;
    stat_term.merge_hit     = merge_hit;
    stat_term.ecc_corr      = ecc_corr;
    stat_term.ecc_uncorr    = ecc_uncorr;
    stat_term.tbl0_rvalid   = m_axi_tbl0_rvalid;
    stat_term.tbl0_rready   = m_axi_tbl0_rready;
    stat_term.tbl1_rvalid   = m_axi_tbl1_rvalid;
    stat_term.tbl1_rready   = m_axi_tbl1_rready;
    stat_term.out_tvalid    = m_axis_out_tvalid;
    stat_term.out_tready    = m_axis_out_tready;
    stat_term.row_updated   = row_updated;
    stat_term.fe_skip       = fe_skip;
    stat_term.opt_skip      = opt_skip;
    stat_term.tbl0_awvalid  = m_axi_tbl0_awvalid;
    stat_term.tbl0_awready  = m_axi_tbl0_awready;
    stat_term.tbl1_awvalid  = m_axi_tbl1_awvalid;
    stat_term.tbl1_awready  = m_axi_tbl1_awready;
  end

  msm_status u_status (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_sreg_req     (sreg_req),
    .o_sreg_rsp     (sreg_rsp),
    .i_term         (stat_term),
    .i_ecc_addr     (ecc_addr),
    .i_fe_log_valid (fe_log_valid),
    .i_fe_log       (fe_log),
    .i_mg_log_valid (mg_log_valid),
    .i_mg_log       (mg_log),
    .i_out_log_valid(out_log_valid),
    .i_out_log      (out_log),
    .i_opt_log_valid(opt_log_valid),
    .i_opt_log      (opt_log),
    .i_job_irq      (done_irq),
    .i_land_lines   (land_lines),
    .o_irq          (o_irq)
  );

`ifndef SYNTHESIS
  logic pl_copy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pl_copy_r <= 1'b0;
    end else if (pl_req_valid && pl_req_ready) begin
      pl_copy_r <= pl_req_copy;
    end
  end

  // every handshake output of every port and the interrupt, in the same cycle as reset
  a_ports_closed_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_bvalid && !s_axil_arready
    && !s_axil_rvalid && !m_axi_host_arvalid && !m_axi_host_rready && !m_axi_host_awvalid
    && !m_axi_host_wvalid && !m_axi_host_bready && !m_axi_tbl0_arvalid && !m_axi_tbl0_rready
    && !m_axi_tbl1_arvalid && !m_axi_tbl1_rready && !m_axi_tbl0_awvalid && !m_axi_tbl0_wvalid
    && !m_axi_tbl0_bready && !m_axi_tbl1_awvalid && !m_axi_tbl1_wvalid && !m_axi_tbl1_bready
    && !s_axi_load_awready && !s_axi_load_wready
    && !s_axi_load_bvalid && !s_axi_load_arready && !s_axi_load_rvalid && !m_axis_out_tvalid
    && !o_irq);

  // a lookup in the other map copy while bags of the previous job are still in the merger
  c_swap_draining :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pl_req_valid && pl_req_ready && pl_req_copy != pl_copy_r && !merger_idle);

  // fp8 encoding classes taken by each path's reducer, within the row's elements
  localparam int FP8_BEAT_ELEMENTS = RBEAT_W / 8;

  typedef struct packed {
    logic infinite;
    logic nan;
    logic largest;
    logic normal;
    logic subnormal;
    logic zero;
  } fp8_class_t;

  // only the row's format, length and data are read, so lint is told the rest is unread
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fp8_class_t fp8_classes(input rbeat_t beat);
    fp8_class_t       classes;
    logic             e5m2;
    logic       [6:0] code;
    classes = '0;
    e5m2    = beat.meta.fmt == FMT_E5M2;
    for (int element = 0; element < FP8_BEAT_ELEMENTS; element++) begin
      code = beat.data[element*8+:7];
      if (int'(beat.beat) * FP8_BEAT_ELEMENTS + element < int'(beat.meta.dim)) begin
        if (code == '0) begin
          classes.zero = 1'b1;
        end else if (e5m2 ? code[6:2] == '0 : code[6:3] == '0) begin
          classes.subnormal = 1'b1;
        end else if (e5m2 && code == 7'h7C) begin
          classes.infinite = 1'b1;
        end else if (e5m2 ? code[6:2] == 5'h1F : code == 7'h7F) begin
          classes.nan = 1'b1;
        end else begin
          classes.normal  = 1'b1;
          classes.largest = classes.largest || code == (e5m2 ? 7'h7B : 7'h7E);
        end
      end
    end
    return classes;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  fp8_class_t on_classes;
  fp8_class_t off_classes;
  logic       on_e4m3;
  logic       on_e5m2;
  logic       off_e4m3;
  logic       off_e5m2;

  assign on_classes  = fp8_classes(on_rb);
  assign off_classes = fp8_classes(off_rb);
  assign on_e4m3     = on_rb_valid && on_rb_ready && on_rb.meta.kind == ROW_FWD && on_rb.meta.fmt == FMT_E4M3;
  assign on_e5m2     = on_rb_valid && on_rb_ready && on_rb.meta.kind == ROW_FWD && on_rb.meta.fmt == FMT_E5M2;
  assign off_e4m3    = off_rb_valid && off_rb_ready && off_rb.meta.kind == ROW_FWD && off_rb.meta.fmt == FMT_E4M3;
  assign off_e5m2    = off_rb_valid && off_rb_ready && off_rb.meta.kind == ROW_FWD && off_rb.meta.fmt == FMT_E5M2;
  c_on_e4m3_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) on_e4m3 && on_classes.zero);
  c_on_e4m3_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) on_e4m3 && on_classes.subnormal);
  c_on_e4m3_normal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) on_e4m3 && on_classes.normal);
  c_on_e4m3_largest :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) on_e4m3 && on_classes.largest);
  c_on_e4m3_nan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) on_e4m3 && on_classes.nan);
  c_on_e5m2_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) on_e5m2 && on_classes.zero);
  c_on_e5m2_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) on_e5m2 && on_classes.subnormal);
  c_on_e5m2_normal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) on_e5m2 && on_classes.normal);
  c_on_e5m2_largest :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) on_e5m2 && on_classes.largest);
  c_on_e5m2_nan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) on_e5m2 && on_classes.nan);
  c_on_e5m2_infinite :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) on_e5m2 && on_classes.infinite);
  c_off_e4m3_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) off_e4m3 && off_classes.zero);
  c_off_e4m3_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) off_e4m3 && off_classes.subnormal);
  c_off_e4m3_normal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) off_e4m3 && off_classes.normal);
  c_off_e4m3_largest :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) off_e4m3 && off_classes.largest);
  c_off_e4m3_nan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) off_e4m3 && off_classes.nan);
  c_off_e5m2_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) off_e5m2 && off_classes.zero);
  c_off_e5m2_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) off_e5m2 && off_classes.subnormal);
  c_off_e5m2_normal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) off_e5m2 && off_classes.normal);
  c_off_e5m2_largest :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) off_e5m2 && off_classes.largest);
  c_off_e5m2_nan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) off_e5m2 && off_classes.nan);
  c_off_e5m2_infinite :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) off_e5m2 && off_classes.infinite);
`endif

endmodule
