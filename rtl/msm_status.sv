module msm_status
  import msm_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  sreg_req_t                   i_sreg_req,
    output sreg_rsp_t                   o_sreg_rsp,
    input  stat_term_t                  i_term,
    // only the low 32 bits of the line address are visible in ECC_ADDR
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [LINE_ADDR_W-1:0] i_ecc_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        i_fe_log_valid,
    input  errlog_t                     i_fe_log,
    input  logic                        i_mg_log_valid,
    input  errlog_t                     i_mg_log,
    input  logic                        i_out_log_valid,
    input  errlog_t                     i_out_log,
    input  logic                        i_opt_log_valid,
    input  errlog_t                     i_opt_log,
    input  logic                        i_job_irq,
    input  logic      [   LND_LINE_W:0] i_land_lines,
    output logic                        o_irq
);

  localparam int LOG_DEPTH = 32;
  localparam int LOG_PTR_W = $clog2(LOG_DEPTH);
  localparam int LOG_CNT_W = LOG_PTR_W + 1;
  localparam int LOG_SOURCES = 4;
  localparam int LOG_OFFSET_W = $clog2(LOG_SOURCES);
  localparam int LOG_NUM_W = $clog2(LOG_SOURCES + 1);
  localparam int IRQ_W = 2;
  localparam int CNT_W = 32;
  localparam int CAUSE_PAD_W = 16 - ERR_W;

  // counter indices, in SREG order from SREG_CYCLES, then from SREG_ROWS_UPDATED
  typedef enum logic [4:0] {
    CNT_CYCLES       = 5'd0,
    CNT_ON_BUSY      = 5'd1,
    CNT_ON_STALL     = 5'd2,
    CNT_OFF_BUSY     = 5'd3,
    CNT_OFF_STALL    = 5'd4,
    CNT_OFF_WAIT     = 5'd5,
    CNT_ON_ROWS      = 5'd6,
    CNT_OFF_ROWS     = 5'd7,
    CNT_BAGS         = 5'd8,
    CNT_MERGES       = 5'd9,
    CNT_ECC_CORR     = 5'd10,
    CNT_ECC_UNCORR   = 5'd11,
    CNT_TBL0_BEATS   = 5'd12,
    CNT_TBL1_BEATS   = 5'd13,
    CNT_OUT_STALL    = 5'd14,
    CNT_ERRORS       = 5'd15,
    CNT_ROWS_UPDATED = 5'd16,
    CNT_ROWS_SKIPPED = 5'd17,
    CNT_TBL0_WRITES  = 5'd18,
    CNT_TBL1_WRITES  = 5'd19
  } counter_e;

  localparam int NUM_COUNTERS = 20;
  localparam int CNT_INC_W = LOG_NUM_W;

  // registered inputs
  stat_ev_t                     ev;
  stat_ev_t                     ev_r;
  logic                         ecc_corr_r;
  logic      [            31:0] ecc_addr_in_r;
  logic      [ LOG_SOURCES-1:0] log_valid_r;
  errlog_t                      log_in_r      [ LOG_SOURCES];

  // counters
  logic      [       CNT_W-1:0] counter_r     [NUM_COUNTERS];
  logic      [   CNT_INC_W-1:0] counter_inc   [NUM_COUNTERS];
  logic      [   LOG_NUM_W-1:0] offered;

  // landing occupancy
  logic      [    LND_LINE_W:0] land_lines_r;
  logic      [       CNT_W-1:0] land_occ_r;
  logic      [    LND_LINE_W:0] land_peak_r;
  logic                         peak_write;

  // error log
  errlog_t                      log_mem_r     [   LOG_DEPTH];
  logic      [   LOG_PTR_W-1:0] log_wr_ptr_r;
  logic      [   LOG_PTR_W-1:0] log_rd_ptr_r;
  logic      [   LOG_CNT_W-1:0] log_count_r;
  logic      [            31:0] overflow_r;
  logic      [            31:0] ecc_addr_r;
  logic      [   LOG_CNT_W-1:0] log_space;
  logic      [LOG_OFFSET_W-1:0] log_offset    [ LOG_SOURCES];
  logic      [ LOG_SOURCES-1:0] log_accept;
  logic      [   LOG_NUM_W-1:0] accepted;
  logic      [   LOG_NUM_W-1:0] dropped;
  logic                         log_pop;
  errlog_t                      log_head;

  // interrupts and register access
  logic      [       IRQ_W-1:0] irq_status_r;
  logic      [       IRQ_W-1:0] irq_enable_r;
  logic      [       IRQ_W-1:0] irq_set;
  logic      [       IRQ_W-1:0] irq_clear;
  logic                         irq_r;
  logic                         reg_write;
  logic      [             9:0] word_addr;
  logic                         reg_read;
  logic                         counter_hit;
  logic      [             3:0] counter_sel;
  logic      [            31:0] rdata_nxt;
  logic                         rerr_nxt;
  sreg_rsp_t                    rsp_r;

  // events from their terms
  always_comb begin
    ev             = '0;
    ev.on_busy     = i_term.on_busy;
    ev.on_stall    = i_term.on_busy && !i_term.on_rb_valid;
    ev.off_busy    = i_term.off_busy;
    ev.off_stall   = i_term.off_busy && !i_term.off_rb_valid;
    ev.off_wait    = i_term.off_wait;
    ev.on_row      = i_term.on_row_valid && i_term.on_row_ready;
    ev.off_row     = i_term.off_row_valid && i_term.off_row_ready;
    ev.bag_done    = i_term.bag_done;
    ev.merge_hit   = i_term.merge_hit;
    ev.ecc_corr    = i_term.ecc_corr;
    ev.ecc_uncorr  = i_term.ecc_uncorr;
    ev.tbl0_beat   = i_term.tbl0_rvalid && i_term.tbl0_rready;
    ev.tbl1_beat   = i_term.tbl1_rvalid && i_term.tbl1_rready;
    ev.out_stall   = i_term.out_tvalid && !i_term.out_tready;
    ev.row_updated = i_term.row_updated;
    ev.row_skipped = 2'(i_term.fe_skip) + 2'(i_term.opt_skip);
    ev.tbl0_write  = i_term.tbl0_awvalid && i_term.tbl0_awready;
    ev.tbl1_write  = i_term.tbl1_awvalid && i_term.tbl1_awready;
  end

  // input stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_r        <= '0;
      ecc_corr_r  <= 1'b0;
      log_valid_r <= '0;
    end else begin
      ev_r        <= ev;
      ecc_corr_r  <= ev.ecc_corr != '0;
      log_valid_r <= {i_opt_log_valid, i_out_log_valid, i_mg_log_valid, i_fe_log_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    ecc_addr_in_r <= i_ecc_addr[31:0];
    log_in_r[0]   <= i_fe_log;
    log_in_r[1]   <= i_mg_log;
    log_in_r[2]   <= i_out_log;
    log_in_r[3]   <= i_opt_log;
  end

  // event counters
  assign offered = LOG_NUM_W'($countones(log_valid_r));

  always_comb begin
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      counter_inc[i] = '0;
    end
    counter_inc[CNT_CYCLES]       = CNT_INC_W'(1);
    counter_inc[CNT_ON_BUSY]      = CNT_INC_W'(ev_r.on_busy);
    counter_inc[CNT_ON_STALL]     = CNT_INC_W'(ev_r.on_stall);
    counter_inc[CNT_OFF_BUSY]     = CNT_INC_W'(ev_r.off_busy);
    counter_inc[CNT_OFF_STALL]    = CNT_INC_W'(ev_r.off_stall);
    counter_inc[CNT_OFF_WAIT]     = CNT_INC_W'(ev_r.off_wait);
    counter_inc[CNT_ON_ROWS]      = CNT_INC_W'(ev_r.on_row);
    counter_inc[CNT_OFF_ROWS]     = CNT_INC_W'(ev_r.off_row);
    counter_inc[CNT_BAGS]         = CNT_INC_W'(ev_r.bag_done);
    counter_inc[CNT_MERGES]       = CNT_INC_W'(ev_r.merge_hit);
    counter_inc[CNT_ECC_CORR]     = CNT_INC_W'(ev_r.ecc_corr);
    counter_inc[CNT_ECC_UNCORR]   = CNT_INC_W'(ev_r.ecc_uncorr);
    counter_inc[CNT_TBL0_BEATS]   = CNT_INC_W'(ev_r.tbl0_beat);
    counter_inc[CNT_TBL1_BEATS]   = CNT_INC_W'(ev_r.tbl1_beat);
    counter_inc[CNT_OUT_STALL]    = CNT_INC_W'(ev_r.out_stall);
    counter_inc[CNT_ERRORS]       = offered;
    counter_inc[CNT_ROWS_UPDATED] = CNT_INC_W'(ev_r.row_updated);
    counter_inc[CNT_ROWS_SKIPPED] = CNT_INC_W'(ev_r.row_skipped);
    counter_inc[CNT_TBL0_WRITES]  = CNT_INC_W'(ev_r.tbl0_write);
    counter_inc[CNT_TBL1_WRITES]  = CNT_INC_W'(ev_r.tbl1_write);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        counter_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        counter_r[i] <= counter_r[i] + CNT_W'(counter_inc[i]);
      end
    end
  end

  // error log append
  // Entries offered in one cycle are appended together in the order front end,
  // merger, output, optimizer, so a burst from all sources loses nothing while
  // the log has room.
  assign log_space = LOG_CNT_W'(LOG_DEPTH) - log_count_r;

  always_comb begin
    log_offset[0] = '0;
    for (int s = 1; s < LOG_SOURCES; s++) begin
      log_offset[s] = log_offset[s-1] + LOG_OFFSET_W'(log_valid_r[s-1]);
    end
    for (int s = 0; s < LOG_SOURCES; s++) begin
      log_accept[s] = log_valid_r[s] && LOG_CNT_W'(log_offset[s]) < log_space;
    end
  end

  assign accepted = LOG_NUM_W'($countones(log_accept));
  assign dropped  = offered - accepted;
  assign log_pop  = reg_write && word_addr == SREG_ERRLOG_POP && log_count_r != '0;
  assign log_head = log_mem_r[log_rd_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_wr_ptr_r <= '0;
      log_rd_ptr_r <= '0;
      log_count_r  <= '0;
      overflow_r   <= '0;
    end else begin
      log_wr_ptr_r <= log_wr_ptr_r + LOG_PTR_W'(accepted);
      log_rd_ptr_r <= log_rd_ptr_r + LOG_PTR_W'(log_pop);
      log_count_r  <= log_count_r + LOG_CNT_W'(accepted) - LOG_CNT_W'(log_pop);
      overflow_r   <= overflow_r + 32'(dropped);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < LOG_SOURCES; s++) begin
      if (log_accept[s]) begin
        log_mem_r[log_wr_ptr_r+LOG_PTR_W'(log_offset[s])] <= log_in_r[s];
      end
    end
  end

  // landing occupancy, the peak restarts from the current lines on any write
  assign peak_write = reg_write && word_addr == SREG_LAND_PEAK;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_lines_r <= '0;
      land_occ_r   <= '0;
      land_peak_r  <= '0;
    end else begin
      land_lines_r <= i_land_lines;
      land_occ_r   <= land_occ_r + CNT_W'(land_lines_r);
      if (peak_write || land_lines_r > land_peak_r) begin
        land_peak_r <= land_lines_r;
      end
    end
  end

  // latest corrected ecc address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_addr_r <= '0;
    end else if (ecc_corr_r) begin
      ecc_addr_r <= ecc_addr_in_r;
    end
  end

  // interrupts
  assign word_addr = {i_sreg_req.addr[9:2], 2'b00};
  assign reg_write = i_sreg_req.valid && i_sreg_req.write;
  assign reg_read  = i_sreg_req.valid && !i_sreg_req.write;

  always_comb begin
    irq_set               = '0;
    irq_set[IRQ_JOB_DONE] = i_job_irq;
    irq_set[IRQ_ERROR]    = |log_valid_r;
    irq_clear             = '0;
    if (reg_write && word_addr == SREG_IRQ_STATUS) begin
      irq_clear = i_sreg_req.wdata[IRQ_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      if (reg_write && word_addr == SREG_IRQ_ENABLE) begin
        irq_enable_r <= i_sreg_req.wdata[IRQ_W-1:0];
      end
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  // gated so that the interrupt drops in the first cycle of reset
  assign o_irq = irq_r && i_rst_n;

  // register read and write response
  assign counter_hit = word_addr[9:6] == SREG_CYCLES[9:6];
  assign counter_sel = word_addr[5:2];

  always_comb begin
    rdata_nxt = '0;
    rerr_nxt  = 1'b0;
    if (counter_hit) begin
      rdata_nxt = counter_r[5'(counter_sel)];
      rerr_nxt  = reg_write;
    end else begin
      unique case (word_addr)
        SREG_IRQ_STATUS: rdata_nxt = 32'(irq_status_r);
        SREG_IRQ_ENABLE: rdata_nxt = 32'(irq_enable_r);
        SREG_ERRLOG_COUNT: begin
          rdata_nxt = 32'(log_count_r);
          rerr_nxt  = reg_write;
        end
        SREG_ERRLOG_OVERFLOW: begin
          rdata_nxt = overflow_r;
          rerr_nxt  = reg_write;
        end
        SREG_ERRLOG_HEAD0: begin
          if (log_count_r != '0) begin
            rdata_nxt = {log_head.sample, log_head.table_id};
          end
          rerr_nxt = reg_write;
        end
        SREG_ERRLOG_HEAD1: begin
          if (log_count_r != '0) begin
            rdata_nxt = {log_head.tag, CAUSE_PAD_W'(0), log_head.cause};
          end
          rerr_nxt = reg_write;
        end
        SREG_ERRLOG_POP: rerr_nxt = reg_read;
        SREG_ECC_ADDR: begin
          rdata_nxt = ecc_addr_r;
          rerr_nxt  = reg_write;
        end
        SREG_LAND_OCC: begin
          rdata_nxt = land_occ_r;
          rerr_nxt  = reg_write;
        end
        SREG_LAND_PEAK:  rdata_nxt = 32'(land_peak_r);
        SREG_ROWS_UPDATED: begin
          rdata_nxt = counter_r[CNT_ROWS_UPDATED];
          rerr_nxt  = reg_write;
        end
        SREG_ROWS_SKIPPED: begin
          rdata_nxt = counter_r[CNT_ROWS_SKIPPED];
          rerr_nxt  = reg_write;
        end
        SREG_TBL0_WRITES: begin
          rdata_nxt = counter_r[CNT_TBL0_WRITES];
          rerr_nxt  = reg_write;
        end
        SREG_TBL1_WRITES: begin
          rdata_nxt = counter_r[CNT_TBL1_WRITES];
          rerr_nxt  = reg_write;
        end
        default:         rerr_nxt = 1'b1;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else if (i_sreg_req.valid) begin
      rsp_r.rdata <= reg_read && !rerr_nxt ? rdata_nxt : '0;
      rsp_r.err   <= rerr_nxt;
    end
  end

  assign o_sreg_rsp = rsp_r;

`ifndef SYNTHESIS
  a_log_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_count_r <= LOG_CNT_W'(LOG_DEPTH));
  a_log_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    log_wr_ptr_r == log_rd_ptr_r + LOG_PTR_W'(log_count_r));
  a_log_append_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(log_count_r) + 32'(accepted) <= LOG_DEPTH);
  a_log_drop_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dropped != '0 |-> 32'(log_count_r) + 32'(accepted) == LOG_DEPTH);
  for (genvar s = 1; s < LOG_SOURCES; s++) begin : g_accept_order
    a_accept_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      log_accept[s] |-> (log_valid_r[s-1:0] & ~log_accept[s-1:0]) == '0);
  end
  a_peak_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    land_peak_r <= (LND_LINE_W + 1)'(LND_LINES_MAX));
  a_peak_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !peak_write && land_lines_r > land_peak_r |=> land_peak_r == $past(
      land_lines_r
  ));
  a_irq_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_irq);
  // after a one-cycle reset, $past still sees the state from before it
  a_irq_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_irq == $past(
      |(irq_status_r & irq_enable_r)
  ));
`endif

endmodule
