module msm_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam bit USE_FLOPS = DEPTH * WIDTH <= 4096;

  // Register-file macros: 32x46, and 64x64 stacked for deeper arrays. The
  // 128x64 macro is not used because its power rails run 48 nm from its
  // signal pins, closer than the router can reach them without violations.
  localparam int MACRO_DEPTH = DEPTH <= 32 ? 32 : 64;
  localparam int MACRO_WIDTH = MACRO_DEPTH == 32 ? 46 : 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_SEL_W = ROWS > 1 ? $clog2(ROWS) : 1;

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        o_rdata <= mem_r[i_raddr];
      end
    end

  end else begin : g_macros

    logic [COLS*MACRO_WIDTH-1:0] wdata_pad;
    logic [COLS*MACRO_WIDTH-1:0] rdata_row [ROWS];
    logic [       ROW_SEL_W-1:0] rsel;
    logic [       ROW_SEL_W-1:0] wsel;

    assign wdata_pad = (COLS * MACRO_WIDTH)'(i_wdata);

    if (ROWS > 1) begin : g_row_sel
      assign rsel = i_raddr[ADDR_W-1:MACRO_ADDR_W];
      assign wsel = i_waddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign rsel = '0;
      assign wsel = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_re;
      logic row_we;

      assign row_re = i_re && rsel == ROW_SEL_W'(row);
      assign row_we = i_we && wsel == ROW_SEL_W'(row);

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_re),
              .raddr_in (MACRO_ADDR_W'(i_raddr)),
              .rdata_out(rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (row_we),
              .waddr_in (MACRO_ADDR_W'(i_waddr)),
              .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_re),
              .raddr_in (MACRO_ADDR_W'(i_raddr)),
              .rdata_out(rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (row_we),
              .waddr_in (MACRO_ADDR_W'(i_waddr)),
              .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_SEL_W-1:0] rsel_r;

      always_ff @(posedge i_clk) begin
        if (i_re) begin
          rsel_r <= rsel;
        end
      end

      assign o_rdata = WIDTH'(rdata_row[rsel_r]);
    end else begin : g_row_only
      assign o_rdata = WIDTH'(rdata_row[0]);
    end

  end

endmodule
