module msm_landing_slots
  import msm_pkg::*;
#(
    parameter int LINES = 1024,
    parameter int SLOTS = LINES / 4,
    parameter int SLOT_W = $clog2(SLOTS),
    parameter int WAITER_W = $clog2(MAX_WAITERS + 1)
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_alloc_valid,
    input  logic [     SLOT_W-1:0]               i_alloc_slot,
    input  logic [ROW_LINES_W-1:0]               i_alloc_lines,
    input  logic                                 i_merge_valid,
    input  logic [     SLOT_W-1:0]               i_merge_slot,
    input  logic                                 i_done_valid,
    input  logic [     SLOT_W-1:0]               i_done_slot,
    input  logic [            1:0]               i_candidate_valid,
    input  logic [            1:0][  SLOT_W-1:0] i_candidate_slot,
    output logic [            1:0]               o_candidate_live,
    output logic [            1:0][WAITER_W-1:0] o_candidate_waiters,
    output logic                                 o_free_valid,
    output logic [ROW_LINES_W-1:0]               o_free_lines,
    output logic [$clog2(LINES):0]               o_lines_used,
    output logic                                 o_empty
);

  localparam int READER_W = $clog2(MAX_WAITERS + 2);
  localparam int USED_W = SLOT_W + 1;
  localparam int LINES_USED_W = $clog2(LINES) + 1;

  logic [       SLOTS-1:0]               live_r;
  logic [       SLOTS-1:0][READER_W-1:0] readers_r;
  logic [       SLOTS-1:0][WAITER_W-1:0] waiters_r;
  logic [      SLOT_W-1:0]               free_ptr_r;
  logic [      SLOT_W-1:0]               free_ptr_nxt;
  logic [      USED_W-1:0]               used_r;
  logic [ ROW_LINES_W-1:0]               free_lines;
  logic [LINES_USED_W-1:0]               lines_used_r;
  logic                                  free_blocked;
  logic                                  free;

  // candidate lookups for the merge decision
  for (genvar candidate = 0; candidate < 2; candidate++) begin : g_candidate
    assign o_candidate_live[candidate]    = live_r[i_candidate_slot[candidate]];
    assign o_candidate_waiters[candidate] = waiters_r[i_candidate_slot[candidate]];
  end

  // oldest slot, freed once its last reader is done
  assign free_blocked = (i_candidate_valid[0] && i_candidate_slot[0] == free_ptr_r)
                     || (i_candidate_valid[1] && i_candidate_slot[1] == free_ptr_r);
  assign free = live_r[free_ptr_r] && readers_r[free_ptr_r] == '0 && !free_blocked;
  assign free_ptr_nxt = free ? free_ptr_r + 1'b1 : free_ptr_r;
  assign o_free_valid = free;
  assign o_free_lines = free_lines;
  assign o_empty = used_r == '0;

  // the free pointer's line count is read a cycle ahead
  msm_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(ROW_LINES_W)
  ) u_lines (
      .i_clk  (i_clk),
      .i_re   (1'b1),
      .i_raddr(free_ptr_nxt),
      .o_rdata(free_lines),
      .i_we   (i_alloc_valid),
      .i_waddr(i_alloc_slot),
      .i_wdata(i_alloc_lines)
  );

  // per-slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r    <= '0;
      readers_r <= '0;
      waiters_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_alloc_valid && i_alloc_slot == SLOT_W'(slot)) begin
          live_r[slot]    <= 1'b1;
          readers_r[slot] <= READER_W'(1);
          waiters_r[slot] <= '0;
        end else begin
          if (free && free_ptr_r == SLOT_W'(slot)) begin
            live_r[slot] <= 1'b0;
          end
          readers_r[slot] <= readers_r[slot]
                           + READER_W'(i_merge_valid && i_merge_slot == SLOT_W'(slot))
                           - READER_W'(i_done_valid && i_done_slot == SLOT_W'(slot));
          if (i_merge_valid && i_merge_slot == SLOT_W'(slot)) begin
            waiters_r[slot] <= waiters_r[slot] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_ptr_r <= '0;
      used_r     <= '0;
    end else begin
      free_ptr_r <= free_ptr_nxt;
      used_r     <= used_r + USED_W'(i_alloc_valid) - USED_W'(free);
    end
  end

  // lines in use, for the occupancy counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lines_used_r <= '0;
    end else begin
      lines_used_r <= lines_used_r + LINES_USED_W'(i_alloc_valid ? i_alloc_lines : '0)
                    - LINES_USED_W'(free ? free_lines : '0);
    end
  end

  assign o_lines_used = lines_used_r;

`ifndef SYNTHESIS
  a_alloc_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !live_r[i_alloc_slot]);
  a_alloc_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> i_alloc_slot == free_ptr_r + SLOT_W'(used_r));
  a_merge_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_merge_valid |-> live_r[i_merge_slot]);
  a_done_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid |-> live_r[i_done_slot] && readers_r[i_done_slot] != '0);
  a_waiters_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_merge_valid |-> waiters_r[i_merge_slot] < WAITER_W'(MAX_WAITERS));
  a_free_no_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free |-> !(i_merge_valid && i_merge_slot == free_ptr_r)
          && !(i_done_valid && i_done_slot == free_ptr_r));
  a_free_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free |-> used_r != '0);
  a_lines_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lines_used_r <= LINES_USED_W'(LINES));
  a_slots_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= USED_W'(SLOTS));
`endif

endmodule
