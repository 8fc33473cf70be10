module msm_onchip_maint
  import msm_pkg::*;
#(
    parameter int NUM_BANKS = 16,
    parameter int READ_STAGES = 5,
    localparam int CODE_LINE_W = LINE_W / 64 * 72,
    localparam int BANK_W = $clog2(NUM_BANKS),
    localparam int TIER_LINE_W = BANK_W + $clog2(BANK_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // load port writes and reads
    input  logic                   i_wop_valid,
    input  logic                   i_wop_rmw,
    input  logic [TIER_LINE_W-1:0] i_wop_line,
    input  logic [CODE_LINE_W-1:0] i_wop_code,
    output logic                   o_wop_grant,
    input  logic                   i_rop_valid,
    input  logic                   i_rop_err,
    input  logic [TIER_LINE_W-1:0] i_rop_line,
    input  logic [  LOAD_ID_W-1:0] i_rop_id,
    input  logic                   i_rop_last,
    input  logic [            1:0] i_rop_resp,
    output logic                   o_rop_grant,

    // scrubs
    input  logic                   i_scrub_valid,
    input  logic [TIER_LINE_W-1:0] i_scrub_line,
    input  logic [CODE_LINE_W-1:0] i_scrub_code,
    output logic                   o_scrub_grant,

    // optimizer writes
    input  logic                   i_upd_valid,
    input  logic                   i_upd_rmw,
    input  logic [TIER_LINE_W-1:0] i_upd_line,
    input  logic [CODE_LINE_W-1:0] i_upd_code,
    output logic                   o_upd_grant,

    // merged lines of read-modify-writes, taken in the cycle they are offered
    input logic                   i_rmw_valid,
    input logic [TIER_LINE_W-1:0] i_rmw_line,
    input logic [CODE_LINE_W-1:0] i_rmw_code,
    input logic                   i_upd_rmw_valid,
    input logic [TIER_LINE_W-1:0] i_upd_rmw_line,
    input logic [CODE_LINE_W-1:0] i_upd_rmw_code,

    // decoded read of the maintenance slot
    input logic                   i_res_valid,
    input mop_e                   i_res_kind,
    input logic [TIER_LINE_W-1:0] i_res_line,

    // bank held by next cycle's access, for the row arbiter
    output logic              o_block_valid,
    output logic [BANK_W-1:0] o_block_bank,

    // maintenance access
    output logic                   o_access_valid,
    output mop_e                   o_access_kind,
    output logic [TIER_LINE_W-1:0] o_access_line,
    output logic [CODE_LINE_W-1:0] o_access_code,
    output logic                   o_access_write,
    output logic                   o_access_read,
    output logic                   o_access_bank_use,
    output logic [  LOAD_ID_W-1:0] o_access_id,
    output logic                   o_access_last,
    output logic [            1:0] o_access_resp,

    // scrub cancel of a line write
    output logic                   o_cancel_valid,
    output logic [TIER_LINE_W-1:0] o_cancel_line,

    output logic o_tw_done,
    output logic o_idle
);

  // maintenance requesters in round-robin order; the merged line of a
  // read-modify-write bypasses the rotation
  localparam int REQS = 4;
  localparam int REQ_WOP = 0;
  localparam int REQ_ROP = 1;
  localparam int REQ_SCRUB = 2;
  localparam int REQ_UPD = 3;

  // turns
  logic [       REQS-1:0] turn_valid;
  logic [       REQS-1:0] turn_write;
  logic [       REQS-1:0] turn_rmw;
  logic [TIER_LINE_W-1:0] turn_line     [REQS];
  logic [       REQS-1:0] turn_pick;
  logic                   rmw_next;
  logic                   pick_grant;
  mop_e                   pick_kind;
  logic [TIER_LINE_W-1:0] pick_line;
  logic [CODE_LINE_W-1:0] pick_code;
  logic                   next_write;
  logic                   next_bank_use;
  logic [TIER_LINE_W-1:0] next_line;

  // granted access
  logic                   m_valid_r;
  mop_e                   m_kind_r;
  logic [TIER_LINE_W-1:0] m_line_r;
  logic [CODE_LINE_W-1:0] m_code_r;
  logic [  LOAD_ID_W-1:0] m_id_r;
  logic                   m_last_r;
  logic [            1:0] m_resp_r;
  logic                   block_valid_r;
  logic [     BANK_W-1:0] block_bank_r;
  logic                   m_grant;
  mop_e                   m_kind;
  logic [TIER_LINE_W-1:0] m_line;
  logic [CODE_LINE_W-1:0] m_code;
  logic                   cancel_r;
  logic [TIER_LINE_W-1:0] cancel_line_r;
  logic                   tw_done_r;

  // maintenance turns; the merged line of a read-modify-write takes the next cycle's slot
  assign rmw_next = i_res_valid && (i_res_kind == MOP_RMW_READ || i_res_kind == MOP_UPD_RMW_READ);

  always_comb begin
    turn_valid[REQ_WOP]   = i_wop_valid;
    turn_write[REQ_WOP]   = 1'b1;
    turn_rmw[REQ_WOP]     = i_wop_rmw;
    turn_line[REQ_WOP]    = i_wop_line;
    turn_valid[REQ_ROP]   = i_rop_valid;
    turn_write[REQ_ROP]   = 1'b0;
    turn_rmw[REQ_ROP]     = 1'b0;
    turn_line[REQ_ROP]    = i_rop_line;
    turn_valid[REQ_SCRUB] = i_scrub_valid;
    turn_write[REQ_SCRUB] = 1'b0;
    turn_rmw[REQ_SCRUB]   = 1'b0;
    turn_line[REQ_SCRUB]  = i_scrub_line;
    turn_valid[REQ_UPD]   = i_upd_valid;
    turn_write[REQ_UPD]   = 1'b1;
    turn_rmw[REQ_UPD]     = i_upd_rmw;
    turn_line[REQ_UPD]    = i_upd_line;
  end

  msm_onchip_turns #(
      .NUM_BANKS  (NUM_BANKS),
      .REQS       (REQS),
      .OPEN_STAGES(READ_STAGES)
  ) u_turns (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(turn_valid),
      .i_write(turn_write),
      .i_rmw  (turn_rmw),
      .i_line (turn_line),
      .i_block(rmw_next),
      .o_pick (turn_pick),
      .o_grant(pick_grant)
  );

  assign o_wop_grant   = turn_pick[REQ_WOP];
  assign o_rop_grant   = turn_pick[REQ_ROP];
  assign o_scrub_grant = turn_pick[REQ_SCRUB];
  assign o_upd_grant   = turn_pick[REQ_UPD];

  always_comb begin
    pick_kind = MOP_SCRUB;
    pick_line = i_scrub_line;
    pick_code = i_scrub_code;
    if (turn_pick[REQ_WOP]) begin
      pick_kind = i_wop_rmw ? MOP_RMW_READ : MOP_WRITE;
      pick_line = i_wop_line;
      pick_code = i_wop_code;
    end else if (turn_pick[REQ_ROP]) begin
      pick_kind = i_rop_err ? MOP_READ_ERR : MOP_LOAD_READ;
      pick_line = i_rop_line;
    end else if (turn_pick[REQ_UPD]) begin
      pick_kind = i_upd_rmw ? MOP_UPD_RMW_READ : MOP_UPD_WRITE;
      pick_line = i_upd_line;
      pick_code = i_upd_code;
    end
  end

  // maintenance grant register; the row arbiter sees its bank from a flop
  // instead of waiting on the scrub queue and the rotation in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_valid_r <= 1'b0;
    end else begin
      m_valid_r <= pick_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_grant) begin
      m_kind_r <= pick_kind;
      m_line_r <= pick_line;
      m_code_r <= pick_code;
      m_id_r   <= i_rop_id;
      m_last_r <= i_rop_last;
      m_resp_r <= i_rop_resp;
    end
  end

  // next cycle's maintenance access
  assign next_line = rmw_next ? i_res_line : pick_line;
  assign next_write = rmw_next || (o_wop_grant && !i_wop_rmw) || (o_upd_grant && !i_upd_rmw);
  assign next_bank_use = rmw_next || (pick_grant && !(o_rop_grant && i_rop_err));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_valid_r <= 1'b0;
    end else begin
      block_valid_r <= next_bank_use;
    end
  end

  always_ff @(posedge i_clk) begin
    block_bank_r <= next_line[BANK_W-1:0];
  end

  assign o_block_valid = block_valid_r;
  assign o_block_bank = block_bank_r;

  // maintenance access
  assign m_grant = i_rmw_valid || i_upd_rmw_valid || m_valid_r;

  always_comb begin
    m_kind = m_kind_r;
    m_line = m_line_r;
    m_code = m_code_r;
    if (i_rmw_valid) begin
      m_kind = MOP_RMW_WRITE;
      m_line = i_rmw_line;
      m_code = i_rmw_code;
    end else if (i_upd_rmw_valid) begin
      m_kind = MOP_RMW_WRITE;
      m_line = i_upd_rmw_line;
      m_code = i_upd_rmw_code;
    end
  end

  assign o_access_valid = m_grant;
  assign o_access_kind = m_kind;
  assign o_access_line = m_line;
  assign o_access_code = m_code;
  assign o_access_write = m_kind == MOP_WRITE || m_kind == MOP_RMW_WRITE || m_kind == MOP_SCRUB
      || m_kind == MOP_UPD_WRITE;
  assign o_access_read = m_kind == MOP_LOAD_READ || m_kind == MOP_READ_ERR
      || m_kind == MOP_RMW_READ || m_kind == MOP_UPD_RMW_READ;
  assign o_access_bank_use = m_kind != MOP_READ_ERR;
  assign o_access_id = m_id_r;
  assign o_access_last = m_last_r;
  assign o_access_resp = m_resp_r;

  // an optimizer line is done in the cycle its bank write is issued
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tw_done_r <= 1'b0;
    end else begin
      tw_done_r <= i_upd_rmw_valid || (m_valid_r && m_kind_r == MOP_UPD_WRITE);
    end
  end

  // gated so that no pulse is seen in the first cycle of reset
  assign o_tw_done = tw_done_r && i_rst_n;

  // A line write cancels every scrub of its line read before it. The cancel is
  // registered from the grant, so it is up in the write's own access cycle,
  // where a scrub of the line granted behind the write must already be dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancel_r <= 1'b0;
    end else begin
      cancel_r <= next_write;
    end
  end

  always_ff @(posedge i_clk) begin
    cancel_line_r <= next_line;
  end

  assign o_cancel_valid = cancel_r;
  assign o_cancel_line = cancel_line_r;

  assign o_idle = !m_valid_r && !tw_done_r;

