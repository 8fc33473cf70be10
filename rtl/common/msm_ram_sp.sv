module msm_ram_sp #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_ce,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam bit USE_FLOPS = DEPTH * WIDTH <= 4096;

  // macro choice: tier banks on 2048x39, shallow arrays on 64x256, the rest on 256x256
  localparam int MACRO_DEPTH = DEPTH == 2048 ? 2048 : DEPTH <= 64 ? 64 : 256;
  localparam int MACRO_WIDTH = MACRO_DEPTH == 2048 ? 39 : 256;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_SEL_W = ROWS > 1 ? $clog2(ROWS) : 1;

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_ce) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          o_rdata <= mem_r[i_addr];
        end
      end
    end

  end else begin : g_macros

    logic [COLS*MACRO_WIDTH-1:0] wdata_pad;
    logic [COLS*MACRO_WIDTH-1:0] rdata_row  [ROWS];
    logic [       ROW_SEL_W-1:0] row_sel;
    logic [    MACRO_ADDR_W-1:0] macro_addr;

    assign wdata_pad  = (COLS * MACRO_WIDTH)'(i_wdata);
    assign macro_addr = MACRO_ADDR_W'(i_addr);

    if (ROWS > 1) begin : g_row_sel
      assign row_sel = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign row_sel = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_ce;

      assign row_ce = i_ce && row_sel == ROW_SEL_W'(row);

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO_DEPTH == 2048) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_SEL_W-1:0] row_sel_r;

      always_ff @(posedge i_clk) begin
        if (i_ce && !i_we) begin
          row_sel_r <= row_sel;
        end
      end

      assign o_rdata = WIDTH'(rdata_row[row_sel_r]);
    end else begin : g_row_only
      assign o_rdata = WIDTH'(rdata_row[0]);
    end

  end

endmodule
