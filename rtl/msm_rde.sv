module msm_rde
  import msm_pkg::*;
#(
    parameter int LANDING_BYTES = LANDING_BYTES_FULL
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_rd_valid,
    output logic                     o_rd_ready,
    input  rd_req_t                  i_rd,
    input  logic                     i_wr_valid,
    output logic                     o_wr_ready,
    input  wbeat_t                   i_wr,
    output logic    [  TBL_ID_W-1:0] m_axi0_arid,
    output logic    [    ADDR_W-1:0] m_axi0_araddr,
    output logic    [           7:0] m_axi0_arlen,
    output logic    [           2:0] m_axi0_arsize,
    output logic    [           1:0] m_axi0_arburst,
    output logic                     m_axi0_arvalid,
    input  logic                     m_axi0_arready,
    input  logic    [  TBL_ID_W-1:0] m_axi0_rid,
    input  logic    [AXI_DATA_W-1:0] m_axi0_rdata,
    input  logic    [           1:0] m_axi0_rresp,
    input  logic                     m_axi0_rlast,
    input  logic                     m_axi0_rvalid,
    output logic                     m_axi0_rready,
    output logic    [ TBL_WID_W-1:0] m_axi0_awid,
    output logic    [    ADDR_W-1:0] m_axi0_awaddr,
    output logic    [           7:0] m_axi0_awlen,
    output logic    [           2:0] m_axi0_awsize,
    output logic    [           1:0] m_axi0_awburst,
    output logic                     m_axi0_awvalid,
    input  logic                     m_axi0_awready,
    output logic    [AXI_DATA_W-1:0] m_axi0_wdata,
    output logic    [AXI_STRB_W-1:0] m_axi0_wstrb,
    output logic                     m_axi0_wlast,
    output logic                     m_axi0_wvalid,
    input  logic                     m_axi0_wready,
    input  logic    [ TBL_WID_W-1:0] m_axi0_bid,
    input  logic    [           1:0] m_axi0_bresp,
    input  logic                     m_axi0_bvalid,
    output logic                     m_axi0_bready,
    output logic    [  TBL_ID_W-1:0] m_axi1_arid,
    output logic    [    ADDR_W-1:0] m_axi1_araddr,
    output logic    [           7:0] m_axi1_arlen,
    output logic    [           2:0] m_axi1_arsize,
    output logic    [           1:0] m_axi1_arburst,
    output logic                     m_axi1_arvalid,
    input  logic                     m_axi1_arready,
    input  logic    [  TBL_ID_W-1:0] m_axi1_rid,
    input  logic    [AXI_DATA_W-1:0] m_axi1_rdata,
    input  logic    [           1:0] m_axi1_rresp,
    input  logic                     m_axi1_rlast,
    input  logic                     m_axi1_rvalid,
    output logic                     m_axi1_rready,
    output logic    [ TBL_WID_W-1:0] m_axi1_awid,
    output logic    [    ADDR_W-1:0] m_axi1_awaddr,
    output logic    [           7:0] m_axi1_awlen,
    output logic    [           2:0] m_axi1_awsize,
    output logic    [           1:0] m_axi1_awburst,
    output logic                     m_axi1_awvalid,
    input  logic                     m_axi1_awready,
    output logic    [AXI_DATA_W-1:0] m_axi1_wdata,
    output logic    [AXI_STRB_W-1:0] m_axi1_wstrb,
    output logic                     m_axi1_wlast,
    output logic                     m_axi1_wvalid,
    input  logic                     m_axi1_wready,
    input  logic    [ TBL_WID_W-1:0] m_axi1_bid,
    input  logic    [           1:0] m_axi1_bresp,
    input  logic                     m_axi1_bvalid,
    output logic                     m_axi1_bready,
    output logic    [ TBL_PORTS-1:0] o_beat_valid,
    input  logic    [ TBL_PORTS-1:0] i_beat_ready,
    output lbeat_t                   o_beat        [TBL_PORTS],
    output logic    [ TBL_PORTS-1:0] o_id_ret,
    output logic    [ TBL_PORTS-1:0] o_wr_done,
    output logic    [ TBL_PORTS-1:0] o_wr_err,
    output logic    [ WR_INFO_W-1:0] o_wr_info     [TBL_PORTS],
    output logic    [           9:0] o_latency,
    output logic                     o_idle
);

  localparam int LAT_W = 10;
  localparam logic [LAT_W-1:0] LAT_MAX = '1;
  localparam int LAT_SMOOTH = 3;

  logic    [       TBL_PORTS-1:0] req_valid;
  logic    [       TBL_PORTS-1:0] req_ready;
  logic    [       TBL_PORTS-1:0] port_idle;
  logic    [       TBL_PORTS-1:0] wr_port_valid;
  logic    [       TBL_PORTS-1:0] wr_port_ready;
  logic    [       TBL_PORTS-1:0] wr_idle;

  // latency probe
  logic                           probe_busy_r;
  logic                           probe_port_r;
  logic    [        TBL_ID_W-1:0] probe_id_r;
  logic    [           LAT_W-1:0] probe_count_r;
  logic                           latency_known_r;
  logic    [           LAT_W-1:0] latency_r;
  logic                           ar0_fire;
  logic                           ar1_fire;
  logic                           r0_first;
  logic                           r1_first;
  logic                           probe_done;
  /* verilator lint_off UNUSEDSIGNAL */
  // the low bits fall away in the divide by eight
  logic    [LAT_W+LAT_SMOOTH-1:0] latency_blend;
  /* verilator lint_on UNUSEDSIGNAL */

  // Requests enter through a skid buffer, so the ready comes from its flop and
  // not from the port that the request names.
  logic                           rd_valid;
  logic                           rd_ready;
  rd_req_t                        rd;

  msm_skid #(
      .WIDTH($bits(rd_req_t))
  ) u_rd_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rd_valid),
      .o_ready(o_rd_ready),
      .i_data (i_rd),
      .o_valid(rd_valid),
      .i_ready(rd_ready),
      .o_data (rd)
  );

  // request to the port named in the request
  assign req_valid[0] = rd_valid && !rd.port;
  assign req_valid[1] = rd_valid && rd.port;
  assign rd_ready     = req_ready[rd.port];

  msm_rde_port #(
      .LANDING_BYTES(LANDING_BYTES)
  ) u_port0 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (req_valid[0]),
      .o_req_ready  (req_ready[0]),
      .i_req        (rd),
      .m_axi_arid   (m_axi0_arid),
      .m_axi_araddr (m_axi0_araddr),
      .m_axi_arlen  (m_axi0_arlen),
      .m_axi_arsize (m_axi0_arsize),
      .m_axi_arburst(m_axi0_arburst),
      .m_axi_arvalid(m_axi0_arvalid),
      .m_axi_arready(m_axi0_arready),
      .m_axi_rid    (m_axi0_rid),
      .m_axi_rdata  (m_axi0_rdata),
      .m_axi_rresp  (m_axi0_rresp),
      .m_axi_rlast  (m_axi0_rlast),
      .m_axi_rvalid (m_axi0_rvalid),
      .m_axi_rready (m_axi0_rready),
      .o_beat_valid (o_beat_valid[0]),
      .i_beat_ready (i_beat_ready[0]),
      .o_beat       (o_beat[0]),
      .o_id_ret     (o_id_ret[0]),
      .o_idle       (port_idle[0])
  );

  msm_rde_port #(
      .LANDING_BYTES(LANDING_BYTES)
  ) u_port1 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (req_valid[1]),
      .o_req_ready  (req_ready[1]),
      .i_req        (rd),
      .m_axi_arid   (m_axi1_arid),
      .m_axi_araddr (m_axi1_araddr),
      .m_axi_arlen  (m_axi1_arlen),
      .m_axi_arsize (m_axi1_arsize),
      .m_axi_arburst(m_axi1_arburst),
      .m_axi_arvalid(m_axi1_arvalid),
      .m_axi_arready(m_axi1_arready),
      .m_axi_rid    (m_axi1_rid),
      .m_axi_rdata  (m_axi1_rdata),
      .m_axi_rresp  (m_axi1_rresp),
      .m_axi_rlast  (m_axi1_rlast),
      .m_axi_rvalid (m_axi1_rvalid),
      .m_axi_rready (m_axi1_rready),
      .o_beat_valid (o_beat_valid[1]),
      .i_beat_ready (i_beat_ready[1]),
      .o_beat       (o_beat[1]),
      .o_id_ret     (o_id_ret[1]),
      .o_idle       (port_idle[1])
  );

  // Write beats enter through a skid as well. A burst's later beats follow its
  // first to the port that the first named.
  logic   wr_valid;
  logic   wr_ready;
  wbeat_t wr;
  logic   wr_port;
  logic   wr_port_r;

  msm_skid #(
      .WIDTH($bits(wbeat_t))
  ) u_wr_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_wr_valid),
      .o_ready(o_wr_ready),
      .i_data (i_wr),
      .o_valid(wr_valid),
      .i_ready(wr_ready),
      .o_data (wr)
  );

  assign wr_port          = wr.first ? wr.port : wr_port_r;
  assign wr_port_valid[0] = wr_valid && !wr_port;
  assign wr_port_valid[1] = wr_valid && wr_port;
  assign wr_ready         = wr_port_ready[wr_port];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_port_r <= 1'b0;
    end else if (wr_valid && wr_ready && wr.first) begin
      wr_port_r <= wr.port;
    end
  end

  msm_rde_wr u_wr0 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_valid   (wr_port_valid[0]),
      .o_wr_ready   (wr_port_ready[0]),
      .i_wr         (wr),
      .m_axi_awid   (m_axi0_awid),
      .m_axi_awaddr (m_axi0_awaddr),
      .m_axi_awlen  (m_axi0_awlen),
      .m_axi_awsize (m_axi0_awsize),
      .m_axi_awburst(m_axi0_awburst),
      .m_axi_awvalid(m_axi0_awvalid),
      .m_axi_awready(m_axi0_awready),
      .m_axi_wdata  (m_axi0_wdata),
      .m_axi_wstrb  (m_axi0_wstrb),
      .m_axi_wlast  (m_axi0_wlast),
      .m_axi_wvalid (m_axi0_wvalid),
      .m_axi_wready (m_axi0_wready),
      .m_axi_bid    (m_axi0_bid),
      .m_axi_bresp  (m_axi0_bresp),
      .m_axi_bvalid (m_axi0_bvalid),
      .m_axi_bready (m_axi0_bready),
      .o_done       (o_wr_done[0]),
      .o_err        (o_wr_err[0]),
      .o_info       (o_wr_info[0]),
      .o_idle       (wr_idle[0])
  );

  msm_rde_wr u_wr1 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_valid   (wr_port_valid[1]),
      .o_wr_ready   (wr_port_ready[1]),
      .i_wr         (wr),
      .m_axi_awid   (m_axi1_awid),
      .m_axi_awaddr (m_axi1_awaddr),
      .m_axi_awlen  (m_axi1_awlen),
      .m_axi_awsize (m_axi1_awsize),
      .m_axi_awburst(m_axi1_awburst),
      .m_axi_awvalid(m_axi1_awvalid),
      .m_axi_awready(m_axi1_awready),
      .m_axi_wdata  (m_axi1_wdata),
      .m_axi_wstrb  (m_axi1_wstrb),
      .m_axi_wlast  (m_axi1_wlast),
      .m_axi_wvalid (m_axi1_wvalid),
      .m_axi_wready (m_axi1_wready),
      .m_axi_bid    (m_axi1_bid),
      .m_axi_bresp  (m_axi1_bresp),
      .m_axi_bvalid (m_axi1_bvalid),
      .m_axi_bready (m_axi1_bready),
      .o_done       (o_wr_done[1]),
      .o_err        (o_wr_err[1]),
      .o_info       (o_wr_info[1]),
      .o_idle       (wr_idle[1])
  );

  // latency probe: one burst at a time, from its AR handshake to its first R beat
  assign ar0_fire   = m_axi0_arvalid && m_axi0_arready;
  assign ar1_fire   = m_axi1_arvalid && m_axi1_arready;
  assign r0_first   = m_axi0_rvalid && m_axi0_rready && m_axi0_rid == probe_id_r && !probe_port_r;
  assign r1_first   = m_axi1_rvalid && m_axi1_rready && m_axi1_rid == probe_id_r && probe_port_r;
  assign probe_done = probe_busy_r && (r0_first || r1_first);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_busy_r  <= 1'b0;
      probe_port_r  <= 1'b0;
      probe_id_r    <= '0;
      probe_count_r <= '0;
    end else if (!probe_busy_r) begin
      if (ar0_fire || ar1_fire) begin
        probe_busy_r  <= 1'b1;
        probe_port_r  <= !ar0_fire;
        probe_id_r    <= ar0_fire ? m_axi0_arid : m_axi1_arid;
        probe_count_r <= LAT_W'(1);
      end
    end else if (probe_done) begin
      probe_busy_r <= 1'b0;
    end else if (probe_count_r != LAT_MAX) begin
      probe_count_r <= probe_count_r + 1'b1;
    end
  end

  // smoothed estimate, new = old + (sample - old) / 8
  assign latency_blend = {latency_r, LAT_SMOOTH'(0)} - (LAT_W + LAT_SMOOTH)'(latency_r)
                       + (LAT_W + LAT_SMOOTH)'(probe_count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latency_known_r <= 1'b0;
      latency_r       <= '0;
    end else if (probe_done) begin
      latency_known_r <= 1'b1;
      latency_r <= latency_known_r ? latency_blend[LAT_W+LAT_SMOOTH-1:LAT_SMOOTH] : probe_count_r;
    end
  end

  assign o_latency = latency_r;
  assign o_idle    = &port_idle && !rd_valid && &wr_idle && !wr_valid;

`ifndef SYNTHESIS
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid && !o_rd_ready |=> i_rd_valid && $stable(
      i_rd
  ));
  a_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(req_valid[0] && req_valid[1]));
  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid && !o_wr_ready |=> i_wr_valid && $stable(
      i_wr
  ));
`endif

endmodule
