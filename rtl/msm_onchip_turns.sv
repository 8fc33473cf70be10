module msm_onchip_turns
  import msm_pkg::*;
#(
    parameter int NUM_BANKS = 16,
    parameter int REQS = 4,
    parameter int OPEN_STAGES = 5,
    parameter int WAIT_MAX = 12,
    parameter int HELD_WAIT_MAX = 24,
    localparam int BANK_W = $clog2(NUM_BANKS),
    localparam int TIER_LINE_W = BANK_W + $clog2(BANK_WORDS),
    localparam int REQ_W = $clog2(REQS)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [       REQS-1:0] i_valid,
    input  logic [       REQS-1:0] i_write,
    input  logic [       REQS-1:0] i_rmw,
    input  logic [TIER_LINE_W-1:0] i_line [REQS],
    input  logic                   i_block,
    output logic [       REQS-1:0] o_pick,
    output logic                   o_grant
);

  // the rotation wraps at the pointer width
  if (REQS != 2 ** REQ_W) begin : g_reqs_pow2
    $error("REQS must be a power of two");
  end

  // read-modify-writes between their read and their merged write
  logic [OPEN_STAGES-1:0] open_valid_r;
  logic [TIER_LINE_W-1:0] open_line_r    [OPEN_STAGES];
  logic                   open_push;
  logic [TIER_LINE_W-1:0] open_push_line;

  // rotation
  logic [       REQS-1:0] held;
  logic [       REQS-1:0] elig;
  logic [       REQS-1:0] pick;
  logic [      REQ_W-1:0] pick_idx;
  logic                   held_first;
  logic [      REQ_W-1:0] held_idx;
  logic [      REQ_W-1:0] rr_r;
  logic [      REQ_W-1:0] req;

  // A write of a line, or the read of another read-modify-write of it, waits
  // while a read-modify-write of the line is open. Its merged write would
  // otherwise land after the other write and undo it.
  always_comb begin
    for (int r = 0; r < REQS; r++) begin
      held[r] = 1'b0;
      for (int s = 0; s < OPEN_STAGES; s++) begin
        if (open_valid_r[s] && open_line_r[s] == i_line[r]) begin
          held[r] = i_write[r];
        end
      end
    end
  end

  assign elig = i_valid & ~held;

  // round robin from the pointer; a held requester keeps the pointer, so it
  // goes first once its line is closed
  always_comb begin
    pick       = '0;
    pick_idx   = '0;
    held_first = 1'b0;
    held_idx   = '0;
    for (int k = REQS - 1; k >= 0; k--) begin
      req = rr_r + REQ_W'(k);
      if (elig[req]) begin
        pick       = '0;
        pick[req]  = 1'b1;
        pick_idx   = req;
        held_first = 1'b0;
      end else if (i_valid[req] && held[req]) begin
        held_first = 1'b1;
        held_idx   = req;
      end
    end
  end

  assign o_pick  = i_block ? '0 : pick;
  assign o_grant = !i_block && |pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r <= '0;
    end else if (held_first && !i_block) begin
      rr_r <= held_idx;
    end else if (o_grant) begin
      rr_r <= pick_idx + 1'b1;
    end
  end

  // open read-modify-writes, one stage a cycle from the grant
  always_comb begin
    open_push      = 1'b0;
    open_push_line = '0;
    for (int r = 0; r < REQS; r++) begin
      if (o_pick[r] && i_rmw[r]) begin
        open_push      = 1'b1;
        open_push_line = i_line[r];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_valid_r <= '0;
    end else begin
      open_valid_r <= {open_valid_r[OPEN_STAGES-2:0], open_push};
    end
  end

  always_ff @(posedge i_clk) begin
    open_line_r[0] <= open_push_line;
    for (int s = 1; s < OPEN_STAGES; s++) begin
      open_line_r[s] <= open_line_r[s-1];
    end
  end

`ifndef SYNTHESIS
  logic [$clog2(HELD_WAIT_MAX+1)-1:0] wait_r     [REQS];
  logic [                   REQS-1:0] was_held_r;

  // Waits are bounded by the rotation and the merged writes that take the
  // slot. A hold adds at most the open window and the merged writes of the
  // reads granted meanwhile; it only happens when both requesters write one line.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      was_held_r <= '0;
      for (int r = 0; r < REQS; r++) begin
        wait_r[r] <= '0;
      end
    end else begin
      for (int r = 0; r < REQS; r++) begin
        if (i_valid[r] && !o_pick[r]) begin
          wait_r[r]     <= wait_r[r] + 1'b1;
          was_held_r[r] <= was_held_r[r] || held[r];
        end else begin
          wait_r[r]     <= '0;
          was_held_r[r] <= 1'b0;
        end
      end
    end
  end

  for (genvar r = 0; r < REQS; r++) begin : g_wait
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(wait_r[r]) < (was_held_r[r] ? HELD_WAIT_MAX : WAIT_MAX));
  end

  a_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_pick
  ) && (o_pick & ~elig) == '0 && (i_block || elig == '0 || o_pick != '0));
  a_held_not_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_pick & held) == '0);
  // the merged write takes the slot right after the open window
  a_open_until_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_valid_r[OPEN_STAGES-1] |=> i_block);

  c_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid & held) != '0);
`endif

endmodule
