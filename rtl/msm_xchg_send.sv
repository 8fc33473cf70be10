module msm_xchg_send
  import msm_pkg::*;
  import msm_xchg_pkg::*;
#(
    parameter  int PART_LINES = XCHG_PART_LINES,
    localparam int USED_W     = $clog2(PART_LINES + 1)
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [  INST_W-1:0] i_instance_id,
    input logic                i_enable,
    input logic [NUM_INST-1:0] i_peers,

    // member items from the merger
    input  logic  i_mem_valid,
    output logic  o_mem_ready,
    input  xmem_t i_mem,
    output logic  o_mem_sent,

    // sync from a peer outside the wait, and a source whose packet is read
    input logic              i_clear_valid,
    input logic [INST_W-1:0] i_clear_src,
    input logic              i_hold_valid,
    input logic [INST_W-1:0] i_hold_src,

    // credit returned by a peer
    input logic                     i_credit_valid,
    input logic [       INST_W-1:0] i_credit_src,
    input logic [XCHG_CREDIT_W-1:0] i_credit_lines,

    // lines released here, to be returned to their source
    input logic              i_free_valid,
    input logic [INST_W-1:0] i_free_src,
    input logic [USED_W-1:0] i_free_lines,
    input logic              i_free_ret,
    input logic              i_ret_valid,
    input logic [INST_W-1:0] i_ret_src,
    input logic [USED_W-1:0] i_ret_lines,

    output logic [LINE_W-1:0] m_axis_xchg_tdata,
    output logic [INST_W-1:0] m_axis_xchg_tdest,
    output logic [INST_W-1:0] m_axis_xchg_tid,
    output logic              m_axis_xchg_tlast,
    output logic              m_axis_xchg_tuser,
    output logic              m_axis_xchg_tvalid,
    input  logic              m_axis_xchg_tready,

    output logic o_pkt_sent,
    output logic o_beat_sent,
    output logic o_credit_wait,
    output logic o_idle
);

  localparam int OUT_W = LINE_W + 2 * INST_W + 3;

  // member item head
  logic  mem_valid;
  logic  mem_pop;
  logic  mem_skid_ready;
  xmem_t mem;

  msm_skid #(
      .WIDTH($bits(xmem_t))
  ) u_mem_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_mem_valid),
      .o_ready(mem_skid_ready),
      .i_data (i_mem),
      .o_valid(mem_valid),
      .i_ready(mem_pop),
      .o_data (mem)
  );

  assign o_mem_ready = mem_skid_ready && i_rst_n;

  // per-peer state
  logic                enable_r;
  logic [NUM_INST-1:0] sync_pend_r;
  logic [NUM_INST-1:0] synced_to_r;
  logic [NUM_INST-1:0] mk_sent_r;
  logic [  USED_W-1:0] credit_r    [NUM_INST];
  logic [  USED_W-1:0] ret_r       [NUM_INST];
  logic                in_pkt_r;
  logic [NUM_INST-1:0] self_hot;

  // static inputs, through registers
  logic [  INST_W-1:0] self_r;
  logic [NUM_INST-1:0] peers_r;

  always_ff @(posedge i_clk) begin
    self_r  <= i_instance_id;
    peers_r <= i_peers;
  end

  assign self_hot = NUM_INST'(1) << self_r;

  // output register
  logic                out_valid;
  logic                out_ready;
  logic [   OUT_W-1:0] out_data;
  logic                beat_bag_end;
  logic                beat_head;
  logic                beat_last;
  logic [  INST_W-1:0] beat_dest;
  logic [  LINE_W-1:0] beat_data;
  logic                port_valid;
  logic [   OUT_W-1:0] port_data;
  logic                port_bag_end;

  // candidates at a packet boundary
  logic [NUM_INST-1:0] sync_ready;
  logic [NUM_INST-1:0] mk_left;
  logic [NUM_INST-1:0] ret_cand;
  logic [NUM_INST-1:0] credit_fits;
  logic [  INST_W-1:0] sync_dest;
  logic [  INST_W-1:0] mk_dest;
  logic [  INST_W-1:0] ret_dest;
  logic                mk_head;
  logic                part_head;
  logic                part_ok;
  logic [XLINES_W-1:0] part_lines;
  logic [  USED_W-1:0] part_cost;

  // an answer waits while the combine engine reads a packet of that source,
  // whose lines stay reserved across the clear, and software starts no job
  // on the source before it shows the answer, so its new packets find the
  // whole partition free
  assign sync_ready = sync_pend_r & ~(i_hold_valid ? NUM_INST'(1) << i_hold_src : '0);
  assign mk_head    = mem_valid && mem.marker;
  assign part_head  = mem_valid && !mem.marker && !in_pkt_r;
  assign mk_left    = peers_r & synced_to_r & ~self_hot & ~mk_sent_r;
  assign part_lines = mem.empty || mem.poison ? '0 : mem.lines;
  assign part_cost  = USED_W'(part_lines) + 1'b1;

  for (genvar peer = 0; peer < NUM_INST; peer++) begin : g_peer
    assign ret_cand[peer]    = ret_r[peer] != '0 && synced_to_r[peer];
    assign credit_fits[peer] = credit_r[peer] > USED_W'(part_lines);
  end

  assign part_ok = part_head && synced_to_r[mem.dest] && credit_fits[mem.dest];

  always_comb begin
    sync_dest = '0;
    mk_dest   = '0;
    ret_dest  = '0;
    for (int peer = NUM_INST - 1; peer >= 0; peer--) begin
      if (sync_ready[peer]) begin
        sync_dest = INST_W'(peer);
      end
      if (mk_left[peer]) begin
        mk_dest = INST_W'(peer);
      end
      if (ret_cand[peer]) begin
        ret_dest = INST_W'(peer);
      end
    end
  end

  // choice between packets: sync, marker, credit return, partial
  logic boundary;
  logic sel_sync;
  logic sel_marker;
  logic sel_ret;
  logic sel_part;
  logic sel_data;
  logic mk_last;

  assign boundary = !in_pkt_r && out_ready;
  assign sel_sync = boundary && enable_r && sync_ready != '0;
  assign sel_marker = boundary && !sel_sync && mk_head && mk_left != '0;
  assign sel_ret = boundary && !sel_sync && !sel_marker && ret_cand != '0;
  assign sel_part = boundary && !sel_sync && !mk_head && ret_cand == '0 && part_ok;
  assign sel_data = in_pkt_r && out_ready && mem_valid;
  assign mk_last = (mk_left & (mk_left - 1'b1)) == '0;

  // a marker waits for pending syncs, so that a peer being synced gets it too
  assign mem_pop = (mk_head && ((mk_left == '0 && sync_pend_r == '0) || (sel_marker && mk_last)))
      || (sel_part && part_lines == '0) || sel_data;

  // header and data beats
  xhdr_t hdr;

  always_comb begin
    hdr = '0;
    hdr.src = self_r;
    if (sel_sync) begin
      hdr.kind = XK_SYNC;
      hdr.dest = sync_dest;
    end else if (sel_marker) begin
      hdr.kind = XK_MARKER;
      hdr.dest = mk_dest;
      hdr.seq  = mem.seq;
    end else if (sel_ret) begin
      hdr.kind   = XK_CREDIT;
      hdr.dest   = ret_dest;
      hdr.credit = XCHG_CREDIT_W'(ret_r[ret_dest]);
    end else begin
      hdr.kind   = XK_PARTIAL;
      hdr.dest   = mem.dest;
      hdr.seq    = mem.seq;
      hdr.sample = mem.sample;
      hdr.tpos   = mem.tpos;
      hdr.empty  = mem.empty && !mem.poison;
      hdr.poison = mem.poison;
      hdr.lines  = part_lines;
    end
  end

  assign out_valid    = sel_sync || sel_marker || sel_ret || sel_part || sel_data;
  assign beat_head    = !sel_data;
  assign beat_dest    = sel_data ? mem.dest : hdr.dest;
  assign beat_last    = sel_data ? mem.last : !sel_part || part_lines == '0;
  assign beat_bag_end = sel_data ? mem.last : sel_part && part_lines == '0;
  assign beat_data    = sel_data ? mem.data : LINE_W'(hdr);
  assign out_data     = {beat_bag_end, beat_head, beat_last, self_r, beat_dest, beat_data};

  msm_skid #(
      .WIDTH(OUT_W)
  ) u_out_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_valid),
      .o_ready(out_ready),
      .i_data (out_data),
      .o_valid(port_valid),
      .i_ready(m_axis_xchg_tready),
      .o_data (port_data)
  );

  assign {port_bag_end, m_axis_xchg_tuser, m_axis_xchg_tlast, m_axis_xchg_tid, m_axis_xchg_tdest,
          m_axis_xchg_tdata} = port_data;
  assign m_axis_xchg_tvalid = port_valid && i_rst_n;

  // credit toward each peer, and lines owed to each source
  logic [USED_W-1:0] credit_nxt[NUM_INST];
  logic [USED_W-1:0] ret_nxt   [NUM_INST];

  for (genvar peer = 0; peer < NUM_INST; peer++) begin : g_count
    logic [USED_W-1:0] credit_add;
    logic [USED_W-1:0] credit_sub;
    logic [USED_W-1:0] ret_free;
    logic [USED_W-1:0] ret_drop;

    assign credit_add = i_credit_valid && i_credit_src == INST_W'(peer) ? USED_W'(i_credit_lines) : '0;
    assign credit_sub = sel_part && mem.dest == INST_W'(peer) ? part_cost : '0;
    assign ret_free = i_free_valid && i_free_ret && i_free_src == INST_W'(peer) ? i_free_lines : '0;
    assign ret_drop = i_ret_valid && i_ret_src == INST_W'(peer) ? i_ret_lines : '0;

    always_comb begin
      credit_nxt[peer] = credit_r[peer] + credit_add - credit_sub;
      if (sel_sync && sync_dest == INST_W'(peer)) begin
        credit_nxt[peer] = USED_W'(PART_LINES);
      end
      ret_nxt[peer] = ret_free + ret_drop;
      if (!(sel_ret && ret_dest == INST_W'(peer))) begin
        ret_nxt[peer] = ret_nxt[peer] + ret_r[peer];
      end
      if (i_clear_valid && i_clear_src == INST_W'(peer)) begin
        ret_nxt[peer] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r    <= 1'b0;
      sync_pend_r <= '0;
      synced_to_r <= '0;
      mk_sent_r   <= '0;
      in_pkt_r    <= 1'b0;
      for (int peer = 0; peer < NUM_INST; peer++) begin
        credit_r[peer] <= USED_W'(PART_LINES);
        ret_r[peer]    <= '0;
      end
    end else begin
      enable_r <= i_enable;
      for (int peer = 0; peer < NUM_INST; peer++) begin
        credit_r[peer] <= credit_nxt[peer];
        ret_r[peer]    <= ret_nxt[peer];
      end

      if (i_enable && !enable_r) begin
        sync_pend_r <= sync_pend_r | (peers_r & ~self_hot);
      end
      // an answer owed before the enable leaves as that peer's sync
      if (i_clear_valid) begin
        sync_pend_r[i_clear_src] <= 1'b1;
      end
      if (sel_sync) begin
        sync_pend_r[sync_dest] <= 1'b0;
        synced_to_r[sync_dest] <= 1'b1;
      end

      if (sel_marker) begin
        mk_sent_r[mk_dest] <= 1'b1;
      end
      if (mk_head && mem_pop) begin
        mk_sent_r <= '0;
      end

      if (sel_part && part_lines != '0) begin
        in_pkt_r <= 1'b1;
      end
      if (sel_data && mem.last) begin
        in_pkt_r <= 1'b0;
      end
    end
  end

  // events, taken at the port
  logic handshake;
  logic mem_sent_r;
  logic pkt_sent_r;
  logic beat_sent_r;
  logic credit_wait_r;

  assign handshake = m_axis_xchg_tvalid && m_axis_xchg_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_sent_r    <= 1'b0;
      pkt_sent_r    <= 1'b0;
      beat_sent_r   <= 1'b0;
      credit_wait_r <= 1'b0;
    end else begin
      mem_sent_r    <= handshake && port_bag_end;
      pkt_sent_r    <= handshake && m_axis_xchg_tuser;
      beat_sent_r   <= handshake;
      credit_wait_r <= part_head && synced_to_r[mem.dest] && !credit_fits[mem.dest];
    end
  end

  assign o_mem_sent = mem_sent_r;
  assign o_pkt_sent = pkt_sent_r;
  assign o_beat_sent = beat_sent_r;
  assign o_credit_wait = credit_wait_r;
  assign o_idle = !mem_valid && !in_pkt_r && !port_valid && !(enable_r && sync_pend_r != '0)
      && ret_cand == '0;

`ifndef SYNTHESIS
  logic              port_open_r;
  logic [INST_W-1:0] port_dest_r;
  logic              item_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_open_r <= 1'b0;
    end else if (handshake) begin
      port_open_r <= !m_axis_xchg_tlast;
    end
    if (handshake) begin
      port_dest_r <= m_axis_xchg_tdest;
    end
    if (!i_rst_n || sel_data) begin
      item_start_r <= 1'b0;
    end else if (sel_part) begin
      item_start_r <= 1'b1;
    end
  end

  for (genvar peer = 0; peer < NUM_INST; peer++) begin : g_peer_assert
    a_credit_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r[peer] <= USED_W'(PART_LINES));
    a_ret_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_r[peer] <= USED_W'(PART_LINES));
  end

  a_tvalid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !m_axis_xchg_tvalid);
  a_port_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_axis_xchg_tvalid && !m_axis_xchg_tready |=> m_axis_xchg_tvalid && $stable(
      port_data
  ));
  a_no_interleave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    handshake && port_open_r |-> !m_axis_xchg_tuser && m_axis_xchg_tdest == port_dest_r);
  a_header_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    handshake && !port_open_r |-> m_axis_xchg_tuser);
  a_synced_before :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    handshake |-> synced_to_r[m_axis_xchg_tdest]);
  a_mem_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_valid && !o_mem_ready |=> i_mem_valid && $stable(
      i_mem
  ));
  a_item_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) part_head |-> mem.first);
  a_item_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_pkt_r && mem_valid |-> !mem.marker && mem.first == item_start_r);
  a_spend_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sel_part |-> credit_r[mem.dest] >= part_cost);

  c_credit_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) credit_wait_r);
  c_credit_return :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sel_ret);
  c_answer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sel_sync && synced_to_r[sync_dest]);
`endif

endmodule
