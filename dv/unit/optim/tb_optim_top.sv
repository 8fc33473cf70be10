module tb_optim_top
  import msm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                   i_upd_valid,
    output logic                   o_upd_ready,
    input  logic [            1:0] i_upd_kind,
    input  logic [  JOB_TAG_W-1:0] i_upd_tag,
    input  logic                   i_upd_optim,
    input  logic [           31:0] i_upd_lr,
    input  logic [           31:0] i_upd_eps,
    input  logic [ BAG_SLOT_W-1:0] i_upd_bag,
    input  logic [    TABLE_W-1:0] i_upd_table,
    input  logic [     UNIQ_W-1:0] i_upd_uniq,
    input  logic                   i_upd_tier,
    input  logic [            1:0] i_upd_fmt,
    input  logic [      DIM_W-1:0] i_upd_dim,
    input  logic [LINE_ADDR_W-1:0] i_upd_line,
    input  logic [ROW_LINES_W-1:0] i_upd_lines,
    input  logic [LINE_ADDR_W-1:0] i_upd_state_line,
    input  logic [            3:0] i_upd_state_word,

    input  logic                   i_on_tb_valid,
    output logic                   o_on_tb_ready,
    input  logic [ BAG_SLOT_W-1:0] i_on_tb_bag,
    input  logic [            1:0] i_on_tb_fmt,
    input  logic [RBEAT_IDX_W-1:0] i_on_tb_beat,
    input  logic                   i_on_tb_last,
    input  logic                   i_on_tb_poison,
    input  logic [   LANES*32-1:0] i_on_tb_data,

    input  logic                   i_off_tb_valid,
    output logic                   o_off_tb_ready,
    input  logic [ BAG_SLOT_W-1:0] i_off_tb_bag,
    input  logic                   i_off_tb_state,
    input  logic [            1:0] i_off_tb_fmt,
    input  logic [RBEAT_IDX_W-1:0] i_off_tb_beat,
    input  logic                   i_off_tb_last,
    input  logic                   i_off_tb_poison,
    input  logic [   LANES*32-1:0] i_off_tb_data,

    input  logic                     i_gb_valid,
    output logic                     o_gb_ready,
    input  logic [   BAG_SLOT_W-1:0] i_gb_bag,
    input  logic [  PBEAT_IDX_W-1:0] i_gb_beat,
    input  logic                     i_gb_last,
    input  logic [        ERR_W-1:0] i_gb_err,
    input  logic [PART_LANES*32-1:0] i_gb_data,

    output logic                   o_wr_valid,
    input  logic                   i_wr_ready,
    output logic                   o_wr_port,
    output logic                   o_wr_first,
    output logic                   o_wr_last,
    output logic [LINE_ADDR_W-1:0] o_wr_line,
    output logic [ROW_LINES_W-1:0] o_wr_beats,
    output logic [  WR_INFO_W-1:0] o_wr_info,
    output logic [ AXI_STRB_W-1:0] o_wr_strb,
    output logic [     LINE_W-1:0] o_wr_data,
    input  logic [  TBL_PORTS-1:0] i_wr_done,
    input  logic [  TBL_PORTS-1:0] i_wr_err,
    input  logic [  WR_INFO_W-1:0] i_wr_info0,
    input  logic [  WR_INFO_W-1:0] i_wr_info1,

    output logic                   o_tw_valid,
    input  logic                   i_tw_ready,
    output logic [LINE_ADDR_W-1:0] o_tw_line,
    output logic [ AXI_STRB_W-1:0] o_tw_strb,
    output logic [     LINE_W-1:0] o_tw_data,
    input  logic                   i_tw_done,

    output logic                 o_bwd_done_valid,
    output logic [    ERR_W-1:0] o_bwd_done_err,
    output logic                 o_log_valid,
    output logic [JOB_TAG_W-1:0] o_log_tag,
    output logic [  BATCH_W-1:0] o_log_sample,
    output logic [  TABLE_W-1:0] o_log_table,
    output logic [    ERR_W-1:0] o_log_cause,
    output logic                 o_row_updated,
    output logic                 o_skip,
    output logic                 o_idle,

    output logic [31:0] o_arb_conflicts,
    output logic [31:0] o_arb_errors
);

  upd_t                    upd;
  tbeat_t                  on_tb;
  tbeat_t                  off_tb;
  gbeat_t                  gb;
  wbeat_t                  wr;
  twrite_t                 tw;
  err_t                    done_err;
  errlog_t                 log;
  logic    [WR_INFO_W-1:0] wr_info  [TBL_PORTS];

  always_comb begin
    upd            = '0;
    upd.kind       = upd_kind_e'(i_upd_kind);
    upd.tag        = i_upd_tag;
    upd.optim      = optim_e'(i_upd_optim);
    upd.lr         = i_upd_lr;
    upd.eps        = i_upd_eps;
    upd.bag        = i_upd_bag;
    upd.table_id   = i_upd_table;
    upd.uniq       = i_upd_uniq;
    upd.tier       = tier_e'(i_upd_tier);
    upd.fmt        = fmt_e'(i_upd_fmt);
    upd.dim        = i_upd_dim;
    upd.line       = i_upd_line;
    upd.lines      = i_upd_lines;
    upd.state_line = i_upd_state_line;
    upd.state_word = i_upd_state_word;
  end

  assign on_tb = '{
          bag: i_on_tb_bag,
          state: 1'b0,
          fmt: fmt_e'(i_on_tb_fmt),
          beat: i_on_tb_beat,
          beat_last: i_on_tb_last,
          poison: i_on_tb_poison,
          data: i_on_tb_data
      };
  assign off_tb = '{
          bag: i_off_tb_bag,
          state: i_off_tb_state,
          fmt: fmt_e'(i_off_tb_fmt),
          beat: i_off_tb_beat,
          beat_last: i_off_tb_last,
          poison: i_off_tb_poison,
          data: i_off_tb_data
      };
  assign gb = '{
          bag: i_gb_bag,
          beat: i_gb_beat,
          beat_last: i_gb_last,
          err: err_t'(i_gb_err),
          data: i_gb_data
      };
  assign wr_info[0] = i_wr_info0;
  assign wr_info[1] = i_wr_info1;

  msm_optim u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_upd_valid     (i_upd_valid),
      .o_upd_ready     (o_upd_ready),
      .i_upd           (upd),
      .i_on_tb_valid   (i_on_tb_valid),
      .o_on_tb_ready   (o_on_tb_ready),
      .i_on_tb         (on_tb),
      .i_off_tb_valid  (i_off_tb_valid),
      .o_off_tb_ready  (o_off_tb_ready),
      .i_off_tb        (off_tb),
      .i_gb_valid      (i_gb_valid),
      .o_gb_ready      (o_gb_ready),
      .i_gb            (gb),
      .o_wr_valid      (o_wr_valid),
      .i_wr_ready      (i_wr_ready),
      .o_wr            (wr),
      .i_wr_done       (i_wr_done),
      .i_wr_err        (i_wr_err),
      .i_wr_info       (wr_info),
      .o_tw_valid      (o_tw_valid),
      .i_tw_ready      (i_tw_ready),
      .o_tw            (tw),
      .i_tw_done       (i_tw_done),
      .o_bwd_done_valid(o_bwd_done_valid),
      .o_bwd_done_err  (done_err),
      .o_log_valid     (o_log_valid),
      .o_log           (log),
      .o_row_updated   (o_row_updated),
      .o_skip          (o_skip),
      .o_idle          (o_idle)
  );

  // staging arbitration, seen behind the input slices
  tb_optim_arb u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rec_valid(u_dut.u_stage.i_rec_valid),
      .i_rec_ready(u_dut.u_stage.o_rec_ready),
      .i_rec_bag  (u_dut.u_stage.i_rec.bag),
      .i_retire   (u_dut.u_stage.i_retire),
      .i_on_valid (u_dut.u_stage.i_on_tb_valid),
      .i_on_ready (u_dut.u_stage.o_on_tb_ready),
      .i_on_bag   (u_dut.u_stage.i_on_tb.bag),
      .i_on_last  (u_dut.u_stage.i_on_tb.beat_last),
      .i_off_valid(u_dut.u_stage.i_off_tb_valid),
      .i_off_ready(u_dut.u_stage.o_off_tb_ready),
      .i_off_bag  (u_dut.u_stage.i_off_tb.bag),
      .i_off_state(u_dut.u_stage.i_off_tb.state),
      .i_off_last (u_dut.u_stage.i_off_tb.beat_last),
      .o_conflicts(o_arb_conflicts),
      .o_errors   (o_arb_errors)
  );

  assign o_wr_port      = wr.port;
  assign o_wr_first     = wr.first;
  assign o_wr_last      = wr.last;
  assign o_wr_line      = wr.line;
  assign o_wr_beats     = wr.beats;
  assign o_wr_info      = wr.info;
  assign o_wr_strb      = wr.strb;
  assign o_wr_data      = wr.data;
  assign o_tw_line      = tw.line;
  assign o_tw_strb      = tw.strb;
  assign o_tw_data      = tw.data;
  assign o_bwd_done_err = done_err;
  assign o_log_tag      = log.tag;
  assign o_log_sample   = log.sample;
  assign o_log_table    = log.table_id;
  assign o_log_cause    = log.cause;

endmodule
