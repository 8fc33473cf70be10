module msm_merger
  import msm_pkg::*;
#(
    parameter int SLOTS = BAG_SLOTS
) (
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_close_valid,
    output logic    o_close_ready,
    input  close_t  i_close,
    input  logic    i_on_valid,
    output logic    o_on_ready,
    input  pbeat_t  i_on,
    input  logic    i_off_valid,
    output logic    o_off_ready,
    input  pbeat_t  i_off,
    output logic    o_vb_valid,
    input  logic    i_vb_ready,
    output vbeat_t  o_vb,
    output logic    o_gb_valid,
    input  logic    i_gb_ready,
    output gbeat_t  o_gb,
    output logic    o_slot_free,
    output logic    o_bag_done,
    output logic    o_log_valid,
    output errlog_t o_log,
    output logic    o_idle
);

  localparam int BANKS = 4;
  localparam int BANK_W = 2;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int BANK_DEPTH = SLOTS * PART_BEATS / BANKS;
  localparam int WORD_ADDR_W = $clog2(BANK_DEPTH);
  localparam int WORD_W = PART_LANES * 32;
  localparam int PATHS = 2;
  localparam int PATH_ON = 0;
  localparam int PATH_OFF = 1;
  localparam int COMMIT_STAGES = FP_ADD_STAGES + 2;

  // close records
  logic                close_ready_r;
  close_t              rec_r         [SLOTS];
  logic   [ SLOTS-1:0] close_held_r;
  logic                close_accept;
  logic   [SLOT_W-1:0] close_slot;
  close_t              close_rec;

  // slots are the bag number modulo SLOTS
  assign o_close_ready = close_ready_r;
  assign close_accept  = i_close_valid && close_ready_r;
  assign close_slot    = i_close.bag[SLOT_W-1:0];

  // Only whether a path has rows is kept, so the upper count bits of every
  // record are constant and synthesis drops them.
  always_comb begin
    close_rec          = i_close;
    close_rec.rows_on  = ROW_CNT_W'(i_close.rows_on != '0);
    close_rec.rows_off = ROW_CNT_W'(i_close.rows_off != '0);
  end

  // path partial heads
  logic   head_valid[PATHS];
  logic   head_ready[PATHS];
  pbeat_t head      [PATHS];

  msm_skid #(
      .WIDTH($bits(pbeat_t))
  ) u_on_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_on_valid),
      .o_ready(o_on_ready),
      .i_data (i_on),
      .o_valid(head_valid[PATH_ON]),
      .i_ready(head_ready[PATH_ON]),
      .o_data (head[PATH_ON])
  );

  msm_skid #(
      .WIDTH($bits(pbeat_t))
  ) u_off_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_off_valid),
      .o_ready(o_off_ready),
      .i_data (i_off),
      .o_valid(head_valid[PATH_OFF]),
      .i_ready(head_ready[PATH_OFF]),
      .o_data (head[PATH_OFF])
  );

  // slot state: which beats hold a first partial, which paths are in
  logic [ PART_BEATS-1:0] written_r    [SLOTS];
  logic [      SLOTS-1:0] path_done_r  [PATHS];
  err_t                   path_err_r   [SLOTS];
  err_t                   path_err_nxt [SLOTS];

  // partial-sum port use: write back, then release read, then the paths
  logic                   wb_valid;
  logic [     BANK_W-1:0] wb_bank;
  logic [WORD_ADDR_W-1:0] wb_addr;
  logic [     WORD_W-1:0] wb_data;
  logic [      BANKS-1:0] wb_busy;
  logic                   rel_rd_valid;
  logic [     BANK_W-1:0] rel_rd_bank;
  logic [WORD_ADDR_W-1:0] rel_rd_addr;
  logic [      BANKS-1:0] bank_free;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_free
    assign wb_busy[bank]   = wb_valid && wb_bank == BANK_W'(bank);
    assign bank_free[bank] = !wb_busy[bank] && !(rel_rd_valid && rel_rd_bank == BANK_W'(bank));
  end

  logic [     SLOT_W-1:0] head_slot  [PATHS];
  logic [     BANK_W-1:0] head_bank  [PATHS];
  logic [WORD_ADDR_W-1:0] head_addr  [PATHS];
  logic                   head_first [PATHS];
  logic                   head_want  [PATHS];
  logic                   grant      [PATHS];
  logic                   conflict;
  logic                   prio_off_r;

  for (genvar path = 0; path < PATHS; path++) begin : g_head
    assign head_slot[path]  = head[path].bag[SLOT_W-1:0];
    assign head_bank[path]  = head[path].beat[BANK_W-1:0];
    assign head_addr[path]  = {head_slot[path], head[path].beat[PBEAT_IDX_W-1:BANK_W]};
    assign head_first[path] = !written_r[head_slot[path]][head[path].beat];
    assign head_want[path]  = head_valid[path] && bank_free[head_bank[path]];
    assign head_ready[path] = grant[path];
  end

  // one bank access per path, and one add a cycle
  assign conflict = head_want[PATH_ON] && head_want[PATH_OFF]
      && (head_bank[PATH_ON] == head_bank[PATH_OFF]
          || (!head_first[PATH_ON] && !head_first[PATH_OFF]));
  assign grant[PATH_ON] = head_want[PATH_ON] && (!conflict || !prio_off_r);
  assign grant[PATH_OFF] = head_want[PATH_OFF] && (!conflict || prio_off_r);

  // second partial of a beat: read, add, write back
  logic              add_valid;
  logic              add_on;
  logic              add_path;
  logic              add_idle;
  logic [WORD_W-1:0] ram_rdata [BANKS];

  assign add_on    = grant[PATH_ON] && !head_first[PATH_ON];
  assign add_valid = add_on || (grant[PATH_OFF] && !head_first[PATH_OFF]);
  assign add_path  = add_on ? 1'(PATH_ON) : 1'(PATH_OFF);

  msm_merger_add #(
      .SLOTS(SLOTS)
  ) u_add (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (add_valid),
      .i_on      (add_on),
      .i_bank    (head_bank[add_path]),
      .i_addr    (head_addr[add_path]),
      .i_data    (head[add_path].data),
      .i_rdata   (ram_rdata),
      .o_wb_valid(wb_valid),
      .o_wb_bank (wb_bank),
      .o_wb_addr (wb_addr),
      .o_wb_data (wb_data),
      .o_idle    (add_idle)
  );

  // partial-sum banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic                   ce;
    logic                   we;
    logic [WORD_ADDR_W-1:0] addr;
    logic [     WORD_W-1:0] wdata;
    logic                   on_hit;
    logic                   off_hit;

    assign on_hit  = grant[PATH_ON] && head_bank[PATH_ON] == BANK_W'(bank);
    assign off_hit = grant[PATH_OFF] && head_bank[PATH_OFF] == BANK_W'(bank);

    always_comb begin
      ce    = 1'b1;
      we    = 1'b0;
      addr  = rel_rd_addr;
      wdata = wb_data;
      if (wb_busy[bank]) begin
        we   = 1'b1;
        addr = wb_addr;
      end else if (rel_rd_valid && rel_rd_bank == BANK_W'(bank)) begin
        addr = rel_rd_addr;
      end else if (on_hit) begin
        we    = head_first[PATH_ON];
        addr  = head_addr[PATH_ON];
        wdata = head[PATH_ON].data;
      end else if (off_hit) begin
        we    = head_first[PATH_OFF];
        addr  = head_addr[PATH_OFF];
        wdata = head[PATH_OFF].data;
      end else begin
        ce = 1'b0;
      end
    end

    msm_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (ce),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(ram_rdata[bank])
    );
  end

  // A path counts as delivered once its last beat could have been written
  // back, so each beat's marker trails it by the add latency.
  logic              commit_valid_r[PATHS][COMMIT_STAGES];
  logic [SLOT_W-1:0] commit_slot_r [PATHS][COMMIT_STAGES];
  logic              commit_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int path = 0; path < PATHS; path++) begin
        for (int stage = 0; stage < COMMIT_STAGES; stage++) begin
          commit_valid_r[path][stage] <= 1'b0;
        end
      end
    end else begin
      for (int path = 0; path < PATHS; path++) begin
        commit_valid_r[path][0] <= grant[path] && head[path].beat_last;
        for (int stage = 1; stage < COMMIT_STAGES; stage++) begin
          commit_valid_r[path][stage] <= commit_valid_r[path][stage-1];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int path = 0; path < PATHS; path++) begin
      commit_slot_r[path][0] <= head_slot[path];
      for (int stage = 1; stage < COMMIT_STAGES; stage++) begin
        commit_slot_r[path][stage] <= commit_slot_r[path][stage-1];
      end
    end
  end

  always_comb begin
    commit_idle = 1'b1;
    for (int path = 0; path < PATHS; path++) begin
      for (int stage = 0; stage < COMMIT_STAGES; stage++) begin
        commit_idle = commit_idle && !commit_valid_r[path][stage];
      end
    end
  end

  // completion and release order
  logic   [ SLOTS-1:0] complete;
  logic   [SLOT_W-1:0] rel_slot_r;
  logic                rel_ready_r;
  close_t              rel_rec_r;
  err_t                rel_err_r;
  logic   [      31:0] rel_recip;
  logic                rel_advance;
  logic                release_idle;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_complete
    assign complete[slot] = close_held_r[slot]
        && (rec_r[slot].rows_on == '0 || path_done_r[PATH_ON][slot])
        && (rec_r[slot].rows_off == '0 || path_done_r[PATH_OFF][slot]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_slot_r  <= '0;
      rel_ready_r <= 1'b0;
    end else if (rel_advance) begin
      rel_slot_r  <= rel_slot_r + 1'b1;
      rel_ready_r <= 1'b0;
    end else begin
      rel_ready_r <= complete[rel_slot_r];
    end
  end

  always_ff @(posedge i_clk) begin
    rel_rec_r <= rec_r[rel_slot_r];
    rel_err_r <= rec_r[rel_slot_r].err | path_err_r[rel_slot_r];
  end

  msm_recip_rom u_recip (
      .i_clk  (i_clk),
      .i_en   (1'b1),
      .i_len  (rec_r[rel_slot_r].len),
      .o_recip(rel_recip)
  );

  msm_merger_release #(
      .SLOTS(SLOTS)
  ) u_release (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ready    (rel_ready_r),
      .i_rec      (rel_rec_r),
      .i_err      (rel_err_r),
      .i_recip    (rel_recip),
      .o_advance  (rel_advance),
      .i_wb_busy  (wb_busy),
      .o_rd_valid (rel_rd_valid),
      .o_rd_bank  (rel_rd_bank),
      .o_rd_addr  (rel_rd_addr),
      .i_rdata    (ram_rdata),
      .o_vb_valid (o_vb_valid),
      .i_vb_ready (i_vb_ready),
      .o_vb       (o_vb),
      .o_gb_valid (o_gb_valid),
      .i_gb_ready (i_gb_ready),
      .o_gb       (o_gb),
      .o_slot_free(o_slot_free),
      .o_log_valid(o_log_valid),
      .o_log      (o_log),
      .o_idle     (release_idle)
  );

  assign o_bag_done = o_slot_free;

  // error bits of each slot, from both paths at once
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      path_err_nxt[slot] = path_err_r[slot];
      for (int path = 0; path < PATHS; path++) begin
        if (grant[path] && head_slot[path] == SLOT_W'(slot)) begin
          path_err_nxt[slot] = path_err_nxt[slot] | head[path].err;
        end
      end
      if (rel_advance && rel_slot_r == SLOT_W'(slot)) begin
        path_err_nxt[slot] = '0;
      end
    end
  end

  // slot bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_ready_r <= 1'b0;
      close_held_r  <= '0;
      prio_off_r    <= 1'b0;
      for (int path = 0; path < PATHS; path++) begin
        path_done_r[path] <= '0;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        written_r[slot]  <= '0;
        path_err_r[slot] <= '0;
      end
    end else begin
      close_ready_r <= 1'b1;
      for (int slot = 0; slot < SLOTS; slot++) begin
        path_err_r[slot] <= path_err_nxt[slot];
      end
      if (conflict) begin
        prio_off_r <= !prio_off_r;
      end

      if (close_accept) begin
        close_held_r[close_slot] <= 1'b1;
      end

      for (int path = 0; path < PATHS; path++) begin
        if (grant[path] && head_first[path]) begin
          written_r[head_slot[path]][head[path].beat] <= 1'b1;
        end
        if (commit_valid_r[path][COMMIT_STAGES-1]) begin
          path_done_r[path][commit_slot_r[path][COMMIT_STAGES-1]] <= 1'b1;
        end
      end

      // The front end refills a slot only after its free pulse, which comes
      // later, so nothing else touches the slot in this cycle.
      if (rel_advance) begin
        close_held_r[rel_slot_r] <= 1'b0;
        written_r[rel_slot_r]    <= '0;
        for (int path = 0; path < PATHS; path++) begin
          path_done_r[path][rel_slot_r] <= 1'b0;
        end
      end
    end
  end

  // close records, one register per slot
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_rec
    always_ff @(posedge i_clk) begin
      if (close_accept && close_slot == SLOT_W'(slot)) begin
        rec_r[slot] <= close_rec;
      end
    end
  end

  assign o_idle = close_held_r == '0 && !head_valid[PATH_ON] && !head_valid[PATH_OFF]
      && add_idle && commit_idle && release_idle;

`ifndef SYNTHESIS
  localparam int ACCEPT_BOUND = 12;

  logic [PBEAT_IDX_W-1:0] expect_beat_r  [PATHS];
  logic [            3:0] accept_wait_r  [PATHS];
  logic [      PATHS-1:0] path_in_ready;
  logic [      PATHS-1:0] path_in_valid;
  logic                   commit_pending;

  assign path_in_valid = {i_off_valid, i_on_valid};
  assign path_in_ready = {o_off_ready, o_on_ready};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int path = 0; path < PATHS; path++) begin
        expect_beat_r[path] <= '0;
        accept_wait_r[path] <= '0;
      end
    end else begin
      for (int path = 0; path < PATHS; path++) begin
        if (grant[path]) begin
          expect_beat_r[path] <= head[path].beat_last ? '0 : expect_beat_r[path] + 1'b1;
        end
        if (!path_in_valid[path] || path_in_ready[path]) begin
          accept_wait_r[path] <= '0;
        end else if (accept_wait_r[path] != '1) begin
          accept_wait_r[path] <= accept_wait_r[path] + 1'b1;
        end
      end
    end
  end

  // a last partial beat of the slot being read out, not yet written back
  always_comb begin
    commit_pending = 1'b0;
    for (int path = 0; path < PATHS; path++) begin
      for (int stage = 0; stage < COMMIT_STAGES; stage++) begin
        if (commit_valid_r[path][stage] && commit_slot_r[path][stage] == rel_slot_r) begin
          commit_pending = 1'b1;
        end
      end
    end
  end

  a_close_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_accept |-> !close_held_r[close_slot]);
  a_on_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant[PATH_ON] |-> head[PATH_ON].beat == expect_beat_r[PATH_ON]
        && !path_done_r[PATH_ON][head_slot[PATH_ON]]);
  a_off_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant[PATH_OFF] |-> head[PATH_OFF].beat == expect_beat_r[PATH_OFF]
        && !path_done_r[PATH_OFF][head_slot[PATH_OFF]]);
  a_partial_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_held_r[head_slot[PATH_ON]] && grant[PATH_ON] && head[PATH_ON].beat_last |->
      32'(head[PATH_ON].beat) == (32'(rec_r[head_slot[PATH_ON]].dim) + 15) / 16 - 1);
  a_release_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rel_advance |-> complete[rel_slot_r] && close_held_r[rel_slot_r]);
  a_one_add :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(grant[PATH_ON] && grant[PATH_OFF] && head_bank[PATH_ON] == head_bank[PATH_OFF]));

  // a beat of each path into one slot in one cycle keeps the error bits of both
  logic              pair_r;
  logic [ ERR_W-1:0] pair_err_r;
  logic [SLOT_W-1:0] pair_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_r <= 1'b0;
    end else begin
      pair_r <= grant[PATH_ON] && grant[PATH_OFF] && head_slot[PATH_ON] == head_slot[PATH_OFF];
    end
    pair_err_r  <= head[PATH_ON].err | head[PATH_OFF].err;
    pair_slot_r <= head_slot[PATH_ON];
  end

  a_err_both_paths :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pair_r |-> (pair_err_r & ~path_err_r[pair_slot_r]) == '0);

  a_release_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_rd_valid |-> !commit_pending);
  a_on_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant[PATH_ON] && close_held_r[head_slot[PATH_ON]] |-> rec_r[head_slot[PATH_ON]].rows_on != '0);
  a_off_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant[PATH_OFF] && close_held_r[head_slot[PATH_OFF]] |-> rec_r[head_slot[PATH_OFF]].rows_off != '0);
  a_accept_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept_wait_r[PATH_ON] <= 4'(ACCEPT_BOUND) && accept_wait_r[PATH_OFF] <= 4'(ACCEPT_BOUND));
  a_slot_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_free |-> $past(
      (o_vb_valid && i_vb_ready && o_vb.last) || (o_gb_valid && i_gb_ready && o_gb.beat_last)
  ));
  a_gb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gb_valid && !i_gb_ready |=> o_gb_valid && $stable(
      o_gb
  ));
  a_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_vb_valid && o_gb_valid));
  a_vb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vb_valid && !i_vb_ready |=> o_vb_valid && $stable(
      o_vb
  ));

  // bag shapes and a full slot ring
  c_zero_length :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    close_accept && i_close.len == '0 && i_close.err == '0);
  c_onchip_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    close_accept && i_close.rows_on != '0 && i_close.rows_off == '0 && i_close.err == '0);
  c_offchip_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    close_accept && i_close.rows_off != '0 && i_close.rows_on == '0 && i_close.err == '0);
  c_slots_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &close_held_r);
  c_backward :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gb_valid && i_gb_ready && o_gb.beat_last && o_gb.err == '0);
`endif

endmodule
