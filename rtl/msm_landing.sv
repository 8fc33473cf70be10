module msm_landing
  import msm_pkg::*;
#(
    parameter int LANDING_BYTES = 65536
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the merge window is used here
    input  cfg_t                    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_iss_valid,
    output logic                    o_iss_ready,
    input  iss_t                    i_iss,
    output logic                    o_rd_valid,
    input  logic                    i_rd_ready,
    output rd_req_t                 o_rd,
    input  logic    [TBL_PORTS-1:0] i_beat_valid,
    output logic    [TBL_PORTS-1:0] o_beat_ready,
    input  lbeat_t                  i_beat      [TBL_PORTS],
    output logic                    o_rb_valid,
    input  logic                    i_rb_ready,
    output rbeat_t                  o_rb,
    output cred_t                   o_cred,
    output logic                    o_wait,
    output logic                    o_merge,
    output logic    [ LND_LINE_W:0] o_lines_used,
    output logic                    o_idle
);

  localparam int LINES = LANDING_BYTES / LINE_BYTES;
  localparam int SLOTS = LINES / 4;
  localparam int BANKS = 8;
  localparam int RING_W = $clog2(LINES);
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int BANK_SEL_W = $clog2(BANKS);
  localparam int WORD_W = RING_W - BANK_SEL_W;
  localparam int WORDS = LINES / BANKS;
  localparam int WAITER_W = $clog2(MAX_WAITERS + 1);
  localparam int CRED_LINES_W = $bits(o_cred.lines);
  localparam int CRED_SLOTS_W = $bits(o_cred.slots);
  localparam int CRED_READERS_W = $bits(o_cred.readers);

  // issue to slot state
  logic      [            1:0]               candidate_valid;
  logic      [            1:0][  SLOT_W-1:0] candidate_slot;
  logic      [            1:0]               candidate_live;
  logic      [            1:0][WAITER_W-1:0] candidate_waiters;
  logic                                      alloc_valid;
  logic      [     SLOT_W-1:0]               alloc_slot;
  logic      [     RING_W-1:0]               alloc_base;
  logic      [ROW_LINES_W-1:0]               alloc_lines;
  logic                                      merge_valid;
  logic      [     SLOT_W-1:0]               merge_slot;
  logic      [ROW_LINES_W-1:0]               merge_lines;
  logic                                      merge_port;
  logic                                      free_valid;
  logic      [ROW_LINES_W-1:0]               free_lines;
  logic                                      slots_empty;
  logic      [       RING_W:0]               lines_used;
  logic                                      issue_idle;

  // reader queue
  logic                                      queue_valid;
  row_meta_t                                 queue_meta;
  logic      [     SLOT_W-1:0]               queue_slot;
  logic      [     RING_W-1:0]               queue_base;
  logic      [ROW_LINES_W-1:0]               queue_lines;
  logic                                      done_valid;
  logic      [     SLOT_W-1:0]               done_slot;
  logic                                      reader_credit;
  logic                                      read_idle;
  logic                                      head_wait;

  // landing check
  logic                                      check_valid;
  logic      [      BANKS-1:0][  WORD_W-1:0] check_word0;
  logic      [      BANKS-1:0][  WORD_W-1:0] check_word1;
  logic      [      BANKS-1:0]               check_use0;
  logic      [      BANKS-1:0]               check_use1;
  logic      [     SLOT_W-1:0]               check_slot;
  logic                                      check_landed;
  logic                                      check_poison;
  logic                                      write_idle;

  // banks
  logic      [      BANKS-1:0]               wr_valid;
  logic      [      BANKS-1:0][  WORD_W-1:0] wr_word;
  logic      [      BANKS-1:0][  LINE_W-1:0] wr_data;
  logic      [      BANKS-1:0]               rd_en;
  logic      [      BANKS-1:0][  WORD_W-1:0] rd_word;
  logic      [      BANKS-1:0][  LINE_W-1:0] rd_data;

  cred_t                                     cred_nxt;
  cred_t                                     cred_r;
  logic                                      merge_r;
  logic                                      wait_r;
  logic                                      idle_r;

  msm_landing_issue #(
      .LINES(LINES),
      .SLOTS(SLOTS)
  ) u_issue (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_merge_window     (i_cfg.merge_window),
      .i_iss_valid        (i_iss_valid),
      .o_iss_ready        (o_iss_ready),
      .i_iss              (i_iss),
      .o_rd_valid         (o_rd_valid),
      .i_rd_ready         (i_rd_ready),
      .o_rd               (o_rd),
      .o_candidate_valid  (candidate_valid),
      .o_candidate_slot   (candidate_slot),
      .i_candidate_live   (candidate_live),
      .i_candidate_waiters(candidate_waiters),
      .o_alloc_valid      (alloc_valid),
      .o_alloc_slot       (alloc_slot),
      .o_alloc_base       (alloc_base),
      .o_alloc_lines      (alloc_lines),
      .o_merge_valid      (merge_valid),
      .o_merge_slot       (merge_slot),
      .o_merge_lines      (merge_lines),
      .o_merge_port       (merge_port),
      .o_queue_valid      (queue_valid),
      .o_queue_meta       (queue_meta),
      .o_queue_slot       (queue_slot),
      .o_queue_base       (queue_base),
      .o_queue_lines      (queue_lines),
      .o_idle             (issue_idle)
  );

  msm_landing_slots #(
      .LINES(LINES),
      .SLOTS(SLOTS)
  ) u_slots (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_alloc_valid      (alloc_valid),
      .i_alloc_slot       (alloc_slot),
      .i_alloc_lines      (alloc_lines),
      .i_merge_valid      (merge_valid),
      .i_merge_slot       (merge_slot),
      .i_done_valid       (done_valid),
      .i_done_slot        (done_slot),
      .i_candidate_valid  (candidate_valid),
      .i_candidate_slot   (candidate_slot),
      .o_candidate_live   (candidate_live),
      .o_candidate_waiters(candidate_waiters),
      .o_free_valid       (free_valid),
      .o_free_lines       (free_lines),
      .o_lines_used       (lines_used),
      .o_empty            (slots_empty)
  );

  msm_landing_write #(
      .LINES(LINES),
      .SLOTS(SLOTS),
      .BANKS(BANKS)
  ) u_write (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_beat_valid  (i_beat_valid),
      .o_beat_ready  (o_beat_ready),
      .i_beat        (i_beat),
      .i_alloc_valid (alloc_valid),
      .i_alloc_slot  (alloc_slot),
      .i_alloc_base  (alloc_base),
      .i_alloc_lines (alloc_lines),
      .o_wr_valid    (wr_valid),
      .o_wr_word     (wr_word),
      .o_wr_data     (wr_data),
      .i_check_word0 (check_word0),
      .i_check_word1 (check_word1),
      .i_check_use0  (check_use0),
      .i_check_use1  (check_use1),
      .i_check_valid (check_valid),
      .i_check_slot  (check_slot),
      .o_check_landed(check_landed),
      .o_check_poison(check_poison),
      .i_rd_en       (rd_en),
      .i_rd_word     (rd_word),
      .o_idle        (write_idle)
  );

  msm_landing_read #(
      .LINES(LINES),
      .SLOTS(SLOTS),
      .BANKS(BANKS)
  ) u_read (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_queue_valid  (queue_valid),
      .i_queue_meta   (queue_meta),
      .i_queue_slot   (queue_slot),
      .i_queue_base   (queue_base),
      .i_queue_lines  (queue_lines),
      .o_check_valid  (check_valid),
      .o_check_word0  (check_word0),
      .o_check_word1  (check_word1),
      .o_check_use0   (check_use0),
      .o_check_use1   (check_use1),
      .o_check_slot   (check_slot),
      .i_check_landed (check_landed),
      .i_check_poison (check_poison),
      .o_rd_en        (rd_en),
      .o_rd_word      (rd_word),
      .i_rd_data      (rd_data),
      .o_done_valid   (done_valid),
      .o_done_slot    (done_slot),
      .o_rb_valid     (o_rb_valid),
      .i_rb_ready     (i_rb_ready),
      .o_rb           (o_rb),
      .o_reader_credit(reader_credit),
      .o_wait         (head_wait),
      .o_idle         (read_idle)
  );

  // banks, reads ahead of queued writes
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    msm_ram_sp #(
        .DEPTH(WORDS),
        .WIDTH(LINE_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_ce   (rd_en[bank] || wr_valid[bank]),
        .i_we   (!rd_en[bank]),
        .i_addr (rd_en[bank] ? rd_word[bank] : wr_word[bank]),
        .i_wdata(wr_data[bank]),
        .o_rdata(rd_data[bank])
    );
  end

  // credits back to the scheduler
  always_comb begin
    cred_nxt = '0;
    cred_nxt.lines = CRED_LINES_W'(merge_valid ? merge_lines : '0)
                   + CRED_LINES_W'(free_valid ? free_lines : '0);
    cred_nxt.slots = CRED_SLOTS_W'(merge_valid) + CRED_SLOTS_W'(free_valid);
    cred_nxt.readers = CRED_READERS_W'(reader_credit);
    for (int port = 0; port < TBL_PORTS; port++) begin
      cred_nxt.ids[port] = merge_valid && merge_port == 1'(port);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cred_r  <= '0;
      merge_r <= 1'b0;
      wait_r  <= 1'b0;
      idle_r  <= 1'b1;
    end else begin
      cred_r <= cred_nxt;
      merge_r <= merge_valid;
      wait_r <= head_wait;
      idle_r  <= issue_idle && slots_empty && write_idle && read_idle && !(i_iss_valid && o_iss_ready);
    end
  end

  assign o_cred = cred_r;
  assign o_merge = merge_r;
  assign o_wait = wait_r;
  assign o_idle = idle_r;

  assign o_lines_used = (LND_LINE_W + 1)'(lines_used);

`ifndef SYNTHESIS
  a_alloc_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_valid |-> alloc_lines != '0);
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd
  ));
`endif

endmodule
