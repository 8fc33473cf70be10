module msm_rde_port_formal
  import msm_pkg::*;
#(
    parameter int IDS = 8,
    parameter int RETURN_BOUND = 4
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_req_valid,
    input rd_req_t                i_req,
    input logic                   m_axi_arready,
    input logic    [TBL_ID_W-1:0] m_axi_rid,
    input logic    [         1:0] m_axi_rresp,
    input logic                   m_axi_rlast,
    input logic                   m_axi_rvalid,
    input logic                   i_beat_ready
);

  localparam int ID_W = $clog2(IDS);
  localparam int COUNT_W = ID_W + 2;
  localparam int WAIT_W = $clog2(RETURN_BOUND + 2);
  localparam int RING_LINES = LANDING_BYTES_FULL / LINE_BYTES;
  localparam logic [LND_LINE_W-1:0] RING_MASK = LND_LINE_W'(RING_LINES - 1);

  logic                  req_ready;
  logic   [TBL_ID_W-1:0] arid;
  logic   [  ADDR_W-1:0] araddr;
  logic   [         7:0] arlen;
  logic   [         2:0] arsize;
  logic   [         1:0] arburst;
  logic                  arvalid;
  logic                  rready;
  logic                  beat_valid;
  lbeat_t                beat;
  logic                  id_ret;
  logic                  idle;

  msm_rde_port #(
      .IDS(IDS)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_req_valid),
      .o_req_ready  (req_ready),
      .i_req        (i_req),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  ('0),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (rready),
      .o_beat_valid (beat_valid),
      .i_beat_ready (i_beat_ready),
      .o_beat       (beat),
      .o_id_ret     (id_ret),
      .o_idle       (idle)
  );

  // reset in the first cycle only
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  e_reset :
  assume property (@(posedge i_clk) i_rst_n == !first_r);

  // handshakes and the port's own events
  logic            ar_load;
  logic            ar_take;
  logic            r_take;
  logic            pop;
  logic            give_back;
  logic [ID_W-1:0] alloc_id;
  logic [ID_W-1:0] head_id;
  logic [ID_W-1:0] ar_id;
  logic [ID_W-1:0] r_id;

  assign ar_load   = i_req_valid && req_ready;
  assign ar_take   = arvalid && m_axi_arready;
  assign r_take    = m_axi_rvalid && rready;
  assign alloc_id  = u_dut.free_id;
  assign pop       = u_dut.q_pop;
  assign head_id   = u_dut.q_head.id;
  assign give_back = pop && u_dut.q_head.last;
  assign ar_id     = ID_W'(arid);
  assign r_id      = ID_W'(m_axi_rid);

  // shadow of every id: handed out, its burst on the bus, beats left and delivered
  logic [IDS-1:0] issued_r;
  logic [IDS-1:0] sent_r;
  logic [IDS-1:0] open_r;
  logic [IDS-1:0][ROW_LINES_W-1:0] lines_r;
  logic [IDS-1:0][ROW_LINES_W-1:0] left_r;
  logic [IDS-1:0][ROW_LINES_W-1:0] popped_r;
  logic [IDS-1:0][ LND_SLOT_W-1:0] slot_r;
  logic [IDS-1:0][ LND_LINE_W-1:0] ring_r;
  logic [IDS-1:0][     WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= '0;
      sent_r   <= '0;
      open_r   <= '0;
      for (int id = 0; id < IDS; id++) begin
        wait_r[id] <= '0;
      end
    end else begin
      for (int id = 0; id < IDS; id++) begin
        // ready cycles between the last beat on the bus and the return
        if (!open_r[id] && sent_r[id] && i_beat_ready && wait_r[id] <= WAIT_W'(RETURN_BOUND)) begin
          wait_r[id] <= wait_r[id] + 1'b1;
        end
      end
      if (r_take) begin
        left_r[r_id] <= left_r[r_id] - 1'b1;
        if (m_axi_rlast) begin
          open_r[r_id] <= 1'b0;
        end
      end
      if (ar_take) begin
        sent_r[ar_id] <= 1'b1;
        open_r[ar_id] <= 1'b1;
        left_r[ar_id] <= ROW_LINES_W'(arlen) + 1'b1;
      end
      if (pop) begin
        popped_r[head_id] <= popped_r[head_id] + 1'b1;
      end
      if (give_back) begin
        issued_r[head_id] <= 1'b0;
        sent_r[head_id]   <= 1'b0;
        wait_r[head_id]   <= '0;
      end
      if (ar_load) begin
        issued_r[alloc_id] <= 1'b1;
        lines_r[alloc_id]  <= i_req.lines;
        slot_r[alloc_id]   <= i_req.slot;
        ring_r[alloc_id]   <= i_req.ring;
        popped_r[alloc_id] <= '0;
      end
    end
  end

  // scheduler: a request holds until taken, rows of 1 to 16 lines
  logic    req_held_r;
  rd_req_t req_held_data_r;

  always_ff @(posedge i_clk) begin
    req_held_r      <= i_rst_n && i_req_valid && !req_ready;
    req_held_data_r <= i_req;
  end

  e_req_lines :
  assume property (@(posedge i_clk)
    !i_req_valid || (i_req.lines != '0 && i_req.lines <= ROW_LINES_W'(MAX_ROW_LINES)));
  e_req_stable :
  assume property (@(posedge i_clk) !req_held_r || (i_req_valid && i_req == req_held_data_r));

  // memory: beats only for bursts on the bus, in any order across ids, RLAST on
  // the last beat of each, and a beat holds until taken
  logic                r_held_r;
  logic [TBL_ID_W-1:0] r_held_id_r;
  logic                r_held_last_r;
  logic [         1:0] r_held_resp_r;

  always_ff @(posedge i_clk) begin
    r_held_r      <= i_rst_n && m_axi_rvalid && !rready;
    r_held_id_r   <= m_axi_rid;
    r_held_last_r <= m_axi_rlast;
    r_held_resp_r <= m_axi_rresp;
  end

  e_r_legal :
  assume property (@(posedge i_clk)
    !m_axi_rvalid || (m_axi_rid < TBL_ID_W'(IDS) && open_r[r_id]
                      && m_axi_rlast == (left_r[r_id] == ROW_LINES_W'(1))));
  e_r_stable :
  assume property (@(posedge i_clk)
    !r_held_r || (m_axi_rvalid && m_axi_rid == r_held_id_r && m_axi_rlast == r_held_last_r
                  && m_axi_rresp == r_held_resp_r));

  // ids counted out of the free list
  logic [COUNT_W-1:0] issued_count;

  always_comb begin
    issued_count = '0;
    for (int id = 0; id < IDS; id++) begin
      issued_count += COUNT_W'(issued_r[id]);
    end
  end

  // expected landing fields of the beat popped last cycle
  logic                  expect_valid_r;
  logic [LND_SLOT_W-1:0] expect_slot_r;
  logic [LND_LINE_W-1:0] expect_ring_r;
  logic                  expect_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_valid_r <= 1'b0;
    end else begin
      expect_valid_r <= pop;
    end
  end

  always_ff @(posedge i_clk) begin
    expect_slot_r <= slot_r[head_id];
    expect_ring_r <= (ring_r[head_id] + LND_LINE_W'(popped_r[head_id])) & RING_MASK;
    expect_last_r <= popped_r[head_id] == lines_r[head_id] - 1'b1;
  end

  // properties
  logic ok_alloc_free;
  logic ok_ar_once;
  logic ok_pop_known;
  logic ok_return;
  logic ok_free_count;
  logic ok_return_bound;
  logic ok_beat_fields;
  logic ok_no_loss;

  // an id leaves the free list only while no request holds it
  assign ok_alloc_free = !ar_load || !issued_r[alloc_id];

  // one address burst per allocation, with the request's length
  assign ok_ar_once = !ar_take || (issued_r[ar_id] && !sent_r[ar_id]
                                   && arlen == 8'(lines_r[ar_id] - 1'b1));

  // beats belong to a burst on its way, and the last flag marks its final beat
  assign ok_pop_known = !pop || (issued_r[head_id] && sent_r[head_id]
                                 && popped_r[head_id] < lines_r[head_id]
                                 && u_dut.q_head.last == (popped_r[head_id] == lines_r[head_id] - 1'b1));

  // back to the pool once, after RLAST and after the final beat went to the landing buffer
  assign ok_return = !give_back || (issued_r[head_id] && !open_r[head_id]
                                    && popped_r[head_id] == lines_r[head_id] - 1'b1);

  // the free count is the pool size less the ids handed out
  assign ok_free_count = u_dut.u_ids.init_done_r
      ? 32'(u_dut.u_ids.free_count) + 32'(issued_count) == IDS
      : issued_r == '0 && 32'(u_dut.u_ids.free_count) == 32'(u_dut.u_ids.init_id_r);

  // an id whose RLAST was taken returns within RETURN_BOUND cycles of landing-buffer ready
  always_comb begin
    ok_return_bound = 1'b1;
    for (int id = 0; id < IDS; id++) begin
      if (wait_r[id] > WAIT_W'(RETURN_BOUND)) begin
        ok_return_bound = 1'b0;
      end
    end
  end

  // every beat lands in its row's slot, on the next line of the row
  assign ok_beat_fields = !expect_valid_r || (beat_valid && beat.slot == expect_slot_r
                                              && beat.ring == expect_ring_r
                                              && beat.last == expect_last_r);

  // no beat is dropped between the bus and the queue, and no id between the queue and the list
  assign ok_no_loss = (!u_dut.r1_valid_r || u_dut.q_push_ready)
      && (!u_dut.u_ids.free_push || u_dut.u_ids.free_push_ready);

  f_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_alloc_free);
  f_ar_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_ar_once);
  f_pop_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_pop_known);
  f_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_return);
  f_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_free_count);
  f_return_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_return_bound);
  f_beat_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_beat_fields);
  f_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_no_loss);


  // Helper invariants for the induction. Every issued id sits in exactly one place:
  // the address skid, an open burst on the bus, or a last beat between the bus and
  // the free list. The free list holds exactly the ids not issued.
  localparam int Q_DEPTH = 4;
  localparam int Q_PTR_W = 2;
  localparam int Q_CNT_W = $clog2(Q_DEPTH + 3) + 1;
  localparam int F_CNT_W = $clog2(IDS + 3) + 1;

  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
  } ar_word_t;

  typedef struct packed {
    logic [ID_W-1:0]        id;
    logic                   last;
    logic                   err;
    logic [LINE_W-1:0]      data;
    logic [LND_SLOT_W-1:0]  slot;
    logic [LND_LINE_W-1:0]  ring;
    logic [ROW_LINES_W-1:0] lines;
  } beat_word_t;

  logic [ID_W-1:0] free_rd_ptr;
  logic [ID_W-1:0] free_wr_ptr;
  logic [F_CNT_W-1:0] free_cnt;
  logic [Q_PTR_W-1:0] q_rd_ptr;
  logic [Q_PTR_W-1:0] q_wr_ptr;
  logic [Q_CNT_W-1:0] q_cnt;
  ar_word_t skid_out;
  ar_word_t skid_spare;
  logic skid_out_valid;
  logic skid_spare_valid;
  beat_word_t q_word[Q_DEPTH];
  logic [Q_DEPTH-1:0] q_live;

  assign free_rd_ptr      = u_dut.u_ids.u_free.g_flops.rd_ptr_r;
  assign free_wr_ptr      = u_dut.u_ids.u_free.g_flops.wr_ptr_r;
  assign free_cnt         = u_dut.u_ids.u_free.g_flops.count_r;
  assign q_rd_ptr         = u_dut.u_beat_q.g_flops.rd_ptr_r;
  assign q_wr_ptr         = u_dut.u_beat_q.g_flops.wr_ptr_r;
  assign q_cnt            = u_dut.u_beat_q.g_flops.count_r;
  assign skid_out         = ar_word_t'(u_dut.u_ar_skid.out_data_r);
  assign skid_spare       = ar_word_t'(u_dut.u_ar_skid.spare_data_r);
  assign skid_out_valid   = u_dut.u_ar_skid.out_valid_r;
  assign skid_spare_valid = u_dut.u_ar_skid.spare_valid_r;

  for (genvar position = 0; position < Q_DEPTH; position++) begin : g_q_word
    assign q_word[position] = beat_word_t'(u_dut.u_beat_q.g_flops.mem_r[q_rd_ptr+Q_PTR_W'(position)]);
    assign q_live[position] = Q_CNT_W'(position) < q_cnt;
  end

  logic ok_h_lists;
  logic ok_h_ids;
  logic ok_h_entries;
  logic ok_h_wait;

  // queue and free list bookkeeping
  assign ok_h_lists = free_cnt <= F_CNT_W'(IDS) && free_wr_ptr == free_rd_ptr + ID_W'(free_cnt)
      && q_cnt <= Q_CNT_W'(Q_DEPTH) && q_wr_ptr == q_rd_ptr + Q_PTR_W'(q_cnt)
      && 32'(q_cnt) + 32'(u_dut.r1_valid_r) <= 3
      && (!u_dut.rready_r || 32'(q_cnt) + 32'(u_dut.r1_valid_r) <= 2)
      && (u_dut.u_ids.init_done_r || (issued_r == '0 && free_rd_ptr == '0 && !skid_out_valid
                                && !skid_spare_valid && !u_dut.r1_valid_r && q_cnt == '0
                                && !u_dut.out_valid_r && !expect_valid_r))
      && (!expect_valid_r || u_dut.out_valid_r);

  // per id: where it is, and its beat counts
  always_comb begin
    ok_h_ids = 1'b1;
    ok_h_wait = 1'b1;
    for (int id = 0; id < IDS; id++) begin
      int listed;
      int in_skid;
      int in_pipe;
      int lasts;
      int need;
      logic last_newest;
      logic seen_last;

      listed = 0;
      for (int entry = 0; entry < IDS; entry++) begin
        if (ID_W'(entry - 32'(free_rd_ptr)) < free_cnt
            && u_dut.u_ids.u_free.g_flops.mem_r[entry] == ID_W'(id)) begin
          listed++;
        end
      end
      in_skid = 32'(skid_out_valid && skid_out.id == ID_W'(id))
              + 32'(skid_spare_valid && skid_spare.id == ID_W'(id));

      // beats of the id in the queue and the capture stage, oldest first
      in_pipe = 0;
      lasts = 0;
      need = 0;
      seen_last = 1'b0;
      last_newest = 1'b1;
      for (int position = 0; position < Q_DEPTH; position++) begin
        if (q_live[position] && q_word[position].id == ID_W'(id)) begin
          in_pipe++;
          if (seen_last) last_newest = 1'b0;
          if (q_word[position].last) begin
            lasts++;
            seen_last = 1'b1;
            need = position + 1;
          end
          if (q_word[position].slot != slot_r[id] || q_word[position].ring != ring_r[id]
              || q_word[position].lines != lines_r[id]) begin
            ok_h_ids = 1'b0;
          end
        end
      end
      if (u_dut.r1_valid_r && u_dut.r1_id_r == ID_W'(id)) begin
        in_pipe++;
        if (seen_last) last_newest = 1'b0;
        if (u_dut.r1_last_r) begin
          lasts++;
          need = 32'(q_cnt) + 2;
        end
        if (u_dut.r1_entry != {slot_r[id], ring_r[id], lines_r[id]}) begin
          ok_h_ids = 1'b0;
        end
      end

      if (u_dut.u_ids.init_done_r ? listed != 32'(!issued_r[id])
                            : listed != 32'(id < 32'(u_dut.u_ids.init_id_r))) begin
        ok_h_ids = 1'b0;
      end
      if (!issued_r[id]) begin
        if (in_skid != 0 || sent_r[id] || open_r[id] || in_pipe != 0 || wait_r[id] != '0
            || u_dut.beat_cnt_r[id] != '0) begin
          ok_h_ids = 1'b0;
        end
      end else begin
        if (lines_r[id] == '0 || lines_r[id] > ROW_LINES_W'(MAX_ROW_LINES)
            || u_dut.u_id_table.g_flops.mem_r[id] != {slot_r[id], ring_r[id], lines_r[id]}
            || ROW_LINES_W'(u_dut.beat_cnt_r[id]) != popped_r[id]) begin
          ok_h_ids = 1'b0;
        end
        if (!sent_r[id]) begin
          if (in_skid != 1 || open_r[id] || in_pipe != 0 || popped_r[id] != '0 || wait_r[id] != '0
              || (skid_out_valid && skid_out.id == ID_W'(id) && skid_out.len != 8'(lines_r[id] - 1'b1))
              || (skid_spare_valid && skid_spare.id == ID_W'(id)
                  && skid_spare.len != 8'(lines_r[id] - 1'b1))) begin
            ok_h_ids = 1'b0;
          end
        end else if (open_r[id]) begin
          if (in_skid != 0 || lasts != 0 || wait_r[id] != '0 || left_r[id] == '0
              || 32'(left_r[id]) + 32'(popped_r[id]) + in_pipe != 32'(lines_r[id])) begin
            ok_h_ids = 1'b0;
          end
        end else begin
          if (in_skid != 0 || lasts != 1 || !last_newest
              || 32'(popped_r[id]) + in_pipe != 32'(lines_r[id])) begin
            ok_h_ids = 1'b0;
          end
          if (32'(wait_r[id]) + need > RETURN_BOUND) begin
            ok_h_wait = 1'b0;
          end
        end
      end
    end
  end

  // the beat on its way out carries what was expected of it
  assign ok_h_entries = !expect_valid_r || (u_dut.out_beat_r.slot == expect_slot_r
                                            && u_dut.out_beat_r.ring == expect_ring_r
                                            && u_dut.out_beat_r.last == expect_last_r);

  always_comb begin
    if (i_rst_n) begin
      h_lists : assert (ok_h_lists);
      h_ids : assert (ok_h_ids);
      h_wait : assert (ok_h_wait);
      h_entries : assert (ok_h_entries);
    end
  end

  // reachability
  c_all_out :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) issued_r == '1 && open_r == '1);
  c_out_of_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    give_back && head_id == ID_W'(IDS - 1) && issued_r[0]);

endmodule
