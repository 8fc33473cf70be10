module msm_fe_pl_select
  import msm_pkg::*;
#(
    parameter int PL_LAT = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // table checks of the job intake
    input  logic               i_chk_valid,
    output logic               o_chk_ready,
    input  logic               i_chk_copy,
    input  logic [TABLE_W-1:0] i_chk_table,
    output logic               o_chk_rsp_valid,

    // backward walk
    input  logic               i_bwd_valid,
    output logic               o_bwd_ready,
    input  logic               i_bwd_copy,
    input  logic [TABLE_W-1:0] i_bwd_table,
    output logic               o_bwd_rsp_valid,

    // forward classification
    input  logic               i_cls_valid,
    output logic               o_cls_ready,
    input  logic               i_cls_copy,
    input  logic [TABLE_W-1:0] i_cls_table,
    output logic               o_cls_rsp_valid,

    // placement lookup
    output logic               o_pl_req_valid,
    input  logic               i_pl_req_ready,
    output logic               o_pl_req_copy,
    output logic [TABLE_W-1:0] o_pl_req_table,
    input  logic               i_pl_rsp_valid
);

  typedef enum logic [1:0] {
    PL_CHK,
    PL_BWD,
    PL_CLS
  } pl_owner_e;

  pl_owner_e pl_sel;
  logic      pl_lock_r;
  pl_owner_e pl_lock_sel_r;
  logic      pl_owner_valid_r[PL_LAT];
  pl_owner_e pl_owner_r      [PL_LAT];

  // table checks first, then the backward walk; a request once offered stays offered
  always_comb begin
    if (pl_lock_r) begin
      pl_sel = pl_lock_sel_r;
    end else if (i_chk_valid) begin
      pl_sel = PL_CHK;
    end else if (i_bwd_valid) begin
      pl_sel = PL_BWD;
    end else begin
      pl_sel = PL_CLS;
    end
    unique case (pl_sel)
      PL_CHK: begin
        o_pl_req_valid = i_chk_valid;
        o_pl_req_copy  = i_chk_copy;
        o_pl_req_table = i_chk_table;
      end
      PL_BWD: begin
        o_pl_req_valid = i_bwd_valid;
        o_pl_req_copy  = i_bwd_copy;
        o_pl_req_table = i_bwd_table;
      end
      default: begin
        o_pl_req_valid = i_cls_valid;
        o_pl_req_copy  = i_cls_copy;
        o_pl_req_table = i_cls_table;
      end
    endcase
  end

  assign o_chk_ready = pl_sel == PL_CHK && i_pl_req_ready;
  assign o_bwd_ready = pl_sel == PL_BWD && i_pl_req_ready;
  assign o_cls_ready = pl_sel == PL_CLS && i_pl_req_ready;

  // owner of each lookup in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pl_lock_r <= 1'b0;
      for (int k = 0; k < PL_LAT; k++) begin
        pl_owner_valid_r[k] <= 1'b0;
      end
    end else begin
      pl_lock_r           <= o_pl_req_valid && !i_pl_req_ready;
      pl_owner_valid_r[0] <= o_pl_req_valid && i_pl_req_ready;
      for (int k = 1; k < PL_LAT; k++) begin
        pl_owner_valid_r[k] <= pl_owner_valid_r[k-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pl_lock_sel_r <= pl_sel;
    pl_owner_r[0] <= pl_sel;
    for (int k = 1; k < PL_LAT; k++) begin
      pl_owner_r[k] <= pl_owner_r[k-1];
    end
  end

  assign o_chk_rsp_valid = i_pl_rsp_valid && pl_owner_r[PL_LAT-1] == PL_CHK;
  assign o_bwd_rsp_valid = i_pl_rsp_valid && pl_owner_r[PL_LAT-1] == PL_BWD;
  assign o_cls_rsp_valid = i_pl_rsp_valid && pl_owner_r[PL_LAT-1] == PL_CLS;

`ifndef SYNTHESIS
  a_pl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pl_req_valid && !i_pl_req_ready |=> o_pl_req_valid && $stable(
      {o_pl_req_copy, o_pl_req_table}
  ));
  a_pl_rsp_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pl_rsp_valid == pl_owner_valid_r[PL_LAT-1]);
`endif

endmodule
