module msm_onchip
  import msm_pkg::*;
#(
    parameter int NUM_BANKS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // rows from the front end
    input  logic i_row_valid,
    output logic o_row_ready,
    input  row_t i_row,

    // row beats to the on-chip reducer
    output logic   o_rb_valid,
    input  logic   i_rb_ready,
    output rbeat_t o_rb,

    // load port
    input  logic [  LOAD_ID_W-1:0] s_axi_awid,
    input  logic [LOAD_ADDR_W-1:0] s_axi_awaddr,
    input  logic [            7:0] s_axi_awlen,
    input  logic [            2:0] s_axi_awsize,
    input  logic [            1:0] s_axi_awburst,
    input  logic                   s_axi_awvalid,
    output logic                   s_axi_awready,
    input  logic [ AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [ AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                   s_axi_wlast,
    input  logic                   s_axi_wvalid,
    output logic                   s_axi_wready,
    output logic [  LOAD_ID_W-1:0] s_axi_bid,
    output logic [            1:0] s_axi_bresp,
    output logic                   s_axi_bvalid,
    input  logic                   s_axi_bready,
    input  logic [  LOAD_ID_W-1:0] s_axi_arid,
    input  logic [LOAD_ADDR_W-1:0] s_axi_araddr,
    input  logic [            7:0] s_axi_arlen,
    input  logic [            2:0] s_axi_arsize,
    input  logic [            1:0] s_axi_arburst,
    input  logic                   s_axi_arvalid,
    output logic                   s_axi_arready,
    output logic [  LOAD_ID_W-1:0] s_axi_rid,
    output logic [ AXI_DATA_W-1:0] s_axi_rdata,
    output logic [            1:0] s_axi_rresp,
    output logic                   s_axi_rlast,
    output logic                   s_axi_rvalid,
    input  logic                   s_axi_rready,

    // optimizer writes
    input  logic    i_tw_valid,
    output logic    o_tw_ready,
    input  twrite_t i_tw,
    output logic    o_tw_done,

    // ecc events
    output logic [   ECC_EV_W-1:0] o_ecc_corr,
    output logic [   ECC_EV_W-1:0] o_ecc_uncorr,
    output logic [LINE_ADDR_W-1:0] o_ecc_addr,
    output logic                   o_idle
);

  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int WORD_W = $clog2(BANK_WORDS);
  localparam int TIER_LINE_W = BANK_W + WORD_W;
  localparam int WORDS = LINE_W / 64;
  localparam int CODE_LINE_W = WORDS * 72;
  localparam int ROB_DEPTH = 16;
  localparam int ROB_IDX_W = $clog2(ROB_DEPTH);
  localparam int READ_STAGES = 5;
  localparam int SLOTS = 3;
  localparam int SLOT_LO = 0;
  localparam int SLOT_HI = 1;
  localparam int SLOT_M = 2;

  // maintenance requesters in round-robin order; the merged line of a
  // read-modify-write bypasses the rotation
  localparam int REQS = 4;
  localparam int REQ_WOP = 0;
  localparam int REQ_ROP = 1;
  localparam int REQ_SCRUB = 2;
  localparam int REQ_UPD = 3;

  typedef enum logic [2:0] {
    MOP_LOAD_READ    = 3'd0,
    MOP_READ_ERR     = 3'd1,
    MOP_RMW_READ     = 3'd2,
    MOP_WRITE        = 3'd3,
    MOP_RMW_WRITE    = 3'd4,
    MOP_SCRUB        = 3'd5,
    MOP_UPD_WRITE    = 3'd6,
    MOP_UPD_RMW_READ = 3'd7
  } mop_e;

  typedef struct packed {
    logic valid;
    logic scrub_ok;
    logic [TIER_LINE_W-1:0] line;
    logic [ROB_IDX_W-1:0] rob;
    mop_e kind;
    logic [LOAD_ID_W-1:0] id;
    logic last;
    logic [1:0] resp;
  } tag_t;

  logic                         live_r;
  logic                         live;

  // row slots
  logic                         lo_grant;
  logic [      TIER_LINE_W-1:0] lo_line;
  logic [        ROB_IDX_W-1:0] lo_rob;
  logic                         hi_grant;
  logic [      TIER_LINE_W-1:0] hi_line;
  logic [        ROB_IDX_W-1:0] hi_rob;

  // maintenance slot
  logic                         wop_valid;
  logic                         wop_rmw;
  logic [      TIER_LINE_W-1:0] wop_line;
  logic [      CODE_LINE_W-1:0] wop_code;
  logic                         rop_valid;
  logic                         rop_err;
  logic [      TIER_LINE_W-1:0] rop_line;
  logic [        LOAD_ID_W-1:0] rop_id;
  logic                         rop_last;
  logic [                  1:0] rop_resp;
  logic                         rmw_valid;
  logic [      TIER_LINE_W-1:0] rmw_line;
  logic [      CODE_LINE_W-1:0] rmw_code;
  logic                         scrub_valid;
  logic [      TIER_LINE_W-1:0] scrub_line;
  logic [      CODE_LINE_W-1:0] scrub_code;
  logic                         upd_valid;
  logic                         upd_rmw;
  logic [      TIER_LINE_W-1:0] upd_line;
  logic [      CODE_LINE_W-1:0] upd_code;
  logic                         upd_rmw_valid;
  logic [      TIER_LINE_W-1:0] upd_rmw_line;
  logic [      CODE_LINE_W-1:0] upd_rmw_code;
  logic [             REQS-1:0] turn_valid;
  logic [             REQS-1:0] turn_write;
  logic [             REQS-1:0] turn_rmw;
  logic [      TIER_LINE_W-1:0] turn_line      [       REQS];
  logic [             REQS-1:0] turn_pick;
  logic                         wop_grant;
  logic                         rop_grant;
  logic                         scrub_grant;
  logic                         upd_grant;
  logic                         rmw_next;
  logic                         pick_grant;
  mop_e                         pick_kind;
  logic [      TIER_LINE_W-1:0] pick_line;
  logic [      CODE_LINE_W-1:0] pick_code;
  logic                         next_write;
  logic                         next_bank_use;
  logic [      TIER_LINE_W-1:0] next_line;
  logic                         m_valid_r;
  mop_e                         m_kind_r;
  logic [      TIER_LINE_W-1:0] m_line_r;
  logic [      CODE_LINE_W-1:0] m_code_r;
  logic [        LOAD_ID_W-1:0] m_id_r;
  logic                         m_last_r;
  logic [                  1:0] m_resp_r;
  logic                         block_valid_r;
  logic [           BANK_W-1:0] block_bank_r;
  logic                         m_grant;
  mop_e                         m_kind;
  logic [      TIER_LINE_W-1:0] m_line;
  logic [      CODE_LINE_W-1:0] m_code;
  logic                         m_write;
  logic                         m_read;
  logic                         m_bank_use;
  logic                         cancel_r;
  logic [      TIER_LINE_W-1:0] cancel_line_r;
  logic                         tw_done_r;

  // banks
  logic [        NUM_BANKS-1:0] bank_ce_r;
  logic [        NUM_BANKS-1:0] bank_we_r;
  logic [           WORD_W-1:0] bank_addr_r    [  NUM_BANKS];
  logic [      CODE_LINE_W-1:0] bank_wdata_r;
  logic [      CODE_LINE_W-1:0] bank_rdata     [  NUM_BANKS];
  logic [        NUM_BANKS-1:0] hit_lo;
  logic [        NUM_BANKS-1:0] hit_hi;
  logic [        NUM_BANKS-1:0] hit_m;

  // read pipeline
  tag_t                         tag_r          [READ_STAGES] [SLOTS];
  tag_t                         tag_in         [      SLOTS];
  logic [      CODE_LINE_W-1:0] rd_code_r      [      SLOTS];
  logic [      CODE_LINE_W-1:0] dec_code       [      SLOTS];
  logic [           LINE_W-1:0] dec_data       [      SLOTS];
  logic [            WORDS-1:0] dec_corr       [      SLOTS];
  logic [            WORDS-1:0] dec_uncorr     [      SLOTS];
  tag_t                         res            [      SLOTS];
  logic [            SLOTS-1:0] res_bank;
  logic [            SLOTS-1:0] res_corr;
  logic [            SLOTS-1:0] res_uncorr;
  logic [            SLOTS-1:0] scrub_cand;
  logic [      TIER_LINE_W-1:0] scrub_cand_line[      SLOTS];
  logic [READ_STAGES*SLOTS-1:0] stage_busy;

  // ecc events
  logic [         ECC_EV_W-1:0] corr_count_r;
  logic [         ECC_EV_W-1:0] uncorr_count_r;
  logic [      TIER_LINE_W-1:0] ecc_addr_r;

  logic                         rows_idle;
  logic                         load_idle;
  logic                         scrub_idle;
  logic                         upd_idle;

  // nothing is accepted until the cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // live_r only clears at the first edge of reset, so reset itself closes the ports before that
  assign live = live_r && i_rst_n;

  // row path
  msm_onchip_rows #(
      .NUM_BANKS(NUM_BANKS),
      .ROB_DEPTH(ROB_DEPTH)
  ) u_rows (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_live       (live),
      .i_row_valid  (i_row_valid),
      .o_row_ready  (o_row_ready),
      .i_row        (i_row),
      .o_rb_valid   (o_rb_valid),
      .i_rb_ready   (i_rb_ready),
      .o_rb         (o_rb),
      .i_block_valid(block_valid_r),
      .i_block_bank (block_bank_r),
      .o_lo_grant   (lo_grant),
      .o_lo_line    (lo_line),
      .o_lo_tag     (lo_rob),
      .o_hi_grant   (hi_grant),
      .o_hi_line    (hi_line),
      .o_hi_tag     (hi_rob),
      .i_lo_done    (res[SLOT_LO].valid),
      .i_lo_tag     (res[SLOT_LO].rob),
      .i_lo_data    (dec_data[SLOT_LO]),
      .i_lo_uncorr  (res_uncorr[SLOT_LO]),
      .i_hi_done    (res[SLOT_HI].valid),
      .i_hi_tag     (res[SLOT_HI].rob),
      .i_hi_data    (dec_data[SLOT_HI]),
      .i_hi_uncorr  (res_uncorr[SLOT_HI]),
      .o_idle       (rows_idle)
  );

  // load port
  msm_onchip_load #(
      .NUM_BANKS(NUM_BANKS)
  ) u_load (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_live       (live),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .o_wop_valid  (wop_valid),
      .o_wop_rmw    (wop_rmw),
      .o_wop_line   (wop_line),
      .o_wop_code   (wop_code),
      .i_wop_grant  (wop_grant),
      .o_rop_valid  (rop_valid),
      .o_rop_err    (rop_err),
      .o_rop_line   (rop_line),
      .o_rop_id     (rop_id),
      .o_rop_last   (rop_last),
      .o_rop_resp   (rop_resp),
      .i_rop_grant  (rop_grant),
      .o_rmw_valid  (rmw_valid),
      .o_rmw_line   (rmw_line),
      .o_rmw_code   (rmw_code),
      .i_res_read   (res[SLOT_M].valid && res[SLOT_M].kind != MOP_UPD_RMW_READ),
      .i_res_rmw    (res[SLOT_M].kind == MOP_RMW_READ),
      .i_res_err    (res[SLOT_M].kind == MOP_READ_ERR),
      .i_res_line   (res[SLOT_M].line),
      .i_res_id     (res[SLOT_M].id),
      .i_res_last   (res[SLOT_M].last),
      .i_res_resp   (res[SLOT_M].resp),
      .i_res_code   (dec_code[SLOT_M]),
      .i_res_data   (dec_data[SLOT_M]),
      .i_res_uncorr (dec_uncorr[SLOT_M]),
      .o_idle       (load_idle)
  );

  // scrub queue
  msm_onchip_scrub #(
      .NUM_BANKS(NUM_BANKS),
      .SOURCES  (SLOTS)
  ) u_scrub (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cand_valid  (scrub_cand),
      .i_cand_line   (scrub_cand_line),
      .i_cand_code   (dec_code),
      .i_cancel_valid(cancel_r),
      .i_cancel_line (cancel_line_r),
      .o_scrub_valid (scrub_valid),
      .o_scrub_line  (scrub_line),
      .o_scrub_code  (scrub_code),
      .i_scrub_grant (scrub_grant),
      .o_idle        (scrub_idle)
  );

  // optimizer writes
  msm_onchip_update #(
      .NUM_BANKS(NUM_BANKS)
  ) u_update (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_live      (live),
      .i_tw_valid  (i_tw_valid),
      .o_tw_ready  (o_tw_ready),
      .i_tw        (i_tw),
      .o_req_valid (upd_valid),
      .o_req_rmw   (upd_rmw),
      .o_req_line  (upd_line),
      .o_req_code  (upd_code),
      .i_req_grant (upd_grant),
      .o_rmw_valid (upd_rmw_valid),
      .o_rmw_line  (upd_rmw_line),
      .o_rmw_code  (upd_rmw_code),
      .i_res_rmw   (res[SLOT_M].valid && res[SLOT_M].kind == MOP_UPD_RMW_READ),
      .i_res_line  (res[SLOT_M].line),
      .i_res_code  (dec_code[SLOT_M]),
      .i_res_data  (dec_data[SLOT_M]),
      .i_res_uncorr(dec_uncorr[SLOT_M]),
      .o_idle      (upd_idle)
  );

  // maintenance turns; the merged line of a read-modify-write takes the next cycle's slot
  assign rmw_next = res[SLOT_M].valid
      && (res[SLOT_M].kind == MOP_RMW_READ || res[SLOT_M].kind == MOP_UPD_RMW_READ);

  always_comb begin
    turn_valid[REQ_WOP]   = wop_valid;
    turn_write[REQ_WOP]   = 1'b1;
    turn_rmw[REQ_WOP]     = wop_rmw;
    turn_line[REQ_WOP]    = wop_line;
    turn_valid[REQ_ROP]   = rop_valid;
    turn_write[REQ_ROP]   = 1'b0;
    turn_rmw[REQ_ROP]     = 1'b0;
    turn_line[REQ_ROP]    = rop_line;
    turn_valid[REQ_SCRUB] = scrub_valid;
    turn_write[REQ_SCRUB] = 1'b0;
    turn_rmw[REQ_SCRUB]   = 1'b0;
    turn_line[REQ_SCRUB]  = scrub_line;
    turn_valid[REQ_UPD]   = upd_valid;
    turn_write[REQ_UPD]   = 1'b1;
    turn_rmw[REQ_UPD]     = upd_rmw;
    turn_line[REQ_UPD]    = upd_line;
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

  assign wop_grant   = turn_pick[REQ_WOP];
  assign rop_grant   = turn_pick[REQ_ROP];
  assign scrub_grant = turn_pick[REQ_SCRUB];
  assign upd_grant   = turn_pick[REQ_UPD];

  always_comb begin
    pick_kind = MOP_SCRUB;
    pick_line = scrub_line;
    pick_code = scrub_code;
    if (turn_pick[REQ_WOP]) begin
      pick_kind = wop_rmw ? MOP_RMW_READ : MOP_WRITE;
      pick_line = wop_line;
      pick_code = wop_code;
    end else if (turn_pick[REQ_ROP]) begin
      pick_kind = rop_err ? MOP_READ_ERR : MOP_LOAD_READ;
      pick_line = rop_line;
    end else if (turn_pick[REQ_UPD]) begin
      pick_kind = upd_rmw ? MOP_UPD_RMW_READ : MOP_UPD_WRITE;
      pick_line = upd_line;
      pick_code = upd_code;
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
      m_id_r   <= rop_id;
      m_last_r <= rop_last;
      m_resp_r <= rop_resp;
    end
  end

  // next cycle's maintenance access
  assign next_line = rmw_next ? res[SLOT_M].line : pick_line;
  assign next_write = rmw_next || (wop_grant && !wop_rmw) || (upd_grant && !upd_rmw);
  assign next_bank_use = rmw_next || (pick_grant && !(rop_grant && rop_err));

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

  // maintenance access
  assign m_grant = rmw_valid || upd_rmw_valid || m_valid_r;

  always_comb begin
    m_kind = m_kind_r;
    m_line = m_line_r;
    m_code = m_code_r;
    if (rmw_valid) begin
      m_kind = MOP_RMW_WRITE;
      m_line = rmw_line;
      m_code = rmw_code;
    end else if (upd_rmw_valid) begin
      m_kind = MOP_RMW_WRITE;
      m_line = upd_rmw_line;
      m_code = upd_rmw_code;
    end
  end

  assign m_write = m_kind == MOP_WRITE || m_kind == MOP_RMW_WRITE || m_kind == MOP_SCRUB
      || m_kind == MOP_UPD_WRITE;
  assign m_read = m_kind == MOP_LOAD_READ || m_kind == MOP_READ_ERR || m_kind == MOP_RMW_READ
      || m_kind == MOP_UPD_RMW_READ;
  assign m_bank_use = m_kind != MOP_READ_ERR;

  // an optimizer line is done in the cycle its bank write is issued
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tw_done_r <= 1'b0;
    end else begin
      tw_done_r <= upd_rmw_valid || (m_valid_r && m_kind_r == MOP_UPD_WRITE);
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

  // bank commands
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      hit_lo[b] = lo_grant && lo_line[BANK_W-1:0] == BANK_W'(b);
      hit_hi[b] = hi_grant && hi_line[BANK_W-1:0] == BANK_W'(b);
      hit_m[b]  = m_grant && m_bank_use && m_line[BANK_W-1:0] == BANK_W'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_ce_r <= '0;
      bank_we_r <= '0;
    end else begin
      bank_ce_r <= hit_lo | hit_hi | hit_m;
      bank_we_r <= hit_m & {NUM_BANKS{m_write}};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (hit_lo[b]) begin
        bank_addr_r[b] <= lo_line[TIER_LINE_W-1:BANK_W];
      end else if (hit_hi[b]) begin
        bank_addr_r[b] <= hi_line[TIER_LINE_W-1:BANK_W];
      end else if (hit_m[b]) begin
        bank_addr_r[b] <= m_line[TIER_LINE_W-1:BANK_W];
      end
    end
    if (m_grant && m_write) begin
      bank_wdata_r <= m_code;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    msm_ram_sp #(
        .DEPTH(BANK_WORDS),
        .WIDTH(CODE_LINE_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (bank_ce_r[b]),
        .i_we   (bank_we_r[b]),
        .i_addr (bank_addr_r[b]),
        .i_wdata(bank_wdata_r),
        .o_rdata(bank_rdata[b])
    );
  end

  // read pipeline tags: grant, bank access, read data, syndrome, correct
  always_comb begin
    tag_in[SLOT_LO]          = '0;
    tag_in[SLOT_LO].valid    = lo_grant;
    tag_in[SLOT_LO].scrub_ok = 1'b1;
    tag_in[SLOT_LO].line     = lo_line;
    tag_in[SLOT_LO].rob      = lo_rob;
    tag_in[SLOT_LO].kind     = MOP_LOAD_READ;
    tag_in[SLOT_HI]          = '0;
    tag_in[SLOT_HI].valid    = hi_grant;
    tag_in[SLOT_HI].scrub_ok = 1'b1;
    tag_in[SLOT_HI].line     = hi_line;
    tag_in[SLOT_HI].rob      = hi_rob;
    tag_in[SLOT_HI].kind     = MOP_LOAD_READ;
    tag_in[SLOT_M]           = '0;
    tag_in[SLOT_M].valid     = m_grant && m_read;
    tag_in[SLOT_M].scrub_ok  = m_kind == MOP_LOAD_READ;
    tag_in[SLOT_M].line      = m_line;
    tag_in[SLOT_M].kind      = m_kind;
    tag_in[SLOT_M].id        = m_id_r;
    tag_in[SLOT_M].last      = m_last_r;
    tag_in[SLOT_M].resp      = m_resp_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int st = 0; st < READ_STAGES; st++) begin
        for (int sl = 0; sl < SLOTS; sl++) begin
          tag_r[st][sl].valid <= 1'b0;
        end
      end
    end else begin
      for (int sl = 0; sl < SLOTS; sl++) begin
        tag_r[0][sl].valid <= tag_in[sl].valid;
        for (int st = 1; st < READ_STAGES; st++) begin
          tag_r[st][sl].valid <= tag_r[st-1][sl].valid;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int sl = 0; sl < SLOTS; sl++) begin
      tag_r[0][sl].scrub_ok <= tag_in[sl].scrub_ok;
      tag_r[0][sl].line     <= tag_in[sl].line;
      tag_r[0][sl].rob      <= tag_in[sl].rob;
      tag_r[0][sl].kind     <= tag_in[sl].kind;
      tag_r[0][sl].id       <= tag_in[sl].id;
      tag_r[0][sl].last     <= tag_in[sl].last;
      tag_r[0][sl].resp     <= tag_in[sl].resp;
      for (int st = 1; st < READ_STAGES; st++) begin
        tag_r[st][sl].scrub_ok <= tag_r[st-1][sl].scrub_ok
            && !(cancel_r && tag_r[st-1][sl].line == cancel_line_r);
        tag_r[st][sl].line <= tag_r[st-1][sl].line;
        tag_r[st][sl].rob <= tag_r[st-1][sl].rob;
        tag_r[st][sl].kind <= tag_r[st-1][sl].kind;
        tag_r[st][sl].id <= tag_r[st-1][sl].id;
        tag_r[st][sl].last <= tag_r[st-1][sl].last;
        tag_r[st][sl].resp <= tag_r[st-1][sl].resp;
      end
    end
  end

  // read data select, one cycle after the bank access
  always_ff @(posedge i_clk) begin
    for (int sl = 0; sl < SLOTS; sl++) begin
      rd_code_r[sl] <= bank_rdata[tag_r[1][sl].line[BANK_W-1:0]];
    end
  end

  for (genvar sl = 0; sl < SLOTS; sl++) begin : g_dec
    msm_onchip_dec u_dec (
        .i_clk   (i_clk),
        .i_code  (rd_code_r[sl]),
        .o_code  (dec_code[sl]),
        .o_data  (dec_data[sl]),
        .o_corr  (dec_corr[sl]),
        .o_uncorr(dec_uncorr[sl])
    );
  end

  // decoded results; a read that failed its address check never reached a bank
  always_comb begin
    for (int sl = 0; sl < SLOTS; sl++) begin
      res[sl]             = tag_r[READ_STAGES-1][sl];
      res_bank[sl]        = res[sl].valid && res[sl].kind != MOP_READ_ERR;
      res_corr[sl]        = res_bank[sl] && |dec_corr[sl];
      res_uncorr[sl]      = res_bank[sl] && |dec_uncorr[sl];
      scrub_cand[sl]      = res_corr[sl] && res[sl].scrub_ok;
      scrub_cand_line[sl] = res[sl].line;
    end
  end

  // ecc events, counted per cycle, because every slot may report each cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_count_r   <= '0;
      uncorr_count_r <= '0;
    end else begin
      corr_count_r   <= ECC_EV_W'($countones(res_corr));
      uncorr_count_r <= ECC_EV_W'($countones(res_uncorr));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_addr_r <= '0;
    end else begin
      for (int sl = 0; sl < SLOTS; sl++) begin
        if (res_corr[sl]) begin
          ecc_addr_r <= res[sl].line;
        end
      end
    end
  end

  assign o_ecc_corr   = corr_count_r;
  assign o_ecc_uncorr = uncorr_count_r;
  assign o_ecc_addr   = LINE_ADDR_W'(ecc_addr_r);

  // idle
  always_comb begin
    for (int st = 0; st < READ_STAGES; st++) begin
      for (int sl = 0; sl < SLOTS; sl++) begin
        stage_busy[st*SLOTS+sl] = tag_r[st][sl].valid;
      end
    end
  end

  assign o_idle = rows_idle && load_idle && scrub_idle && upd_idle && !m_valid_r
      && stage_busy == '0 && corr_count_r == '0 && uncorr_count_r == '0 && !tw_done_r;

