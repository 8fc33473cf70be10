module msm_reducer
  import msm_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_rb_valid,
    output logic   o_rb_ready,
    input  rbeat_t i_rb,
    output logic   o_pb_valid,
    input  logic   i_pb_ready,
    output pbeat_t o_pb,
    output logic   o_tb_valid,
    input  logic   i_tb_ready,
    output tbeat_t o_tb,
    output logic   o_busy,
    output logic   o_idle
);

  localparam int SLOTS = 4;
  localparam int BANKS = 2;
  localparam int GROUP_W = 2;
  localparam int ACC_ADDR_W = 2 + GROUP_W;
  localparam int SLOT_W = PART_LANES * 32;
  localparam int ROW_W = LANES * 32;

  // input skid
  logic   in_valid;
  logic   in_ready;
  rbeat_t in_beat;

  msm_skid #(
      .WIDTH($bits(rbeat_t))
  ) u_in_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rb_valid),
      .o_ready(o_rb_ready),
      .i_data (i_rb),
      .o_valid(in_valid),
      .i_ready(in_ready),
      .o_data (in_beat)
  );

  // bank ownership: a bag takes the other bank, which the combine must have released
  logic                  acc_bank_r;
  logic [     BANKS-1:0] bank_busy_r;
  logic [     BANKS-1:0] bank_done_r;
  logic [BAG_SLOT_W-1:0] bank_bag_r    [BANKS];
  logic [     DIM_W-1:0] bank_dim_r    [BANKS];
  err_t                  bank_err_r    [BANKS];
  logic [     SLOTS-1:0] bank_visited_r[BANKS];
  logic                  new_bag;
  logic                  beat_bank;
  logic                  accept;
  logic                  accept_row;
  logic                  is_quant;
  logic                  is_fp8;
  logic                  is_staged;
  logic                  unpack_hold;
  logic                  input_hold;
  logic                  replay_r;
  logic                  split_r;
  logic                  done_valid;
  logic                  done_bank;
  logic                  release_bank;
  logic                  cmb_bank;

  // target rows and state lines bypass the accumulator and make no partial
  assign is_staged  = in_beat.meta.kind == ROW_TARGET || in_beat.meta.kind == ROW_STATE;
  assign new_bag    = !is_staged && in_beat.meta.ord == '0 && in_beat.beat == '0;
  assign beat_bank  = new_bag ? !acc_bank_r : acc_bank_r;
  assign input_hold = replay_r || split_r || unpack_hold;
  assign in_ready   = !input_hold && (!new_bag || !bank_busy_r[!acc_bank_r]);
  assign accept     = in_valid && in_ready;
  assign accept_row = accept && !is_staged;
  assign is_quant   = in_beat.meta.fmt == FMT_INT8 && !is_staged;
  assign is_fp8     = in_beat.meta.fmt == FMT_E4M3 || in_beat.meta.fmt == FMT_E5M2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_bank_r  <= 1'b1;
      bank_busy_r <= '0;
      bank_done_r <= '0;
    end else begin
      if (accept && new_bag) begin
        acc_bank_r <= !acc_bank_r;
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (accept && new_bag && beat_bank == 1'(bank)) begin
          bank_busy_r[bank] <= 1'b1;
        end else if (release_bank && cmb_bank == 1'(bank)) begin
          bank_busy_r[bank] <= 1'b0;
        end
        if (done_valid && done_bank == 1'(bank)) begin
          bank_done_r[bank] <= 1'b1;
        end else if (release_bank && cmb_bank == 1'(bank)) begin
          bank_done_r[bank] <= 1'b0;
        end
      end
    end
  end

  // bag record per bank
  always_ff @(posedge i_clk) begin
    if (accept_row) begin
      if (new_bag) begin
        bank_bag_r[beat_bank]     <= in_beat.meta.bag;
        bank_dim_r[beat_bank]     <= in_beat.meta.dim;
        bank_err_r[beat_bank]     <= in_beat.err;
        bank_visited_r[beat_bank] <= SLOTS'(1);
      end else begin
        bank_err_r[beat_bank] <= bank_err_r[beat_bank] | in_beat.err;
        if (in_beat.beat == '0) begin
          bank_visited_r[beat_bank][in_beat.meta.ord[1:0]] <= 1'b1;
        end
      end
    end
  end

  // INT8 rows are held until the line with the scale and bias arrives, then
  // replayed one 64-element group a cycle while the input waits
  localparam int QUANT_BEATS = MAX_DIM / (RBEAT_W / 8);
  localparam int QUANT_WORD_W = $clog2(RBEAT_W / 32);

  logic      [     RBEAT_W-1:0] quant_data_r   [QUANT_BEATS];
  logic      [            15:0] quant_scale_r;
  logic      [            31:0] quant_bias_r;
  logic      [            31:0] quant_bias;
  logic      [QUANT_WORD_W-1:0] quant_index;
  logic      [            31:0] quant_word;
  row_meta_t                    replay_meta_r;
  logic                         replay_bank_r;
  logic      [     GROUP_W-1:0] replay_group_r;
  logic      [     GROUP_W-1:0] replay_final;
  logic                         replay_last;
  logic      [      LINE_W-1:0] replay_line;

  assign quant_index  = QUANT_WORD_W'(({1'b0, in_beat.meta.dim} + (DIM_W + 1)'(3)) >> 2);
  assign quant_word   = in_beat.data[quant_index*32+:32];
  assign replay_final = GROUP_W'((replay_meta_r.dim - 1'b1) >> 6);
  assign replay_last  = replay_r && replay_group_r == replay_final;
  assign replay_line  = quant_data_r[replay_group_r[GROUP_W-1]][replay_group_r[0]*LINE_W+:LINE_W];

  msm_fp_unpack u_bias_unpack (
      .i_fmt       (FMT_FP16),
      .i_bits      ({16'd0, quant_word[31:16]}),
      .i_byte      ('0),
      .i_scale     ('0),
      .i_exp_offset('0),
      .o_value     (quant_bias)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_r       <= 1'b0;
      replay_group_r <= '0;
    end else if (replay_r) begin
      replay_r       <= !replay_last;
      replay_group_r <= replay_last ? '0 : replay_group_r + 1'b1;
    end else if (accept && is_quant && in_beat.beat_last) begin
      replay_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept && is_quant) begin
      if (32'(in_beat.beat) < QUANT_BEATS) begin
        quant_data_r[in_beat.beat[0]] <= in_beat.data;
      end
      if (in_beat.beat_last) begin
        quant_scale_r <= quant_word[15:0];
        quant_bias_r  <= quant_bias;
        replay_meta_r <= in_beat.meta;
        replay_bank_r <= beat_bank;
      end
    end
  end

  // An FP8 beat holds two 64-element groups. The second line stays in the
  // unpack register and moves down to the lanes in the next cycle, while the
  // input waits.
  logic               split_last_r;
  logic [GROUP_W-1:0] split_final;
  logic               split;

  assign split_final = GROUP_W'((in_beat.meta.dim - 1'b1) >> 6);
  assign split       = is_fp8 && {in_beat.beat[0], 1'b1} <= split_final;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_r <= 1'b0;
    end else begin
      split_r <= accept && split;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      split_last_r <= in_beat.meta.last && in_beat.beat_last;
    end
  end

  // unpack stage
  logic                         unpack_load;
  logic                         unpack_valid_r;
  fmt_e                         unpack_fmt_r;
  logic      [       DIM_W-1:0] unpack_dim_r;
  logic      [EXP_OFFSET_W-1:0] unpack_offset_r;
  logic      [     GROUP_W-1:0] unpack_group_r;
  logic                         unpack_half_r;
  logic      [             1:0] unpack_part_r;
  logic                         unpack_first_r;
  logic                         unpack_bank_r;
  logic                         unpack_last_r;
  logic      [            31:0] unpack_weight_r;
  logic      [            15:0] unpack_scale_r;
  logic      [            31:0] unpack_bias_r;
  logic      [     RBEAT_W-1:0] unpack_data_r;
  logic                         unpack_staged_r;
  logic                         unpack_state_r;
  logic      [  BAG_SLOT_W-1:0] unpack_bag_r;
  logic      [ RBEAT_IDX_W-1:0] unpack_beat_r;
  logic                         unpack_beat_last_r;
  logic                         unpack_poison_r;
  logic                         staged_poison_r;
  logic                         staged_poison;
  logic      [     GROUP_W-1:0] beat_group;
  // the kind, bag number and last flag are read from the beat and its replay copy
  // directly, and the table position and start flags are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  row_meta_t                    load_meta;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unpack_load   = replay_r || (accept && !is_quant);
  assign load_meta     = replay_r ? replay_meta_r : in_beat.meta;
  assign staged_poison = (in_beat.beat != '0 && staged_poison_r) || in_beat.err != '0;

  // beat b is group b, half b of FP32 group b / 2, or groups 2b and 2b + 1 of FP8
  always_comb begin
    if (in_beat.meta.fmt == FMT_FP32) begin
      beat_group = in_beat.beat[2:1];
    end else if (is_fp8) begin
      beat_group = {in_beat.beat[0], 1'b0};
    end else begin
      beat_group = in_beat.beat[1:0];
    end
  end

  // a staged beat waits here while the staging refuses it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unpack_valid_r  <= 1'b0;
      staged_poison_r <= 1'b0;
    end else begin
      unpack_valid_r <= unpack_load || split_r || unpack_hold;
      if (accept && is_staged) begin
        staged_poison_r <= staged_poison;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (unpack_load) begin
      unpack_fmt_r       <= load_meta.fmt;
      unpack_dim_r       <= load_meta.dim;
      unpack_offset_r    <= load_meta.exp_offset;
      unpack_part_r      <= load_meta.ord[1:0];
      unpack_first_r     <= load_meta.ord < ORD_W'(SLOTS);
      unpack_weight_r    <= load_meta.weighted ? load_meta.weight : FP32_ONE;
      unpack_scale_r     <= quant_scale_r;
      unpack_state_r     <= in_beat.meta.kind == ROW_STATE;
      unpack_bag_r       <= in_beat.meta.bag;
      unpack_beat_r      <= in_beat.beat;
      unpack_beat_last_r <= in_beat.beat_last;
      unpack_poison_r    <= staged_poison;
      if (replay_r) begin
        unpack_staged_r <= 1'b0;
        unpack_group_r  <= replay_group_r;
        unpack_half_r   <= 1'b0;
        unpack_bank_r   <= replay_bank_r;
        unpack_last_r   <= replay_meta_r.last && replay_last;
        unpack_bias_r   <= quant_bias_r;
        unpack_data_r   <= RBEAT_W'(replay_line);
      end else begin
        unpack_staged_r <= is_staged;
        unpack_group_r  <= beat_group;
        unpack_half_r   <= in_beat.beat[0];
        unpack_bank_r   <= beat_bank;
        unpack_last_r   <= in_beat.meta.last && in_beat.beat_last && !split;
        unpack_bias_r   <= {1'b1, 31'd0};
        unpack_data_r   <= in_beat.data;
      end
    end else if (split_r) begin
      unpack_group_r            <= {unpack_group_r[GROUP_W-1:1], 1'b1};
      unpack_last_r             <= split_last_r;
      unpack_data_r[LINE_W-1:0] <= unpack_data_r[RBEAT_W-1:LINE_W];
    end
  end

  // Element e of every format lands in group e / 64, lane e mod 64; an FP32
  // beat fills one half of a group. Lanes past the row length read +0.0.
  logic [DIM_W:0]    lane_limit;
  logic [LANES-1:0]  lane_valid;
  logic [ROW_W-1:0]  element;
  logic [ROW_W-1:0]  lane_value;
  logic [ROW_W-1:0]  lane_bias;
  logic [SLOTS-1:0]  chunk_en;
  logic [SLOT_W-1:0] slot_value[SLOTS];
  logic [SLOT_W-1:0] slot_bias [SLOTS];
  logic [SLOTS-1:0]  slot_en;

  assign lane_limit = {1'b0, unpack_dim_r} - (DIM_W + 1)'({unpack_group_r, 6'd0});

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [31:0] bits;
    logic [31:0] value;

    // INT8 and FP8 elements take their own byte, so the format select stays
    // off the dequantize path
    assign bits = unpack_fmt_r == FMT_FP32 ? unpack_data_r[(lane%32)*32+:32]
        : {16'd0, unpack_data_r[lane*16+:16]};

    assign lane_valid[lane] = $signed(
        lane_limit
    ) > $signed(
        (DIM_W + 1)'(lane)
    ) && (unpack_fmt_r != FMT_FP32 || unpack_half_r == 1'(lane / 32));

    msm_fp_unpack u_unpack (
        .i_fmt       (unpack_fmt_r),
        .i_bits      (bits),
        .i_byte      (unpack_data_r[lane*8+:8]),
        .i_scale     (unpack_scale_r),
        .i_exp_offset(unpack_offset_r),
        .o_value     (value)
    );

    assign lane_value[lane*32+:32] = value;
    assign element[lane*32+:32] = lane_valid[lane] ? value : '0;
    assign lane_bias[lane*32+:32] = lane_valid[lane] ? unpack_bias_r : {1'b1, 31'd0};
  end

  // chunk c of partial p goes to slot (c + p) mod 4
  for (genvar chunk = 0; chunk < SLOTS; chunk++) begin : g_chunk
    assign chunk_en[chunk] = lane_valid[chunk*PART_LANES+:PART_LANES] != '0;
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_rotate
    logic [1:0] chunk;
    assign chunk = 2'(slot) - unpack_part_r;
    assign slot_value[slot] = element[chunk*SLOT_W+:SLOT_W];
    assign slot_bias[slot] = lane_bias[chunk*SLOT_W+:SLOT_W];
    assign slot_en[slot] = chunk_en[chunk];
  end

  // Staged beats keep the reducer's input order, with an FP32 beat in the low
  // 32 lanes. Lanes past the row read +0.0.
  logic   [  DIM_W:0] stage_limit;
  logic   [LANES-1:0] stage_lane_valid;
  logic   [ROW_W-1:0] stage_data;
  logic               tb_valid_r;
  tbeat_t             tb_r;
  logic               tb_load;

  assign stage_limit = lane_limit - (DIM_W + 1)'({unpack_fmt_r == FMT_FP32 && unpack_half_r, 5'd0});

  for (genvar lane = 0; lane < LANES; lane++) begin : g_stage_lane
    assign stage_lane_valid[lane] = $signed(
        stage_limit
    ) > $signed(
        (DIM_W + 1)'(lane)
    ) && (lane < LANES / 2 || unpack_fmt_r != FMT_FP32);
    assign stage_data[lane*32+:32] = stage_lane_valid[lane] ? lane_value[lane*32+:32] : '0;
  end

  assign unpack_hold = unpack_valid_r && unpack_staged_r && tb_valid_r && !i_tb_ready;
  assign tb_load     = unpack_valid_r && unpack_staged_r && !unpack_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tb_valid_r <= 1'b0;
    end else if (tb_load) begin
      tb_valid_r <= 1'b1;
    end else if (i_tb_ready) begin
      tb_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tb_load) begin
      tb_r <= '{
          bag: unpack_bag_r,
          state: unpack_state_r,
          fmt: unpack_fmt_r,
          beat: unpack_beat_r,
          beat_last: unpack_beat_last_r,
          poison: unpack_poison_r,
          data: stage_data
      };
    end
  end

  assign o_tb_valid = tb_valid_r;
  assign o_tb       = tb_r;

  // bias add, then weight multiply; other formats add -0.0 and multiply by
  // 1.0, both exact, so every row sees the same latency
  localparam int SIDE_STAGES = FP_ADD_STAGES + FP_MUL_STAGES - 1;
  localparam int WEIGHT_STAGE = FP_ADD_STAGES - 1;

  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  bank;
    logic [ACC_ADDR_W-1:0] addr;
    logic [SLOTS-1:0]      slot_en;
    logic                  last;
  } side_t;

  side_t              bias_side_r;
  side_t              side_r      [   SIDE_STAGES];
  logic  [SLOT_W-1:0] bias_value_r[         SLOTS];
  logic  [SLOT_W-1:0] bias_r      [         SLOTS];
  logic  [      31:0] weight_r    [WEIGHT_STAGE+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bias_side_r.valid <= 1'b0;
      for (int stage = 0; stage < SIDE_STAGES; stage++) begin
        side_r[stage].valid <= 1'b0;
      end
    end else begin
      bias_side_r.valid <= unpack_valid_r && !unpack_staged_r;
      side_r[0].valid   <= bias_side_r.valid;
      for (int stage = 1; stage < SIDE_STAGES; stage++) begin
        side_r[stage].valid <= side_r[stage-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    bias_side_r.first   <= unpack_first_r;
    bias_side_r.bank    <= unpack_bank_r;
    bias_side_r.addr    <= {unpack_part_r, unpack_group_r};
    bias_side_r.slot_en <= slot_en;
    bias_side_r.last    <= unpack_last_r;
    bias_value_r        <= slot_value;
    bias_r              <= slot_bias;
    side_r[0].first     <= bias_side_r.first;
    side_r[0].bank      <= bias_side_r.bank;
    side_r[0].addr      <= bias_side_r.addr;
    side_r[0].slot_en   <= bias_side_r.slot_en;
    side_r[0].last      <= bias_side_r.last;
    for (int stage = 1; stage < SIDE_STAGES; stage++) begin
      side_r[stage].first   <= side_r[stage-1].first;
      side_r[stage].bank    <= side_r[stage-1].bank;
      side_r[stage].addr    <= side_r[stage-1].addr;
      side_r[stage].slot_en <= side_r[stage-1].slot_en;
      side_r[stage].last    <= side_r[stage-1].last;
    end
  end

  // Every slot keeps its own copy of the weight, loaded one stage ahead of
  // the multiply, to hold the fan-out of each register to 16 multipliers.
  // The keep attribute stops synthesis from joining the equal copies.
  (* keep *)
  logic [31:0] slot_weight_r[SLOTS];

  always_ff @(posedge i_clk) begin
    weight_r[0] <= unpack_weight_r;
    for (int stage = 1; stage <= WEIGHT_STAGE; stage++) begin
      weight_r[stage] <= weight_r[stage-1];
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_weight_r[slot] <= weight_r[WEIGHT_STAGE];
    end
  end

  logic [SLOT_W-1:0] dequant[SLOTS];
  logic [SLOT_W-1:0] product[SLOTS];

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_value_slot
    for (genvar lane = 0; lane < PART_LANES; lane++) begin : g_value_lane
      msm_fp32_add u_bias_add (
          .i_clk(i_clk),
          .i_en (1'b1),
          .i_a  (bias_value_r[slot][lane*32+:32]),
          .i_b  (bias_r[slot][lane*32+:32]),
          .o_sum(dequant[slot][lane*32+:32])
      );

      msm_fp32_mul u_mul (
          .i_clk (i_clk),
          .i_en  (1'b1),
          .i_a   (dequant[slot][lane*32+:32]),
          .i_b   (slot_weight_r[slot]),
          .o_prod(product[slot][lane*32+:32])
      );
    end
  end

  side_t read_side;
  assign read_side = side_r[SIDE_STAGES-1];

  // accumulator and combine
  logic                  cmb_re;
  logic [ACC_ADDR_W-1:0] cmb_addr     [SLOTS];
  logic [    SLOT_W-1:0] cmb_rdata    [SLOTS];
  logic                  accum_idle;
  logic                  combine_idle;

  msm_reducer_accum u_accum (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (read_side.valid),
      .i_first     (read_side.first),
      .i_bank      (read_side.bank),
      .i_addr      (read_side.addr),
      .i_slot_en   (read_side.slot_en),
      .i_last      (read_side.last),
      .i_value     (product),
      .o_done_valid(done_valid),
      .o_done_bank (done_bank),
      .i_cmb_re    (cmb_re),
      .i_cmb_bank  (cmb_bank),
      .i_cmb_addr  (cmb_addr),
      .o_cmb_rdata (cmb_rdata),
      .o_idle      (accum_idle)
  );

  msm_reducer_combine u_combine (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_done    (bank_done_r),
      .i_bag     (bank_bag_r),
      .i_dim     (bank_dim_r),
      .i_err     (bank_err_r),
      .i_visited (bank_visited_r),
      .o_release (release_bank),
      .o_re      (cmb_re),
      .o_bank    (cmb_bank),
      .o_addr    (cmb_addr),
      .i_rdata   (cmb_rdata),
      .o_pb_valid(o_pb_valid),
      .i_pb_ready(i_pb_ready),
      .o_pb      (o_pb),
      .o_idle    (combine_idle)
  );

  // status
  logic staged_busy;

  assign staged_busy = (unpack_valid_r && unpack_staged_r) || tb_valid_r;
  assign o_busy = bank_busy_r != '0 || staged_busy;
  assign o_idle      = !in_valid && !replay_r && !split_r && bank_busy_r == '0 && !staged_busy
      && accum_idle && combine_idle;

`ifndef SYNTHESIS
  logic [      ORD_W-1:0] expect_ord_r;
  logic [RBEAT_IDX_W-1:0] expect_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_ord_r  <= '0;
      expect_beat_r <= '0;
    end else if (accept) begin
      expect_beat_r <= in_beat.beat_last ? '0 : expect_beat_r + 1'b1;
      if (in_beat.beat_last && !is_staged) begin
        expect_ord_r <= in_beat.meta.last ? '0 : expect_ord_r + 1'b1;
      end
    end
  end

  // staged beats taken in and handed out
  logic [31:0] staged_in_r;
  logic [31:0] staged_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_in_r  <= '0;
      staged_out_r <= '0;
    end else begin
      staged_in_r  <= staged_in_r + 32'(accept && is_staged);
      staged_out_r <= staged_out_r + 32'(o_tb_valid && i_tb_ready);
    end
  end

  a_rb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rb_valid && !o_rb_ready |=> i_rb_valid && $stable(
      i_rb
  ));
  a_pb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pb_valid && !i_pb_ready |=> o_pb_valid && $stable(
      o_pb
  ));
  a_tb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tb_valid && !i_tb_ready |=> o_tb_valid && $stable(
      o_tb
  ));
  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && !is_staged |-> in_beat.beat == expect_beat_r && in_beat.meta.ord == expect_ord_r);
  a_staged_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && is_staged |-> in_beat.beat == expect_beat_r && expect_ord_r == '0
        && in_beat.meta.ord == '0 && !in_beat.meta.last && in_beat.meta.fmt != FMT_INT8);
  a_staged_not_accumulated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    unpack_valid_r && unpack_staged_r |=> !bias_side_r.valid);
  a_staged_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    staged_in_r - staged_out_r == 32'(unpack_valid_r && unpack_staged_r) + 32'(tb_valid_r));
  a_hold_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unpack_hold |-> !replay_r && !accept);
  a_row_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && in_beat.beat_last |->
      32'(in_beat.beat) + 1 == (32'(row_lines(
      in_beat.meta.fmt, in_beat.meta.dim
  )) + 1) / 2);
  a_done_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_valid |-> bank_busy_r[done_bank] && !bank_done_r[done_bank]);
  a_release_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_bank |-> bank_done_r[cmb_bank]);
  a_fp8_not_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && is_staged |-> !is_fp8);
  a_split_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    split_r |-> !replay_r && !unpack_hold && !accept && unpack_fmt_r inside {FMT_E4M3, FMT_E5M2});

  // FP8 encoding classes entering the lanes
  logic             lanes_e4m3;
  logic             lanes_e5m2;
  logic [LANES-1:0] fp8_zero;
  logic [LANES-1:0] e4m3_subnormal;
  logic [LANES-1:0] e4m3_normal;
  logic [LANES-1:0] e4m3_largest;
  logic [LANES-1:0] e4m3_nan;
  logic [LANES-1:0] e5m2_subnormal;
  logic [LANES-1:0] e5m2_normal;
  logic [LANES-1:0] e5m2_largest;
  logic [LANES-1:0] e5m2_nan;
  logic [LANES-1:0] e5m2_infinite;

  assign lanes_e4m3 = unpack_valid_r && !unpack_staged_r && unpack_fmt_r == FMT_E4M3;
  assign lanes_e5m2 = unpack_valid_r && !unpack_staged_r && unpack_fmt_r == FMT_E5M2;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_fp8_class
    logic [6:0] code;
    assign code = lane_valid[lane] ? unpack_data_r[lane*8+:7] : 7'h00;
    assign fp8_zero[lane] = lane_valid[lane] && code == '0;
    assign e4m3_subnormal[lane] = code[6:3] == '0 && code[2:0] != '0;
    assign e4m3_normal[lane] = code[6:3] != '0 && code != 7'h7F;
    assign e4m3_largest[lane] = code == 7'h7E;
    assign e4m3_nan[lane] = code == 7'h7F;
    assign e5m2_subnormal[lane] = code[6:2] == '0 && code[1:0] != '0;
    assign e5m2_normal[lane] = code[6:2] != '0 && code[6:2] != 5'h1F;
    assign e5m2_largest[lane] = code == 7'h7B;
    assign e5m2_nan[lane] = code[6:2] == 5'h1F && code[1:0] != '0;
    assign e5m2_infinite[lane] = code == 7'h7C;
  end

  c_e4m3_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lanes_e4m3 && fp8_zero != '0);
  c_e4m3_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lanes_e4m3 && e4m3_subnormal != '0);
  c_e4m3_normal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lanes_e4m3 && e4m3_normal != '0);
  c_e4m3_largest :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lanes_e4m3 && e4m3_largest != '0);
  c_e4m3_nan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lanes_e4m3 && e4m3_nan != '0);
  c_e5m2_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lanes_e5m2 && fp8_zero != '0);
  c_e5m2_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lanes_e5m2 && e5m2_subnormal != '0);
  c_e5m2_normal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lanes_e5m2 && e5m2_normal != '0);
  c_e5m2_largest :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lanes_e5m2 && e5m2_largest != '0);
  c_e5m2_nan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lanes_e5m2 && e5m2_nan != '0);
  c_e5m2_infinite :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lanes_e5m2 && e5m2_infinite != '0);
`endif

endmodule
