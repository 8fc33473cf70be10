# the planted count_reached reads bit JOB_CNT_W-2 of the distance from a backward job's completion
# count to the done count. The two agree while the distance lies within -64 to 63. A backward job
# waits for the jobs handed to the output stage before it, at most RING_ENTRIES of which are taken
# and not complete, and it cannot complete before the backward dispatch has taken its job record,
# so the distance stays within -64 to 0 whenever the dispatch reads it.
# The walk between the job sequence and the dispatch keeps the records in hand-out order, and is
# replaced here by free record inputs. One backward job, chosen by a free input, is followed from
# its job record to the dispatch, and the agreement is proved for its record. Because any backward
# job can be chosen, the proof covers every job record the dispatch reads. read_slang defines
# SYNTHESIS, so the units' own assertions are not read. The formal frontend has no $onehot, so the
# proof's copy of msm_fe_job spells out its one use before it is read, and stops if the use is gone.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
!grep -q 'onehot(beat_pitch)' msm_fe_job.sv && sed -i -f onehot.sed msm_fe_job.sv
read_slang msm_pkg.sv msm_fe_pkg.sv msm_fifo.sv msm_csa_tree.sv msm_fe_job.sv msm_fe_bwd_disp.sv msm_fe_job_m77.sv --top msm_fe_job_m77
prep -top msm_fe_job_m77

[files]
gate/rtl/msm_pkg.sv
gate/rtl/msm_fe_pkg.sv
gate/rtl/common/msm_fifo.sv
gate/rtl/common/msm_csa_tree.sv
gate/rtl/msm_fe_job.sv
gate/rtl/msm_fe_bwd_disp.sv

[file onehot.sed]
s/\$onehot(beat_pitch)/(beat_pitch != '0 \&\& (beat_pitch \& (beat_pitch - 1'b1)) == '0)/

