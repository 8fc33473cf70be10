module msm_landing_issue
  import msm_pkg::*;
#(
    parameter int LINES = 1024,
    parameter int SLOTS = LINES / 4,
    parameter int RING_W = $clog2(LINES),
    parameter int SLOT_W = $clog2(SLOTS),
    parameter int WAITER_W = $clog2(MAX_WAITERS + 1),
    parameter int DIR_WAYS = 4,
    parameter int RD_DEPTH = 4
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic      [   LND_LINE_W:0]               i_merge_window,
    input  logic                                      i_iss_valid,
    output logic                                      o_iss_ready,
    input  iss_t                                      i_iss,
    output logic                                      o_rd_valid,
    input  logic                                      i_rd_ready,
    output rd_req_t                                   o_rd,
    output logic      [            1:0]               o_candidate_valid,
    output logic      [            1:0][  SLOT_W-1:0] o_candidate_slot,
    input  logic      [            1:0]               i_candidate_live,
    input  logic      [            1:0][WAITER_W-1:0] i_candidate_waiters,
    output logic                                      o_alloc_valid,
    output logic      [     SLOT_W-1:0]               o_alloc_slot,
    output logic      [     RING_W-1:0]               o_alloc_base,
    output logic      [ROW_LINES_W-1:0]               o_alloc_lines,
    output logic                                      o_merge_valid,
    output logic      [     SLOT_W-1:0]               o_merge_slot,
    output logic      [ROW_LINES_W-1:0]               o_merge_lines,
    output logic                                      o_merge_port,
    output logic                                      o_queue_valid,
    output row_meta_t                                 o_queue_meta,
    output logic      [     SLOT_W-1:0]               o_queue_slot,
    output logic      [     RING_W-1:0]               o_queue_base,
    output logic      [ROW_LINES_W-1:0]               o_queue_lines,
    output logic                                      o_idle
);

  localparam int DIR_SETS = SLOTS / DIR_WAYS;
  localparam int SET_W = $clog2(DIR_SETS);
  localparam int WAY_W = $clog2(DIR_WAYS);
  localparam int LINE_POS_W = RING_W + 1;
  localparam int RD_CNT_W = $clog2(RD_DEPTH + 3) + 1;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [SLOT_W-1:0]      slot;
  } dir_entry_t;

  typedef dir_entry_t [DIR_WAYS-1:0] dir_set_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_POS_W-1:0]  base;
    logic [ROW_LINES_W-1:0] lines;
  } slot_entry_t;

  // directory set of a line address, folded down by exclusive or
  function automatic logic [SET_W-1:0] dir_hash(input logic [LINE_ADDR_W-1:0] line);
    logic [SET_W-1:0] set;
    set = '0;
    for (int bit_index = 0; bit_index < LINE_ADDR_W; bit_index++) begin
      set[bit_index%SET_W] ^= line[bit_index];
    end
    return set;
  endfunction

  logic                                       accept;

  // pipeline registers
  logic                                       s1_valid_r;
  iss_t                                       s1_row_r;
  logic        [     SET_W-1:0]               s1_set_r;
  logic                                       s2_valid_r;
  iss_t                                       s2_row_r;
  logic        [     SET_W-1:0]               s2_set_r;
  dir_set_t                                   s2_word_r;
  logic                                       s2_hit_r;
  logic        [     WAY_W-1:0]               s2_way_r;
  logic        [    SLOT_W-1:0]               s2_slot_r;

  // last directory insert, bypassed around the RAM read latency
  logic                                       insert_valid_r;
  logic        [     SET_W-1:0]               insert_set_r;
  dir_set_t                                   insert_word_r;
  logic        [     WAY_W-1:0]               insert_way_r;
  logic        [    SLOT_W-1:0]               insert_slot_r;
  slot_entry_t                                insert_entry_r;

  logic        [    SLOT_W-1:0]               alloc_slot_r;
  logic        [LINE_POS_W-1:0]               alloc_line_r;
  logic        [     WAY_W-1:0]               replace_r;
  logic        [  DIR_SETS-1:0][DIR_WAYS-1:0] dir_valid_r;
  logic                                       iss_ready_r;

  // RAM ports
  dir_set_t                                   dir_rdata;
  dir_set_t                                   dir_wdata;
  slot_entry_t                                slot_rdata;
  slot_entry_t                                slot_wdata;

  // lookup stage
  dir_set_t                                   s1_word;
  logic        [  DIR_WAYS-1:0]               s1_match;
  logic                                       s1_hit;
  logic        [     WAY_W-1:0]               s1_way;

  // decision stage
  logic        [LINE_POS_W-1:0]               bypass_distance;
  logic        [LINE_POS_W-1:0]               ram_distance;
  logic                                       bypass_ok;
  logic                                       ram_ok;
  logic                                       merge;
  logic                                       fresh;
  logic        [    SLOT_W-1:0]               merge_slot;
  logic        [    RING_W-1:0]               merge_base;
  dir_set_t                                   s2_word;
  logic        [  DIR_WAYS-1:0]               s2_valid_ways;
  logic        [     WAY_W-1:0]               free_way;
  logic                                       free_way_found;
  logic        [     WAY_W-1:0]               victim;

  // read request queue
  rd_req_t                                    rd_push;
  logic                                       rd_push_ready;
  logic        [  RD_CNT_W-1:0]               rd_count;
  logic        [  RD_CNT_W-1:0]               rd_reserve;

  assign accept = i_iss_valid && iss_ready_r;
  assign o_iss_ready = iss_ready_r;

  msm_ram_1r1w #(
      .DEPTH(DIR_SETS),
      .WIDTH($bits(dir_set_t))
  ) u_dir (
      .i_clk  (i_clk),
      .i_re   (accept),
      .i_raddr(dir_hash(i_iss.line)),
      .o_rdata(dir_rdata),
      .i_we   (fresh),
      .i_waddr(s2_set_r),
      .i_wdata(dir_wdata)
  );

  // tag compare against the set as of the last insert
  always_comb begin
    s1_word = (insert_valid_r && insert_set_r == s1_set_r) ? insert_word_r : dir_rdata;
    for (int way = 0; way < DIR_WAYS; way++) begin
      s1_match[way] = dir_valid_r[s1_set_r][way] && s1_word[way].line == s1_row_r.line;
    end
    s1_hit = |s1_match;
    s1_way = '0;
    for (int way = DIR_WAYS - 1; way >= 0; way--) begin
      if (s1_match[way]) begin
        s1_way = WAY_W'(way);
      end
    end
  end

  msm_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH($bits(slot_entry_t))
  ) u_slot (
      .i_clk  (i_clk),
      .i_re   (s1_valid_r && s1_hit),
      .i_raddr(s1_word[s1_way].slot),
      .o_rdata(slot_rdata),
      .i_we   (fresh),
      .i_waddr(alloc_slot_r),
      .i_wdata(slot_wdata)
  );

  // merge candidates: the insert of the previous cycle, then the directory hit
  assign o_candidate_valid[0] = s2_valid_r && insert_valid_r;
  assign o_candidate_slot[0] = insert_slot_r;
  assign o_candidate_valid[1] = s2_valid_r && s2_hit_r;
  assign o_candidate_slot[1] = s2_slot_r;

  assign bypass_distance = alloc_line_r - insert_entry_r.base;
  assign ram_distance = alloc_line_r - slot_rdata.base;

  // A row joins only a read of its own line count. A read's error response
  // poisons every waiter, which is exact only when each waiter reads every line.
  assign bypass_ok = insert_valid_r
                  && insert_entry_r.line == s2_row_r.line
                  && i_candidate_live[0]
                  && i_candidate_waiters[0] < WAITER_W'(MAX_WAITERS)
                  && insert_entry_r.lines == s2_row_r.lines
                  && (LND_LINE_W + 1)'(bypass_distance) <= i_merge_window;

  // a slot allocated in the previous cycle is not yet in the slot RAM
  assign ram_ok = s2_hit_r
               && !(insert_valid_r && insert_slot_r == s2_slot_r)
               && slot_rdata.line == s2_row_r.line
               && i_candidate_live[1]
               && i_candidate_waiters[1] < WAITER_W'(MAX_WAITERS)
               && slot_rdata.lines == s2_row_r.lines
               && (LND_LINE_W + 1)'(ram_distance) <= i_merge_window;

  assign merge = s2_valid_r && (bypass_ok || ram_ok);
  assign fresh = s2_valid_r && !merge;
  assign merge_slot = bypass_ok ? insert_slot_r : s2_slot_r;
  assign merge_base = bypass_ok ? insert_entry_r.base[RING_W-1:0] : slot_rdata.base[RING_W-1:0];

  // directory insert, replacing the way that already holds the address if any
  always_comb begin
    s2_word = (insert_valid_r && insert_set_r == s2_set_r) ? insert_word_r : s2_word_r;
    s2_valid_ways = dir_valid_r[s2_set_r];
    free_way_found = !(&s2_valid_ways);
    free_way = '0;
    for (int way = DIR_WAYS - 1; way >= 0; way--) begin
      if (!s2_valid_ways[way]) begin
        free_way = WAY_W'(way);
      end
    end
    if (insert_valid_r && insert_entry_r.line == s2_row_r.line) begin
      victim = insert_way_r;
    end else if (s2_hit_r && !(insert_valid_r && insert_set_r == s2_set_r && insert_way_r == s2_way_r)) begin
      victim = s2_way_r;
    end else if (free_way_found) begin
      victim = free_way;
    end else begin
      victim = replace_r;
    end
    dir_wdata = s2_word;
    dir_wdata[victim].line = s2_row_r.line;
    dir_wdata[victim].slot = alloc_slot_r;
  end

  assign slot_wdata.line = s2_row_r.line;
  assign slot_wdata.base = alloc_line_r;
  assign slot_wdata.lines = s2_row_r.lines;

  // fresh rows go to the read engine
  assign rd_push.slot = LND_SLOT_W'(alloc_slot_r);
  assign rd_push.ring = LND_LINE_W'(alloc_line_r[RING_W-1:0]);
  assign rd_push.line = s2_row_r.line;
  assign rd_push.lines = s2_row_r.lines;
  assign rd_push.port = s2_row_r.port;

  msm_fifo #(
      .WIDTH($bits(rd_req_t)),
      .DEPTH(RD_DEPTH)
  ) u_rd_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(fresh),
      .o_push_ready(rd_push_ready),
      .i_push_data (rd_push),
      .o_pop_valid (o_rd_valid),
      .i_pop_ready (i_rd_ready),
      .o_pop_data  (o_rd),
      .o_count     (rd_count)
  );

  // rows already accepted keep room in the request queue, so the pipeline never stalls
  assign rd_reserve = rd_count + RD_CNT_W'(fresh) - RD_CNT_W'(o_rd_valid && i_rd_ready)
                    + RD_CNT_W'(accept) + RD_CNT_W'(s1_valid_r) + RD_CNT_W'(1);

  // every row takes a reader entry
  assign o_queue_valid = s2_valid_r;
  assign o_queue_meta = s2_row_r.meta;
  assign o_queue_slot = merge ? merge_slot : alloc_slot_r;
  assign o_queue_base = merge ? merge_base : alloc_line_r[RING_W-1:0];
  assign o_queue_lines = s2_row_r.lines;

  assign o_alloc_valid = fresh;
  assign o_alloc_slot = alloc_slot_r;
  assign o_alloc_base = alloc_line_r[RING_W-1:0];
  assign o_alloc_lines = s2_row_r.lines;
  assign o_merge_valid = merge;
  assign o_merge_slot = merge_slot;
  assign o_merge_lines = s2_row_r.lines;
  assign o_merge_port = s2_row_r.port;

  assign o_idle = !s1_valid_r && !s2_valid_r && !o_rd_valid;

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r     <= 1'b0;
      s2_valid_r     <= 1'b0;
      s2_hit_r       <= 1'b0;
      insert_valid_r <= 1'b0;
      alloc_slot_r   <= '0;
      alloc_line_r   <= '0;
      replace_r      <= '0;
      dir_valid_r    <= '0;
      iss_ready_r    <= 1'b0;
    end else begin
      s1_valid_r  <= accept;
      s2_valid_r  <= s1_valid_r;
      s2_hit_r    <= s1_valid_r && s1_hit;
      insert_valid_r <= fresh;
      iss_ready_r <= rd_reserve <= RD_CNT_W'(RD_DEPTH);
      if (fresh) begin
        alloc_slot_r <= alloc_slot_r + 1'b1;
        alloc_line_r <= alloc_line_r + LINE_POS_W'(s2_row_r.lines);
        dir_valid_r[s2_set_r][victim] <= 1'b1;
        if (!free_way_found) begin
          replace_r <= replace_r + 1'b1;
        end
      end
    end
  end

  // payload
  always_ff @(posedge i_clk) begin
    if (accept) begin
      s1_row_r <= i_iss;
      s1_set_r <= dir_hash(i_iss.line);
    end
    if (s1_valid_r) begin
      s2_row_r  <= s1_row_r;
      s2_set_r  <= s1_set_r;
      s2_word_r <= s1_word;
      s2_way_r  <= s1_way;
      s2_slot_r <= s1_word[s1_way].slot;
    end
    if (fresh) begin
      insert_set_r   <= s2_set_r;
      insert_word_r  <= dir_wdata;
      insert_way_r   <= victim;
      insert_slot_r  <= alloc_slot_r;
      insert_entry_r <= slot_wdata;
    end
  end

`ifndef SYNTHESIS
  a_iss_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_iss_valid && !o_iss_ready |=> i_iss_valid && $stable(
      i_iss
  ));
  a_iss_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> i_iss.lines != '0 && i_iss.lines <= ROW_LINES_W'(MAX_ROW_LINES));
  a_rd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fresh |-> rd_push_ready);
  a_merge_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    merge |-> (bypass_ok ? insert_entry_r.lines : slot_rdata.lines) == s2_row_r.lines);
  a_merge_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    merge |-> (bypass_ok ? i_candidate_live[0] : i_candidate_live[1]));

  c_eighth_waiter :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    merge && (bypass_ok ? i_candidate_waiters[0] : i_candidate_waiters[1]) == WAITER_W'(MAX_WAITERS - 1));
`endif

endmodule