`ifndef SYNTHESIS
  logic line_write;
  logic rmw_read;
  logic rmw_write;
  logic rmw_open_r [2**TIER_LINE_W];

  assign line_write = m_grant
      && (m_kind == MOP_WRITE || m_kind == MOP_RMW_WRITE || m_kind == MOP_UPD_WRITE);

  // no other write or read-modify-write of a line between the read and the
  // merged write of a read-modify-write
  assign rmw_read = m_grant && (m_kind == MOP_RMW_READ || m_kind == MOP_UPD_RMW_READ);
  assign rmw_write = m_grant && m_kind == MOP_RMW_WRITE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < 2 ** TIER_LINE_W; l++) begin
        rmw_open_r[l] <= 1'b0;
      end
    end else begin
      if (rmw_write) begin
        rmw_open_r[m_line] <= 1'b0;
      end
      if (rmw_read) begin
        rmw_open_r[m_line] <= 1'b1;
      end
    end
  end

  a_rmw_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_grant && (rmw_read || m_kind == MOP_WRITE || m_kind == MOP_UPD_WRITE) |-> !rmw_open_r[m_line]);
  a_rmw_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rmw_write |-> rmw_open_r[m_line]);
  a_rmw_slot_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rmw_next |=> i_rmw_valid != i_upd_rmw_valid);
  a_rmw_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rmw_valid || i_upd_rmw_valid |-> !m_valid_r && !(i_rmw_valid && i_upd_rmw_valid));
  a_block_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    block_valid_r == (m_grant && o_access_bank_use)
    && (!block_valid_r || block_bank_r == m_line[BANK_W-1:0]));
  a_cancel_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cancel_r == line_write
    && (!cancel_r || cancel_line_r == m_line));
`endif

endmodule
