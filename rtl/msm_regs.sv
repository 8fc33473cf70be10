module msm_regs
  import msm_pkg::*;
#(
    parameter int LANDING_BYTES = LANDING_BYTES_FULL,
    parameter int IDLE_UNITS = 10
) (
    input logic i_clk,
    input logic i_rst_n,

    // register port
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // configuration and jobs
    output cfg_t      o_cfg,
    output logic      o_job_valid,
    input  logic      i_job_ready,
    output job_desc_t o_job,
    input  logic      i_done_valid,
    input  err_t      i_done_err,

    // placement map commands
    output logic      o_map_cmd_valid,
    input  logic      i_map_cmd_ready,
    output map_cmd_t  o_map_cmd,
    input  logic      i_map_rsp_valid,
    input  map_meta_t i_map_rsp_meta,
    input  map_word_t i_map_rsp_word,

    // status window
    output sreg_req_t o_sreg_req,
    input sreg_rsp_t i_sreg_rsp,
    input logic [IDLE_UNITS-1:0] i_units_idle
);

  localparam int DATA_W = AXIL_DATA_W;
  localparam int ENTRY_W = $clog2(RING_ENTRIES);
  localparam int RING_WORD_W = $clog2(LINE_W / AXIL_DATA_W);
  localparam int STAGE_W = $clog2(MAP_STAGE_WORDS);

  // job ring writes
  logic [     DATA_W-1:0] wr_data;
  logic [    ENTRY_W-1:0] wr_entry;
  logic [RING_WORD_W-1:0] wr_word;
  logic                   prod_write;
  logic                   prod_ok;
  logic                   entry_write;
  logic                   entry_owned;
  logic                   ring_wr_rd;
  logic                   ring_wb;

  // job ring reads
  logic                   ring_rd;
  logic [    ENTRY_W-1:0] rd_entry;
  logic [RING_WORD_W-1:0] rd_word;
  logic [     DATA_W-1:0] ring_rdata;
  logic                   status_rd;
  logic [    ENTRY_W-1:0] status_entry;
  logic [     DATA_W-1:0] status_rdata;
  logic [ RING_PTR_W-1:0] prod;
  logic [ RING_PTR_W-1:0] cons;
  logic                   drained;
  logic [ MAP_COPIES-1:0] copy_used;

  // map staging and commands
  logic                   meta_write;
  logic                   stage_write;
  logic                   cmd_write;
  logic [    STAGE_W-1:0] wr_stage;
  logic                   map_refuse;
  logic [    STAGE_W-1:0] rd_stage;
  logic [     DATA_W-1:0] meta_rdata;
  logic [     DATA_W-1:0] cmd_rdata;
  logic [     DATA_W-1:0] stage_rdata;

  msm_regs_access #(
      .LANDING_BYTES(LANDING_BYTES),
      .IDLE_UNITS   (IDLE_UNITS)
  ) u_access (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .o_cfg          (o_cfg),
      .i_units_idle   (i_units_idle),
      .o_wr_data      (wr_data),
      .o_wr_entry     (wr_entry),
      .o_wr_word      (wr_word),
      .o_prod_write   (prod_write),
      .i_prod_ok      (prod_ok),
      .o_entry_write  (entry_write),
      .i_entry_owned  (entry_owned),
      .o_ring_wr_rd   (ring_wr_rd),
      .o_ring_wb      (ring_wb),
      .o_ring_rd      (ring_rd),
      .o_rd_entry     (rd_entry),
      .o_rd_word      (rd_word),
      .i_ring_rdata   (ring_rdata),
      .o_status_rd    (status_rd),
      .o_status_entry (status_entry),
      .i_status_rdata (status_rdata),
      .i_prod         (prod),
      .i_cons         (cons),
      .i_drained      (drained),
      .o_meta_write   (meta_write),
      .o_stage_write  (stage_write),
      .o_cmd_write    (cmd_write),
      .o_wr_stage     (wr_stage),
      .i_map_refuse   (map_refuse),
      .i_map_rsp_valid(i_map_rsp_valid),
      .o_rd_stage     (rd_stage),
      .i_meta_rdata   (meta_rdata),
      .i_cmd_rdata    (cmd_rdata),
      .i_stage_rdata  (stage_rdata),
      .o_sreg_req     (o_sreg_req),
      .i_sreg_rsp     (i_sreg_rsp)
  );

  msm_regs_ring u_ring (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (o_cfg.enable),
      .i_stop        (o_cfg.stop),
      .i_wr_data     (wr_data),
      .i_wr_entry    (wr_entry),
      .i_wr_word     (wr_word),
      .i_prod_write  (prod_write),
      .o_prod_ok     (prod_ok),
      .i_entry_write (entry_write),
      .o_entry_owned (entry_owned),
      .i_ring_wr_rd  (ring_wr_rd),
      .i_ring_wb     (ring_wb),
      .i_ring_rd     (ring_rd),
      .i_rd_entry    (rd_entry),
      .i_rd_word     (rd_word),
      .o_ring_rdata  (ring_rdata),
      .i_status_rd   (status_rd),
      .i_status_entry(status_entry),
      .o_status_rdata(status_rdata),
      .o_prod        (prod),
      .o_cons        (cons),
      .o_drained     (drained),
      .o_copy_used   (copy_used),
      .o_job_valid   (o_job_valid),
      .i_job_ready   (i_job_ready),
      .o_job         (o_job),
      .i_done_valid  (i_done_valid),
      .i_done_err    (i_done_err)
  );

  msm_regs_map u_map (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_data      (wr_data),
      .i_wr_stage     (wr_stage),
      .i_meta_write   (meta_write),
      .i_stage_write  (stage_write),
      .i_cmd_write    (cmd_write),
      .o_refuse       (map_refuse),
      .i_rd_stage     (rd_stage),
      .o_meta_rdata   (meta_rdata),
      .o_cmd_rdata    (cmd_rdata),
      .o_stage_rdata  (stage_rdata),
      .i_copy_used    (copy_used),
      .o_map_cmd_valid(o_map_cmd_valid),
      .i_map_cmd_ready(i_map_cmd_ready),
      .o_map_cmd      (o_map_cmd),
      .i_map_rsp_valid(i_map_rsp_valid),
      .i_map_rsp_meta (i_map_rsp_meta),
      .i_map_rsp_word (i_map_rsp_word)
  );

endmodule
