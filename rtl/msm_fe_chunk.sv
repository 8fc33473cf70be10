module msm_fe_chunk
  import msm_pkg::*;
  import msm_fe_pkg::*;
#(
    parameter int CHUNK   = ARRAY_CHUNK,
    parameter int COUNT_W = REF_CNT_W,
    parameter int BEATS_W = 7,
    parameter int DEPTH   = 4,
    parameter bit ALIGN   = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // arrays to fetch; an end entry fetches nothing and is reported once reached
    input  logic                     i_arr_valid,
    output logic                     o_arr_ready,
    input  logic [  WORD_ADDR_W-1:0] i_arr_word,
    input  logic [      COUNT_W-1:0] i_arr_count,
    input  logic                     i_arr_end,
    output logic [$clog2(DEPTH+3):0] o_arr_count,

    // element fetches of at most CHUNK elements, aligned to CHUNK after the first when ALIGN
    output logic                   o_req_valid,
    input  logic                   i_req_ready,
    output logic [LINE_ADDR_W-1:0] o_req_line,
    output logic [    BEATS_W-1:0] o_req_beats,
    output logic [    BEATS_W-1:0] o_req_first,
    output logic [  BAG_LEN_W-1:0] o_req_len,
    output logic [            3:0] o_req_word,

    output logic o_end,
    output logic o_idle
);

  localparam int CHUNK_LOG = $clog2(CHUNK);

  typedef struct packed {
    logic [WORD_ADDR_W-1:0] word;
    logic [COUNT_W-1:0]     count;
    logic                   last;
  } arr_t;

  arr_t                   arr_push;
  arr_t                   head;
  logic                   head_valid;
  logic                   head_pop;
  logic                   busy_r;
  logic [WORD_ADDR_W-1:0] word_r;
  logic [    COUNT_W-1:0] rem_r;
  logic                   out_valid_r;
  logic [LINE_ADDR_W-1:0] out_line_r;
  logic [    BEATS_W-1:0] out_beats_r;
  logic [    BEATS_W-1:0] out_first_r;
  logic [  BAG_LEN_W-1:0] out_len_r;
  logic [            3:0] out_word_r;
  logic                   end_r;

  logic                   out_free;
  logic                   emit;
  logic [    COUNT_W-1:0] room;
  logic [    COUNT_W-1:0] len;
  // only the line bits within a chunk count
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORD_ADDR_W-1:0] last_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    BEATS_W-1:0] beats;
  logic [    BEATS_W-1:0] page_left;

  assign arr_push = '{word: i_arr_word, count: i_arr_count, last: i_arr_end};

  msm_fifo #(
      .WIDTH($bits(arr_t)),
      .DEPTH(DEPTH)
  ) u_arrays (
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

  // an entry is loaded when the previous one has issued its last chunk; the end entry
  // waits for that chunk to be taken, so the end means every fetch is handed on
  assign head_pop = head_valid && !busy_r && !(head.last && out_valid_r);

  // next chunk: up to the next CHUNK boundary, or CHUNK elements so that two arrays
  // of one length split alike
  assign out_free = !out_valid_r || i_req_ready;
  assign emit = busy_r && out_free;
  assign room = ALIGN ? COUNT_W'(CHUNK) - COUNT_W'(word_r[CHUNK_LOG-1:0]) : COUNT_W'(CHUNK);
  assign len = rem_r < room ? rem_r : room;
  assign last_word = word_r + WORD_ADDR_W'(len) - 1'b1;
  assign beats = BEATS_W'(last_word[CHUNK_LOG+4:4] - word_r[CHUNK_LOG+4:4]) + 1'b1;
  assign page_left = BEATS_W'(7'd64 - 7'(word_r[9:4]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= 1'b0;
      out_valid_r <= 1'b0;
      end_r       <= 1'b0;
    end else begin
      end_r <= head_pop && head.last;
      if (head_pop && !head.last && head.count != '0) begin
        busy_r <= 1'b1;
      end else if (emit && len == rem_r) begin
        busy_r <= 1'b0;
      end
      if (emit) begin
        out_valid_r <= 1'b1;
      end else if (i_req_ready) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_pop) begin
      word_r <= head.word;
      rem_r  <= head.count;
    end else if (emit) begin
      word_r <= word_r + WORD_ADDR_W'(len);
      rem_r  <= rem_r - len;
    end
    if (emit) begin
      out_line_r  <= word_r[WORD_ADDR_W-1:4];
      out_beats_r <= beats;
      out_first_r <= beats < page_left ? beats : page_left;
      out_len_r   <= BAG_LEN_W'(len);
      out_word_r  <= word_r[3:0];
    end
  end

  assign o_req_valid = out_valid_r;
  assign o_req_line  = out_line_r;
  assign o_req_beats = out_beats_r;
  assign o_req_first = out_first_r;
  assign o_req_len   = out_len_r;
  assign o_req_word  = out_word_r;
  assign o_end       = end_r;
  assign o_idle      = !head_valid && !busy_r && !out_valid_r;

`ifndef SYNTHESIS
  a_chunk_pow2 :
  assert property (@(posedge i_clk) (CHUNK & (CHUNK - 1)) == 0 && CHUNK <= MAX_BAG_LEN);
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      {o_req_line, o_req_beats, o_req_len, o_req_word}
  ));
  a_req_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid |-> o_req_len != '0 && o_req_beats != '0 &&
        32'(o_req_beats) <= (CHUNK + 15) / 16 + 32'(!ALIGN) && (!ALIGN || o_req_first == o_req_beats));
  a_end_after_chunks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_end |-> !o_req_valid && !busy_r);
`endif

endmodule
