module msm_rde_wr_formal
  import msm_pkg::*;
#(
    parameter int IDS = 4
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_wr_valid,
    input wbeat_t                 i_wr,
    input logic                   m_axi_awready,
    input logic                   m_axi_wready,
    input logic   [TBL_WID_W-1:0] m_axi_bid,
    input logic   [          1:0] m_axi_bresp,
    input logic                   m_axi_bvalid
);

  localparam int ID_W = $clog2(IDS);
  localparam int COUNT_W = ID_W + 2;
  localparam int BEATS_W = ROW_LINES_W + 3;

  logic                   wr_ready;
  logic [  TBL_WID_W-1:0] awid;
  logic [     ADDR_W-1:0] awaddr;
  logic [            7:0] awlen;
  logic [            2:0] awsize;
  logic [            1:0] awburst;
  logic                   awvalid;
  logic [ AXI_DATA_W-1:0] wdata;
  logic [ AXI_STRB_W-1:0] wstrb;
  logic                   wlast;
  logic                   wvalid;
  logic                   bready;
  logic                   done;
  logic                   err;
  logic [  WR_INFO_W-1:0] info;
  logic                   idle;

  msm_rde_wr #(
      .IDS(IDS)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_valid   (i_wr_valid),
      .o_wr_ready   (wr_ready),
      .i_wr         (i_wr),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (bready),
      .o_done       (done),
      .o_err        (err),
      .o_info       (info),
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
  logic            accept;
  logic            alloc;
  logic            aw_take;
  logic            w_take;
  logic            b_take;
  logic [ID_W-1:0] alloc_id;
  logic [ID_W-1:0] aw_id;
  logic [ID_W-1:0] b_id;

  assign accept   = i_wr_valid && wr_ready;
  assign alloc    = u_dut.alloc;
  assign alloc_id = u_dut.free_id;
  assign aw_take  = awvalid && m_axi_awready;
  assign w_take   = wvalid && m_axi_wready;
  assign b_take   = m_axi_bvalid && bready;
  assign aw_id    = ID_W'(awid);
  assign b_id     = ID_W'(m_axi_bid);

  // optimizer: bursts of 1 to 16 beats inside a page, flagged first and last,
  // a beat held until taken
  logic [ROW_LINES_W-1:0] in_left_r;
  logic                   wr_held_r;
  wbeat_t                 wr_held_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_left_r <= '0;
    end else if (accept) begin
      in_left_r <= in_left_r == '0 ? i_wr.beats - 1'b1 : in_left_r - 1'b1;
    end
    wr_held_r      <= i_rst_n && i_wr_valid && !wr_ready;
    wr_held_data_r <= i_wr;
  end

  e_wr_framing :
  assume property (@(posedge i_clk)
    !i_wr_valid || (i_wr.first == (in_left_r == '0)
                    && i_wr.last == (in_left_r == '0 ? i_wr.beats == ROW_LINES_W'(1)
                                                     : in_left_r == ROW_LINES_W'(1))
                    && (in_left_r != '0 || (i_wr.beats != '0
                                            && i_wr.beats <= ROW_LINES_W'(MAX_ROW_LINES)
                                            && 7'(i_wr.line[5:0]) + 7'(i_wr.beats)
                                               <= 7'(PAGE_LINES)))));
  e_wr_stable :
  assume property (@(posedge i_clk) !wr_held_r || (i_wr_valid && i_wr == wr_held_data_r));

  // shadow of every id: handed out, its address on the bus, its data complete,
  // and its length; data order is allocation order
  logic [IDS-1:0]            issued_r;
  logic [IDS-1:0]            aw_sent_r;
  logic [IDS-1:0]            w_done_r;
  logic [IDS-1:0][      7:0] len_r;
  logic [IDS-1:0][ ID_W-1:0] order_r;
  logic [ID_W-1:0]           order_rd_r;
  logic [ID_W:0]             order_count_r;
  logic [     7:0]           w_count_r;
  logic [ID_W-1:0]           w_head;

  assign w_head = order_r[order_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r      <= '0;
      aw_sent_r     <= '0;
      w_done_r      <= '0;
      order_rd_r    <= '0;
      order_count_r <= '0;
      w_count_r     <= '0;
    end else begin
      if (b_take) begin
        issued_r[b_id] <= 1'b0;
      end
      if (aw_take) begin
        aw_sent_r[aw_id] <= 1'b1;
      end
      if (w_take) begin
        w_count_r <= wlast ? '0 : w_count_r + 1'b1;
        if (wlast) begin
          w_done_r[w_head] <= 1'b1;
          order_rd_r       <= order_rd_r + 1'b1;
        end
      end
      order_count_r <= order_count_r + (ID_W + 1)'(alloc) - (ID_W + 1)'(w_take && wlast);
      if (alloc) begin
        issued_r[alloc_id]                       <= 1'b1;
        aw_sent_r[alloc_id]                      <= 1'b0;
        w_done_r[alloc_id]                       <= 1'b0;
        len_r[alloc_id]                          <= 8'(i_wr.beats - 1'b1);
        order_r[order_rd_r+ID_W'(order_count_r)] <= alloc_id;
      end
    end
  end

  // memory: a response only for a burst whose address and data are both in,
  // in any order across ids, held until taken
  logic                 b_held_r;
  logic [TBL_WID_W-1:0] b_held_id_r;
  logic [          1:0] b_held_resp_r;

  always_ff @(posedge i_clk) begin
    b_held_r      <= i_rst_n && m_axi_bvalid && !bready;
    b_held_id_r   <= m_axi_bid;
    b_held_resp_r <= m_axi_bresp;
  end

  e_b_legal :
  assume property (@(posedge i_clk)
    !m_axi_bvalid || (m_axi_bid < TBL_WID_W'(IDS) && issued_r[b_id] && aw_sent_r[b_id]
                      && w_done_r[b_id]));
  e_b_stable :
  assume property (@(posedge i_clk)
    !b_held_r || (m_axi_bvalid && m_axi_bid == b_held_id_r && m_axi_bresp == b_held_resp_r));

  // ids counted out of the free list
  logic [COUNT_W-1:0] issued_count;

  always_comb begin
    issued_count = '0;
    for (int id = 0; id < IDS; id++) begin
      issued_count += COUNT_W'(issued_r[id]);
    end
  end

  // properties
  logic ok_alloc_free;
  logic ok_aw_once;
  logic ok_w_last;
  logic ok_return;
  logic ok_free_count;
  logic ok_bready;

  // an id leaves the free list only while no burst holds it
  assign ok_alloc_free = !alloc || !issued_r[alloc_id];

  // one address burst per allocation, with the burst's length, so no id is on the bus twice
  assign ok_aw_once = !aw_take || (issued_r[aw_id] && !aw_sent_r[aw_id] && awlen == len_r[aw_id]);

  // data beats in allocation order, the last flag on the burst's final beat
  assign ok_w_last = !w_take || (order_count_r != '0 && wlast == (w_count_r == len_r[w_head]));

  // every response puts its id back on the free list at once
  assign ok_return = !b_take || (u_dut.free_push && u_dut.free_push_ready
                                 && u_dut.free_push_id == b_id);

  // the free count is the pool size less the ids handed out
  assign ok_free_count = u_dut.init_done_r
      ? 32'(u_dut.free_count) + 32'(issued_count) == IDS
      : issued_r == '0 && 32'(u_dut.free_count) == 32'(u_dut.init_id_r);

  // responses are never refused once out of reset
  logic settled_r = 1'b0;

  always_ff @(posedge i_clk) begin
    settled_r <= i_rst_n;
  end

  assign ok_bready = !settled_r || bready;

  f_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_alloc_free);
  f_aw_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_aw_once);
  f_w_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_w_last);
  f_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_return);
  f_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_free_count);
  f_bready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_bready);

  // Helper invariants for the induction. Every issued id waits in the address
  // skid or has its address on the bus; the free list holds exactly the ids not
  // issued; the beats in the data skid continue the oldest unfinished burst.
  localparam int F_CNT_W = $clog2(IDS + 3) + 1;
  localparam int W_LAST_BIT = 1 + AXI_STRB_W + LINE_W - 1;

  typedef struct packed {
    logic [ID_W-1:0]        id;
    logic [LINE_ADDR_W-1:0] line;
    logic [7:0]             len;
  } aw_word_t;

  logic     [   ID_W-1:0] free_rd_ptr;
  logic     [   ID_W-1:0] free_wr_ptr;
  logic     [F_CNT_W-1:0] free_cnt;
  aw_word_t               aw_out;
  aw_word_t               aw_spare;
  logic                   aw_out_valid;
  logic                   aw_spare_valid;
  logic                   w_out_valid;
  logic                   w_spare_valid;
  logic                   w_out_last;
  logic                   w_spare_last;

  assign free_rd_ptr    = u_dut.u_free.g_flops.rd_ptr_r;
  assign free_wr_ptr    = u_dut.u_free.g_flops.wr_ptr_r;
  assign free_cnt       = u_dut.u_free.g_flops.count_r;
  assign aw_out         = aw_word_t'(u_dut.u_aw_skid.out_data_r);
  assign aw_spare       = aw_word_t'(u_dut.u_aw_skid.spare_data_r);
  assign aw_out_valid   = u_dut.u_aw_skid.out_valid_r;
  assign aw_spare_valid = u_dut.u_aw_skid.spare_valid_r;
  assign w_out_valid    = u_dut.u_w_skid.out_valid_r;
  assign w_spare_valid  = u_dut.u_w_skid.spare_valid_r;
  assign w_out_last     = u_dut.u_w_skid.out_data_r[W_LAST_BIT];
  assign w_spare_last   = u_dut.u_w_skid.spare_data_r[W_LAST_BIT];

  logic ok_h_lists;
  logic ok_h_ids;
  logic ok_h_beats;

  // list, skid and framing bookkeeping
  assign ok_h_lists = free_cnt <= F_CNT_W'(IDS) && free_wr_ptr == free_rd_ptr + ID_W'(free_cnt)
      && (!aw_spare_valid || aw_out_valid) && (!w_spare_valid || w_out_valid)
      && u_dut.left_r == in_left_r && 32'(order_count_r) <= IDS
      && (u_dut.init_done_r || (issued_r == '0 && free_rd_ptr == '0 && !aw_out_valid
                                && !w_out_valid && in_left_r == '0 && order_count_r == '0))
      && (!settled_r || u_dut.bready_r);

  // per id: listed once when free, otherwise in the address skid exactly until its AW
  always_comb begin
    ok_h_ids = 1'b1;
    for (int id = 0; id < IDS; id++) begin
      int listed;
      int in_skid;
      int ordered;

      listed = 0;
      for (int entry = 0; entry < IDS; entry++) begin
        if (ID_W'(entry - 32'(free_rd_ptr)) < free_cnt
            && u_dut.u_free.g_flops.mem_r[entry] == ID_W'(id)) begin
          listed++;
        end
      end
      in_skid = 32'(aw_out_valid && aw_out.id == ID_W'(id))
              + 32'(aw_spare_valid && aw_spare.id == ID_W'(id));
      ordered = 0;
      for (int position = 0; position < IDS; position++) begin
        if (32'(position) < 32'(order_count_r) && order_r[order_rd_r+ID_W'(position)] == ID_W'(id)) begin
          ordered++;
        end
      end

      if (u_dut.init_done_r ? listed != 32'(!issued_r[id])
                            : listed != 32'(id < 32'(u_dut.init_id_r))) begin
        ok_h_ids = 1'b0;
      end
      if (!issued_r[id]) begin
        if (in_skid != 0 || ordered != 0) begin
          ok_h_ids = 1'b0;
        end
      end else begin
        if (len_r[id] > 8'(MAX_ROW_LINES - 1) || ordered != 32'(!w_done_r[id])
            || in_skid != 32'(!aw_sent_r[id])
            || (aw_out_valid && aw_out.id == ID_W'(id) && aw_out.len != len_r[id])
            || (aw_spare_valid && aw_spare.id == ID_W'(id) && aw_spare.len != len_r[id])) begin
          ok_h_ids = 1'b0;
        end
      end
    end
  end

  // beats still to come on W equal the data skid plus the beats not yet taken
  // in, and the skid's last flags fall where the burst lengths put them
  always_comb begin
    int       owed;
    int       skid;
    logic [7:0] index;
    logic [ID_W:0] burst;
    logic       last0;
    logic       last1;

    owed = 0;
    for (int position = 0; position < IDS; position++) begin
      if (32'(position) < 32'(order_count_r)) begin
        owed += 32'(len_r[order_r[order_rd_r+ID_W'(position)]]) + 1;
      end
    end
    skid  = 32'(w_out_valid) + 32'(w_spare_valid);

    index = w_count_r;
    burst = '0;
    last0 = index == len_r[order_r[order_rd_r]];
    if (last0) begin
      burst = (ID_W + 1)'(1);
      index = '0;
    end else begin
      index = index + 1'b1;
    end
    last1 = index == len_r[order_r[order_rd_r+ID_W'(burst)]];

    ok_h_beats = owed == 32'(w_count_r) + skid + 32'(in_left_r)
        && (order_count_r != '0 || (w_count_r == '0 && !w_out_valid))
        && (!w_out_valid || w_out_last == last0)
        && (!w_spare_valid || (w_spare_last == last1 && (!last0 || order_count_r > 1)))
        && (order_count_r == '0 || w_count_r <= len_r[order_r[order_rd_r]])
        && (order_count_r == '0 ? in_left_r == '0
                                : 8'(in_left_r) <= len_r[order_r[order_rd_r+ID_W'(order_count_r-1'b1)]]);
  end

  always_comb begin
    if (i_rst_n) begin
      h_lists : assert (ok_h_lists);
      h_ids : assert (ok_h_ids);
      h_beats : assert (ok_h_beats);
    end
  end

  // reachability
  c_all_out :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) issued_r == '1 && aw_sent_r == '1);
  c_out_of_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    b_take && b_id == ID_W'(IDS - 1) && issued_r[0] && u_dut.init_done_r);
  c_reuse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc && alloc_id == ID_W'(0) && u_dut.init_done_r && $past(b_take && b_id == ID_W'(0)));

endmodule
