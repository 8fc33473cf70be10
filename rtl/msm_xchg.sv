module msm_xchg
  import msm_pkg::*;
  import msm_xchg_pkg::*;
#(
    parameter int PART_LINES = XCHG_PART_LINES
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic  [INST_W-1:0] i_instance_id,
    input xcfg_t              i_cfg,

    // member items and combine requests from the merger
    input  logic  i_mem_valid,
    output logic  o_mem_ready,
    input  xmem_t i_mem,
    output logic  o_mem_sent,
    input  logic  i_req_valid,
    output logic  o_req_ready,
    input  xreq_t i_req,
    output logic  o_rsp_valid,
    input  logic  i_rsp_ready,
    output xrsp_t o_rsp,

    output logic [LINE_W-1:0] m_axis_xchg_tdata,
    output logic [INST_W-1:0] m_axis_xchg_tdest,
    output logic [INST_W-1:0] m_axis_xchg_tid,
    output logic              m_axis_xchg_tlast,
    output logic              m_axis_xchg_tuser,
    output logic              m_axis_xchg_tvalid,
    input  logic              m_axis_xchg_tready,

    input  logic [LINE_W-1:0] s_axis_xchg_tdata,
    input  logic [INST_W-1:0] s_axis_xchg_tdest,
    input  logic [INST_W-1:0] s_axis_xchg_tid,
    input  logic              s_axis_xchg_tlast,
    input  logic              s_axis_xchg_tuser,
    input  logic              s_axis_xchg_tvalid,
    output logic              s_axis_xchg_tready,

    output xevt_t  o_evt,
    output logic   o_log_valid,
    output xlog_t  o_log,
    output xstat_t o_status,
    output logic   o_idle
);

  localparam int PTR_W = $clog2(PART_LINES);
  localparam int USED_W = $clog2(PART_LINES + 1);
  localparam int BUF_ADDR_W = INST_W + PTR_W;
  localparam int LOGS = 4;

  // receive port to combine engine and sender
  logic                      wr_valid;
  logic  [   BUF_ADDR_W-1:0] wr_addr;
  logic  [       LINE_W-1:0] wr_data;
  logic                      done_valid;
  logic  [       INST_W-1:0] done_src;
  logic                      clear_valid;
  logic  [       INST_W-1:0] clear_src;
  logic  [        PTR_W-1:0] clear_ptr;
  logic  [     NUM_INST-1:0] sync_ahead;
  logic  [     NUM_INST-1:0] started_upd;
  logic  [     NUM_INST-1:0] started_retire;
  logic  [     NUM_INST-1:0] started_valid;
  logic  [       XSEQ_W-1:0] started_seq    [NUM_INST];
  logic  [     NUM_INST-1:0] synced;
  logic                      credit_valid;
  logic  [       INST_W-1:0] credit_src;
  logic  [XCHG_CREDIT_W-1:0] credit_lines;
  logic                      ret_valid;
  logic  [       INST_W-1:0] ret_src;
  logic  [       USED_W-1:0] ret_lines;

  // combine engine to receive port and sender
  logic  [     NUM_INST-1:0] fail_valid;
  logic  [       XSEQ_W-1:0] fail_seq       [NUM_INST];
  logic                      hold_valid;
  logic  [       INST_W-1:0] hold_src;
  logic  [        PTR_W-1:0] hold_end;
  logic  [       USED_W-1:0] hold_lines;
  logic                      free_valid;
  logic  [       INST_W-1:0] free_src;
  logic  [       USED_W-1:0] free_lines;
  logic                      free_ret;
  logic                      rd_en;
  logic  [   BUF_ADDR_W-1:0] rd_addr;
  logic  [       LINE_W-1:0] rd_data;

  // logs and events
  logic  [         LOGS-1:0] log_valid;
  xlog_t                     log_entry      [    LOGS];
  logic                      pkt_recv;
  logic                      beat_recv;
  logic                      sync_recv;
  logic  [   XEVT_CNT_W-1:0] drops_recv;
  logic                      home_wait;
  logic  [       INST_W-1:0] wait_src;
  logic                      timeout;
  logic  [   XEVT_CNT_W-1:0] fails;
  logic                      drop_head;
  logic                      pkt_sent;
  logic                      beat_sent;
  logic                      credit_wait;
  logic  [   XEVT_CNT_W-1:0] drops;
  logic  [   XEVT_CNT_W-1:0] fails_out;

  msm_xchg_recv #(
      .PART_LINES(PART_LINES)
  ) u_recv (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .s_axis_xchg_tdata (s_axis_xchg_tdata),
      .s_axis_xchg_tdest (s_axis_xchg_tdest),
      .s_axis_xchg_tlast (s_axis_xchg_tlast),
      .s_axis_xchg_tid   (s_axis_xchg_tid),
      .s_axis_xchg_tuser (s_axis_xchg_tuser),
      .s_axis_xchg_tvalid(s_axis_xchg_tvalid),
      .s_axis_xchg_tready(s_axis_xchg_tready),
      .i_fail_valid      (fail_valid),
      .i_fail_seq        (fail_seq),
      .i_started_retire  (started_retire),
      .i_hold_valid      (hold_valid),
      .i_hold_src        (hold_src),
      .i_hold_end        (hold_end),
      .i_hold_lines      (hold_lines),
      .i_free_valid      (free_valid),
      .i_free_src        (free_src),
      .i_free_lines      (free_lines),
      .o_wr_valid        (wr_valid),
      .o_wr_addr         (wr_addr),
      .o_wr_data         (wr_data),
      .o_done_valid      (done_valid),
      .o_done_src        (done_src),
      .o_clear_valid     (clear_valid),
      .o_clear_src       (clear_src),
      .o_clear_ptr       (clear_ptr),
      .o_sync_ahead      (sync_ahead),
      .o_started_upd     (started_upd),
      .o_started_valid   (started_valid),
      .o_started_seq     (started_seq),
      .o_synced          (synced),
      .o_credit_valid    (credit_valid),
      .o_credit_src      (credit_src),
      .o_credit_lines    (credit_lines),
      .o_ret_valid       (ret_valid),
      .o_ret_src         (ret_src),
      .o_ret_lines       (ret_lines),
      .o_cut_log_valid   (log_valid[0]),
      .o_cut_log         (log_entry[0]),
      .o_hdr_log_valid   (log_valid[1]),
      .o_hdr_log         (log_entry[1]),
      .o_pkt_recv        (pkt_recv),
      .o_beat_recv       (beat_recv),
      .o_sync            (sync_recv),
      .o_drops           (drops_recv)
  );

  // receive buffer, one partition of PART_LINES lines per source
  msm_ram_1r1w #(
      .DEPTH(NUM_INST * PART_LINES),
      .WIDTH(LINE_W)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_re   (rd_en),
      .i_raddr(rd_addr),
      .o_rdata(rd_data),
      .i_we   (wr_valid),
      .i_waddr(wr_addr),
      .i_wdata(wr_data)
  );

  msm_xchg_head #(
      .PART_LINES(PART_LINES)
  ) u_head (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_timeout       (i_cfg.timeout),
      .i_req_valid     (i_req_valid),
      .o_req_ready     (o_req_ready),
      .i_req           (i_req),
      .o_rsp_valid     (o_rsp_valid),
      .i_rsp_ready     (i_rsp_ready),
      .o_rsp           (o_rsp),
      .i_done_valid    (done_valid),
      .i_done_src      (done_src),
      .i_clear_valid   (clear_valid),
      .i_clear_src     (clear_src),
      .i_clear_ptr     (clear_ptr),
      .i_sync_ahead    (sync_ahead),
      .i_started_upd   (started_upd),
      .i_started_valid (started_valid),
      .i_started_seq   (started_seq),
      .o_started_retire(started_retire),
      .o_fail_valid    (fail_valid),
      .o_fail_seq      (fail_seq),
      .o_hold_valid    (hold_valid),
      .o_hold_src      (hold_src),
      .o_hold_end      (hold_end),
      .o_hold_lines    (hold_lines),
      .o_free_valid    (free_valid),
      .o_free_src      (free_src),
      .o_free_lines    (free_lines),
      .o_free_ret      (free_ret),
      .o_rd_en         (rd_en),
      .o_rd_addr       (rd_addr),
      .i_rd_data       (rd_data),
      .o_fail_log_valid(log_valid[2]),
      .o_fail_log      (log_entry[2]),
      .o_sync_log_valid(log_valid[3]),
      .o_sync_log      (log_entry[3]),
      .o_home_wait     (home_wait),
      .o_wait_src      (wait_src),
      .o_timeout       (timeout),
      .o_fails         (fails),
      .o_drop          (drop_head)
  );

  msm_xchg_send #(
      .PART_LINES(PART_LINES)
  ) u_send (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_instance_id     (i_instance_id),
      .i_enable          (i_cfg.enable),
      .i_peers           (i_cfg.peers),
      .i_mem_valid       (i_mem_valid),
      .o_mem_ready       (o_mem_ready),
      .i_mem             (i_mem),
      .o_mem_sent        (o_mem_sent),
      .i_clear_valid     (clear_valid),
      .i_clear_src       (clear_src),
      .i_hold_valid      (hold_valid),
      .i_hold_src        (hold_src),
      .i_credit_valid    (credit_valid),
      .i_credit_src      (credit_src),
      .i_credit_lines    (credit_lines),
      .i_free_valid      (free_valid),
      .i_free_src        (free_src),
      .i_free_lines      (free_lines),
      .i_free_ret        (free_ret),
      .i_ret_valid       (ret_valid),
      .i_ret_src         (ret_src),
      .i_ret_lines       (ret_lines),
      .m_axis_xchg_tdata (m_axis_xchg_tdata),
      .m_axis_xchg_tdest (m_axis_xchg_tdest),
      .m_axis_xchg_tid   (m_axis_xchg_tid),
      .m_axis_xchg_tlast (m_axis_xchg_tlast),
      .m_axis_xchg_tuser (m_axis_xchg_tuser),
      .m_axis_xchg_tvalid(m_axis_xchg_tvalid),
      .m_axis_xchg_tready(m_axis_xchg_tready),
      .o_pkt_sent        (pkt_sent),
      .o_beat_sent       (beat_sent),
      .o_credit_wait     (credit_wait),
      .o_idle            (o_idle)
  );

  msm_xchg_log #(
      .INPUTS(LOGS)
  ) u_log (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_log_valid (log_valid),
      .i_log       (log_entry),
      .i_drops_recv(drops_recv),
      .i_drop_head (drop_head),
      .i_fails     (fails),
      .o_log_valid (o_log_valid),
      .o_log       (o_log),
      .o_drops     (drops),
      .o_fails     (fails_out)
  );

  // counters' events and status
  always_comb begin
    o_evt             = '0;
    o_evt.pkt_sent    = pkt_sent;
    o_evt.beat_sent   = beat_sent;
    o_evt.pkt_recv    = pkt_recv;
    o_evt.beat_recv   = beat_recv;
    o_evt.home_wait   = home_wait;
    o_evt.credit_wait = credit_wait;
    o_evt.timeout     = timeout;
    o_evt.fail        = fails_out;
    o_evt.sync        = sync_recv;
    o_evt.drop        = drops;
  end

  assign o_status.home_wait = home_wait;
  assign o_status.wait_src  = wait_src;
  assign o_status.synced    = synced;

