module msm_onchip_scrub
  import msm_pkg::*;
#(
    parameter int NUM_BANKS = 16,
    parameter int SOURCES = 3,
    parameter int DEPTH = 4,
    localparam int CODE_LINE_W = LINE_W / 64 * 72,
    localparam int BANK_W = $clog2(NUM_BANKS),
    localparam int TIER_LINE_W = BANK_W + $clog2(BANK_WORDS)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [    SOURCES-1:0] i_cand_valid,
    input  logic [TIER_LINE_W-1:0] i_cand_line   [SOURCES],
    input  logic [CODE_LINE_W-1:0] i_cand_code   [SOURCES],
    input  logic                   i_cancel_valid,
    input  logic [TIER_LINE_W-1:0] i_cancel_line,
    output logic                   o_scrub_valid,
    output logic [TIER_LINE_W-1:0] o_scrub_line,
    output logic [CODE_LINE_W-1:0] o_scrub_code,
    input  logic                   i_scrub_grant,
    output logic                   o_idle
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int SRC_W = SOURCES > 1 ? $clog2(SOURCES) : 1;

  // candidates, one register per source
  logic [    SOURCES-1:0] cand_valid_r;
  logic [TIER_LINE_W-1:0] cand_line_r  [SOURCES];
  logic [CODE_LINE_W-1:0] cand_code_r  [SOURCES];
  logic [    SOURCES-1:0] cand_live;
  logic [    SOURCES-1:0] cand_load;
  logic [    SOURCES-1:0] cand_pick;
  logic [      SRC_W-1:0] pick_idx;
  logic [      SRC_W-1:0] rr_r;
  logic                   push;
  int                     src;

  // queue
  logic [      DEPTH-1:0] q_dead_r;
  logic [TIER_LINE_W-1:0] q_line_r     [  DEPTH];
  logic [CODE_LINE_W-1:0] q_code_r     [  DEPTH];
  logic [      PTR_W-1:0] wr_ptr_r;
  logic [      PTR_W-1:0] rd_ptr_r;
  logic [      CNT_W-1:0] count_r;
  logic                   head_dead;
  logic                   pop;

  // candidate capture; a source whose register is still full drops its new line
  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      cand_live[s] = cand_valid_r[s] && !(i_cancel_valid && cand_line_r[s] == i_cancel_line);
      cand_load[s] = i_cand_valid[s] && !(i_cancel_valid && i_cand_line[s] == i_cancel_line)
          && (!cand_valid_r[s] || cand_pick[s] || !cand_live[s]);
    end
  end

  // round-robin push
  always_comb begin
    cand_pick = '0;
    pick_idx  = '0;
    for (int k = SOURCES - 1; k >= 0; k--) begin
      src = int'(rr_r) + k;
      if (src >= SOURCES) begin
        src = src - SOURCES;
      end
      if (cand_live[src]) begin
        cand_pick      = '0;
        cand_pick[src] = count_r != CNT_W'(DEPTH);
        pick_idx       = SRC_W'(src);
      end
    end
  end

  assign push = |cand_pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= '0;
      rr_r         <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        if (cand_load[s]) begin
          cand_valid_r[s] <= 1'b1;
        end else if (cand_pick[s] || !cand_live[s]) begin
          cand_valid_r[s] <= 1'b0;
        end
      end
      if (push) begin
        rr_r <= pick_idx == SRC_W'(SOURCES - 1) ? '0 : pick_idx + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (cand_load[s]) begin
        cand_line_r[s] <= i_cand_line[s];
        cand_code_r[s] <= i_cand_code[s];
      end
    end
  end

  // queue; a cancelled entry stays until it reaches the head and is dropped there
  assign head_dead = q_dead_r[rd_ptr_r] || (i_cancel_valid && q_line_r[rd_ptr_r] == i_cancel_line);
  assign o_scrub_valid = count_r != '0 && !head_dead;
  assign o_scrub_line = q_line_r[rd_ptr_r];
  assign o_scrub_code = q_code_r[rd_ptr_r];
  assign pop = count_r != '0 && (head_dead || i_scrub_grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_dead_r <= '0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (i_cancel_valid && q_line_r[e] == i_cancel_line) begin
          q_dead_r[e] <= 1'b1;
        end
      end
      if (push) begin
        q_dead_r[wr_ptr_r] <= 1'b0;
        wr_ptr_r           <= wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      count_r <= count_r + CNT_W'(push) - CNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      q_line_r[wr_ptr_r] <= cand_line_r[pick_idx];
      q_code_r[wr_ptr_r] <= cand_code_r[pick_idx];
    end
  end

  assign o_idle = cand_valid_r == '0 && count_r == '0;

`ifndef SYNTHESIS
  a_depth_pow2 :
  assert property (@(posedge i_clk) (DEPTH & (DEPTH - 1)) == 0);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r != CNT_W'(DEPTH));
  a_grant_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scrub_grant |-> o_scrub_valid);
  a_scrub_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_scrub_valid && !i_scrub_grant |=> $stable(
      o_scrub_line
  ) || !o_scrub_valid);

  c_cancel_queued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pop && head_dead);
  c_cancel_candidate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(cand_valid_r & ~cand_live));
`endif

endmodule
