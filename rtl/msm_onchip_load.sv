module msm_onchip_load
  import msm_pkg::*;
#(
    parameter int NUM_BANKS = 16,
    localparam int WORDS = LINE_W / 64,
    localparam int CODE_LINE_W = WORDS * 72,
    localparam int BANK_W = $clog2(NUM_BANKS),
    localparam int TIER_LINE_W = BANK_W + $clog2(BANK_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_live,

    // load port
    input  logic [  LOAD_ID_W-1:0] s_axi_awid,
    // the strobes place the bytes, so the offset within a line is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [LOAD_ADDR_W-1:0] s_axi_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [            7:0] s_axi_awlen,
    input  logic [            2:0] s_axi_awsize,
    input  logic [            1:0] s_axi_awburst,
    input  logic                   s_axi_awvalid,
    output logic                   s_axi_awready,
    input  logic [ AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [ AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                   s_axi_wlast,
    input  logic                   s_axi_wvalid,
    output logic                   s_axi_wready,
    output logic [  LOAD_ID_W-1:0] s_axi_bid,
    output logic [            1:0] s_axi_bresp,
    output logic                   s_axi_bvalid,
    input  logic                   s_axi_bready,
    input  logic [  LOAD_ID_W-1:0] s_axi_arid,
    // reads return whole lines, so the offset within a line is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [LOAD_ADDR_W-1:0] s_axi_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [            7:0] s_axi_arlen,
    input  logic [            2:0] s_axi_arsize,
    input  logic [            1:0] s_axi_arburst,
    input  logic                   s_axi_arvalid,
    output logic                   s_axi_arready,
    output logic [  LOAD_ID_W-1:0] s_axi_rid,
    output logic [ AXI_DATA_W-1:0] s_axi_rdata,
    output logic [            1:0] s_axi_rresp,
    output logic                   s_axi_rlast,
    output logic                   s_axi_rvalid,
    input  logic                   s_axi_rready,

    // write beats into the maintenance slot
    output logic                   o_wop_valid,
    output logic                   o_wop_rmw,
    output logic [TIER_LINE_W-1:0] o_wop_line,
    output logic [CODE_LINE_W-1:0] o_wop_code,
    input  logic                   i_wop_grant,

    // read beats into the maintenance slot
    output logic                   o_rop_valid,
    output logic                   o_rop_err,
    output logic [TIER_LINE_W-1:0] o_rop_line,
    output logic [  LOAD_ID_W-1:0] o_rop_id,
    output logic                   o_rop_last,
    output logic [            1:0] o_rop_resp,
    input  logic                   i_rop_grant,

    // merged line of a read-modify-write, granted in the cycle it is offered
    output logic                   o_rmw_valid,
    output logic [TIER_LINE_W-1:0] o_rmw_line,
    output logic [CODE_LINE_W-1:0] o_rmw_code,

    // decoded maintenance-slot reads, in grant order
    input  logic                   i_res_read,
    input  logic                   i_res_rmw,
    input  logic                   i_res_err,
    input  logic [TIER_LINE_W-1:0] i_res_line,
    input  logic [  LOAD_ID_W-1:0] i_res_id,
    input  logic                   i_res_last,
    input  logic [            1:0] i_res_resp,
    input  logic [CODE_LINE_W-1:0] i_res_code,
    input  logic [     LINE_W-1:0] i_res_data,
    input  logic [      WORDS-1:0] i_res_uncorr,
    output logic                   o_idle
);

  localparam int LOAD_LINE_W = LOAD_ADDR_W - 6 + 1;
  localparam int BEATS_W = 9;
  // seven entries cover the read latency and keep both queues in flops
  localparam int R_DEPTH = 7;
  localparam int RMW_DEPTH = 7;
  localparam int R_CNT_W = $clog2(R_DEPTH + 3) + 1;
  localparam int RMW_CNT_W = $clog2(RMW_DEPTH + 3) + 1;
  localparam logic [LOAD_LINE_W-1:0] TIER_LINES = LOAD_LINE_W'(NUM_BANKS * BANK_WORDS);

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } wbeat_t;

  typedef struct packed {
    logic [LOAD_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } rbeat_load_t;

  // write burst
  logic                          wr_active_r;
  logic        [  LOAD_ID_W-1:0] wr_id_r;
  logic                          wr_bad_r;
  logic        [            1:0] wr_resp_r;
  logic        [    BEATS_W-1:0] w_in_left_r;
  logic        [    BEATS_W-1:0] w_proc_left_r;
  logic        [LOAD_LINE_W-1:0] w_line_r;
  logic                          aw_take;
  logic                          w_take;
  logic                          bvalid_r;

  // write beat staging
  logic                          skid_valid;
  logic                          skid_ready;
  wbeat_t                        skid_beat;
  logic                          skid_last;
  logic                          beat_take;
  logic                          beat_beyond;
  logic                          beat_drop;
  logic                          beat_full;
  logic        [CODE_LINE_W-1:0] beat_code;
  logic                          wop_valid_r;
  logic                          wop_rmw_r;
  logic        [TIER_LINE_W-1:0] wop_line_r;
  logic        [CODE_LINE_W-1:0] wop_code_r;

  // read-modify-write
  logic                          rmw_push;
  logic                          rmw_push_ready;
  logic                          rmw_pop;
  logic                          rmw_pop_valid;
  wbeat_t                        rmw_head;
  logic        [  RMW_CNT_W-1:0] rmw_count;
  logic        [CODE_LINE_W-1:0] merged_code;
  logic                          rmw_valid_r;
  logic        [TIER_LINE_W-1:0] rmw_line_r;
  logic        [CODE_LINE_W-1:0] rmw_code_r;
  logic                          rmw_lost;

  // read burst
  logic                          rd_active_r;
  logic        [  LOAD_ID_W-1:0] rd_id_r;
  logic                          rd_bad_r;
  logic        [    BEATS_W-1:0] rd_left_r;
  logic        [LOAD_LINE_W-1:0] rd_line_r;
  logic                          ar_take;
  logic                          rd_beyond;
  logic        [    R_CNT_W-1:0] r_inflight_r;
  logic        [    R_CNT_W-1:0] r_count;
  logic                          r_push;
  logic                          r_push_ready;
  rbeat_load_t                   r_push_beat;
  rbeat_load_t                   r_head;
  logic                          r_pop_valid;

  // write address
  assign s_axi_awready = i_live && !wr_active_r;
  assign aw_take       = s_axi_awvalid && s_axi_awready;

  // write data
  assign s_axi_wready  = i_live && wr_active_r && w_in_left_r != '0 && skid_ready;
  assign w_take        = s_axi_wvalid && s_axi_wready;

  msm_skid #(
      .WIDTH($bits(wbeat_t) + 1)
  ) u_wskid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s_axi_wvalid && i_live && wr_active_r && w_in_left_r != '0),
      .o_ready(skid_ready),
      .i_data ({s_axi_wdata, s_axi_wstrb, s_axi_wlast}),
      .o_valid(skid_valid),
      .i_ready(beat_take),
      .o_data ({skid_beat, skid_last})
  );

  // write beat classification
  assign beat_beyond = w_line_r >= TIER_LINES;
  assign beat_drop   = wr_bad_r || beat_beyond || skid_beat.strb == '0;
  assign beat_full   = &skid_beat.strb;
  assign beat_take   = skid_valid && (!wop_valid_r || i_wop_grant) && rmw_push_ready;
  assign rmw_push    = beat_take && !beat_drop && !beat_full;

  msm_onchip_enc u_wenc (
      .i_data(skid_beat.data),
      .o_code(beat_code)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wop_valid_r <= 1'b0;
    end else if (beat_take) begin
      wop_valid_r <= !beat_drop;
    end else if (i_wop_grant) begin
      wop_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_take) begin
      wop_rmw_r  <= !beat_full;
      wop_line_r <= w_line_r[TIER_LINE_W-1:0];
      wop_code_r <= beat_code;
    end
  end

  assign o_wop_valid = wop_valid_r;
  assign o_wop_rmw   = wop_rmw_r;
  assign o_wop_line  = wop_line_r;
  assign o_wop_code  = wop_code_r;

  // pending read-modify-write beats, in grant order
  msm_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(RMW_DEPTH)
  ) u_rmw_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(rmw_push),
      .o_push_ready(rmw_push_ready),
      .i_push_data (skid_beat),
      .o_pop_valid (rmw_pop_valid),
      .i_pop_ready (rmw_pop),
      .o_pop_data  (rmw_head),
      .o_count     (rmw_count)
  );

  // merge
  assign rmw_pop = i_res_read && i_res_rmw;

  msm_onchip_merge u_merge (
      .i_strb      (rmw_head.strb),
      .i_data      (rmw_head.data),
      .i_old_code  (i_res_code),
      .i_old_data  (i_res_data),
      .i_old_uncorr(i_res_uncorr),
      .o_code      (merged_code),
      .o_lost      (rmw_lost)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rmw_valid_r <= 1'b0;
    end else begin
      rmw_valid_r <= rmw_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rmw_pop) begin
      rmw_line_r <= i_res_line;
      rmw_code_r <= merged_code;
    end
  end

  assign o_rmw_valid = rmw_valid_r;
  assign o_rmw_line  = rmw_line_r;
  assign o_rmw_code  = rmw_code_r;

  // write burst state and response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_active_r   <= 1'b0;
      w_in_left_r   <= '0;
      w_proc_left_r <= '0;
      wr_resp_r     <= AXI_RESP_OKAY;
      bvalid_r      <= 1'b0;
    end else begin
      if (aw_take) begin
        wr_active_r <= 1'b1;
        w_in_left_r <= BEATS_W'(s_axi_awlen) + 1'b1;
        w_proc_left_r <= BEATS_W'(s_axi_awlen) + 1'b1;
        wr_resp_r     <= s_axi_awsize != AXI_SIZE_64B || s_axi_awburst != AXI_BURST_INCR
            ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else begin
        if (w_take) begin
          w_in_left_r <= w_in_left_r - 1'b1;
        end
        if (beat_take) begin
          w_proc_left_r <= w_proc_left_r - 1'b1;
        end

        // DECERR outranks SLVERR, also when both are raised in one cycle
        if (beat_take && beat_beyond && !wr_bad_r) begin
          wr_resp_r <= AXI_RESP_DECERR;
        end else if (rmw_pop && rmw_lost && wr_resp_r == AXI_RESP_OKAY) begin
          wr_resp_r <= AXI_RESP_SLVERR;
        end
      end
      if (s_axi_bvalid && s_axi_bready) begin
        bvalid_r    <= 1'b0;
        wr_active_r <= 1'b0;
      end else if (wr_active_r && !bvalid_r && w_proc_left_r == '0 && !wop_valid_r
          && rmw_count == '0 && !rmw_valid_r) begin
        bvalid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      wr_id_r  <= s_axi_awid;
      wr_bad_r <= s_axi_awsize != AXI_SIZE_64B || s_axi_awburst != AXI_BURST_INCR;
      w_line_r <= LOAD_LINE_W'(s_axi_awaddr[LOAD_ADDR_W-1:6]);
    end else if (beat_take) begin
      w_line_r <= w_line_r + 1'b1;
    end
  end

  // bvalid and rvalid are gated so that no response is offered in the first cycle of reset
  assign s_axi_bvalid  = bvalid_r && i_rst_n;
  assign s_axi_bid     = wr_id_r;
  assign s_axi_bresp   = wr_resp_r;

  // read address
  assign s_axi_arready = i_live && !rd_active_r;
  assign ar_take       = s_axi_arvalid && s_axi_arready;
  assign rd_beyond     = rd_line_r >= TIER_LINES;

  // a read beat goes out only when the response queue has room reserved for it
  assign o_rop_valid   = rd_active_r && r_inflight_r + r_count < R_CNT_W'(R_DEPTH);
  assign o_rop_err     = rd_bad_r || rd_beyond;
  assign o_rop_line    = rd_line_r[TIER_LINE_W-1:0];
  assign o_rop_id      = rd_id_r;
  assign o_rop_last    = rd_left_r == BEATS_W'(1);
  assign o_rop_resp    = rd_bad_r ? AXI_RESP_SLVERR : rd_beyond ? AXI_RESP_DECERR : AXI_RESP_OKAY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_active_r  <= 1'b0;
      rd_left_r    <= '0;
      r_inflight_r <= '0;
    end else begin
      if (ar_take) begin
        rd_active_r <= 1'b1;
        rd_left_r   <= BEATS_W'(s_axi_arlen) + 1'b1;
      end else if (i_rop_grant) begin
        rd_left_r <= rd_left_r - 1'b1;
        if (rd_left_r == BEATS_W'(1)) begin
          rd_active_r <= 1'b0;
        end
      end
      r_inflight_r <= r_inflight_r + R_CNT_W'(i_rop_grant) - R_CNT_W'(r_push);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_take) begin
      rd_id_r   <= s_axi_arid;
      rd_bad_r  <= s_axi_arsize != AXI_SIZE_64B || s_axi_arburst != AXI_BURST_INCR;
      rd_line_r <= LOAD_LINE_W'(s_axi_araddr[LOAD_ADDR_W-1:6]);
    end else if (i_rop_grant) begin
      rd_line_r <= rd_line_r + 1'b1;
    end
  end

  // read response queue
  assign r_push = i_res_read && !i_res_rmw;

  always_comb begin
    r_push_beat.id   = i_res_id;
    r_push_beat.last = i_res_last;
    if (i_res_err) begin
      r_push_beat.data = '0;
      r_push_beat.resp = i_res_resp;
    end else begin
      r_push_beat.data = i_res_data;
      r_push_beat.resp = |i_res_uncorr ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
  end

  msm_fifo #(
      .WIDTH($bits(rbeat_load_t)),
      .DEPTH(R_DEPTH)
  ) u_r_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(r_push),
      .o_push_ready(r_push_ready),
      .i_push_data (r_push_beat),
      .o_pop_valid (r_pop_valid),
      .i_pop_ready (s_axi_rready),
      .o_pop_data  (r_head),
      .o_count     (r_count)
  );

  assign s_axi_rvalid = r_pop_valid && i_rst_n;
  assign s_axi_rid = r_head.id;
  assign s_axi_rdata = r_head.data;
  assign s_axi_rresp = r_head.resp;
  assign s_axi_rlast = r_head.last;

  assign o_idle = !wr_active_r && !rd_active_r && r_inflight_r == '0 && r_count == '0;

`ifndef SYNTHESIS
  a_decerr_outranks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !aw_take && beat_take && beat_beyond && !wr_bad_r |=> s_axi_bresp == AXI_RESP_DECERR);
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid);
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      s_axi_wdata
  ) && $stable(
      s_axi_wstrb
  ));
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      s_axi_araddr
  ));
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ) && $stable(
      s_axi_bid
  ));
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ));
  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_take |-> skid_last == (w_proc_left_r == BEATS_W'(1)));
  a_r_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_push |-> r_push_ready);
  a_rmw_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rmw_pop |-> rmw_pop_valid);
  a_wop_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wop_grant |-> wop_valid_r);
  a_rop_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rop_grant |-> o_rop_valid);
`endif

endmodule
