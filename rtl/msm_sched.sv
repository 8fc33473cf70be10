module msm_sched
  import msm_pkg::*;
#(
    parameter int LANDING_BYTES = LANDING_BYTES_FULL
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // enable, stop and the merge window belong to other units
    input  cfg_t                  i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_row_valid,
    output logic                  o_row_ready,
    input  row_t                  i_row,
    output logic                  o_iss_valid,
    input  logic                  i_iss_ready,
    output iss_t                  o_iss,
    input  cred_t                 i_cred,
    input  logic  [TBL_PORTS-1:0] i_id_ret,
    input  logic  [          9:0] i_latency,
    output logic                  o_idle
);

  localparam int QUEUE_DEPTH = 256;
  localparam int LANDING_LINES = LANDING_BYTES / LINE_BYTES;
  localparam int LANDING_SLOTS = LANDING_LINES / 4;
  localparam int LINE_CNT_W = LND_LINE_W + 1;
  localparam int SLOT_CNT_W = LND_SLOT_W + 1;
  localparam int ID_CNT_W = TBL_ID_W + 1;
  localparam int WINDOW_SLACK = 2 * MAX_ROW_LINES;

  // row tags that give the lookahead its table identity
  typedef struct packed {
    logic [TABLE_W-1:0] table_id;
    logic               sample_first;
    logic               job_first;
  } tags_t;

  typedef struct packed {
    row_t  row;
    logic  port;
    tags_t tags;
  } entry_t;

  entry_t                           push_entry;
  logic                             q_valid;
  logic                             q_pop;
  entry_t                           q_head;
  logic   [$clog2(QUEUE_DEPTH+3):0] q_count;

  // head candidate
  logic                             cand_valid_r;
  entry_t                           cand_r;

  // credits
  logic   [         LINE_CNT_W-1:0] lines_avail_r;
  logic   [         SLOT_CNT_W-1:0] slots_avail_r;
  logic   [         SLOT_CNT_W-1:0] readers_avail_r;
  logic   [           ID_CNT_W-1:0] ids_avail_r     [TBL_PORTS];
  logic                             credit_ok;
  logic                             cand_fwd;
  logic                             hist_issue;
  logic                             window_ok_r;
  logic   [         LINE_CNT_W-1:0] window;
  logic                             issue;

  // issue register
  logic                             iss_valid_r;
  iss_t                             iss_r;
  logic                             hist_idle;

  // tag source
  assign push_entry.tags.table_id     = i_row.meta.tpos;
  assign push_entry.tags.sample_first = i_row.meta.sample_start;
  assign push_entry.tags.job_first    = i_row.meta.job_start;

  assign push_entry.row               = i_row;
  assign push_entry.port              = port_hash(i_row.line);

  // request queue
  msm_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_row_valid),
      .o_push_ready(o_row_ready),
      .i_push_data (push_entry),
      .o_pop_valid (q_valid),
      .i_pop_ready (q_pop),
      .o_pop_data  (q_head),
      .o_count     (q_count)
  );

  // head candidate, so that the credit compare starts from flops
  assign q_pop = q_valid && (!cand_valid_r || issue);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else if (q_pop) begin
      cand_valid_r <= 1'b1;
    end else if (issue) begin
      cand_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (q_pop) begin
      cand_r <= q_head;
    end
  end

  // Issue decision. Rows of a backward job have no sample structure to predict
  // from, so they issue against the full credit window and stay out of the history.
  assign cand_fwd = cand_r.row.meta.kind == ROW_FWD;
  assign credit_ok  = lines_avail_r >= LINE_CNT_W'(cand_r.row.lines) && slots_avail_r != '0
                   && readers_avail_r != '0 && ids_avail_r[cand_r.port] != '0;
  assign issue      = cand_valid_r && credit_ok && (i_cfg.full_credit || !cand_fwd || window_ok_r)
                   && (!iss_valid_r || i_iss_ready);
  assign hist_issue = issue && cand_fwd;

  // the window check lags one issue, so it keeps two rows of slack
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_ok_r <= 1'b0;
    end else begin
      window_ok_r <= LINE_CNT_W'(LANDING_LINES) - lines_avail_r + LINE_CNT_W'(WINDOW_SLACK) <= window;
    end
  end

  // credit counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lines_avail_r   <= LINE_CNT_W'(LANDING_LINES);
      slots_avail_r   <= SLOT_CNT_W'(LANDING_SLOTS);
      readers_avail_r <= SLOT_CNT_W'(LANDING_SLOTS);
    end else begin
      lines_avail_r <= lines_avail_r - (issue ? LINE_CNT_W'(cand_r.row.lines) : '0)
                     + LINE_CNT_W'(i_cred.lines);
      slots_avail_r <= slots_avail_r - SLOT_CNT_W'(issue) + SLOT_CNT_W'(i_cred.slots);
      readers_avail_r <= readers_avail_r - SLOT_CNT_W'(issue) + SLOT_CNT_W'(i_cred.readers);
    end
  end

  for (genvar p = 0; p < TBL_PORTS; p++) begin : g_ids
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ids_avail_r[p] <= ID_CNT_W'(TBL_IDS);
      end else begin
        ids_avail_r[p] <= ids_avail_r[p] - ID_CNT_W'(issue && cand_r.port == 1'(p))
                        + ID_CNT_W'(i_cred.ids[p]) + ID_CNT_W'(i_id_ret[p]);
      end
    end
  end

  // issue register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_valid_r <= 1'b0;
    end else if (issue) begin
      iss_valid_r <= 1'b1;
    end else if (i_iss_ready) begin
      iss_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      iss_r.meta  <= cand_r.row.meta;
      iss_r.line  <= cand_r.row.line;
      iss_r.lines <= cand_r.row.lines;
      iss_r.port  <= cand_r.port;
    end
  end

  assign o_iss_valid = iss_valid_r;
  assign o_iss       = iss_r;

  // lookahead
  msm_sched_hist #(
      .LANDING_LINES(LANDING_LINES)
  ) u_hist (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_issue       (hist_issue),
      .i_table       (cand_r.tags.table_id),
      .i_sample_first(cand_r.tags.sample_first),
      .i_job_first   (cand_r.tags.job_first),
      .i_bag_first   (cand_r.row.meta.ord == '0),
      .i_line        (cand_r.row.line),
      .i_lines       (cand_r.row.lines),
      .i_latency     (i_latency),
      .i_margin      (i_cfg.sched_margin),
      .o_window      (window),
      .o_idle        (hist_idle)
  );

  assign o_idle = q_count == '0 && !cand_valid_r && !iss_valid_r && hist_idle;

`ifndef SYNTHESIS
  a_iss_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_iss_valid && !i_iss_ready |=> o_iss_valid && $stable(
      o_iss
  ));
  a_iss_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_iss_valid |-> o_iss.port == port_hash(
      o_iss.line
  ));
  a_row_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_row_valid && !o_row_ready |=> i_row_valid && $stable(
      i_row
  ));
  a_lines_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lines_avail_r <= LINE_CNT_W'(LANDING_LINES));
  a_slots_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slots_avail_r <= SLOT_CNT_W'(LANDING_SLOTS) && readers_avail_r <= SLOT_CNT_W'(LANDING_SLOTS));
  a_ids_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ids_avail_r[0] <= ID_CNT_W'(TBL_IDS) && ids_avail_r[1] <= ID_CNT_W'(TBL_IDS));
  a_lines_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cand_valid_r |-> cand_r.row.lines != '0 && cand_r.row.lines <= ROW_LINES_W'(MAX_ROW_LINES));

  // credits run out
  c_lines_exhausted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cand_valid_r && lines_avail_r < LINE_CNT_W'(cand_r.row.lines));
  c_slots_exhausted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cand_valid_r && slots_avail_r == '0);
  c_readers_exhausted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cand_valid_r && readers_avail_r == '0);
  c_ids_exhausted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cand_valid_r && ids_avail_r[cand_r.port] == '0);
`endif

endmodule
