module msm_xchg_recv
  import msm_pkg::*;
  import msm_xchg_pkg::*;
#(
    parameter  int PART_LINES = XCHG_PART_LINES,
    localparam int PTR_W      = $clog2(PART_LINES),
    localparam int USED_W     = $clog2(PART_LINES + 1),
    localparam int BUF_ADDR_W = INST_W + PTR_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // network side
    input  logic [LINE_W-1:0] s_axis_xchg_tdata,
    // the network routes by tdest, and packets are framed by their headers
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [INST_W-1:0] s_axis_xchg_tdest,
    input  logic              s_axis_xchg_tlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [INST_W-1:0] s_axis_xchg_tid,
    input  logic              s_axis_xchg_tuser,
    input  logic              s_axis_xchg_tvalid,
    output logic              s_axis_xchg_tready,

    // failure state of the combine engine
    input logic [NUM_INST-1:0] i_fail_valid,
    input logic [  XSEQ_W-1:0] i_fail_seq  [NUM_INST],

    // starts older than the home's newest request
    input logic [NUM_INST-1:0] i_started_retire,

    // packet whose lines the combine engine is reading
    input logic              i_hold_valid,
    input logic [INST_W-1:0] i_hold_src,
    input logic [ PTR_W-1:0] i_hold_end,
    input logic [USED_W-1:0] i_hold_lines,

    // lines released by the combine engine
    input logic              i_free_valid,
    input logic [INST_W-1:0] i_free_src,
    input logic [USED_W-1:0] i_free_lines,

    // receive buffer write
    output logic                  o_wr_valid,
    output logic [BUF_ADDR_W-1:0] o_wr_addr,
    output logic [    LINE_W-1:0] o_wr_data,

    // packet complete in its partition
    output logic              o_done_valid,
    output logic [INST_W-1:0] o_done_src,

    // partition cleared by a sync outside the wait
    output logic                o_clear_valid,
    output logic [  INST_W-1:0] o_clear_src,
    output logic [   PTR_W-1:0] o_clear_ptr,
    output logic [NUM_INST-1:0] o_sync_ahead,

    output logic [NUM_INST-1:0] o_started_upd,
    output logic [NUM_INST-1:0] o_started_valid,
    output logic [  XSEQ_W-1:0] o_started_seq  [NUM_INST],
    output logic [NUM_INST-1:0] o_synced,

    // credit returned by a peer, and lines returned to a peer on arrival
    output logic                     o_credit_valid,
    output logic [       INST_W-1:0] o_credit_src,
    output logic [XCHG_CREDIT_W-1:0] o_credit_lines,
    output logic                     o_ret_valid,
    output logic [       INST_W-1:0] o_ret_src,
    output logic [       USED_W-1:0] o_ret_lines,

    output logic                   o_cut_log_valid,
    output xlog_t                  o_cut_log,
    output logic                   o_hdr_log_valid,
    output xlog_t                  o_hdr_log,
    output logic                   o_pkt_recv,
    output logic                   o_beat_recv,
    output logic                   o_sync,
    output logic  [XEVT_CNT_W-1:0] o_drops
);

  localparam int REM_W = XLINES_W;

  // partition pointers wrap at their width
  if (PART_LINES != 2 ** PTR_W) begin : g_part_pow2
    $error("PART_LINES must be a power of two");
  end

  // input register
  logic                  beat_valid_r;
  logic   [  INST_W-1:0] beat_src_r;
  logic                  beat_head_r;
  logic   [  LINE_W-1:0] beat_data_r;
  logic   [NUM_INST-1:0] sync_ahead_r;
  xkind_e                in_kind;
  // only the kind and credit fields are read at the port
  /* verilator lint_off UNUSEDSIGNAL */
  xhdr_t                 in_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  in_credit;

  assign s_axis_xchg_tready = i_rst_n;
  assign in_hdr             = xhdr_t'(s_axis_xchg_tdata[XHDR_W-1:0]);
  assign in_kind            = in_hdr.kind;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      sync_ahead_r <= '0;
    end else begin
      beat_valid_r <= s_axis_xchg_tvalid;
      sync_ahead_r <= '0;
      if (s_axis_xchg_tvalid && s_axis_xchg_tuser && in_kind == XK_SYNC) begin
        sync_ahead_r[s_axis_xchg_tid] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    beat_src_r  <= s_axis_xchg_tid;
    beat_head_r <= s_axis_xchg_tuser;
    beat_data_r <= s_axis_xchg_tdata;
  end

  // the combine engine leaves a source alone while its sync is on the way in
  assign o_sync_ahead = sync_ahead_r;

  // per-source packet state
  logic  [NUM_INST-1:0] synced_r;
  logic  [NUM_INST-1:0] open_r;
  logic  [NUM_INST-1:0] open_write_r;
  logic  [   REM_W-1:0] remain_r        [NUM_INST];
  logic  [  USED_W-1:0] open_res_r      [NUM_INST];
  logic  [   PTR_W-1:0] pkt_start_r     [NUM_INST];
  logic  [   PTR_W-1:0] wr_ptr_r        [NUM_INST];
  logic  [  USED_W-1:0] base_r          [NUM_INST];
  logic  [  XSEQ_W-1:0] open_seq_r      [NUM_INST];
  logic  [ BATCH_W-1:0] open_sample_r   [NUM_INST];
  logic  [ TABLE_W-1:0] open_tpos_r     [NUM_INST];
  logic  [NUM_INST-1:0] started_valid_r;
  logic  [  XSEQ_W-1:0] started_seq_r   [NUM_INST];

  // room and failed job, per source
  // only the kind, length, sequence, sample and position of a header are read here
  /* verilator lint_off UNUSEDSIGNAL */
  xhdr_t                hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [NUM_INST-1:0] fits;
  logic  [NUM_INST-1:0] fail_hit;

  assign hdr = xhdr_t'(beat_data_r[XHDR_W-1:0]);

  for (genvar src = 0; src < NUM_INST; src++) begin : g_check
    logic [USED_W:0] need;

    assign need          = {1'b0, base_r[src]} + (USED_W + 1)'(hdr.lines);
    assign fits[src]     = need < (USED_W + 1)'(PART_LINES);
    assign fail_hit[src] = i_fail_valid[src] && i_fail_seq[src] == hdr.seq;
  end

  // beat decode
  logic [INST_W-1:0] src;
  logic              head_beat;
  logic              data_beat;
  logic              sync_join;
  logic              cut;
  logic              cut_write;
  logic              k_sync;
  logic              k_credit;
  logic              k_marker;
  logic              k_partial;
  logic              part_over;
  logic              part_fail;
  logic              part_write;
  logic              part_open;
  logic              data_open;
  logic              data_write;
  logic              data_last;
  logic              write;
  logic              complete;
  logic              hold_here;
  logic [ PTR_W-1:0] wr_base;
  logic [ PTR_W-1:0] clear_ptr;

  assign src        = beat_src_r;
  assign head_beat  = beat_valid_r && beat_head_r && synced_r[src];
  assign data_beat  = beat_valid_r && !beat_head_r && synced_r[src];
  assign sync_join  = beat_valid_r && beat_head_r && !synced_r[src] && hdr.kind == XK_SYNC;
  assign cut        = head_beat && open_r[src];
  assign cut_write  = cut && open_write_r[src];
  assign k_sync     = head_beat && hdr.kind == XK_SYNC;
  assign k_credit   = head_beat && hdr.kind == XK_CREDIT;
  assign k_marker   = head_beat && hdr.kind == XK_MARKER;
  assign k_partial  = head_beat && hdr.kind == XK_PARTIAL;
  assign part_over  = k_partial && !fits[src];
  assign part_fail  = k_partial && fits[src] && fail_hit[src];
  assign part_write = k_partial && fits[src] && !fail_hit[src];
  assign part_open  = k_partial && hdr.lines != '0;
  assign data_open  = data_beat && open_r[src];
  assign data_write = data_open && open_write_r[src];
  assign data_last  = data_open && remain_r[src] == REM_W'(1);
  assign write      = part_write || data_write;
  assign complete   = (part_write && hdr.lines == '0) || (data_write && data_last);

  // a header that cuts a packet is written where the cut packet began
  assign wr_base    = cut_write ? pkt_start_r[src] : wr_ptr_r[src];

  // a packet that the combine engine still reads keeps its lines through a
  // clear, and writing resumes past them
  assign hold_here  = i_hold_valid && i_hold_src == src;
  assign clear_ptr  = hold_here ? i_hold_end : wr_base;

  // committed lines, each source decoding its own beat to keep the source
  // select out of the sum
  logic [USED_W-1:0] base_nxt[NUM_INST];

  for (genvar s = 0; s < NUM_INST; s++) begin : g_base
    logic              hit;
    logic              whole;
    logic              ends;
    logic [USED_W-1:0] add;
    logic [USED_W-1:0] sub;

    assign hit = beat_valid_r && src == INST_W'(s) && synced_r[s];
    assign whole = hit && beat_head_r && hdr.kind == XK_PARTIAL && hdr.lines == '0 && fits[s]
        && !fail_hit[s];
    assign ends = hit && !beat_head_r && open_r[s] && open_write_r[s] && remain_r[s] == REM_W'(1);
    assign add = whole ? USED_W'(1) : ends ? open_res_r[s] : '0;
    assign sub = i_free_valid && i_free_src == INST_W'(s) ? i_free_lines : '0;
    assign base_nxt[s] = base_r[s] + add - sub;

`ifndef SYNTHESIS
    a_base_decode :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (whole || ends) == (complete && src == INST_W'(s)));
`endif
  end

  // A credit return goes to the sender straight from the port, so that its
  // lines can be spent in the next cycle. A sync one beat ahead, still in
  // the decode, already counts.
  assign in_credit = s_axis_xchg_tvalid && i_rst_n && s_axis_xchg_tuser && in_kind == XK_CREDIT
      && (synced_r[s_axis_xchg_tid] || (sync_join && src == s_axis_xchg_tid));

  // partition and packet state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      synced_r     <= '0;
      open_r       <= '0;
      open_write_r <= '0;
      for (int s = 0; s < NUM_INST; s++) begin
        remain_r[s]    <= '0;
        open_res_r[s]  <= '0;
        pkt_start_r[s] <= '0;
        wr_ptr_r[s]    <= '0;
        base_r[s]      <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_INST; s++) begin
        base_r[s] <= base_nxt[s];
      end

      if (sync_join) begin
        synced_r[src] <= 1'b1;
      end

      if (cut) begin
        open_r[src]     <= 1'b0;
        open_res_r[src] <= '0;
      end

      if (write) begin
        wr_ptr_r[src] <= wr_base + 1'b1;
      end else if (cut_write) begin
        wr_ptr_r[src] <= pkt_start_r[src];
      end

      if (part_open) begin
        open_r[src]       <= 1'b1;
        open_write_r[src] <= part_write;
        remain_r[src]     <= hdr.lines;
      end
      if (part_write && part_open) begin
        open_res_r[src]  <= USED_W'(hdr.lines) + 1'b1;
        pkt_start_r[src] <= wr_base;
      end

      if (data_open) begin
        remain_r[src] <= remain_r[src] - 1'b1;
        if (data_last) begin
          open_r[src]     <= 1'b0;
          open_res_r[src] <= '0;
        end
      end

      if (k_sync) begin
        wr_ptr_r[src]   <= clear_ptr;
        base_r[src]     <= hold_here ? i_hold_lines : '0;
        open_r[src]     <= 1'b0;
        open_res_r[src] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (k_partial) begin
      open_seq_r[src]    <= hdr.seq;
      open_sample_r[src] <= hdr.sample;
      open_tpos_r[src]   <= hdr.tpos;
    end
  end

  // write, completion and absorbed headers, one cycle on
  logic                   wr_valid_r;
  logic  [BUF_ADDR_W-1:0] wr_addr_r;
  logic  [    LINE_W-1:0] wr_data_r;
  logic                   done_r;
  logic                   clear_r;
  logic  [     PTR_W-1:0] clear_ptr_r;
  logic                   marker_r;
  logic                   sync_any_r;
  logic  [    INST_W-1:0] event_src_r;
  logic  [    XSEQ_W-1:0] marker_seq_r;
  logic                   ret_r;
  logic  [    USED_W-1:0] ret_lines_r;
  logic                   cut_log_r;
  logic                   over_log_r;
  xlog_t                  cut_log_data_r;
  xlog_t                  over_log_data_r;
  logic                   pkt_recv_r;
  logic                   beat_recv_r;
  logic  [XEVT_CNT_W-1:0] drops_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r  <= 1'b0;
      done_r      <= 1'b0;
      clear_r     <= 1'b0;
      marker_r    <= 1'b0;
      sync_any_r  <= 1'b0;
      ret_r       <= 1'b0;
      cut_log_r   <= 1'b0;
      over_log_r  <= 1'b0;
      pkt_recv_r  <= 1'b0;
      beat_recv_r <= 1'b0;
      drops_r     <= '0;
    end else begin
      wr_valid_r  <= write;
      done_r      <= complete;
      clear_r     <= k_sync;
      marker_r    <= k_marker;
      sync_any_r  <= k_sync || sync_join;
      ret_r       <= part_fail;
      cut_log_r   <= cut_write;
      over_log_r  <= part_over;
      pkt_recv_r  <= head_beat || sync_join;
      beat_recv_r <= head_beat || data_beat || sync_join;
      drops_r     <= XEVT_CNT_W'(cut_write) + XEVT_CNT_W'(part_over) + XEVT_CNT_W'(part_fail);
    end
  end

  always_ff @(posedge i_clk) begin
    wr_addr_r              <= {src, wr_base};
    wr_data_r              <= beat_data_r;
    clear_ptr_r            <= clear_ptr;
    event_src_r            <= src;
    marker_seq_r           <= hdr.seq;
    ret_lines_r            <= USED_W'(hdr.lines) + 1'b1;
    cut_log_data_r.cause   <= XL_CUT;
    cut_log_data_r.src     <= src;
    cut_log_data_r.seq     <= open_seq_r[src];
    cut_log_data_r.sample  <= open_sample_r[src];
    cut_log_data_r.tpos    <= open_tpos_r[src];
    over_log_data_r.cause  <= XL_OVERFLOW;
    over_log_data_r.src    <= src;
    over_log_data_r.seq    <= hdr.seq;
    over_log_data_r.sample <= hdr.sample;
    over_log_data_r.tpos   <= hdr.tpos;
  end

  // markers land with the completions ahead of them, so a newer start is
  // never seen before an older packet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_valid_r <= '0;
    end else begin
      started_valid_r <= started_valid_r & ~i_started_retire;
      if (sync_any_r) begin
        started_valid_r[event_src_r] <= 1'b0;
      end else if (marker_r && (!started_valid_r[event_src_r] || seq_older(
              started_seq_r[event_src_r], marker_seq_r
          ))) begin
        started_valid_r[event_src_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (marker_r && (!started_valid_r[event_src_r] || seq_older(
            started_seq_r[event_src_r], marker_seq_r
        ))) begin
      started_seq_r[event_src_r] <= marker_seq_r;
    end
  end

  assign o_wr_valid      = wr_valid_r;
  assign o_wr_addr       = wr_addr_r;
  assign o_wr_data       = wr_data_r;
  assign o_done_valid    = done_r;
  assign o_done_src      = event_src_r;
  assign o_clear_valid   = clear_r;
  assign o_clear_src     = event_src_r;
  assign o_clear_ptr     = clear_ptr_r;
  assign o_started_upd   = marker_r || sync_any_r ? NUM_INST'(1) << event_src_r : '0;
  assign o_started_valid = started_valid_r;
  assign o_started_seq   = started_seq_r;
  assign o_synced        = synced_r;
  assign o_credit_valid  = in_credit;
  assign o_credit_src    = s_axis_xchg_tid;
  assign o_credit_lines  = in_hdr.credit;
  assign o_ret_valid     = ret_r;
  assign o_ret_src       = event_src_r;
  assign o_ret_lines     = ret_lines_r;
  assign o_cut_log_valid = cut_log_r;
  assign o_cut_log       = cut_log_data_r;
  assign o_hdr_log_valid = over_log_r;
  assign o_hdr_log       = over_log_data_r;
  assign o_pkt_recv      = pkt_recv_r;
  assign o_beat_recv     = beat_recv_r;
  assign o_sync          = clear_r;
  assign o_drops         = drops_r;

`ifndef SYNTHESIS
  logic [USED_W:0] use_total[NUM_INST];

  for (genvar s = 0; s < NUM_INST; s++) begin : g_use
    assign use_total[s] = {1'b0, base_r[s]} + {1'b0, open_res_r[s]};

    a_use_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      use_total[s] <= (USED_W + 1)'(PART_LINES));
    a_open_remain :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r[s] |-> remain_r[s] != '0);
    a_open_reserve :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_r[s] && open_write_r[s] |-> 32'(open_res_r[s]) > 32'(remain_r[s]));
    logic              start_valid_q;
    logic [XSEQ_W-1:0] start_seq_q;

    always_ff @(posedge i_clk) begin
      start_valid_q <= i_rst_n && started_valid_r[s];
      start_seq_q   <= started_seq_r[s];
    end

    a_start_forward :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_valid_r[s] && start_valid_q |-> !seq_older(
        started_seq_r[s], start_seq_q
    ));
    a_unsynced_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !synced_r[s] |-> !open_r[s] && base_r[s] == '0 && open_res_r[s] == '0);
  end

  // a released packet was held in its partition, unless a clear took it first
  a_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid && !(k_sync && src == i_free_src) |-> base_r[i_free_src] >= i_free_lines);
  a_ready_outside_reset :
  assert property (@(posedge i_clk) i_rst_n |-> s_axis_xchg_tready);
  a_write_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_write |-> remain_r[src] != '0 && open_res_r[src] != '0);
  a_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {part_over, part_fail, part_write, k_sync, k_credit, k_marker}
  ));

  c_cut :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cut_write);
  c_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) part_over);
  c_failed_arrival :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) part_fail);
  c_clear_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) k_sync && hold_here);
`endif

endmodule
