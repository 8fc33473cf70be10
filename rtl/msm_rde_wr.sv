module msm_rde_wr
  import msm_pkg::*;
#(
    parameter int IDS = TBL_WIDS
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_wr_valid,
    output logic                    o_wr_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the port field is decoded by the parent
    input  wbeat_t                  i_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   [ TBL_WID_W-1:0] m_axi_awid,
    output logic   [    ADDR_W-1:0] m_axi_awaddr,
    output logic   [           7:0] m_axi_awlen,
    output logic   [           2:0] m_axi_awsize,
    output logic   [           1:0] m_axi_awburst,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic   [AXI_DATA_W-1:0] m_axi_wdata,
    output logic   [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    /* verilator lint_off UNUSEDSIGNAL */
    // a reduced pool uses only the low bits of the id
    input  logic   [ TBL_WID_W-1:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [           1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    output logic                    o_done,
    output logic                    o_err,
    output logic   [ WR_INFO_W-1:0] o_info,
    output logic                    o_idle
);

  localparam int ID_W = $clog2(IDS);

  typedef struct packed {
    logic [ID_W-1:0]        id;
    logic [LINE_ADDR_W-1:0] line;
    logic [7:0]             len;
  } aw_t;

  typedef struct packed {
    logic                  last;
    logic [AXI_STRB_W-1:0] strb;
    logic [LINE_W-1:0]     data;
  } w_t;

  // id free list
  logic                   init_done;
  logic                   free_valid;
  logic [       ID_W-1:0] free_id;
  logic                   ids_home;

  // burst framing
  logic [ROW_LINES_W-1:0] left_r;
  logic                   first;
  logic                   beat_last;
  logic                   accept;
  logic                   alloc;

  // address and data channels
  logic                   aw_ready;
  logic                   aw_valid;
  aw_t                    aw_in;
  aw_t                    aw_out;
  logic                   w_ready;
  logic                   w_valid;
  w_t                     w_in;
  w_t                     w_out;

  // response
  logic                   bready_r;
  logic                   b_accept;
  logic [       ID_W-1:0] b_id;
  logic                   b1_valid_r;
  logic                   b1_err_r;

  // free list, an id back with its response
  msm_rde_ids #(
      .IDS(IDS)
  ) u_ids (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_alloc     (alloc),
      .i_ret_valid (b_accept),
      .i_ret_id    (b_id),
      .o_init_done (init_done),
      .o_free_valid(free_valid),
      .o_free_id   (free_id),
      .o_home      (ids_home)
  );

  // A burst's first beat needs an id and room on both channels, its other
  // beats only room for data, so a burst already under way always finishes
  // and its response can free the ids that the next one waits for.
  assign first      = left_r == '0;
  assign beat_last  = first ? i_wr.beats == ROW_LINES_W'(1) : left_r == ROW_LINES_W'(1);
  assign o_wr_ready = first ? init_done && free_valid && aw_ready && w_ready : w_ready;
  assign accept     = i_wr_valid && o_wr_ready;
  assign alloc      = accept && first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
    end else if (accept) begin
      left_r <= first ? i_wr.beats - 1'b1 : left_r - 1'b1;
    end
  end

  // address channel
  assign aw_in.id   = free_id;
  assign aw_in.line = i_wr.line;
  assign aw_in.len  = 8'(i_wr.beats - 1'b1);

  msm_skid #(
      .WIDTH($bits(aw_t))
  ) u_aw_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(alloc),
      .o_ready(aw_ready),
      .i_data (aw_in),
      .o_valid(aw_valid),
      .i_ready(m_axi_awready),
      .o_data (aw_out)
  );

  // valids and bready are gated so that the port is closed from the first cycle of reset
  assign m_axi_awvalid = aw_valid && i_rst_n;
  assign m_axi_awid    = TBL_WID_W'(aw_out.id);
  assign m_axi_awaddr  = {aw_out.line, 6'd0};
  assign m_axi_awlen   = aw_out.len;
  assign m_axi_awsize  = AXI_SIZE_64B;
  assign m_axi_awburst = AXI_BURST_INCR;

  // data channel, in input order and so in address order
  assign w_in.last     = beat_last;
  assign w_in.strb     = i_wr.strb;
  assign w_in.data     = i_wr.data;

  msm_skid #(
      .WIDTH($bits(w_t))
  ) u_w_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(accept),
      .o_ready(w_ready),
      .i_data (w_in),
      .o_valid(w_valid),
      .i_ready(m_axi_wready),
      .o_data (w_out)
  );

  assign m_axi_wvalid = w_valid && i_rst_n;
  assign m_axi_wdata  = w_out.data;
  assign m_axi_wstrb  = w_out.strb;
  assign m_axi_wlast  = w_out.last;

  // burst info by id, written at allocation and read as the response is taken
  msm_ram_1r1w #(
      .DEPTH(IDS),
      .WIDTH(WR_INFO_W)
  ) u_info (
      .i_clk  (i_clk),
      .i_re   (b_accept),
      .i_raddr(b_id),
      .o_rdata(o_info),
      .i_we   (alloc),
      .i_waddr(free_id),
      .i_wdata(i_wr.info)
  );

  // Responses are always taken: the free list has a place for every id. The
  // id goes back at once; its info is read in the same cycle, before any new
  // owner can write it.
  assign m_axi_bready = bready_r && i_rst_n;
  assign b_accept     = m_axi_bvalid && bready_r;
  assign b_id         = ID_W'(m_axi_bid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r   <= 1'b0;
      b1_valid_r <= 1'b0;
      b1_err_r   <= 1'b0;
    end else begin
      bready_r   <= 1'b1;
      b1_valid_r <= b_accept;
      b1_err_r   <= b_accept && (m_axi_bresp == AXI_RESP_SLVERR || m_axi_bresp == AXI_RESP_DECERR);
    end
  end

  assign o_done = b1_valid_r;
  assign o_err  = b1_err_r;

  assign o_idle = ids_home && first && !aw_valid && !w_valid && !b1_valid_r;

