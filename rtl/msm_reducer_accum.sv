module msm_reducer_accum
  import msm_pkg::*;
#(
    localparam int SLOTS = 4,
    localparam int BANKS = 2,
    localparam int ACC_ADDR_W = 4,
    localparam int SLOT_W = PART_LANES * 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // beat sideband, one cycle ahead of the products
    input logic                  i_valid,
    input logic                  i_first,
    input logic                  i_bank,
    input logic [ACC_ADDR_W-1:0] i_addr,
    input logic [     SLOTS-1:0] i_slot_en,
    input logic                  i_last,

    // weighted values, one slot of 16 lanes each
    input logic [SLOT_W-1:0] i_value[SLOTS],

    // last write of a bag done
    output logic o_done_valid,
    output logic o_done_bank,

    // combine read port
    input  logic                  i_cmb_re,
    input  logic                  i_cmb_bank,
    input  logic [ACC_ADDR_W-1:0] i_cmb_addr [SLOTS],
    output logic [    SLOT_W-1:0] o_cmb_rdata[SLOTS],

    output logic o_idle
);

  localparam int DEPTH = 1 << ACC_ADDR_W;
  localparam int ADD_STAGES = FP_ADD_STAGES;

  typedef struct packed {
    logic                  valid;
    logic                  bank;
    logic [ACC_ADDR_W-1:0] addr;
    logic [SLOTS-1:0]      slot_en;
    logic                  last;
  } side_t;

  // read for the revisit, one cycle before the products
  logic                  rd_en;
  logic                  ram_re     [BANKS];
  logic [ACC_ADDR_W-1:0] ram_raddr  [BANKS] [SLOTS];
  logic [    SLOT_W-1:0] ram_rdata  [BANKS] [SLOTS];
  logic                  ram_we     [BANKS] [SLOTS];
  logic                  cmb_bank_r;

  assign rd_en = i_valid && !i_first;

  // product stage
  logic                   prod_valid_r;
  logic                   prod_first_r;
  logic                   prod_bank_r;
  side_t                  prod_side;
  logic  [ACC_ADDR_W-1:0] prod_addr_r;
  logic  [     SLOTS-1:0] prod_slot_en_r;
  logic                   prod_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    prod_first_r   <= i_first;
    prod_bank_r    <= i_bank;
    prod_addr_r    <= i_addr;
    prod_slot_en_r <= i_slot_en;
    prod_last_r    <= i_last;
  end

  assign prod_side = '{
          valid: prod_valid_r,
          bank: prod_bank_r,
          addr: prod_addr_r,
          slot_en: prod_slot_en_r,
          last: prod_last_r
      };

  // adder pipeline sideband
  side_t side_r[ADD_STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < ADD_STAGES; stage++) begin
        side_r[stage].valid <= 1'b0;
      end
    end else begin
      side_r[0].valid <= prod_side.valid;
      for (int stage = 1; stage < ADD_STAGES; stage++) begin
        side_r[stage].valid <= side_r[stage-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    side_r[0].bank    <= prod_side.bank;
    side_r[0].addr    <= prod_side.addr;
    side_r[0].slot_en <= prod_side.slot_en;
    side_r[0].last    <= prod_side.last;
    for (int stage = 1; stage < ADD_STAGES; stage++) begin
      side_r[stage].bank    <= side_r[stage-1].bank;
      side_r[stage].addr    <= side_r[stage-1].addr;
      side_r[stage].slot_en <= side_r[stage-1].slot_en;
      side_r[stage].last    <= side_r[stage-1].last;
    end
  end

  side_t wr_side;
  assign wr_side = side_r[ADD_STAGES-1];

  // per slot: bypass, operand select, adders, write back
  logic [SLOT_W-1:0] sum          [SLOTS];
  logic              bypass_hit_r [SLOTS];
  logic [SLOT_W-1:0] bypass_data_r[SLOTS];

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic [SLOT_W-1:0] operand;

    // A write in the cycle of the read returns the old word, so the sum is
    // caught here and used in place of the RAM data one cycle later.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bypass_hit_r[slot] <= 1'b0;
      end else begin
        bypass_hit_r[slot] <= rd_en && wr_side.valid && wr_side.slot_en[slot]
            && wr_side.bank == i_bank && wr_side.addr == i_addr;
      end
    end

    always_ff @(posedge i_clk) begin
      bypass_data_r[slot] <= sum[slot];
    end

    always_comb begin
      if (prod_first_r) begin
        operand = '0;
      end else if (bypass_hit_r[slot]) begin
        operand = bypass_data_r[slot];
      end else begin
        operand = ram_rdata[prod_bank_r][slot];
      end
    end

    for (genvar lane = 0; lane < PART_LANES; lane++) begin : g_lane
      msm_fp32_add u_add (
          .i_clk(i_clk),
          .i_en (1'b1),
          .i_a  (operand[lane*32+:32]),
          .i_b  (i_value[slot][lane*32+:32]),
          .o_sum(sum[slot][lane*32+:32])
      );
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign ram_we[bank][slot] = wr_side.valid && wr_side.slot_en[slot]
          && wr_side.bank == 1'(bank);
      assign ram_raddr[bank][slot] = i_cmb_re && i_cmb_bank == 1'(bank) ? i_cmb_addr[slot] : i_addr;

      msm_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(SLOT_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_re   (ram_re[bank]),
          .i_raddr(ram_raddr[bank][slot]),
          .o_rdata(ram_rdata[bank][slot]),
          .i_we   (ram_we[bank][slot]),
          .i_waddr(wr_side.addr),
          .i_wdata(sum[slot])
      );
    end

    assign o_cmb_rdata[slot] = ram_rdata[cmb_bank_r][slot];
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_re
    assign ram_re[bank] = (rd_en && i_bank == 1'(bank)) || (i_cmb_re && i_cmb_bank == 1'(bank));
  end

  always_ff @(posedge i_clk) begin
    if (i_cmb_re) begin
      cmb_bank_r <= i_cmb_bank;
    end
  end

  // bag finished
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid <= 1'b0;
    end else begin
      o_done_valid <= wr_side.valid && wr_side.last;
    end
  end

  always_ff @(posedge i_clk) begin
    o_done_bank <= wr_side.bank;
  end

  always_comb begin
    o_idle = !prod_valid_r;
    for (int stage = 0; stage < ADD_STAGES; stage++) begin
      o_idle = o_idle && !side_r[stage].valid;
    end
  end

`ifndef SYNTHESIS
  a_read_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rd_en && i_cmb_re && i_bank == i_cmb_bank));
  a_no_done_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmb_re |-> !(wr_side.valid && wr_side.bank == i_cmb_bank));
`endif

endmodule
