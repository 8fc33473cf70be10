module msm_fe_elem
  import msm_pkg::*;
#(
    parameter int BEATS_W   = 7,
    parameter int REQ_DEPTH = 4,
    parameter int BAG_DEPTH = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // bags to fetch: line, beats, beats up to the 4 KB page, length, first word
    input  logic                   i_bag_valid,
    output logic                   o_bag_ready,
    input  logic [LINE_ADDR_W-1:0] i_bag_line,
    input  logic [    BEATS_W-1:0] i_bag_beats,
    input  logic [    BEATS_W-1:0] i_bag_first,
    input  logic [  BAG_LEN_W-1:0] i_bag_len,
    input  logic [            3:0] i_bag_word,

    // element stream
    output logic               o_req_valid,
    input  logic               i_req_ready,
    output logic [ ADDR_W-1:0] o_req_addr,
    output logic [BEATS_W-1:0] o_req_beats,
    input  logic               i_beat_valid,
    output logic               o_beat_ready,
    input  logic [ LINE_W-1:0] i_beat_data,
    input  logic               i_beat_err,

    // two elements a cycle, bag by bag
    output logic        o_pair_valid,
    input  logic        i_pair_ready,
    output logic [31:0] o_pair_data [2],
    output logic [ 1:0] o_pair_err,
    output logic        o_pair_two,
    output logic        o_pair_last,

    output logic o_idle
);

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [BEATS_W-1:0]     beats;
    logic [BEATS_W-1:0]     first;
  } req_t;

  typedef struct packed {
    logic [BAG_LEN_W-1:0] len;
    logic [3:0]           word;
  } bag_t;

  typedef struct packed {
    logic [31:0] data1;
    logic [31:0] data0;
    logic [1:0]  err;
    logic        two;
    logic        last;
  } pair_t;

  // requests
  req_t                          req_push;
  bag_t                          bag_push;
  logic                          req_push_ready;
  logic                          req_valid;
  req_t                          req_head;
  logic                          req_pop;
  logic                          req_second_r;
  logic                          req_split;
  // queue fill levels are not needed, the ready outputs are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [$clog2(REQ_DEPTH+3):0] req_count;

  // unpacking
  logic                          bag_push_ready;
  logic                          bag_valid;
  bag_t                          bag_head;
  logic                          bag_pop;
  logic  [$clog2(BAG_DEPTH+3):0] bag_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          bag_loaded_r;
  logic  [                  3:0] ptr_r;
  logic  [        BAG_LEN_W-1:0] rem_r;
  logic                          cur_valid_r;
  logic  [           LINE_W-1:0] cur_data_r;
  logic                          cur_err_r;
  logic                          nxt_valid_r;
  logic  [           LINE_W-1:0] nxt_data_r;
  logic                          nxt_err_r;
  logic                          pair_ok;
  logic                          pair_push_ready;
  pair_t                         pair_push;
  pair_t                         pair_head;

  logic  [                  3:0] ptr;
  logic  [        BAG_LEN_W-1:0] rem;
  logic                          two;
  logic                          from_nxt;
  logic                          emit;
  logic                          wrap;
  logic                          drop_cur;
  logic                          drop_nxt;
  logic                          shift;
  logic                          cur_valid_after;
  logic                          nxt_valid_after;
  logic                          beat_take;
  logic  [                 31:0] word0;
  logic  [                 31:0] word1;
  logic                          err1;

  assign o_bag_ready = req_push_ready && bag_push_ready;
  assign req_push    = '{line: i_bag_line, beats: i_bag_beats, first: i_bag_first};
  assign bag_push    = '{len: i_bag_len, word: i_bag_word};

  msm_fifo #(
      .WIDTH($bits(req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_bag_valid && bag_push_ready),
      .o_push_ready(req_push_ready),
      .i_push_data (req_push),
      .o_pop_valid (req_valid),
      .i_pop_ready (req_pop),
      .o_pop_data  (req_head),
      .o_count     (req_count)
  );

  msm_fifo #(
      .WIDTH($bits(bag_t)),
      .DEPTH(BAG_DEPTH)
  ) u_bag_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_bag_valid && req_push_ready),
      .o_push_ready(bag_push_ready),
      .i_push_data (bag_push),
      .o_pop_valid (bag_valid),
      .i_pop_ready (bag_pop),
      .o_pop_data  (bag_head),
      .o_count     (bag_count)
  );

  // one burst per bag, two when it crosses a 4 KB page
  assign req_split = req_head.beats != req_head.first;
  assign o_req_valid = req_valid;
  assign o_req_addr  = req_second_r ?
      {req_head.line + LINE_ADDR_W'(req_head.first), 6'd0} : {req_head.line, 6'd0};
  assign o_req_beats = req_second_r ? req_head.beats - req_head.first : req_head.first;
  assign req_pop = req_valid && i_req_ready && (req_second_r || !req_split);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_second_r <= 1'b0;
    end else if (req_valid && i_req_ready) begin
      req_second_r <= !req_second_r && req_split;
    end
  end

  // current bag, taken from the queue head without a bubble
  assign ptr = bag_loaded_r ? ptr_r : bag_head.word;
  assign rem = bag_loaded_r ? rem_r : bag_head.len;
  assign two = rem > BAG_LEN_W'(1);
  assign from_nxt = two && ptr == 4'hF;

  assign word0 = cur_data_r[32*ptr+:32];
  assign word1 = from_nxt ? nxt_data_r[31:0] : cur_data_r[32*4'(ptr+1'b1)+:32];
  assign err1 = from_nxt ? nxt_err_r : cur_err_r;

  // the pair output goes through a skid so the consumer's ready stops at a flop
  // and never reaches the line retirement and the stream buffer read
  assign pair_ok = bag_valid && cur_valid_r && (!from_nxt || nxt_valid_r);
  assign emit = pair_ok && pair_push_ready;
  assign bag_pop = emit && rem <= BAG_LEN_W'(2);
  assign wrap = emit && ptr >= 4'd14 && two;

  // line retirement
  assign drop_cur = emit && (rem <= BAG_LEN_W'(2) || wrap || (ptr == 4'hF));
  assign drop_nxt = emit && from_nxt && rem <= BAG_LEN_W'(2);
  assign shift = drop_cur && !drop_nxt;
  assign cur_valid_after = drop_cur ? (shift && nxt_valid_r) : cur_valid_r;
  assign nxt_valid_after = drop_cur ? 1'b0 : nxt_valid_r;
  assign beat_take = i_beat_valid && !nxt_valid_after;
  assign o_beat_ready = !nxt_valid_after;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bag_loaded_r <= 1'b0;
      cur_valid_r  <= 1'b0;
      nxt_valid_r  <= 1'b0;
    end else begin
      if (emit) begin
        bag_loaded_r <= !bag_pop;
      end
      cur_valid_r <= cur_valid_after || beat_take;
      nxt_valid_r <= nxt_valid_after ? 1'b1 : (cur_valid_after && beat_take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      ptr_r <= ptr + (two ? 4'd2 : 4'd1);
      rem_r <= rem - (two ? BAG_LEN_W'(2) : BAG_LEN_W'(1));
    end
    if (shift) begin
      cur_data_r <= nxt_data_r;
      cur_err_r  <= nxt_err_r;
    end
    if (beat_take && !cur_valid_after) begin
      cur_data_r <= i_beat_data;
      cur_err_r  <= i_beat_err;
    end else if (beat_take) begin
      nxt_data_r <= i_beat_data;
      nxt_err_r  <= i_beat_err;
    end
  end

  // pair output
  assign pair_push = '{
          data1: word1,
          data0: word0,
          err: {err1 && two, cur_err_r},
          two: two,
          last: rem <= BAG_LEN_W'(2)
      };

  msm_skid #(
      .WIDTH($bits(pair_t))
  ) u_pair_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pair_ok),
      .o_ready(pair_push_ready),
      .i_data (pair_push),
      .o_valid(o_pair_valid),
      .i_ready(i_pair_ready),
      .o_data (pair_head)
  );

  assign o_pair_data[0] = pair_head.data0;
  assign o_pair_data[1] = pair_head.data1;
  assign o_pair_err     = pair_head.err;
  assign o_pair_two     = pair_head.two;
  assign o_pair_last    = pair_head.last;

  assign o_idle         = !req_valid && !bag_valid && !cur_valid_r && !nxt_valid_r && !o_pair_valid;

`ifndef SYNTHESIS
  logic [63:0] pair_words;
  assign pair_words = {o_pair_data[1], o_pair_data[0]};

  a_pair_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pair_valid && !i_pair_ready |=> o_pair_valid && $stable(
      pair_words
  ) && $stable(
      o_pair_last
  ));
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid && !i_req_ready |=> $stable(
      o_req_addr
  ) && $stable(
      o_req_beats
  ));
  a_req_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid |-> o_req_beats != '0 && o_req_beats <= BEATS_W'(64));
  a_bag_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bag_valid |-> i_bag_len != '0 && i_bag_len <= BAG_LEN_W'(MAX_BAG_LEN));
  a_no_beat_without_bag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_valid_r |-> bag_valid);
`endif

endmodule
