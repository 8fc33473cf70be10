module msm_placement
  import msm_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_cmd_valid,
    output logic                    o_cmd_ready,
    input  map_cmd_t                i_cmd,
    output logic                    o_rsp_valid,
    output map_meta_t               o_rsp_meta,
    output map_word_t               o_rsp_word,
    input  logic                    i_req_valid,
    output logic                    o_req_ready,
    input  logic                    i_req_copy,
    input  logic      [TABLE_W-1:0] i_req_table,
    output logic                    o_lkp_valid,
    output map_meta_t               o_lkp_meta,
    output map_word_t               o_lkp_word
);

  localparam int ENTRIES = MAP_COPIES * NUM_TABLES;
  localparam int ENTRY_W = $clog2(ENTRIES);

  typedef enum logic [1:0] {
    OP_NONE   = 2'd0,
    OP_LOOKUP = 2'd1,
    OP_CMD_RD = 2'd2,
    OP_CMD_WR = 2'd3
  } op_e;

  logic                    ready_r;
  logic                    cmd_turn_r;
  logic                    cmd_fire;
  logic                    req_fire;
  logic      [ENTRY_W-1:0] entry;
  op_e                     op;

  map_meta_t               meta_r     [ENTRIES];
  map_word_t               ram_rdata;

  op_e                     op_s1_r;
  map_meta_t               meta_s1_r;
  op_e                     op_s2_r;
  map_meta_t               meta_s2_r;
  map_word_t               word_s2_r;

  // ports stay closed until the first cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  // A command takes the port in the cycle after it is offered, and lookups
  // wait in that cycle only, so neither ready depends on a valid.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_turn_r <= 1'b0;
    end else begin
      cmd_turn_r <= i_cmd_valid && !cmd_fire;
    end
  end

  assign o_cmd_ready = ready_r && cmd_turn_r;
  assign o_req_ready = ready_r && !cmd_turn_r;
  assign cmd_fire    = i_cmd_valid && o_cmd_ready;
  assign req_fire    = i_req_valid && o_req_ready;

  always_comb begin
    op    = OP_NONE;
    entry = {i_req_copy, i_req_table};
    if (cmd_fire) begin
      op    = i_cmd.write ? OP_CMD_WR : OP_CMD_RD;
      entry = {i_cmd.copy, i_cmd.table_id};
    end else if (req_fire) begin
      op = OP_LOOKUP;
    end
  end

  // range words, address {copy, table}
  msm_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH(MAP_WORD_W)
  ) u_word_ram (
      .i_clk  (i_clk),
      .i_ce   (op != OP_NONE),
      .i_we   (op == OP_CMD_WR),
      .i_addr (entry),
      .i_wdata(i_cmd.word),
      .o_rdata(ram_rdata)
  );

  // table meta, cleared by reset so an unwritten table reads as not configured
  for (genvar e = 0; e < ENTRIES; e++) begin : g_meta
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        meta_r[e] <= '0;
      end else if (op == OP_CMD_WR && entry == ENTRY_W'(e)) begin
        meta_r[e] <= i_cmd.meta;
      end
    end
  end

  // two-stage read pipeline shared by lookups and command reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_s1_r <= OP_NONE;
      op_s2_r <= OP_NONE;
    end else begin
      op_s1_r <= op;
      op_s2_r <= op_s1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    meta_s1_r <= op == OP_CMD_WR ? i_cmd.meta : meta_r[entry];
    meta_s2_r <= meta_s1_r;
    if (op_s1_r == OP_LOOKUP || op_s1_r == OP_CMD_RD) begin
      word_s2_r <= ram_rdata;
    end
  end

  assign o_lkp_valid = op_s2_r == OP_LOOKUP;
  assign o_lkp_meta  = meta_s2_r;
  assign o_lkp_word  = word_s2_r;
  assign o_rsp_valid = op_s2_r == OP_CMD_RD || op_s2_r == OP_CMD_WR;
  assign o_rsp_meta  = meta_s2_r;
  assign o_rsp_word  = word_s2_r;

`ifndef SYNTHESIS
  a_one_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cmd_fire && req_fire));
  a_lookup_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_fire |-> ##2 o_lkp_valid);
  a_lookup_only_after_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lkp_valid |-> $past(req_fire, 2));
  a_cmd_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_fire |-> ##2 o_rsp_valid);
  a_cmd_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid && !o_cmd_ready |=> cmd_fire);
  a_req_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      {i_req_copy, i_req_table}
  ));
  a_cmd_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd
  ));
  a_closed_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_cmd_ready && !o_req_ready);
`endif

endmodule
