module msm_regs_ring
  import msm_pkg::*;
#(
    localparam int DATA_W = AXIL_DATA_W,
    localparam int ENTRY_W = $clog2(RING_ENTRIES),
    localparam int RING_WORD_W = $clog2(LINE_W / AXIL_DATA_W)
) (
    input logic i_clk,
    input logic i_rst_n,

    // intake control
    input logic i_enable,
    input logic i_stop,

    // register writes
    input  logic [     DATA_W-1:0] i_wr_data,
    input  logic [    ENTRY_W-1:0] i_wr_entry,
    input  logic [RING_WORD_W-1:0] i_wr_word,
    input  logic                   i_prod_write,
    output logic                   o_prod_ok,
    input  logic                   i_entry_write,
    output logic                   o_entry_owned,
    input  logic                   i_ring_wr_rd,
    input  logic                   i_ring_wb,

    // register reads
    input  logic                   i_ring_rd,
    input  logic [    ENTRY_W-1:0] i_rd_entry,
    input  logic [RING_WORD_W-1:0] i_rd_word,
    output logic [     DATA_W-1:0] o_ring_rdata,
    input  logic                   i_status_rd,
    input  logic [    ENTRY_W-1:0] i_status_entry,
    output logic [     DATA_W-1:0] o_status_rdata,
    output logic [ RING_PTR_W-1:0] o_prod,
    output logic [ RING_PTR_W-1:0] o_cons,
    output logic                   o_drained,
    output logic [ MAP_COPIES-1:0] o_copy_used,

    // jobs
    output logic      o_job_valid,
    input  logic      i_job_ready,
    output job_desc_t o_job,
    input  logic      i_done_valid,
    input  err_t      i_done_err
);

  localparam int RING_WORDS = LINE_W / DATA_W;
  localparam int JSTAT_PAD_W = 16 - ERR_W;
  localparam int JSTAT_W = JOB_TAG_W + ERR_W;

  // ring indices
  logic      [  RING_PTR_W-1:0] prod_r;
  logic      [  RING_PTR_W-1:0] cons_r;
  logic      [  RING_PTR_W-1:0] take_r;
  logic      [  RING_PTR_W-1:0] ring_count;
  logic      [  RING_PTR_W-1:0] prod_new;
  logic      [  RING_PTR_W-1:0] prod_new_count;
  logic                         prod_ok;
  logic      [     ENTRY_W-1:0] wr_entry_age;
  logic                         wr_entry_owned;
  logic      [     ENTRY_W-1:0] entry_age      [RING_ENTRIES];
  logic      [RING_ENTRIES-1:0] owned_r;
  logic      [RING_ENTRIES-1:0] owned_nxt;
  logic      [RING_ENTRIES-1:0] entry_copy_r;
  logic      [   JOB_TAG_W-1:0] entry_tag_r    [RING_ENTRIES];
  logic      [  MAP_COPIES-1:0] copy_used;

  // ring RAM port
  logic                         ring_take_rd;
  logic                         ring_ce;
  logic      [     ENTRY_W-1:0] ring_addr;
  logic      [      LINE_W-1:0] ring_rdata;
  logic      [      LINE_W-1:0] ring_merged;
  logic      [      DATA_W-1:0] word0_merged;

  // job intake
  logic                         take_req;
  logic                         take_pend_r;
  logic                         job_valid_r;
  logic                         take_open;
  job_desc_t                    job_r;
  logic                         job_fire;

  // job status
  logic      [     JSTAT_W-1:0] jstat_rdata;
  logic      [     JSTAT_W-1:0] jstat_wdata;

  // ring occupancy and producer rules
  assign ring_count = prod_r - cons_r;
  assign prod_new = i_wr_data[RING_PTR_W-1:0];
  assign prod_new_count = prod_new - cons_r;
  assign prod_ok = prod_new_count <= RING_PTR_W'(RING_ENTRIES) && prod_new_count >= ring_count;

  // engine-owned entries
  // The distance from the consumer is taken at the entry width so that it wraps with the ring.
  assign wr_entry_age = i_wr_entry - cons_r[ENTRY_W-1:0];
  assign wr_entry_owned = RING_PTR_W'(wr_entry_age) < ring_count;

  always_comb begin
    for (int e = 0; e < RING_ENTRIES; e++) begin
      entry_age[e] = ENTRY_W'(e) - cons_r[ENTRY_W-1:0];
      owned_nxt[e] = RING_PTR_W'(entry_age[e]) < ring_count;
    end
  end

  // a copy is in use while any engine-owned entry names it
  assign copy_used[0]   = |(owned_r & ~entry_copy_r);
  assign copy_used[1]   = |(owned_r & entry_copy_r);

  assign o_prod_ok      = prod_ok;
  assign o_entry_owned  = wr_entry_owned;
  assign o_prod         = prod_r;
  assign o_cons         = cons_r;
  assign o_drained      = take_r == cons_r;
  assign o_copy_used    = copy_used;
  assign o_ring_rdata   = ring_rdata[DATA_W*i_rd_word+:DATA_W];
  assign o_status_rdata = {jstat_rdata[ERR_W+:JOB_TAG_W], JSTAT_PAD_W'(0), jstat_rdata[ERR_W-1:0]};

  // ring indices
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_r  <= '0;
      cons_r  <= '0;
      take_r  <= '0;
      owned_r <= '0;
    end else begin
      if (i_prod_write && prod_ok) begin
        prod_r <= prod_new;
      end
      if (i_done_valid) begin
        cons_r <= cons_r + 1'b1;
      end
      if (job_fire) begin
        take_r <= take_r + 1'b1;
      end
      owned_r <= owned_nxt;
    end
  end

  // ring RAM port: write-back, then write read, then register read, then intake
  assign take_open    = i_enable && !i_stop;
  assign take_req     = !job_valid_r && !take_pend_r && take_r != prod_r && take_open;
  assign ring_take_rd = take_req && !i_ring_wb && !i_ring_wr_rd && !i_ring_rd;
  assign ring_ce      = i_ring_wb || i_ring_wr_rd || i_ring_rd || ring_take_rd;

  always_comb begin
    ring_addr = take_r[ENTRY_W-1:0];
    if (i_ring_wb || i_ring_wr_rd) begin
      ring_addr = i_wr_entry;
    end else if (i_ring_rd) begin
      ring_addr = i_rd_entry;
    end
  end

  always_comb begin
    ring_merged = ring_rdata;
    for (int w = 0; w < RING_WORDS; w++) begin
      if (i_wr_word == RING_WORD_W'(w)) begin
        ring_merged[DATA_W*w+:DATA_W] = i_wr_data;
      end
    end
  end

  assign word0_merged = ring_merged[DATA_W-1:0];

  msm_ram_sp #(
      .DEPTH(RING_ENTRIES),
      .WIDTH(LINE_W)
  ) u_ring_ram (
      .i_clk  (i_clk),
      .i_ce   (ring_ce),
      .i_we   (i_ring_wb),
      .i_addr (ring_addr),
      .i_wdata(ring_merged),
      .o_rdata(ring_rdata)
  );

  // copy and tag of each entry, snooped from writes of the entry's first word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_copy_r <= '0;
      for (int e = 0; e < RING_ENTRIES; e++) begin
        entry_tag_r[e] <= '0;
      end
    end else if (i_ring_wb && i_wr_word == '0) begin
      entry_copy_r[i_wr_entry] <= word0_merged[JD_COPY_BIT];
      entry_tag_r[i_wr_entry]  <= word0_merged[JD_TAG_LSB+:JOB_TAG_W];
    end
  end

  // job intake
  // The offer is withdrawn while enable is low or stop is high, so no job is taken after
  // the response of the CTRL write that closed intake.
  assign o_job_valid = job_valid_r && take_open;
  assign job_fire    = o_job_valid && i_job_ready;
  assign o_job       = job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_pend_r <= 1'b0;
      job_valid_r <= 1'b0;
    end else begin
      take_pend_r <= ring_take_rd;
      if (take_pend_r) begin
        job_valid_r <= 1'b1;
      end else if (job_fire) begin
        job_valid_r <= 1'b0;
      end
    end
  end

  // the copy and tag come from the flops the in-use check reads, so the two always agree
  always_ff @(posedge i_clk) begin
    if (take_pend_r) begin
      job_r      <= job_decode(ring_rdata);
      job_r.copy <= entry_copy_r[take_r[ENTRY_W-1:0]];
      job_r.tag  <= entry_tag_r[take_r[ENTRY_W-1:0]];
    end
  end

  // job status, written at completion
  assign jstat_wdata = {entry_tag_r[cons_r[ENTRY_W-1:0]], i_done_err};

  msm_ram_1r1w #(
      .DEPTH(RING_ENTRIES),
      .WIDTH(JSTAT_W)
  ) u_job_status (
      .i_clk  (i_clk),
      .i_re   (i_status_rd),
      .i_raddr(i_status_entry),
      .o_rdata(jstat_rdata),
      .i_we   (i_done_valid),
      .i_waddr(cons_r[ENTRY_W-1:0]),
      .i_wdata(jstat_wdata)
  );

`ifndef SYNTHESIS
  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_job_valid && !i_job_ready |=> !take_open || (o_job_valid && $stable(
      o_job
  )));
  a_job_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> i_enable && !i_stop);
  a_ring_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_count <= RING_PTR_W'(RING_ENTRIES));
  a_take_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) RING_PTR_W'(take_r - cons_r) <= ring_count);
  a_done_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> take_r != cons_r);
  a_ring_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ring_wb |-> !owned_r[i_wr_entry]);

  // ownership reference, walked from the consumer to the producer without subtraction
  logic [RING_ENTRIES-1:0] owned_ref;
  logic [RING_ENTRIES-1:0] owned_ref_r;
  logic [  RING_PTR_W-1:0] walk;

  always_comb begin
    owned_ref = '0;
    walk = cons_r;
    for (int k = 0; k < RING_ENTRIES; k++) begin
      if (walk != prod_r) begin
        owned_ref[walk[ENTRY_W-1:0]] = 1'b1;
        walk = walk + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_ref_r <= '0;
    end else begin
      owned_ref_r <= owned_ref;
    end
  end

  a_owned_matches_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owned_r == owned_ref_r);
  a_ring_write_refused_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_entry_write |-> wr_entry_owned == owned_ref[i_wr_entry]);
`endif

endmodule
