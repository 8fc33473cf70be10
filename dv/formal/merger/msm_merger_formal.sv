module msm_merger_formal
  import msm_pkg::*;
#(
    parameter int SLOTS = 4,
    parameter int ACCEPT_BOUND = 12,
    parameter int DIM_LIMIT = MAX_DIM,
    parameter bit CREDIT_AT_RELEASE = 1'b0,
    parameter bit PATHS_IDLE = 1'b0,
    localparam int PATHS_MAX = 2
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_admit,
    input logic                 i_admit_on,
    input logic                 i_admit_off,
    input logic [    DIM_W-1:0] i_admit_dim,
    input logic                 i_close_valid,
    input ofmt_e                i_close_ofmt,
    input logic                 i_close_err,
    input logic                 i_close_bwd,
    input logic [PATHS_MAX-1:0] i_path_valid,
    input logic [PATHS_MAX-1:0] i_path_err,
    input logic                 i_vb_ready,
    input logic                 i_gb_ready
);

  localparam int SLOT_W = $clog2(SLOTS);
  localparam int SEQ_W = SLOT_W + 2;
  localparam int COUNT_W = PBEAT_IDX_W + 1;
  localparam int WAIT_W = $clog2(ACCEPT_BOUND + 2);
  localparam int ADD_STAGES = FP_ADD_STAGES;

  // bags are numbered in admission order; a bag's slot is its number modulo SLOTS
  function automatic logic [SLOT_W-1:0] slot_of(input logic [SEQ_W-1:0] seq);
    return seq[SLOT_W-1:0];
  endfunction

  logic    close_ready;
  close_t  close;
  logic    path_ready [PATHS_MAX];
  pbeat_t  path_beat  [PATHS_MAX];
  logic    vb_valid;
  vbeat_t  vb;
  logic    gb_valid;
  gbeat_t  gb;
  logic    slot_free;
  logic    bag_done;
  logic    log_valid;
  errlog_t log_entry;
  logic    idle;

  msm_merger #(
      .SLOTS(SLOTS)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_close_valid(i_close_valid),
      .o_close_ready(close_ready),
      .i_close      (close),
      .i_on_valid   (i_path_valid[0]),
      .o_on_ready   (path_ready[0]),
      .i_on         (path_beat[0]),
      .i_off_valid  (i_path_valid[1]),
      .o_off_ready  (path_ready[1]),
      .i_off        (path_beat[1]),
      .o_vb_valid   (vb_valid),
      .i_vb_ready   (i_vb_ready),
      .o_vb         (vb),
      .o_gb_valid   (gb_valid),
      .i_gb_ready   (i_gb_ready),
      .o_gb         (gb),
      .o_slot_free  (slot_free),
      .o_bag_done   (bag_done),
      .o_log_valid  (log_valid),
      .o_log        (log_entry),
      .o_idle       (idle)
  );

  // reset in the first cycle only
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  e_reset :
  assume property (@(posedge i_clk) i_rst_n == !first_r);

  // front end: admission on a free slot credit, close records in bag order
  logic [SEQ_W-1:0] admit_seq_r;
  logic [SEQ_W-1:0] close_seq_r;
  logic [SEQ_W-1:0] freed_seq_r;
  logic [SLOTS-1:0][PATHS_MAX-1:0] has_rows_r;
  logic [SLOTS-1:0][DIM_W-1:0] dim_r;
  logic [2**SEQ_W-1:0] bwd_r;
  logic [SEQ_W-1:0] in_use;
  logic admit;
  logic close_accept;

  assign in_use       = admit_seq_r - freed_seq_r;
  assign admit        = i_admit && in_use < SEQ_W'(SLOTS);
  assign close_accept = i_close_valid && close_ready;

  // A slot counts as complete only with its close record in. This is the merger's own
  // definition, and it is restated here for the proofs that cut the completion flags.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_complete_closed
    always_comb begin
      e_complete_closed : assume (!u_dut.complete[slot] || u_dut.close_held_r[slot]);
    end
  end

  e_paths_idle :
  assume property (@(posedge i_clk) !PATHS_IDLE || i_path_valid == '0);
  e_close_admitted :
  assume property (@(posedge i_clk) !i_close_valid || close_seq_r != admit_seq_r);
  e_dim :
  assume property (@(posedge i_clk) i_admit_dim != '0 && i_admit_dim <= DIM_W'(DIM_LIMIT));

  // the job tag carries the bag number, so the output order is visible
  always_comb begin
    close          = '0;
    close.bag      = BAG_SLOT_W'(slot_of(close_seq_r));
    close.tag      = JOB_TAG_W'(close_seq_r);
    close.dim      = dim_r[slot_of(close_seq_r)];
    close.pool     = POOL_SUM;
    close.ofmt     = i_close_ofmt;
    close.rows_on  = BAG_LEN_W'(has_rows_r[slot_of(close_seq_r)][0]);
    close.rows_off = BAG_LEN_W'(has_rows_r[slot_of(close_seq_r)][1]);
    close.err      = ERR_W'(i_close_err);
    close.bwd      = i_close_bwd;
  end

  // paths: partials of the bags with rows on the path, in bag order, beats in order,
  // a beat held until taken; a bag without rows on the path is passed over
  logic [PATHS_MAX-1:0][SEQ_W-1:0] path_seq_r;
  logic [PATHS_MAX-1:0][PBEAT_IDX_W-1:0] path_index_r;
  logic [PATHS_MAX-1:0] path_held_r;
  logic [PATHS_MAX-1:0] path_held_err_r;
  logic [PATHS_MAX-1:0] path_take;
  logic [PATHS_MAX-1:0] path_open;
  logic [PATHS_MAX-1:0] path_skip;
  logic [PATHS_MAX-1:0][PBEAT_IDX_W-1:0] path_final;

  for (genvar path = 0; path < PATHS_MAX; path++) begin : g_path
    logic [SLOT_W-1:0] slot;

    assign slot = slot_of(path_seq_r[path]);
    assign path_open[path] = path_seq_r[path] != admit_seq_r;
    assign path_skip[path] = path_open[path] && !has_rows_r[slot][path];
    assign path_final[path] = PBEAT_IDX_W'((dim_r[slot] - 1'b1) >> 4);
    assign path_take[path] = i_path_valid[path] && path_ready[path];

    always_comb begin
      path_beat[path]           = '0;
      path_beat[path].bag       = BAG_SLOT_W'(slot);
      path_beat[path].beat      = path_index_r[path];
      path_beat[path].beat_last = path_index_r[path] == path_final[path];
      path_beat[path].err       = ERR_W'(i_path_err[path]);
    end

    e_path_legal :
    assume property (@(posedge i_clk) !i_path_valid[path] || (path_open[path] && !path_skip[path]));
    e_path_held :
    assume property (@(posedge i_clk)
      !path_held_r[path] || (i_path_valid[path] && i_path_err[path] == path_held_err_r[path]));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admit_seq_r  <= '0;
      close_seq_r  <= '0;
      freed_seq_r  <= '0;
      path_seq_r   <= '0;
      path_index_r <= '0;
      path_held_r  <= '0;
    end else begin
      if (admit) begin
        admit_seq_r                          <= admit_seq_r + 1'b1;
        has_rows_r[slot_of(admit_seq_r)]     <= {i_admit_off, i_admit_on};
        dim_r[slot_of(admit_seq_r)]          <= i_admit_dim;
      end
      if (close_accept) begin
        close_seq_r        <= close_seq_r + 1'b1;
        bwd_r[close_seq_r] <= i_close_bwd;
      end
      if (CREDIT_AT_RELEASE ? u_dut.rel_advance : slot_free) begin
        freed_seq_r <= freed_seq_r + 1'b1;
      end
      for (int path = 0; path < PATHS_MAX; path++) begin
        path_held_r[path] <= i_path_valid[path] && !path_ready[path];
        if (path_skip[path]) begin
          path_seq_r[path] <= path_seq_r[path] + 1'b1;
        end else if (path_take[path]) begin
          if (path_beat[path].beat_last) begin
            path_seq_r[path]   <= path_seq_r[path] + 1'b1;
            path_index_r[path] <= '0;
          end else begin
            path_index_r[path] <= path_index_r[path] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    path_held_err_r <= i_path_err;
  end

  // merger internals watched by the properties
  logic                   grant       [PATHS_MAX];
  logic [     SLOT_W-1:0] head_slot   [PATHS_MAX];
  logic [PBEAT_IDX_W-1:0] head_index  [PATHS_MAX];
  logic                   head_first  [PATHS_MAX];
  logic                   rel_step;
  logic                   rel_advance;
  logic [     SLOT_W-1:0] rel_slot;

  for (genvar path = 0; path < PATHS_MAX; path++) begin : g_watch
    assign grant[path]      = u_dut.grant[path];
    assign head_slot[path]  = u_dut.head_slot[path];
    assign head_index[path] = u_dut.head[path].beat;
    assign head_first[path] = u_dut.head_first[path];
  end

  assign rel_step    = u_dut.u_release.step;
  assign rel_advance = u_dut.rel_advance;
  assign rel_slot    = u_dut.rel_slot_r;

  // beats of each path granted into each slot, and the bags released and sent
  logic [SLOTS-1:0][PATHS_MAX-1:0][COUNT_W-1:0] granted_r;
  logic [SLOTS-1:0][PATHS_MAX-1:0][COUNT_W-1:0] sent_r;
  logic [SEQ_W-1:0] release_seq_r;
  logic [SEQ_W-1:0] out_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted_r     <= '0;
      sent_r        <= '0;
      release_seq_r <= '0;
      out_seq_r     <= '0;
    end else begin
      for (int path = 0; path < PATHS_MAX; path++) begin
        if (grant[path]) begin
          granted_r[head_slot[path]][path] <= granted_r[head_slot[path]][path] + 1'b1;
        end
        if (path_take[path]) begin
          sent_r[slot_of(path_seq_r[path])][path] <= sent_r[slot_of(path_seq_r[path])][path] + 1'b1;
        end
      end
      if (rel_advance) begin
        release_seq_r       <= release_seq_r + 1'b1;
        granted_r[rel_slot] <= '0;
        sent_r[rel_slot]    <= '0;
      end
      if ((vb_valid && i_vb_ready && vb.last) || (gb_valid && i_gb_ready && gb.beat_last)) begin
        out_seq_r <= out_seq_r + 1'b1;
      end
    end
  end

  // bounded response: cycles each path input waits with a beat
  logic [PATHS_MAX-1:0][WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int path = 0; path < PATHS_MAX; path++) begin
        if (!i_path_valid[path] || path_ready[path]) begin
          wait_r[path] <= '0;
        end else if (wait_r[path] <= WAIT_W'(ACCEPT_BOUND)) begin
          wait_r[path] <= wait_r[path] + 1'b1;
        end
      end
    end
  end

  // release read against the sums still on their way to the partial-sum banks
  logic read_hazard;

  always_comb begin
    read_hazard = u_dut.add_valid && u_dut.u_add.i_bank == u_dut.rel_rd_bank
        && u_dut.u_add.i_addr == u_dut.rel_rd_addr;
    if (u_dut.u_add.read_valid_r && u_dut.u_add.read_bank_r == u_dut.rel_rd_bank
        && u_dut.u_add.read_addr_r == u_dut.rel_rd_addr) begin
      read_hazard = 1'b1;
    end
    if (u_dut.u_add.op_valid_r && u_dut.u_add.op_bank_r == u_dut.rel_rd_bank
        && u_dut.u_add.op_addr_r == u_dut.rel_rd_addr) begin
      read_hazard = 1'b1;
    end
    for (int stage = 0; stage < ADD_STAGES; stage++) begin
      if (u_dut.u_add.sum_valid_r[stage] && u_dut.u_add.sum_bank_r[stage] == u_dut.rel_rd_bank
          && u_dut.u_add.sum_addr_r[stage] == u_dut.rel_rd_addr) begin
        read_hazard = 1'b1;
      end
    end
    read_hazard = read_hazard && u_dut.rel_rd_valid;
  end

  // properties
  logic ok_order;
  logic ok_release_order;
  logic ok_release;
  logic ok_slot_free;
  logic ok_slot_clean;
  logic ok_add_once;
  logic ok_no_hazard;
  logic ok_read_spacing;
  logic ok_accept;

  // bags leave in admission order, each after its close record, a backward bag
  // towards the optimizer and any other to the output stage
  assign ok_order = (!vb_valid || (vb.tag == JOB_TAG_W'(out_seq_r) && !bwd_r[out_seq_r]))
      && (!gb_valid || (gb.bag[SLOT_W-1:0] == slot_of(out_seq_r) && bwd_r[out_seq_r]));
  assign ok_release_order = !rel_step || (slot_of(release_seq_r) == rel_slot
                                          && release_seq_r != close_seq_r);

  // a bag is read out only once every path with rows has delivered its whole partial,
  // and a path without rows has delivered nothing
  always_comb begin
    logic [PBEAT_IDX_W-1:0] final_index;
    final_index = PBEAT_IDX_W'((dim_r[rel_slot] - 1'b1) >> 4);
    ok_release = 1'b1;
    for (int path = 0; path < PATHS_MAX; path++) begin
      if (rel_step && granted_r[rel_slot][path]
          != (has_rows_r[rel_slot][path] ? COUNT_W'(final_index) + 1'b1 : '0)) begin
        ok_release = 1'b0;
      end
    end
  end

  // the credit comes back only after the bag has been released and has left
  assign ok_slot_free = !slot_free || (freed_seq_r != out_seq_r && freed_seq_r != release_seq_r);

  // slot state holds the current bag of the slot and nothing older
  always_comb begin
    ok_slot_clean = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int index = 0; index < PART_BEATS; index++) begin
        if (u_dut.written_r[slot][index] != (COUNT_W'(index) < granted_r[slot][0]
                                             || COUNT_W'(index) < granted_r[slot][1])) begin
          ok_slot_clean = 1'b0;
        end
      end
    end
  end

  // each beat of a bag is written by its first partial and added once by its second
  always_comb begin
    ok_add_once = 1'b1;
    for (int path = 0; path < PATHS_MAX; path++) begin
      if (grant[path] && head_first[path]
          != (granted_r[head_slot[path]][1-path] <= COUNT_W'(head_index[path]))) begin
        ok_add_once = 1'b0;
      end
    end
  end

  assign ok_no_hazard = !read_hazard;

  // the release never reads one bank in two cycles running
  logic       read_prev_valid_r;
  logic [1:0] read_prev_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_prev_valid_r <= 1'b0;
    end else begin
      read_prev_valid_r <= u_dut.rel_rd_valid;
    end
    read_prev_bank_r <= u_dut.rel_rd_bank;
  end

  assign ok_read_spacing = !(u_dut.rel_rd_valid && read_prev_valid_r
                             && u_dut.rel_rd_bank == read_prev_bank_r);

  // either path input is taken within ACCEPT_BOUND cycles
  assign ok_accept = wait_r[0] <= WAIT_W'(ACCEPT_BOUND) && wait_r[1] <= WAIT_W'(ACCEPT_BOUND);

  // checked in the cycle itself, so the induction can lean on them
  always_comb begin
    if (i_rst_n) begin
      f_order : assert (ok_order);
      f_release_order : assert (ok_release_order);
      f_release : assert (ok_release);
      f_slot_free : assert (ok_slot_free);
      f_slot_clean : assert (ok_slot_clean);
      f_add_once : assert (ok_add_once);
      f_no_hazard : assert (ok_no_hazard);
      f_read_spacing : assert (ok_read_spacing);
      f_accept : assert (ok_accept);
    end
  end

  // Helper invariants for the induction. They tie every slot, every partial beat in the
  // skids, the add pipeline and the commit markers to the bag that the front end put
  // in the slot.
  localparam int WORD_ADDR_W = SLOT_W + PBEAT_IDX_W - 2;
  localparam int STAGES = ADD_STAGES + 2;

  logic [STAGES-1:0] add_path_r;

  always_ff @(posedge i_clk) begin
    add_path_r <= {add_path_r[STAGES-2:0], u_dut.add_path};
  end

  logic [STAGES-1:0] stage_valid;
  logic [STAGES-1:0][1:0] stage_bank;
  logic [STAGES-1:0][WORD_ADDR_W-1:0] stage_addr;

  assign stage_valid[0] = u_dut.u_add.read_valid_r;
  assign stage_bank[0]  = u_dut.u_add.read_bank_r;
  assign stage_addr[0]  = u_dut.u_add.read_addr_r;
  assign stage_valid[1] = u_dut.u_add.op_valid_r;
  assign stage_bank[1]  = u_dut.u_add.op_bank_r;
  assign stage_addr[1]  = u_dut.u_add.op_addr_r;
  for (genvar stage = 0; stage < ADD_STAGES; stage++) begin : g_stage
    assign stage_valid[stage+2] = u_dut.u_add.sum_valid_r[stage];
    assign stage_bank[stage+2]  = u_dut.u_add.sum_bank_r[stage];
    assign stage_addr[stage+2]  = u_dut.u_add.sum_addr_r[stage];
  end

  logic [SEQ_W-1:0] admitted;
  logic [SEQ_W-1:0] closed;
  logic [SLOTS-1:0] slot_live;
  logic [SLOTS-1:0] slot_closed;
  logic [SLOTS-1:0][SEQ_W-1:0] slot_age;
  logic [SLOTS-1:0][SEQ_W-1:0] slot_seq;
  logic [SLOTS-1:0][COUNT_W-1:0] slot_beats;

  assign admitted = admit_seq_r - release_seq_r;
  assign closed   = close_seq_r - release_seq_r;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic [SLOT_W-1:0] distance;

    assign distance          = SLOT_W'(slot) - slot_of(release_seq_r);
    assign slot_age[slot]    = SEQ_W'(distance);
    assign slot_seq[slot]    = release_seq_r + slot_age[slot];
    assign slot_live[slot]   = slot_age[slot] < admitted;
    assign slot_closed[slot] = slot_age[slot] < closed;
    assign slot_beats[slot]  = COUNT_W'(PBEAT_IDX_W'((dim_r[slot] - 1'b1) >> 4)) + 1'b1;
  end

  logic ok_h_seq;
  logic ok_h_records;
  logic ok_h_slots;
  logic ok_h_complete;
  logic ok_h_skid;
  logic ok_h_commit;
  logic ok_h_add;
  logic ok_h_release;

  assign ok_h_seq = admitted <= SEQ_W'(SLOTS) && closed <= admitted
      && admit_seq_r - freed_seq_r <= SEQ_W'(SLOTS)
      && release_seq_r - freed_seq_r <= admit_seq_r - freed_seq_r
      && freed_seq_r == (CREDIT_AT_RELEASE ? release_seq_r : out_seq_r - SEQ_W'(slot_free))
      && rel_slot == slot_of(release_seq_r);

  // close records against the bag admitted to each slot
  always_comb begin
    ok_h_records = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (u_dut.close_held_r[slot] != slot_closed[slot]) ok_h_records = 1'b0;
      if (slot_closed[slot] && (u_dut.rec_r[slot].dim != dim_r[slot]
                                || (u_dut.rec_r[slot].rows_on != '0) != has_rows_r[slot][0]
                                || (u_dut.rec_r[slot].rows_off != '0) != has_rows_r[slot][1]
                                || u_dut.rec_r[slot].bag[SLOT_W-1:0] != SLOT_W'(slot)
                                || u_dut.rec_r[slot].bwd != bwd_r[slot_seq[slot]]
                                || u_dut.rec_r[slot].tag != JOB_TAG_W'(slot_seq[slot]))) begin
        ok_h_records = 1'b0;
      end
      if (slot_live[slot] && (dim_r[slot] == '0 || dim_r[slot] > DIM_W'(DIM_LIMIT))) ok_h_records = 1'b0;
      if (PATHS_IDLE && (u_dut.u_on_skid.out_valid_r || u_dut.u_off_skid.out_valid_r
                         || u_dut.u_on_skid.spare_valid_r || u_dut.u_off_skid.spare_valid_r)) begin
        ok_h_records = 1'b0;
      end
      if (u_dut.path_err_r[slot][ERR_W-1:1] != '0 || (!slot_live[slot] && u_dut.path_err_r[slot] != '0)
          || (slot_closed[slot] && u_dut.rec_r[slot].err[ERR_W-1:1] != '0)) begin
        ok_h_records = 1'b0;
      end
    end
  end

  // partial beats sent and granted into each slot
  always_comb begin
    ok_h_slots = path_seq_r[0] - release_seq_r <= admitted
        && path_seq_r[1] - release_seq_r <= admitted;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int path = 0; path < PATHS_MAX; path++) begin
        logic [SEQ_W-1:0] pointer_age;
        logic [COUNT_W-1:0] expect_sent;
        pointer_age = path_seq_r[path] - release_seq_r;
        if (slot_age[slot] < pointer_age) begin
          expect_sent = has_rows_r[slot][path] ? slot_beats[slot] : '0;
        end else if (slot_age[slot] == pointer_age) begin
          expect_sent = COUNT_W'(path_index_r[path]);
        end else begin
          expect_sent = '0;
        end
        if (!slot_live[slot]) begin
          if (granted_r[slot][path] != '0 || sent_r[slot][path] != '0
              || u_dut.path_done_r[path][slot]) begin
            ok_h_slots = 1'b0;
          end
        end else begin
          if (sent_r[slot][path] != expect_sent || granted_r[slot][path] > sent_r[slot][path]) begin
            ok_h_slots = 1'b0;
          end
          if (u_dut.path_done_r[path][slot] && (!has_rows_r[slot][path]
                                                || granted_r[slot][path] != slot_beats[slot])) begin
            ok_h_slots = 1'b0;
          end
        end
      end
    end
    for (int path = 0; path < PATHS_MAX; path++) begin
      if (path_index_r[path] != '0 && (!path_open[path] || path_skip[path]
                                       || COUNT_W'(path_index_r[path]) >= slot_beats[slot_of(path_seq_r[path])])) begin
        ok_h_slots = 1'b0;
      end
    end
  end

  // beats waiting in the path skids are the ones sent and not yet granted
  always_comb begin
    ok_h_skid = 1'b1;
    for (int path = 0; path < PATHS_MAX; path++) begin
      logic   out_valid;
      logic   spare_valid;
      pbeat_t out_beat;
      pbeat_t spare_beat;
      logic [SLOT_W-1:0] out_slot;
      logic [SLOT_W-1:0] spare_slot;
      if (path == 0) begin
        out_valid   = u_dut.u_on_skid.out_valid_r;
        spare_valid = u_dut.u_on_skid.spare_valid_r;
        out_beat    = u_dut.u_on_skid.out_data_r;
        spare_beat  = u_dut.u_on_skid.spare_data_r;
      end else begin
        out_valid   = u_dut.u_off_skid.out_valid_r;
        spare_valid = u_dut.u_off_skid.spare_valid_r;
        out_beat    = u_dut.u_off_skid.out_data_r;
        spare_beat  = u_dut.u_off_skid.spare_data_r;
      end
      out_slot   = out_beat.bag[SLOT_W-1:0];
      spare_slot = spare_beat.bag[SLOT_W-1:0];
      if (spare_valid && !out_valid) ok_h_skid = 1'b0;
      if (out_valid && (!slot_live[out_slot] || !has_rows_r[out_slot][path]
                        || COUNT_W'(out_beat.beat) != granted_r[out_slot][path]
                        || out_beat.beat_last != (COUNT_W'(out_beat.beat) + 1'b1 == slot_beats[out_slot]))) begin
        ok_h_skid = 1'b0;
      end
      if (spare_valid && (!slot_live[spare_slot] || !has_rows_r[spare_slot][path]
                          || COUNT_W'(spare_beat.beat) != granted_r[spare_slot][path]
                                                        + COUNT_W'(spare_slot == out_slot)
                          || spare_beat.beat_last
                             != (COUNT_W'(spare_beat.beat) + 1'b1 == slot_beats[spare_slot]))) begin
        ok_h_skid = 1'b0;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (sent_r[slot][path] - granted_r[slot][path]
            != COUNT_W'(out_valid && out_slot == SLOT_W'(slot))
               + COUNT_W'(spare_valid && spare_slot == SLOT_W'(slot))) begin
          ok_h_skid = 1'b0;
        end
      end
    end
  end

  // a commit marker trails the last beat of its path, once per slot
  always_comb begin
    ok_h_commit = 1'b1;
    for (int path = 0; path < PATHS_MAX; path++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        int markers;
        markers = 0;
        for (int stage = 0; stage < STAGES; stage++) begin
          if (u_dut.commit_valid_r[path][stage] && u_dut.commit_slot_r[path][stage] == SLOT_W'(slot)) begin
            markers++;
          end
        end
        if (markers > 1 || (markers == 1 && (!slot_live[slot] || !has_rows_r[slot][path]
                                             || u_dut.path_done_r[path][slot]
                                             || granted_r[slot][path] != slot_beats[slot]))) begin
          ok_h_commit = 1'b0;
        end
        if (slot_live[slot] && has_rows_r[slot][path] && granted_r[slot][path] == slot_beats[slot]
            && markers == 0 && !u_dut.path_done_r[path][slot]) begin
          ok_h_commit = 1'b0;
        end
      end
    end
  end

  // an add in flight belongs to a beat both paths granted, and its path has not committed
  always_comb begin
    ok_h_add = 1'b1;
    for (int stage = 0; stage < STAGES; stage++) begin
      logic [SLOT_W-1:0] slot;
      logic [COUNT_W-1:0] index;
      logic path;
      logic marker_behind;
      slot  = stage_addr[stage][WORD_ADDR_W-1:WORD_ADDR_W-SLOT_W];
      index = COUNT_W'({stage_addr[stage][1:0], stage_bank[stage]});
      path  = add_path_r[stage];
      marker_behind = 1'b0;
      for (int later = 0; later <= stage; later++) begin
        if (u_dut.commit_valid_r[path][later] && u_dut.commit_slot_r[path][later] == slot) begin
          marker_behind = 1'b1;
        end
      end
      if (stage_valid[stage] && (!slot_live[slot] || !has_rows_r[slot][0] || !has_rows_r[slot][1]
                                 || index >= granted_r[slot][0] || index >= granted_r[slot][1]
                                 || (granted_r[slot][path] == slot_beats[slot] && !marker_behind))) begin
        ok_h_add = 1'b0;
      end
    end
  end

  // the release stage works on a complete, closed bag
  assign ok_h_complete = !u_dut.rel_ready_r || u_dut.complete[rel_slot];
  assign ok_h_release = (!u_dut.rel_ready_r
                         || (slot_closed[rel_slot]
                             && u_dut.rel_rec_r.dim == u_dut.rec_r[rel_slot].dim
                             && u_dut.rel_rec_r.rows_on == u_dut.rec_r[rel_slot].rows_on
                             && u_dut.rel_rec_r.rows_off == u_dut.rec_r[rel_slot].rows_off
                             && u_dut.rel_rec_r.bag == u_dut.rec_r[rel_slot].bag
                             && u_dut.rel_rec_r.ofmt == u_dut.rec_r[rel_slot].ofmt
                             && u_dut.rel_rec_r.tag == u_dut.rec_r[rel_slot].tag
                             && u_dut.rel_rec_r.bwd == u_dut.rec_r[rel_slot].bwd
                             && u_dut.rel_err_r == (u_dut.rec_r[rel_slot].err | u_dut.path_err_r[rel_slot])
                             && COUNT_W'(u_dut.u_release.beat_r) < slot_beats[rel_slot]))
      && (u_dut.rel_ready_r || u_dut.u_release.beat_r == '0)
      && (!read_prev_valid_r || !u_dut.rel_ready_r
          || (u_dut.u_release.beat_r != '0 && u_dut.u_release.beat_r[1:0] == read_prev_bank_r + 1'b1));

  always_comb begin
    if (i_rst_n) begin
      h_seq : assert (ok_h_seq);
      h_records : assert (ok_h_records);
      h_slots : assert (ok_h_slots);
      h_complete : assert (ok_h_complete);
      h_skid : assert (ok_h_skid);
      h_commit : assert (ok_h_commit);
      h_add : assert (ok_h_add);
      h_release : assert (ok_h_release);
    end
  end


  // Pooled beats between the release stage and the output, oldest first: the output
  // queue head and tail, a queue RAM read in flight, the queue RAM, then the multiply
  // pipeline. Their tags count up from the oldest bag not yet sent, one per last beat.
  // Inside the queue RAM each entry is tied to the next one by address, and only the
  // oldest and newest entries join the chain, which keeps the proof small.
  localparam int OUT_DEPTH = 16;
  localparam int OUT_PTR_W = 4;
  localparam int PIPE_ITEMS = FP_MUL_STAGES + 2;
  localparam int ITEMS = 5 + PIPE_ITEMS;
  localparam int LAST_BIT = JOB_TAG_W + 1;
  localparam int BWD_BIT = JOB_TAG_W + 2;
  localparam int BAG_LSB = JOB_TAG_W + 3;
  localparam int WORD_TOP = BAG_LSB + SLOT_W - 1;

  logic [ITEMS-1:0] item_valid;
  logic [ITEMS-1:0] item_last;
  logic [ITEMS-1:0] item_in_pipe;
  logic [ITEMS-1:0][JOB_TAG_W-1:0] item_tag;
  logic [ITEMS-1:0][PBEAT_IDX_W-1:0] item_beat;
  logic [ITEMS-1:0] item_bwd;
  logic [ITEMS-1:0][SLOT_W-1:0] item_bag;
  logic [1:0] out_occ;
  logic out_pend;
  logic [5:0] out_count;
  logic [OUT_PTR_W-1:0] out_rd_ptr;
  logic [OUT_PTR_W-1:0] out_wr_ptr;
  logic [OUT_PTR_W-1:0] out_newest;
  logic [WORD_TOP:0] out_head;
  logic [WORD_TOP:0] out_tail;
  logic [WORD_TOP:0] out_rdata;
  logic [OUT_DEPTH-1:0][WORD_TOP:0] out_word;
  logic [OUT_DEPTH-1:0] out_live;
  logic [OUT_DEPTH-1:0] out_linked;

  assign out_occ    = u_dut.u_release.u_out_fifo.g_ram.occ_r;
  assign out_pend   = u_dut.u_release.u_out_fifo.g_ram.rd_pend_r;
  assign out_count  = u_dut.u_release.u_out_fifo.g_ram.ram_count_r;
  assign out_rd_ptr = u_dut.u_release.u_out_fifo.g_ram.rd_ptr_r;
  assign out_wr_ptr = u_dut.u_release.u_out_fifo.g_ram.wr_ptr_r;
  assign out_newest = out_wr_ptr - 1'b1;
  assign out_head   = u_dut.u_release.u_out_fifo.g_ram.head_r[WORD_TOP:0];
  assign out_tail   = u_dut.u_release.u_out_fifo.g_ram.tail_r[WORD_TOP:0];
  assign out_rdata  = u_dut.u_release.u_out_fifo.g_ram.ram_rdata[WORD_TOP:0];

  for (genvar entry = 0; entry < OUT_DEPTH; entry++) begin : g_out_word
    logic [OUT_PTR_W-1:0] age;

    assign age = OUT_PTR_W'(entry) - out_rd_ptr;
    assign out_word[entry] =
        u_dut.u_release.u_out_fifo.g_ram.u_ram.g_macros.g_row[0].g_col[0].g_32x46.u_macro.mem[entry][WORD_TOP:0];
    assign out_live[entry] = 6'(age) < out_count;
    assign out_linked[entry] = 6'(age) + 6'd1 < out_count;
  end

  always_comb begin
    item_valid    = '0;
    item_last     = '0;
    item_in_pipe  = '0;
    item_tag      = '0;
    item_beat     = '0;
    item_bwd      = '0;
    item_bag      = '0;
    item_valid[0] = out_occ != '0;
    item_tag[0]   = out_head[JOB_TAG_W-1:0];
    item_last[0]  = out_head[LAST_BIT];
    item_bwd[0]   = out_head[BWD_BIT];
    item_bag[0]   = out_head[WORD_TOP:BAG_LSB];
    item_valid[1] = out_occ == 2'd2;
    item_tag[1]   = out_tail[JOB_TAG_W-1:0];
    item_last[1]  = out_tail[LAST_BIT];
    item_bwd[1]   = out_tail[BWD_BIT];
    item_bag[1]   = out_tail[WORD_TOP:BAG_LSB];
    item_valid[2] = out_pend;
    item_tag[2]   = out_rdata[JOB_TAG_W-1:0];
    item_last[2]  = out_rdata[LAST_BIT];
    item_bwd[2]   = out_rdata[BWD_BIT];
    item_bag[2]   = out_rdata[WORD_TOP:BAG_LSB];
    item_valid[3] = out_count != '0;
    item_tag[3]   = out_word[out_rd_ptr][JOB_TAG_W-1:0];
    item_last[3]  = out_word[out_rd_ptr][LAST_BIT];
    item_bwd[3]   = out_word[out_rd_ptr][BWD_BIT];
    item_bag[3]   = out_word[out_rd_ptr][WORD_TOP:BAG_LSB];
    item_valid[4] = out_count > 6'd1;
    item_tag[4]   = out_word[out_newest][JOB_TAG_W-1:0];
    item_last[4]  = out_word[out_newest][LAST_BIT];
    item_bwd[4]   = out_word[out_newest][BWD_BIT];
    item_bag[4]   = out_word[out_newest][WORD_TOP:BAG_LSB];
    for (int stage = 0; stage < PIPE_ITEMS; stage++) begin
      int item;
      item = 5 + stage;
      item_in_pipe[item] = 1'b1;
      if (stage < FP_MUL_STAGES + 1) begin
        item_valid[item] = u_dut.u_release.mul_side_r[FP_MUL_STAGES-stage].valid;
        item_tag[item]   = u_dut.u_release.mul_side_r[FP_MUL_STAGES-stage].tag;
        item_last[item]  = u_dut.u_release.mul_side_r[FP_MUL_STAGES-stage].last;
        item_beat[item]  = u_dut.u_release.mul_side_r[FP_MUL_STAGES-stage].beat;
        item_bwd[item]   = u_dut.u_release.mul_side_r[FP_MUL_STAGES-stage].bwd;
        item_bag[item]   = u_dut.u_release.mul_side_r[FP_MUL_STAGES-stage].bag[SLOT_W-1:0];
      end else begin
        item_valid[item] = u_dut.u_release.read_side_r.valid;
        item_tag[item]   = u_dut.u_release.read_side_r.tag;
        item_last[item]  = u_dut.u_release.read_side_r.last;
        item_beat[item]  = u_dut.u_release.read_side_r.beat;
        item_bwd[item]   = u_dut.u_release.read_side_r.bwd;
        item_bag[item]   = u_dut.u_release.read_side_r.bag[SLOT_W-1:0];
      end
    end
  end

  logic ok_h_out;

  always_comb begin
    logic [SEQ_W-1:0] expect_seq;
    logic [SEQ_W-1:0] ram_lasts;
    logic at_boundary;
    logic pipe_seen;
    logic [PBEAT_IDX_W-1:0] pipe_beat;
    int in_flight;
    int lasts;
    logic [SEQ_W-1:0] released;
    released = release_seq_r - out_seq_r;
    lasts = 0;
    ram_lasts = '0;
    expect_seq = out_seq_r;
    at_boundary = 1'b1;
    pipe_seen = 1'b0;
    pipe_beat = '0;
    in_flight = 0;
    ok_h_out = out_count <= 6'(OUT_DEPTH) && out_wr_ptr == out_rd_ptr + OUT_PTR_W'(out_count)
        && out_occ <= 2'd2 && 32'(out_occ) + 32'(out_pend) <= 2;

    // queue RAM entries, each against the next
    for (int entry = 0; entry < OUT_DEPTH; entry++) begin
      if (out_live[entry]) begin
        lasts = lasts + 32'(out_word[entry][LAST_BIT]);
        if (OUT_PTR_W'(entry) != out_newest) ram_lasts = ram_lasts + SEQ_W'(out_word[entry][LAST_BIT]);
      end
      if (out_live[entry] && out_word[entry][JOB_TAG_W-1:SEQ_W] != '0) ok_h_out = 1'b0;
      if (out_live[entry] && (out_word[entry][BWD_BIT] != bwd_r[out_word[entry][SEQ_W-1:0]]
                              || out_word[entry][WORD_TOP:BAG_LSB]
                                 != slot_of(out_word[entry][SEQ_W-1:0]))) begin
        ok_h_out = 1'b0;
      end
      if (out_linked[entry] && out_word[(entry+1)%OUT_DEPTH][SEQ_W-1:0]
          != out_word[entry][SEQ_W-1:0] + SEQ_W'(out_word[entry][LAST_BIT])) begin
        ok_h_out = 1'b0;
      end
    end

    // the chain from the oldest beat to the release stage
    for (int item = 0; item < ITEMS; item++) begin
      if (item_valid[item]) begin
        if (item_tag[item] != JOB_TAG_W'(expect_seq)) ok_h_out = 1'b0;
        if (item_bwd[item] != bwd_r[expect_seq] || item_bag[item] != slot_of(expect_seq)) begin
          ok_h_out = 1'b0;
        end
        if (item_in_pipe[item]) begin
          in_flight++;
          if (pipe_seen && item_beat[item] != (at_boundary ? '0 : pipe_beat + 1'b1)) ok_h_out = 1'b0;
          pipe_seen = 1'b1;
          pipe_beat = item_beat[item];
        end
        if (item != 3 && item != 4) lasts = lasts + 32'(item_last[item]);
        if (item == 3 && out_count > 6'd1) begin
          expect_seq = expect_seq + ram_lasts;
        end else begin
          expect_seq = expect_seq + SEQ_W'(item_last[item]);
        end
        at_boundary = item_last[item];
      end
    end
    if (expect_seq != release_seq_r || lasts != 32'(released) || released > SEQ_W'(SLOTS)) begin
      ok_h_out = 1'b0;
    end
    if (pipe_seen && u_dut.u_release.beat_r != (at_boundary ? '0 : pipe_beat + 1'b1)) ok_h_out = 1'b0;
    if (!at_boundary && (!u_dut.rel_ready_r || u_dut.u_release.beat_r == '0)) ok_h_out = 1'b0;
    if (32'(u_dut.u_release.flight_r) != in_flight
        || 32'(out_count) + 32'(out_occ) + 32'(out_pend) + in_flight > OUT_DEPTH) begin
      ok_h_out = 1'b0;
    end
  end

  always_comb begin
    if (i_rst_n) begin
      h_out : assert (ok_h_out);
    end
  end

  // reachability
  c_all_slots :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) in_use == SEQ_W'(SLOTS) && slot_free);
  c_both_paths :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    rel_advance && has_rows_r[rel_slot] == 2'b11 && u_dut.u_release.needs_read);
  c_slot_reused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) close_accept && close_seq_r == SEQ_W'(SLOTS));
  c_backward :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    gb_valid && i_gb_ready && gb.beat_last);

endmodule
