module msm_rde_pair_formal
  import msm_pkg::*;
#(
    parameter int IDS = 4,
    parameter bit LIVE = 1'b0,
    parameter int BURST_LIMIT = MAX_ROW_LINES,
    parameter int STALL = 1,
    parameter int GAP = 1,
    parameter int RESPONSE = IDS,
    parameter int AGE_BOUND = 64,
    parameter int QUIET_BOUND = 64,
    parameter int OWN_BOUND = BURST_LIMIT + 8
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic                                  i_wr_valid,
    input wbeat_t                                i_wr,
    input logic   [TBL_PORTS-1:0]                m_axi_awready,
    input logic   [TBL_PORTS-1:0]                m_axi_wready,
    input logic   [TBL_PORTS-1:0][TBL_WID_W-1:0] m_axi_bid,
    input logic   [TBL_PORTS-1:0][          1:0] m_axi_bresp,
    input logic   [TBL_PORTS-1:0]                m_axi_bvalid
);

  localparam int ID_W = $clog2(IDS);
  localparam int GAP_W = $clog2(GAP + 2);
  localparam int W_LAST_BIT = 1 + AXI_STRB_W + LINE_W - 1;

  // both write sides at the proof's pool size
  defparam u_dut.u_wr0.IDS = IDS;
  defparam u_dut.u_wr1.IDS = IDS;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                    rd_ready;
  logic   [  TBL_ID_W-1:0] arid       [TBL_PORTS];
  logic   [    ADDR_W-1:0] araddr     [TBL_PORTS];
  logic   [           7:0] arlen      [TBL_PORTS];
  logic   [           2:0] arsize     [TBL_PORTS];
  logic   [           1:0] arburst    [TBL_PORTS];
  logic   [ TBL_PORTS-1:0] arvalid;
  logic   [ TBL_PORTS-1:0] rready;
  logic   [ TBL_PORTS-1:0] beat_valid;
  lbeat_t                  beat       [TBL_PORTS];
  logic   [ TBL_PORTS-1:0] id_ret;
  logic   [ TBL_PORTS-1:0] wr_done;
  logic   [ TBL_PORTS-1:0] wr_err;
  logic   [ WR_INFO_W-1:0] wr_info    [TBL_PORTS];
  logic   [           9:0] latency;
  logic                    idle;
  logic   [    ADDR_W-1:0] awaddr     [TBL_PORTS];
  logic   [           2:0] awsize     [TBL_PORTS];
  logic   [           1:0] awburst    [TBL_PORTS];
  logic   [AXI_DATA_W-1:0] wdata      [TBL_PORTS];
  logic   [AXI_STRB_W-1:0] wstrb      [TBL_PORTS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    wr_ready;
  logic   [ TBL_WID_W-1:0] awid       [TBL_PORTS];
  logic   [           7:0] awlen      [TBL_PORTS];
  logic   [ TBL_PORTS-1:0] awvalid;
  logic   [ TBL_PORTS-1:0] wlast;
  logic   [ TBL_PORTS-1:0] wvalid;
  logic   [ TBL_PORTS-1:0] bready;

  // The read side shares nothing with the write side but the idle flag, so it
  // is held idle.
  msm_rde u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_valid    (1'b0),
      .o_rd_ready    (rd_ready),
      .i_rd          ('0),
      .i_wr_valid    (i_wr_valid),
      .o_wr_ready    (wr_ready),
      .i_wr          (i_wr),
      .m_axi0_arid   (arid[0]),
      .m_axi0_araddr (araddr[0]),
      .m_axi0_arlen  (arlen[0]),
      .m_axi0_arsize (arsize[0]),
      .m_axi0_arburst(arburst[0]),
      .m_axi0_arvalid(arvalid[0]),
      .m_axi0_arready(1'b0),
      .m_axi0_rid    ('0),
      .m_axi0_rdata  ('0),
      .m_axi0_rresp  ('0),
      .m_axi0_rlast  (1'b0),
      .m_axi0_rvalid (1'b0),
      .m_axi0_rready (rready[0]),
      .m_axi0_awid   (awid[0]),
      .m_axi0_awaddr (awaddr[0]),
      .m_axi0_awlen  (awlen[0]),
      .m_axi0_awsize (awsize[0]),
      .m_axi0_awburst(awburst[0]),
      .m_axi0_awvalid(awvalid[0]),
      .m_axi0_awready(m_axi_awready[0]),
      .m_axi0_wdata  (wdata[0]),
      .m_axi0_wstrb  (wstrb[0]),
      .m_axi0_wlast  (wlast[0]),
      .m_axi0_wvalid (wvalid[0]),
      .m_axi0_wready (m_axi_wready[0]),
      .m_axi0_bid    (m_axi_bid[0]),
      .m_axi0_bresp  (m_axi_bresp[0]),
      .m_axi0_bvalid (m_axi_bvalid[0]),
      .m_axi0_bready (bready[0]),
      .m_axi1_arid   (arid[1]),
      .m_axi1_araddr (araddr[1]),
      .m_axi1_arlen  (arlen[1]),
      .m_axi1_arsize (arsize[1]),
      .m_axi1_arburst(arburst[1]),
      .m_axi1_arvalid(arvalid[1]),
      .m_axi1_arready(1'b0),
      .m_axi1_rid    ('0),
      .m_axi1_rdata  ('0),
      .m_axi1_rresp  ('0),
      .m_axi1_rlast  (1'b0),
      .m_axi1_rvalid (1'b0),
      .m_axi1_rready (rready[1]),
      .m_axi1_awid   (awid[1]),
      .m_axi1_awaddr (awaddr[1]),
      .m_axi1_awlen  (awlen[1]),
      .m_axi1_awsize (awsize[1]),
      .m_axi1_awburst(awburst[1]),
      .m_axi1_awvalid(awvalid[1]),
      .m_axi1_awready(m_axi_awready[1]),
      .m_axi1_wdata  (wdata[1]),
      .m_axi1_wstrb  (wstrb[1]),
      .m_axi1_wlast  (wlast[1]),
      .m_axi1_wvalid (wvalid[1]),
      .m_axi1_wready (m_axi_wready[1]),
      .m_axi1_bid    (m_axi_bid[1]),
      .m_axi1_bresp  (m_axi_bresp[1]),
      .m_axi1_bvalid (m_axi_bvalid[1]),
      .m_axi1_bready (bready[1]),
      .o_beat_valid  (beat_valid),
      .i_beat_ready  ('1),
      .o_beat        (beat),
      .o_id_ret      (id_ret),
      .o_wr_done     (wr_done),
      .o_wr_err      (wr_err),
      .o_wr_info     (wr_info),
      .o_latency     (latency),
      .o_idle        (idle)
  );

  // reset in the first cycle only
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  e_reset :
  assume property (@(posedge i_clk) i_rst_n == !first_r);

  // Optimizer: bursts of 1 to 16 beats inside a page, flagged first and last,
  // a beat held until taken. Only a first beat names the port.
  logic                     accept;
  logic   [ROW_LINES_W-1:0] in_left_r;
  logic                     wr_held_r;
  wbeat_t                   wr_held_data_r;
  logic   [      GAP_W-1:0] gap_r;

  assign accept = i_wr_valid && wr_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_left_r <= '0;
      gap_r     <= '0;
    end else begin
      if (accept) begin
        in_left_r <= in_left_r == '0 ? i_wr.beats - 1'b1 : in_left_r - 1'b1;
      end
      gap_r <= in_left_r != '0 && !i_wr_valid ? gap_r + 1'b1 : '0;
    end
    wr_held_r      <= i_rst_n && i_wr_valid && !wr_ready;
    wr_held_data_r <= i_wr;
  end

  function automatic logic framed(wbeat_t beat, logic [ROW_LINES_W-1:0] left);
    return beat.first == (left == '0)
        && beat.last == (left == '0 ? beat.beats == ROW_LINES_W'(1) : left == ROW_LINES_W'(1))
        && (left != '0 || (beat.beats != '0 && beat.beats <= ROW_LINES_W'(MAX_ROW_LINES)
                           && 7'(beat.line[5:0]) + 7'(beat.beats) <= 7'(PAGE_LINES)));
  endfunction

  function automatic logic [ROW_LINES_W-1:0] after(wbeat_t beat, logic [ROW_LINES_W-1:0] left);
    return left == '0 ? beat.beats - 1'b1 : left - 1'b1;
  endfunction

  // data, strobes and info are free in the bounded-return tasks, as in the checker
  function automatic wbeat_t held_part(wbeat_t beat);
    held_part = beat;
    if (LIVE) begin
      held_part.info = '0;
      held_part.strb = '0;
      held_part.data = '0;
    end
  endfunction

  e_wr_framing :
  assume property (@(posedge i_clk) !i_wr_valid || framed(i_wr, in_left_r));
  e_wr_stable :
  assume property (@(posedge i_clk) !wr_held_r || (i_wr_valid && held_part(
      i_wr
  ) == held_part(
      wr_held_data_r
  )));

  // Beats out of the engine's input skid, and the burst under way there. A
  // burst's port is the one its first beat names.
  logic                   skid_take;
  logic [ROW_LINES_W-1:0] out_left_r;
  logic                   out_port_r;

  assign skid_take = u_dut.wr_valid && u_dut.wr_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_left_r <= '0;
      out_port_r <= 1'b0;
    end else if (skid_take) begin
      out_left_r <= after(u_dut.wr, out_left_r);
      if (u_dut.wr.first) begin
        out_port_r <= u_dut.wr.port;
      end
    end
  end

  // every beat goes to the port of its burst, and to that port only
  logic ok_steer;

  assign ok_steer = !u_dut.wr_valid
      || (u_dut.wr_port_valid == (u_dut.wr.first ? 2'b01 << u_dut.wr.port : 2'b01 << out_port_r));

  f_steer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_steer);

  // the skid holds the next beats of the input stream, and only the port of the
  // burst under way is inside a burst
  logic                     ok_h_stream;
  logic                     ok_h_ports;
  logic                     ok_h_held;
  logic   [ROW_LINES_W-1:0] skid_left1;
  logic   [ROW_LINES_W-1:0] skid_left2;
  wbeat_t                   skid_out;
  wbeat_t                   skid_spare;

  assign skid_out = wbeat_t'(u_dut.u_wr_skid.out_data_r);
  assign skid_spare = wbeat_t'(u_dut.u_wr_skid.spare_data_r);
  assign skid_left1 = u_dut.u_wr_skid.out_valid_r ? after(skid_out, out_left_r) : out_left_r;
  assign skid_left2 = u_dut.u_wr_skid.spare_valid_r ? after(skid_spare, skid_left1) : skid_left1;

  assign ok_h_stream = (!u_dut.u_wr_skid.spare_valid_r || u_dut.u_wr_skid.out_valid_r)
      && (!u_dut.u_wr_skid.out_valid_r || framed(
      skid_out, out_left_r
  )) && (!u_dut.u_wr_skid.spare_valid_r || framed(
      skid_spare, skid_left1
  )) && in_left_r == skid_left2;

  assign ok_h_ports = u_dut.wr_port_r == out_port_r
      && u_dut.u_wr0.left_r == (out_port_r ? '0 : out_left_r)
      && u_dut.u_wr1.left_r == (out_port_r ? out_left_r : '0)
      && u_dut.u_wr0.u_ids.init_done_r == u_dut.u_wr1.u_ids.init_done_r
      && u_dut.u_wr0.u_ids.init_id_r == u_dut.u_wr1.u_ids.init_id_r
      && (u_dut.u_wr0.u_ids.init_done_r || out_left_r == '0);

  assign ok_h_held = (!u_check0.wr_held_r || (u_dut.u_wr_skid.out_valid_r && held_part(
      skid_out
  ) == held_part(
      u_check0.wr_held_data_r
  ) && !(skid_out.first ? skid_out.port : out_port_r))) &&
      (!u_check1.wr_held_r || (u_dut.u_wr_skid.out_valid_r && held_part(
      skid_out
  ) == held_part(
      u_check1.wr_held_data_r
  ) && (skid_out.first ? skid_out.port : out_port_r)));

  always_comb begin
    if (i_rst_n) begin
      h_stream : assert (ok_h_stream);
      h_ports : assert (ok_h_ports);
      h_held : assert (ok_h_held);
    end
  end

  // optimizer bounds of the bounded-return task
  if (LIVE) begin : g_gap
    e_gap :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !(in_left_r != '0 && gap_r >= GAP_W'(GAP)) || i_wr_valid);
    e_burst_limit :
    assume property (@(posedge i_clk)
      !(i_wr_valid && in_left_r == '0) || i_wr.beats <= ROW_LINES_W'(BURST_LIMIT));

    // no state of the bounded task holds a longer burst
    logic ok_h_limit;

    always_comb begin
      ok_h_limit = 32'(in_left_r) < BURST_LIMIT && 32'(out_left_r) < BURST_LIMIT
          && (!u_dut.u_wr_skid.out_valid_r || !skid_out.first
              || 32'(skid_out.beats) <= BURST_LIMIT)
          && (!u_dut.u_wr_skid.spare_valid_r || !skid_spare.first
              || 32'(skid_spare.beats) <= BURST_LIMIT);
      for (int id = 0; id < IDS; id++) begin
        if ((u_check0.issued_r[id] && 32'(u_check0.len_r[id]) >= BURST_LIMIT)
            || (u_check1.issued_r[id] && 32'(u_check1.len_r[id]) >= BURST_LIMIT)) begin
          ok_h_limit = 1'b0;
        end
      end
      if (i_rst_n) begin
        h_limit : assert (ok_h_limit);
      end
    end
  end

  // each port's write side, its input now proved rather than assumed
  typedef struct packed {
    logic [ID_W-1:0]        id;
    logic [LINE_ADDR_W-1:0] line;
    logic [7:0]             len;
  } aw_word_t;

  aw_word_t aw_out  [TBL_PORTS];
  aw_word_t aw_spare[TBL_PORTS];

  assign aw_out[0]   = aw_word_t'(u_dut.u_wr0.u_aw_skid.out_data_r);
  assign aw_spare[0] = aw_word_t'(u_dut.u_wr0.u_aw_skid.spare_data_r);
  assign aw_out[1]   = aw_word_t'(u_dut.u_wr1.u_aw_skid.out_data_r);
  assign aw_spare[1] = aw_word_t'(u_dut.u_wr1.u_aw_skid.spare_data_r);

  msm_rde_wr_check #(
      .IDS          (IDS),
      .INPUT_ASSUMED(1'b0),
      .LIVE         (LIVE),
      .STALL        (STALL),
      .RESPONSE     (RESPONSE),
      .AGE_BOUND    (AGE_BOUND),
      .QUIET_BOUND  (QUIET_BOUND),
      .OWN_BOUND    (OWN_BOUND)
  ) u_check0 (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wr_valid       (u_dut.wr_port_valid[0]),
      .i_wr_ready       (u_dut.wr_port_ready[0]),
      .i_wr             (u_dut.wr),
      .i_awid           (awid[0]),
      .i_awlen          (awlen[0]),
      .i_awvalid        (awvalid[0]),
      .i_awready        (m_axi_awready[0]),
      .i_wlast          (wlast[0]),
      .i_wvalid         (wvalid[0]),
      .i_wready         (m_axi_wready[0]),
      .i_bid            (m_axi_bid[0]),
      .i_bresp          (m_axi_bresp[0]),
      .i_bvalid         (m_axi_bvalid[0]),
      .i_bready         (bready[0]),
      .i_idle           (u_dut.wr_idle[0]),
      .i_alloc          (u_dut.u_wr0.alloc),
      .i_alloc_id       (u_dut.u_wr0.free_id),
      .i_free_push      (u_dut.u_wr0.u_ids.free_push),
      .i_free_push_ready(u_dut.u_wr0.u_ids.free_push_ready),
      .i_free_push_id   (u_dut.u_wr0.u_ids.free_push_id),
      .i_free_count     (u_dut.u_wr0.u_ids.free_count),
      .i_free_rd_ptr    (u_dut.u_wr0.u_ids.u_free.g_flops.rd_ptr_r),
      .i_free_wr_ptr    (u_dut.u_wr0.u_ids.u_free.g_flops.wr_ptr_r),
      .i_free_mem       (u_dut.u_wr0.u_ids.u_free.g_flops.mem_r),
      .i_init_done      (u_dut.u_wr0.u_ids.init_done_r),
      .i_init_id        (u_dut.u_wr0.u_ids.init_id_r),
      .i_left           (u_dut.u_wr0.left_r),
      .i_bready_r       (u_dut.u_wr0.bready_r),
      .i_aw_out_valid   (u_dut.u_wr0.u_aw_skid.out_valid_r),
      .i_aw_out_id      (aw_out[0].id),
      .i_aw_out_len     (aw_out[0].len),
      .i_aw_spare_valid (u_dut.u_wr0.u_aw_skid.spare_valid_r),
      .i_aw_spare_id    (aw_spare[0].id),
      .i_aw_spare_len   (aw_spare[0].len),
      .i_w_out_valid    (u_dut.u_wr0.u_w_skid.out_valid_r),
      .i_w_out_last     (u_dut.u_wr0.u_w_skid.out_data_r[W_LAST_BIT]),
      .i_w_spare_valid  (u_dut.u_wr0.u_w_skid.spare_valid_r),
      .i_w_spare_last   (u_dut.u_wr0.u_w_skid.spare_data_r[W_LAST_BIT])
  );

  msm_rde_wr_check #(
      .IDS          (IDS),
      .INPUT_ASSUMED(1'b0),
      .LIVE         (LIVE),
      .STALL        (STALL),
      .RESPONSE     (RESPONSE),
      .AGE_BOUND    (AGE_BOUND),
      .QUIET_BOUND  (QUIET_BOUND),
      .OWN_BOUND    (OWN_BOUND)
  ) u_check1 (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wr_valid       (u_dut.wr_port_valid[1]),
      .i_wr_ready       (u_dut.wr_port_ready[1]),
      .i_wr             (u_dut.wr),
      .i_awid           (awid[1]),
      .i_awlen          (awlen[1]),
      .i_awvalid        (awvalid[1]),
      .i_awready        (m_axi_awready[1]),
      .i_wlast          (wlast[1]),
      .i_wvalid         (wvalid[1]),
      .i_wready         (m_axi_wready[1]),
      .i_bid            (m_axi_bid[1]),
      .i_bresp          (m_axi_bresp[1]),
      .i_bvalid         (m_axi_bvalid[1]),
      .i_bready         (bready[1]),
      .i_idle           (u_dut.wr_idle[1]),
      .i_alloc          (u_dut.u_wr1.alloc),
      .i_alloc_id       (u_dut.u_wr1.free_id),
      .i_free_push      (u_dut.u_wr1.u_ids.free_push),
      .i_free_push_ready(u_dut.u_wr1.u_ids.free_push_ready),
      .i_free_push_id   (u_dut.u_wr1.u_ids.free_push_id),
      .i_free_count     (u_dut.u_wr1.u_ids.free_count),
      .i_free_rd_ptr    (u_dut.u_wr1.u_ids.u_free.g_flops.rd_ptr_r),
      .i_free_wr_ptr    (u_dut.u_wr1.u_ids.u_free.g_flops.wr_ptr_r),
      .i_free_mem       (u_dut.u_wr1.u_ids.u_free.g_flops.mem_r),
      .i_init_done      (u_dut.u_wr1.u_ids.init_done_r),
      .i_init_id        (u_dut.u_wr1.u_ids.init_id_r),
      .i_left           (u_dut.u_wr1.left_r),
      .i_bready_r       (u_dut.u_wr1.bready_r),
      .i_aw_out_valid   (u_dut.u_wr1.u_aw_skid.out_valid_r),
      .i_aw_out_id      (aw_out[1].id),
      .i_aw_out_len     (aw_out[1].len),
      .i_aw_spare_valid (u_dut.u_wr1.u_aw_skid.spare_valid_r),
      .i_aw_spare_id    (aw_spare[1].id),
      .i_aw_spare_len   (aw_spare[1].len),
      .i_w_out_valid    (u_dut.u_wr1.u_w_skid.out_valid_r),
      .i_w_out_last     (u_dut.u_wr1.u_w_skid.out_data_r[W_LAST_BIT]),
      .i_w_spare_valid  (u_dut.u_wr1.u_w_skid.spare_valid_r),
      .i_w_spare_last   (u_dut.u_wr1.u_w_skid.spare_data_r[W_LAST_BIT])
  );

  // reachability across the two ports
  c_both_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    u_check0.issued_r == '1 && u_check1.issued_r == '1);
  c_same_id :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    u_dut.u_wr0.alloc && u_dut.u_wr0.free_id == ID_W'(1) && u_check1.issued_r[1]);
  c_switch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.u_wr1.alloc && $past(
      u_dut.u_wr0.accept && u_dut.u_wr0.beat_last && !u_dut.u_wr0.first
  ));

endmodule