`ifndef SYNTHESIS
  // lines conserved per source, modulo the partition size
  for (genvar s = 0; s < NUM_INST; s++) begin : g_conserve
    logic [PTR_W-1:0] ring;
    logic [PTR_W-1:0] open_rest;
    logic [PTR_W-1:0] held;
    logic [PTR_W-1:0] returning;
    logic [PTR_W-1:0] used;

    assign ring = u_recv.wr_ptr_r[s] - u_head.rd_ptr_r[s];
    assign open_rest = u_recv.open_r[s] && u_recv.open_write_r[s] ? PTR_W'(u_recv.remain_r[s]) : '0;
    assign held = hold_valid && hold_src == INST_W'(s) ? PTR_W'(hold_lines) : '0;
    assign returning = free_valid && free_src == INST_W'(s) ? PTR_W'(free_lines) : '0;
    assign used = PTR_W'(u_recv.base_r[s]) + PTR_W'(u_recv.open_res_r[s]);

    a_lines_conserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !clear_valid |-> used == ring + open_rest + held + returning);
  end

  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ));
  a_ready_outside_reset :
  assert property (@(posedge i_clk) i_rst_n |-> s_axis_xchg_tready);
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !s_axis_xchg_tready && !m_axis_xchg_tvalid && !o_mem_ready && !o_req_ready
        && !o_rsp_valid && !o_log_valid);
  a_req_sources :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && o_req_ready |-> i_req.sources != '0 && !i_req.sources[i_instance_id]);
  a_one_write_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_valid && rd_en |-> wr_addr != rd_addr);
`endif

endmodule
