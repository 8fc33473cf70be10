// The netlist starts with every register and macro output unknown. Reset is
// held from time zero, so each control output must be known and low before
// the first clock edge, and stay known once reset is released.
module tb_gate_reset;
  import msm_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 64;
  localparam int READ_TIMEOUT = 64;
  localparam real HALF_PERIOD = 1.111;

  // register map reset values
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [AXIL_DATA_W-1:0] ID_RESET = 32'h4D53_4D03;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 16'h0008;
  localparam logic [AXIL_DATA_W-1:0] STATUS_RESET = 32'h0000_0001;

  logic                   i_clk;
  logic                   i_rst_n;

  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic                   s_axil_awvalid;
  logic                   s_axil_awready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata;
  logic [3:0]             s_axil_wstrb;
  logic                   s_axil_wvalid;
  logic                   s_axil_wready;
  logic [1:0]             s_axil_bresp;
  logic                   s_axil_bvalid;
  logic                   s_axil_bready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic                   s_axil_arvalid;
  logic                   s_axil_arready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0]             s_axil_rresp;
  logic                   s_axil_rvalid;
  logic                   s_axil_rready;

  logic [HOST_ID_W-1:0]   m_axi_host_arid;
  logic [ADDR_W-1:0]      m_axi_host_araddr;
  logic [7:0]             m_axi_host_arlen;
  logic [2:0]             m_axi_host_arsize;
  logic [1:0]             m_axi_host_arburst;
  logic                   m_axi_host_arvalid;
  logic                   m_axi_host_arready;
  logic [HOST_ID_W-1:0]   m_axi_host_rid;
  logic [AXI_DATA_W-1:0]  m_axi_host_rdata;
  logic [1:0]             m_axi_host_rresp;
  logic                   m_axi_host_rlast;
  logic                   m_axi_host_rvalid;
  logic                   m_axi_host_rready;
  logic [HOST_ID_W-1:0]   m_axi_host_awid;
  logic [ADDR_W-1:0]      m_axi_host_awaddr;
  logic [7:0]             m_axi_host_awlen;
  logic [2:0]             m_axi_host_awsize;
  logic [1:0]             m_axi_host_awburst;
  logic                   m_axi_host_awvalid;
  logic                   m_axi_host_awready;
  logic [AXI_DATA_W-1:0]  m_axi_host_wdata;
  logic [AXI_STRB_W-1:0]  m_axi_host_wstrb;
  logic                   m_axi_host_wlast;
  logic                   m_axi_host_wvalid;
  logic                   m_axi_host_wready;
  logic [HOST_ID_W-1:0]   m_axi_host_bid;
  logic [1:0]             m_axi_host_bresp;
  logic                   m_axi_host_bvalid;
  logic                   m_axi_host_bready;

  logic [TBL_ID_W-1:0]    m_axi_tbl0_arid;
  logic [ADDR_W-1:0]      m_axi_tbl0_araddr;
  logic [7:0]             m_axi_tbl0_arlen;
  logic [2:0]             m_axi_tbl0_arsize;
  logic [1:0]             m_axi_tbl0_arburst;
  logic                   m_axi_tbl0_arvalid;
  logic                   m_axi_tbl0_arready;
  logic [TBL_ID_W-1:0]    m_axi_tbl0_rid;
  logic [AXI_DATA_W-1:0]  m_axi_tbl0_rdata;
  logic [1:0]             m_axi_tbl0_rresp;
  logic                   m_axi_tbl0_rlast;
  logic                   m_axi_tbl0_rvalid;
  logic                   m_axi_tbl0_rready;
  logic [TBL_WID_W-1:0]   m_axi_tbl0_awid;
  logic [ADDR_W-1:0]      m_axi_tbl0_awaddr;
  logic [7:0]             m_axi_tbl0_awlen;
  logic [2:0]             m_axi_tbl0_awsize;
  logic [1:0]             m_axi_tbl0_awburst;
  logic                   m_axi_tbl0_awvalid;
  logic                   m_axi_tbl0_awready;
  logic [AXI_DATA_W-1:0]  m_axi_tbl0_wdata;
  logic [AXI_STRB_W-1:0]  m_axi_tbl0_wstrb;
  logic                   m_axi_tbl0_wlast;
  logic                   m_axi_tbl0_wvalid;
  logic                   m_axi_tbl0_wready;
  logic [TBL_WID_W-1:0]   m_axi_tbl0_bid;
  logic [1:0]             m_axi_tbl0_bresp;
  logic                   m_axi_tbl0_bvalid;
  logic                   m_axi_tbl0_bready;

  logic [TBL_ID_W-1:0]    m_axi_tbl1_arid;
  logic [ADDR_W-1:0]      m_axi_tbl1_araddr;
  logic [7:0]             m_axi_tbl1_arlen;
  logic [2:0]             m_axi_tbl1_arsize;
  logic [1:0]             m_axi_tbl1_arburst;
  logic                   m_axi_tbl1_arvalid;
  logic                   m_axi_tbl1_arready;
  logic [TBL_ID_W-1:0]    m_axi_tbl1_rid;
  logic [AXI_DATA_W-1:0]  m_axi_tbl1_rdata;
  logic [1:0]             m_axi_tbl1_rresp;
  logic                   m_axi_tbl1_rlast;
  logic                   m_axi_tbl1_rvalid;
  logic                   m_axi_tbl1_rready;
  logic [TBL_WID_W-1:0]   m_axi_tbl1_awid;
  logic [ADDR_W-1:0]      m_axi_tbl1_awaddr;
  logic [7:0]             m_axi_tbl1_awlen;
  logic [2:0]             m_axi_tbl1_awsize;
  logic [1:0]             m_axi_tbl1_awburst;
  logic                   m_axi_tbl1_awvalid;
  logic                   m_axi_tbl1_awready;
  logic [AXI_DATA_W-1:0]  m_axi_tbl1_wdata;
  logic [AXI_STRB_W-1:0]  m_axi_tbl1_wstrb;
  logic                   m_axi_tbl1_wlast;
  logic                   m_axi_tbl1_wvalid;
  logic                   m_axi_tbl1_wready;
  logic [TBL_WID_W-1:0]   m_axi_tbl1_bid;
  logic [1:0]             m_axi_tbl1_bresp;
  logic                   m_axi_tbl1_bvalid;
  logic                   m_axi_tbl1_bready;

  logic [LOAD_ID_W-1:0]   s_axi_load_awid;
  logic [LOAD_ADDR_W-1:0] s_axi_load_awaddr;
  logic [7:0]             s_axi_load_awlen;
  logic [2:0]             s_axi_load_awsize;
  logic [1:0]             s_axi_load_awburst;
  logic                   s_axi_load_awvalid;
  logic                   s_axi_load_awready;
  logic [AXI_DATA_W-1:0]  s_axi_load_wdata;
  logic [AXI_STRB_W-1:0]  s_axi_load_wstrb;
  logic                   s_axi_load_wlast;
  logic                   s_axi_load_wvalid;
  logic                   s_axi_load_wready;
  logic [LOAD_ID_W-1:0]   s_axi_load_bid;
  logic [1:0]             s_axi_load_bresp;
  logic                   s_axi_load_bvalid;
  logic                   s_axi_load_bready;
  logic [LOAD_ID_W-1:0]   s_axi_load_arid;
  logic [LOAD_ADDR_W-1:0] s_axi_load_araddr;
  logic [7:0]             s_axi_load_arlen;
  logic [2:0]             s_axi_load_arsize;
  logic [1:0]             s_axi_load_arburst;
  logic                   s_axi_load_arvalid;
  logic                   s_axi_load_arready;
  logic [LOAD_ID_W-1:0]   s_axi_load_rid;
  logic [AXI_DATA_W-1:0]  s_axi_load_rdata;
  logic [1:0]             s_axi_load_rresp;
  logic                   s_axi_load_rlast;
  logic                   s_axi_load_rvalid;
  logic                   s_axi_load_rready;

  logic [AXI_DATA_W-1:0]  m_axis_out_tdata;
  logic [AXI_STRB_W-1:0]  m_axis_out_tkeep;
  logic                   m_axis_out_tlast;
  logic [TUSER_W-1:0]     m_axis_out_tuser;
  logic                   m_axis_out_tvalid;
  logic                   m_axis_out_tready;

  logic                   o_irq;

  msm_top u_dut (.*);

  // every valid, ready and interrupt output
  logic [26:0] control;
  assign control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_host_arvalid,
    m_axi_host_rready,
    m_axi_host_awvalid,
    m_axi_host_wvalid,
    m_axi_host_bready,
    m_axi_tbl0_arvalid,
    m_axi_tbl0_rready,
    m_axi_tbl1_arvalid,
    m_axi_tbl1_rready,
    m_axi_tbl0_awvalid,
    m_axi_tbl0_wvalid,
    m_axi_tbl0_bready,
    m_axi_tbl1_awvalid,
    m_axi_tbl1_wvalid,
    m_axi_tbl1_bready,
    s_axi_load_awready,
    s_axi_load_wready,
    s_axi_load_bvalid,
    s_axi_load_arready,
    s_axi_load_rvalid,
    m_axis_out_tvalid,
    o_irq
  };

  int errors = 0;
  int checked = 0;
  int reset_cycles = RESET_CYCLES;

  task automatic fail(input string what);
    errors++;
    $error("%s at %0t: control outputs %b", what, $realtime, control);
  endtask

  initial begin
    i_clk = 1'b0;
    forever #(HALF_PERIOD) i_clk = ~i_clk;
  end

  // idle peers: no requests, every response channel ready
  initial begin
    i_rst_n = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b1;
    s_axil_araddr = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;
    m_axi_host_arready = 1'b1;
    m_axi_host_rid = '0;
    m_axi_host_rdata = '0;
    m_axi_host_rresp = '0;
    m_axi_host_rlast = 1'b0;
    m_axi_host_rvalid = 1'b0;
    m_axi_host_awready = 1'b1;
    m_axi_host_wready = 1'b1;
    m_axi_host_bid = '0;
    m_axi_host_bresp = '0;
    m_axi_host_bvalid = 1'b0;
    m_axi_tbl0_arready = 1'b1;
    m_axi_tbl0_rid = '0;
    m_axi_tbl0_rdata = '0;
    m_axi_tbl0_rresp = '0;
    m_axi_tbl0_rlast = 1'b0;
    m_axi_tbl0_rvalid = 1'b0;
    m_axi_tbl0_awready = 1'b1;
    m_axi_tbl0_wready = 1'b1;
    m_axi_tbl0_bid = '0;
    m_axi_tbl0_bresp = '0;
    m_axi_tbl0_bvalid = 1'b0;
    m_axi_tbl1_arready = 1'b1;
    m_axi_tbl1_rid = '0;
    m_axi_tbl1_rdata = '0;
    m_axi_tbl1_rresp = '0;
    m_axi_tbl1_rlast = 1'b0;
    m_axi_tbl1_rvalid = 1'b0;
    m_axi_tbl1_awready = 1'b1;
    m_axi_tbl1_wready = 1'b1;
    m_axi_tbl1_bid = '0;
    m_axi_tbl1_bresp = '0;
    m_axi_tbl1_bvalid = 1'b0;
    s_axi_load_awid = '0;
    s_axi_load_awaddr = '0;
    s_axi_load_awlen = '0;
    s_axi_load_awsize = '0;
    s_axi_load_awburst = '0;
    s_axi_load_awvalid = 1'b0;
    s_axi_load_wdata = '0;
    s_axi_load_wstrb = '0;
    s_axi_load_wlast = 1'b0;
    s_axi_load_wvalid = 1'b0;
    s_axi_load_bready = 1'b1;
    s_axi_load_arid = '0;
    s_axi_load_araddr = '0;
    s_axi_load_arlen = '0;
    s_axi_load_arsize = '0;
    s_axi_load_arburst = '0;
    s_axi_load_arvalid = 1'b0;
    s_axi_load_rready = 1'b1;
    m_axis_out_tready = 1'b1;
  end

  task automatic read_register(input logic [AXIL_ADDR_W-1:0] address, input logic [AXIL_DATA_W-1:0] expected);
    int waited;
    @(negedge i_clk);
    s_axil_araddr = address;
    s_axil_arvalid = 1'b1;
    waited = 0;
    do begin
      @(posedge i_clk);
      waited++;
    end while (s_axil_arready !== 1'b1 && waited < READ_TIMEOUT);
    @(negedge i_clk);
    s_axil_arvalid = 1'b0;
    while (s_axil_rvalid !== 1'b1 && waited < READ_TIMEOUT) begin
      @(negedge i_clk);
      waited++;
    end
    if (waited >= READ_TIMEOUT) begin
      fail($sformatf("register 0x%04h: no read response", address));
    end else if ($isunknown({s_axil_rresp, s_axil_rdata})) begin
      fail($sformatf("register 0x%04h: read data unknown (%b %h)", address, s_axil_rresp, s_axil_rdata));
    end else if (s_axil_rresp != 2'b00 || s_axil_rdata != expected) begin
      fail($sformatf("register 0x%04h: read %0d 0x%08h, expected 0 0x%08h", address, s_axil_rresp,
                     s_axil_rdata, expected));
    end
    @(posedge i_clk);
  endtask

  // outputs as the peers see them, a quarter period before each rising edge
  task automatic check(input bit in_reset);
    checked++;
    if ($isunknown(control)) begin
      fail(in_reset ? "in reset, a control output is unknown" : "after reset, a control output is unknown");
    end else if (in_reset && control != '0) begin
      fail("in reset, a control output is high");
    end
  endtask

  initial begin
    // rising edges with i_rst_n low (+reset_cycles=N)
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    if (reset_cycles < 1) begin
      $fatal(1, "reset_cycles must be at least 1");
    end

    // in reset: known and low before the first edge
    #(HALF_PERIOD / 2);
    check(1'b1);
    repeat (reset_cycles - 1) begin
      @(negedge i_clk);
      #(HALF_PERIOD / 2);
      check(1'b1);
    end

    // after reset: known from the first cycle while the peers stay idle
    @(negedge i_clk);
    i_rst_n = 1'b1;
    repeat (IDLE_CYCLES) begin
      #(HALF_PERIOD / 2);
      check(1'b0);
      @(negedge i_clk);
    end

    read_register(REG_ID, ID_RESET);
    read_register(REG_STATUS, STATUS_RESET);

    if (errors == 0) begin
      $display("PASS gate reset: control outputs known over %0d cycles after a reset of %0d, register reads known",
               checked, reset_cycles);
    end else begin
      $display("FAIL gate reset: %0d errors after a reset of %0d", errors, reset_cycles);
    end
    $finish;
  end

endmodule
