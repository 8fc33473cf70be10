module msm_fe_fetch
  import msm_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int BEATS_W = 7,
    parameter int DEPTH_TLIST = 16,
    parameter int DEPTH_OFFSETS = 16,
    parameter int DEPTH_INDICES = 128,
    parameter int DEPTH_WEIGHTS = 128,
    parameter int DEPTH_ROWS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // read requests, one stream per host ID
    input  logic               i_req_valid[NUM_STREAMS],
    output logic               o_req_ready[NUM_STREAMS],
    input  logic [ ADDR_W-1:0] i_req_addr [NUM_STREAMS],
    input  logic [BEATS_W-1:0] i_req_beats[NUM_STREAMS],

    // response beats in request order per stream
    output logic              o_beat_valid[NUM_STREAMS],
    input  logic              i_beat_ready[NUM_STREAMS],
    output logic [LINE_W-1:0] o_beat_data [NUM_STREAMS],
    output logic              o_beat_err  [NUM_STREAMS],

    // host read channels
    output logic [ HOST_ID_W-1:0] m_axi_arid,
    output logic [    ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [ HOST_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    // beats are counted per request by the stream clients, so RLAST is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    output logic o_idle
);

  localparam int STREAM_W = $clog2(NUM_STREAMS);
  localparam int FREE_W = 8;
  localparam int ENTRY_W = LINE_W + 1;

  function automatic int stream_depth(input int stream);
    case (stream)
      0: return DEPTH_TLIST;
      1: return DEPTH_OFFSETS;
      2: return DEPTH_INDICES;
      3: return DEPTH_WEIGHTS;
      default: return DEPTH_ROWS;
    endcase
  endfunction

  typedef struct packed {
    logic [HOST_ID_W-1:0] id;
    logic [ADDR_W-1:0]    addr;
    logic [7:0]           len;
  } ar_t;

  logic                   found;
  logic                   ar_ready;
  ar_t                    ar_in;
  ar_t                    ar_out;
  logic                   rready_r;
  logic                   r1_valid_r;
  logic [  HOST_ID_W-1:0] r1_id_r;
  logic                   r1_err_r;
  logic [     LINE_W-1:0] r1_data_r;
  logic [   STREAM_W-1:0] rr_r;
  logic [     FREE_W-1:0] free_r     [NUM_STREAMS];

  logic [NUM_STREAMS-1:0] eligible;
  logic [NUM_STREAMS-1:0] grant;
  logic [NUM_STREAMS-1:0] pick;
  logic [     ADDR_W-7:0] pick_line;
  logic [    BEATS_W-1:0] pick_beats;
  logic                   ar_load;
  logic [   STREAM_W-1:0] grant_id;
  logic [NUM_STREAMS-1:0] push;
  logic [NUM_STREAMS-1:0] push_ready;
  logic [NUM_STREAMS-1:0] pop;
  logic [NUM_STREAMS-1:0] full_free;

  // streams that may issue: the whole response must fit in the buffer
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      eligible[s] = i_req_valid[s] && FREE_W'(i_req_beats[s]) <= free_r[s];
    end
  end

  // round-robin grant; the stream count need not be a power of two, so every stream
  // is compared with each turn and indexed only by constants
  always_comb begin
    pick     = '0;
    grant_id = '0;
    found    = 1'b0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      logic [STREAM_W:0] sum;
      logic [STREAM_W:0] turn;
      sum  = (STREAM_W + 1)'(rr_r) + (STREAM_W + 1)'(k);
      turn = sum >= (STREAM_W + 1)'(NUM_STREAMS) ? sum - (STREAM_W + 1)'(NUM_STREAMS) : sum;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (!found && turn == (STREAM_W + 1)'(s) && eligible[s]) begin
          found    = 1'b1;
          pick[s]  = 1'b1;
          grant_id = STREAM_W'(s);
        end
      end
    end
    ar_load = ar_ready && found;
    grant   = ar_load ? pick : '0;
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      o_req_ready[s] = grant[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r <= '0;
    end else if (ar_load) begin
      rr_r <= grant_id == STREAM_W'(NUM_STREAMS - 1) ? '0 : grant_id + 1'b1;
    end
  end

  // address channel, a skid keeps arready off the arbiter and the stream clients
  always_comb begin
    pick_line  = '0;
    pick_beats = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (pick[s]) begin
        pick_line  = pick_line | i_req_addr[s][ADDR_W-1:6];
        pick_beats = pick_beats | i_req_beats[s];
      end
    end
  end

  assign ar_in.id   = HOST_ID_W'(grant_id);
  assign ar_in.addr = {pick_line, 6'd0};
  assign ar_in.len  = 8'(pick_beats - 1'b1);

  msm_skid #(
      .WIDTH($bits(ar_t))
  ) u_ar_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(found),
      .o_ready(ar_ready),
      .i_data (ar_in),
      .o_valid(m_axi_arvalid),
      .i_ready(m_axi_arready),
      .o_data (ar_out)
  );

  assign m_axi_arid    = ar_out.id;
  assign m_axi_araddr  = ar_out.addr;
  assign m_axi_arlen   = ar_out.len;
  assign m_axi_arsize  = AXI_SIZE_64B;
  assign m_axi_arburst = AXI_BURST_INCR;

  // read data, registered once before the buffer macros. rready stays high after
  // reset and every beat has buffer space reserved when its address was granted,
  // so the stage needs no flow control.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r   <= 1'b0;
      r1_valid_r <= 1'b0;
    end else begin
      rready_r   <= 1'b1;
      r1_valid_r <= rready_r && m_axi_rvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rready_r && m_axi_rvalid) begin
      r1_id_r   <= m_axi_rid;
      r1_err_r  <= m_axi_rresp != AXI_RESP_OKAY;
      r1_data_r <= m_axi_rdata;
    end
  end

  assign m_axi_rready = rready_r;

  // stream buffers
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    localparam int DEPTH = stream_depth(s);

    logic [      ENTRY_W-1:0] pop_data;
    // the fill level is only checked by an assertion
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(DEPTH+3):0] count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign push[s] = r1_valid_r && r1_id_r == HOST_ID_W'(s);
    assign pop[s]  = o_beat_valid[s] && i_beat_ready[s];

    msm_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(DEPTH)
    ) u_buffer (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(push[s]),
        .o_push_ready(push_ready[s]),
        .i_push_data ({r1_err_r, r1_data_r}),
        .o_pop_valid (o_beat_valid[s]),
        .i_pop_ready (i_beat_ready[s]),
        .o_pop_data  (pop_data),
        .o_count     (count)
    );

    assign o_beat_data[s] = pop_data[LINE_W-1:0];
    assign o_beat_err[s]  = pop_data[LINE_W];

    // space not yet promised to an address
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        free_r[s] <= FREE_W'(DEPTH);
      end else begin
        free_r[s] <= free_r[s] - (grant[s] ? FREE_W'(i_req_beats[s]) : '0) + FREE_W'(pop[s]);
      end
    end

    assign full_free[s] = free_r[s] == FREE_W'(DEPTH);

`ifndef SYNTHESIS
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) push[s] |-> push_ready[s]);
    a_free_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r[s] <= FREE_W'(DEPTH));
    a_promised :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      FREE_W'(count) + FREE_W'(push[s]) + free_r[s] <= FREE_W'(DEPTH));
`endif
  end

  assign o_idle = !m_axi_arvalid && !r1_valid_r && (&full_free);

`ifndef SYNTHESIS
  logic [12:0] ar_end;
  assign ar_end = 13'(m_axi_araddr[11:0]) + 13'({m_axi_arlen, 6'd0}) + 13'd64;

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));
  a_ar_no_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_axi_arvalid |-> ar_end <= 13'd4096);
  a_ar_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_axi_arvalid |-> m_axi_arlen < 8'd64);
  a_r_stage_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r1_valid_r |-> push_ready[r1_id_r[STREAM_W-1:0]]);
  a_rid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_axi_rvalid |-> m_axi_rid < HOST_ID_W'(NUM_STREAMS));
  a_req_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant != '0 |-> pick_beats != '0 && pick_beats <= BEATS_W'(64) && $onehot(
      grant
  ));
`endif

endmodule
