module msm_merger_release
  import msm_pkg::*;
#(
    parameter int SLOTS = BAG_SLOTS,
    localparam int BANKS = 4,
    localparam int BANK_W = 2,
    localparam int WORD_ADDR_W = $clog2(SLOTS * PART_BEATS / BANKS),
    localparam int WORD_W = PART_LANES * 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // oldest slot, complete when i_ready
    input  logic          i_ready,
    // the bag length reaches the reciprocal table outside this module, and the error comes on i_err
    /* verilator lint_off UNUSEDSIGNAL */
    input  close_t        i_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  err_t          i_err,
    input  logic   [31:0] i_recip,
    output logic          o_advance,

    // partial-sum read, ahead of the paths and behind write backs
    input  logic [      BANKS-1:0] i_wb_busy,
    output logic                   o_rd_valid,
    output logic [     BANK_W-1:0] o_rd_bank,
    output logic [WORD_ADDR_W-1:0] o_rd_addr,
    input  logic [     WORD_W-1:0] i_rdata   [BANKS],

    // pooled vectors, and the gradients of backward bags
    output logic    o_vb_valid,
    input  logic    i_vb_ready,
    output vbeat_t  o_vb,
    output logic    o_gb_valid,
    input  logic    i_gb_ready,
    output gbeat_t  o_gb,
    output logic    o_slot_free,
    output logic    o_log_valid,
    output errlog_t o_log,

    output logic o_idle
);

  localparam int SLOT_W = $clog2(SLOTS);
  localparam int MUL_STAGES = FP_MUL_STAGES;
  localparam int PIPE_STAGES = MUL_STAGES + 2;
  localparam int FIFO_DEPTH = 16;
  localparam int FIFO_CNT_W = $clog2(FIFO_DEPTH + 3) + 1;
  localparam int FLIGHT_W = $clog2(PIPE_STAGES + 1);
  localparam int HALF_W = WORD_W / 2;

  typedef struct packed {
    logic                   valid;
    logic                   read;
    logic [BANK_W-1:0]      bank;
    logic [PBEAT_IDX_W-1:0] beat;
    logic                   last;
    logic [JOB_TAG_W-1:0]   tag;
    ofmt_e                  ofmt;
    logic                   poison;
    logic [AXI_STRB_W-1:0]  keep_last;
    logic                   bwd;
    logic [BAG_SLOT_W-1:0]  bag;
    err_t                   err;
  } side_t;

  // output queue entry; the tag, poison and last flags stay in the low bits
  typedef struct packed {
    logic [WORD_W-1:0]      data;
    logic [AXI_STRB_W-1:0]  keep;
    err_t                   err;
    logic [PBEAT_IDX_W-1:0] beat;
    logic [BAG_SLOT_W-1:0]  bag;
    logic                   bwd;
    logic                   last;
    logic                   poison;
    logic [JOB_TAG_W-1:0]   tag;
  } out_t;

  // per-bag constants; a backward bag leaves as its FP32 sum
  logic                    poison;
  logic                    needs_read;
  ofmt_e                   ofmt;
  logic  [PBEAT_IDX_W-1:0] beat_final;
  logic  [      DIM_W-1:0] dim_less;
  logic  [            6:0] last_bytes;
  logic  [ AXI_STRB_W-1:0] keep_last;
  logic  [           31:0] scale;

  assign poison = i_err != '0;
  assign needs_read = (i_rec.rows_on != '0 || i_rec.rows_off != '0) && !poison;
  assign dim_less = i_rec.dim - 1'b1;
  assign beat_final = PBEAT_IDX_W'(dim_less >> 4);
  assign ofmt = i_rec.bwd ? OFMT_FP32 : i_rec.ofmt;
  assign last_bytes = ofmt == OFMT_BF16 ? {1'b0, dim_less[4:0], 1'b0} + 7'd2
      : {1'b0, dim_less[3:0], 2'b00} + 7'd4;
  assign keep_last = last_bytes[6] ? '1 : (AXI_STRB_W'(1) << last_bytes[5:0]) - 1'b1;
  assign scale = i_rec.pool == POOL_MEAN && !i_rec.bwd ? i_recip : FP32_ONE;

  // step sequencer, one partial beat a cycle
  logic [PBEAT_IDX_W-1:0] beat_r;
  logic [   FLIGHT_W-1:0] flight_r;
  logic [ FIFO_CNT_W-1:0] fifo_count;
  logic                   credit_ok;
  logic                   step;
  logic                   step_last;
  logic                   pack_valid;

  assign credit_ok  = fifo_count + FIFO_CNT_W'(flight_r) < FIFO_CNT_W'(FIFO_DEPTH);
  assign o_rd_bank  = beat_r[BANK_W-1:0];
  assign o_rd_addr  = {i_rec.bag[SLOT_W-1:0], beat_r[PBEAT_IDX_W-1:BANK_W]};
  assign step       = i_ready && credit_ok && !(needs_read && i_wb_busy[o_rd_bank]);
  assign step_last  = step && beat_r == beat_final;
  assign o_rd_valid = step && needs_read;
  assign o_advance  = step_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r   <= '0;
      flight_r <= '0;
    end else begin
      if (step_last) begin
        beat_r <= '0;
      end else if (step) begin
        beat_r <= beat_r + 1'b1;
      end
      flight_r <= flight_r + FLIGHT_W'(step) - FLIGHT_W'(pack_valid);
    end
  end

  // error log at release; the optimizer logs the backward bags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_log_valid <= 1'b0;
    end else begin
      o_log_valid <= step_last && poison && !i_rec.bwd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_last) begin
      o_log <= '{tag: i_rec.tag, sample : i_rec.sample, table_id: i_rec.table_id, cause: i_err};
    end
  end

  // read data stage
  side_t read_side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_side_r.valid <= 1'b0;
    end else begin
      read_side_r.valid <= step;
    end
  end

  always_ff @(posedge i_clk) begin
    read_side_r.read      <= needs_read;
    read_side_r.bank      <= o_rd_bank;
    read_side_r.beat      <= beat_r;
    read_side_r.last      <= beat_r == beat_final;
    read_side_r.tag       <= i_rec.tag;
    read_side_r.ofmt      <= ofmt;
    read_side_r.poison    <= poison;
    read_side_r.keep_last <= keep_last;
    read_side_r.bwd       <= i_rec.bwd;
    read_side_r.bag       <= i_rec.bag;
    read_side_r.err       <= i_err;
  end

  logic [31:0] read_scale_r;

  always_ff @(posedge i_clk) begin
    read_scale_r <= scale;
  end

  // mean scaling, by 1.0 for the other modes
  side_t              mul_side_r      [MUL_STAGES+1];
  logic  [WORD_W-1:0] operand_r;
  logic  [      31:0] operand_scale_r;
  logic  [WORD_W-1:0] product;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage <= MUL_STAGES; stage++) begin
        mul_side_r[stage].valid <= 1'b0;
      end
    end else begin
      mul_side_r[0].valid <= read_side_r.valid;
      for (int stage = 1; stage <= MUL_STAGES; stage++) begin
        mul_side_r[stage].valid <= mul_side_r[stage-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    mul_side_r[0].read      <= read_side_r.read;
    mul_side_r[0].bank      <= read_side_r.bank;
    mul_side_r[0].beat      <= read_side_r.beat;
    mul_side_r[0].last      <= read_side_r.last;
    mul_side_r[0].tag       <= read_side_r.tag;
    mul_side_r[0].ofmt      <= read_side_r.ofmt;
    mul_side_r[0].poison    <= read_side_r.poison;
    mul_side_r[0].keep_last <= read_side_r.keep_last;
    mul_side_r[0].bwd       <= read_side_r.bwd;
    mul_side_r[0].bag       <= read_side_r.bag;
    mul_side_r[0].err       <= read_side_r.err;
    for (int stage = 1; stage <= MUL_STAGES; stage++) begin
      mul_side_r[stage].read      <= mul_side_r[stage-1].read;
      mul_side_r[stage].bank      <= mul_side_r[stage-1].bank;
      mul_side_r[stage].beat      <= mul_side_r[stage-1].beat;
      mul_side_r[stage].last      <= mul_side_r[stage-1].last;
      mul_side_r[stage].tag       <= mul_side_r[stage-1].tag;
      mul_side_r[stage].ofmt      <= mul_side_r[stage-1].ofmt;
      mul_side_r[stage].poison    <= mul_side_r[stage-1].poison;
      mul_side_r[stage].keep_last <= mul_side_r[stage-1].keep_last;
      mul_side_r[stage].bwd       <= mul_side_r[stage-1].bwd;
      mul_side_r[stage].bag       <= mul_side_r[stage-1].bag;
      mul_side_r[stage].err       <= mul_side_r[stage-1].err;
    end
    operand_r       <= read_side_r.read ? i_rdata[read_side_r.bank] : '0;
    operand_scale_r <= read_scale_r;
  end

  for (genvar lane = 0; lane < PART_LANES; lane++) begin : g_mul
    msm_fp32_mul u_mul (
        .i_clk (i_clk),
        .i_en  (1'b1),
        .i_a   (operand_r[lane*32+:32]),
        .i_b   (operand_scale_r),
        .o_prod(product[lane*32+:32])
    );
  end

  // output format; two partial beats make one BF16 beat
  // read and bank are spent by the operand stage
  /* verilator lint_off UNUSEDSIGNAL */
  side_t              pack_side;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [HALF_W-1:0] bf16;
  logic  [HALF_W-1:0] bf16_low_r;
  logic               push;
  out_t               push_beat;
  logic               push_ready;
  logic               pop_valid;
  logic               pop_ready;
  out_t               pop_beat;

  assign pack_side  = mul_side_r[MUL_STAGES];
  assign pack_valid = pack_side.valid;

  for (genvar lane = 0; lane < PART_LANES; lane++) begin : g_bf16
    logic [31:0] value;
    logic [15:0] rounded;
    assign value = product[lane*32+:32];
    assign rounded = 16'((value + 32'h0000_7FFF + 32'(value[16])) >> 16);
    assign bf16[lane*16+:16] = value[30:23] == 8'hFF && value[22:0] != '0 ? BF16_QNAN : rounded;
  end

  always_ff @(posedge i_clk) begin
    if (pack_valid && !pack_side.beat[0]) begin
      bf16_low_r <= bf16;
    end
  end

  // bytes past the vector read zero
  logic [WORD_W-1:0] packed_data;
  logic [WORD_W-1:0] byte_mask;
  logic [AXI_STRB_W-1:0] beat_keep;

  assign beat_keep = pack_side.last ? pack_side.keep_last : '1;

  for (genvar byte_index = 0; byte_index < AXI_STRB_W; byte_index++) begin : g_mask
    assign byte_mask[byte_index*8+:8] = {8{beat_keep[byte_index]}};
  end

  always_comb begin
    push_beat.tag    = pack_side.tag;
    push_beat.poison = pack_side.poison;
    push_beat.last   = pack_side.last;
    push_beat.bwd    = pack_side.bwd;
    push_beat.bag    = pack_side.bag;
    push_beat.beat   = pack_side.beat;
    push_beat.err    = pack_side.err;
    push_beat.keep   = beat_keep;
    if (pack_side.ofmt == OFMT_FP32) begin
      push        = pack_valid;
      packed_data = product;
    end else begin
      push        = pack_valid && (pack_side.beat[0] || pack_side.last);
      packed_data = pack_side.beat[0] ? {bf16, bf16_low_r} : {HALF_W'(0), bf16};
    end
    push_beat.data = packed_data & byte_mask;
  end

  msm_fifo #(
      .WIDTH($bits(out_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(push),
      .o_push_ready(push_ready),
      .i_push_data (push_beat),
      .o_pop_valid (pop_valid),
      .i_pop_ready (pop_ready),
      .o_pop_data  (pop_beat),
      .o_count     (fifo_count)
  );

  // backward bags go to the optimizer, the rest to the output stage
  assign o_vb_valid = pop_valid && !pop_beat.bwd;
  assign o_gb_valid = pop_valid && pop_beat.bwd;
  assign pop_ready = pop_beat.bwd ? i_gb_ready : i_vb_ready;

  assign o_vb = '{
          data: pop_beat.data,
          keep: pop_beat.keep,
          last: pop_beat.last,
          poison: pop_beat.poison,
          tag: pop_beat.tag
      };

  assign o_gb = '{
          bag: pop_beat.bag,
          beat: pop_beat.beat,
          beat_last: pop_beat.last,
          err: pop_beat.err,
          data: pop_beat.data
      };

  // slot credit, a cycle after the last beat is taken
  logic slot_free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_free_r <= 1'b0;
    end else begin
      slot_free_r <= pop_valid && pop_ready && pop_beat.last;
    end
  end

  assign o_slot_free = slot_free_r;
  assign o_idle = flight_r == '0 && !pop_valid && !slot_free_r;

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> push_ready);
  a_flight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r <= FLIGHT_W'(PIPE_STAGES));
  a_vb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vb_valid && !i_vb_ready |=> o_vb_valid && $stable(
      o_vb
  ));
  a_gb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gb_valid && !i_gb_ready |=> o_gb_valid && $stable(
      o_gb
  ));
  a_poison_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vb_valid && o_vb.poison |-> o_vb.data == '0);
  a_gb_poison_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gb_valid && o_gb.err != '0 |-> o_gb.data == '0);
`endif

endmodule
