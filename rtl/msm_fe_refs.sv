module msm_fe_refs
  import msm_pkg::*;
  import msm_fe_pkg::*;
#(
    parameter int CHUNK   = REF_CHUNK,
    parameter int BEATS_W = 7,
    parameter int DEPTH   = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // reference runs of the bags, with their factors; an end entry closes a job
    input  logic                     i_arr_valid,
    output logic                     o_arr_ready,
    input  logic [  WORD_ADDR_W-1:0] i_arr_ref,
    input  logic [  WORD_ADDR_W-1:0] i_arr_fac,
    input  logic [    REF_CNT_W-1:0] i_arr_count,
    input  logic                     i_arr_factors,
    input  logic                     i_arr_end,
    output logic [$clog2(DEPTH+3):0] o_arr_count,

    // element fetches, the same lengths on both streams
    output logic                   o_ref_valid,
    input  logic                   i_ref_ready,
    output logic [LINE_ADDR_W-1:0] o_ref_line,
    output logic [    BEATS_W-1:0] o_ref_beats,
    output logic [    BEATS_W-1:0] o_ref_first,
    output logic [  BAG_LEN_W-1:0] o_ref_len,
    output logic [            3:0] o_ref_word,
    output logic                   o_fac_valid,
    input  logic                   i_fac_ready,
    output logic [LINE_ADDR_W-1:0] o_fac_line,
    output logic [    BEATS_W-1:0] o_fac_beats,
    output logic [    BEATS_W-1:0] o_fac_first,
    output logic [  BAG_LEN_W-1:0] o_fac_len,
    output logic [            3:0] o_fac_word,

    // every fetch before an end entry is handed on
    output logic o_end,
    output logic o_idle
);

  localparam int LEN_W = BAG_LEN_W;

  typedef struct packed {
    logic [WORD_ADDR_W-1:0] ref_word;
    logic [WORD_ADDR_W-1:0] fac_word;
    logic [REF_CNT_W-1:0]   count;
    logic                   factors;
    logic                   last;
  } arr_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [BEATS_W-1:0]     beats;
    logic [BEATS_W-1:0]     first;
    logic [LEN_W-1:0]       len;
    logic [3:0]             word;
  } span_t;

  arr_t                    arr_push;
  arr_t                    head;
  logic                    head_valid;
  logic                    head_pop;

  // entry being taken apart
  logic                    src_valid_r;
  logic                    src_end_r;
  logic                    src_factors_r;
  logic  [WORD_ADDR_W-1:0] src_ref_r;
  logic  [WORD_ADDR_W-1:0] src_fac_r;
  logic  [  REF_CNT_W-1:0] src_rem_r;

  // request being built from runs that follow one another
  logic                    bld_valid_r;
  logic                    bld_factors_r;
  logic  [WORD_ADDR_W-1:0] bld_ref_r;
  logic  [WORD_ADDR_W-1:0] bld_fac_r;
  logic  [WORD_ADDR_W-1:0] bld_ref_next_r;
  logic  [WORD_ADDR_W-1:0] bld_fac_next_r;
  logic  [      LEN_W-1:0] bld_len_r;
  logic  [      LEN_W-1:0] bld_room_r;

  logic                    ref_valid_r;
  span_t                   ref_r;
  logic                    fac_valid_r;
  span_t                   fac_r;
  logic                    end_r;

  logic                    out_free;
  logic                    move;
  logic                    bld_open;
  logic                    fits;
  logic                    take;
  logic  [  REF_CNT_W-1:0] room_add;
  logic                    rem_in_chunk;
  logic                    rem_in_room;
  logic  [  REF_CNT_W-1:0] amount_new;
  logic  [  REF_CNT_W-1:0] amount_add;
  logic  [  REF_CNT_W-1:0] amount;
  logic  [  REF_CNT_W-1:0] rem_next;
  logic  [WORD_ADDR_W-1:0] ref_sum_rem;
  logic  [WORD_ADDR_W-1:0] ref_sum_chunk;
  logic  [WORD_ADDR_W-1:0] ref_sum_room;
  logic  [WORD_ADDR_W-1:0] fac_sum_rem;
  logic  [WORD_ADDR_W-1:0] fac_sum_chunk;
  logic  [WORD_ADDR_W-1:0] fac_sum_room;
  logic  [WORD_ADDR_W-1:0] ref_next_new;
  logic  [WORD_ADDR_W-1:0] ref_next_add;
  logic  [WORD_ADDR_W-1:0] ref_next;
  logic  [WORD_ADDR_W-1:0] fac_next_new;
  logic  [WORD_ADDR_W-1:0] fac_next_add;
  logic  [WORD_ADDR_W-1:0] fac_next;
  logic                    end_go;

  assign arr_push = '{
          ref_word: i_arr_ref,
          fac_word: i_arr_fac,
          count: i_arr_count,
          factors: i_arr_factors,
          last: i_arr_end
      };

  msm_fifo #(
      .WIDTH($bits(arr_t)),
      .DEPTH(DEPTH)
  ) u_runs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_arr_valid),
      .o_push_ready(o_arr_ready),
      .i_push_data (arr_push),
      .o_pop_valid (head_valid),
      .i_pop_ready (head_pop),
      .o_pop_data  (head),
      .o_count     (o_arr_count)
  );

  assign head_pop = head_valid && !src_valid_r;

  // a request holds at most 1,024 words, so the low bits give its last line
  function automatic span_t span_of(input logic [WORD_ADDR_W-1:0] first_word,
                                    input logic [10:0] next_low, input logic [LEN_W-1:0] len);
    span_t span;
    logic [6:0] last_line;
    logic [BEATS_W-1:0] page_left;
    last_line  = 7'((next_low - 11'd1) >> 4);
    span.line  = first_word[WORD_ADDR_W-1:4];
    span.beats = BEATS_W'(last_line - first_word[10:4]) + 1'b1;
    page_left  = BEATS_W'(7'd64 - 7'(first_word[9:4]));
    span.first = span.beats < page_left ? span.beats : page_left;
    span.len   = len;
    span.word  = first_word[3:0];
    return span;
  endfunction

  // The built request moves on as soon as the last one is taken, so runs are only
  // joined while the stream is behind. The late readies only select between the
  // amounts and sums of a fresh request and of a joined run.
  assign out_free = (!ref_valid_r || i_ref_ready) && (!fac_valid_r || i_fac_ready);
  assign move = bld_valid_r && out_free;
  assign bld_open = bld_valid_r && !move;
  assign fits = bld_ref_next_r == src_ref_r && bld_factors_r == src_factors_r &&
      (!src_factors_r || bld_fac_next_r == src_fac_r) && bld_len_r != LEN_W'(CHUNK);
  assign take = src_valid_r && !src_end_r && (!bld_open || fits);

  // Each next word is one of three sums formed side by side and picked by the
  // compare of the remaining count, so no add waits on the compare. The room
  // left in the request is kept in a register beside its length. A remaining
  // count is added only when it is below the chunk, so its low bits suffice.
  assign room_add = REF_CNT_W'(bld_room_r);
  assign rem_in_chunk = src_rem_r < REF_CNT_W'(CHUNK);
  assign rem_in_room = src_rem_r < room_add;
  assign amount_new = rem_in_chunk ? src_rem_r : REF_CNT_W'(CHUNK);
  assign amount_add = rem_in_room ? src_rem_r : room_add;
  assign rem_next = bld_open ? (rem_in_room ? '0 : src_rem_r - room_add) :
      (rem_in_chunk ? '0 : src_rem_r - REF_CNT_W'(CHUNK));

  assign ref_sum_rem = src_ref_r + WORD_ADDR_W'(src_rem_r[LEN_W-1:0]);
  assign ref_sum_chunk = src_ref_r + WORD_ADDR_W'(CHUNK);
  assign ref_sum_room = src_ref_r + WORD_ADDR_W'(bld_room_r);
  assign fac_sum_rem = src_fac_r + WORD_ADDR_W'(src_rem_r[LEN_W-1:0]);
  assign fac_sum_chunk = src_fac_r + WORD_ADDR_W'(CHUNK);
  assign fac_sum_room = src_fac_r + WORD_ADDR_W'(bld_room_r);
  assign ref_next_new = rem_in_chunk ? ref_sum_rem : ref_sum_chunk;
  assign ref_next_add = rem_in_room ? ref_sum_rem : ref_sum_room;
  assign fac_next_new = rem_in_chunk ? fac_sum_rem : fac_sum_chunk;
  assign fac_next_add = rem_in_room ? fac_sum_rem : fac_sum_room;
  assign amount = bld_open ? amount_add : amount_new;
  assign ref_next = bld_open ? ref_next_add : ref_next_new;
  assign fac_next = bld_open ? fac_next_add : fac_next_new;
  assign end_go = src_valid_r && src_end_r && !bld_valid_r && !ref_valid_r && !fac_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      src_valid_r <= 1'b0;
      bld_valid_r <= 1'b0;
      ref_valid_r <= 1'b0;
      fac_valid_r <= 1'b0;
      end_r       <= 1'b0;
    end else begin
      end_r <= end_go;
      if (head_pop) begin
        src_valid_r <= head.last || head.count != '0;
      end else if ((take && amount == src_rem_r) || end_go) begin
        src_valid_r <= 1'b0;
      end
      if (take) begin
        bld_valid_r <= 1'b1;
      end else if (move) begin
        bld_valid_r <= 1'b0;
      end
      if (move) begin
        ref_valid_r <= 1'b1;
        fac_valid_r <= bld_factors_r;
      end else begin
        if (i_ref_ready) begin
          ref_valid_r <= 1'b0;
        end
        if (i_fac_ready) begin
          fac_valid_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_pop) begin
      src_end_r     <= head.last;
      src_factors_r <= head.factors;
      src_ref_r     <= head.ref_word;
      src_fac_r     <= head.fac_word;
      src_rem_r     <= head.count;
    end else if (take) begin
      src_ref_r <= ref_next;
      src_fac_r <= fac_next;
      src_rem_r <= rem_next;
    end
    if (take) begin
      if (!bld_open) begin
        bld_factors_r <= src_factors_r;
        bld_ref_r     <= src_ref_r;
        bld_fac_r     <= src_fac_r;
        bld_len_r     <= LEN_W'(amount);
        bld_room_r    <= LEN_W'(CHUNK) - LEN_W'(amount);
      end else begin
        bld_len_r  <= bld_len_r + LEN_W'(amount);
        bld_room_r <= bld_room_r - LEN_W'(amount);
      end
      bld_ref_next_r <= ref_next;
      bld_fac_next_r <= fac_next;
    end
    if (move) begin
      ref_r <= span_of(bld_ref_r, bld_ref_next_r[10:0], bld_len_r);
      fac_r <= span_of(bld_fac_r, bld_fac_next_r[10:0], bld_len_r);
    end
  end

  assign o_ref_valid = ref_valid_r;
  assign o_ref_line  = ref_r.line;
  assign o_ref_beats = ref_r.beats;
  assign o_ref_first = ref_r.first;
  assign o_ref_len   = ref_r.len;
  assign o_ref_word  = ref_r.word;
  assign o_fac_valid = fac_valid_r;
  assign o_fac_line  = fac_r.line;
  assign o_fac_beats = fac_r.beats;
  assign o_fac_first = fac_r.first;
  assign o_fac_len   = fac_r.len;
  assign o_fac_word  = fac_r.word;
  assign o_end       = end_r;
  assign o_idle      = !head_valid && !src_valid_r && !bld_valid_r && !ref_valid_r && !fac_valid_r;

`ifndef SYNTHESIS
  a_chunk_size :
  assert property (@(posedge i_clk) (CHUNK & (CHUNK - 1)) == 0 && CHUNK <= MAX_BAG_LEN);
  a_ref_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ref_valid && !i_ref_ready |=> o_ref_valid && $stable(
      ref_r
  ));
  a_fac_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fac_valid && !i_fac_ready |=> o_fac_valid && $stable(
      fac_r
  ));
  a_build_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bld_valid_r |-> bld_len_r != '0 && bld_len_r <= LEN_W'(CHUNK));
  a_rem_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> rem_next == src_rem_r - amount);
  a_build_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bld_valid_r |-> bld_room_r == LEN_W'(CHUNK) - bld_len_r);
  a_request_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ref_valid |-> o_ref_len != '0 && o_ref_beats != '0 &&
        32'(o_ref_beats) <= CHUNK / 16 + 1 && o_ref_first <= o_ref_beats);
  a_same_lengths :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    move |=> !fac_valid_r || fac_r.len == ref_r.len);
  a_end_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_end |-> !o_ref_valid && !o_fac_valid && !bld_valid_r);
`endif

endmodule
