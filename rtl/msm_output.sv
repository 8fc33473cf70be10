module msm_output
  import msm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // job records and vector beats
    input  logic     i_jout_valid,
    output logic     o_jout_ready,
    input  job_out_t i_jout,
    input  logic     i_vb_valid,
    output logic     o_vb_ready,
    input  vbeat_t   i_vb,

    // backward job finished by the optimizer
    input logic i_bwd_done_valid,
    input err_t i_bwd_done_err,

    // stream mode
    output logic [AXI_DATA_W-1:0] m_axis_tdata,
    output logic [AXI_STRB_W-1:0] m_axis_tkeep,
    output logic                  m_axis_tlast,
    output logic [   TUSER_W-1:0] m_axis_tuser,
    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,

    // memory mode, host write channels
    output logic [ HOST_ID_W-1:0] m_axi_awid,
    output logic [    ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    // write IDs are all HOST_WR_ID, so responses return in issue order
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ HOST_ID_W-1:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,

    // completion
    output logic    o_done_valid,
    output err_t    o_done_err,
    output logic    o_done_irq,
    output logic    o_log_valid,
    output errlog_t o_log,
    output logic    o_idle
);

  localparam int JOB_DEPTH = 4;
  localparam int RETIRE_DEPTH = 4;
  localparam int W_DEPTH = 32;
  localparam int AW_DEPTH = 4;
  localparam int BURSTS_MAX = 64;
  localparam int BURST_BEATS = 16;
  localparam int BURST_LEN_W = $clog2(BURST_BEATS);
  localparam int PAGE_LINE_W = $clog2(PAGE_LINES);
  localparam int BITMAP_BIT_W = $clog2(AXI_DATA_W);
  localparam int WREL_W = $clog2(W_DEPTH + 3) + 1;
  localparam int STREAM_DONE_W = $clog2(RETIRE_DEPTH) + 1;

  typedef enum logic [1:0] {
    ASM_IDLE   = 2'd0,
    ASM_DATA   = 2'd1,
    ASM_BITMAP = 2'd2
  } asm_state_e;

  typedef enum logic [1:0] {
    RETIRE_NOW      = 2'd0,
    RETIRE_STREAM   = 2'd1,
    RETIRE_MEMORY   = 2'd2,
    RETIRE_BACKWARD = 2'd3
  } retire_kind_e;

  typedef struct packed {
    retire_kind_e         kind;
    logic [JOB_TAG_W-1:0] tag;
    logic                 irq_en;
    err_t                 err;
  } retire_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [BURST_LEN_W-1:0] len;
  } aw_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } w_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] keep;
    logic                  last;
    logic [TUSER_W-1:0]    user;
    logic                  job_end;
  } axis_t;

  function automatic logic [AXI_DATA_W-1:0] keep_mask(input logic [AXI_DATA_W-1:0] data,
                                                      input logic [AXI_STRB_W-1:0] keep);
    logic [AXI_DATA_W-1:0] masked;
    for (int b = 0; b < AXI_STRB_W; b++) begin
      masked[8*b+:8] = keep[b] ? data[8*b+:8] : 8'h00;
    end
    return masked;
  endfunction

  logic                                  ready_r;

  // job records
  logic                                  job_push_ready;
  logic                                  job_valid;
  logic                                  job_pop;
  job_out_t                              job;

  // assembler
  asm_state_e                            asm_state_r;
  logic       [           VEC_CNT_W-1:0] vec_left_r;
  logic                                  last_vec_r;
  logic                                  final_r;
  logic       [        BITMAP_BIT_W-1:0] bm_bit_r;
  logic       [          AXI_DATA_W-1:0] bm_acc_r;
  logic       [         LINE_ADDR_W-1:0] cur_line_r;
  logic       [         LINE_ADDR_W-1:0] burst_line_r;
  logic       [           BURST_LEN_W:0] burst_beats_r;
  logic       [         LINE_ADDR_W-1:0] bm_line_r;
  logic                                  job_start;
  logic                                  job_empty;
  logic                                  vb_fire;
  logic                                  vec_end;
  logic                                  bm_due;
  logic                                  stream_beat;
  logic                                  mem_beat;
  logic                                  burst_close;
  logic                                  bm_write;
  logic       [          AXI_DATA_W-1:0] beat_data;

  // stream skid
  logic                                  axis_in_ready;
  logic                                  axis_valid;
  axis_t                                 axis_in;
  axis_t                                 axis_out;
  logic                                  axis_fire;
  logic       [       STREAM_DONE_W-1:0] stream_done_r;

  // write data, addresses and bursts in flight
  logic                                  w_push;
  logic                                  w_push_ready;
  w_t                                    w_in;
  w_t                                    w_out;
  logic                                  w_pop_valid;
  logic                                  aw_pop_valid;
  logic                                  w_fire;
  logic       [              WREL_W-1:0] w_rel_r;
  logic       [              WREL_W-1:0] w_rel_add;
  logic                                  aw_push;
  logic                                  aw_push_ready;
  aw_t                                   aw_in;
  aw_t                                   aw_out;
  logic                                  trk_push_ready;
  logic                                  trk_in;
  logic                                  trk_valid;
  logic                                  trk_last;
  logic                                  bready_r;
  logic                                  b_fire;
  logic                                  b_err;
  logic                                  b_err_acc_r;
  logic                                  bdone_push;
  logic                                  bdone_push_ready;
  logic                                  bdone_valid;
  logic                                  bdone_err;
  logic                                  bdone_pop;
  logic                                  bwd_push_ready;
  logic                                  bwd_valid;
  err_t                                  bwd_err;
  logic                                  bwd_pop;

  // retirement
  logic                                  ret_push;
  logic                                  ret_push_ready;
  retire_t                               ret_in;
  logic                                  ret_valid;
  retire_t                               ret_head;
  logic                                  ret_fire;
  logic                                  done_valid_r;
  err_t                                  done_err_r;
  logic                                  done_irq_r;
  logic                                  log_valid_r;
  logic       [           JOB_TAG_W-1:0] log_tag_r;

  // queue occupancy is not needed beyond the valid and ready flags
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [   $clog2(JOB_DEPTH+3):0] job_count;
  logic       [     $clog2(W_DEPTH+3):0] w_count;
  logic       [    $clog2(AW_DEPTH+3):0] aw_count;
  logic       [  $clog2(BURSTS_MAX+3):0] trk_count;
  logic       [$clog2(RETIRE_DEPTH+3):0] bdone_count;
  logic       [$clog2(RETIRE_DEPTH+3):0] bwd_count;
  logic       [$clog2(RETIRE_DEPTH+3):0] ret_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  // job records, in job order
  assign o_jout_ready = ready_r && job_push_ready;

  msm_fifo #(
      .WIDTH($bits(job_out_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_jout_valid && ready_r),
      .o_push_ready(job_push_ready),
      .i_push_data (i_jout),
      .o_pop_valid (job_valid),
      .i_pop_ready (job_pop),
      .o_pop_data  (job),
      .o_count     (job_count)
  );

  // assembler
  assign job_empty   = job.vectors == '0 || job.kind == JOB_BWD;
  assign job_start   = asm_state_r == ASM_IDLE && job_valid && !job_empty;
  assign stream_beat = job.omode == OMODE_STREAM;
  assign mem_beat    = job.omode == OMODE_MEMORY;
  assign bm_due      = last_vec_r || bm_bit_r == BITMAP_BIT_W'(AXI_DATA_W - 1);
  assign beat_data   = keep_mask(i_vb.data, i_vb.keep);

  always_comb begin
    o_vb_ready = 1'b0;
    if (asm_state_r == ASM_DATA) begin
      if (stream_beat) begin
        o_vb_ready = axis_in_ready && ret_push_ready;
      end else begin
        o_vb_ready = w_push_ready && aw_push_ready && trk_push_ready;
      end
    end
  end

  assign vb_fire = i_vb_valid && o_vb_ready;
  assign vec_end = vb_fire && i_vb.last;

  // a burst closes on its sixteenth beat, at a 4 KB page end, and before a bitmap beat
  assign burst_close = burst_beats_r == (BURST_LEN_W + 1)'(BURST_BEATS - 1)
      || cur_line_r[PAGE_LINE_W-1:0] == '1 || (i_vb.last && bm_due);

  assign bm_write = asm_state_r == ASM_BITMAP && w_push_ready && aw_push_ready && trk_push_ready
      && (!final_r || ret_push_ready);

  always_comb begin
    w_push    = 1'b0;
    w_in      = '0;
    aw_push   = 1'b0;
    aw_in     = '0;
    trk_in    = 1'b0;
    w_rel_add = '0;
    if (vb_fire && mem_beat) begin
      w_push = 1'b1;
      w_in = '{data: beat_data, last: burst_close};
      aw_push = burst_close;
      aw_in = '{
          line: burst_beats_r == '0 ? cur_line_r : burst_line_r,
          len: burst_beats_r[BURST_LEN_W-1:0]
      };
      if (burst_close) begin
        w_rel_add = WREL_W'(burst_beats_r) + 1'b1;
      end
    end else if (bm_write) begin
      w_push    = 1'b1;
      w_in      = '{data: bm_acc_r, last: 1'b1};
      aw_push   = 1'b1;
      aw_in     = '{line: bm_line_r, len: '0};
      trk_in    = final_r;
      w_rel_add = WREL_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      asm_state_r   <= ASM_IDLE;
      vec_left_r    <= '0;
      last_vec_r    <= 1'b0;
      final_r       <= 1'b0;
      bm_bit_r      <= '0;
      burst_beats_r <= '0;
    end else begin
      unique case (asm_state_r)
        ASM_IDLE: begin
          if (job_start) begin
            asm_state_r   <= ASM_DATA;
            vec_left_r    <= job.vectors;
            last_vec_r    <= job.vectors == VEC_CNT_W'(1);
            final_r       <= 1'b0;
            bm_bit_r      <= '0;
            burst_beats_r <= '0;
          end
        end
        ASM_DATA: begin
          if (vb_fire && mem_beat) begin
            burst_beats_r <= burst_close ? '0 : burst_beats_r + 1'b1;
          end
          if (vec_end) begin
            vec_left_r <= vec_left_r - 1'b1;
            last_vec_r <= vec_left_r == VEC_CNT_W'(2);
            bm_bit_r   <= bm_bit_r + 1'b1;
            if (mem_beat && bm_due) begin
              asm_state_r <= ASM_BITMAP;
              final_r     <= last_vec_r;
            end else if (last_vec_r) begin
              asm_state_r <= ASM_IDLE;
            end
          end
        end
        ASM_BITMAP: begin
          if (bm_write) begin
            asm_state_r <= final_r ? ASM_IDLE : ASM_DATA;
          end
        end
        default: asm_state_r <= ASM_IDLE;
      endcase
    end
  end

  // addresses and poison bitmap
  always_ff @(posedge i_clk) begin
    if (job_start) begin
      cur_line_r <= job.out_addr[ADDR_W-1:6];
      bm_line_r  <= job.bitmap_addr[ADDR_W-1:6];
      bm_acc_r   <= '0;
    end else begin
      if (vb_fire && mem_beat) begin
        cur_line_r <= cur_line_r + 1'b1;
        if (burst_beats_r == '0) begin
          burst_line_r <= cur_line_r;
        end
      end
      if (vec_end && i_vb.poison) begin
        bm_acc_r[bm_bit_r] <= 1'b1;
      end
      if (bm_write) begin
        bm_acc_r  <= '0;
        bm_line_r <= bm_line_r + 1'b1;
      end
    end
  end

  // a job leaves the record queue once its last beat or bitmap is handed on
  always_comb begin
    job_pop  = 1'b0;
    ret_push = 1'b0;
    ret_in   = '{kind: RETIRE_NOW, tag: job.tag, irq_en: job.irq_en, err: job.err};
    if (asm_state_r == ASM_IDLE && job_valid && job_empty && ret_push_ready) begin
      job_pop  = 1'b1;
      ret_push = 1'b1;
      if (job.kind == JOB_BWD) begin
        ret_in.kind = RETIRE_BACKWARD;
      end
    end else if (asm_state_r == ASM_DATA && vec_end && stream_beat && last_vec_r) begin
      job_pop     = 1'b1;
      ret_push    = 1'b1;
      ret_in.kind = RETIRE_STREAM;
    end else if (bm_write && final_r) begin
      job_pop     = 1'b1;
      ret_push    = 1'b1;
      ret_in.kind = RETIRE_MEMORY;
    end
  end

  // stream output
  always_comb begin
    axis_in         = '0;
    axis_in.data    = beat_data;
    axis_in.keep    = i_vb.keep;
    axis_in.last    = i_vb.last;
    axis_in.user    = {i_vb.tag, i_vb.poison};
    axis_in.job_end = i_vb.last && last_vec_r;
  end

  msm_skid #(
      .WIDTH($bits(axis_t))
  ) u_axis_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(vb_fire && stream_beat),
      .o_ready(axis_in_ready),
      .i_data (axis_in),
      .o_valid(axis_valid),
      .i_ready(m_axis_tready),
      .o_data (axis_out)
  );

  // port valids and bready are gated so that nothing is offered or taken in the first cycle of reset
  assign m_axis_tvalid = axis_valid && i_rst_n;

  assign m_axis_tdata = axis_out.data;
  assign m_axis_tkeep = axis_out.keep;
  assign m_axis_tlast = axis_out.last;
  assign m_axis_tuser = axis_out.user;
  assign axis_fire    = m_axis_tvalid && m_axis_tready;

  // write data, released to the W channel once its burst address is queued
  msm_fifo #(
      .WIDTH($bits(w_t)),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(w_push),
      .o_push_ready(w_push_ready),
      .i_push_data (w_in),
      .o_pop_valid (w_pop_valid),
      .i_pop_ready (m_axi_wready && w_rel_r != '0),
      .o_pop_data  (w_out),
      .o_count     (w_count)
  );

  assign m_axi_wvalid = w_pop_valid && w_rel_r != '0 && i_rst_n;
  assign m_axi_wdata  = w_out.data;
  assign m_axi_wlast  = w_out.last;
  assign m_axi_wstrb  = '1;
  assign w_fire       = m_axi_wvalid && m_axi_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_rel_r <= '0;
    end else begin
      w_rel_r <= w_rel_r + w_rel_add - WREL_W'(w_fire);
    end
  end

  msm_fifo #(
      .WIDTH($bits(aw_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(aw_push),
      .o_push_ready(aw_push_ready),
      .i_push_data (aw_in),
      .o_pop_valid (aw_pop_valid),
      .i_pop_ready (m_axi_awready),
      .o_pop_data  (aw_out),
      .o_count     (aw_count)
  );

  assign m_axi_awvalid = aw_pop_valid && i_rst_n;
  assign m_axi_awid    = HOST_WR_ID;
  assign m_axi_awaddr  = {aw_out.line, 6'b000000};
  assign m_axi_awlen   = 8'(aw_out.len);
  assign m_axi_awsize  = AXI_SIZE_64B;
  assign m_axi_awburst = AXI_BURST_INCR;

  // bursts in flight, each marked when it is the last of its job
  msm_fifo #(
      .WIDTH(1),
      .DEPTH(BURSTS_MAX)
  ) u_burst_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(aw_push),
      .o_push_ready(trk_push_ready),
      .i_push_data (trk_in),
      .o_pop_valid (trk_valid),
      .i_pop_ready (b_fire),
      .o_pop_data  (trk_last),
      .o_count     (trk_count)
  );

  // write responses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r    <= 1'b0;
      b_err_acc_r <= 1'b0;
    end else begin
      bready_r <= 1'b1;
      if (b_fire) begin
        b_err_acc_r <= trk_last ? 1'b0 : b_err_acc_r || b_err;
      end
    end
  end

  assign m_axi_bready = bready_r && i_rst_n;
  assign b_fire       = m_axi_bvalid && bready_r;
  assign b_err        = m_axi_bresp != AXI_RESP_OKAY;
  assign bdone_push   = b_fire && trk_last;

  msm_fifo #(
      .WIDTH(1),
      .DEPTH(RETIRE_DEPTH)
  ) u_bdone_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(bdone_push),
      .o_push_ready(bdone_push_ready),
      .i_push_data (b_err_acc_r || b_err),
      .o_pop_valid (bdone_valid),
      .i_pop_ready (bdone_pop),
      .o_pop_data  (bdone_err),
      .o_count     (bdone_count)
  );

  // Backward completions queue here because the optimizer may finish a job
  // before its record reaches the head of the retire queue.
  msm_fifo #(
      .WIDTH($bits(err_t)),
      .DEPTH(RETIRE_DEPTH)
  ) u_bwd_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_bwd_done_valid),
      .o_push_ready(bwd_push_ready),
      .i_push_data (i_bwd_done_err),
      .o_pop_valid (bwd_valid),
      .i_pop_ready (bwd_pop),
      .o_pop_data  (bwd_err),
      .o_count     (bwd_count)
  );

  // retirement in job order
  msm_fifo #(
      .WIDTH($bits(retire_t)),
      .DEPTH(RETIRE_DEPTH)
  ) u_retire_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(ret_push),
      .o_push_ready(ret_push_ready),
      .i_push_data (ret_in),
      .o_pop_valid (ret_valid),
      .i_pop_ready (ret_fire),
      .o_pop_data  (ret_head),
      .o_count     (ret_count)
  );

  always_comb begin
    ret_fire = 1'b0;
    if (ret_valid) begin
      unique case (ret_head.kind)
        RETIRE_STREAM:   ret_fire = stream_done_r != '0;
        RETIRE_MEMORY:   ret_fire = bdone_valid;
        RETIRE_BACKWARD: ret_fire = bwd_valid;
        default:         ret_fire = 1'b1;
      endcase
    end
  end

  assign bdone_pop = ret_fire && ret_head.kind == RETIRE_MEMORY;
  assign bwd_pop   = ret_fire && ret_head.kind == RETIRE_BACKWARD;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_done_r <= '0;
    end else begin
      stream_done_r <= stream_done_r + STREAM_DONE_W'(axis_fire && axis_out.job_end)
          - STREAM_DONE_W'(ret_fire && ret_head.kind == RETIRE_STREAM);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
      done_err_r   <= '0;
      done_irq_r   <= 1'b0;
      log_valid_r  <= 1'b0;
      log_tag_r    <= '0;
    end else begin
      done_valid_r <= ret_fire;
      done_irq_r   <= ret_fire && ret_head.irq_en;
      log_valid_r  <= bdone_pop && bdone_err;
      if (ret_fire) begin
        done_err_r <= ret_head.err | (bwd_pop ? bwd_err : '0);
        if (bdone_pop && bdone_err) begin
          done_err_r.out_resp <= 1'b1;
        end
        log_tag_r <= ret_head.tag;
      end
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done_err   = done_err_r;
  assign o_done_irq   = done_irq_r;
  assign o_log_valid  = log_valid_r;

  always_comb begin
    o_log                = '0;
    o_log.tag            = log_tag_r;
    o_log.cause.out_resp = 1'b1;
  end

  assign o_idle = !job_valid && asm_state_r == ASM_IDLE && !ret_valid && !axis_valid
      && !w_pop_valid && !aw_pop_valid && !trk_valid && !bdone_valid && !bwd_valid
      && stream_done_r == '0 && !done_valid_r;

`ifndef SYNTHESIS
  a_vb_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vb_fire |-> i_vb.tag == job.tag);
  a_jout_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_jout_valid && !o_jout_ready |=> i_jout_valid && $stable(
      i_jout
  ));
  a_bwd_no_vectors :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_jout_valid && i_jout.kind == JOB_BWD |-> i_jout.vectors == '0);
  a_vb_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_vb_valid && !o_vb_ready |=> i_vb_valid && $stable(
      i_vb
  ));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen}
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wlast}
  ));
  a_burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:6]} + 7'(m_axi_awlen) < 7'(PAGE_LINES));
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> trk_valid);
  a_bdone_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bdone_push |-> bdone_push_ready);
  a_bwd_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bwd_done_valid |-> bwd_push_ready);
  a_w_release_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_rel_r <= WREL_W'(w_count));
  a_stream_done_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stream_done_r <= STREAM_DONE_W'(ret_count));
  a_retire_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_fire |-> ret_valid);
  a_done_pulse_per_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> $past(ret_fire));
  a_closed_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !m_axis_tvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

  c_stream_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    m_axis_tvalid && !m_axis_tready && i_vb_valid && !o_vb_ready);
`endif

endmodule
