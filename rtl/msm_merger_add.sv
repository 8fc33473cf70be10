module msm_merger_add
  import msm_pkg::*;
#(
    parameter int SLOTS = BAG_SLOTS,
    localparam int BANKS = 4,
    localparam int BANK_W = 2,
    localparam int WORD_ADDR_W = $clog2(SLOTS * PART_BEATS / BANKS),
    localparam int WORD_W = PART_LANES * 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // second partial of a beat, its read issued this cycle
    input logic                   i_valid,
    input logic                   i_on,
    input logic [     BANK_W-1:0] i_bank,
    input logic [WORD_ADDR_W-1:0] i_addr,
    input logic [     WORD_W-1:0] i_data,

    // stored first partial, one cycle later
    input logic [WORD_W-1:0] i_rdata[BANKS],

    // write back of the sum
    output logic                   o_wb_valid,
    output logic [     BANK_W-1:0] o_wb_bank,
    output logic [WORD_ADDR_W-1:0] o_wb_addr,
    output logic [     WORD_W-1:0] o_wb_data,

    output logic o_idle
);

  localparam int ADD_STAGES = FP_ADD_STAGES;

  // read data stage
  logic                   read_valid_r;
  logic                   read_on_r;
  logic [     BANK_W-1:0] read_bank_r;
  logic [WORD_ADDR_W-1:0] read_addr_r;
  logic [     WORD_W-1:0] read_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    read_on_r   <= i_on;
    read_bank_r <= i_bank;
    read_addr_r <= i_addr;
    read_data_r <= i_data;
  end

  // operands, on-chip partial first
  logic                   op_valid_r;
  logic [     BANK_W-1:0] op_bank_r;
  logic [WORD_ADDR_W-1:0] op_addr_r;
  logic [     WORD_W-1:0] op_on_r;
  logic [     WORD_W-1:0] op_off_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
    end else begin
      op_valid_r <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    op_bank_r <= read_bank_r;
    op_addr_r <= read_addr_r;
    op_on_r   <= read_on_r ? read_data_r : i_rdata[read_bank_r];
    op_off_r  <= read_on_r ? i_rdata[read_bank_r] : read_data_r;
  end

  for (genvar lane = 0; lane < PART_LANES; lane++) begin : g_lane
    msm_fp32_add u_add (
        .i_clk(i_clk),
        .i_en (1'b1),
        .i_a  (op_on_r[lane*32+:32]),
        .i_b  (op_off_r[lane*32+:32]),
        .o_sum(o_wb_data[lane*32+:32])
    );
  end

  logic                   sum_valid_r[ADD_STAGES];
  logic [     BANK_W-1:0] sum_bank_r [ADD_STAGES];
  logic [WORD_ADDR_W-1:0] sum_addr_r [ADD_STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < ADD_STAGES; stage++) begin
        sum_valid_r[stage] <= 1'b0;
      end
    end else begin
      sum_valid_r[0] <= op_valid_r;
      for (int stage = 1; stage < ADD_STAGES; stage++) begin
        sum_valid_r[stage] <= sum_valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sum_bank_r[0] <= op_bank_r;
    sum_addr_r[0] <= op_addr_r;
    for (int stage = 1; stage < ADD_STAGES; stage++) begin
      sum_bank_r[stage] <= sum_bank_r[stage-1];
      sum_addr_r[stage] <= sum_addr_r[stage-1];
    end
  end

  assign o_wb_valid = sum_valid_r[ADD_STAGES-1];
  assign o_wb_bank  = sum_bank_r[ADD_STAGES-1];
  assign o_wb_addr  = sum_addr_r[ADD_STAGES-1];

  always_comb begin
    o_idle = !read_valid_r && !op_valid_r;
    for (int stage = 0; stage < ADD_STAGES; stage++) begin
      o_idle = o_idle && !sum_valid_r[stage];
    end
  end

`ifndef SYNTHESIS
  // one sum in flight per write-back slot, so a write back never collides
  a_one_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_valid |-> $past(
      i_valid, ADD_STAGES + 2
  ));
`endif

endmodule
