module msm_optim_stage_formal
  import msm_pkg::*;
#(
    parameter bit PAIR = 0,
    parameter bit RAM_KEPT = 1,
    parameter int DIM_LIMIT = 64
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_rec_valid,
    input upd_t                     i_rec,
    input optim_e                   i_optim,
    input logic                     i_on_tb_valid,
    input tbeat_t                   i_on_tb,
    input logic                     i_off_tb_valid,
    input tbeat_t                   i_off_tb,
    input logic                     i_retire,
    input logic                     i_rd_valid,
    input logic   [PBEAT_IDX_W-1:0] i_rd_beat,
    input logic                     i_track
);

  localparam int ENTRIES = STAGE_ENTRIES;
  localparam int LIVE_W = $clog2(ENTRIES + 1) + 1;

  logic                     rec_ready;
  logic                     on_ready;
  logic                     off_ready;
  logic                     head_valid;
  upd_t                     head;
  logic [             31:0] head_state;
  logic                     head_tgt_poison;
  logic                     head_st_poison;
  logic [PART_LANES*32-1:0] rd_data;

  msm_optim_stage u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rec_valid      (i_rec_valid),
      .o_rec_ready      (rec_ready),
      .i_rec            (i_rec),
      .i_optim          (i_optim),
      .i_on_tb_valid    (i_on_tb_valid),
      .o_on_tb_ready    (on_ready),
      .i_on_tb          (i_on_tb),
      .i_off_tb_valid   (i_off_tb_valid),
      .o_off_tb_ready   (off_ready),
      .i_off_tb         (i_off_tb),
      .o_head_valid     (head_valid),
      .o_head           (head),
      .o_head_state     (head_state),
      .o_head_tgt_poison(head_tgt_poison),
      .o_head_st_poison (head_st_poison),
      .i_retire         (i_retire),
      .i_rd_valid       (i_rd_valid),
      .i_rd_beat        (i_rd_beat),
      .o_rd_data        (rd_data)
  );

  // reset in the first cycle only
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  e_reset :
  assume property (@(posedge i_clk) i_rst_n == !first_r);

  // Records carry consecutive bag numbers from any start, as a backward job
  // numbers its bags. Target and state beats carry any bag. A beat or record
  // is held until taken, and only the fields that admission reads are held.
  // The optimizer reads and retires only a complete head, and the job holds
  // the optimizer.
  logic                  load;
  logic                  on_take;
  logic                  off_take;
  logic                  started_r;
  logic [BAG_SLOT_W-1:0] next_bag_r;
  logic                  rec_held_r;
  logic [BAG_SLOT_W-1:0] rec_held_bag_r;
  logic                  on_held_r;
  logic [BAG_SLOT_W+1:0] on_held_data_r;
  logic                  off_held_r;
  logic [BAG_SLOT_W+1:0] off_held_data_r;
  logic                  optim_r;

  assign load     = i_rec_valid && rec_ready;
  assign on_take  = i_on_tb_valid && on_ready;
  assign off_take = i_off_tb_valid && off_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else if (load) begin
      started_r  <= 1'b1;
      next_bag_r <= i_rec.bag + 1'b1;
    end
    rec_held_r      <= i_rst_n && i_rec_valid && !rec_ready;
    rec_held_bag_r  <= i_rec.bag;
    on_held_r       <= i_rst_n && i_on_tb_valid && !on_ready;
    on_held_data_r  <= {i_on_tb.bag, i_on_tb.state, i_on_tb.beat_last};
    off_held_r      <= i_rst_n && i_off_tb_valid && !off_ready;
    off_held_data_r <= {i_off_tb.bag, i_off_tb.state, i_off_tb.beat_last};
    optim_r         <= i_optim;
  end

  e_rec_order :
  assume property (@(posedge i_clk)
    !i_rec_valid || (i_rec.kind == UPD_ROW && (!started_r || i_rec.bag == next_bag_r)));
  e_rec_stable :
  assume property (@(posedge i_clk) !rec_held_r || (i_rec_valid && i_rec.bag == rec_held_bag_r));
  e_on_stable :
  assume property (@(posedge i_clk)
    !on_held_r || (i_on_tb_valid && {i_on_tb.bag, i_on_tb.state, i_on_tb.beat_last} == on_held_data_r));
  e_off_stable :
  assume property (@(posedge i_clk)
    !off_held_r || (i_off_tb_valid && {i_off_tb.bag, i_off_tb.state, i_off_tb.beat_last}
                    == off_held_data_r));
  e_on_targets :
  assume property (@(posedge i_clk) !i_on_tb_valid || !i_on_tb.state);
  e_head_use :
  assume property (@(posedge i_clk) (!i_retire && !i_rd_valid) || head_valid);
  e_optim :
  assume property (@(posedge i_clk) first_r || i_optim == optim_r);

  // The oldest unretired bag, counted here from the records and retirements.
  // While no bag is staged the oldest unretired one is the next record.
  logic [BAG_SLOT_W-1:0] oldest_r;
  logic [    LIVE_W-1:0] live_r;
  logic [BAG_SLOT_W-1:0] oldest;
  logic [BAG_SLOT_W-1:0] rec_dist;
  logic [BAG_SLOT_W-1:0] on_dist;
  logic [BAG_SLOT_W-1:0] off_dist;

  assign oldest   = live_r == '0 ? i_rec.bag : oldest_r;
  assign rec_dist = i_rec.bag - oldest;
  assign on_dist  = i_on_tb.bag - oldest_r;
  assign off_dist = i_off_tb.bag - oldest_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= live_r + LIVE_W'(load) - LIVE_W'(i_retire);
      if (load && live_r == '0) begin
        oldest_r <= i_rec.bag;
      end else if (i_retire) begin
        oldest_r <= oldest_r + 1'b1;
      end
    end
  end

  // properties: no record, target or state line of a bag at or beyond the
  // oldest unretired bag plus the staging's size enters the staging
  logic ok_rec;
  logic ok_on;
  logic ok_off;
  logic ok_live;

  assign ok_rec  = !load || rec_dist < BAG_SLOT_W'(ENTRIES);
  assign ok_on   = !on_take || (live_r != '0 && on_dist < BAG_SLOT_W'(ENTRIES));
  assign ok_off  = !off_take || (live_r != '0 && off_dist < BAG_SLOT_W'(ENTRIES));
  assign ok_live = live_r <= LIVE_W'(ENTRIES) && (!i_retire || live_r != '0);

  f_admit_rec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_rec);
  f_admit_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_on);
  f_admit_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_off);
  f_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_live);

  // Helper invariants for the induction. The staging's window agrees with
  // the count and oldest bag kept here, and entry e holds the bag that lies
  // (e - oldest) mod ENTRIES bags past the oldest.
  logic ok_h_window;
  logic ok_h_entries;

  assign ok_h_window = (started_r || (live_r == '0 && u_dut.ent_valid_r == '0))
      && (!started_r || (u_dut.oldest_r == oldest_r && next_bag_r == oldest_r + BAG_SLOT_W'(live_r)))
      && 32'(u_dut.count_r) == 32'(live_r) && live_r <= LIVE_W'(ENTRIES);

  always_comb begin
    ok_h_entries = 1'b1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic [STAGE_IDX_W-1:0] offset;

      offset = STAGE_IDX_W'(entry) - oldest_r[STAGE_IDX_W-1:0];
      if (u_dut.ent_valid_r[entry] != (LIVE_W'(offset) < live_r)) begin
        ok_h_entries = 1'b0;
      end
      if (u_dut.ent_valid_r[entry] && u_dut.ent_bag_r[entry] != oldest_r + BAG_SLOT_W'(offset)) begin
        ok_h_entries = 1'b0;
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      h_window : assert (ok_h_window);
      h_entries : assert (ok_h_entries);
    end
  end

  // reachability: a full window with both reducers offering a younger bag
  c_full_blocked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    live_r == LIVE_W'(ENTRIES) && i_on_tb_valid && !on_ready && i_off_tb_valid && !off_ready
      && on_dist >= BAG_SLOT_W'(ENTRIES) && off_dist >= BAG_SLOT_W'(ENTRIES));
  c_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    on_take && live_r != '0 && u_dut.oldest_r[STAGE_IDX_W-1:0] == STAGE_IDX_W'(ENTRIES - 1)
      && on_dist == BAG_SLOT_W'(ENTRIES - 1));

  // Pairing with one tracked bag, chosen among the records as it enters.
  // The low byte of the first element of each 16-element slice and of each
  // state word of the tracked bag carries its place with the top bit set.
  // Its beats come in order on its tier's stream, and every other bag's
  // data is free. The head is the tracked bag only with its own record, and
  // only once its whole target and, for Adagrad, its state word are in. It
  // then gives the tracked bag's state word, and each slice read gives the
  // tracked bag's own 16 elements.
  if (PAIR) begin : g_pair
    localparam int SLICES = MAX_DIM / PART_LANES;
    localparam int ROWS = MAX_DIM / LANES;
    localparam int ROW_W = $clog2(ROWS);

    logic                    armed_r;
    logic                    live_tracked_r;
    logic  [ BAG_SLOT_W-1:0] bag_r;
    tier_e                   tier_r;
    fmt_e                    fmt_r;
    logic  [      DIM_W-1:0] dim_r;
    logic  [            3:0] word_r;
    logic  [RBEAT_IDX_W-1:0] next_r;
    logic                    tgt_done_r;
    logic                    st_done_r;
    logic  [RBEAT_IDX_W-1:0] beat_last;
    logic  [PBEAT_IDX_W-1:0] slice_last;
    logic                    head_tracked;
    logic                    on_tracked;
    logic                    off_tracked;
    logic                    rd_pending_r;
    logic  [PBEAT_IDX_W-1:0] rd_beat_r;

    assign beat_last = fmt_r == FMT_FP32 ? RBEAT_IDX_W'((dim_r - 1'b1) >> 5)
                                          : RBEAT_IDX_W'((dim_r - 1'b1) >> 6);
    assign slice_last = PBEAT_IDX_W'((dim_r - 1'b1) >> 4);
    assign head_tracked = live_tracked_r && oldest_r == bag_r;
    assign on_tracked = live_tracked_r && i_on_tb_valid && i_on_tb.bag == bag_r;
    assign off_tracked = live_tracked_r && i_off_tb_valid && i_off_tb.bag == bag_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        armed_r        <= 1'b0;
        live_tracked_r <= 1'b0;
        rd_pending_r   <= 1'b0;
      end else begin
        if (load && i_track && !armed_r) begin
          armed_r        <= 1'b1;
          live_tracked_r <= 1'b1;
          bag_r          <= i_rec.bag;
          tier_r         <= i_rec.tier;
          fmt_r          <= i_rec.fmt;
          dim_r          <= i_rec.dim;
          word_r         <= i_rec.state_word;
          next_r         <= '0;
          tgt_done_r     <= 1'b0;
          st_done_r      <= 1'b0;
        end else begin
          if (i_retire && head_tracked) begin
            live_tracked_r <= 1'b0;
          end
          if ((on_take && on_tracked) || (off_take && off_tracked && !i_off_tb.state)) begin
            next_r     <= next_r + 1'b1;
            tgt_done_r <= next_r == beat_last;
          end
          if (off_take && off_tracked && i_off_tb.state) begin
            st_done_r <= 1'b1;
          end
        end
        rd_pending_r <= i_rd_valid && head_tracked;
      end
      rd_beat_r <= i_rd_beat;
    end

    e_track_record :
    assume property (@(posedge i_clk)
      !(load && i_track && !armed_r) || (i_rec.fmt != FMT_INT8 && i_rec.dim != '0
                                         && 32'(i_rec.dim) <= DIM_LIMIT));

    // the tracked bag's beats as its reducers send them
    function automatic logic placed(input tbeat_t beat);
      logic ok;

      ok = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        logic [DIM_W-1:0] element;

        element = fmt_r == FMT_FP32 ? DIM_W'({beat.beat, 5'd0}) + DIM_W'(lane)
                                    : DIM_W'({beat.beat, 6'd0}) + DIM_W'(lane);
        if (beat.state ? lane < PART_LANES && beat.data[lane*32+:8] != {1'b1, 7'(lane)}
                       : lane % PART_LANES == 0 && beat.data[lane*32+:8] != {1'b1, element[6:0]}) begin
          ok = 1'b0;
        end
      end
      return ok;
    endfunction

    e_on_tracked :
    assume property (@(posedge i_clk)
      !on_tracked || (tier_r == TIER_ON && !tgt_done_r && i_on_tb.fmt == fmt_r
                      && i_on_tb.beat == next_r && i_on_tb.beat_last == (next_r == beat_last)
                      && placed(
        i_on_tb
    )));
    e_off_tracked :
    assume property (@(posedge i_clk)
      !off_tracked || (i_off_tb.state ? i_optim == OPT_ADAGRAD && !st_done_r && i_off_tb.beat == '0
                                        && i_off_tb.beat_last && placed(
        i_off_tb
    ) : tier_r == TIER_OFF && !tgt_done_r && i_off_tb.fmt == fmt_r && i_off_tb.beat == next_r &&
        i_off_tb.beat_last == (next_r == beat_last) && placed(
        i_off_tb
    )));
    e_read_tracked :
    assume property (@(posedge i_clk) !(i_rd_valid && head_tracked) || i_rd_beat <= slice_last);

    logic ok_record;
    logic ok_complete;
    logic ok_state;
    logic ok_target;

    assign ok_record = !head_tracked || (head.bag == bag_r && head.tier == tier_r
                                         && head.fmt == fmt_r && head.dim == dim_r
                                         && head.state_word == word_r);
    assign ok_complete = !(head_tracked && head_valid)
        || (tgt_done_r && (i_optim == OPT_SGD || st_done_r));
    assign ok_state = !(head_tracked && head_valid) || i_optim == OPT_SGD
        || head_state[7:0] == {1'b1, 7'(word_r)};
    assign ok_target = !rd_pending_r || rd_data[7:0] == {1'b1, 7'({rd_beat_r, 4'd0})};

    f_pair_record :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_record);
    f_pair_complete :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_complete);
    f_pair_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_state);
    f_pair_target :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_target);

    // Helper invariants: the tracked bag's entry holds its record, flags and
    // state word, and every slice its target beats have written so far holds
    // the slice's own elements.
    logic [STAGE_IDX_W-1:0] entry;
    logic [PBEAT_IDX_W:0] written;
    logic ok_h_tracked;

    assign entry = bag_r[STAGE_IDX_W-1:0];
    logic [RBEAT_IDX_W:0] beats_in;

    assign beats_in = tgt_done_r ? (RBEAT_IDX_W + 1)'(beat_last) + 1'b1 : (RBEAT_IDX_W + 1)'(next_r);
    assign written = fmt_r == FMT_FP32 ? (PBEAT_IDX_W + 1)'({beats_in, 1'b0})
                                       : (PBEAT_IDX_W + 1)'({beats_in, 2'b0});

    always_comb begin
      ok_h_tracked = !live_tracked_r || (u_dut.ent_valid_r[entry] && u_dut.ent_bag_r[entry] == bag_r
          && BAG_SLOT_W'(bag_r - oldest_r) < BAG_SLOT_W'(live_r)
          && u_dut.ent_tgt_done_r[entry] == tgt_done_r && u_dut.ent_st_done_r[entry] == st_done_r
          && u_dut.ent_rec_r[entry].tier == tier_r && u_dut.ent_rec_r[entry].fmt == fmt_r
          && u_dut.ent_rec_r[entry].dim == dim_r && u_dut.ent_rec_r[entry].state_word == word_r
          && (tgt_done_r ? next_r == beat_last + 1'b1 : next_r <= beat_last)
          && (!st_done_r || u_dut.ent_state_r[entry][7:0] == {1'b1, 7'(word_r)})
          && (tier_r == TIER_ON || i_optim == OPT_ADAGRAD || !st_done_r));
    end

    // the RAM contents, where the build keeps them
    if (RAM_KEPT) begin : g_ram_view
      logic [7:0] bank_byte[4][ENTRIES*ROWS];

      for (genvar bank = 0; bank < 4; bank++) begin : g_bank_view
        for (genvar address = 0; address < ENTRIES * ROWS; address++) begin : g_word
          assign bank_byte[bank][address] =
              u_dut.g_bank[bank].u_ram.g_macros.g_row[0].g_col[0].g_32x46.u_macro.mem[address][7:0];
        end
      end

      logic ok_h_slices;

      always_comb begin
        ok_h_slices = 1'b1;
        for (int slice = 0; slice < SLICES; slice++) begin
          if (live_tracked_r && (PBEAT_IDX_W + 1)'(slice) < written
              && bank_byte[slice%4][{entry, ROW_W'(slice / 4)}] != {1'b1, 7'(slice * 16)}) begin
            ok_h_slices = 1'b0;
          end
        end
      end

      always_comb begin
        if (i_rst_n) begin
          h_slices : assert (ok_h_slices);
        end
      end
    end

    always_comb begin
      if (i_rst_n) begin
        h_tracked : assert (ok_h_tracked);
      end
    end

    c_pair :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_pending_r && rd_beat_r == PBEAT_IDX_W'(3) && i_optim == OPT_ADAGRAD && fmt_r == FMT_FP32
        && tier_r == TIER_OFF);
  end

endmodule
