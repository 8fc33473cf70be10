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

  always @(posedge clk) cycle++;

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    make_rows();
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

    while (!(next_row == ROWS && done[ROWS-1] && ret_count == ROWS) && cycle < WATCHDOG) @(posedge clk);
    repeat (20) @(posedge clk);
    for (int n = 0; n < ROWS; n++) begin
      if (!done[n]) fail($sformatf("row %0d did not land", n));
    end
    if (ret_count != ROWS) fail($sformatf("%0d ids returned for %0d rows", ret_count, ROWS));
    if (!idle) fail("port not idle after the last row");
    if (cycle >= WATCHDOG) fail("watchdog");
    $display("rde port: %0d rows, %0d held while the id pool was empty, %0d cycles: %s", ROWS,
             empty_cycles, cycle, errors == 0 ? "pass" : "FAIL");
    if (errors != 0) $fatal(1, "read engine port unit test failed");
    $finish;
  end

endmodule
