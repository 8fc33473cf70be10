package msm_fe_pkg;
  import msm_pkg::*;

  localparam int WORD_ADDR_W = ADDR_W - 2;
  localparam int REF_CNT_W = 25;
  localparam int JOB_CNT_W = 8;
  localparam int PITCH_LOG_W = 3;

  // array fetch chunks in elements; a reference chunk aligned to 1,024 words fills one 4 KB page
  localparam int ARRAY_CHUNK = 128;
  localparam int REF_CHUNK = MAX_BAG_LEN;

  // backward table descriptor as kept in the descriptor RAM
  typedef struct packed {
    logic [TABLE_W-1:0]     table_id;
    logic                   factors;
    logic [UNIQ_W-1:0]      uniq;
    logic [WORD_ADDR_W-1:0] offsets;
    logic [WORD_ADDR_W-1:0] refs;
    logic [WORD_ADDR_W-1:0] factors_addr;
    logic [WORD_ADDR_W-1:0] rows;
    logic [LINE_ADDR_W-1:0] grad_line;
    logic [31:0]            grad_rows;
    logic [PITCH_LOG_W-1:0] pitch_log;
    logic [WORD_ADDR_W-1:0] state;
  } bdesc_t;

  // backward job as handed to the walk; need is the completion count to wait for
  typedef struct packed {
    logic [JOB_TAG_W-1:0] tag;
    logic                 copy;
    optim_e               optim;
    gfmt_e                gfmt;
    logic [31:0]          lr;
    logic [31:0]          eps;
    logic [NUM_T_W-1:0]   tables;
    logic [JOB_CNT_W-1:0] need;
  } bjob_t;

  typedef enum logic [1:0] {
    BT_JOB   = 2'd0,
    BT_TABLE = 2'd1,
    BT_END   = 2'd2
  } btab_kind_e;

  // table queue entry between the descriptor read and the row walk
  typedef struct packed {
    btab_kind_e         kind;
    bjob_t              job;
    logic [TABLE_W-1:0] pos;
    bdesc_t             desc;
  } btab_t;

  typedef enum logic [2:0] {
    BR_JOB   = 3'd0,
    BR_TABLE = 3'd1,
    BR_BAG   = 3'd2,
    BR_SKIP  = 3'd3,
    BR_END   = 3'd4
  } brec_kind_e;

  typedef struct packed {
    logic [JOB_TAG_W-1:0] tag;
    optim_e               optim;
    gfmt_e                gfmt;
    logic [31:0]          lr;
    logic [31:0]          eps;
    logic [JOB_CNT_W-1:0] need;
  } rjob_t;

  typedef struct packed {
    logic [TABLE_W-1:0]      table_id;
    logic [TABLE_W-1:0]      pos;
    logic [DIM_W-1:0]        dim;
    logic [EXP_OFFSET_W-1:0] exp_offset;
    logic [ROW_LINES_W-1:0]  grad_lines;
    logic [LINE_ADDR_W-1:0]  grad_line;
    logic [PITCH_LOG_W-1:0]  pitch_log;
    logic [31:0]             grad_rows;
    logic                    factors;
  } rtable_t;

  typedef struct packed {
    logic [UNIQ_W-1:0]      uniq;
    logic [ROW_CNT_W-1:0]   refs;
    tier_e                  tier;
    fmt_e                   fmt;
    logic [LINE_ADDR_W-1:0] line;
    logic [ROW_LINES_W-1:0] lines;
    logic [LINE_ADDR_W-1:0] state_line;
    logic [3:0]             state_word;
  } rbag_t;

  typedef struct packed {
    logic [UNIQ_W-1:0] uniq;
    err_t              cause;
  } rskip_t;

  localparam int BREC_PAYLOAD_W = $bits(rbag_t);

  // walk record to the backward dispatch, the payload read as the kind says
  typedef struct packed {
    brec_kind_e                kind;
    logic [BREC_PAYLOAD_W-1:0] payload;
  } brec_t;

  // a completion count is reached once the done count has passed it, taken modulo the width
  function automatic logic count_reached(input logic [JOB_CNT_W-1:0] done,
                                         input logic [JOB_CNT_W-1:0] need);
    logic [JOB_CNT_W-1:0] diff;
    diff = done - need;
    return !diff[JOB_CNT_W-1];
  endfunction

  // lines of a gradient vector of dim elements
  function automatic logic [ROW_LINES_W-1:0] grad_row_lines(input gfmt_e gfmt,
                                                            input logic [DIM_W-1:0] dim);
    return row_lines(gfmt == GFMT_BF16 ? FMT_BF16 : FMT_FP32, dim);
  endfunction

  // formats the optimizer can write back
  function automatic logic trainable(input fmt_e fmt);
    return fmt == FMT_FP32 || fmt == FMT_BF16 || fmt == FMT_FP16;
  endfunction

endpackage
