module tb_optim_arb
  import msm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // staging's record port and retirement
    input logic                  i_rec_valid,
    input logic                  i_rec_ready,
    input logic [BAG_SLOT_W-1:0] i_rec_bag,
    input logic                  i_retire,

    // both target streams after the input slices
    input logic                  i_on_valid,
    input logic                  i_on_ready,
    input logic [BAG_SLOT_W-1:0] i_on_bag,
    input logic                  i_on_last,
    input logic                  i_off_valid,
    input logic                  i_off_ready,
    input logic [BAG_SLOT_W-1:0] i_off_bag,
    input logic                  i_off_state,
    input logic                  i_off_last,

    output logic [31:0] o_conflicts,
    output logic [31:0] o_errors
);

  localparam int SLOTS = 1 << BAG_SLOT_W;

  // bags in the window, in the order the records arrived
  logic [BAG_SLOT_W-1:0] order       [$];
  logic [     SLOTS-1:0] staged_r;
  logic [     SLOTS-1:0] target_done_r;
  logic                  expect_off_r;

  // counts run across resets, so they start from zero here
  logic [          31:0] conflicts_r = '0;
  logic [          31:0] errors_r = '0;

  logic                  on_admit;
  logic                  off_admit;
  logic                  on_take;
  logic                  off_take;
  logic                  conflict;

  assign on_admit = i_on_valid && staged_r[i_on_bag] && !target_done_r[i_on_bag];
  assign off_admit = i_off_valid && !i_off_state && staged_r[i_off_bag] && !target_done_r[i_off_bag];
  assign on_take = i_on_valid && i_on_ready;
  assign off_take = i_off_valid && i_off_ready && !i_off_state;
  assign conflict = on_admit && off_admit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order.delete();
      staged_r      <= '0;
      target_done_r <= '0;
      expect_off_r  <= 1'b0;
    end else begin
      if (i_retire) begin
        if (order.size() == 0) begin
          $display("ERROR arbitration model: retirement with no bag staged");
          errors_r <= errors_r + 1;
        end else begin
          staged_r[order[0]] <= 1'b0;
          void'(order.pop_front());
        end
      end
      if (i_rec_valid && i_rec_ready) begin
        order.push_back(i_rec_bag);
        staged_r[i_rec_bag]      <= 1'b1;
        target_done_r[i_rec_bag] <= 1'b0;
      end
      if (on_take) target_done_r[i_on_bag] <= i_on_last;
      if (off_take) target_done_r[i_off_bag] <= i_off_last;

      // the reducers alternate on a conflict, the on-chip reducer first
      if (conflict) begin
        conflicts_r  <= conflicts_r + 1;
        expect_off_r <= !expect_off_r;
        if (on_take == expect_off_r || off_take != expect_off_r) begin
          $display("ERROR cycle %0t arbitration: conflict %0d took on-chip %0d off-chip %0d, expected the %0s reducer",
                   $time, conflicts_r + 1, on_take, off_take, expect_off_r ? "off-chip" : "on-chip");
          errors_r <= errors_r + 1;
        end
      end else if (on_admit != on_take || off_admit != off_take) begin
        $display("ERROR cycle %0t arbitration: lone admissible target held or inadmissible target taken", $time);
        errors_r <= errors_r + 1;
      end
    end
  end

  assign o_conflicts = conflicts_r;
  assign o_errors    = errors_r;

endmodule
