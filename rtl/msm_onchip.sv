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
  logic                         wop_grant;
  logic                         rop_grant;
  logic                         scrub_grant;
  logic                         upd_grant;
  logic                         block_valid;
  logic [           BANK_W-1:0] block_bank;
  logic                         m_grant;
  mop_e                         m_kind;
  logic [      TIER_LINE_W-1:0] m_line;
  logic [      CODE_LINE_W-1:0] m_code;
  logic                         m_write;
  logic                         m_read;
  logic                         m_bank_use;
  logic [        LOAD_ID_W-1:0] m_id;
  logic                         m_last;
  logic [                  1:0] m_resp;
  logic                         cancel_valid;
  logic [      TIER_LINE_W-1:0] cancel_line;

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
  logic                         maint_idle;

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
      .i_block_valid(block_valid),
      .i_block_bank (block_bank),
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
      .i_cancel_valid(cancel_valid),
      .i_cancel_line (cancel_line),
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

  // maintenance turns and access
  msm_onchip_maint #(
      .NUM_BANKS  (NUM_BANKS),
      .READ_STAGES(READ_STAGES)
  ) u_maint (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wop_valid      (wop_valid),
      .i_wop_rmw        (wop_rmw),
      .i_wop_line       (wop_line),
      .i_wop_code       (wop_code),
      .o_wop_grant      (wop_grant),
      .i_rop_valid      (rop_valid),
      .i_rop_err        (rop_err),
      .i_rop_line       (rop_line),
      .i_rop_id         (rop_id),
      .i_rop_last       (rop_last),
      .i_rop_resp       (rop_resp),
      .o_rop_grant      (rop_grant),
      .i_scrub_valid    (scrub_valid),
      .i_scrub_line     (scrub_line),
      .i_scrub_code     (scrub_code),
      .o_scrub_grant    (scrub_grant),
      .i_upd_valid      (upd_valid),
      .i_upd_rmw        (upd_rmw),
      .i_upd_line       (upd_line),
      .i_upd_code       (upd_code),
      .o_upd_grant      (upd_grant),
      .i_rmw_valid      (rmw_valid),
      .i_rmw_line       (rmw_line),
      .i_rmw_code       (rmw_code),
      .i_upd_rmw_valid  (upd_rmw_valid),
      .i_upd_rmw_line   (upd_rmw_line),
      .i_upd_rmw_code   (upd_rmw_code),
      .i_res_valid      (res[SLOT_M].valid),
      .i_res_kind       (res[SLOT_M].kind),
      .i_res_line       (res[SLOT_M].line),
      .o_block_valid    (block_valid),
      .o_block_bank     (block_bank),
      .o_access_valid   (m_grant),
      .o_access_kind    (m_kind),
      .o_access_line    (m_line),
      .o_access_code    (m_code),
      .o_access_write   (m_write),
      .o_access_read    (m_read),
      .o_access_bank_use(m_bank_use),
      .o_access_id      (m_id),
      .o_access_last    (m_last),
      .o_access_resp    (m_resp),
      .o_cancel_valid   (cancel_valid),
      .o_cancel_line    (cancel_line),
      .o_tw_done        (o_tw_done),
      .o_idle           (maint_idle)
  );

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
    tag_in[SLOT_M].id        = m_id;
    tag_in[SLOT_M].last      = m_last;
    tag_in[SLOT_M].resp      = m_resp;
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
            && !(cancel_valid && tag_r[st-1][sl].line == cancel_line);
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

  assign o_idle = rows_idle && load_idle && scrub_idle && upd_idle && maint_idle
      && stage_busy == '0 && corr_count_r == '0 && uncorr_count_r == '0;

`ifndef SYNTHESIS
  logic                   line_write;
  logic [READ_STAGES-1:0] written_valid_r;
  logic [TIER_LINE_W-1:0] written_line_r  [   READ_STAGES];
  logic                   barred_r        [2**TIER_LINE_W];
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
