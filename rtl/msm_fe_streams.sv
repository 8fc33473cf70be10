module msm_fe_streams
  import msm_pkg::*;
#(
    parameter int BEATS_W = 7,
    // every backward job between its hand-over and its last fetch is a taken job
    // of the ring, so the ring bounds the ownership counts
    parameter int OWN_W   = RING_PTR_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // table lists
    input  logic               i_tlist_req_valid,
    output logic               o_tlist_req_ready,
    input  logic [ ADDR_W-1:0] i_tlist_req_addr,
    input  logic [BEATS_W-1:0] i_tlist_req_beats,
    output logic               o_tlist_beat_valid,
    input  logic               i_tlist_beat_ready,
    output logic [ LINE_W-1:0] o_tlist_beat_data,
    output logic               o_tlist_beat_err,

    // unique rows of backward jobs
    input  logic               i_rows_req_valid,
    output logic               o_rows_req_ready,
    input  logic [ ADDR_W-1:0] i_rows_req_addr,
    input  logic [BEATS_W-1:0] i_rows_req_beats,
    output logic               o_rows_beat_valid,
    input  logic               i_rows_beat_ready,
    output logic [ LINE_W-1:0] o_rows_beat_data,
    output logic               o_rows_beat_err,

    // offsets, the forward walk's and the backward walk's
    input  logic               i_fwd_offs_req_valid,
    output logic               o_fwd_offs_req_ready,
    input  logic [ ADDR_W-1:0] i_fwd_offs_req_addr,
    input  logic [BEATS_W-1:0] i_fwd_offs_req_beats,
    output logic               o_fwd_offs_beat_valid,
    input  logic               i_fwd_offs_beat_ready,
    input  logic               i_bwd_offs_req_valid,
    output logic               o_bwd_offs_req_ready,
    input  logic [ ADDR_W-1:0] i_bwd_offs_req_addr,
    input  logic [BEATS_W-1:0] i_bwd_offs_req_beats,
    output logic               o_bwd_offs_beat_valid,
    input  logic               i_bwd_offs_beat_ready,
    output logic [ LINE_W-1:0] o_offs_beat_data,
    output logic               o_offs_beat_err,

    // index and weight fetches of forward bags
    input  logic                   i_idx_valid,
    output logic                   o_idx_ready,
    input  logic [LINE_ADDR_W-1:0] i_idx_line,
    input  logic [    BEATS_W-1:0] i_idx_beats,
    input  logic [    BEATS_W-1:0] i_idx_first,
    input  logic [  BAG_LEN_W-1:0] i_idx_len,
    input  logic [            3:0] i_idx_word,
    input  logic                   i_wgt_valid,
    output logic                   o_wgt_ready,
    input  logic [LINE_ADDR_W-1:0] i_wgt_line,
    input  logic [    BEATS_W-1:0] i_wgt_beats,
    input  logic [    BEATS_W-1:0] i_wgt_first,
    input  logic [  BAG_LEN_W-1:0] i_wgt_len,
    input  logic [            3:0] i_wgt_word,

    // reference and factor fetches of backward bags
    input  logic                   i_ref_valid,
    output logic                   o_ref_ready,
    input  logic [LINE_ADDR_W-1:0] i_ref_line,
    input  logic [    BEATS_W-1:0] i_ref_beats,
    input  logic [    BEATS_W-1:0] i_ref_first,
    input  logic [  BAG_LEN_W-1:0] i_ref_len,
    input  logic [            3:0] i_ref_word,
    input  logic                   i_fac_valid,
    output logic                   o_fac_ready,
    input  logic [LINE_ADDR_W-1:0] i_fac_line,
    input  logic [    BEATS_W-1:0] i_fac_beats,
    input  logic [    BEATS_W-1:0] i_fac_first,
    input  logic [  BAG_LEN_W-1:0] i_fac_len,
    input  logic [            3:0] i_fac_word,

    // backward job handed to its walk, its last fetch, its last offset
    input logic i_bwd_start,
    input logic i_fetch_end,
    input logic i_offs_end,

    // index and weight pairs
    output logic        o_ipair_valid,
    input  logic        i_ipair_ready,
    output logic [31:0] o_ipair_data [2],
    output logic [ 1:0] o_ipair_err,
    output logic        o_ipair_two,
    output logic        o_ipair_last,
    output logic        o_wpair_valid,
    input  logic        i_wpair_ready,
    output logic [31:0] o_wpair_data [2],
    output logic [ 1:0] o_wpair_err,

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
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    output logic o_idle
);

  localparam int NUM_STREAMS = 5;
  localparam int STREAM_TLIST = int'(HOST_ID_TLIST);
  localparam int STREAM_OFFSETS = int'(HOST_ID_OFFSETS);
  localparam int STREAM_INDICES = int'(HOST_ID_INDICES);
  localparam int STREAM_WEIGHTS = int'(HOST_ID_WEIGHTS);
  localparam int STREAM_ROWS = int'(HOST_ID_ROWS);

  // host streams
  logic                   req_valid    [NUM_STREAMS];
  logic                   req_ready    [NUM_STREAMS];
  logic [     ADDR_W-1:0] req_addr     [NUM_STREAMS];
  logic [    BEATS_W-1:0] req_beats    [NUM_STREAMS];
  logic                   beat_valid   [NUM_STREAMS];
  logic                   beat_ready   [NUM_STREAMS];
  logic [     LINE_W-1:0] beat_data    [NUM_STREAMS];
  logic                   beat_err     [NUM_STREAMS];
  logic                   fetch_idle;

  // element fetches and their owner
  logic                   own_bwd;
  logic [      OWN_W-1:0] own_r;
  logic                   offs_own;
  logic [      OWN_W-1:0] offs_own_r;
  logic                   el_idx_valid;
  logic                   el_idx_ready;
  logic [LINE_ADDR_W-1:0] el_idx_line;
  logic [    BEATS_W-1:0] el_idx_beats;
  logic [    BEATS_W-1:0] el_idx_first;
  logic [  BAG_LEN_W-1:0] el_idx_len;
  logic [            3:0] el_idx_word;
  logic                   el_wgt_valid;
  logic                   el_wgt_ready;
  logic [LINE_ADDR_W-1:0] el_wgt_line;
  logic [    BEATS_W-1:0] el_wgt_beats;
  logic [    BEATS_W-1:0] el_wgt_first;
  logic [  BAG_LEN_W-1:0] el_wgt_len;
  logic [            3:0] el_wgt_word;
  logic                   idx_idle;
  logic                   wgt_idle;
  logic                   wpair_two;
  logic                   wpair_last;

  msm_fe_fetch #(
      .NUM_STREAMS(NUM_STREAMS),
      .BEATS_W    (BEATS_W)
  ) u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (req_valid),
      .o_req_ready  (req_ready),
      .i_req_addr   (req_addr),
      .i_req_beats  (req_beats),
      .o_beat_valid (beat_valid),
      .i_beat_ready (beat_ready),
      .o_beat_data  (beat_data),
      .o_beat_err   (beat_err),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .o_idle       (fetch_idle)
  );

  // table list and unique-row streams
  assign req_valid[STREAM_TLIST]  = i_tlist_req_valid;
  assign req_addr[STREAM_TLIST]   = i_tlist_req_addr;
  assign req_beats[STREAM_TLIST]  = i_tlist_req_beats;
  assign beat_ready[STREAM_TLIST] = i_tlist_beat_ready;
  assign o_tlist_req_ready        = req_ready[STREAM_TLIST];
  assign o_tlist_beat_valid       = beat_valid[STREAM_TLIST];
  assign o_tlist_beat_data        = beat_data[STREAM_TLIST];
  assign o_tlist_beat_err         = beat_err[STREAM_TLIST];

  assign req_valid[STREAM_ROWS]   = i_rows_req_valid;
  assign req_addr[STREAM_ROWS]    = i_rows_req_addr;
  assign req_beats[STREAM_ROWS]   = i_rows_req_beats;
  assign beat_ready[STREAM_ROWS]  = i_rows_beat_ready;
  assign o_rows_req_ready         = req_ready[STREAM_ROWS];
  assign o_rows_beat_valid        = beat_valid[STREAM_ROWS];
  assign o_rows_beat_data         = beat_data[STREAM_ROWS];
  assign o_rows_beat_err          = beat_err[STREAM_ROWS];

  // A backward job is handed on once the forward walk has handed on every fetch of
  // the jobs before it and taken their offsets. It then owns the index and weight
  // fetches until it has handed on its own, and the offsets stream until it has taken
  // its last offset, so every host stream stays in job order.
  assign own_bwd                  = own_r != '0;
  assign offs_own                 = offs_own_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_r      <= '0;
      offs_own_r <= '0;
    end else begin
      own_r      <= own_r + OWN_W'(i_bwd_start) - OWN_W'(i_fetch_end);
      offs_own_r <= offs_own_r + OWN_W'(i_bwd_start) - OWN_W'(i_offs_end);
    end
  end

  // offsets stream
  assign req_valid[STREAM_OFFSETS]  = offs_own ? i_bwd_offs_req_valid : i_fwd_offs_req_valid;
  assign req_addr[STREAM_OFFSETS]   = offs_own ? i_bwd_offs_req_addr : i_fwd_offs_req_addr;
  assign req_beats[STREAM_OFFSETS]  = offs_own ? i_bwd_offs_req_beats : i_fwd_offs_req_beats;
  assign beat_ready[STREAM_OFFSETS] = offs_own ? i_bwd_offs_beat_ready : i_fwd_offs_beat_ready;
  assign o_fwd_offs_req_ready       = !offs_own && req_ready[STREAM_OFFSETS];
  assign o_fwd_offs_beat_valid      = !offs_own && beat_valid[STREAM_OFFSETS];
  assign o_bwd_offs_req_ready       = offs_own && req_ready[STREAM_OFFSETS];
  assign o_bwd_offs_beat_valid      = offs_own && beat_valid[STREAM_OFFSETS];
  assign o_offs_beat_data           = beat_data[STREAM_OFFSETS];
  assign o_offs_beat_err            = beat_err[STREAM_OFFSETS];

  // index and weight fetches
  assign el_idx_valid               = own_bwd ? i_ref_valid : i_idx_valid;
  assign el_idx_line                = own_bwd ? i_ref_line : i_idx_line;
  assign el_idx_beats               = own_bwd ? i_ref_beats : i_idx_beats;
  assign el_idx_first               = own_bwd ? i_ref_first : i_idx_first;
  assign el_idx_len                 = own_bwd ? i_ref_len : i_idx_len;
  assign el_idx_word                = own_bwd ? i_ref_word : i_idx_word;
  assign o_idx_ready                = !own_bwd && el_idx_ready;
  assign o_ref_ready                = own_bwd && el_idx_ready;
  assign el_wgt_valid               = own_bwd ? i_fac_valid : i_wgt_valid;
  assign el_wgt_line                = own_bwd ? i_fac_line : i_wgt_line;
  assign el_wgt_beats               = own_bwd ? i_fac_beats : i_wgt_beats;
  assign el_wgt_first               = own_bwd ? i_fac_first : i_wgt_first;
  assign el_wgt_len                 = own_bwd ? i_fac_len : i_wgt_len;
  assign el_wgt_word                = own_bwd ? i_fac_word : i_wgt_word;
  assign o_wgt_ready                = !own_bwd && el_wgt_ready;
  assign o_fac_ready                = own_bwd && el_wgt_ready;

  msm_fe_elem #(
      .BEATS_W(BEATS_W)
  ) u_indices (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bag_valid (el_idx_valid),
      .o_bag_ready (el_idx_ready),
      .i_bag_line  (el_idx_line),
      .i_bag_beats (el_idx_beats),
      .i_bag_first (el_idx_first),
      .i_bag_len   (el_idx_len),
      .i_bag_word  (el_idx_word),
      .o_req_valid (req_valid[STREAM_INDICES]),
      .i_req_ready (req_ready[STREAM_INDICES]),
      .o_req_addr  (req_addr[STREAM_INDICES]),
      .o_req_beats (req_beats[STREAM_INDICES]),
      .i_beat_valid(beat_valid[STREAM_INDICES]),
      .o_beat_ready(beat_ready[STREAM_INDICES]),
      .i_beat_data (beat_data[STREAM_INDICES]),
      .i_beat_err  (beat_err[STREAM_INDICES]),
      .o_pair_valid(o_ipair_valid),
      .i_pair_ready(i_ipair_ready),
      .o_pair_data (o_ipair_data),
      .o_pair_err  (o_ipair_err),
      .o_pair_two  (o_ipair_two),
      .o_pair_last (o_ipair_last),
      .o_idle      (idx_idle)
  );

  msm_fe_elem #(
      .BEATS_W(BEATS_W)
  ) u_weights (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bag_valid (el_wgt_valid),
      .o_bag_ready (el_wgt_ready),
      .i_bag_line  (el_wgt_line),
      .i_bag_beats (el_wgt_beats),
      .i_bag_first (el_wgt_first),
      .i_bag_len   (el_wgt_len),
      .i_bag_word  (el_wgt_word),
      .o_req_valid (req_valid[STREAM_WEIGHTS]),
      .i_req_ready (req_ready[STREAM_WEIGHTS]),
      .o_req_addr  (req_addr[STREAM_WEIGHTS]),
      .o_req_beats (req_beats[STREAM_WEIGHTS]),
      .i_beat_valid(beat_valid[STREAM_WEIGHTS]),
      .o_beat_ready(beat_ready[STREAM_WEIGHTS]),
      .i_beat_data (beat_data[STREAM_WEIGHTS]),
      .i_beat_err  (beat_err[STREAM_WEIGHTS]),
      .o_pair_valid(o_wpair_valid),
      .i_pair_ready(i_wpair_ready),
      .o_pair_data (o_wpair_data),
      .o_pair_err  (o_wpair_err),
      .o_pair_two  (wpair_two),
      .o_pair_last (wpair_last),
      .o_idle      (wgt_idle)
  );

  assign o_idle = fetch_idle && idx_idle && wgt_idle && own_r == '0 && offs_own_r == '0;

`ifndef SYNTHESIS
  a_fetch_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_bwd_start |-> !i_idx_valid && !i_wgt_valid) and
        (own_bwd |-> !(i_idx_valid && o_idx_ready)));
  a_own_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    own_r != '1 && !(i_fetch_end && own_r == '0) && offs_own_r != '1 &&
        !(i_offs_end && offs_own_r == '0));
  a_offs_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !offs_own |-> !i_bwd_offs_req_valid);
  a_weights_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wpair_valid && i_wpair_ready |-> o_ipair_valid && i_ipair_ready &&
        wpair_two == o_ipair_two && wpair_last == o_ipair_last);
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ));
`endif

endmodule
