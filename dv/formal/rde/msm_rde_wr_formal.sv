module msm_rde_wr_formal
  import msm_pkg::*;
#(
    parameter int IDS  = 4,
    parameter bit LIVE = 1'b0
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_wr_valid,
    input wbeat_t                 i_wr,
    input logic                   m_axi_awready,
    input logic                   m_axi_wready,
    input logic   [TBL_WID_W-1:0] m_axi_bid,
    input logic   [          1:0] m_axi_bresp,
    input logic                   m_axi_bvalid
);

  localparam int ID_W = $clog2(IDS);

  logic                  wr_ready;
  logic [ TBL_WID_W-1:0] awid;
  logic [    ADDR_W-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  awvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  bready;
  logic                  done;
  logic                  err;
  logic [ WR_INFO_W-1:0] info;
  logic                  idle;

  msm_rde_wr #(
      .IDS(IDS)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_valid   (i_wr_valid),
      .o_wr_ready   (wr_ready),
      .i_wr         (i_wr),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (bready),
      .o_done       (done),
      .o_err        (err),
      .o_info       (info),
      .o_idle       (idle)
  );

  // reset in the first cycle only
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  e_reset :
  assume property (@(posedge i_clk) i_rst_n == !first_r);

  localparam int W_LAST_BIT = 1 + AXI_STRB_W + LINE_W - 1;

  typedef struct packed {
    logic [ID_W-1:0]        id;
    logic [LINE_ADDR_W-1:0] line;
    logic [7:0]             len;
  } aw_word_t;

  aw_word_t aw_out;
  aw_word_t aw_spare;

  assign aw_out   = aw_word_t'(u_dut.u_aw_skid.out_data_r);
  assign aw_spare = aw_word_t'(u_dut.u_aw_skid.spare_data_r);

  msm_rde_wr_check #(
      .IDS          (IDS),
      .INPUT_ASSUMED(1'b1),
      .LIVE         (LIVE)
  ) u_check (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wr_valid       (i_wr_valid),
      .i_wr_ready       (wr_ready),
      .i_wr             (i_wr),
      .i_awid           (awid),
      .i_awlen          (awlen),
      .i_awvalid        (awvalid),
      .i_awready        (m_axi_awready),
      .i_wlast          (wlast),
      .i_wvalid         (wvalid),
      .i_wready         (m_axi_wready),
      .i_bid            (m_axi_bid),
      .i_bresp          (m_axi_bresp),
      .i_bvalid         (m_axi_bvalid),
      .i_bready         (bready),
      .i_idle           (idle),
      .i_alloc          (u_dut.alloc),
      .i_alloc_id       (u_dut.free_id),
      .i_free_push      (u_dut.u_ids.free_push),
      .i_free_push_ready(u_dut.u_ids.free_push_ready),
      .i_free_push_id   (u_dut.u_ids.free_push_id),
      .i_free_count     (u_dut.u_ids.free_count),
      .i_free_rd_ptr    (u_dut.u_ids.u_free.g_flops.rd_ptr_r),
      .i_free_wr_ptr    (u_dut.u_ids.u_free.g_flops.wr_ptr_r),
      .i_free_mem       (u_dut.u_ids.u_free.g_flops.mem_r),
      .i_init_done      (u_dut.u_ids.init_done_r),
      .i_init_id        (u_dut.u_ids.init_id_r),
      .i_left           (u_dut.left_r),
      .i_bready_r       (u_dut.bready_r),
      .i_aw_out_valid   (u_dut.u_aw_skid.out_valid_r),
      .i_aw_out_id      (aw_out.id),
      .i_aw_out_len     (aw_out.len),
      .i_aw_spare_valid (u_dut.u_aw_skid.spare_valid_r),
      .i_aw_spare_id    (aw_spare.id),
      .i_aw_spare_len   (aw_spare.len),
      .i_w_out_valid    (u_dut.u_w_skid.out_valid_r),
      .i_w_out_last     (u_dut.u_w_skid.out_data_r[W_LAST_BIT]),
      .i_w_spare_valid  (u_dut.u_w_skid.spare_valid_r),
      .i_w_spare_last   (u_dut.u_w_skid.spare_data_r[W_LAST_BIT])
  );

endmodule
