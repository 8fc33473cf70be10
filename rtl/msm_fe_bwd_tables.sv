module msm_fe_bwd_tables
  import msm_pkg::*;
  import msm_fe_pkg::*;
#(
    parameter int BEATS_W   = 7,
    parameter int TAB_DEPTH = 4,
    parameter int ARR_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // descriptor writes of the table-list check
    input logic                 i_bdesc_we,
    input logic   [TABLE_W-1:0] i_bdesc_addr,
    input bdesc_t               i_bdesc,

    // checked backward jobs
    input  logic  i_job_valid,
    output logic  o_job_ready,
    input  bjob_t i_job,
    output logic  o_walk_done,

    // unique-row and offsets array fetches
    output logic                   o_rows_valid,
    input  logic                   i_rows_ready,
    output logic [LINE_ADDR_W-1:0] o_rows_line,
    output logic [    BEATS_W-1:0] o_rows_beats,
    output logic [    BEATS_W-1:0] o_rows_first,
    output logic [  BAG_LEN_W-1:0] o_rows_len,
    output logic [            3:0] o_rows_word,
    output logic                   o_offs_valid,
    input  logic                   i_offs_ready,
    output logic [LINE_ADDR_W-1:0] o_offs_line,
    output logic [    BEATS_W-1:0] o_offs_beats,
    output logic [    BEATS_W-1:0] o_offs_first,
    output logic [  BAG_LEN_W-1:0] o_offs_len,
    output logic [            3:0] o_offs_word,

    // job, table and end entries in walk order
    output logic  o_tab_valid,
    input  logic  i_tab_ready,
    output btab_t o_tab,

    output logic o_idle
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_JOB,
    ST_READ,
    ST_END
  } state_e;

  state_e                         state_r;
  bjob_t                          job_r;
  logic   [          NUM_T_W-1:0] pos_r;
  logic                           rd_valid_r;
  logic   [          TABLE_W-1:0] rd_pos_r;
  logic                           rd_last_r;

  bdesc_t                         rd_desc;
  logic                           rd_issue;
  logic                           rd_last;
  logic                           tab_push;
  logic                           tab_push_ready;
  btab_t                          tab_push_data;
  logic                           rows_push_ready;
  logic                           offs_push_ready;
  logic                           arr_push;
  // the fill levels are not needed, the ready outputs are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [$clog2(TAB_DEPTH+3):0] tab_count;
  logic   [$clog2(ARR_DEPTH+3):0] rows_count;
  logic   [$clog2(ARR_DEPTH+3):0] offs_count;
  // the arrays carry no end entries
  logic                           rows_end;
  logic                           offs_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           rows_idle;
  logic                           offs_idle;

  assign o_job_ready = state_r == ST_IDLE;

  // one descriptor read at a time, each with room for its entries
  assign rd_issue = state_r == ST_READ && !rd_valid_r && tab_push_ready && rows_push_ready &&
      offs_push_ready;
  assign rd_last = pos_r == job_r.tables - 1'b1;

  msm_ram_sp #(
      .DEPTH(NUM_TABLES),
      .WIDTH($bits(bdesc_t))
  ) u_desc_ram (
      .i_clk  (i_clk),
      .i_ce   (i_bdesc_we || rd_issue),
      .i_we   (i_bdesc_we),
      .i_addr (i_bdesc_we ? i_bdesc_addr : pos_r[TABLE_W-1:0]),
      .i_wdata(i_bdesc),
      .o_rdata(rd_desc)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ST_IDLE;
      pos_r      <= '0;
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= rd_issue;
      unique case (state_r)
        ST_IDLE: begin
          if (i_job_valid) begin
            state_r <= ST_JOB;
            pos_r   <= '0;
          end
        end
        ST_JOB: begin
          if (tab_push_ready) begin
            state_r <= ST_READ;
          end
        end
        ST_READ: begin
          if (rd_issue) begin
            pos_r <= pos_r + 1'b1;
          end
          if (rd_valid_r && rd_last_r) begin
            state_r <= ST_END;
          end
        end
        ST_END: begin
          if (tab_push_ready) begin
            state_r <= ST_IDLE;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_job_ready && i_job_valid) begin
      job_r <= i_job;
    end
    if (rd_issue) begin
      rd_pos_r  <= pos_r[TABLE_W-1:0];
      rd_last_r <= rd_last;
    end
  end

  // tables without unique rows are left out of the walk
  assign arr_push = rd_valid_r && rd_desc.uniq != '0;
  assign tab_push = (state_r == ST_JOB || state_r == ST_END || arr_push) && tab_push_ready;

  always_comb begin
    tab_push_data      = '0;
    tab_push_data.job  = job_r;
    tab_push_data.pos  = rd_pos_r;
    tab_push_data.desc = rd_desc;
    unique case (state_r)
      ST_JOB:  tab_push_data.kind = BT_JOB;
      ST_END:  tab_push_data.kind = BT_END;
      default: tab_push_data.kind = BT_TABLE;
    endcase
  end

  msm_fifo #(
      .WIDTH($bits(btab_t)),
      .DEPTH(TAB_DEPTH)
  ) u_tab_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(tab_push),
      .o_push_ready(tab_push_ready),
      .i_push_data (tab_push_data),
      .o_pop_valid (o_tab_valid),
      .i_pop_ready (i_tab_ready),
      .o_pop_data  (o_tab),
      .o_count     (tab_count)
  );

  // the unique rows (U of them) and the offsets (U + 1)
  msm_fe_chunk #(
      .CHUNK  (ARRAY_CHUNK),
      .COUNT_W(REF_CNT_W),
      .BEATS_W(BEATS_W),
      .DEPTH  (ARR_DEPTH)
  ) u_rows_chunk (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_arr_valid(arr_push),
      .o_arr_ready(rows_push_ready),
      .i_arr_word (rd_desc.rows),
      .i_arr_count(REF_CNT_W'(rd_desc.uniq)),
      .i_arr_end  (1'b0),
      .o_arr_count(rows_count),
      .o_req_valid(o_rows_valid),
      .i_req_ready(i_rows_ready),
      .o_req_line (o_rows_line),
      .o_req_beats(o_rows_beats),
      .o_req_first(o_rows_first),
      .o_req_len  (o_rows_len),
      .o_req_word (o_rows_word),
      .o_end      (rows_end),
      .o_idle     (rows_idle)
  );

  msm_fe_chunk #(
      .CHUNK  (ARRAY_CHUNK),
      .COUNT_W(REF_CNT_W),
      .BEATS_W(BEATS_W),
      .DEPTH  (ARR_DEPTH)
  ) u_offs_chunk (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_arr_valid(arr_push),
      .o_arr_ready(offs_push_ready),
      .i_arr_word (rd_desc.offsets),
      .i_arr_count(REF_CNT_W'(rd_desc.uniq) + 1'b1),
      .i_arr_end  (1'b0),
      .o_arr_count(offs_count),
      .o_req_valid(o_offs_valid),
      .i_req_ready(i_offs_ready),
      .o_req_line (o_offs_line),
      .o_req_beats(o_offs_beats),
      .o_req_first(o_offs_first),
      .o_req_len  (o_offs_len),
      .o_req_word (o_offs_word),
      .o_end      (offs_end),
      .o_idle     (offs_idle)
  );

  // the descriptors are free for the next list once the last is read
  assign o_walk_done = rd_valid_r && rd_last_r;

  assign o_idle = state_r == ST_IDLE && !rd_valid_r && !o_tab_valid && rows_idle && offs_idle;

`ifndef SYNTHESIS
  a_read_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_issue && i_bdesc_we));
  a_entries_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_valid_r |-> tab_push_ready && rows_push_ready && offs_push_ready);
  a_job_tables :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid |-> i_job.tables != '0 && i_job.tables <= NUM_T_W'(NUM_TABLES));
  a_tab_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tab_valid && !i_tab_ready |=> o_tab_valid && $stable(
      o_tab
  ));
`endif

endmodule