[file msm_fe_job_m77.sv]
module msm_fe_job_m77
  import msm_pkg::*;
  import msm_fe_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_job_valid,
    input job_desc_t             i_job,
    input logic                  i_req_ready,
    input logic                  i_beat_valid,
    input logic [    LINE_W-1:0] i_beat_data,
    input logic                  i_beat_err,
    input logic                  i_chk_ready,
    input logic                  i_chk_rsp_valid,
    input map_meta_t             i_chk_rsp_meta,
    input logic                  i_walk_ready,
    input logic                  i_walk_done,
    input logic                  i_bwalk_ready,
    input logic                  i_bwalk_done,
    input logic                  i_job_done,
    input logic                  i_jout_ready,
    input logic                  i_rec_valid,
    input brec_t                 i_rec,
    input logic                  i_ref_valid,
    input logic [           31:0] i_ref_data_0,
    input logic [           31:0] i_ref_data_1,
    input logic [            1:0] i_ref_err,
    input logic                  i_ref_two,
    input logic                  i_fac_valid,
    input logic [           31:0] i_fac_data_0,
    input logic [           31:0] i_fac_data_1,
    input logic [            1:0] i_fac_err,
    input logic                  i_slot_avail,
    input logic [BAG_SLOT_W-1:0] i_slot_seq,
    input logic                  i_upd_ready,
    input logic                  i_off_ready,
    input logic                  i_on_ready,
    input logic                  i_close_ready,
    input logic                  i_log_busy,
    input logic                  i_pick
);

  localparam logic [JOB_CNT_W-1:0] RING = JOB_CNT_W'(RING_ENTRIES);
  // job sequence states, by their encoding in msm_fe_job
  localparam logic [2:0] JOB_IDLE = 3'd0;
  localparam logic [2:0] JOB_WALK = 3'd7;

  // job sequence outputs
  logic                   job_ready;
  logic                   req_valid;
  logic [     ADDR_W-1:0] req_addr;
  logic [            6:0] req_beats;
  logic                   beat_ready;
  logic                   chk_valid;
  logic                   chk_copy;
  logic [    TABLE_W-1:0] chk_table;
  logic                   desc_we;
  logic [      TABLE_W:0] desc_addr;
  logic [    TABLE_W-1:0] desc_table;
  pool_e                  desc_pool;
  logic [   ADDR_W-3:0]   desc_offsets;
  logic [   ADDR_W-3:0]   desc_indices;
  logic [   ADDR_W-3:0]   desc_weights;
  logic                   bdesc_we;
  logic [    TABLE_W-1:0] bdesc_addr;
  bdesc_t                 bdesc;
  logic                   walk_valid;
  logic [  JOB_TAG_W-1:0] walk_tag;
  logic                   walk_copy;
  ofmt_e                  walk_ofmt;
  logic [    BATCH_W-1:0] walk_batch;
  logic [    NUM_T_W-1:0] walk_tables;
  logic                   walk_half;
  logic                   walk_hold;
  logic [  JOB_CNT_W-1:0] walk_need;
  logic                   bwalk_valid;
  bjob_t                  bwalk_job;
  logic [  JOB_CNT_W-1:0] done_cnt;
  logic                   jout_valid;
  job_out_t               jout;
  logic                   job_log_valid;
  errlog_t                job_log;
  logic                   job_idle;

  // dispatch outputs
  logic                   rec_ready;
  logic                   ref_ready;
  logic                   fac_ready;
  logic                   slot_take;
  logic                   upd_valid;
  upd_t                   upd;
  logic                   off_valid;
  row_t                   off_row;
  logic                   on_valid;
  row_t                   on_row;
  logic                   close_valid;
  close_t                 close;
  logic                   disp_log_valid;
  errlog_t                disp_log;
  logic                   skip;
  logic                   disp_idle;
  logic [           31:0] ref_data [2];
  logic [           31:0] fac_data [2];

  assign ref_data[0] = i_ref_data_0;
  assign ref_data[1] = i_ref_data_1;
  assign fac_data[0] = i_fac_data_0;
  assign fac_data[1] = i_fac_data_1;

  msm_fe_job u_job (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job_valid    (i_job_valid),
      .o_job_ready    (job_ready),
      .i_job          (i_job),
      .o_req_valid    (req_valid),
      .i_req_ready    (i_req_ready),
      .o_req_addr     (req_addr),
      .o_req_beats    (req_beats),
      .i_beat_valid   (i_beat_valid),
      .o_beat_ready   (beat_ready),
      .i_beat_data    (i_beat_data),
      .i_beat_err     (i_beat_err),
      .o_chk_valid    (chk_valid),
      .i_chk_ready    (i_chk_ready),
      .o_chk_copy     (chk_copy),
      .o_chk_table    (chk_table),
      .i_chk_rsp_valid(i_chk_rsp_valid),
      .i_chk_rsp_meta (i_chk_rsp_meta),
      .o_desc_we      (desc_we),
      .o_desc_addr    (desc_addr),
      .o_desc_table   (desc_table),
      .o_desc_pool    (desc_pool),
      .o_desc_offsets (desc_offsets),
      .o_desc_indices (desc_indices),
      .o_desc_weights (desc_weights),
      .o_bdesc_we     (bdesc_we),
      .o_bdesc_addr   (bdesc_addr),
      .o_bdesc        (bdesc),
      .o_walk_valid   (walk_valid),
      .i_walk_ready   (i_walk_ready),
      .o_walk_tag     (walk_tag),
      .o_walk_copy    (walk_copy),
      .o_walk_ofmt    (walk_ofmt),
      .o_walk_batch   (walk_batch),
      .o_walk_tables  (walk_tables),
      .o_walk_half    (walk_half),
      .o_walk_hold    (walk_hold),
      .o_walk_need    (walk_need),
      .i_walk_done    (i_walk_done),
      .o_bwalk_valid  (bwalk_valid),
      .i_bwalk_ready  (i_bwalk_ready),
      .o_bwalk_job    (bwalk_job),
      .i_bwalk_done   (i_bwalk_done),
      .i_job_done     (i_job_done),
      .o_done_cnt     (done_cnt),
      .o_jout_valid   (jout_valid),
      .i_jout_ready   (i_jout_ready),
      .o_jout         (jout),
      .o_log_valid    (job_log_valid),
      .o_log          (job_log),
      .o_idle         (job_idle)
  );

  msm_fe_bwd_disp u_disp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rec_valid  (i_rec_valid),
      .o_rec_ready  (rec_ready),
      .i_rec        (i_rec),
      .i_ref_valid  (i_ref_valid),
      .o_ref_ready  (ref_ready),
      .i_ref_data   (ref_data),
      .i_ref_err    (i_ref_err),
      .i_ref_two    (i_ref_two),
      .i_fac_valid  (i_fac_valid),
      .o_fac_ready  (fac_ready),
      .i_fac_data   (fac_data),
      .i_fac_err    (i_fac_err),
      .i_done_cnt   (done_cnt),
      .i_slot_avail (i_slot_avail),
      .i_slot_seq   (i_slot_seq),
      .o_slot_take  (slot_take),
      .o_upd_valid  (upd_valid),
      .i_upd_ready  (i_upd_ready),
      .o_upd        (upd),
      .o_off_valid  (off_valid),
      .i_off_ready  (i_off_ready),
      .o_off_row    (off_row),
      .o_on_valid   (on_valid),
      .i_on_ready   (i_on_ready),
      .o_on_row     (on_row),
      .o_close_valid(close_valid),
      .i_close_ready(i_close_ready),
      .o_close      (close),
      .i_log_busy   (i_log_busy),
      .o_log_valid  (disp_log_valid),
      .o_log        (disp_log),
      .o_skip       (skip),
      .o_idle       (disp_idle)
  );

  // reset in the first cycle only
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  e_reset :
  assume property (@(posedge i_clk) i_rst_n == !first_r);

  // interface counts
  typedef enum logic [1:0] {
    TR_IDLE,
    TR_PICKED,
    TR_PENDING,
    TR_TAKEN
  } track_e;

  logic                 take;
  logic                 jout_fire;
  logic                 handout;
  logic                 rec_job;
  logic                 rec_take;
  logic [JOB_CNT_W-1:0] taken_r;
  logic [JOB_CNT_W-1:0] records_r;
  track_e               track_r;
  logic [JOB_CNT_W-1:0] track_need_r;
  logic [JOB_CNT_W-1:0] ahead_r;
  rjob_t                rec_payload;
  logic [JOB_CNT_W-1:0] diff;
  logic [JOB_CNT_W-1:0] jout_cnt;

  assign take        = job_ready && i_job_valid;
  assign jout_fire   = jout_valid && i_jout_ready;
  assign handout     = bwalk_valid && i_bwalk_ready;
  assign rec_job     = i_rec_valid && i_rec.kind == BR_JOB;
  assign rec_take    = rec_job && rec_ready;
  assign rec_payload = rjob_t'(i_rec.payload[$bits(rjob_t)-1:0]);
  assign diff        = done_cnt - rec_payload.need;
  assign jout_cnt    = u_job.jout_cnt_r;

  // jobs taken from the ring, and job records handed to the walk and not yet dispatched
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r   <= '0;
      records_r <= '0;
    end else begin
      taken_r   <= taken_r + JOB_CNT_W'(take);
      records_r <= records_r + JOB_CNT_W'(handout) - JOB_CNT_W'(rec_take);
    end
  end

  // the chosen backward job, from its job record to its dispatch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r      <= TR_IDLE;
      track_need_r <= '0;
      ahead_r      <= '0;
    end else begin
      unique case (track_r)
        TR_IDLE: begin
          if (i_pick && jout_fire && jout.kind == JOB_BWD) begin
            track_r      <= TR_PICKED;
            track_need_r <= jout_cnt;
          end
        end
        TR_PICKED: begin
          if (handout) begin
            track_r <= TR_PENDING;
            ahead_r <= records_r - JOB_CNT_W'(rec_take);
          end
        end
        TR_PENDING: begin
          if (rec_take) begin
            if (ahead_r == '0) begin
              track_r <= TR_TAKEN;
            end else begin
              ahead_r <= ahead_r - 1'b1;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // the ring holds at most RING_ENTRIES jobs, from the one it offers to those taken and not complete
  e_ring :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_job_valid || JOB_CNT_W'(taken_r - done_cnt) < RING);

  // a completion only for a job handed to the output stage and not yet complete
  e_done :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_job_done || done_cnt != jout_cnt);

  // a backward job completes only after the dispatch has taken its job record
  e_bwd_done :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_job_done && (track_r == TR_PICKED || track_r == TR_PENDING) && done_cnt == track_need_r));

  // job records reach the dispatch in hand-out order, each carrying its own job's need
  e_record :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !rec_job || records_r != '0);
  e_record_need :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rec_job && track_r == TR_PENDING && ahead_r == '0) || rec_payload.need == track_need_r);

  // every job record in the walk belongs to a job that holds a ring entry
  e_record_count :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !handout || records_r < RING);

  // the planted compare agrees with the design's
  f_job_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rec_job && track_r == TR_PENDING && ahead_r == '0) || u_disp.job_go == !diff[JOB_CNT_W-1]);
  f_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rec_job && track_r == TR_PENDING && ahead_r == '0)
        || JOB_CNT_W'(rec_payload.need - done_cnt) <= RING);

  // counter invariants
  f_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_job.state_r == JOB_IDLE || u_job.run_r);
  f_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    JOB_CNT_W'(taken_r - jout_cnt) == JOB_CNT_W'(jout_valid));
  f_taken_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    JOB_CNT_W'(taken_r - done_cnt) <= RING && JOB_CNT_W'(jout_cnt - done_cnt) <= RING);
  f_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    track_r != TR_PICKED || (u_job.state_r == JOB_WALK && u_job.job_r.kind == JOB_BWD
        && u_job.need_r == track_need_r));
  f_track_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(track_r == TR_PICKED || track_r == TR_PENDING) || JOB_CNT_W'(track_need_r - done_cnt) <= RING);
  f_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    records_r <= RING && (track_r != TR_PENDING || ahead_r < records_r));

endmodule
