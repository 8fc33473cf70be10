module msm_optim_stage
  import msm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // bag records in bag order, UPD_ROW only
    input  logic   i_rec_valid,
    output logic   o_rec_ready,
    input  upd_t   i_rec,
    input  optim_e i_optim,

    // targets and state lines from both reducers
    input  logic   i_on_tb_valid,
    output logic   o_on_tb_ready,
    input  tbeat_t i_on_tb,
    input  logic   i_off_tb_valid,
    output logic   o_off_tb_ready,
    input  tbeat_t i_off_tb,

    // oldest bag, once its target and state are in
    output logic        o_head_valid,
    output upd_t        o_head,
    output logic [31:0] o_head_state,
    output logic        o_head_tgt_poison,
    output logic        o_head_st_poison,
    input  logic        i_retire,

    // one 16-element slice of the oldest target, data a cycle later
    input  logic                     i_rd_valid,
    input  logic [  PBEAT_IDX_W-1:0] i_rd_beat,
    output logic [PART_LANES*32-1:0] o_rd_data
);

  localparam int ENTRIES = STAGE_ENTRIES;
  localparam int ENTRY_W = STAGE_IDX_W;
  localparam int BANKS = 4;
  localparam int BANK_W = 2;
  localparam int ROWS = MAX_DIM / LANES;
  localparam int ROW_W = $clog2(ROWS);
  localparam int RAM_DEPTH = ENTRIES * ROWS;
  localparam int WORD_W = PART_LANES * 32;

  // the fields of a bag record that the optimizer keeps
  typedef struct packed {
    logic [TABLE_W-1:0]     table_id;
    logic [UNIQ_W-1:0]      uniq;
    tier_e                  tier;
    fmt_e                   fmt;
    logic [DIM_W-1:0]       dim;
    logic [LINE_ADDR_W-1:0] line;
    logic [ROW_LINES_W-1:0] lines;
    logic [LINE_ADDR_W-1:0] state_line;
    logic [3:0]             state_word;
  } rec_t;

  // record window, one entry per staged bag
  logic [ENTRIES-1:0]                 ent_valid_r;
  logic [ENTRIES-1:0][BAG_SLOT_W-1:0] ent_bag_r;
  rec_t                               ent_rec_r        [ENTRIES];
  logic [ENTRIES-1:0]                 ent_tgt_done_r;
  logic [ENTRIES-1:0]                 ent_tgt_poison_r;
  logic [ENTRIES-1:0]                 ent_st_done_r;
  logic [ENTRIES-1:0]                 ent_st_poison_r;
  logic [       31:0]                 ent_state_r      [ENTRIES];

  // Window of staged bags. The records of a backward job carry consecutive
  // bag numbers, so the next record is below the oldest bag plus ENTRIES
  // exactly while the window has room, and the oldest bag and a count
  // describe the window.
  localparam int COUNT_W = $clog2(ENTRIES + 1);

  logic [BAG_SLOT_W-1:0] oldest_r;
  logic [   COUNT_W-1:0] count_r;
  logic                  window_valid;
  logic [   ENTRY_W-1:0] head;
  logic                  load;
  logic [   ENTRY_W-1:0] load_entry;

  assign window_valid = count_r != '0;
  assign head = oldest_r[ENTRY_W-1:0];
  assign load_entry = i_rec.bag[ENTRY_W-1:0];
  assign o_rec_ready = i_rst_n && count_r != COUNT_W'(ENTRIES);
  assign load = i_rec_valid && o_rec_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(load) - COUNT_W'(i_retire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load && !window_valid) begin
      oldest_r <= i_rec.bag;
    end else if (i_retire) begin
      oldest_r <= oldest_r + 1'b1;
    end
  end

  // admission: the bag's record is in the window and its part not yet complete
  logic [ENTRY_W-1:0] on_entry;
  logic [ENTRY_W-1:0] off_entry;
  logic               on_admit;
  logic               off_admit;
  logic               on_target;
  logic               off_target;
  logic               conflict;
  logic               turn_off_r;
  logic               on_take;
  logic               off_take;

  assign on_entry = i_on_tb.bag[ENTRY_W-1:0];
  assign off_entry = i_off_tb.bag[ENTRY_W-1:0];
  assign on_admit = ent_valid_r[on_entry] && ent_bag_r[on_entry] == i_on_tb.bag
      && !ent_tgt_done_r[on_entry];
  assign off_admit = ent_valid_r[off_entry] && ent_bag_r[off_entry] == i_off_tb.bag
      && (i_off_tb.state ? !ent_st_done_r[off_entry] : !ent_tgt_done_r[off_entry]);

  // one target beat a cycle reaches the staging array; state words go to flops
  assign on_target = i_on_tb_valid && on_admit;
  assign off_target = i_off_tb_valid && off_admit && !i_off_tb.state;
  assign conflict = on_target && off_target;
  assign o_on_tb_ready = i_rst_n && on_admit && !(off_target && turn_off_r);
  assign o_off_tb_ready = i_rst_n && off_admit && (i_off_tb.state || !(on_target && !turn_off_r));
  assign on_take = i_on_tb_valid && o_on_tb_ready;
  assign off_take = i_off_tb_valid && o_off_tb_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_off_r <= 1'b0;
    end else if (conflict) begin
      turn_off_r <= !turn_off_r;
    end
  end

  // entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_valid_r      <= '0;
      ent_tgt_done_r   <= '0;
      ent_tgt_poison_r <= '0;
      ent_st_done_r    <= '0;
      ent_st_poison_r  <= '0;
    end else begin
      if (i_retire) begin
        ent_valid_r[head] <= 1'b0;
      end
      if (load) begin
        ent_valid_r[load_entry]      <= 1'b1;
        ent_tgt_done_r[load_entry]   <= 1'b0;
        ent_tgt_poison_r[load_entry] <= 1'b0;
        ent_st_done_r[load_entry]    <= 1'b0;
        ent_st_poison_r[load_entry]  <= 1'b0;
      end
      if (on_take) begin
        ent_tgt_done_r[on_entry]   <= i_on_tb.beat_last;
        ent_tgt_poison_r[on_entry] <= ent_tgt_poison_r[on_entry] || i_on_tb.poison;
      end
      if (off_take && !i_off_tb.state) begin
        ent_tgt_done_r[off_entry]   <= i_off_tb.beat_last;
        ent_tgt_poison_r[off_entry] <= ent_tgt_poison_r[off_entry] || i_off_tb.poison;
      end
      if (off_take && i_off_tb.state) begin
        ent_st_done_r[off_entry]   <= 1'b1;
        ent_st_poison_r[off_entry] <= i_off_tb.poison;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      ent_bag_r[load_entry] <= i_rec.bag;
      ent_rec_r[load_entry] <= '{
          table_id: i_rec.table_id,
          uniq: i_rec.uniq,
          tier: i_rec.tier,
          fmt: i_rec.fmt,
          dim: i_rec.dim,
          line: i_rec.line,
          lines: i_rec.lines,
          state_line: i_rec.state_line,
          state_word: i_rec.state_word
      };
    end
    if (off_take && i_off_tb.state) begin
      ent_state_r[off_entry] <= i_off_tb.data[ent_rec_r[off_entry].state_word*32+:32];
    end
  end

  // staging array: element e in bank (e / 16) mod 4, row e / 64 of the entry
  logic [      ENTRY_W-1:0]             wr_entry;
  logic [  RBEAT_IDX_W-1:0]             wr_index;
  logic [     LANES*32-1:0]             wr_data;
  logic                                 wr_valid;
  logic                                 wr_fp32;
  logic [        ROW_W-1:0]             wr_row;
  logic [ENTRY_W+ROW_W-1:0]             wr_addr;
  logic [        BANKS-1:0]             wr_bank_en;
  logic [ENTRY_W+ROW_W-1:0]             rd_addr;
  logic [       BANK_W-1:0]             rd_bank;
  logic [       BANK_W-1:0]             rd_bank_r;
  logic [        BANKS-1:0][WORD_W-1:0] rd_word;

  assign wr_entry = on_take ? on_entry : off_entry;
  assign wr_index = on_take ? i_on_tb.beat : i_off_tb.beat;
  assign wr_data  = on_take ? i_on_tb.data : i_off_tb.data;
  assign wr_fp32  = (on_take ? i_on_tb.fmt : i_off_tb.fmt) == FMT_FP32;
  assign wr_valid = on_take || (off_take && !i_off_tb.state);
  assign wr_row   = wr_fp32 ? wr_index[ROW_W:1] : wr_index[ROW_W-1:0];
  assign wr_addr  = {wr_entry, wr_row};
  assign rd_bank  = i_rd_beat[BANK_W-1:0];
  assign rd_addr  = {head, i_rd_beat[PBEAT_IDX_W-1:BANK_W]};

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [WORD_W-1:0] bank_wdata;

    // an FP32 beat covers two banks, the pair chosen by the beat's parity
    assign wr_bank_en[bank] = !wr_fp32 || wr_index[0] == bank[1];
    assign bank_wdata = wr_fp32 ? wr_data[(bank%2)*WORD_W+:WORD_W] : wr_data[bank*WORD_W+:WORD_W];

    msm_ram_1r1w #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (i_rd_valid && rd_bank == BANK_W'(bank)),
        .i_raddr(rd_addr),
        .o_rdata(rd_word[bank]),
        .i_we   (wr_valid && wr_bank_en[bank]),
        .i_waddr(wr_addr),
        .i_wdata(bank_wdata)
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_bank_r <= rd_bank;
    end
  end

  assign o_rd_data = rd_word[rd_bank_r];

  // head of the window
  assign o_head_valid = window_valid && ent_tgt_done_r[head]
      && (i_optim == OPT_SGD || ent_st_done_r[head]);
  always_comb begin
    o_head            = '0;
    o_head.kind       = UPD_ROW;
    o_head.bag        = oldest_r;
    o_head.table_id   = ent_rec_r[head].table_id;
    o_head.uniq       = ent_rec_r[head].uniq;
    o_head.tier       = ent_rec_r[head].tier;
    o_head.fmt        = ent_rec_r[head].fmt;
    o_head.dim        = ent_rec_r[head].dim;
    o_head.line       = ent_rec_r[head].line;
    o_head.lines      = ent_rec_r[head].lines;
    o_head.state_line = ent_rec_r[head].state_line;
    o_head.state_word = ent_rec_r[head].state_word;
  end
  assign o_head_state = ent_state_r[head];
  assign o_head_tgt_poison = ent_tgt_poison_r[head];
  assign o_head_st_poison = ent_st_poison_r[head];

