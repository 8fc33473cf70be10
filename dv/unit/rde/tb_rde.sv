module tb_rde;
  import msm_pkg::*;

  parameter int LANDING_BYTES = LANDING_BYTES_FULL;

  localparam int RING_LINES = LANDING_BYTES / LINE_BYTES;
  localparam int SLOTS = RING_LINES / 4;
  localparam int ROWS = 700;
  localparam int WATCHDOG = 400000;

  typedef struct {
    rd_req_t    req;
    logic [1:0] resp[MAX_ROW_LINES];
  } request_t;

  typedef struct {
    int row;
    int sent;
  } burst_t;

  logic                  clk;
  logic                  rst_n;
  logic                  req_valid;
  logic                  req_ready;
  rd_req_t               req;
  logic [  TBL_ID_W-1:0] arid;
  logic [    ADDR_W-1:0] araddr;
  logic [           7:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  arvalid;
  logic                  arready;
  logic [  TBL_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready;
  logic                  beat_valid;
  logic                  beat_ready;
  lbeat_t                beat;
  logic                  id_ret;
  logic                  idle;

  msm_rde_port #(
      .LANDING_BYTES(LANDING_BYTES)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_req_valid  (req_valid),
      .o_req_ready  (req_ready),
      .i_req        (req),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .o_beat_valid (beat_valid),
      .i_beat_ready (beat_ready),
      .o_beat       (beat),
      .o_id_ret     (id_ret),
      .o_idle       (idle)
  );

  // write channels, through the whole engine with its read side idle
  localparam int WBURSTS = 1400;
  localparam int HOLD_BURSTS = 90;
  localparam int RATE_START = 1100;
  localparam int MODE_HOLD = 0;
  localparam int MODE_RANDOM = 1;
  localparam int MODE_FAST = 2;

  typedef struct {
    int                     port;
    logic [LINE_ADDR_W-1:0] line;
    int                     beats;
    logic [WR_INFO_W-1:0]   info;
    logic [AXI_STRB_W-1:0]  strb[MAX_ROW_LINES];
  } wburst_t;

  logic                  wr_valid;
  logic                  wr_ready;
  wbeat_t                wr;
  logic [ TBL_WID_W-1:0] awid      [TBL_PORTS];
  logic [    ADDR_W-1:0] awaddr    [TBL_PORTS];
  logic [           7:0] awlen     [TBL_PORTS];
  logic [           2:0] awsize    [TBL_PORTS];
  logic [           1:0] awburst   [TBL_PORTS];
  logic [ TBL_PORTS-1:0] awvalid;
  logic [ TBL_PORTS-1:0] awready;
  logic [AXI_DATA_W-1:0] wdata     [TBL_PORTS];
  logic [AXI_STRB_W-1:0] wstrb     [TBL_PORTS];
  logic [ TBL_PORTS-1:0] wlast;
  logic [ TBL_PORTS-1:0] wvalid;
  logic [ TBL_PORTS-1:0] wready;
  logic [ TBL_WID_W-1:0] bid       [TBL_PORTS];
  logic [           1:0] bresp     [TBL_PORTS];
  logic [ TBL_PORTS-1:0] bvalid;
  logic [ TBL_PORTS-1:0] bready;
  logic [ TBL_PORTS-1:0] wr_done;
  logic [ TBL_PORTS-1:0] wr_err;
  logic [ WR_INFO_W-1:0] wr_info   [TBL_PORTS];
  logic                  engine_idle;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  TBL_ID_W-1:0] idle_arid [TBL_PORTS];
  logic [    ADDR_W-1:0] idle_araddr[TBL_PORTS];
  logic [           7:0] idle_arlen[TBL_PORTS];
  logic [           2:0] idle_arsize[TBL_PORTS];
  logic [           1:0] idle_arburst[TBL_PORTS];
  logic [ TBL_PORTS-1:0] idle_arvalid;
  logic [ TBL_PORTS-1:0] idle_rready;
  logic                  idle_rd_ready;
  logic [ TBL_PORTS-1:0] idle_beat_valid;
  lbeat_t                idle_beat [TBL_PORTS];
  logic [ TBL_PORTS-1:0] idle_id_ret;
  logic [           9:0] idle_latency;
  /* verilator lint_on UNUSEDSIGNAL */

  msm_rde #(
      .LANDING_BYTES(LANDING_BYTES)
  ) engine (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rd_valid    (1'b0),
      .o_rd_ready    (idle_rd_ready),
      .i_rd          ('0),
      .i_wr_valid    (wr_valid),
      .o_wr_ready    (wr_ready),
      .i_wr          (wr),
      .m_axi0_arid   (idle_arid[0]),
      .m_axi0_araddr (idle_araddr[0]),
      .m_axi0_arlen  (idle_arlen[0]),
      .m_axi0_arsize (idle_arsize[0]),
      .m_axi0_arburst(idle_arburst[0]),
      .m_axi0_arvalid(idle_arvalid[0]),
      .m_axi0_arready(1'b0),
      .m_axi0_rid    ('0),
      .m_axi0_rdata  ('0),
      .m_axi0_rresp  ('0),
      .m_axi0_rlast  (1'b0),
      .m_axi0_rvalid (1'b0),
      .m_axi0_rready (idle_rready[0]),
      .m_axi0_awid   (awid[0]),
      .m_axi0_awaddr (awaddr[0]),
      .m_axi0_awlen  (awlen[0]),
      .m_axi0_awsize (awsize[0]),
      .m_axi0_awburst(awburst[0]),
      .m_axi0_awvalid(awvalid[0]),
      .m_axi0_awready(awready[0]),
      .m_axi0_wdata  (wdata[0]),
      .m_axi0_wstrb  (wstrb[0]),
      .m_axi0_wlast  (wlast[0]),
      .m_axi0_wvalid (wvalid[0]),
      .m_axi0_wready (wready[0]),
      .m_axi0_bid    (bid[0]),
      .m_axi0_bresp  (bresp[0]),
      .m_axi0_bvalid (bvalid[0]),
      .m_axi0_bready (bready[0]),
      .m_axi1_arid   (idle_arid[1]),
      .m_axi1_araddr (idle_araddr[1]),
      .m_axi1_arlen  (idle_arlen[1]),
      .m_axi1_arsize (idle_arsize[1]),
      .m_axi1_arburst(idle_arburst[1]),
      .m_axi1_arvalid(idle_arvalid[1]),
      .m_axi1_arready(1'b0),
      .m_axi1_rid    ('0),
      .m_axi1_rdata  ('0),
      .m_axi1_rresp  ('0),
      .m_axi1_rlast  (1'b0),
      .m_axi1_rvalid (1'b0),
      .m_axi1_rready (idle_rready[1]),
      .m_axi1_awid   (awid[1]),
      .m_axi1_awaddr (awaddr[1]),
      .m_axi1_awlen  (awlen[1]),
      .m_axi1_awsize (awsize[1]),
      .m_axi1_awburst(awburst[1]),
      .m_axi1_awvalid(awvalid[1]),
      .m_axi1_awready(awready[1]),
      .m_axi1_wdata  (wdata[1]),
      .m_axi1_wstrb  (wstrb[1]),
      .m_axi1_wlast  (wlast[1]),
      .m_axi1_wvalid (wvalid[1]),
      .m_axi1_wready (wready[1]),
      .m_axi1_bid    (bid[1]),
      .m_axi1_bresp  (bresp[1]),
      .m_axi1_bvalid (bvalid[1]),
      .m_axi1_bready (bready[1]),
      .o_beat_valid  (idle_beat_valid),
      .i_beat_ready  ('1),
      .o_beat        (idle_beat),
      .o_id_ret      (idle_id_ret),
      .o_wr_done     (wr_done),
      .o_wr_err      (wr_err),
      .o_wr_info     (wr_info),
      .o_latency     (idle_latency),
      .o_idle        (engine_idle)
  );

  // write scoreboard: bursts in input order, per port in the order they went to the port
  wburst_t           wbursts       [WBURSTS];
  int                port_bursts   [TBL_PORTS][$];
  int                aw_index      [TBL_PORTS];
  int                w_index       [TBL_PORTS];
  int                w_beat        [TBL_PORTS];
  int                id_owner      [TBL_PORTS][TBL_WIDS];
  int                id_uses       [TBL_PORTS][TBL_WIDS];
  bit                aw_seen       [WBURSTS];
  bit                w_seen        [WBURSTS];
  bit                b_sent        [WBURSTS];
  int                done_count    [WBURSTS];
  int                done_expect   [TBL_PORTS][$];
  bit                done_error    [TBL_PORTS][$];
  int                b_burst       [TBL_PORTS];
  int                out_count     [TBL_PORTS];
  int                out_max       [TBL_PORTS];
  int                wmode;
  int                w_next;
  int                w_sent;
  int                w_accepts;
  int                w_errors_sent;
  int                w_done_total;
  int                pool_waits;
  bit                w_finished;
  longint            rate_first;
  longint            rate_last;
  int                rate_beats;

  request_t          rows          [ROWS];
  bit                done          [ROWS];
  int                beats_seen    [ROWS];
  int                slot_owner    [SLOTS];
  burst_t            outstanding   [int];
  int                ar_expect     [$];
  int                next_row;
  int                ar_count;
  int                ret_count;
  int                errors;
  int                empty_cycles;
  bit                hold;
  int                r_id;
  longint            cycle;

  initial clk = 1'b0;
  always #5 clk = !clk;

  function automatic logic [LINE_W-1:0] pattern(int row, int index);
    return {8{64'(row) << 32 | 64'(rows[row].req.line + LINE_ADDR_W'(index))}};
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("error at cycle %0d: %s", cycle, message);
  endtask

  // rows with random placement inside a page, every fourth with an error on one beat
  task automatic make_rows();
    for (int n = 0; n < ROWS; n++) begin
      int lines;
      int offset;
      lines = $urandom_range(1, MAX_ROW_LINES);
      offset = $urandom_range(0, PAGE_LINES - lines);
      rows[n].req.slot = LND_SLOT_W'(n % SLOTS);
      rows[n].req.ring = LND_LINE_W'($urandom_range(0, RING_LINES - 1));
      rows[n].req.line = (LINE_ADDR_W'($urandom) << 6) | LINE_ADDR_W'(offset);
      rows[n].req.lines = ROW_LINES_W'(lines);
      rows[n].req.port = 1'b0;
      for (int b = 0; b < MAX_ROW_LINES; b++) rows[n].resp[b] = AXI_RESP_OKAY;
      if (n % 4 == 3) begin
        rows[n].resp[n % 8 == 3 ? lines - 1 : $urandom_range(0, lines - 1)] =
            $urandom_range(0, 1) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      end
    end
  endtask

  // request side: a row goes out once the earlier user of its slot has landed
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      next_row = 0;
    end else begin
      if (req_valid && req_ready) begin
        ar_expect.push_back(next_row);
        slot_owner[int'(req.slot)] = next_row;
        next_row = next_row + 1;
      end
      if (!req_valid || req_ready) begin
        if (next_row < ROWS && (next_row < SLOTS || done[next_row-SLOTS]) && $urandom_range(0, 99) < 90) begin
          req_valid <= 1'b1;
          req       <= rows[next_row].req;
        end else begin
          req_valid <= 1'b0;
        end
      end
    end
  end

  // address channel: every id must be free when it is used
  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        int row;
        ar_count++;
        if (ar_expect.size() == 0) begin
          fail("address request with no row issued");
        end else begin
          row = ar_expect.pop_front();
          if (outstanding.exists(int'(arid))) fail($sformatf("id %0d reused while outstanding", arid));
          if (araddr != {rows[row].req.line, 6'd0}) fail($sformatf("row %0d address %h", row, araddr));
          if (int'(arlen) != int'(rows[row].req.lines) - 1) fail($sformatf("row %0d length %0d", row, arlen));
          if (arsize != AXI_SIZE_64B || arburst != AXI_BURST_INCR) fail("burst size or type");
          outstanding[int'(arid)] = '{row: row, sent: 0};
        end
      end
      arready <= $urandom_range(0, 99) < 80;
    end
  end

  // read data: while held nothing returns, then beats of random ids interleave
  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
    end else begin
      if (rvalid && rready) begin
        outstanding[r_id].sent++;
        if (rlast) outstanding.delete(r_id);
        end
      if (!rvalid || rready) begin
        if (!hold && outstanding.size() != 0 && $urandom_range(0, 99) < 85) begin
          int pick;
          int id;
          pick = $urandom_range(0, outstanding.size() - 1);
          void'(outstanding.first(id));
          for (int k = 0; k < pick; k++) void'(outstanding.next(id));
          r_id = id;
          rvalid <= 1'b1;
          rid    <= TBL_ID_W'(id);
          rdata  <= pattern(outstanding[id].row, outstanding[id].sent);
          rresp  <= rows[outstanding[id].row].resp[outstanding[id].sent];
          rlast  <= outstanding[id].sent == int'(rows[outstanding[id].row].req.lines) - 1;
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  end

  // beats into the landing buffer, in order within each row
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_ready <= 1'b0;
    end else begin
      if (beat_valid && beat_ready) begin
        int row;
        int index;
        row = slot_owner[int'(beat.slot)];
        if (row < 0 || done[row]) begin
          fail($sformatf("beat for slot %0d with no row in flight", beat.slot));
        end else begin
          index = beats_seen[row];
          if (beat.ring != LND_LINE_W'((int'(rows[row].req.ring) + index) % RING_LINES))
            fail($sformatf("row %0d beat %0d ring line %0d", row, index, beat.ring));
          if (beat.data != pattern(row, index)) fail($sformatf("row %0d beat %0d data", row, index));
          if (beat.err != (rows[row].resp[index] != AXI_RESP_OKAY))
            fail($sformatf("row %0d beat %0d error flag %0d", row, index, beat.err));
          if (beat.last != (index == int'(rows[row].req.lines) - 1))
            fail($sformatf("row %0d beat %0d last flag %0d", row, index, beat.last));
          beats_seen[row] = index + 1;
          if (beat.last) done[row] = 1'b1;
        end
      end
      if (id_ret) ret_count++;
      beat_ready <= $urandom_range(0, 99) < 75;
    end
  end

  function automatic logic [LINE_W-1:0] wpattern(int burst, int index);
    return {8{64'(burst) << 32 | 64'(index) << 8 | 64'(wbursts[burst].port)}};
  endfunction

  // the first bursts all go to port 0 so that its pool runs dry; the last ones
  // run with every channel ready to measure the rate
  task automatic make_bursts();
    for (int n = 0; n < WBURSTS; n++) begin
      int beats;
      beats = n < HOLD_BURSTS || $urandom_range(0, 2) == 0 ? 1 : $urandom_range(1, MAX_ROW_LINES);
      wbursts[n].port = n < HOLD_BURSTS ? 0 : $urandom_range(0, 1);
      wbursts[n].beats = beats;
      wbursts[n].line = (LINE_ADDR_W'($urandom) << 6) | LINE_ADDR_W'($urandom_range(0, PAGE_LINES - beats));
      wbursts[n].info = WR_INFO_W'($urandom);
      for (int b = 0; b < MAX_ROW_LINES; b++) begin
        wbursts[n].strb[b] = $urandom_range(0, 3) == 0 ? {$urandom, $urandom} : '1;
      end
    end
  endtask

  // The optimizer side: beats in burst order. Only a first beat carries port,
  // line, beats and info, so the other beats carry noise there.
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
      w_next = 0;
      w_sent = 0;
    end else begin
      if (wr_valid && wr_ready) begin
        w_accepts++;
        if (w_next >= RATE_START) begin
          if (w_next == RATE_START && w_sent == 0) rate_first = cycle;
          rate_last = cycle;
          rate_beats++;
        end
        if (w_sent == 0) port_bursts[wbursts[w_next].port].push_back(w_next);
        w_sent++;
        if (w_sent == wbursts[w_next].beats) begin
          w_next++;
          w_sent = 0;
        end
      end
      if (!wr_valid || wr_ready) begin
        if (w_next < WBURSTS && !(w_next == RATE_START && wmode != MODE_FAST)
            && (wmode == MODE_FAST || $urandom_range(0, 99) < 85)) begin
          wbeat_t beat;
          beat.first = w_sent == 0;
          beat.last  = w_sent == wbursts[w_next].beats - 1;
          beat.strb  = wbursts[w_next].strb[w_sent];
          beat.data  = wpattern(w_next, w_sent);
          if (w_sent == 0) begin
            beat.port  = 1'(wbursts[w_next].port);
            beat.line  = wbursts[w_next].line;
            beat.beats = ROW_LINES_W'(wbursts[w_next].beats);
            beat.info  = wbursts[w_next].info;
          end else begin
            beat.port  = 1'($urandom);
            beat.line  = {$urandom, $urandom};
            beat.beats = ROW_LINES_W'($urandom);
            beat.info  = WR_INFO_W'($urandom);
          end
          wr_valid <= 1'b1;
          wr       <= beat;
        end else begin
          wr_valid <= 1'b0;
        end
      end
    end
  end

  // memory side of each port: AW and W checked against the bursts sent to the
  // port, a response for any burst whose address and data are both in
  for (genvar p = 0; p < TBL_PORTS; p++) begin : g_wport
    always @(posedge clk) begin
      if (!rst_n) begin
        awready[p] <= 1'b0;
        wready[p]  <= 1'b0;
        bvalid[p]  <= 1'b0;
      end else begin
        if (awvalid[p] && awready[p]) begin
          int n;
          if (aw_index[p] >= port_bursts[p].size()) begin
            fail($sformatf("port %0d: write address with no burst sent", p));
          end else begin
            n = port_bursts[p][aw_index[p]];
            aw_index[p]++;
            if (id_owner[p][int'(awid[p])] >= 0)
              fail($sformatf("port %0d: write id %0d reused while outstanding", p, awid[p]));
            if (awaddr[p] != {wbursts[n].line, 6'd0})
              fail($sformatf("burst %0d address %h", n, awaddr[p]));
            if (int'(awlen[p]) != wbursts[n].beats - 1) fail($sformatf("burst %0d length %0d", n, awlen[p]));
            if (awsize[p] != AXI_SIZE_64B || awburst[p] != AXI_BURST_INCR) fail("write burst size or type");
            id_owner[p][int'(awid[p])] = n;
            id_uses[p][int'(awid[p])]++;
            aw_seen[n] = 1'b1;
            out_count[p]++;
            if (out_count[p] > out_max[p]) out_max[p] = out_count[p];
          end
        end
        if (wvalid[p] && wready[p]) begin
          int n;
          if (w_index[p] >= port_bursts[p].size()) begin
            fail($sformatf("port %0d: write data with no burst sent", p));
          end else begin
            n = port_bursts[p][w_index[p]];
            if (wdata[p] != wpattern(n, w_beat[p])) fail($sformatf("burst %0d beat %0d data", n, w_beat[p]));
            if (wstrb[p] != wbursts[n].strb[w_beat[p]]) fail($sformatf("burst %0d beat %0d strobes", n, w_beat[p]));
            if (wlast[p] != (w_beat[p] == wbursts[n].beats - 1))
              fail($sformatf("burst %0d beat %0d last flag %0d", n, w_beat[p], wlast[p]));
            w_beat[p]++;
            if (w_beat[p] == wbursts[n].beats) begin
              w_seen[n] = 1'b1;
              w_beat[p] = 0;
              w_index[p]++;
            end
          end
        end
        if (bvalid[p] && bready[p]) begin
          done_expect[p].push_back(b_burst[p]);
          done_error[p].push_back(bresp[p] == AXI_RESP_SLVERR || bresp[p] == AXI_RESP_DECERR);
          id_owner[p][int'(bid[p])] = -1;
          out_count[p]--;
        end
        if (!bvalid[p] || bready[p]) begin
          int ready_ids[$];
          ready_ids.delete();
          for (int id = 0; id < TBL_WIDS; id++) begin
            int n;
            n = id_owner[p][id];
            if (n >= 0 && !b_sent[n] && w_seen[n]) ready_ids.push_back(id);
          end
          if (wmode != MODE_HOLD && ready_ids.size() != 0
              && (wmode == MODE_FAST || $urandom_range(0, 99) < 60)) begin
            int id;
            int pick;
            pick = $urandom_range(0, 3);
            id = ready_ids[pick == 0 ? 0 : $urandom_range(0, ready_ids.size() - 1)];
            b_burst[p] = id_owner[p][id];
            b_sent[id_owner[p][id]] = 1'b1;
            bvalid[p] <= 1'b1;
            bid[p]    <= TBL_WID_W'(id);
            case ($urandom_range(0, 9))
              0: bresp[p] <= AXI_RESP_SLVERR;
              1: bresp[p] <= AXI_RESP_DECERR;
              2: bresp[p] <= 2'b01;
              default: bresp[p] <= AXI_RESP_OKAY;
            endcase
          end else begin
            bvalid[p] <= 1'b0;
          end
        end
        awready[p] <= wmode == MODE_FAST || $urandom_range(0, 99) < 70;
        wready[p]  <= wmode == MODE_FAST || $urandom_range(0, 99) < 70;
      end
    end

    // completions one cycle after the response, with the burst's info
    always @(posedge clk) begin
      if (rst_n && wr_done[p]) begin
        int n;
        bit err;
        if (done_expect[p].size() == 0) begin
          fail($sformatf("port %0d: write done with no response", p));
        end else begin
          n = done_expect[p].pop_front();
          err = done_error[p].pop_front();
          done_count[n]++;
          w_done_total++;
          if (err) w_errors_sent++;
          if (wr_err[p] != err) fail($sformatf("burst %0d error flag %0d", n, wr_err[p]));
          if (wr_info[p] != wbursts[n].info)
            fail($sformatf("burst %0d info %h, expected %h", n, wr_info[p], wbursts[n].info));
        end
      end
      if (rst_n && !wr_done[p] && wr_err[p]) fail($sformatf("port %0d: error without done", p));
    end
  end

  // write test: pool exhaustion with responses held, random traffic, then the rate
  initial begin
    w_finished = 1'b0;
    wmode = MODE_HOLD;
    w_accepts = 0;
    w_errors_sent = 0;
    w_done_total = 0;
    pool_waits = 0;
    rate_beats = 0;
    for (int p = 0; p < TBL_PORTS; p++) begin
      aw_index[p] = 0;
      w_index[p] = 0;
      w_beat[p] = 0;
      out_count[p] = 0;
      out_max[p] = 0;
      for (int id = 0; id < TBL_WIDS; id++) begin
        id_owner[p][id] = -1;
        id_uses[p][id] = 0;
      end
    end
    foreach (done_count[n]) begin
      done_count[n] = 0;
      aw_seen[n] = 1'b0;
      w_seen[n] = 1'b0;
      b_sent[n] = 1'b0;
    end
    @(posedge rst_n);

    // every id of port 0 out and no response: a first beat for port 0 must wait
    while (out_count[0] < TBL_WIDS && cycle < WATCHDOG) @(posedge clk);
    repeat (4) @(posedge clk);
    repeat (50) begin
      @(posedge clk);
      if (wr_valid && wr.first && !wr.port) begin
        if (wr_ready) fail("write burst taken with every id outstanding");
        else pool_waits++;
      end
      if (engine_idle) fail("engine idle with writes outstanding");
    end
    if (pool_waits == 0) fail("no write burst waited on an empty id pool");
    wmode = MODE_RANDOM;

    while (!(w_next == RATE_START && w_done_total == RATE_START) && cycle < WATCHDOG) @(posedge clk);
    wmode = MODE_FAST;
    while (w_done_total < WBURSTS && cycle < WATCHDOG) @(posedge clk);
    repeat (20) @(posedge clk);

    for (int n = 0; n < WBURSTS; n++) begin
      if (!aw_seen[n] || !w_seen[n]) fail($sformatf("burst %0d address %0d data %0d", n, aw_seen[n], w_seen[n]));
      if (done_count[n] != 1) fail($sformatf("burst %0d completed %0d times", n, done_count[n]));
    end
    for (int p = 0; p < TBL_PORTS; p++) begin
      int unused;
      unused = 0;
      for (int id = 0; id < TBL_WIDS; id++) if (id_uses[p][id] == 0) unused++;
      if (unused != 0) fail($sformatf("port %0d: %0d write ids never used", p, unused));
      if (out_count[p] != 0) fail($sformatf("port %0d: %0d writes still outstanding", p, out_count[p]));
    end
    if (out_max[0] != TBL_WIDS) fail($sformatf("port 0 peaked at %0d writes outstanding", out_max[0]));
    if (w_errors_sent == 0) fail("no write error response");
    if (rate_last - rate_first + 1 > longint'(rate_beats) + 4)
      fail($sformatf("%0d beats took %0d cycles", rate_beats, rate_last - rate_first + 1));
    if (!engine_idle) fail("engine not idle after the last write");
    $display("rde writes: %0d bursts, %0d error responses, %0d held on an empty pool, %0d beats in %0d cycles",
             WBURSTS, w_errors_sent, pool_waits, rate_beats, rate_last - rate_first + 1);
    w_finished = 1'b1;
  end

  always @(posedge clk) cycle++;

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    make_rows();
    make_bursts();
    for (int s = 0; s < SLOTS; s++) slot_owner[s] = -1;
    foreach (done[n]) begin
      done[n] = 1'b0;
      beats_seen[n] = 0;
    end
    hold = 1'b1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // no response returns until every id is out; the port must then stop
    // taking rows with one still waiting
    while (ar_count < TBL_IDS && cycle < WATCHDOG) @(posedge clk);
    repeat (50) begin
      @(posedge clk);
      if (req_ready) fail("row taken with every id outstanding");
      if (req_valid && !req_ready) empty_cycles++;
    end
    if (empty_cycles == 0) fail("no row waited on an empty id pool");
    hold = 1'b0;

    while (!(next_row == ROWS && done[ROWS-1] && ret_count == ROWS && w_finished) && cycle < WATCHDOG)
      @(posedge clk);
    repeat (20) @(posedge clk);
    for (int n = 0; n < ROWS; n++) begin
      if (!done[n]) fail($sformatf("row %0d did not land", n));
    end
    if (ret_count != ROWS) fail($sformatf("%0d ids returned for %0d rows", ret_count, ROWS));
    if (!idle) fail("port not idle after the last row");
    if (cycle >= WATCHDOG) fail("watchdog");
    if (!w_finished) fail("write test did not finish");
    $display("rde port: %0d rows, %0d held while the id pool was empty, %0d cycles: %s", ROWS,
             empty_cycles, cycle, errors == 0 ? "pass" : "FAIL");
    if (errors != 0) $fatal(1, "read engine unit test failed");
    $finish;
  end

endmodule
