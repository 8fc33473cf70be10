module msm_fe_classify
  import msm_pkg::*;
#(
    parameter int TIER_LINES = 32768,
    parameter int LOC_DEPTH  = 16,
    parameter int NUM_SLOTS  = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // admitted bags
    input  logic                 i_bag_valid,
    output logic                 o_bag_ready,
    input  close_t               i_bag,
    input  logic   [TABLE_W-1:0] i_bag_tpos,
    input  logic                 i_bag_copy,
    input  logic                 i_bag_gate,

    // bag slots freed by the merger, and taken by backward bags
    input  logic                  i_slot_free,
    input  logic                  i_slot_take,
    output logic                  o_slot_avail,
    output logic [BAG_SLOT_W-1:0] o_slot_seq,

    // index and weight pairs
    input  logic        i_idx_valid,
    output logic        o_idx_ready,
    input  logic [31:0] i_idx_data [2],
    input  logic [ 1:0] i_idx_err,
    input  logic        i_idx_two,
    input  logic        i_idx_last,
    input  logic        i_wgt_valid,
    output logic        o_wgt_ready,
    input  logic [31:0] i_wgt_data [2],
    input  logic [ 1:0] i_wgt_err,

    // placement lookup
    output logic                    o_pl_req_valid,
    input  logic                    i_pl_req_ready,
    output logic                    o_pl_req_copy,
    output logic      [TABLE_W-1:0] o_pl_req_table,
    input  logic                    i_pl_rsp_valid,
    input  map_meta_t               i_pl_rsp_meta,
    input  map_word_t               i_pl_rsp_word,

    // bag record at the start of each bag
    output logic   o_info_valid,
    input  logic   i_info_ready,
    output close_t o_info,

    // located rows, two a cycle
    output logic        o_loc_valid,
    input  logic        i_loc_ready,
    output logic        o_loc_first,
    output logic        o_loc_last,
    output logic        o_loc_new_sample,
    output logic        o_loc_new_job,
    output logic  [1:0] o_loc_use,
    output tier_e       o_loc_tier      [2],
    output row_t        o_loc_row       [2],
    output err_t        o_loc_err,

    output logic o_idle
);

  localparam int SLOT_W = $clog2(NUM_SLOTS);
  localparam int LOOKUP_LAT = 2;
  localparam int CREDIT_W = BAG_SLOT_W + 1;
  localparam int LOCATE_LAT = 7;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_LOOKUP,
    SLOT_READY
  } slot_state_e;

  // per-lane side data through the locate pipeline
  typedef struct packed {
    logic        use_elem;
    logic        csr_err;
    logic [31:0] weight;
  } lane_t;

  // per-entry side data, carried on lane 0
  typedef struct packed {
    logic                    first;
    logic                    last;
    logic                    new_sample;
    logic                    new_job;
    logic [TABLE_W-1:0]      tpos;
    logic                    weighted;
    logic [BAG_SLOT_W-1:0]   bag;
    logic [DIM_W-1:0]        dim;
    logic [EXP_OFFSET_W-1:0] exp_offset;
    lane_t                   lane;
  } entry_t;

  typedef struct packed {
    logic        first;
    logic        last;
    logic        new_sample;
    logic        new_job;
    logic [1:0]  use_elem;
    tier_e [1:0] tier;
    row_t [1:0]  row;
    err_t        err;
  } loc_t;

  slot_state_e                         slot_state_r     [ NUM_SLOTS];
  close_t                              slot_bag_r       [ NUM_SLOTS];
  logic        [          TABLE_W-1:0] slot_tpos_r      [ NUM_SLOTS];
  logic                                slot_new_sample_r[ NUM_SLOTS];
  logic                                slot_new_job_r   [ NUM_SLOTS];
  map_meta_t                           slot_meta_r      [ NUM_SLOTS];
  map_word_t                           slot_word_r      [ NUM_SLOTS];
  logic        [           SLOT_W-1:0] fill_ptr_r;
  logic        [           SLOT_W-1:0] act_ptr_r;
  logic        [         CREDIT_W-1:0] credit_r;
  logic        [       BAG_SLOT_W-1:0] seq_r;
  logic                                started_r;
  logic                                lk_valid_r       [LOOKUP_LAT];
  logic        [           SLOT_W-1:0] lk_slot_r        [LOOKUP_LAT];
  logic        [       LOCATE_LAT-1:0] inflight_r;

  logic                                lookup_fire;
  close_t                              act_bag;
  logic                                act_ready;
  logic                                act_token;
  logic                                act_weighted;
  logic                                credit_ok;
  logic                                info_ok;
  logic                                pair_ok;
  logic                                issue;
  logic                                issue_pair;
  logic                                issue_last;
  entry_t                              entry;
  lane_t                               lane1;
  map_word_t                           words            [ NUM_SLOTS];
  map_meta_t                           metas            [ NUM_SLOTS];
  logic                                slots_free;
  logic        [                  1:0] loc_valid;
  tier_e                               loc_tier         [         2];
  fmt_e                                loc_fmt          [         2];
  logic        [      LINE_ADDR_W-1:0] loc_line         [         2];
  logic        [      ROW_LINES_W-1:0] loc_lines        [         2];
  logic        [                  1:0] loc_err;
  // a forward row needs neither, its address check covers the miss
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [                  1:0] loc_miss;
  logic        [                  1:0] loc_short;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t                              loc_entry;
  lane_t                               loc_lane1;
  loc_t                                loc_push;
  loc_t                                loc_head;
  logic                                loc_push_ready;
  logic        [$clog2(LOC_DEPTH+3):0] loc_count;

  // lookups ahead of the bag walk, one per free slot; the bag takes its bag slot here
  assign o_pl_req_valid = i_bag_valid && i_bag_gate && slot_state_r[fill_ptr_r] == SLOT_FREE &&
      credit_r != '0;
  assign o_pl_req_copy = i_bag_copy;
  assign o_pl_req_table = i_bag.table_id;
  assign lookup_fire = o_pl_req_valid && i_pl_req_ready;
  assign o_bag_ready = lookup_fire;

  // active bag
  assign act_bag = slot_bag_r[act_ptr_r];
  assign act_ready = slot_state_r[act_ptr_r] == SLOT_READY;
  assign act_token = act_bag.len == '0;
  assign act_weighted = act_bag.pool == POOL_WSUM;
  assign credit_ok = 32'(loc_count) + 32'($countones(inflight_r)) < LOC_DEPTH;
  assign info_ok = started_r || i_info_ready;
  assign pair_ok = i_idx_valid && (!act_weighted || i_wgt_valid);
  assign issue = act_ready && credit_ok && info_ok && (act_token || pair_ok);
  assign issue_pair = issue && !act_token;
  assign issue_last = issue && (act_token || i_idx_last);

  assign o_idx_ready = issue_pair;
  assign o_wgt_ready = issue_pair && act_weighted;

  always_comb begin
    o_info     = act_bag;
    o_info.dim = slot_meta_r[act_ptr_r].dim;
  end
  assign o_info_valid = act_ready && !started_r && credit_ok && (act_token || pair_ok);

  // entry into the locate lanes
  always_comb begin
    entry               = '0;
    entry.first         = !started_r;
    entry.last          = issue_last;
    entry.new_sample    = slot_new_sample_r[act_ptr_r];
    entry.new_job       = slot_new_job_r[act_ptr_r];
    entry.tpos          = slot_tpos_r[act_ptr_r];
    entry.weighted      = act_weighted;
    entry.bag           = act_bag.bag;
    entry.dim           = slot_meta_r[act_ptr_r].dim;
    entry.exp_offset    = slot_meta_r[act_ptr_r].exp_offset;
    entry.lane.use_elem = !act_token;
    entry.lane.csr_err  = !act_token && (i_idx_err[0] || (act_weighted && i_wgt_err[0]));
    entry.lane.weight   = act_weighted ? i_wgt_data[0] : FP32_ONE;
    lane1               = '0;
    lane1.use_elem      = !act_token && i_idx_two;
    lane1.csr_err       = lane1.use_elem && (i_idx_err[1] || (act_weighted && i_wgt_err[1]));
    lane1.weight        = act_weighted ? i_wgt_data[1] : FP32_ONE;
  end

  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      words[k] = slot_word_r[k];
      metas[k] = slot_meta_r[k];
    end
  end

  // slot sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_ptr_r <= '0;
      act_ptr_r  <= '0;
      credit_r   <= CREDIT_W'(BAG_SLOTS);
      seq_r      <= '0;
      started_r  <= 1'b0;
      inflight_r <= '0;
      for (int k = 0; k < NUM_SLOTS; k++) begin
        slot_state_r[k] <= SLOT_FREE;
      end
      for (int k = 0; k < LOOKUP_LAT; k++) begin
        lk_valid_r[k] <= 1'b0;
      end
    end else begin
      inflight_r <= {inflight_r[LOCATE_LAT-2:0], issue};
      credit_r   <= credit_r - CREDIT_W'(lookup_fire || i_slot_take) + CREDIT_W'(i_slot_free);
      if (lookup_fire || i_slot_take) begin
        seq_r <= seq_r + 1'b1;
      end

      lk_valid_r[0] <= lookup_fire;
      for (int k = 1; k < LOOKUP_LAT; k++) begin
        lk_valid_r[k] <= lk_valid_r[k-1];
      end

      if (lookup_fire) begin
        slot_state_r[fill_ptr_r] <= SLOT_LOOKUP;
        fill_ptr_r               <= fill_ptr_r + 1'b1;
      end
      if (lk_valid_r[LOOKUP_LAT-1]) begin
        slot_state_r[lk_slot_r[LOOKUP_LAT-1]] <= SLOT_READY;
      end
      // the word is read by the first two locate stages, in the cycle of the last issue
      // and the next; a refill lands no earlier than three cycles after the free
      if (issue_last) begin
        slot_state_r[act_ptr_r] <= SLOT_FREE;
      end

      if (issue_last) begin
        act_ptr_r <= act_ptr_r + 1'b1;
        started_r <= 1'b0;
      end else if (issue) begin
        started_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (lookup_fire) begin
      slot_bag_r[fill_ptr_r]        <= i_bag;
      slot_bag_r[fill_ptr_r].bag    <= seq_r;
      slot_tpos_r[fill_ptr_r]       <= i_bag_tpos;
      slot_new_sample_r[fill_ptr_r] <= i_bag_tpos == '0;
      slot_new_job_r[fill_ptr_r]    <= i_bag_tpos == '0 && i_bag.sample == '0;
    end
    lk_slot_r[0] <= fill_ptr_r;
    for (int k = 1; k < LOOKUP_LAT; k++) begin
      lk_slot_r[k] <= lk_slot_r[k-1];
    end
  end

  // lookup results per slot
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot_map
    always_ff @(posedge i_clk) begin
      if (i_pl_rsp_valid && lk_slot_r[LOOKUP_LAT-1] == SLOT_W'(slot)) begin
        slot_meta_r[slot] <= i_pl_rsp_meta;
        slot_word_r[slot] <= i_pl_rsp_word;
      end
    end
  end

  // two locate lanes
  msm_row_locate #(
      .TIER_LINES(TIER_LINES),
      .NUM_WORDS (NUM_SLOTS),
      .SIDE_W    ($bits(entry_t))
  ) u_locate0 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .i_index(i_idx_data[0]),
      .i_sel  (act_ptr_r),
      .i_side (entry),
      .i_words(words),
      .i_metas(metas),
      .o_valid(loc_valid[0]),
      .o_tier (loc_tier[0]),
      .o_fmt  (loc_fmt[0]),
      .o_line (loc_line[0]),
      .o_lines(loc_lines[0]),
      .o_err  (loc_err[0]),
      .o_miss (loc_miss[0]),
      .o_short(loc_short[0]),
      .o_side (loc_entry)
  );

  msm_row_locate #(
      .TIER_LINES(TIER_LINES),
      .NUM_WORDS (NUM_SLOTS),
      .SIDE_W    ($bits(lane_t))
  ) u_locate1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .i_index(i_idx_data[1]),
      .i_sel  (act_ptr_r),
      .i_side (lane1),
      .i_words(words),
      .i_metas(metas),
      .o_valid(loc_valid[1]),
      .o_tier (loc_tier[1]),
      .o_fmt  (loc_fmt[1]),
      .o_line (loc_line[1]),
      .o_lines(loc_lines[1]),
      .o_err  (loc_err[1]),
      .o_miss (loc_miss[1]),
      .o_short(loc_short[1]),
      .o_side (loc_lane1)
  );

  // located pair: rows without an address or fetch error go on
  always_comb begin
    lane_t lanes[2];
    lanes[0]            = loc_entry.lane;
    lanes[1]            = loc_lane1;
    loc_push            = '0;
    loc_push.first      = loc_entry.first;
    loc_push.last       = loc_entry.last;
    loc_push.new_sample = loc_entry.new_sample;
    loc_push.new_job    = loc_entry.new_job;
    for (int k = 0; k < 2; k++) begin
      loc_push.use_elem[k]            = lanes[k].use_elem && !lanes[k].csr_err && !loc_err[k];
      loc_push.tier[k]                = loc_tier[k];
      loc_push.row[k].line            = loc_line[k];
      loc_push.row[k].lines           = loc_lines[k];
      loc_push.row[k].meta.tpos       = loc_entry.tpos;
      loc_push.row[k].meta.bag        = loc_entry.bag;
      loc_push.row[k].meta.fmt        = loc_fmt[k];
      loc_push.row[k].meta.dim        = loc_entry.dim;
      loc_push.row[k].meta.exp_offset = loc_entry.exp_offset;
      loc_push.row[k].meta.weighted   = loc_entry.weighted;
      loc_push.row[k].meta.weight     = lanes[k].weight;
      if (lanes[k].use_elem && lanes[k].csr_err) begin
        loc_push.err.csr_resp = 1'b1;
      end
      if (lanes[k].use_elem && !lanes[k].csr_err && loc_err[k]) begin
        loc_push.err.row_addr = 1'b1;
      end
    end
  end

  msm_fifo #(
      .WIDTH($bits(loc_t)),
      .DEPTH(LOC_DEPTH)
  ) u_loc_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(loc_valid[0]),
      .o_push_ready(loc_push_ready),
      .i_push_data (loc_push),
      .o_pop_valid (o_loc_valid),
      .i_pop_ready (i_loc_ready),
      .o_pop_data  (loc_head),
      .o_count     (loc_count)
  );

  assign o_loc_first = loc_head.first;
  assign o_loc_last = loc_head.last;
  assign o_loc_new_sample = loc_head.new_sample;
  assign o_loc_new_job = loc_head.new_job;
  assign o_loc_use = loc_head.use_elem;
  assign o_loc_tier[0] = loc_head.tier[0];
  assign o_loc_tier[1] = loc_head.tier[1];
  assign o_loc_row[0] = loc_head.row[0];
  assign o_loc_row[1] = loc_head.row[1];
  assign o_loc_err = loc_head.err;

  always_comb begin
    slots_free = 1'b1;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (slot_state_r[k] != SLOT_FREE) begin
        slots_free = 1'b0;
      end
    end
  end

  assign o_slot_avail = credit_r != '0;
  assign o_slot_seq = seq_r;

  assign o_idle = slots_free && inflight_r == '0 && !o_loc_valid;

