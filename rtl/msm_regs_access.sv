module msm_regs_access
  import msm_pkg::*;
#(
    parameter int LANDING_BYTES = LANDING_BYTES_FULL,
    parameter int IDLE_UNITS = 10,
    localparam int DATA_W = AXIL_DATA_W,
    localparam int ENTRY_W = $clog2(RING_ENTRIES),
    localparam int RING_WORD_W = $clog2(LINE_W / AXIL_DATA_W),
    localparam int STAGE_W = $clog2(MAP_STAGE_WORDS)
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

    // control and status registers
    output cfg_t o_cfg,
    input logic [IDLE_UNITS-1:0] i_units_idle,

    // job ring writes
    output logic [     DATA_W-1:0] o_wr_data,
    output logic [    ENTRY_W-1:0] o_wr_entry,
    output logic [RING_WORD_W-1:0] o_wr_word,
    output logic                   o_prod_write,
    input  logic                   i_prod_ok,
    output logic                   o_entry_write,
    input  logic                   i_entry_owned,
    output logic                   o_ring_wr_rd,
    output logic                   o_ring_wb,

    // job ring reads
    output logic                   o_ring_rd,
    output logic [    ENTRY_W-1:0] o_rd_entry,
    output logic [RING_WORD_W-1:0] o_rd_word,
    input  logic [     DATA_W-1:0] i_ring_rdata,
    output logic                   o_status_rd,
    output logic [    ENTRY_W-1:0] o_status_entry,
    input  logic [     DATA_W-1:0] i_status_rdata,
    input  logic [ RING_PTR_W-1:0] i_prod,
    input  logic [ RING_PTR_W-1:0] i_cons,
    input  logic                   i_drained,

    // map staging and commands
    output logic               o_meta_write,
    output logic               o_stage_write,
    output logic               o_cmd_write,
    output logic [STAGE_W-1:0] o_wr_stage,
    input  logic               i_map_refuse,
    input  logic               i_map_rsp_valid,
    output logic [STAGE_W-1:0] o_rd_stage,
    input  logic [ DATA_W-1:0] i_meta_rdata,
    input  logic [ DATA_W-1:0] i_cmd_rdata,
    input  logic [ DATA_W-1:0] i_stage_rdata,

    // status window
    output sreg_req_t o_sreg_req,
    input  sreg_rsp_t i_sreg_rsp
);

  localparam int LANDING_LINES = LANDING_BYTES / LINE_BYTES;
  localparam int WINDOW_W = LND_LINE_W + 1;
  localparam int OFFSET_W = 12;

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
  wr_state_e                  wr_state_r;
  wr_state_e                  wr_state_nxt;
  logic                       awready_r;
  logic                       wready_r;
  logic                       aw_held_r;
  logic                       w_held_r;
  logic                       aw_held_nxt;
  logic                       w_held_nxt;
  logic                       aw_fire;
  logic                       w_fire;
  logic                       b_fire;
  logic        [OFFSET_W-1:2] awaddr_r;
  addr_class_e                aw_class_r;
  logic        [  DATA_W-1:0] wdata_r;
  logic        [         3:0] wstrb_r;
  logic                       bvalid_r;
  logic        [         1:0] bresp_r;
  logic        [         1:0] bresp_nxt;
  logic                       wr_full;
  logic                       wr_exec;
  logic        [  DATA_W-1:0] wr_value;

  // read channel
  rd_state_e                  rd_state_r;
  rd_state_e                  rd_state_nxt;
  logic                       arready_r;
  logic                       ar_fire;
  logic                       r_fire;
  logic        [OFFSET_W-1:2] araddr_r;
  addr_class_e                ar_class_r;
  logic                       rvalid_r;
  logic        [         1:0] rresp_r;
  logic        [  DATA_W-1:0] rdata_r;
  logic        [  DATA_W-1:0] reg_rdata;

  // control registers
  logic                       enable_r;
  logic                       stop_r;
  logic                       full_credit_r;
  logic        [WINDOW_W-1:0] merge_window_r;
  logic        [WINDOW_W-1:0] sched_margin_r;
  logic                       idle_r;
  logic                       halted_r;
  logic                       units_idle;

  // ring RAM requests
  logic                       ring_wb;
  logic                       ring_wr_rd;
  logic                       ring_ax_rd;

  // status window
  logic                       sreg_wr;
  logic                       sreg_rd;

  // write channel handshakes, gated so that the port is closed from the first cycle of reset
  assign s_axil_awready = awready_r && i_rst_n;
  assign s_axil_wready = wready_r && i_rst_n;
  assign s_axil_bvalid = bvalid_r && i_rst_n;
  assign s_axil_bresp = bresp_r;
  assign aw_fire = s_axil_awvalid && awready_r;
  assign w_fire = s_axil_wvalid && wready_r;
  assign b_fire = bvalid_r && s_axil_bready;

  // every write carries all four strobes; anything else is refused unchanged
  assign wr_full = wstrb_r == 4'hF;
  assign wr_exec = wr_state_r == WR_EXEC && wr_full;
  assign wr_value = wdata_r;

  // write decode
  assign o_wr_data = wr_value;
  assign o_wr_entry = awaddr_r[6+:ENTRY_W];
  assign o_wr_word = awaddr_r[2+:RING_WORD_W];
  assign o_wr_stage = awaddr_r[2+:STAGE_W];
  assign o_prod_write = wr_exec && aw_class_r == AC_RING_PROD;
  assign o_entry_write = wr_exec && aw_class_r == AC_RING;
  assign o_meta_write = wr_exec && aw_class_r == AC_MAP_META;
  assign o_stage_write = wr_exec && aw_class_r == AC_MAP_STAGE;
  assign o_cmd_write = wr_exec && aw_class_r == AC_MAP_CMD;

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
          AC_RING_PROD: bresp_nxt = i_prod_ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
          AC_MAP_CMD: begin
            if (i_map_refuse) begin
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
            if (i_entry_owned) begin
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

  // read decode
  assign o_rd_entry     = araddr_r[6+:ENTRY_W];
  assign o_rd_word      = araddr_r[2+:RING_WORD_W];
  assign o_rd_stage     = araddr_r[2+:STAGE_W];
  assign o_status_entry = araddr_r[2+:ENTRY_W];
  assign o_status_rd    = rd_state_r == RD_EXEC && ar_class_r == AC_JOB_STATUS;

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
      AC_RING_PROD:    reg_rdata = DATA_W'(i_prod);
      AC_RING_CONS:    reg_rdata = DATA_W'(i_cons);
      AC_MERGE_WINDOW: reg_rdata = DATA_W'(merge_window_r);
      AC_SCHED_MARGIN: reg_rdata = DATA_W'(sched_margin_r);
      AC_MAP_META:     reg_rdata = i_meta_rdata;
      AC_MAP_CMD:      reg_rdata = i_cmd_rdata;
      AC_MAP_STAGE:    reg_rdata = i_stage_rdata;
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
            rdata_r <= i_ring_rdata;
          end else begin
            rdata_r <= i_status_rdata;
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

  // ring RAM requests
  assign ring_wb      = wr_state_r == WR_RING_WB;
  assign o_ring_wb    = ring_wb;
  assign o_ring_wr_rd = ring_wr_rd;
  assign o_ring_rd    = ring_ax_rd;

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

  // idle and halted, registered
  assign units_idle = &i_units_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r   <= 1'b1;
      halted_r <= 1'b0;
    end else begin
      idle_r   <= units_idle && i_drained;
      halted_r <= stop_r && units_idle && i_drained;
    end
  end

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
  a_map_response_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_rdata[MAP_CMD_BUSY] |-> wr_state_r == WR_MAP);
  a_refused_no_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_state_r == WR_EXEC && !wr_full |=> $stable(
      {i_prod, enable_r, stop_r, full_credit_r, i_meta_rdata}
  ));
  a_one_sreg_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sreg_wr && sreg_rd));
  a_closed_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);
`endif

endmodule