`ifndef SYNTHESIS
  logic                   line_write;
  logic                   rmw_read;
  logic                   rmw_write;
  logic [READ_STAGES-1:0] written_valid_r;
  logic [TIER_LINE_W-1:0] written_line_r  [   READ_STAGES];
  logic                   barred_r        [2**TIER_LINE_W];
  logic                   rmw_open_r      [2**TIER_LINE_W];
  logic [      SLOTS-1:0] fresh_corr;
  logic                   scrub_barred;

  // A load or optimizer write bars its line from scrubs until a read made after
  // the write finds a correctable error there. The bar is set once every read that
  // could have seen the old data has left the pipeline, so only a later read lifts it.
  assign line_write = m_grant
      && (m_kind == MOP_WRITE || m_kind == MOP_RMW_WRITE || m_kind == MOP_UPD_WRITE);

  always_comb begin
    for (int sl = 0; sl < SLOTS; sl++) begin
      fresh_corr[sl] = res_corr[sl] && res[sl].kind == MOP_LOAD_READ;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_valid_r <= '0;
      for (int l = 0; l < 2 ** TIER_LINE_W; l++) begin
        barred_r[l] <= 1'b0;
      end
    end else begin
      written_valid_r <= {written_valid_r[READ_STAGES-2:0], line_write};
      for (int sl = 0; sl < SLOTS; sl++) begin
        if (fresh_corr[sl]) begin
          barred_r[res[sl].line] <= 1'b0;
        end
      end
      if (written_valid_r[READ_STAGES-1]) begin
        barred_r[written_line_r[READ_STAGES-1]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    written_line_r[0] <= m_line;
    for (int st = 1; st < READ_STAGES; st++) begin
      written_line_r[st] <= written_line_r[st-1];
    end
  end

  always_comb begin
    scrub_barred = barred_r[m_line];
    for (int st = 0; st < READ_STAGES; st++) begin
      if (written_valid_r[st] && written_line_r[st] == m_line) begin
        scrub_barred = 1'b1;
      end
    end
  end

  a_no_stale_scrub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_grant && m_kind == MOP_SCRUB |-> !scrub_barred);

  // no other write or read-modify-write of a line between the read and the
  // merged write of a read-modify-write
  assign rmw_read  = m_grant && (m_kind == MOP_RMW_READ || m_kind == MOP_UPD_RMW_READ);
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rmw_next |=> rmw_valid != upd_rmw_valid);
  a_rmw_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rmw_valid || upd_rmw_valid |-> !m_valid_r && !(rmw_valid && upd_rmw_valid));
  a_block_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    block_valid_r == (m_grant && m_bank_use)
    && (!block_valid_r || block_bank_r == m_line[BANK_W-1:0]));
  a_cancel_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cancel_r == line_write
    && (!cancel_r || cancel_line_r == m_line));
  a_ready_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n || !live_r |-> !o_row_ready && !s_axi_awready && !s_axi_wready && !s_axi_arready
    && !o_tw_ready);
  a_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !s_axi_bvalid && !s_axi_rvalid && !o_tw_done);
  a_rows_quiet_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rb_valid);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {hit_lo[b], hit_hi[b], hit_m[b]}
    ));
  end

  // every read slot can report an event in the same cycle
  if (SLOTS >= 2 ** ECC_EV_W) begin : g_ecc_count_width
    $error("ECC_EV_W is too narrow for %0d read slots", SLOTS);
  end

  c_ecc_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) res_corr != '0);
  c_ecc_uncorrectable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) res_uncorr != '0);
`endif

endmodule
