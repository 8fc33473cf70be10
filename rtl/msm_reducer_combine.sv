module msm_reducer_combine
  import msm_pkg::*;
#(
    localparam int SLOTS = 4,
    localparam int BANKS = 2,
    localparam int ACC_ADDR_W = 4,
    localparam int SLOT_W = PART_LANES * 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // banks whose bag is fully accumulated
    input  logic [     BANKS-1:0] i_done,
    input  logic [BAG_SLOT_W-1:0] i_bag    [BANKS],
    input  logic [     DIM_W-1:0] i_dim    [BANKS],
    input  err_t                  i_err    [BANKS],
    input  logic [     SLOTS-1:0] i_visited[BANKS],
    output logic                  o_release,

    // accumulator read port
    output logic                  o_re,
    output logic                  o_bank,
    output logic [ACC_ADDR_W-1:0] o_addr [SLOTS],
    input  logic [    SLOT_W-1:0] i_rdata[SLOTS],

    // path partial
    output logic   o_pb_valid,
    input  logic   i_pb_ready,
    output pbeat_t o_pb,

    output logic o_idle
);

  localparam int ADD_STAGES = FP_ADD_STAGES;
  localparam int TREE_STAGES = 2 * ADD_STAGES;
  localparam int PIPE_STAGES = TREE_STAGES + 2;
  localparam int FIFO_DEPTH = 16;
  localparam int FIFO_CNT_W = $clog2(FIFO_DEPTH + 3) + 1;
  localparam int FLIGHT_W = $clog2(PIPE_STAGES + 1);
  localparam int GROUP_W = ACC_ADDR_W - 2;

  typedef struct packed {
    logic                   valid;
    logic [BAG_SLOT_W-1:0]  bag;
    logic [PBEAT_IDX_W-1:0] beat;
    logic                   last;
    err_t                   err;
  } side_t;

  // beat sequencer
  logic                   bank_r;
  logic [PBEAT_IDX_W-1:0] beat_r;
  logic [PBEAT_IDX_W-1:0] beat_final;
  logic [            1:0] chunk;
  logic [    GROUP_W-1:0] group;
  logic                   credit_ok;
  logic                   issue;
  logic                   issue_last;
  logic [ FIFO_CNT_W-1:0] fifo_count;
  logic [   FLIGHT_W-1:0] flight_r;
  logic                   push;

  assign beat_final = PBEAT_IDX_W'((i_dim[bank_r] - 1'b1) >> 4);
  assign chunk      = beat_r[1:0];
  assign group      = beat_r[PBEAT_IDX_W-1:2];
  assign credit_ok  = FIFO_CNT_W'(fifo_count) + FIFO_CNT_W'(flight_r) < FIFO_CNT_W'(FIFO_DEPTH);
  assign issue      = i_done[bank_r] && credit_ok;
  assign issue_last = issue && beat_r == beat_final;
  assign o_release  = issue_last;
  assign o_re       = issue;
  assign o_bank     = bank_r;

  // chunk c of partial p sits in slot (c + p) mod 4
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_addr
    logic [1:0] part;
    assign part = 2'(slot) - chunk;
    assign o_addr[slot] = {part, group};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r   <= 1'b0;
      beat_r   <= '0;
      flight_r <= '0;
    end else begin
      if (issue_last) begin
        bank_r <= !bank_r;
        beat_r <= '0;
      end else if (issue) begin
        beat_r <= beat_r + 1'b1;
      end
      flight_r <= flight_r + FLIGHT_W'(issue) - FLIGHT_W'(push);
    end
  end

  // read data stage
  side_t             read_side_r;
  logic  [      1:0] read_chunk_r;
  logic  [SLOTS-1:0] read_visited_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_side_r.valid <= 1'b0;
    end else begin
      read_side_r.valid <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    read_side_r.bag  <= i_bag[bank_r];
    read_side_r.beat <= beat_r;
    read_side_r.last <= beat_r == beat_final;
    read_side_r.err  <= i_err[bank_r];
    read_chunk_r     <= chunk;
    read_visited_r   <= i_visited[bank_r];
  end

  // partials back in order, unvisited ones at +0.0
  side_t              part_side_r;
  logic  [SLOT_W-1:0] part_r      [SLOTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_side_r.valid <= 1'b0;
    end else begin
      part_side_r.valid <= read_side_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    part_side_r.bag  <= read_side_r.bag;
    part_side_r.beat <= read_side_r.beat;
    part_side_r.last <= read_side_r.last;
    part_side_r.err  <= read_side_r.err;
    for (int part = 0; part < SLOTS; part++) begin
      part_r[part] <= read_visited_r[part] ? i_rdata[2'(part)+read_chunk_r] : '0;
    end
  end

  // (p0 + p1) + (p2 + p3)
  logic [SLOT_W-1:0] sum_low;
  logic [SLOT_W-1:0] sum_high;
  logic [SLOT_W-1:0] total;

  for (genvar lane = 0; lane < PART_LANES; lane++) begin : g_lane
    msm_fp32_add u_add_low (
        .i_clk(i_clk),
        .i_en (1'b1),
        .i_a  (part_r[0][lane*32+:32]),
        .i_b  (part_r[1][lane*32+:32]),
        .o_sum(sum_low[lane*32+:32])
    );

    msm_fp32_add u_add_high (
        .i_clk(i_clk),
        .i_en (1'b1),
        .i_a  (part_r[2][lane*32+:32]),
        .i_b  (part_r[3][lane*32+:32]),
        .o_sum(sum_high[lane*32+:32])
    );

    msm_fp32_add u_add_total (
        .i_clk(i_clk),
        .i_en (1'b1),
        .i_a  (sum_low[lane*32+:32]),
        .i_b  (sum_high[lane*32+:32]),
        .o_sum(total[lane*32+:32])
    );
  end

  side_t tree_side_r[TREE_STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < TREE_STAGES; stage++) begin
        tree_side_r[stage].valid <= 1'b0;
      end
    end else begin
      tree_side_r[0].valid <= part_side_r.valid;
      for (int stage = 1; stage < TREE_STAGES; stage++) begin
        tree_side_r[stage].valid <= tree_side_r[stage-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    tree_side_r[0].bag  <= part_side_r.bag;
    tree_side_r[0].beat <= part_side_r.beat;
    tree_side_r[0].last <= part_side_r.last;
    tree_side_r[0].err  <= part_side_r.err;
    for (int stage = 1; stage < TREE_STAGES; stage++) begin
      tree_side_r[stage].bag  <= tree_side_r[stage-1].bag;
      tree_side_r[stage].beat <= tree_side_r[stage-1].beat;
      tree_side_r[stage].last <= tree_side_r[stage-1].last;
      tree_side_r[stage].err  <= tree_side_r[stage-1].err;
    end
  end

  // output queue, credited at issue so the tree never stalls
  side_t  out_side;
  pbeat_t push_beat;
  logic   push_ready;

  assign out_side = tree_side_r[TREE_STAGES-1];
  assign push = out_side.valid;
  assign push_beat = '{
          bag: out_side.bag,
          beat: out_side.beat,
          beat_last: out_side.last,
          err: out_side.err,
          data: total
      };

  msm_fifo #(
      .WIDTH($bits(pbeat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(push),
      .o_push_ready(push_ready),
      .i_push_data (push_beat),
      .o_pop_valid (o_pb_valid),
      .i_pop_ready (i_pb_ready),
      .o_pop_data  (o_pb),
      .o_count     (fifo_count)
  );

  assign o_idle = flight_r == '0 && !o_pb_valid;

`ifndef SYNTHESIS
  logic [PBEAT_IDX_W-1:0] expect_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_beat_r <= '0;
    end else if (o_pb_valid && i_pb_ready) begin
      expect_beat_r <= o_pb.beat_last ? '0 : expect_beat_r + 1'b1;
    end
  end
`endif

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> push_ready);
  a_flight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r <= FLIGHT_W'(PIPE_STAGES));
  a_pb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pb_valid && !i_pb_ready |=> o_pb_valid && $stable(
      o_pb
  ));
  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pb_valid |-> o_pb.beat == expect_beat_r);
`endif

endmodule