`ifndef SYNTHESIS
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(BAG_SLOTS));
  a_credit_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_free |-> credit_r != CREDIT_W'(BAG_SLOTS) || lookup_fire || i_slot_take);
  a_slot_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_take |-> credit_r != '0 && !lookup_fire && slots_free);
  a_slots_pow2 :
  assert property (@(posedge i_clk) (NUM_SLOTS & (NUM_SLOTS - 1)) == 0 && NUM_SLOTS >= 2);
  a_rsp_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lk_valid_r[LOOKUP_LAT-1] |-> slot_state_r[lk_slot_r[LOOKUP_LAT-1]] == SLOT_LOOKUP);
  a_fill_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lookup_fire |-> fill_ptr_r != act_ptr_r || !act_ready);
  a_rsp_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pl_rsp_valid == lk_valid_r[LOOKUP_LAT-1]);
  a_loc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loc_valid[0] |-> loc_push_ready);
  a_lanes_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loc_valid[0] == loc_valid[1]);
  a_weights_follow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue_pair && act_weighted |-> i_wgt_valid);
  a_info_with_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && !started_r |-> o_info_valid && i_info_ready);
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pl_req_valid && !i_pl_req_ready |=> o_pl_req_valid && $stable(
      o_pl_req_table
  ));
`endif

endmodule