`ifndef SYNTHESIS
  // the window holds consecutive bags, one entry each, and admits no record
  // at or beyond the oldest bag plus ENTRIES
  logic [BAG_SLOT_W-1:0] load_dist;

  assign load_dist = i_rec.bag - oldest_r;

  a_rec_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rec_valid && window_valid |-> load_dist == BAG_SLOT_W'(count_r));
  a_admit_rec_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load && window_valid |-> load_dist < BAG_SLOT_W'(ENTRIES));
  a_window_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r <= COUNT_W'(ENTRIES) && 32'(count_r) == $countones(
      ent_valid_r
  ));

  logic [BAG_SLOT_W-1:0] on_dist;
  logic [BAG_SLOT_W-1:0] off_dist;

  assign on_dist  = i_on_tb.bag - oldest_r;
  assign off_dist = i_off_tb.bag - oldest_r;

  a_admit_on_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    on_take |-> window_valid && on_dist < BAG_SLOT_W'(ENTRIES));
  a_admit_off_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    off_take |-> window_valid && off_dist < BAG_SLOT_W'(ENTRIES));
  a_load_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> !ent_valid_r[load_entry]);
  a_load_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> i_rec.kind == UPD_ROW);
  a_retire_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_retire |-> o_head_valid && ent_valid_r[head] && ent_bag_r[head] == oldest_r);
  a_read_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> o_head_valid);
  a_on_no_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_on_tb_valid |-> !i_on_tb.state);
  a_on_fmt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    on_take |-> i_on_tb.fmt == ent_rec_r[on_entry].fmt && ent_rec_r[on_entry].tier == TIER_ON);
  a_off_fmt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    off_take && !i_off_tb.state |-> i_off_tb.fmt == ent_rec_r[off_entry].fmt
      && ent_rec_r[off_entry].tier == TIER_OFF);
  a_state_adagrad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    off_take && i_off_tb.state |-> i_optim == OPT_ADAGRAD && i_off_tb.beat_last);
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(on_take && off_take && !i_off_tb.state));
  a_on_tb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_on_tb_valid && !o_on_tb_ready |=> i_on_tb_valid && $stable(
      i_on_tb
  ));
  a_off_tb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_off_tb_valid && !o_off_tb_ready |=> i_off_tb_valid && $stable(
      i_off_tb
  ));
  a_rec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rec_valid && !o_rec_ready |=> i_rec_valid && $stable(
      i_rec
  ));

  // window full, a beat of a later bag held on either reducer
  c_full_on_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    &ent_valid_r && i_on_tb_valid && on_dist >= BAG_SLOT_W'(ENTRIES));
  c_full_off_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    &ent_valid_r && i_off_tb_valid && off_dist >= BAG_SLOT_W'(ENTRIES));
`endif

endmodule
