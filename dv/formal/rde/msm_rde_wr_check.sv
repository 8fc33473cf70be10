module msm_rde_wr_check
  import msm_pkg::*;
#(
    parameter int IDS = 4,
    parameter bit INPUT_ASSUMED = 1'b1,
    parameter bit LIVE = 1'b0,
    parameter int STALL = 2,
    parameter int GAP = 2,
    parameter int RESPONSE = IDS,
    parameter int AGE_BOUND = 64,
    parameter int QUIET_BOUND = 64,
    parameter int OWN_BOUND = 32,
    parameter int ID_W = $clog2(IDS),
    parameter int F_CNT_W = $clog2(IDS + 3) + 1
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_wr_valid,
    input logic                     i_wr_ready,
    input wbeat_t                   i_wr,
    input logic   [  TBL_WID_W-1:0] i_awid,
    input logic   [            7:0] i_awlen,
    input logic                     i_awvalid,
    input logic                     i_awready,
    input logic                     i_wlast,
    input logic                     i_wvalid,
    input logic                     i_wready,
    input logic   [  TBL_WID_W-1:0] i_bid,
    input logic   [            1:0] i_bresp,
    input logic                     i_bvalid,
    input logic                     i_bready,
    input logic                     i_idle,
    input logic                     i_alloc,
    input logic   [       ID_W-1:0] i_alloc_id,
    input logic                     i_free_push,
    input logic                     i_free_push_ready,
    input logic   [       ID_W-1:0] i_free_push_id,
    input logic   [    F_CNT_W-1:0] i_free_count,
    input logic   [       ID_W-1:0] i_free_rd_ptr,
    input logic   [       ID_W-1:0] i_free_wr_ptr,
    input logic   [       ID_W-1:0] i_free_mem       [IDS],
    input logic                     i_init_done,
    input logic   [       ID_W-1:0] i_init_id,
    input logic   [ROW_LINES_W-1:0] i_left,
    input logic                     i_bready_r,
    input logic                     i_aw_out_valid,
    input logic   [       ID_W-1:0] i_aw_out_id,
    input logic   [            7:0] i_aw_out_len,
    input logic                     i_aw_spare_valid,
    input logic   [       ID_W-1:0] i_aw_spare_id,
    input logic   [            7:0] i_aw_spare_len,
    input logic                     i_w_out_valid,
    input logic                     i_w_out_last,
    input logic                     i_w_spare_valid,
    input logic                     i_w_spare_last
);

  localparam int COUNT_W = ID_W + 2;
  localparam int AGE_W = $clog2(AGE_BOUND + 2);
  localparam int QUIET_W = $clog2(QUIET_BOUND + 2);
  localparam int OWN_W = $clog2(OWN_BOUND + 2);
  localparam int STALL_W = $clog2(STALL + 2);
  localparam int GAP_W = $clog2(GAP + 2);
  localparam int RESPONSE_W = $clog2(RESPONSE + 2);

  // handshakes
  logic            accept;
  logic            aw_take;
  logic            w_take;
  logic            b_take;
  logic [ID_W-1:0] aw_id;
  logic [ID_W-1:0] b_id;

  assign accept  = i_wr_valid && i_wr_ready;
  assign aw_take = i_awvalid && i_awready;
  assign w_take  = i_wvalid && i_wready;
  assign b_take  = i_bvalid && i_bready;
  assign aw_id   = ID_W'(i_awid);
  assign b_id    = ID_W'(i_bid);

  // input stream: bursts of 1 to 16 beats inside a page, flagged first and
  // last, a beat held until taken
  logic   [ROW_LINES_W-1:0] in_left_r;
  logic                     wr_held_r;
  wbeat_t                   wr_held_data_r;
  logic                     ok_wr_framing;
  logic                     ok_wr_stable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_left_r <= '0;
    end else if (accept) begin
      in_left_r <= in_left_r == '0 ? i_wr.beats - 1'b1 : in_left_r - 1'b1;
    end
    wr_held_r      <= i_rst_n && i_wr_valid && !i_wr_ready;
    wr_held_data_r <= i_wr;
  end

  assign ok_wr_framing = !i_wr_valid
      || (i_wr.first == (in_left_r == '0)
          && i_wr.last == (in_left_r == '0 ? i_wr.beats == ROW_LINES_W'(1)
                                           : in_left_r == ROW_LINES_W'(1))
          && (in_left_r != '0 || (i_wr.beats != '0
                                  && i_wr.beats <= ROW_LINES_W'(MAX_ROW_LINES)
                                  && 7'(i_wr.line[5:0]) + 7'(i_wr.beats) <= 7'(PAGE_LINES))));
  assign ok_wr_stable = !wr_held_r || (i_wr_valid && held_part(i_wr) == held_part(wr_held_data_r));

  // Data, strobes and info reach no control state, so the bounded-return tasks
  // leave them free to keep the model small.
  function automatic wbeat_t held_part(wbeat_t beat);
    held_part = beat;
    if (LIVE) begin
      held_part.info = '0;
      held_part.strb = '0;
      held_part.data = '0;
    end
  endfunction

  // assumed of the optimizer at a lone port, proved of the engine's steering otherwise
  if (INPUT_ASSUMED) begin : g_input_env
    e_wr_framing :
    assume property (@(posedge i_clk) ok_wr_framing);
    e_wr_stable :
    assume property (@(posedge i_clk) ok_wr_stable);
  end else begin : g_input_check
    f_wr_framing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_wr_framing);
    f_wr_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_wr_stable);
  end

  // shadow of every id: handed out, its address on the bus, its data complete,
  // and its length; data order is allocation order
  logic [ IDS-1:0]           issued_r;
  logic [ IDS-1:0]           aw_sent_r;
  logic [ IDS-1:0]           w_done_r;
  logic [ IDS-1:0][     7:0] len_r;
  logic [ IDS-1:0][ID_W-1:0] order_r;
  logic [ID_W-1:0]           order_rd_r;
  logic [  ID_W:0]           order_count_r;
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
        w_count_r <= i_wlast ? '0 : w_count_r + 1'b1;
        if (i_wlast) begin
          w_done_r[w_head] <= 1'b1;
          order_rd_r       <= order_rd_r + 1'b1;
        end
      end
      order_count_r <= order_count_r + (ID_W + 1)'(i_alloc) - (ID_W + 1)'(w_take && i_wlast);
      if (i_alloc) begin
        issued_r[i_alloc_id]                     <= 1'b1;
        aw_sent_r[i_alloc_id]                    <= 1'b0;
        w_done_r[i_alloc_id]                     <= 1'b0;
        len_r[i_alloc_id]                        <= 8'(i_wr.beats - 1'b1);
        order_r[order_rd_r+ID_W'(order_count_r)] <= i_alloc_id;
      end
    end
  end

  // memory: a response only for a burst whose address and data are both in,
  // in any order across ids, held until taken
  logic                 b_held_r;
  logic [TBL_WID_W-1:0] b_held_id_r;
  logic [          1:0] b_held_resp_r;

  always_ff @(posedge i_clk) begin
    b_held_r      <= i_rst_n && i_bvalid && !i_bready;
    b_held_id_r   <= i_bid;
    b_held_resp_r <= i_bresp;
  end

  e_b_legal :
  assume property (@(posedge i_clk)
    !i_bvalid || (i_bid < TBL_WID_W'(IDS) && issued_r[b_id] && aw_sent_r[b_id] && w_done_r[b_id]));
  e_b_stable :
  assume property (@(posedge i_clk)
    !b_held_r || (i_bvalid && i_bid == b_held_id_r && i_bresp == b_held_resp_r));

  // ids counted out of the free list
  logic [COUNT_W-1:0] issued_count;

  always_comb begin
    issued_count = '0;
    for (int id = 0; id < IDS; id++) begin
      issued_count += COUNT_W'(issued_r[id]);
    end
  end

  logic settled_r = 1'b0;

  always_ff @(posedge i_clk) begin
    settled_r <= i_rst_n;
  end

  // Cycles that an id spends in the port's own hands: out, with its address
  // or data not yet on the bus, while no channel is stalled by the memory and
  // no beat of the burst under way is missing at the input.
  logic [IDS-1:0][OWN_W-1:0] own_r;
  logic                      excused;

  assign excused = (i_awvalid && !i_awready) || (i_wvalid && !i_wready)
                || (in_left_r != '0 && !i_wr_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_r <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (i_alloc && i_alloc_id == ID_W'(id)) begin
          own_r[id] <= '0;
        end else if (issued_r[id] && !(aw_sent_r[id] && w_done_r[id]) && !excused
                     && own_r[id] != OWN_W'(OWN_BOUND + 1)) begin
          own_r[id] <= own_r[id] + 1'b1;
        end
      end
    end
  end

  // properties
  logic ok_alloc_free;
  logic ok_aw_once;
  logic ok_w_last;
  logic ok_return;
  logic ok_free_count;
  logic ok_bready;
  logic ok_idle;
  logic ok_own;

  // an id leaves the free list only while no burst holds it
  assign ok_alloc_free = !i_alloc || !issued_r[i_alloc_id];

  // one address burst per allocation, with the burst's length, so no id is on the bus twice
  assign ok_aw_once = !aw_take || (issued_r[aw_id] && !aw_sent_r[aw_id] && i_awlen == len_r[aw_id]);

  // data beats in allocation order, the last flag on the burst's final beat
  assign ok_w_last = !w_take || (order_count_r != '0 && i_wlast == (w_count_r == len_r[w_head]));

  // every response puts its id back on the free list at once
  assign ok_return = !b_take || (i_free_push && i_free_push_ready && i_free_push_id == b_id);

  // the free count is the pool size less the ids handed out
  assign ok_free_count = i_init_done ? 32'(i_free_count) + 32'(issued_count) == IDS
                                     : issued_r == '0 && 32'(i_free_count) == 32'(i_init_id);

  // responses are never refused once out of reset
  assign ok_bready = !settled_r || i_bready;

  // an idle port has no id out, and once filled its whole pool is free
  assign ok_idle = !i_idle || (issued_r == '0 && (!i_init_done || 32'(i_free_count) == IDS));

  // an id is sent on within a fixed number of cycles of its own
  always_comb begin
    ok_own = 1'b1;
    for (int id = 0; id < IDS; id++) begin
      if (own_r[id] > OWN_W'(OWN_BOUND)) begin
        ok_own = 1'b0;
      end
    end
  end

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
  f_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_idle);
  f_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_own);

  // Helper invariants for the induction. Every issued id waits in the address
  // skid or has its address on the bus; the free list holds exactly the ids not
  // issued; the beats in the data skid continue the oldest unfinished burst.
  logic ok_h_lists;
  logic ok_h_ids;
  logic ok_h_beats;

  // list, skid and framing bookkeeping
  assign ok_h_lists = i_free_count <= F_CNT_W'(IDS)
      && i_free_wr_ptr == i_free_rd_ptr + ID_W'(i_free_count)
      && (!i_aw_spare_valid || i_aw_out_valid) && (!i_w_spare_valid || i_w_out_valid)
      && i_left == in_left_r && 32'(order_count_r) <= IDS
      && (i_init_done || (issued_r == '0 && i_free_rd_ptr == '0 && !i_aw_out_valid
                          && !i_w_out_valid && in_left_r == '0 && order_count_r == '0))
      && (!settled_r || i_bready_r);

  // per id: listed once when free, otherwise in the address skid exactly until its AW
  always_comb begin
    ok_h_ids = 1'b1;
    for (int id = 0; id < IDS; id++) begin
      int listed;
      int in_skid;
      int ordered;

      listed = 0;
      for (int entry = 0; entry < IDS; entry++) begin
        if (ID_W'(entry - 32'(i_free_rd_ptr)) < i_free_count && i_free_mem[entry] == ID_W'(id)) begin
          listed++;
        end
      end
      in_skid = 32'(i_aw_out_valid && i_aw_out_id == ID_W'(id))
              + 32'(i_aw_spare_valid && i_aw_spare_id == ID_W'(id));
      ordered = 0;
      for (int position = 0; position < IDS; position++) begin
        if (32'(position) < 32'(order_count_r) && order_r[order_rd_r+ID_W'(position)] == ID_W'(id)) begin
          ordered++;
        end
      end

      if (i_init_done ? listed != 32'(!issued_r[id]) : listed != 32'(id < 32'(i_init_id))) begin
        ok_h_ids = 1'b0;
      end
      if (!issued_r[id]) begin
        if (in_skid != 0 || ordered != 0) begin
          ok_h_ids = 1'b0;
        end
      end else begin
        if (len_r[id] > 8'(MAX_ROW_LINES - 1) || ordered != 32'(!w_done_r[id])
            || in_skid != 32'(!aw_sent_r[id])
            || (i_aw_out_valid && i_aw_out_id == ID_W'(id) && i_aw_out_len != len_r[id])
            || (i_aw_spare_valid && i_aw_spare_id == ID_W'(id) && i_aw_spare_len != len_r[id])) begin
          ok_h_ids = 1'b0;
        end
      end
    end
  end

  // beats still to come on W equal the data skid plus the beats not yet taken
  // in, and the skid's last flags fall where the burst lengths put them
  always_comb begin
    int            owed;
    int            skid;
    logic [   7:0] index;
    logic [ID_W:0] burst;
    logic          last0;
    logic          last1;

    owed = 0;
    for (int position = 0; position < IDS; position++) begin
      if (32'(position) < 32'(order_count_r)) begin
        owed += 32'(len_r[order_r[order_rd_r+ID_W'(position)]]) + 1;
      end
    end
    skid  = 32'(i_w_out_valid) + 32'(i_w_spare_valid);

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
        && (order_count_r != '0 || (w_count_r == '0 && !i_w_out_valid))
        && (!i_w_out_valid || i_w_out_last == last0)
        && (!i_w_spare_valid || (i_w_spare_last == last1 && (!last0 || order_count_r > 1)))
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
    b_take && b_id == ID_W'(IDS - 1) && issued_r[0] && i_init_done);
  c_reuse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc && i_alloc_id == ID_W'(0) && i_init_done && $past(
      b_take && b_id == ID_W'(0)
  ));

  // Bounded return. The memory takes a waiting AW or W within STALL cycles and
  // answers a burst within RESPONSE cycles of its address and data both being
  // in, and the optimizer leaves gaps of at most GAP cycles inside a burst.
  if (LIVE) begin : g_live
    logic [STALL_W-1:0]                 aw_wait_r;
    logic [STALL_W-1:0]                 w_wait_r;
    logic [  GAP_W-1:0]                 gap_r;
    logic [    IDS-1:0][RESPONSE_W-1:0] response_r;
    logic [    IDS-1:0][     AGE_W-1:0] age_r;
    logic [QUIET_W-1:0]                 quiet_r;
    logic                               ok_age;
    logic                               ok_drain;
    logic                               ok_response;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        aw_wait_r  <= '0;
        w_wait_r   <= '0;
        gap_r      <= '0;
        response_r <= '0;
        age_r      <= '0;
        quiet_r    <= '0;
      end else begin
        aw_wait_r <= i_awvalid && !i_awready ? aw_wait_r + 1'b1 : '0;
        w_wait_r  <= i_wvalid && !i_wready ? w_wait_r + 1'b1 : '0;
        gap_r     <= in_left_r != '0 && !i_wr_valid ? gap_r + 1'b1 : '0;
        for (int id = 0; id < IDS; id++) begin
          if (issued_r[id] && aw_sent_r[id] && w_done_r[id] && !(b_take && b_id == ID_W'(id))) begin
            response_r[id] <= response_r[id] + 1'b1;
          end else begin
            response_r[id] <= '0;
          end
          if (i_alloc && i_alloc_id == ID_W'(id)) begin
            age_r[id] <= '0;
          end else if (issued_r[id] && age_r[id] != AGE_W'(AGE_BOUND + 1)) begin
            age_r[id] <= age_r[id] + 1'b1;
          end
        end
        if (i_wr_valid) begin
          quiet_r <= '0;
        end else if (quiet_r != QUIET_W'(QUIET_BOUND)) begin
          quiet_r <= quiet_r + 1'b1;
        end
      end
    end

    always_comb begin
      ok_age      = 1'b1;
      ok_response = 1'b1;
      for (int id = 0; id < IDS; id++) begin
        if (issued_r[id] && age_r[id] > AGE_W'(AGE_BOUND)) begin
          ok_age = 1'b0;
        end
        if (response_r[id] >= RESPONSE_W'(RESPONSE) && !(i_bvalid && b_id == ID_W'(id))) begin
          ok_response = 1'b0;
        end
      end
    end

    // after QUIET_BOUND cycles with no beat offered the port is idle and its pool full
    assign ok_drain = quiet_r != QUIET_W'(QUIET_BOUND)
                   || (i_idle && i_init_done && 32'(i_free_count) == IDS);

    e_aw_wait :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_awvalid && aw_wait_r >= STALL_W'(STALL)) || i_awready);
    e_w_wait :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_wvalid && w_wait_r >= STALL_W'(STALL)) || i_wready);
    e_response :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) ok_response);
    if (INPUT_ASSUMED) begin : g_gap
      e_gap :
      assume property (@(posedge i_clk) disable iff (!i_rst_n)
        !(in_left_r != '0 && gap_r >= GAP_W'(GAP)) || i_wr_valid);
    end

    f_age :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_age);
    f_drain :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_drain);

    // the bounds are tight
    c_age_bound :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      issued_r[0] && age_r[0] == AGE_W'(AGE_BOUND));
    c_quiet_busy :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      quiet_r == QUIET_W'(QUIET_BOUND - 1) && !(i_idle && i_init_done && 32'(i_free_count) == IDS));
  end

endmodule
