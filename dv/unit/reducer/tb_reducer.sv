module tb_reducer;
  import msm_pkg::*;

  localparam int BAGS = 400;
  localparam int WATCHDOG = 2000000;
  localparam int STALL_CHECK = 200;
  localparam int BURST_ROWS = 16;
  localparam int BEAT_BYTES = RBEAT_W / 8;
  localparam int FP8_BURST_ROWS = 6;
  localparam int FP8_LENGTHS = 9;
  localparam int FP8_LENGTH[FP8_LENGTHS] = '{1, 63, 64, 65, 127, 128, 129, 255, 256};

  typedef logic [7:0] bytes_t[];

  // one row on the reducer input, its beats and what it must produce
  typedef struct {
    row_meta_t meta;
    bytes_t    bytes;
    int        beats;
    err_t      err[ROW_BEATS_MAX];
  } row_t;

  typedef struct {
    logic [BAG_SLOT_W-1:0] bag;
    logic                  state;
    fmt_e                  fmt;
    int                    beat;
    logic                  beat_last;
    logic                  poison;
    logic [LANES*32-1:0]   data;
  } tb_expect_t;

  logic   clk;
  logic   rst_n;
  logic   rb_valid;
  logic   rb_ready;
  rbeat_t rb;
  logic   pb_valid;
  logic   pb_ready;
  pbeat_t pb;
  logic   tb_valid;
  logic   tb_ready;
  tbeat_t tb;
  logic   busy;
  logic   idle;

  msm_reducer dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_rb_valid(rb_valid),
      .o_rb_ready(rb_ready),
      .i_rb      (rb),
      .o_pb_valid(pb_valid),
      .i_pb_ready(pb_ready),
      .o_pb      (pb),
      .o_tb_valid(tb_valid),
      .i_tb_ready(tb_ready),
      .o_tb      (tb),
      .o_busy    (busy),
      .o_idle    (idle)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int cycle;
  int errors;

  always @(posedge clk) cycle++;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("error at cycle %0d: %s", cycle, message);
  endfunction

  // binary32 reference: each operation is done in binary64 and rounded once
  // to binary32, which gives the correctly rounded result because binary64
  // carries more than twice the precision
  function automatic real pow2(int exponent);
    return $bitstoreal({1'b0, 11'(exponent + 1023), 52'd0});
  endfunction

  function automatic real f32_value(logic [31:0] bits);
    logic [63:0] wide;
    if (bits[30:23] == 8'hFF) begin
      wide = {bits[31], 11'h7FF, bits[22:0] != '0, 51'd0};
      return $bitstoreal(wide);
    end
    if (bits[30:23] == '0) begin
      return (bits[31] ? -1.0 : 1.0) * real'(bits[22:0]) * pow2(-149);
    end
    wide = {bits[31], 11'(int'(bits[30:23]) - 127 + 1023), bits[22:0], 29'd0};
    return $bitstoreal(wide);
  endfunction

  function automatic logic [31:0] f32_round(real value);
    logic [63:0] wide;
    logic        sign;
    int          exponent;
    int          shift;
    logic [63:0] significand;
    logic [63:0] kept;
    logic [63:0] rest;
    logic [63:0] half;
    wide = $realtobits(value);
    sign = wide[63];
    if (wide[62:52] == 11'h7FF) return wide[51:0] != '0 ? FP32_QNAN : {sign, 8'hFF, 23'd0};
    if (wide[62:52] == '0) return {sign, 31'd0};
    significand = {11'd0, 1'b1, wide[51:0]};
    exponent = int'(wide[62:52]) - 1023 + 127;
    shift = exponent >= 1 ? 29 : 30 - exponent;
    if (shift > 60) shift = 60;
    kept = significand >> shift;
    rest = significand & ((64'd1 << shift) - 1);
    half = 64'd1 << (shift - 1);
    if (rest > half || (rest == half && kept[0])) kept++;
    if (exponent >= 1) begin
      if (kept == 64'd1 << 24) begin
        kept = kept >> 1;
        exponent++;
      end
      if (exponent >= 255) return {sign, 8'hFF, 23'd0};
      return {sign, 8'(exponent), kept[22:0]};
    end
    return {sign, 8'(kept >> 23), kept[22:0]};
  endfunction

  function automatic logic [31:0] add32(logic [31:0] a, logic [31:0] b);
    return f32_round(f32_value(a) + f32_value(b));
  endfunction

  function automatic logic [31:0] mul32(logic [31:0] a, logic [31:0] b);
    return f32_round(f32_value(a) * f32_value(b));
  endfunction

  function automatic logic [31:0] half_to_f32(logic [15:0] bits);
    real value;
    if (bits[14:10] == 5'h1F) return {bits[15], 8'hFF, bits[9:0], 13'd0};
    if (bits[14:10] == '0) value = real'(bits[9:0]) * pow2(-24);
    else value = (1.0 + real'(bits[9:0]) / 1024.0) * pow2(int'(bits[14:10]) - 15);
    return f32_round(bits[15] ? -value : value);
  endfunction

  `include "fp8_table.svh"

  // mostly finite FP8 bytes, with every code, NaN and infinity among them
  function automatic logic [7:0] random_fp8(fmt_e fmt);
    logic [7:0] code;
    code = 8'($urandom);
    if ($urandom_range(0, 9) != 0) begin
      if (fmt == FMT_E4M3 && code[6:0] == 7'h7F) code[0] = 1'b0;
      if (fmt == FMT_E5M2 && code[6:2] == 5'h1F) code[6] = 1'b0;
    end
    return code;
  endfunction

  function automatic logic is_fp8(fmt_e fmt);
    return fmt == FMT_E4M3 || fmt == FMT_E5M2;
  endfunction

  // random finite operands
  function automatic logic [31:0] random_f32();
    int exponent;
    exponent = $urandom_range(0, 19) == 0 ? $urandom_range(0, 2) : $urandom_range(110, 140);
    return {1'($urandom), 8'(exponent), 23'($urandom)};
  endfunction

  function automatic logic [15:0] random_f16();
    return {1'($urandom), 5'($urandom_range(0, 30)), 10'($urandom)};
  endfunction

  function automatic logic [15:0] random_f16_scale();
    return {1'($urandom), 5'($urandom_range(8, 20)), 10'($urandom)};
  endfunction

  // element e of a row as the accumulator sees it, FP32 before the weight
  function automatic logic [31:0] element(row_t row, int e);
    int          p;
    real         scale;
    logic [31:0] scaled;
    logic [31:0] bias;
    unique case (row.meta.fmt)
      FMT_FP32: return {row.bytes[4*e+3], row.bytes[4*e+2], row.bytes[4*e+1], row.bytes[4*e]};
      FMT_BF16: return {row.bytes[2*e+1], row.bytes[2*e], 16'd0};
      FMT_FP16: return half_to_f32({row.bytes[2*e+1], row.bytes[2*e]});
      FMT_E4M3, FMT_E5M2: return fp8_to_f32(row.meta.fmt, row.meta.exp_offset, row.bytes[e]);
      default: begin
        p      = 4 * ((int'(row.meta.dim) + 3) / 4);
        scale  = f32_value(half_to_f32({row.bytes[p+1], row.bytes[p]}));
        bias   = half_to_f32({row.bytes[p+3], row.bytes[p+2]});
        scaled = f32_round(real'($signed(row.bytes[e])) * scale);
        return add32(scaled, bias);
      end
    endcase
  endfunction

  function automatic row_t make_row(row_kind_e kind, logic [BAG_SLOT_W-1:0] bag, int ord,
                                    logic last, fmt_e fmt, int dim, logic weighted, int poison_pct);
    row_t row;
    int   lines;
    row.meta            = '0;
    row.meta.kind       = kind;
    row.meta.bag        = bag;
    row.meta.ord        = ORD_W'(ord);
    row.meta.last       = last;
    row.meta.fmt        = fmt;
    row.meta.dim        = DIM_W'(dim);
    row.meta.exp_offset = EXP_OFFSET_W'($urandom);
    row.meta.weighted   = weighted;
    row.meta.weight     = weighted ? random_f32() : 32'($urandom);
    lines               = int'(row_lines(fmt, DIM_W'(dim)));
    row.beats           = (lines + 1) / 2;
    row.bytes           = new[row.beats * BEAT_BYTES];
    foreach (row.bytes[b]) row.bytes[b] = 8'($urandom);
    for (int e = 0; e < dim; e++) begin
      logic [31:0] value;
      unique case (fmt)
        FMT_FP32: begin
          value = random_f32();
          for (int b = 0; b < 4; b++) row.bytes[4*e+b] = value[8*b+:8];
        end
        FMT_BF16: begin
          value = random_f32();
          row.bytes[2*e] = value[23:16];
          row.bytes[2*e+1] = value[31:24];
        end
        FMT_FP16: begin
          value[15:0]      = random_f16();
          row.bytes[2*e]   = value[7:0];
          row.bytes[2*e+1] = value[15:8];
        end
        FMT_E4M3, FMT_E5M2: row.bytes[e] = random_fp8(fmt);
        default: ;
      endcase
    end
    if (fmt == FMT_INT8) begin
      int          p;
      logic [15:0] scale;
      logic [15:0] bias;
      p                                = 4 * ((dim + 3) / 4);
      scale                            = random_f16_scale();
      bias                             = random_f16_scale();
      {row.bytes[p+1], row.bytes[p]}   = scale;
      {row.bytes[p+3], row.bytes[p+2]} = bias;
    end
    for (int beat = 0; beat < ROW_BEATS_MAX; beat++) begin
      row.err[beat] = '0;
      if (beat < row.beats && $urandom_range(0, 99) < poison_pct) begin
        if ($urandom_range(0, 1) != 0) row.err[beat].row_resp = 1'b1;
        else row.err[beat].ecc_uncorr = 1'b1;
      end
    end
    return row;
  endfunction

  // the stream and what it must produce
  row_t       rows         [$];
  pbeat_t     pb_expect    [$];
  tb_expect_t tb_expect    [$];
  int         tb_partials  [$];
  int         partial_bags;

  // A staged row's beats in the staging layout, 64 lanes for 16-bit formats
  // and the low 32 for FP32, lanes past the row at +0.0.
  task automatic expect_staged(row_t row);
    logic poison;
    int   per_beat;
    poison   = 1'b0;
    per_beat = row.meta.fmt == FMT_FP32 ? 32 : 64;
    for (int beat = 0; beat < row.beats; beat++) begin
      tb_expect_t item;
      poison         = poison || row.err[beat] != '0;
      item.bag       = row.meta.bag;
      item.state     = row.meta.kind == ROW_STATE;
      item.fmt       = row.meta.fmt;
      item.beat      = beat;
      item.beat_last = beat == row.beats - 1;
      item.poison    = poison;
      item.data      = '0;
      for (int lane = 0; lane < per_beat; lane++) begin
        int e;
        e = beat * per_beat + lane;
        if (e < int'(row.meta.dim)) item.data[lane*32+:32] = element(row, e);
      end
      tb_expect.push_back(item);
      tb_partials.push_back(partial_bags);
    end
  endtask

  // partial i mod 4 from +0.0, then (p0 + p1) + (p2 + p3)
  task automatic expect_partial(row_t bag_rows[$], logic [BAG_SLOT_W-1:0] bag, int dim);
    logic [31:0] part[4][MAX_DIM];
    err_t        err;
    err = '0;
    for (int k = 0; k < 4; k++) for (int e = 0; e < MAX_DIM; e++) part[k][e] = '0;
    foreach (bag_rows[i]) begin
      for (int beat = 0; beat < bag_rows[i].beats; beat++) err |= bag_rows[i].err[beat];
      for (int e = 0; e < dim; e++) begin
        logic [31:0] value;
        value = element(bag_rows[i], e);
        if (bag_rows[i].meta.weighted) value = mul32(value, bag_rows[i].meta.weight);
        part[i%4][e] = add32(part[i%4][e], value);
      end
    end
    for (int beat = 0; beat * PART_LANES < dim; beat++) begin
      pbeat_t item;
      item.bag       = bag;
      item.beat      = PBEAT_IDX_W'(beat);
      item.beat_last = (beat + 1) * PART_LANES >= dim;
      item.err       = err;
      for (int lane = 0; lane < PART_LANES; lane++) begin
        int e;
        e = beat * PART_LANES + lane;
        item.data[lane*32+:32] =
            add32(add32(part[0][e], part[1][e]), add32(part[2][e], part[3][e]));
      end
      pb_expect.push_back(item);
    end
    partial_bags++;
  endtask

  // the row lengths around each FP8 line and beat boundary
  function automatic int fp8_length();
    return FP8_LENGTH[$urandom_range(0, FP8_LENGTHS-1)];
  endfunction

  // Backward bags send a target, perhaps a state line, then gradient rows;
  // forward bags send rows of any format. Either may have no rows on this path.
  task automatic build_bag(int index);
    logic [BAG_SLOT_W-1:0] bag;
    row_t                  bag_rows [$];
    int                    dim;
    int                    count;
    logic                  weighted;
    fmt_e                  fmt;
    bag = BAG_SLOT_W'(index);
    dim = $urandom_range(0, 3) == 0 ? $urandom_range(1, 16) : $urandom_range(1, MAX_DIM);
    weighted = $urandom_range(0, 1) != 0;
    if ($urandom_range(0, 99) < 65) begin
      row_t target;
      fmt_e target_fmt;
      target_fmt = fmt_e'($urandom_range(0, 2));
      if ($urandom_range(0, 3) != 0) begin
        target = make_row(ROW_TARGET, bag, 0, 1'b0, target_fmt, dim, 1'b0, 5);
        rows.push_back(target);
        expect_staged(target);
      end
      if ($urandom_range(0, 1) != 0) begin
        row_t state;
        state = make_row(ROW_STATE, bag, 0, 1'b0, FMT_FP32, LINE_BYTES / 4, 1'b0, 5);
        rows.push_back(state);
        expect_staged(state);
      end
      fmt   = $urandom_range(0, 1) != 0 ? FMT_BF16 : FMT_FP32;
      count = $urandom_range(0, 5) == 0 ? 0 : $urandom_range(1, 9);
      for (int i = 0; i < count; i++) begin
        bag_rows.push_back(make_row(ROW_GRAD, bag, i, i == count - 1, fmt, dim, weighted, 2));
      end
    end else begin
      logic [EXP_OFFSET_W-1:0] offset;
      fmt    = fmt_e'($urandom_range(0, 5));
      count  = $urandom_range(1, 7);
      offset = EXP_OFFSET_W'($urandom);
      if (is_fp8(fmt) && $urandom_range(0, 1) != 0) dim = fp8_length();
      for (int i = 0; i < count; i++) begin
        bag_rows.push_back(make_row(ROW_FWD, bag, i, i == count - 1, fmt, dim, weighted, 2));
        bag_rows[i].meta.exp_offset = offset;
      end
    end
    foreach (bag_rows[i]) rows.push_back(bag_rows[i]);
    if (count != 0) expect_partial(bag_rows, bag, dim);
  endtask

  // input driver, one beat offered at a time and held until taken
  int row_index;
  int beat_index;
  int offer_pct;
  logic burst_mode;
  int burst_start;
  int burst_end;
  int fp8_start[FP8_LENGTHS];
  int fp8_end[FP8_LENGTHS];

  function automatic rbeat_t beat_of(row_t row, int beat);
    rbeat_t item;
    item.meta      = row.meta;
    item.beat      = RBEAT_IDX_W'(beat);
    item.beat_last = beat == row.beats - 1;
    item.err       = row.err[beat];
    for (int b = 0; b < BEAT_BYTES; b++) item.data[8*b+:8] = row.bytes[beat*BEAT_BYTES+b];
    return item;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_valid   <= 1'b0;
      row_index  <= 0;
      beat_index <= 0;
    end else begin
      int next_row;
      int next_beat;
      next_row  = row_index;
      next_beat = beat_index;
      if (rb_valid && rb_ready) begin
        if (burst_mode && rb.meta.kind == ROW_TARGET) begin
          if (burst_start < 0) burst_start = cycle;
          burst_end = cycle;
        end
        if (beat_index + 1 == rows[row_index].beats) begin
          next_row  = row_index + 1;
          next_beat = 0;
        end else begin
          next_beat = beat_index + 1;
        end
      end
      row_index  <= next_row;
      beat_index <= next_beat;
      if (!(rb_valid && !rb_ready)) begin
        if (next_row < rows.size() && $urandom_range(0, 99) < offer_pct) begin
          rb_valid <= 1'b1;
          rb       <= beat_of(rows[next_row], next_beat);
        end else begin
          rb_valid <= 1'b0;
          rb       <= '0;
        end
      end
    end
  end

  // FP8 rates are taken where the reducer accepts a beat, behind its input
  // skid, so a bag that waits for its accumulator bank is not counted
  always @(posedge clk) begin
    if (rst_n && burst_mode && dut.accept && is_fp8(
            dut.in_beat.meta.fmt
        ) && int'(dut.in_beat.meta.bag) < FP8_LENGTHS) begin
      if (fp8_start[dut.in_beat.meta.bag] < 0) fp8_start[dut.in_beat.meta.bag] = cycle;
      fp8_end[dut.in_beat.meta.bag] = cycle;
    end
  end

  // The staging refuses targets for long stretches; partials take random
  // backpressure.
  int   stall_left;
  int   open_left;
  logic stall_enable;

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_ready   <= 1'b0;
      pb_ready   <= 1'b0;
      stall_left <= 0;
      open_left  <= 0;
    end else begin
      pb_ready <= burst_mode || $urandom_range(0, 99) < 80;
      if (!stall_enable) begin
        tb_ready <= 1'b1;
      end else if (stall_left != 0) begin
        tb_ready   <= 1'b0;
        stall_left <= stall_left - 1;
        if (stall_left == 1) open_left <= $urandom_range(1, 60);
      end else if (open_left != 0) begin
        tb_ready  <= $urandom_range(0, 99) < 70;
        open_left <= open_left - 1;
        if (open_left == 1) stall_left <= $urandom_range(250, 1500);
      end else begin
        stall_left <= $urandom_range(250, 1500);
      end
    end
  end

  // output checks
  int pb_seen;
  int tb_seen;
  int pb_bags_seen;
  int stall_cycles;
  int stall_checks;

  always @(posedge clk) begin
    if (rst_n) begin
      if (pb_valid && pb_ready) begin
        if (pb_expect.size() == 0) begin
          fail($sformatf("partial beat of bag %0d beyond the expected ones", pb.bag));
        end else begin
          pbeat_t want;
          want = pb_expect.pop_front();
          if (pb.bag != want.bag || pb.beat != want.beat || pb.beat_last != want.beat_last
              || pb.err != want.err) begin
            fail($sformatf(
                 "partial bag %0d beat %0d last %0d err %h, expected bag %0d beat %0d last %0d err %h",
                 pb.bag,
                 pb.beat,
                 pb.beat_last,
                 pb.err,
                 want.bag,
                 want.beat,
                 want.beat_last,
                 want.err
                 ));
          end
          for (int lane = 0; lane < PART_LANES; lane++) begin
            if (pb.data[lane*32+:32] != want.data[lane*32+:32]) begin
              fail($sformatf(
                   "partial bag %0d beat %0d lane %0d: %h, expected %h",
                   want.bag,
                   want.beat,
                   lane,
                   pb.data[lane*32+:32],
                   want.data[lane*32+:32]
                   ));
            end
          end
          if (pb.beat_last) pb_bags_seen++;
        end
        pb_seen++;
      end

      if (tb_valid && tb_ready) begin
        if (tb_expect.size() == 0) begin
          fail($sformatf("staged beat of bag %0d beyond the expected ones", tb.bag));
        end else begin
          tb_expect_t want;
          want = tb_expect.pop_front();
          void'(tb_partials.pop_front());
          if (tb.bag != want.bag || tb.state != want.state || tb.fmt != want.fmt
              || int'(tb.beat) != want.beat || tb.beat_last != want.beat_last
              || tb.poison != want.poison) begin
            fail($sformatf(
                 "staged bag %0d state %0d beat %0d last %0d poison %0d, expected bag %0d state %0d beat %0d last %0d poison %0d",
                 tb.bag,
                 tb.state,
                 tb.beat,
                 tb.beat_last,
                 tb.poison,
                 want.bag,
                 want.state,
                 want.beat,
                 want.beat_last,
                 want.poison
                 ));
          end
          for (int lane = 0; lane < LANES; lane++) begin
            if (tb.data[lane*32+:32] != want.data[lane*32+:32]) begin
              fail($sformatf(
                   "staged bag %0d beat %0d lane %0d: %h, expected %h",
                   want.bag,
                   want.beat,
                   lane,
                   tb.data[lane*32+:32],
                   want.data[lane*32+:32]
                   ));
            end
          end
        end
        tb_seen++;
      end

      // A staged beat refused for long must not hold back the partials of
      // the bags ahead of it in the stream.
      if (tb_valid && !tb_ready) begin
        stall_cycles++;
        if (stall_cycles == STALL_CHECK && tb_partials.size() != 0) begin
          stall_checks++;
          if (pb_bags_seen < tb_partials[0]) begin
            fail($sformatf(
                 "%0d partials out while the staged beat of bag %0d waits, %0d bags ahead of it",
                 pb_bags_seen,
                 tb.bag,
                 tb_partials[0]
                 ));
          end
        end
      end else begin
        stall_cycles = 0;
      end
    end
  end

  initial begin
    int seed;
    int staged_rows;
    int drained;
    seed = 1;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    begin
      string path;
      // the coverage build runs without the plusarg and finds the table of make
      if (!$value$plusargs("fp8_table=%s", path)) path = "build/fpu/fp8_table.txt";
      load_fp8_table(path);
    end
    errors = 0;
    partial_bags = 0;
    offer_pct = 90;
    burst_mode = 1'b0;
    stall_enable = 1'b1;
    burst_start = -1;
    burst_end = -1;
    for (int i = 0; i < BAGS; i++) build_bag(i);
    staged_rows = tb_expect.size();

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // mixed traffic with the staging mostly shut
    while ((pb_expect.size() != 0 || tb_expect.size() != 0) && cycle < WATCHDOG) @(posedge clk);
    if (cycle >= WATCHDOG) fail("watchdog in mixed traffic");

    // back-to-back targets with the staging open, one beat a cycle
    stall_enable = 1'b0;
    burst_mode   = 1'b1;
    offer_pct    = 100;
    @(posedge clk);
    drained = rows.size();
    for (int i = 0; i < BURST_ROWS; i++) begin
      row_t target;
      target = make_row(ROW_TARGET, BAG_SLOT_W'(i), 0, 1'b0, fmt_e'(i % 3), MAX_DIM, 1'b0, 0);
      rows.push_back(target);
      expect_staged(target);
    end
    while (tb_expect.size() != 0 && cycle < WATCHDOG) @(posedge clk);
    repeat (20) @(posedge clk);
    begin
      int burst_beats;
      burst_beats = 0;
      for (int i = drained; i < rows.size(); i++) burst_beats += rows[i].beats;
      if (burst_end - burst_start + 1 != burst_beats) begin
        fail($sformatf("%0d target beats took %0d cycles", burst_beats, burst_end - burst_start + 1
             ));
      end
    end

    // FP8 bags of every length class, rows back to back: each line is one
    // cycle of the lanes, so a beat of two lines is taken every second cycle.
    begin
      int lane_cycles[FP8_LENGTHS];
      foreach (fp8_start[i]) fp8_start[i] = -1;
      for (int i = 0; i < FP8_LENGTHS; i++) begin
        row_t                    bag_rows[$];
        fmt_e                    fmt;
        logic [EXP_OFFSET_W-1:0] offset;
        int                      lines;
        bag_rows.delete();
        fmt = i % 2 == 0 ? FMT_E4M3 : FMT_E5M2;
        offset = EXP_OFFSET_W'($urandom);
        for (int row = 0; row < FP8_BURST_ROWS; row++) begin
          bag_rows.push_back(
              make_row(
              ROW_FWD, BAG_SLOT_W'(i), row, row == FP8_BURST_ROWS - 1, fmt, FP8_LENGTH[i], 1'b1, 0
              ));
          bag_rows[row].meta.exp_offset = offset;
        end
        foreach (bag_rows[row]) rows.push_back(bag_rows[row]);
        expect_partial(bag_rows, BAG_SLOT_W'(i), FP8_LENGTH[i]);
        lines = (FP8_LENGTH[i] + 63) / 64;
        lane_cycles[i] = FP8_BURST_ROWS * lines - (lines % 2 == 0 ? 1 : 0);
      end
      while (pb_expect.size() != 0 && cycle < WATCHDOG) @(posedge clk);
      repeat (20) @(posedge clk);
      for (int i = 0; i < FP8_LENGTHS; i++) begin
        if (fp8_end[i] - fp8_start[i] + 1 != lane_cycles[i]) begin
          fail($sformatf(
               "%0d FP8 rows of %0d elements took %0d cycles, expected %0d",
               FP8_BURST_ROWS,
               FP8_LENGTH[i],
               fp8_end[i] - fp8_start[i] + 1,
               lane_cycles[i]
               ));
        end
      end
    end

    if (pb_expect.size() != 0) fail($sformatf("%0d partial beats missing", pb_expect.size()));
    if (tb_expect.size() != 0) fail($sformatf("%0d staged beats missing", tb_expect.size()));
    if (stall_checks < 20) fail($sformatf("only %0d long staging stalls checked", stall_checks));
    if (!idle) fail("reducer not idle at the end");
    if (cycle >= WATCHDOG) fail("watchdog");
    $display(
        "reducer: %0d bags, %0d partials, %0d staged beats, %0d long stalls checked, %0d cycles: %s",
        BAGS, pb_bags_seen, tb_seen, stall_checks, cycle, errors == 0 ? "pass" : "FAIL");
    if (errors != 0) $fatal(1, "reducer unit test failed");
    $finish;
  end

endmodule
