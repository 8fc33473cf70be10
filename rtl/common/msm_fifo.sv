module msm_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_push_valid,
    output logic                     o_push_ready,
    input  logic [        WIDTH-1:0] i_push_data,
    output logic                     o_pop_valid,
    input  logic                     i_pop_ready,
    output logic [        WIDTH-1:0] o_pop_data,
    output logic [$clog2(DEPTH+3):0] o_count
);

  localparam int PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int CNT_W = $clog2(DEPTH + 3) + 1;
  localparam bit USE_RAM = DEPTH * WIDTH > 4096;

  logic push;
  logic pop;

  assign push = i_push_valid && o_push_ready;
  assign pop  = o_pop_valid && i_pop_ready;

  if (!USE_RAM) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [PTR_W-1:0] wr_ptr_r;
    logic [PTR_W-1:0] rd_ptr_r;
    logic [CNT_W-1:0] count_r;
    logic [CNT_W-1:0] count_inc;
    logic [CNT_W-1:0] count_dec;

    assign count_inc    = count_r + 1'b1;
    assign count_dec    = count_r - 1'b1;
    assign o_push_ready = count_r != CNT_W'(DEPTH);
    assign o_pop_valid  = count_r != '0;
    assign o_pop_data   = mem_r[rd_ptr_r];
    assign o_count      = count_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
        count_r  <= '0;
      end else begin
        if (push) begin
          wr_ptr_r <= wr_ptr_r == PTR_W'(DEPTH - 1) ? '0 : wr_ptr_r + 1'b1;
        end
        if (pop) begin
          rd_ptr_r <= rd_ptr_r == PTR_W'(DEPTH - 1) ? '0 : rd_ptr_r + 1'b1;
        end
        if (push && !pop) begin
          count_r <= count_inc;
        end else if (pop && !push) begin
          count_r <= count_dec;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (push) begin
        mem_r[wr_ptr_r] <= i_push_data;
      end
    end

`ifndef SYNTHESIS
    int unsigned wr_expect;

    assign wr_expect = 32'(rd_ptr_r) + 32'(count_r);

    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));
    a_count_pointers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(wr_ptr_r) == (wr_expect >= DEPTH ? wr_expect - DEPTH : wr_expect));
`endif

  end else begin : g_ram

    // entries sit in the RAM until read into a two-entry output queue;
    // the read takes a cycle, so a read is only started when the queue
    // has room for it after the pops already committed
    logic [PTR_W-1:0] wr_ptr_r;
    logic [PTR_W-1:0] rd_ptr_r;
    logic [CNT_W-1:0] ram_count_r;
    logic             rd_pend_r;
    logic [      1:0] occ_r;
    logic [WIDTH-1:0] head_r;
    logic [WIDTH-1:0] tail_r;
    logic [WIDTH-1:0] ram_rdata;
    logic             rd_issue;
    logic [      1:0] occ_after_pop;
    logic [      1:0] fill_keep;
    logic [      1:0] fill_pop;
    logic [CNT_W-1:0] ram_count_inc;
    logic [CNT_W-1:0] ram_count_dec;

    // the pop ready comes late from the consumer, so it only selects between
    // terms formed without it
    assign fill_keep     = occ_r + 2'(rd_pend_r);
    assign fill_pop      = fill_keep - 2'd1;
    assign occ_after_pop = occ_r - 2'(pop);
    assign rd_issue      = ram_count_r != '0 && (pop ? fill_pop < 2'd2 : fill_keep < 2'd2);
    assign ram_count_inc = ram_count_r + 1'b1;
    assign ram_count_dec = ram_count_r - 1'b1;
    assign o_push_ready  = ram_count_r != CNT_W'(DEPTH);
    assign o_pop_valid   = occ_r != '0;
    assign o_pop_data    = head_r;
    assign o_count       = ram_count_r + CNT_W'(occ_r) + CNT_W'(rd_pend_r);

    msm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (rd_issue),
        .i_raddr(rd_ptr_r),
        .o_rdata(ram_rdata),
        .i_we   (push),
        .i_waddr(wr_ptr_r),
        .i_wdata(i_push_data)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r    <= '0;
        rd_ptr_r    <= '0;
        ram_count_r <= '0;
        rd_pend_r   <= 1'b0;
        occ_r       <= '0;
      end else begin
        if (push) begin
          wr_ptr_r <= wr_ptr_r == PTR_W'(DEPTH - 1) ? '0 : wr_ptr_r + 1'b1;
        end
        if (rd_issue) begin
          rd_ptr_r <= rd_ptr_r == PTR_W'(DEPTH - 1) ? '0 : rd_ptr_r + 1'b1;
        end
        if (push && !rd_issue) begin
          ram_count_r <= ram_count_inc;
        end else if (rd_issue && !push) begin
          ram_count_r <= ram_count_dec;
        end
        rd_pend_r   <= rd_issue;
        occ_r       <= occ_after_pop + 2'(rd_pend_r);
      end
    end

    // output queue
    always_ff @(posedge i_clk) begin
      if (pop) begin
        head_r <= occ_r == 2'd2 ? tail_r : ram_rdata;
        if (occ_r == 2'd2 && rd_pend_r) begin
          tail_r <= ram_rdata;
        end
      end else if (rd_pend_r) begin
        if (occ_r == 2'd0) begin
          head_r <= ram_rdata;
        end else begin
          tail_r <= ram_rdata;
        end
      end
    end

`ifndef SYNTHESIS
    int unsigned wr_expect;

    assign wr_expect = 32'(rd_ptr_r) + 32'(ram_count_r);

    a_occ_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_r <= 2'd2);
    a_ram_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_count_r <= CNT_W'(DEPTH));
    a_ram_count_pointers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(wr_ptr_r) == (wr_expect >= DEPTH ? wr_expect - DEPTH : wr_expect));
`endif

  end

`ifndef SYNTHESIS
  a_pop_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop_valid && !i_pop_ready |=> o_pop_valid && $stable(
      o_pop_data
  ));
`endif

endmodule
