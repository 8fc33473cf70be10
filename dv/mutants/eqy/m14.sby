# the planted compare lets the bypass candidate take a row at MAX_WAITERS waiters instead of
# stopping one short. The bypass candidate is the slot allocated on the cycle before, and an
# allocation clears the slot's waiter count, so whenever the candidate counts (insert_valid_r) its
# count is zero, the planted bypass decision equals the design's in every reachable state, and the
# landing buffer cannot tell the two apart.
# The proof reads the planted copy's issue stage and slot table, connected as msm_landing connects
# them, with every other input free (the table ports, the merge window and the readers' done
# slots), which only widens what is proved. read_slang defines SYNTHESIS, so the units' own
# assertions, which rest on the rest of the landing buffer, are not read. The proof shows the
# agreement by induction, at the full size (1,024 lines, 256 slots) and the reduced size
# (256 lines, 64 slots) side by side.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang msm_pkg.sv msm_fifo.sv msm_ram_sp.sv msm_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv msm_landing_issue.sv msm_landing_slots.sv msm_landing_m14.sv --top msm_landing_m14
prep -top msm_landing_m14

[files]
gate/rtl/msm_pkg.sv
gate/rtl/common/msm_fifo.sv
gate/rtl/common/msm_ram_sp.sv
gate/rtl/common/msm_ram_1r1w.sv
gate/rtl/macros/fakeregfile_32x46.sv
gate/rtl/macros/fakeregfile_64x64.sv
gate/rtl/macros/fakeregfile_128x64.sv
gate/rtl/msm_landing_issue.sv
gate/rtl/msm_landing_slots.sv

[file msm_landing_m14.sv]
module msm_landing_m14
  import msm_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [1:0][LND_LINE_W:0] i_merge_window,
    input logic [1:0]          i_iss_valid,
    input iss_t [1:0]          i_iss,
    input logic [1:0]          i_rd_ready,
    input logic [1:0]          i_done_valid,
    input logic [1:0][7:0]     i_done_slot
);

  // reset in the first cycle; later resets are left free
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  e_reset :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);

  // the full size (64 KiB) and the reduced size (16 KiB), each with its own free inputs
  msm_landing_m14_size #(
      .LINES(1024)
  ) u_full (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_merge_window(i_merge_window[0]),
      .i_iss_valid   (i_iss_valid[0]),
      .i_iss         (i_iss[0]),
      .i_rd_ready    (i_rd_ready[0]),
      .i_done_valid  (i_done_valid[0]),
      .i_done_slot   (i_done_slot[0])
  );

  msm_landing_m14_size #(
      .LINES(256)
  ) u_reduced (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_merge_window(i_merge_window[1]),
      .i_iss_valid   (i_iss_valid[1]),
      .i_iss         (i_iss[1]),
      .i_rd_ready    (i_rd_ready[1]),
      .i_done_valid  (i_done_valid[1]),
      .i_done_slot   (i_done_slot[1][5:0])
  );

endmodule

module msm_landing_m14_size
  import msm_pkg::*;
#(
    parameter int LINES = 1024
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic     [LND_LINE_W:0]  i_merge_window,
    input logic                     i_iss_valid,
    input iss_t                     i_iss,
    input logic                     i_rd_ready,
    input logic                     i_done_valid,
    input logic     [$clog2(LINES/4)-1:0] i_done_slot
);

  localparam int SLOTS = LINES / 4;
  localparam int RING_W = $clog2(LINES);
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int WAITER_W = $clog2(MAX_WAITERS + 1);

  logic                                 iss_ready;
  logic                                 rd_valid;
  rd_req_t                              rd;
  logic [            1:0]               candidate_valid;
  logic [            1:0][  SLOT_W-1:0] candidate_slot;
  logic [            1:0]               candidate_live;
  logic [            1:0][WAITER_W-1:0] candidate_waiters;
  logic                                 alloc_valid;
  logic [     SLOT_W-1:0]               alloc_slot;
  logic [     RING_W-1:0]               alloc_base;
  logic [ROW_LINES_W-1:0]               alloc_lines;
  logic                                 merge_valid;
  logic [     SLOT_W-1:0]               merge_slot;
  logic [ROW_LINES_W-1:0]               merge_lines;
  logic                                 merge_port;
  logic                                 queue_valid;
  row_meta_t                            queue_meta;
  logic [     SLOT_W-1:0]               queue_slot;
  logic [     RING_W-1:0]               queue_base;
  logic [ROW_LINES_W-1:0]               queue_lines;
  logic                                 issue_idle;
  logic                                 free_valid;
  logic [ROW_LINES_W-1:0]               free_lines;
  logic [       RING_W:0]               lines_used;
  logic                                 slots_empty;

  msm_landing_issue #(
      .LINES(LINES),
      .SLOTS(SLOTS)
  ) u_issue (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_merge_window     (i_merge_window),
      .i_iss_valid        (i_iss_valid),
      .o_iss_ready        (iss_ready),
      .i_iss              (i_iss),
      .o_rd_valid         (rd_valid),
      .i_rd_ready         (i_rd_ready),
      .o_rd               (rd),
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
      .i_done_valid       (i_done_valid),
      .i_done_slot        (i_done_slot),
      .i_candidate_valid  (candidate_valid),
      .i_candidate_slot   (candidate_slot),
      .o_candidate_live   (candidate_live),
      .o_candidate_waiters(candidate_waiters),
      .o_free_valid       (free_valid),
      .o_free_lines       (free_lines),
      .o_lines_used       (lines_used),
      .o_empty            (slots_empty)
  );

  // the design's bypass decision, with its compare as the design has it
  logic bypass_design;

  assign bypass_design = u_issue.insert_valid_r
                      && u_issue.insert_entry_r.line == u_issue.s2_row_r.line
                      && candidate_live[0]
                      && candidate_waiters[0] < WAITER_W'(MAX_WAITERS)
                      && u_issue.insert_entry_r.lines == u_issue.s2_row_r.lines
                      && (LND_LINE_W + 1)'(u_issue.bypass_distance) <= i_merge_window;

  // the planted decision agrees with the design's
  f_bypass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_issue.bypass_ok == bypass_design);

  // the bypass candidate is the slot allocated on the cycle before, whose waiters were cleared
  f_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !u_issue.insert_valid_r || candidate_slot[0] == u_issue.insert_slot_r);
  f_waiters :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !u_issue.insert_valid_r || candidate_waiters[0] == '0);

endmodule
