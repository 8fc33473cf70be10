module msm_rde_ids #(
    parameter  int IDS  = 4,
    localparam int ID_W = $clog2(IDS)
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_alloc,
    input  logic            i_ret_valid,
    input  logic [ID_W-1:0] i_ret_id,
    output logic            o_init_done,
    output logic            o_free_valid,
    output logic [ID_W-1:0] o_free_id,
    output logic            o_home
);

  localparam int FREE_CNT_W = $clog2(IDS + 3) + 1;

  logic                  init_done_r;
  logic [      ID_W-1:0] init_id_r;
  logic                  free_push;
  logic [      ID_W-1:0] free_push_id;
  logic                  free_push_ready;
  logic [FREE_CNT_W-1:0] free_count;

  // free list, filled by a counter after reset
  assign free_push    = !init_done_r || i_ret_valid;
  assign free_push_id = init_done_r ? i_ret_id : init_id_r;

  msm_fifo #(
      .WIDTH(ID_W),
      .DEPTH(IDS)
  ) u_free (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(free_push),
      .o_push_ready(free_push_ready),
      .i_push_data (free_push_id),
      .o_pop_valid (o_free_valid),
      .i_pop_ready (i_alloc),
      .o_pop_data  (o_free_id),
      .o_count     (free_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_id_r   <= '0;
    end else if (!init_done_r) begin
      init_id_r <= init_id_r + 1'b1;
      if (init_id_r == ID_W'(IDS - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // no id is handed out while the list fills, so none can be out then
  assign o_home = !init_done_r || free_count == FREE_CNT_W'(IDS);

`ifndef SYNTHESIS
  logic [       IDS-1:0] outstanding_r;
  logic [FREE_CNT_W-1:0] outstanding_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      if (i_ret_valid) begin
        outstanding_r[i_ret_id] <= 1'b0;
      end
      if (i_alloc) begin
        outstanding_r[o_free_id] <= 1'b1;
      end
    end
  end

  always_comb begin
    outstanding_count = '0;
    for (int id = 0; id < IDS; id++) begin
      outstanding_count += FREE_CNT_W'(outstanding_r[id]);
    end
  end

  a_alloc_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> init_done_r && o_free_valid);
  a_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !outstanding_r[o_free_id]);
  a_id_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ret_valid |-> outstanding_r[i_ret_id]);
  a_id_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ret_valid |-> free_push && free_push_ready && free_push_id == i_ret_id);
  a_free_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_push |-> free_push_ready);
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_done_r |-> free_count + outstanding_count == FREE_CNT_W'(IDS));
`endif

endmodule
