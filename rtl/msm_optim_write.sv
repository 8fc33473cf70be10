module msm_optim_write
  import msm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [JOB_TAG_W-1:0] i_tag,

    // bags and their lines, in bag order
    input  logic                  i_bag_valid,
    output logic                  o_bag_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the write-back needs the row's place only
    input  upd_t                  i_bag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_bag_state,
    input  logic [          31:0] i_bag_state_value,
    input  logic                  i_line_valid,
    output logic                  o_line_ready,
    input  logic [    LINE_W-1:0] i_line_data,
    input  logic [AXI_STRB_W-1:0] i_line_strb,
    input  logic                  i_line_last,

    // skipped bags
    input  logic    i_skip_valid,
    output logic    o_skip_ready,
    input  errlog_t i_skip,

    // table ports through the read engine
    output logic                   o_wr_valid,
    input  logic                   i_wr_ready,
    output wbeat_t                 o_wr,
    input  logic   [TBL_PORTS-1:0] i_wr_done,
    input  logic   [TBL_PORTS-1:0] i_wr_err,
    input  logic   [WR_INFO_W-1:0] i_wr_info [TBL_PORTS],

    // on-chip tier
    output logic    o_tw_valid,
    input  logic    i_tw_ready,
    output twrite_t o_tw,
    input  logic    i_tw_done,

    output logic    o_log_valid,
    output errlog_t o_log,
    output logic    o_row_updated,
    output logic    o_skip,
    output logic    o_idle
);

  localparam int BAG_DEPTH = 16;
  localparam int SKIP_DEPTH = 4;
  localparam int OUT_W = $clog2(TBL_WIDS + 1) + 1;
  localparam int TIER_OUT_W = 8;
  localparam int ERRQ_CNT_W = $clog2(TBL_WIDS + 3) + 1;
  localparam int SOURCES = TBL_PORTS + 1;
  localparam int SOURCE_W = $clog2(SOURCES);
  localparam int STATE_WORDS = LINE_W / 32;

  typedef struct packed {
    tier_e                  tier;
    logic                   port;
    logic [LINE_ADDR_W-1:0] line;
    logic [ROW_LINES_W-1:0] lines;
    logic [WR_INFO_W-1:0]   info;
    logic                   state;
    logic                   state_port;
    logic [LINE_ADDR_W-1:0] state_line;
    logic [3:0]             state_word;
    logic [31:0]            state_value;
  } bag_t;

  // bag queue
  bag_t bag_in;
  bag_t bag;
  logic bag_valid;
  logic bag_pop;
  // queue fill levels are not needed, the ready outputs are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(BAG_DEPTH+3):0] bag_count;
  logic [$clog2(SKIP_DEPTH+3):0] skip_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bag_in = '{
          tier: i_bag.tier,
          port: port_hash(i_bag.line),
          line: i_bag.line,
          lines: i_bag.lines,
          info: {i_bag.table_id, i_bag.uniq},
          state: i_bag_state,
          state_port: port_hash(i_bag.state_line),
          state_line: i_bag.state_line,
          state_word: i_bag.state_word,
          state_value: i_bag_state_value
      };

  msm_fifo #(
      .WIDTH($bits(bag_t)),
      .DEPTH(BAG_DEPTH)
  ) u_bags (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_bag_valid),
      .o_push_ready(o_bag_ready),
      .i_push_data (bag_in),
      .o_pop_valid (bag_valid),
      .i_pop_ready (bag_pop),
      .o_pop_data  (bag),
      .o_count     (bag_count)
  );

  // Every burst in flight holds a place in its port's error queue, so a
  // burst starts only while the queue has room for all of them.
  logic [TBL_PORTS-1:0][     OUT_W-1:0] wr_out_r;
  logic [TBL_PORTS-1:0][ERRQ_CNT_W-1:0] errq_count;
  logic [TBL_PORTS-1:0]                 port_room;

  for (genvar port = 0; port < TBL_PORTS; port++) begin : g_room
    assign port_room[port] = 32'(wr_out_r[port]) + 32'(errq_count[port]) < TBL_WIDS;
  end

  // write sequencer: the row's lines, then its state word
  typedef enum logic {
    PH_ROW,
    PH_STATE
  } phase_e;

  phase_e                   phase_r;
  logic   [ROW_LINES_W-1:0] index_r;
  logic   [LINE_ADDR_W-1:0] tier_line_r;
  logic   [LINE_ADDR_W-1:0] tier_line;
  logic                     first;
  logic                     row_go;
  logic                     row_tier;
  logic                     state_go;
  logic                     wr_take;
  logic                     tw_take;
  logic                     row_take;

  assign first = index_r == '0;
  assign row_go = phase_r == PH_ROW && bag_valid && i_line_valid;
  assign row_tier = bag.tier == TIER_ON;
  assign state_go = phase_r == PH_STATE && bag_valid;
  assign tier_line = first ? bag.line : tier_line_r;

  assign o_tw_valid = row_go && row_tier;
  assign o_wr_valid = (row_go && !row_tier && (!first || port_room[bag.port]))
      || (state_go && port_room[bag.state_port]);

  assign tw_take = o_tw_valid && i_tw_ready;
  assign wr_take = o_wr_valid && i_wr_ready;
  assign row_take = tw_take || (wr_take && phase_r == PH_ROW);
  assign o_line_ready = row_take;
  assign bag_pop = (row_take && i_line_last && !bag.state) || (wr_take && phase_r == PH_STATE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PH_ROW;
      index_r <= '0;
    end else if (row_take) begin
      index_r <= i_line_last ? '0 : index_r + 1'b1;
      if (i_line_last && bag.state) begin
        phase_r <= PH_STATE;
      end
    end else if (wr_take) begin
      phase_r <= PH_ROW;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tw_take) begin
      tier_line_r <= tier_line + 1'b1;
    end
  end

  always_comb begin
    o_tw      = '0;
    o_tw.line = tier_line;
    o_tw.strb = i_line_strb;
    o_tw.data = i_line_data;
  end

  // the state word is repeated across the line and its strobe picks the word
  always_comb begin
    o_wr      = '0;
    o_wr.info = bag.info;
    if (phase_r == PH_STATE) begin
      o_wr.port  = bag.state_port;
      o_wr.first = 1'b1;
      o_wr.last  = 1'b1;
      o_wr.line  = bag.state_line;
      o_wr.beats = ROW_LINES_W'(1);
      o_wr.strb  = AXI_STRB_W'(4'hF) << {bag.state_word, 2'b00};
      o_wr.data  = {STATE_WORDS{bag.state_value}};
    end else begin
      o_wr.port  = bag.port;
      o_wr.first = first;
      o_wr.last  = i_line_last;
      o_wr.line  = bag.line;
      o_wr.beats = bag.lines;
      o_wr.strb  = i_line_strb;
      o_wr.data  = i_line_data;
    end
  end

  // writes outstanding until their response or tier completion
  logic [TIER_OUT_W-1:0] tw_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_out_r <= '0;
      tw_out_r <= '0;
    end else begin
      for (int port = 0; port < TBL_PORTS; port++) begin
        wr_out_r[port] <= wr_out_r[port] + OUT_W'(wr_take && o_wr.first && o_wr.port == 1'(port))
            - OUT_W'(i_wr_done[port]);
      end
      tw_out_r <= tw_out_r + TIER_OUT_W'(tw_take) - TIER_OUT_W'(i_tw_done);
    end
  end

  // failed bursts, one queue per port
  logic    [TBL_PORTS-1:0]                errq_push;
  logic    [TBL_PORTS-1:0]                errq_ready;
  logic    [TBL_PORTS-1:0]                errq_valid;
  logic    [TBL_PORTS-1:0][WR_INFO_W-1:0] errq_info;
  logic    [  SOURCES-1:0]                src_valid;
  logic    [  SOURCES-1:0]                src_pop;
  errlog_t                                src_log    [SOURCES];

  for (genvar port = 0; port < TBL_PORTS; port++) begin : g_errq
    assign errq_push[port] = i_wr_done[port] && i_wr_err[port];

    msm_fifo #(
        .WIDTH(WR_INFO_W),
        .DEPTH(TBL_WIDS)
    ) u_errq (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(errq_push[port]),
        .o_push_ready(errq_ready[port]),
        .i_push_data (i_wr_info[port]),
        .o_pop_valid (errq_valid[port]),
        .i_pop_ready (src_pop[port]),
        .o_pop_data  (errq_info[port]),
        .o_count     (errq_count[port])
    );

    always_comb begin
      src_log[port]               = '0;
      src_log[port].tag           = i_tag;
      src_log[port].sample        = BATCH_W'(errq_info[port][UNIQ_W-1:0]);
      src_log[port].table_id      = errq_info[port][WR_INFO_W-1:UNIQ_W];
      src_log[port].cause.wr_resp = 1'b1;
    end

    assign src_valid[port] = errq_valid[port];
  end

  // skipped bags
  logic skip_push;

  assign skip_push = i_skip_valid && o_skip_ready;

  msm_fifo #(
      .WIDTH($bits(errlog_t)),
      .DEPTH(SKIP_DEPTH)
  ) u_skips (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_skip_valid),
      .o_push_ready(o_skip_ready),
      .i_push_data (i_skip),
      .o_pop_valid (src_valid[TBL_PORTS]),
      .i_pop_ready (src_pop[TBL_PORTS]),
      .o_pop_data  (src_log[TBL_PORTS]),
      .o_count     (skip_count)
  );

  // log entries leave one a cycle, the sources taken in turn
  logic    [SOURCE_W-1:0] turn_r;
  logic    [SOURCE_W-1:0] pick;
  logic                   pick_valid;
  errlog_t                pick_log;

  // the first valid source at or after the turn, else the first one
  always_comb begin
    pick       = '0;
    pick_valid = 1'b0;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (src_valid[source]) begin
        pick       = SOURCE_W'(source);
        pick_valid = 1'b1;
      end
    end
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (src_valid[source] && SOURCE_W'(source) >= turn_r) begin
        pick = SOURCE_W'(source);
      end
    end
  end

  always_comb begin
    src_pop  = '0;
    pick_log = src_log[0];
    for (int source = 0; source < SOURCES; source++) begin
      if (pick == SOURCE_W'(source)) begin
        src_pop[source] = pick_valid;
        pick_log        = src_log[source];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r        <= '0;
      o_log_valid   <= 1'b0;
      o_row_updated <= 1'b0;
      o_skip        <= 1'b0;
    end else begin
      if (pick_valid) begin
        turn_r <= pick == SOURCE_W'(SOURCES - 1) ? '0 : pick + 1'b1;
      end
      o_log_valid   <= pick_valid;
      o_row_updated <= bag_pop;
      o_skip        <= skip_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_valid) begin
      o_log <= pick_log;
    end
  end

  assign o_idle = !bag_valid && wr_out_r == '0 && tw_out_r == '0 && src_valid == '0 && !o_log_valid
      && !o_row_updated && !o_skip;

`ifndef SYNTHESIS
  for (genvar port = 0; port < TBL_PORTS; port++) begin : g_check
    a_errq_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) errq_push[port] |-> errq_ready[port]);
    a_done_outstanding :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_done[port] |-> wr_out_r[port] != '0);
    a_reserve :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(wr_out_r[port]) + 32'(errq_count[port]) <= TBL_WIDS);
  end

  a_tier_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tw_done |-> tw_out_r != '0);
  a_tier_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tw_take |-> tw_out_r != TIER_OUT_W'(2 ** TIER_OUT_W - 1));
  a_last_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_go |-> i_line_last == (index_r == bag.lines - 1'b1));
  a_skip_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_skip_valid && !o_skip_ready |=> i_skip_valid && $stable(
      i_skip
  ));
  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid && !i_wr_ready |=> o_wr_valid && $stable(
      o_wr
  ));
  a_tw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tw_valid && !i_tw_ready |=> o_tw_valid && $stable(
      o_tw
  ));

  c_wr_resp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |errq_push);
`endif

endmodule
