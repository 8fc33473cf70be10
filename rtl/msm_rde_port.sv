module msm_rde_port
  import msm_pkg::*;
#(
    parameter int LANDING_BYTES = LANDING_BYTES_FULL,
    parameter int IDS = TBL_IDS
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_req_valid,
    output logic                     o_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the port field is decoded by the parent
    input  rd_req_t                  i_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [  TBL_ID_W-1:0] m_axi_arid,
    output logic    [    ADDR_W-1:0] m_axi_araddr,
    output logic    [           7:0] m_axi_arlen,
    output logic    [           2:0] m_axi_arsize,
    output logic    [           1:0] m_axi_arburst,
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    input  logic    [  TBL_ID_W-1:0] m_axi_rid,
    input  logic    [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic    [           1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready,
    output logic                     o_beat_valid,
    input  logic                     i_beat_ready,
    output lbeat_t                   o_beat,
    output logic                     o_id_ret,
    output logic                     o_idle
);

  localparam int RING_LINES = LANDING_BYTES / LINE_BYTES;
  localparam logic [LND_LINE_W-1:0] RING_MASK = LND_LINE_W'(RING_LINES - 1);
  localparam int BEAT_Q_DEPTH = 4;
  localparam int BEAT_Q_CNT_W = $clog2(BEAT_Q_DEPTH + 3) + 1;
  localparam int ID_W = $clog2(IDS);

  typedef struct packed {
    logic [LND_SLOT_W-1:0]  slot;
    logic [LND_LINE_W-1:0]  ring;
    logic [ROW_LINES_W-1:0] lines;
  } id_entry_t;

  typedef struct packed {
    logic [ID_W-1:0]        id;
    logic                   last;
    logic                   err;
    logic [LINE_W-1:0]      data;
    logic [LND_SLOT_W-1:0]  slot;
    logic [LND_LINE_W-1:0]  ring;
    logic [ROW_LINES_W-1:0] lines;
  } rbeat_q_t;

  // id free list
  logic            init_done;
  logic            id_return;
  logic            free_valid;
  logic [ID_W-1:0] free_id;
  logic            ids_home;

  // address channel
  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
  } ar_t;

  logic                         ar_load;
  logic                         ar_ready;
  logic                         ar_valid;
  ar_t                          ar_in;
  ar_t                          ar_out;

  // read data path
  logic                         rready_r;
  logic                         r_accept;
  logic      [        ID_W-1:0] r_id;
  logic                         r1_valid_r;
  logic      [        ID_W-1:0] r1_id_r;
  logic                         r1_last_r;
  logic                         r1_err_r;
  logic      [      LINE_W-1:0] r1_data_r;
  id_entry_t                    r1_entry;
  rbeat_q_t                     q_push_data;
  logic                         q_push_ready;
  logic                         q_pop_valid;
  logic                         q_pop;
  rbeat_q_t                     q_head;
  logic      [BEAT_Q_CNT_W-1:0] q_count;
  logic      [BEAT_Q_CNT_W-1:0] q_count_nxt;
  logic      [BEAT_Q_CNT_W-1:0] occupancy_nxt;

  // beat counters per id
  logic      [   RBEAT_IDX_W:0] beat_cnt_r    [IDS];
  logic      [   RBEAT_IDX_W:0] head_cnt;

  // beat output
  logic                         out_valid_r;
  lbeat_t                       out_beat_r;
  logic                         id_ret_r;

  // free list, an id back with the last beat of its burst
  assign id_return = q_pop && q_head.last;

  msm_rde_ids #(
      .IDS(IDS)
  ) u_ids (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_alloc     (ar_load),
      .i_ret_valid (id_return),
      .i_ret_id    (q_head.id),
      .o_init_done (init_done),
      .o_free_valid(free_valid),
      .o_free_id   (free_id),
      .o_home      (ids_home)
  );

  // address channel, a skid keeps arready off the request path
  assign o_req_ready = init_done && free_valid && ar_ready;
  assign ar_load     = i_req_valid && o_req_ready;
  assign ar_in.id    = free_id;
  assign ar_in.addr  = {i_req.line, 6'd0};
  assign ar_in.len   = 8'(i_req.lines - 1'b1);

  msm_skid #(
      .WIDTH($bits(ar_t))
  ) u_ar_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ar_load),
      .o_ready(ar_ready),
      .i_data (ar_in),
      .o_valid(ar_valid),
      .i_ready(m_axi_arready),
      .o_data (ar_out)
  );

  // arvalid and rready are gated so that the port is closed from the first cycle of reset
  assign m_axi_arvalid = ar_valid && i_rst_n;

  assign m_axi_arid    = TBL_ID_W'(ar_out.id);
  assign m_axi_araddr  = ar_out.addr;
  assign m_axi_arlen   = ar_out.len;
  assign m_axi_arsize  = AXI_SIZE_64B;
  assign m_axi_arburst = AXI_BURST_INCR;

  // id table, written at allocation and read as a beat is accepted
  msm_ram_1r1w #(
      .DEPTH(IDS),
      .WIDTH($bits(id_entry_t))
  ) u_id_table (
      .i_clk  (i_clk),
      .i_re   (r_accept),
      .i_raddr(r_id),
      .o_rdata(r1_entry),
      .i_we   (ar_load),
      .i_waddr(free_id),
      .i_wdata({i_req.slot, i_req.ring, i_req.lines})
  );

  // read data capture
  assign m_axi_rready = rready_r && i_rst_n;
  assign r_accept     = m_axi_rvalid && rready_r;
  assign r_id         = ID_W'(m_axi_rid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= r_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_accept) begin
      r1_id_r   <= r_id;
      r1_last_r <= m_axi_rlast;
      r1_err_r  <= m_axi_rresp != AXI_RESP_OKAY;
      r1_data_r <= m_axi_rdata;
    end
  end

  // beat queue; rready is a register, so it drops while two places are still free
  assign q_push_data.id = r1_id_r;
  assign q_push_data.last = r1_last_r;
  assign q_push_data.err = r1_err_r;
  assign q_push_data.data = r1_data_r;
  assign q_push_data.slot = r1_entry.slot;
  assign q_push_data.ring = r1_entry.ring;
  assign q_push_data.lines = r1_entry.lines;

  msm_fifo #(
      .WIDTH($bits(rbeat_q_t)),
      .DEPTH(BEAT_Q_DEPTH)
  ) u_beat_q (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(r1_valid_r),
      .o_push_ready(q_push_ready),
      .i_push_data (q_push_data),
      .o_pop_valid (q_pop_valid),
      .i_pop_ready (q_pop),
      .o_pop_data  (q_head),
      .o_count     (q_count)
  );

  assign q_pop         = q_pop_valid && (!out_valid_r || i_beat_ready);
  assign q_count_nxt   = q_count + BEAT_Q_CNT_W'(r1_valid_r) - BEAT_Q_CNT_W'(q_pop);
  assign occupancy_nxt = q_count_nxt + BEAT_Q_CNT_W'(r_accept);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r <= 1'b0;
    end else begin
      rready_r <= occupancy_nxt <= BEAT_Q_CNT_W'(BEAT_Q_DEPTH - 2);
    end
  end

  // beat number within the burst
  assign head_cnt = beat_cnt_r[q_head.id];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        beat_cnt_r[id] <= '0;
      end
    end else if (q_pop) begin
      beat_cnt_r[q_head.id] <= q_head.last ? '0 : head_cnt + 1'b1;
    end
  end

  // beat to the landing buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      id_ret_r    <= 1'b0;
    end else begin
      if (q_pop) begin
        out_valid_r <= 1'b1;
      end else if (i_beat_ready) begin
        out_valid_r <= 1'b0;
      end
      id_ret_r <= q_pop && q_head.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (q_pop) begin
      out_beat_r.slot <= q_head.slot;
      out_beat_r.ring <= (q_head.ring + LND_LINE_W'(head_cnt)) & RING_MASK;
      out_beat_r.last <= q_head.last;
      out_beat_r.err  <= q_head.err;
      out_beat_r.data <= q_head.data;
    end
  end

  assign o_beat_valid = out_valid_r;
  assign o_beat = out_beat_r;
  assign o_id_ret = id_ret_r;

  assign o_idle = ids_home && !ar_valid && !r1_valid_r && !q_pop_valid && !out_valid_r;

`ifndef SYNTHESIS
  localparam int RETURN_BOUND = 4;

  logic [IDS-1:0] outstanding_r;
  logic [IDS-1:0] rlast_taken_r;
  logic [    2:0] return_wait_r [IDS];
  logic [IDS-1:0] return_late;

  // ready cycles of the landing buffer between an id's RLAST and its return
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      rlast_taken_r <= '0;
      for (int id = 0; id < IDS; id++) begin
        return_wait_r[id] <= '0;
      end
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (rlast_taken_r[id] && i_beat_ready && return_wait_r[id] != '1) begin
          return_wait_r[id] <= return_wait_r[id] + 1'b1;
        end
      end
      if (r_accept && m_axi_rlast) begin
        rlast_taken_r[r_id] <= 1'b1;
      end
      if (ar_load) begin
        outstanding_r[free_id] <= 1'b1;
      end
      if (q_pop && q_head.last) begin
        outstanding_r[q_head.id] <= 1'b0;
        rlast_taken_r[q_head.id] <= 1'b0;
        return_wait_r[q_head.id] <= '0;
      end
    end
  end

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      return_late[id] = return_wait_r[id] > 3'(RETURN_BOUND);
    end
  end

  a_beat_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_pop |-> outstanding_r[q_head.id]);
  a_beat_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    q_pop |-> (q_head.last == (ROW_LINES_W'(head_cnt) == q_head.lines - 1'b1)));
  a_ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_load |-> 7'(i_req.line[5:0]) + 7'(i_req.lines) <= 7'(PAGE_LINES));
  a_ar_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_load |-> i_req.lines != '0 && i_req.lines <= ROW_LINES_W'(MAX_ROW_LINES));
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));
  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      o_beat
  ));
  a_closed_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !m_axi_arvalid && !m_axi_rready);
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r1_valid_r |-> q_push_ready);
  a_beat_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_accept |-> outstanding_r[r_id]);
  a_return_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) return_late == '0);

  c_id_pool_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) init_done && !free_valid);
  c_err_last_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    q_pop && q_head.last && q_head.err && head_cnt != '0);
`endif

endmodule
