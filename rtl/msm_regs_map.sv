module msm_regs_map
  import msm_pkg::*;
#(
    localparam int DATA_W  = AXIL_DATA_W,
    localparam int STAGE_W = $clog2(MAP_STAGE_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // register writes
    input  logic [ DATA_W-1:0] i_wr_data,
    input  logic [STAGE_W-1:0] i_wr_stage,
    input  logic               i_meta_write,
    input  logic               i_stage_write,
    input  logic               i_cmd_write,
    output logic               o_refuse,

    // register reads
    input  logic [STAGE_W-1:0] i_rd_stage,
    output logic [ DATA_W-1:0] o_meta_rdata,
    output logic [ DATA_W-1:0] o_cmd_rdata,
    output logic [ DATA_W-1:0] o_stage_rdata,

    // copies named by engine-owned ring entries
    input logic [MAP_COPIES-1:0] i_copy_used,

    // placement map commands
    output logic      o_map_cmd_valid,
    input  logic      i_map_cmd_ready,
    output map_cmd_t  o_map_cmd,
    input  logic      i_map_rsp_valid,
    input  map_meta_t i_map_rsp_meta,
    input  map_word_t i_map_rsp_word
);

  localparam int META_COUNT_LSB = 0;
  localparam int META_DIM_LSB = RANGE_CNT_W;
  localparam int META_EXP_OFFSET_LSB = META_DIM_LSB + DIM_W;

  logic                       map_valid_r;
  logic                       map_busy_r;
  logic                       map_write_r;
  logic                       map_copy_r;
  logic      [   TABLE_W-1:0] map_table_r;
  map_meta_t                  stage_meta_r;
  logic      [    DATA_W-1:0] stage_r       [MAP_STAGE_WORDS];
  logic      [MAP_WORD_W-1:0] stage_word;
  logic      [MAP_WORD_W-1:0] rsp_word;
  logic                       map_issue;
  logic                       map_refuse;
  logic                       meta_bad;
  map_word_t                  stage_ranges;
  logic      [NUM_RANGES-1:0] fmt_reserved;
  logic      [NUM_RANGES-1:0] range_valid;
  logic                       stage_bad_r;
  logic      [    DATA_W-1:0] map_cmd_value;

  // staged entry check, a valid range in format 6 or 7 refuses like bad meta
  assign meta_bad     = stage_meta_r.dim > DIM_W'(MAX_DIM) || stage_meta_r.count > RANGE_CNT_W'(NUM_RANGES);
  assign stage_ranges = map_word_t'(stage_word);

  always_comb begin
    for (int r = 0; r < NUM_RANGES; r++) begin
      fmt_reserved[r] = stage_ranges[r].fmt[2] && stage_ranges[r].fmt[1];
      range_valid[r]  = stage_meta_r.count > RANGE_CNT_W'(r);
    end
  end

  // The check is registered, so it lags the staging flops by one cycle. A
  // command write executes at least two cycles after any staging write or
  // read-back (a_stage_settled).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_bad_r <= 1'b0;
    end else begin
      stage_bad_r <= meta_bad || |(fmt_reserved & range_valid);
    end
  end

  // a write to a copy named by an engine-owned entry, or of a bad entry, is refused
  assign map_cmd_value = i_wr_data;
  assign map_refuse    = map_cmd_value[MAP_CMD_WRITE] && (stage_bad_r || i_copy_used[map_cmd_value[MAP_CMD_COPY]]);
  assign map_issue = i_cmd_write && !map_refuse;
  assign o_refuse = map_refuse;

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
      end else if (i_meta_write) begin
        stage_meta_r.exp_offset <= i_wr_data[META_EXP_OFFSET_LSB+:EXP_OFFSET_W];
        stage_meta_r.dim        <= i_wr_data[META_DIM_LSB+:DIM_W];
        stage_meta_r.count      <= i_wr_data[META_COUNT_LSB+:RANGE_CNT_W];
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
    end else if (i_stage_write) begin
      stage_r[i_wr_stage] <= i_wr_data;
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

  // register read-back
  always_comb begin
    o_meta_rdata                                    = '0;
    o_meta_rdata[META_EXP_OFFSET_LSB+:EXP_OFFSET_W] = stage_meta_r.exp_offset;
    o_meta_rdata[META_DIM_LSB+:DIM_W]               = stage_meta_r.dim;
    o_meta_rdata[META_COUNT_LSB+:RANGE_CNT_W]       = stage_meta_r.count;
  end

  always_comb begin
    o_cmd_rdata               = DATA_W'({map_write_r, map_copy_r, map_table_r});
    o_cmd_rdata[MAP_CMD_BUSY] = map_busy_r;
  end

  assign o_stage_rdata = stage_r[i_rd_stage];

`ifndef SYNTHESIS
  a_map_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_map_cmd_valid && !i_map_cmd_ready |=> o_map_cmd_valid && $stable(
      o_map_cmd
  ));
  a_map_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_map_rsp_valid |-> map_busy_r && !map_valid_r);
  a_stage_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_meta_write || i_stage_write || (i_map_rsp_valid && map_busy_r && !map_write_r) |=> !i_cmd_write);

  c_refuse_fmt :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_write && map_refuse && !i_copy_used[map_cmd_value[MAP_CMD_COPY]] && !meta_bad);
  c_commit_exp_offset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    map_issue && map_cmd_value[MAP_CMD_WRITE] && stage_meta_r.exp_offset != '0);
`endif

endmodule
