module msm_onchip_rows
  import msm_pkg::*;
#(
    parameter int NUM_BANKS = 16,
    parameter int ROB_DEPTH = 16,
    parameter int WINDOW = 4,
    localparam int ROB_IDX_W = $clog2(ROB_DEPTH),
    localparam int BANK_W = $clog2(NUM_BANKS),
    localparam int TIER_LINE_W = BANK_W + $clog2(BANK_WORDS)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_live,
    input  logic                     i_row_valid,
    output logic                     o_row_ready,
    input  row_t                     i_row,
    output logic                     o_rb_valid,
    input  logic                     i_rb_ready,
    output rbeat_t                   o_rb,
    input  logic                     i_block_valid,
    input  logic   [     BANK_W-1:0] i_block_bank,
    output logic                     o_lo_grant,
    output logic   [TIER_LINE_W-1:0] o_lo_line,
    output logic   [  ROB_IDX_W-1:0] o_lo_tag,
    output logic                     o_hi_grant,
    output logic   [TIER_LINE_W-1:0] o_hi_line,
    output logic   [  ROB_IDX_W-1:0] o_hi_tag,
    input  logic                     i_lo_done,
    input  logic   [  ROB_IDX_W-1:0] i_lo_tag,
    input  logic   [     LINE_W-1:0] i_lo_data,
    input  logic                     i_lo_uncorr,
    input  logic                     i_hi_done,
    input  logic   [  ROB_IDX_W-1:0] i_hi_tag,
    input  logic   [     LINE_W-1:0] i_hi_data,
    input  logic                     i_hi_uncorr,
    output logic                     o_idle
);

  localparam int PTR_W = ROB_IDX_W + 1;
  localparam int WIN_W = $clog2(WINDOW + 1);

  typedef struct packed {
    row_meta_t meta;
    logic [RBEAT_IDX_W-1:0] beat;
    logic beat_last;
    logic has_hi;
  } beat_info_t;

  typedef struct packed {
    logic uncorr;
    logic [LINE_W-1:0] data;
  } half_t;

  // row expander
  logic                         row_valid_r;
  row_meta_t                    row_meta_r;
  logic       [TIER_LINE_W-1:0] row_line_r;
  logic       [ROW_LINES_W-1:0] row_left_r;
  logic       [RBEAT_IDX_W-1:0] row_beat_r;
  logic                         alloc;
  logic                         alloc_last;
  logic                         alloc_has_hi;
  logic                         row_take;

  // reorder buffer state
  logic       [      PTR_W-1:0] alloc_ptr_r;
  logic       [      PTR_W-1:0] grant_ptr_r;
  logic       [      PTR_W-1:0] head_ptr_r;
  logic       [  ROB_DEPTH-1:0] head_hot_r;
  logic                         rob_empty_r;
  logic       [      PTR_W-1:0] used;
  logic                         rob_full_r;
  logic       [      PTR_W-1:0] ungranted;
  logic       [  ROB_DEPTH-1:0] lo_req_r;
  logic       [  ROB_DEPTH-1:0] hi_req_r;
  logic       [  ROB_DEPTH-1:0] lo_done_r;
  logic       [  ROB_DEPTH-1:0] hi_done_r;
  logic       [TIER_LINE_W-1:0] lo_line_r      [ROB_DEPTH];
  logic       [TIER_LINE_W-1:0] hi_line_r      [ROB_DEPTH];
  logic       [  ROB_IDX_W-1:0] alloc_idx;
  logic       [  ROB_IDX_W-1:0] head_idx;

  // grant window
  logic       [  ROB_IDX_W-1:0] win_idx        [   WINDOW];
  logic       [     WINDOW-1:0] win_valid;
  logic       [TIER_LINE_W-1:0] win_lo_line    [   WINDOW];
  logic       [TIER_LINE_W-1:0] win_hi_line    [   WINDOW];
  logic       [     WINDOW-1:0] hi_lo_clash;
  logic       [     WINDOW-1:0] lo_elig;
  logic       [     WINDOW-1:0] hi_elig;
  logic       [     WINDOW-1:0] lo_pick;
  logic       [     WINDOW-1:0] hi_pick;
  logic       [     WINDOW-1:0] win_clear;
  logic       [  ROB_IDX_W-1:0] lo_idx;
  logic       [  ROB_IDX_W-1:0] hi_idx;
  logic       [      WIN_W-1:0] advance;
  logic                         run;
  logic       [  ROB_DEPTH-1:0] lo_req_granted;
  logic       [  ROB_DEPTH-1:0] hi_req_granted;

  // output queue
  logic                         head_ready;
  logic                         rd_issue;
  logic                         rd_pend_r;
  logic       [            1:0] occ_r;
  logic       [            1:0] occ_after_pop;
  logic                         pop;
  rbeat_t                       out_head_r;
  rbeat_t                       out_tail_r;
  rbeat_t                       rd_beat;
  beat_info_t                   info_wdata;
  beat_info_t                   info_rdata;
  half_t                        lo_rdata;
  half_t                        hi_rdata;

  // row expander
  assign alloc_has_hi = row_left_r > ROW_LINES_W'(1);
  assign alloc_last   = row_left_r <= ROW_LINES_W'(2);
  assign alloc        = row_valid_r && !rob_full_r;
  assign row_take     = i_row_valid && o_row_ready;
  assign o_row_ready  = i_live && (!row_valid_r || (alloc && alloc_last));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= 1'b0;
    end else if (row_take) begin
      row_valid_r <= 1'b1;
    end else if (alloc && alloc_last) begin
      row_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_take) begin
      row_meta_r <= i_row.meta;
      row_line_r <= i_row.line[TIER_LINE_W-1:0];
      row_left_r <= i_row.lines;
      row_beat_r <= '0;
    end else if (alloc) begin
      row_line_r <= row_line_r + TIER_LINE_W'(2);
      row_left_r <= row_left_r - ROW_LINES_W'(2);
      row_beat_r <= row_beat_r + 1'b1;
    end
  end

  // pointers and occupancy
  assign alloc_idx = alloc_ptr_r[ROB_IDX_W-1:0];
  assign head_idx  = head_ptr_r[ROB_IDX_W-1:0];
  assign used      = alloc_ptr_r - head_ptr_r;
  assign ungranted = alloc_ptr_r - grant_ptr_r;

  // grant window, oldest first
  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      win_idx[i] = grant_ptr_r[ROB_IDX_W-1:0] + ROB_IDX_W'(i);
      win_valid[i] = ungranted > PTR_W'(i);
      win_lo_line[i] = lo_line_r[win_idx[i]];
      win_hi_line[i] = hi_line_r[win_idx[i]];
      lo_elig[i]     = win_valid[i] && lo_req_r[win_idx[i]]
          && !(i_block_valid && win_lo_line[i][BANK_W-1:0] == i_block_bank);
    end
  end

  always_comb begin
    lo_pick = '0;
    for (int i = WINDOW - 1; i >= 0; i--) begin
      if (lo_elig[i]) begin
        lo_pick = WINDOW'(1) << i;
      end
    end
  end

  always_comb begin
    lo_idx = '0;
    for (int i = 0; i < WINDOW; i++) begin
      if (lo_pick[i]) begin
        lo_idx = win_idx[i];
      end
    end
  end

  // every high line is compared with every low line of the window, so the
  // high pick waits on the low pick only through the final and-or
  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      hi_lo_clash[i] = 1'b0;
      for (int j = 0; j < WINDOW; j++) begin
        if (lo_pick[j] && win_hi_line[i][BANK_W-1:0] == win_lo_line[j][BANK_W-1:0]) begin
          hi_lo_clash[i] = 1'b1;
        end
      end
      hi_elig[i] = win_valid[i] && hi_req_r[win_idx[i]]
          && !(i_block_valid && win_hi_line[i][BANK_W-1:0] == i_block_bank) && !hi_lo_clash[i];
    end
  end

  always_comb begin
    hi_pick = '0;
    for (int i = WINDOW - 1; i >= 0; i--) begin
      if (hi_elig[i]) begin
        hi_pick = WINDOW'(1) << i;
      end
    end
  end

  always_comb begin
    hi_idx = '0;
    for (int i = 0; i < WINDOW; i++) begin
      if (hi_pick[i]) begin
        hi_idx = win_idx[i];
      end
    end
  end

  always_comb begin
    o_lo_line = '0;
    o_hi_line = '0;
    for (int i = 0; i < WINDOW; i++) begin
      o_lo_line = o_lo_line | (win_lo_line[i] & {TIER_LINE_W{lo_pick[i]}});
      o_hi_line = o_hi_line | (win_hi_line[i] & {TIER_LINE_W{hi_pick[i]}});
    end
  end

  assign o_lo_grant = |lo_pick;
  assign o_lo_tag   = lo_idx;
  assign o_hi_grant = |hi_pick;
  assign o_hi_tag   = hi_idx;

  // requests left after this cycle's grants
  always_comb begin
    lo_req_granted = lo_req_r;
    hi_req_granted = hi_req_r;
    if (o_lo_grant) begin
      lo_req_granted[lo_idx] = 1'b0;
    end
    if (o_hi_grant) begin
      hi_req_granted[hi_idx] = 1'b0;
    end
  end

  // the grant pointer skips the leading run of fully granted beats
  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      win_clear[i] = win_valid[i] && (!lo_req_r[win_idx[i]] || lo_pick[i])
          && (!hi_req_r[win_idx[i]] || hi_pick[i]);
    end
    advance = '0;
    run     = 1'b1;
    for (int i = 0; i < WINDOW; i++) begin
      run = run && win_clear[i];
      if (run) begin
        advance = WIN_W'(i + 1);
      end
    end
  end

  // entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r <= '0;
      grant_ptr_r <= '0;
      head_ptr_r  <= '0;
      head_hot_r  <= ROB_DEPTH'(1);
      rob_full_r  <= 1'b0;
      rob_empty_r <= 1'b1;
      lo_req_r    <= '0;
      hi_req_r    <= '0;
      lo_done_r   <= '0;
      hi_done_r   <= '0;
    end else begin
      lo_req_r <= lo_req_granted;
      hi_req_r <= hi_req_granted;
      if (i_lo_done) begin
        lo_done_r[i_lo_tag] <= 1'b1;
      end
      if (i_hi_done) begin
        hi_done_r[i_hi_tag] <= 1'b1;
      end
      if (alloc) begin
        lo_req_r[alloc_idx]  <= 1'b1;
        hi_req_r[alloc_idx]  <= alloc_has_hi;
        lo_done_r[alloc_idx] <= 1'b0;
        hi_done_r[alloc_idx] <= !alloc_has_hi;
        alloc_ptr_r          <= alloc_ptr_r + 1'b1;
      end
      grant_ptr_r <= grant_ptr_r + PTR_W'(advance);
      if (rd_issue) begin
        head_ptr_r <= head_ptr_r + 1'b1;
        head_hot_r <= {head_hot_r[ROB_DEPTH-2:0], head_hot_r[ROB_DEPTH-1]};
      end
      // full is kept in a flop so that the row ready does not wait on the
      // pointer difference, whose head pointer has a wide fan-out
      rob_full_r  <= !rd_issue && (rob_full_r || (alloc && used == PTR_W'(ROB_DEPTH - 1)));
      rob_empty_r <= !alloc && (rob_empty_r || (rd_issue && used == PTR_W'(1)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      lo_line_r[alloc_idx] <= row_line_r;
      hi_line_r[alloc_idx] <= row_line_r + 1'b1;
    end
  end

  // beat data and info
  assign info_wdata.meta      = row_meta_r;
  assign info_wdata.beat      = row_beat_r;
  assign info_wdata.beat_last = alloc_last;
  assign info_wdata.has_hi    = alloc_has_hi;

  msm_ram_1r1w #(
      .DEPTH(ROB_DEPTH),
      .WIDTH($bits(beat_info_t))
  ) u_info (
      .i_clk  (i_clk),
      .i_re   (rd_issue),
      .i_raddr(head_idx),
      .o_rdata(info_rdata),
      .i_we   (alloc),
      .i_waddr(alloc_idx),
      .i_wdata(info_wdata)
  );

  msm_ram_1r1w #(
      .DEPTH(ROB_DEPTH),
      .WIDTH($bits(half_t))
  ) u_lo (
      .i_clk  (i_clk),
      .i_re   (rd_issue),
      .i_raddr(head_idx),
      .o_rdata(lo_rdata),
      .i_we   (i_lo_done),
      .i_waddr(i_lo_tag),
      .i_wdata({i_lo_uncorr, i_lo_data})
  );

  msm_ram_1r1w #(
      .DEPTH(ROB_DEPTH),
      .WIDTH($bits(half_t))
  ) u_hi (
      .i_clk  (i_clk),
      .i_re   (rd_issue),
      .i_raddr(head_idx),
      .o_rdata(hi_rdata),
      .i_we   (i_hi_done),
      .i_waddr(i_hi_tag),
      .i_wdata({i_hi_uncorr, i_hi_data})
  );

  // Head read; a read starts only when the output queue has room for it. The
  // head entry is picked by a one-hot copy of the head pointer, because the
  // binary one drives every read address and would slow the read issue.
  assign head_ready    = !rob_empty_r && (head_hot_r & lo_done_r & hi_done_r) != '0;
  assign pop           = o_rb_valid && i_rb_ready;
  assign occ_after_pop = occ_r - 2'(pop);
  assign rd_issue      = head_ready && (occ_after_pop + 2'(rd_pend_r)) < 2'd2;

  always_comb begin
    rd_beat                = '0;
    rd_beat.meta           = info_rdata.meta;
    rd_beat.beat           = info_rdata.beat;
    rd_beat.beat_last      = info_rdata.beat_last;
    rd_beat.err.ecc_uncorr = lo_rdata.uncorr || (info_rdata.has_hi && hi_rdata.uncorr);
    rd_beat.data           = {hi_rdata.data, lo_rdata.data};
  end

  // output queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pend_r <= 1'b0;
      occ_r     <= '0;
    end else begin
      rd_pend_r <= rd_issue;
      occ_r     <= occ_after_pop + 2'(rd_pend_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      out_head_r <= occ_r == 2'd2 ? out_tail_r : rd_beat;
      if (occ_r == 2'd2 && rd_pend_r) begin
        out_tail_r <= rd_beat;
      end
    end else if (rd_pend_r) begin
      if (occ_r == 2'd0) begin
        out_head_r <= rd_beat;
      end else begin
        out_tail_r <= rd_beat;
      end
    end
  end

  assign o_rb_valid = occ_r != '0;
  assign o_rb       = out_head_r;
  assign o_idle     = !row_valid_r && rob_empty_r && !rd_pend_r && occ_r == '0;

`ifndef SYNTHESIS
  a_row_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_valid |-> i_row.lines != '0);
  a_row_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_row_valid && !o_row_ready |=> i_row_valid && $stable(
      i_row
  ));
  a_rb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rb_valid && !i_rb_ready |=> o_rb_valid && $stable(
      o_rb
  ));
  a_rob_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    used <= PTR_W'(ROB_DEPTH) && ungranted <= used);
  a_rob_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rob_full_r == (used == PTR_W'(ROB_DEPTH)));
  a_rob_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rob_empty_r == (used == '0));
  a_head_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_hot_r == ROB_DEPTH'(1) << head_idx);
  a_occ_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_r + 2'(rd_pend_r) <= 2'd2);
  a_grant_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lo_grant && o_hi_grant |-> o_lo_line[BANK_W-1:0] != o_hi_line[BANK_W-1:0]);
  a_grant_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_block_valid && o_lo_grant |-> o_lo_line[BANK_W-1:0] != i_block_bank);
  a_done_once_lo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lo_done |-> !lo_done_r[i_lo_tag]);
  a_done_once_hi :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hi_done |-> !hi_done_r[i_hi_tag]);
`endif

endmodule
