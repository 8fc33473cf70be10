module msm_regs
  import msm_pkg::*;
#(
    parameter int LANDING_BYTES = LANDING_BYTES_FULL
) (
    input logic i_clk,
    input logic i_rst_n,

    // register port
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // configuration and jobs
    output cfg_t      o_cfg,
    output logic      o_job_valid,
    input  logic      i_job_ready,
    output job_desc_t o_job,
    input  logic      i_done_valid,
    input  err_t      i_done_err,

    // placement map commands
    output logic      o_map_cmd_valid,
    input  logic      i_map_cmd_ready,
    output map_cmd_t  o_map_cmd,
    input  logic      i_map_rsp_valid,
    input  map_meta_t i_map_rsp_meta,
    input  map_word_t i_map_rsp_word,

    // status window
    output sreg_req_t o_sreg_req,
    input  sreg_rsp_t i_sreg_rsp,
    input  logic      i_units_idle
);

  localparam int DATA_W = AXIL_DATA_W;
  localparam int LANDING_LINES = LANDING_BYTES / LINE_BYTES;
  localparam int ENTRY_W = $clog2(RING_ENTRIES);
  localparam int RING_WORDS = LINE_W / DATA_W;
  localparam int RING_WORD_W = $clog2(RING_WORDS);
  localparam int STAGE_W = $clog2(MAP_STAGE_WORDS);
  localparam int WINDOW_W = LND_LINE_W + 1;
  localparam int JSTAT_W = JOB_TAG_W + 8 + ERR_W;
  localparam int OFFSET_W = 12;
  localparam int META_DIM_LSB = RANGE_CNT_W;
  localparam int META_COUNT_LSB = 0;

  // reset values; the merge window is the line ring less the bandwidth-delay product at 400 cycles
  localparam logic [WINDOW_W-1:0] MERGE_WINDOW_RESET = WINDOW_W'(LANDING_LINES * 3 / 16);
  localparam logic [WINDOW_W-1:0] SCHED_MARGIN_RESET = WINDOW_W'(64);

  typedef enum logic [3:0] {
    AC_ID           = 4'd0,
    AC_CTRL         = 4'd1,
    AC_STATUS       = 4'd2,
    AC_RING_PROD    = 4'd3,
    AC_RING_CONS    = 4'd4,
    AC_MERGE_WINDOW = 4'd5,
    AC_SCHED_MARGIN = 4'd6,
    AC_MAP_META     = 4'd7,
    AC_MAP_CMD      = 4'd8,
    AC_MAP_STAGE    = 4'd9,
    AC_JOB_STATUS   = 4'd10,
    AC_STAT         = 4'd11,
    AC_RING         = 4'd12,
    AC_NONE         = 4'd13
  } addr_class_e;

  typedef enum logic [2:0] {
    WR_IDLE    = 3'd0,
    WR_EXEC    = 3'd1,
    WR_RING_WB = 3'd2,
    WR_SREG    = 3'd3,
    WR_MAP     = 3'd4,
    WR_RESP    = 3'd5
  } wr_state_e;

  typedef enum logic [2:0] {
    RD_IDLE = 3'd0,
    RD_EXEC = 3'd1,
    RD_RAM  = 3'd2,
    RD_SREG = 3'd3,
    RD_RESP = 3'd4
  } rd_state_e;

  // the byte offset within a word is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic addr_class_e decode_class(input logic [AXIL_ADDR_W-1:0] addr);
    addr_class_e ac;
    ac = AC_NONE;
    if (addr[15:12] == REG_RING_BASE[15:12]) begin
      ac = AC_RING;
    end else if (addr[15:10] == REG_STAT_BASE[15:10]) begin
      ac = AC_STAT;
    end else if (addr[15:8] == REG_JOB_STATUS[15:8]) begin
      ac = AC_JOB_STATUS;
    end else if (addr[15:8] == REG_MAP_STAGE[15:8]) begin
      if (addr[7:2] < 6'(MAP_STAGE_WORDS)) begin
        ac = AC_MAP_STAGE;
      end
    end else if (addr[15:8] == 8'h00) begin
      unique case ({
        addr[7:2], 2'b00
      })
        REG_ID[7:0]:           ac = AC_ID;
        REG_CTRL[7:0]:         ac = AC_CTRL;
        REG_STATUS[7:0]:       ac = AC_STATUS;
        REG_RING_PROD[7:0]:    ac = AC_RING_PROD;
        REG_RING_CONS[7:0]:    ac = AC_RING_CONS;
        REG_MERGE_WINDOW[7:0]: ac = AC_MERGE_WINDOW;
        REG_SCHED_MARGIN[7:0]: ac = AC_SCHED_MARGIN;
        REG_MAP_META[7:0]:     ac = AC_MAP_META;
        REG_MAP_CMD[7:0]:      ac = AC_MAP_CMD;
        default:               ac = AC_NONE;
      endcase
    end
    return ac;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // write channel
  wr_state_e                      wr_state_r;
  wr_state_e                      wr_state_nxt;
  logic                           awready_r;
  logic                           wready_r;
  logic                           aw_held_r;
  logic                           w_held_r;
  logic                           aw_held_nxt;
  logic                           w_held_nxt;
  logic                           aw_fire;
  logic                           w_fire;
  logic                           b_fire;
  logic        [    OFFSET_W-1:2] awaddr_r;
  addr_class_e                    aw_class_r;
  logic        [      DATA_W-1:0] wdata_r;
  logic        [             3:0] wstrb_r;
  logic                           bvalid_r;
  logic        [             1:0] bresp_r;
  logic        [             1:0] bresp_nxt;
  logic                           wr_full;
  logic                           wr_exec;
  logic        [      DATA_W-1:0] wr_value;
  logic        [     ENTRY_W-1:0] wr_entry;
  logic        [ RING_WORD_W-1:0] wr_word;
  logic        [     STAGE_W-1:0] wr_stage;

  // read channel
  rd_state_e                      rd_state_r;
  rd_state_e                      rd_state_nxt;
  logic                           arready_r;
  logic                           ar_fire;
  logic                           r_fire;
  logic        [    OFFSET_W-1:2] araddr_r;
  addr_class_e                    ar_class_r;
  logic                           rvalid_r;
  logic        [             1:0] rresp_r;
  logic        [      DATA_W-1:0] rdata_r;
  logic        [      DATA_W-1:0] reg_rdata;
  logic        [     ENTRY_W-1:0] rd_entry;

  // control registers
  logic                           enable_r;
  logic                           stop_r;
  logic                           full_credit_r;
  logic        [    WINDOW_W-1:0] merge_window_r;
  logic        [    WINDOW_W-1:0] sched_margin_r;
  logic                           idle_r;
  logic                           halted_r;

  // ring indices
  logic        [  RING_PTR_W-1:0] prod_r;
  logic        [  RING_PTR_W-1:0] cons_r;
  logic        [  RING_PTR_W-1:0] take_r;
  logic        [  RING_PTR_W-1:0] ring_count;
  logic        [  RING_PTR_W-1:0] prod_new;
  logic        [  RING_PTR_W-1:0] prod_new_count;
  logic                           prod_ok;
  logic        [     ENTRY_W-1:0] wr_entry_age;
  logic                           wr_entry_owned;
  logic        [     ENTRY_W-1:0] entry_age      [   RING_ENTRIES];
  logic        [RING_ENTRIES-1:0] owned_r;
  logic        [RING_ENTRIES-1:0] owned_nxt;
  logic        [RING_ENTRIES-1:0] entry_copy_r;
  logic        [   JOB_TAG_W-1:0] entry_tag_r    [   RING_ENTRIES];
  logic        [  MAP_COPIES-1:0] copy_used;

  // ring RAM port
  logic                           ring_wb;
  logic                           ring_wr_rd;
  logic                           ring_ax_rd;
  logic                           ring_take_rd;
  logic                           ring_ce;
  logic        [     ENTRY_W-1:0] ring_addr;
  logic        [      LINE_W-1:0] ring_rdata;
  logic        [      LINE_W-1:0] ring_merged;
  logic        [      DATA_W-1:0] word0_merged;

  // job intake
  logic                           take_req;
  logic                           take_pend_r;
  logic                           job_valid_r;
  logic                           take_open;
  job_desc_t                      job_r;
  logic                           job_fire;

  // job status
  logic        [     JSTAT_W-1:0] jstat_rdata;
  logic        [     JSTAT_W-1:0] jstat_wdata;

  // map commands and staging
  logic                           map_valid_r;
  logic                           map_busy_r;
  logic                           map_write_r;
  logic                           map_copy_r;
  logic        [     TABLE_W-1:0] map_table_r;
  map_meta_t                      stage_meta_r;
  logic        [      DATA_W-1:0] stage_r        [MAP_STAGE_WORDS];
  logic        [  MAP_WORD_W-1:0] stage_word;
  logic        [  MAP_WORD_W-1:0] rsp_word;
  logic                           map_issue;
  logic                           map_refuse;
  logic                           meta_bad;
  logic        [      DATA_W-1:0] map_cmd_value;

  // status window
  logic                           sreg_wr;
  logic                           sreg_rd;

  // write channel handshakes, gated so that the port is closed from the first cycle of reset
  assign s_axil_awready = awready_r && i_rst_n;
  assign s_axil_wready = wready_r && i_rst_n;
  assign s_axil_bvalid = bvalid_r && i_rst_n;
  assign s_axil_bresp = bresp_r;
  assign aw_fire = s_axil_awvalid && awready_r;
  assign w_fire = s_axil_wvalid && wready_r;
  assign b_fire = bvalid_r && s_axil_bready;

  assign wr_entry = awaddr_r[6+:ENTRY_W];
  assign wr_word = awaddr_r[2+:RING_WORD_W];
  assign wr_stage = awaddr_r[2+:STAGE_W];

  // every write carries all four strobes; anything else is refused unchanged
  assign wr_full = wstrb_r == 4'hF;
  assign wr_exec = wr_state_r == WR_EXEC && wr_full;
  assign wr_value = wdata_r;

  // ring occupancy and producer rules
  assign ring_count = prod_r - cons_r;
  assign prod_new = wr_value[RING_PTR_W-1:0];
  assign prod_new_count = prod_new - cons_r;
  assign prod_ok = prod_new_count <= RING_PTR_W'(RING_ENTRIES) && prod_new_count >= ring_count;

  // engine-owned entries
  // The distance from the consumer is taken at the entry width so that it wraps with the ring.
  assign wr_entry_age = wr_entry - cons_r[ENTRY_W-1:0];
  assign wr_entry_owned = RING_PTR_W'(wr_entry_age) < ring_count;

  always_comb begin
    for (int e = 0; e < RING_ENTRIES; e++) begin
      entry_age[e] = ENTRY_W'(e) - cons_r[ENTRY_W-1:0];
      owned_nxt[e] = RING_PTR_W'(entry_age[e]) < ring_count;
    end
  end

  // a copy is in use while any engine-owned entry names it
  assign copy_used[0] = |(owned_r & ~entry_copy_r);
  assign copy_used[1] = |(owned_r & entry_copy_r);

  assign map_cmd_value = wr_value;
  assign meta_bad      = stage_meta_r.dim > DIM_W'(MAX_DIM) || stage_meta_r.count > RANGE_CNT_W'(NUM_RANGES);
  assign map_refuse    = map_cmd_value[MAP_CMD_WRITE] && (meta_bad || copy_used[map_cmd_value[MAP_CMD_COPY]]);
  assign map_issue = wr_exec && aw_class_r == AC_MAP_CMD && !map_refuse;

  // write state machine
  always_comb begin
    wr_state_nxt = wr_state_r;
    bresp_nxt    = AXI_RESP_OKAY;
    sreg_wr      = 1'b0;
    ring_wr_rd   = 1'b0;
    unique case (wr_state_r)
      WR_IDLE: begin
        if ((aw_held_r || aw_fire) && (w_held_r || w_fire)) begin
          wr_state_nxt = WR_EXEC;
        end
      end
      WR_EXEC: begin
        wr_state_nxt = WR_RESP;
        unique case (aw_class_r)
          AC_CTRL, AC_MERGE_WINDOW, AC_SCHED_MARGIN, AC_MAP_META, AC_MAP_STAGE:
          bresp_nxt = AXI_RESP_OKAY;
          AC_RING_PROD: bresp_nxt = prod_ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
          AC_MAP_CMD: begin
            if (map_refuse) begin
              bresp_nxt = AXI_RESP_SLVERR;
            end else begin
              wr_state_nxt = WR_MAP;
            end
          end
          AC_STAT: begin
            sreg_wr      = 1'b1;
            wr_state_nxt = WR_SREG;
          end
          AC_RING: begin
            if (wr_entry_owned) begin
              bresp_nxt = AXI_RESP_SLVERR;
            end else begin
              ring_wr_rd   = 1'b1;
              wr_state_nxt = WR_RING_WB;
            end
          end
          default: bresp_nxt = AXI_RESP_SLVERR;
        endcase
        if (!wr_full) begin
          bresp_nxt    = AXI_RESP_SLVERR;
          sreg_wr      = 1'b0;
          ring_wr_rd   = 1'b0;
          wr_state_nxt = WR_RESP;
        end
      end
      WR_RING_WB: wr_state_nxt = WR_RESP;
      WR_MAP: begin
        if (i_map_rsp_valid) begin
          wr_state_nxt = WR_RESP;
        end
      end
      WR_SREG: begin
        wr_state_nxt = WR_RESP;
        bresp_nxt    = i_sreg_rsp.err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
      WR_RESP: begin
        if (b_fire) begin
          wr_state_nxt = WR_IDLE;
        end
      end
      default: wr_state_nxt = WR_IDLE;
    endcase
  end

  always_comb begin
    aw_held_nxt = aw_held_r;
    w_held_nxt  = w_held_r;
    if (b_fire) begin
      aw_held_nxt = 1'b0;
      w_held_nxt  = 1'b0;
    end else begin
      if (aw_fire) begin
        aw_held_nxt = 1'b1;
      end
      if (w_fire) begin
        w_held_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_state_r <= WR_IDLE;
      awready_r  <= 1'b0;
      wready_r   <= 1'b0;
      aw_held_r  <= 1'b0;
      w_held_r   <= 1'b0;
      bvalid_r   <= 1'b0;
      bresp_r    <= AXI_RESP_OKAY;
    end else begin
      wr_state_r <= wr_state_nxt;
      aw_held_r  <= aw_held_nxt;
      w_held_r   <= w_held_nxt;
      awready_r  <= wr_state_nxt == WR_IDLE && !aw_held_nxt;
      wready_r   <= wr_state_nxt == WR_IDLE && !w_held_nxt;
      if (wr_state_nxt == WR_RESP && wr_state_r != WR_RESP) begin
        bvalid_r <= 1'b1;
        bresp_r  <= bresp_nxt;
      end else if (b_fire) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      awaddr_r   <= s_axil_awaddr[OFFSET_W-1:2];
      aw_class_r <= decode_class(s_axil_awaddr);
    end
    if (w_fire) begin
      wdata_r <= s_axil_wdata;
      wstrb_r <= s_axil_wstrb;
    end
  end

  // read channel handshakes
  assign s_axil_arready = arready_r && i_rst_n;
  assign s_axil_rvalid  = rvalid_r && i_rst_n;
  assign s_axil_rresp   = rresp_r;
  assign s_axil_rdata   = rdata_r;
  assign ar_fire        = s_axil_arvalid && arready_r;
  assign r_fire         = rvalid_r && s_axil_rready;
  assign rd_entry       = araddr_r[6+:ENTRY_W];

  // register read mux
  always_comb begin
    reg_rdata = '0;
    unique case (ar_class_r)
      AC_ID:           reg_rdata = ID_VALUE;
      AC_CTRL: begin
        reg_rdata[CTRL_ENABLE]      = enable_r;
        reg_rdata[CTRL_STOP]        = stop_r;
        reg_rdata[CTRL_FULL_CREDIT] = full_credit_r;
      end
      AC_STATUS: begin
        reg_rdata[STATUS_IDLE]   = idle_r;
        reg_rdata[STATUS_HALTED] = halted_r;
      end
      AC_RING_PROD:    reg_rdata = DATA_W'(prod_r);
      AC_RING_CONS:    reg_rdata = DATA_W'(cons_r);
      AC_MERGE_WINDOW: reg_rdata = DATA_W'(merge_window_r);
      AC_SCHED_MARGIN: reg_rdata = DATA_W'(sched_margin_r);
      AC_MAP_META: begin
        reg_rdata[META_DIM_LSB+:DIM_W]         = stage_meta_r.dim;
        reg_rdata[META_COUNT_LSB+:RANGE_CNT_W] = stage_meta_r.count;
      end
      AC_MAP_CMD: begin
        reg_rdata               = DATA_W'({map_write_r, map_copy_r, map_table_r});
        reg_rdata[MAP_CMD_BUSY] = map_busy_r;
      end
      AC_MAP_STAGE:    reg_rdata = stage_r[araddr_r[2+:STAGE_W]];
      default:         reg_rdata = '0;
    endcase
  end

  // read state machine
  always_comb begin
    rd_state_nxt = rd_state_r;
    sreg_rd      = 1'b0;
    ring_ax_rd   = 1'b0;
    unique case (rd_state_r)
      RD_IDLE: begin
        if (ar_fire) begin
          rd_state_nxt = RD_EXEC;
        end
      end
      RD_EXEC: begin
        unique case (ar_class_r)
          AC_RING: begin
            if (!ring_wb && !ring_wr_rd) begin
              ring_ax_rd   = 1'b1;
              rd_state_nxt = RD_RAM;
            end
          end
          AC_JOB_STATUS: rd_state_nxt = RD_RAM;
          AC_STAT: begin
            if (!sreg_wr) begin
              sreg_rd      = 1'b1;
              rd_state_nxt = RD_SREG;
            end
          end
          default:       rd_state_nxt = RD_RESP;
        endcase
      end
      RD_RAM, RD_SREG: rd_state_nxt = RD_RESP;
      RD_RESP: begin
        if (r_fire) begin
          rd_state_nxt = RD_IDLE;
        end
      end
      default: rd_state_nxt = RD_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_state_r <= RD_IDLE;
      arready_r  <= 1'b0;
      rvalid_r   <= 1'b0;
      rresp_r    <= AXI_RESP_OKAY;
      rdata_r    <= '0;
    end else begin
      rd_state_r <= rd_state_nxt;
      arready_r  <= rd_state_nxt == RD_IDLE;
      if (rd_state_nxt == RD_RESP && rd_state_r != RD_RESP) begin
        rvalid_r <= 1'b1;
      end else if (r_fire) begin
        rvalid_r <= 1'b0;
      end
      unique case (rd_state_r)
        RD_EXEC: begin
          rresp_r <= ar_class_r == AC_NONE ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          rdata_r <= reg_rdata;
        end
        RD_RAM: begin
          if (ar_class_r == AC_RING) begin
            rdata_r <= ring_rdata[DATA_W*araddr_r[2+:RING_WORD_W]+:DATA_W];
          end else begin
            rdata_r <= DATA_W'(jstat_rdata);
          end
        end
        RD_SREG: begin
          rresp_r <= i_sreg_rsp.err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          rdata_r <= i_sreg_rsp.err ? '0 : i_sreg_rsp.rdata;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_fire) begin
      araddr_r   <= s_axil_araddr[OFFSET_W-1:2];
      ar_class_r <= decode_class(s_axil_araddr);
    end
  end

  // status window, the write side wins a same-cycle request
  always_comb begin
    o_sreg_req       = '0;
    o_sreg_req.valid = sreg_wr || sreg_rd;
    o_sreg_req.write = sreg_wr;
    o_sreg_req.addr  = sreg_wr ? {awaddr_r[9:2], 2'b00} : {araddr_r[9:2], 2'b00};
    o_sreg_req.wdata = wdata_r;
  end

  // control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r       <= 1'b0;
      stop_r         <= 1'b0;
      full_credit_r  <= 1'b0;
      merge_window_r <= MERGE_WINDOW_RESET;
      sched_margin_r <= SCHED_MARGIN_RESET;
    end else if (wr_exec) begin
      unique case (aw_class_r)
        AC_CTRL: begin
          enable_r      <= wr_value[CTRL_ENABLE];
          stop_r        <= wr_value[CTRL_STOP];
          full_credit_r <= wr_value[CTRL_FULL_CREDIT];
        end
        AC_MERGE_WINDOW: merge_window_r <= wr_value[WINDOW_W-1:0];
        AC_SCHED_MARGIN: sched_margin_r <= wr_value[WINDOW_W-1:0];
        default: ;
      endcase
    end
  end

  always_comb begin
    o_cfg              = '0;
    o_cfg.enable       = enable_r;
    o_cfg.stop         = stop_r;
    o_cfg.full_credit  = full_credit_r;
    o_cfg.merge_window = merge_window_r;
    o_cfg.sched_margin = sched_margin_r;
  end

  // ring indices
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_r  <= '0;
      cons_r  <= '0;
      take_r  <= '0;
      owned_r <= '0;
    end else begin
      if (wr_exec && aw_class_r == AC_RING_PROD && prod_ok) begin
        prod_r <= prod_new;
      end
      if (i_done_valid) begin
        cons_r <= cons_r + 1'b1;
      end
      if (job_fire) begin
        take_r <= take_r + 1'b1;
      end
      owned_r <= owned_nxt;
    end
  end

  // ring RAM port: write-back, then write read, then register read, then intake
  assign ring_wb      = wr_state_r == WR_RING_WB;
  assign take_open    = enable_r && !stop_r;
  assign take_req     = !job_valid_r && !take_pend_r && take_r != prod_r && take_open;
  assign ring_take_rd = take_req && !ring_wb && !ring_wr_rd && !ring_ax_rd;
  assign ring_ce      = ring_wb || ring_wr_rd || ring_ax_rd || ring_take_rd;

  always_comb begin
    ring_addr = take_r[ENTRY_W-1:0];
    if (ring_wb || ring_wr_rd) begin
      ring_addr = wr_entry;
    end else if (ring_ax_rd) begin
      ring_addr = rd_entry;
    end
  end

  always_comb begin
    ring_merged = ring_rdata;
    for (int w = 0; w < RING_WORDS; w++) begin
      if (wr_word == RING_WORD_W'(w)) begin
        ring_merged[DATA_W*w+:DATA_W] = wdata_r;
      end
    end
  end

  assign word0_merged = ring_merged[DATA_W-1:0];

  msm_ram_sp #(
      .DEPTH(RING_ENTRIES),
      .WIDTH(LINE_W)
  ) u_ring_ram (
      .i_clk  (i_clk),
      .i_ce   (ring_ce),
      .i_we   (ring_wb),
      .i_addr (ring_addr),
      .i_wdata(ring_merged),
      .o_rdata(ring_rdata)
  );

  // copy and tag of each entry, snooped from writes of the entry's first word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_copy_r <= '0;
      for (int e = 0; e < RING_ENTRIES; e++) begin
        entry_tag_r[e] <= '0;
      end
    end else if (ring_wb && wr_word == '0) begin
      entry_copy_r[wr_entry] <= word0_merged[JD_COPY_BIT];
      entry_tag_r[wr_entry]  <= word0_merged[JD_TAG_LSB+:JOB_TAG_W];
    end
  end

  // job intake
  // The offer is withdrawn while enable is low or stop is high, so no job is taken after
  // the response of the CTRL write that closed intake.
  assign o_job_valid = job_valid_r && take_open;
  assign job_fire    = o_job_valid && i_job_ready;
  assign o_job       = job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_pend_r <= 1'b0;
      job_valid_r <= 1'b0;
    end else begin
      take_pend_r <= ring_take_rd;
      if (take_pend_r) begin
        job_valid_r <= 1'b1;
      end else if (job_fire) begin
        job_valid_r <= 1'b0;
      end
    end
  end

  // the copy and tag come from the flops the in-use check reads, so the two always agree
  always_ff @(posedge i_clk) begin
    if (take_pend_r) begin
      job_r      <= job_decode(ring_rdata);
      job_r.copy <= entry_copy_r[take_r[ENTRY_W-1:0]];
      job_r.tag  <= entry_tag_r[take_r[ENTRY_W-1:0]];
    end
  end

  // job status, written at completion
  assign jstat_wdata = {entry_tag_r[cons_r[ENTRY_W-1:0]], 8'h00, i_done_err};

  msm_ram_1r1w #(
      .DEPTH(RING_ENTRIES),
      .WIDTH(JSTAT_W)
  ) u_job_status (
      .i_clk  (i_clk),
      .i_re   (rd_state_r == RD_EXEC && ar_class_r == AC_JOB_STATUS),
      .i_raddr(araddr_r[2+:ENTRY_W]),
      .o_rdata(jstat_rdata),
      .i_we   (i_done_valid),
      .i_waddr(cons_r[ENTRY_W-1:0]),
      .i_wdata(jstat_wdata)
  );

  // idle and halted, registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r   <= 1'b1;
      halted_r <= 1'b0;
    end else begin
      idle_r   <= i_units_idle && take_r == cons_r;
      halted_r <= stop_r && i_units_idle && take_r == cons_r;
    end
  end

  // map commands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_valid_r  <= 1'b0;
      map_busy_r   <= 1'b0;
      map_write_r  <= 1'b0;
      map_copy_r   <= 1'b0;
      map_table_r  <= '0;
      stage_meta_r <= '0;
    end else begin
      if (map_issue) begin
        map_valid_r <= 1'b1;
        map_busy_r  <= 1'b1;
        map_write_r <= map_cmd_value[MAP_CMD_WRITE];
        map_copy_r  <= map_cmd_value[MAP_CMD_COPY];
        map_table_r <= map_cmd_value[TABLE_W-1:0];
      end else begin
        if (o_map_cmd_valid && i_map_cmd_ready) begin
          map_valid_r <= 1'b0;
        end
        if (i_map_rsp_valid) begin
          map_busy_r <= 1'b0;
        end
      end
      if (i_map_rsp_valid && map_busy_r && !map_write_r) begin
        stage_meta_r <= i_map_rsp_meta;
      end else if (wr_exec && aw_class_r == AC_MAP_META) begin
        stage_meta_r.dim   <= wr_value[META_DIM_LSB+:DIM_W];
        stage_meta_r.count <= wr_value[META_COUNT_LSB+:RANGE_CNT_W];
      end
    end
  end

  // staging words
  assign rsp_word = i_map_rsp_word;

  always_ff @(posedge i_clk) begin
    if (i_map_rsp_valid && map_busy_r && !map_write_r) begin
      for (int w = 0; w < MAP_STAGE_WORDS; w++) begin
        stage_r[w] <= rsp_word[DATA_W*w+:DATA_W];
      end
    end else if (wr_exec && aw_class_r == AC_MAP_STAGE) begin
      stage_r[wr_stage] <= wr_value;
    end
  end

  always_comb begin
    for (int w = 0; w < MAP_STAGE_WORDS; w++) begin
      stage_word[DATA_W*w+:DATA_W] = stage_r[w];
    end
  end

  always_comb begin
    o_map_cmd          = '0;
    o_map_cmd.write    = map_write_r;
    o_map_cmd.copy     = map_copy_r;
    o_map_cmd.table_id = map_table_r;
    o_map_cmd.meta     = stage_meta_r;
    o_map_cmd.word     = map_word_t'(stage_word);
  end

  assign o_map_cmd_valid = map_valid_r;

`ifndef SYNTHESIS
  a_bvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_rvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rresp, s_axil_rdata}
  ));
  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_job_valid && !i_job_ready |=> !take_open || (o_job_valid && $stable(
      o_job
  )));
  a_job_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> enable_r && !stop_r);
  a_map_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_map_cmd_valid && !i_map_cmd_ready |=> o_map_cmd_valid && $stable(
      o_map_cmd
  ));
  a_ring_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_count <= RING_PTR_W'(RING_ENTRIES));
  a_take_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) RING_PTR_W'(take_r - cons_r) <= ring_count);
  a_done_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> take_r != cons_r);
  a_map_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_map_rsp_valid |-> map_busy_r && !map_valid_r);
  a_map_response_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) map_busy_r |-> wr_state_r == WR_MAP);
  a_refused_no_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_state_r == WR_EXEC && !wr_full |=> $stable(
      {prod_r, enable_r, stop_r, full_credit_r, stage_meta_r}
  ));
  a_ring_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_wb |-> !owned_r[wr_entry]);

  // ownership reference, walked from the consumer to the producer without subtraction
  logic [RING_ENTRIES-1:0] owned_ref;
  logic [RING_ENTRIES-1:0] owned_ref_r;
  logic [  RING_PTR_W-1:0] walk;

  always_comb begin
    owned_ref = '0;
    walk = cons_r;
    for (int k = 0; k < RING_ENTRIES; k++) begin
      if (walk != prod_r) begin
        owned_ref[walk[ENTRY_W-1:0]] = 1'b1;
        walk = walk + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_ref_r <= '0;
    end else begin
      owned_ref_r <= owned_ref;
    end
  end

  a_owned_matches_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owned_r == owned_ref_r);
  a_ring_write_refused_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_exec && aw_class_r == AC_RING |-> wr_entry_owned == owned_ref[wr_entry]);
  a_one_sreg_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sreg_wr && sreg_rd));
  a_closed_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);
`endif

endmodule