`ifndef SYNTHESIS
  localparam int LEN_RING = 8;
  localparam int LEN_PTR_W = $clog2(LEN_RING);
  localparam int OWN_BOUND = MAX_ROW_LINES + 8;
  localparam int OWN_W = $clog2(OWN_BOUND + 2);

  logic [      IDS-1:0] outstanding_r;
  logic [      IDS-1:0] aw_sent_r;
  logic [          7:0] len_r         [     IDS];
  logic [          7:0] ring_len_r    [LEN_RING];
  logic [LEN_PTR_W-1:0] ring_wr_r;
  logic [LEN_PTR_W-1:0] ring_rd_r;
  logic [  LEN_PTR_W:0] ring_count_r;
  logic [          7:0] w_count_r;
  logic [          7:0] aw_bursts_r;
  logic [          7:0] w_bursts_r;
  logic                 w_accept;
  logic [      IDS-1:0] w_done_r;
  logic [     ID_W-1:0] ring_id_r     [LEN_RING];
  logic [    OWN_W-1:0] own_r         [     IDS];
  logic                 own_excused;
  logic                 own_ok;

  // ids between allocation and response, burst lengths in data order, and bursts done per channel
  assign w_accept = m_axi_wvalid && m_axi_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      aw_sent_r     <= '0;
      w_done_r      <= '0;
      ring_wr_r     <= '0;
      ring_rd_r     <= '0;
      ring_count_r  <= '0;
      w_count_r     <= '0;
      aw_bursts_r   <= '0;
      w_bursts_r    <= '0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_bursts_r          <= aw_bursts_r + 1'b1;
        aw_sent_r[aw_out.id] <= 1'b1;
      end
      if (b_accept) begin
        outstanding_r[b_id] <= 1'b0;
      end
      if (alloc) begin
        outstanding_r[free_id] <= 1'b1;
        aw_sent_r[free_id]     <= 1'b0;
        w_done_r[free_id]      <= 1'b0;
        len_r[free_id]         <= aw_in.len;
        ring_len_r[ring_wr_r]  <= aw_in.len;
        ring_id_r[ring_wr_r]   <= free_id;
        ring_wr_r              <= ring_wr_r + 1'b1;
      end
      if (w_accept) begin
        w_count_r <= m_axi_wlast ? '0 : w_count_r + 1'b1;
        if (m_axi_wlast) begin
          w_done_r[ring_id_r[ring_rd_r]] <= 1'b1;
          ring_rd_r                      <= ring_rd_r + 1'b1;
          w_bursts_r                     <= w_bursts_r + 1'b1;
        end
      end
      ring_count_r <= ring_count_r + (LEN_PTR_W + 1)'(alloc)
                    - (LEN_PTR_W + 1)'(w_accept && m_axi_wlast);
    end
  end

  // Cycles that an id spends in the port's own hands: out, with its address
  // or data not yet on the bus, while no channel is stalled by the memory and
  // no beat of the burst under way is missing at the input.
  assign own_excused = (m_axi_awvalid && !m_axi_awready) || (m_axi_wvalid && !m_axi_wready)
                    || (!first && !i_wr_valid);

  always_ff @(posedge i_clk) begin
    for (int id = 0; id < IDS; id++) begin
      if (!i_rst_n || (alloc && free_id == ID_W'(id))) begin
        own_r[id] <= '0;
      end else if (outstanding_r[id] && !(aw_sent_r[id] && w_done_r[id]) && !own_excused
                   && own_r[id] != OWN_W'(OWN_BOUND + 1)) begin
        own_r[id] <= own_r[id] + 1'b1;
      end
    end
  end

  always_comb begin
    own_ok = 1'b1;
    for (int id = 0; id < IDS; id++) begin
      if (own_r[id] > OWN_W'(OWN_BOUND)) begin
        own_ok = 1'b0;
      end
    end
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  a_b_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_accept |-> 32'(m_axi_bid) < IDS && outstanding_r[b_id]);
  a_aw_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_axi_awvalid |-> outstanding_r[aw_out.id] && !aw_sent_r[aw_out.id]
    && m_axi_awlen == len_r[aw_out.id]);
  a_w_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_accept |-> ring_count_r != '0 && m_axi_wlast == (w_count_r == ring_len_r[ring_rd_r]));
  a_len_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_count_r < (LEN_PTR_W + 1)'(LEN_RING));
  a_first_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> i_wr.first == first);
  a_last_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> i_wr.last == beat_last);
  a_burst_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid && first |-> i_wr.beats != '0 && i_wr.beats <= ROW_LINES_W'(MAX_ROW_LINES)
    && 7'(i_wr.line[5:0]) + 7'(i_wr.beats) <= 7'(PAGE_LINES));
  a_closed_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);
  a_bready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> m_axi_bready);
  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid && !o_wr_ready |=> i_wr_valid && $stable(
      i_wr
  ));
  a_idle_home :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> outstanding_r == '0);
  a_id_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) own_ok);

  c_id_pool_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) init_done && !free_valid);
  c_b_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b1_valid_r && b1_err_r);
  c_w_before_aw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_accept && aw_bursts_r == w_bursts_r);
`endif

endmodule
