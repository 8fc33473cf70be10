package msm_xchg_pkg;

  import msm_pkg::*;

  // group
  localparam int NUM_INST = 8;
  localparam int INST_W = 3;
  localparam int XSEQ_W = 16;

  // receive buffer, one partition per source
  localparam int XCHG_PART_LINES = 128;
  localparam int XCHG_LINES = NUM_INST * XCHG_PART_LINES;
  localparam int XCHG_CREDIT_W = 8;
  localparam int XLINES_W = 5;
  localparam int XTIMEOUT_W = 32;
  localparam logic [XTIMEOUT_W-1:0] XTIMEOUT_RESET = 32'h0010_0000;

  typedef enum logic [1:0] {
    XK_PARTIAL = 2'd0,
    XK_CREDIT  = 2'd1,
    XK_MARKER  = 2'd2,
    XK_SYNC    = 2'd3
  } xkind_e;

  // header beat, tdata[71:0]; the bits above are zero when sent and ignored when received
  typedef struct packed {
    logic [XCHG_CREDIT_W-1:0] credit;
    logic rsvd;
    logic [XLINES_W-1:0] lines;
    logic poison;
    logic empty;
    logic [TABLE_W-1:0] tpos;
    logic [BATCH_W-1:0] sample;
    logic [XSEQ_W-1:0] seq;
    logic [INST_W-1:0] dest;
    logic [INST_W-1:0] src;
    xkind_e kind;
  } xhdr_t;

  localparam int XHDR_W = $bits(xhdr_t);

  // member item from the merger: a job marker, or one transfer of a member bag's packet
  typedef struct packed {
    logic marker;
    logic first;
    logic last;
    logic [INST_W-1:0] dest;
    logic [XSEQ_W-1:0] seq;
    logic [BATCH_W-1:0] sample;
    logic [TABLE_W-1:0] tpos;
    logic [XLINES_W-1:0] lines;
    logic empty;
    logic poison;
    logic [LINE_W-1:0] data;
  } xmem_t;

  // combine request of a home bag; sources leaves out this instance
  typedef struct packed {
    logic [XSEQ_W-1:0] seq;
    logic [BATCH_W-1:0] sample;
    logic [TABLE_W-1:0] tpos;
    logic [NUM_INST-1:0] sources;
    logic [XLINES_W-1:0] lines;
  } xreq_t;

  // combine response, one beat per line of a source's partial or one flag beat
  typedef struct packed {
    logic [INST_W-1:0] src;
    logic first;
    logic last;
    logic done;
    logic empty;
    logic poison;
    logic fail;
    logic [LINE_W-1:0] data;
  } xrsp_t;

  typedef struct packed {
    logic enable;
    logic [NUM_INST-1:0] peers;
    logic [XTIMEOUT_W-1:0] timeout;
  } xcfg_t;

  typedef struct packed {
    logic home_wait;
    logic [INST_W-1:0] wait_src;
    logic [NUM_INST-1:0] synced;
  } xstat_t;

  // events for the counters; failures and drops are counts, up to 3 a cycle
  localparam int XEVT_CNT_W = 2;

  typedef struct packed {
    logic pkt_sent;
    logic beat_sent;
    logic pkt_recv;
    logic beat_recv;
    logic home_wait;
    logic credit_wait;
    logic timeout;
    logic [XEVT_CNT_W-1:0] fail;
    logic sync;
    logic [XEVT_CNT_W-1:0] drop;
  } xevt_t;

  typedef enum logic [2:0] {
    XL_TIMEOUT  = 3'd0,
    XL_MISMATCH = 3'd1,
    XL_NEWER    = 3'd2,
    XL_SYNC     = 3'd3,
    XL_OVERFLOW = 3'd4,
    XL_CUT      = 3'd5
  } xlog_cause_e;

  typedef struct packed {
    xlog_cause_e cause;
    logic [INST_W-1:0] src;
    logic [XSEQ_W-1:0] seq;
    logic [BATCH_W-1:0] sample;
    logic [TABLE_W-1:0] tpos;
  } xlog_t;

  // a is older than b by serial arithmetic on the sequence numbers
  function automatic logic seq_older(input logic [XSEQ_W-1:0] a, input logic [XSEQ_W-1:0] b);
    logic [XSEQ_W-1:0] diff;
    diff = b - a;
    return diff != '0 && !diff[XSEQ_W-1];
  endfunction

endpackage
