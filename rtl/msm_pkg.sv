package msm_pkg;

  // addressing
  localparam int ADDR_W = 48;
  localparam int LINE_BYTES = 64;
  localparam int LINE_W = 512;
  localparam int LINE_ADDR_W = ADDR_W - 6;
  localparam int PAGE_LINES = 64;

  // top-level size parameters, full size
  localparam int NUM_BANKS_FULL = 16;
  localparam int LANDING_BYTES_FULL = 65536;
  localparam int BANK_WORDS = 2048;

  // widest landing buffer, sets the field widths below
  localparam int LND_LINES_MAX = LANDING_BYTES_FULL / LINE_BYTES;
  localparam int LND_LINE_W = $clog2(LND_LINES_MAX);
  localparam int LND_SLOTS_MAX = LND_LINES_MAX / 4;
  localparam int LND_SLOT_W = $clog2(LND_SLOTS_MAX);
  localparam int MAX_WAITERS = 8;

  // tables, rows and bags
  localparam int NUM_TABLES = 256;
  localparam int TABLE_W = 8;
  localparam int MAP_COPIES = 2;
  localparam int NUM_RANGES = 16;
  localparam int RANGE_CNT_W = 5;
  localparam int MAX_DIM = 256;
  localparam int DIM_W = 9;
  localparam int MAX_ROW_LINES = 16;
  localparam int ROW_LINES_W = 5;
  localparam int MAX_BAG_LEN = 1024;
  localparam int BAG_LEN_W = 11;
  localparam int ORD_W = 24;
  localparam int STRIDE_W = 16;
  localparam int INDEX_W = 32;
  localparam int EXP_OFFSET_W = 5;

  // bag slots and jobs
  localparam int BAG_SLOTS = 64;
  localparam int BAG_SLOT_W = 6;
  localparam int RING_ENTRIES = 64;
  localparam int RING_PTR_W = 7;
  localparam int JOB_TAG_W = 16;
  localparam int BATCH_W = 24;
  localparam int NUM_T_W = 9;
  localparam int VEC_CNT_W = 32;

  // training backward path
  localparam int MAX_REFS = 2 ** 24 - 1;
  localparam int ROW_CNT_W = 24;
  localparam int UNIQ_W = 24;
  localparam int STAGE_ENTRIES = 8;
  localparam int STAGE_IDX_W = 3;
  localparam int MAX_PITCH = 16;
  localparam int PITCH_W = 5;

  // reducer and merger datapaths
  localparam int LANES = 64;
  localparam int RBEAT_W = 1024;
  localparam int RBEAT_LINES = 2;
  localparam int ROW_BEATS_MAX = 8;
  localparam int RBEAT_IDX_W = 3;
  localparam int PART_LANES = 16;
  localparam int PART_BEATS = MAX_DIM / PART_LANES;
  localparam int PBEAT_IDX_W = 4;

  // external interfaces
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int AXI_DATA_W = 512;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int HOST_ID_W = 4;
  localparam int TBL_ID_W = 7;
  localparam int TBL_IDS = 128;
  localparam int TBL_PORTS = 2;
  localparam int TBL_WID_W = 6;
  localparam int TBL_WIDS = 64;
  localparam int WR_INFO_W = TABLE_W + UNIQ_W;
  localparam int LOAD_ADDR_W = 32;
  localparam int LOAD_ID_W = 8;
  localparam int TUSER_W = 1 + JOB_TAG_W;

  // host read streams, one AXI ID each; writes use HOST_WR_ID
  localparam logic [HOST_ID_W-1:0] HOST_ID_TLIST = 4'd0;
  localparam logic [HOST_ID_W-1:0] HOST_ID_OFFSETS = 4'd1;
  localparam logic [HOST_ID_W-1:0] HOST_ID_INDICES = 4'd2;
  localparam logic [HOST_ID_W-1:0] HOST_ID_WEIGHTS = 4'd3;
  localparam logic [HOST_ID_W-1:0] HOST_ID_ROWS = 4'd4;
  localparam logic [HOST_ID_W-1:0] HOST_WR_ID = 4'd0;

  // AXI codes
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_64B = 3'd6;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // arithmetic
  localparam logic [31:0] FP32_QNAN = 32'h7FC0_0000;
  localparam logic [15:0] BF16_QNAN = 16'h7FC0;
  localparam logic [31:0] FP32_ONE = 32'h3F80_0000;
  localparam int FP_ADD_STAGES = 3;
  localparam int FP_MUL_STAGES = 2;
  localparam int OPT_STEP_STAGES = 38;

  // 6 and 7 are refused at a map commit
  typedef enum logic [2:0] {
    FMT_FP32 = 3'd0,
    FMT_BF16 = 3'd1,
    FMT_FP16 = 3'd2,
    FMT_INT8 = 3'd3,
    FMT_E4M3 = 3'd4,
    FMT_E5M2 = 3'd5
  } fmt_e;

  typedef enum logic [1:0] {
    POOL_SUM  = 2'd0,
    POOL_MEAN = 2'd1,
    POOL_WSUM = 2'd2,
    POOL_RSVD = 2'd3
  } pool_e;

  typedef enum logic {
    OFMT_FP32 = 1'b0,
    OFMT_BF16 = 1'b1
  } ofmt_e;

  typedef enum logic {
    OMODE_STREAM = 1'b0,
    OMODE_MEMORY = 1'b1
  } omode_e;

  typedef enum logic {
    TIER_OFF = 1'b0,
    TIER_ON  = 1'b1
  } tier_e;

  typedef enum logic {
    JOB_FWD = 1'b0,
    JOB_BWD = 1'b1
  } job_kind_e;

  typedef enum logic {
    OPT_SGD     = 1'b0,
    OPT_ADAGRAD = 1'b1
  } optim_e;

  typedef enum logic {
    GFMT_FP32 = 1'b0,
    GFMT_BF16 = 1'b1
  } gfmt_e;

  // forward row, gradient row, target row or state line of a backward bag
  typedef enum logic [1:0] {
    ROW_FWD    = 2'd0,
    ROW_GRAD   = 2'd1,
    ROW_TARGET = 2'd2,
    ROW_STATE  = 2'd3
  } row_kind_e;

  // error causes, one bit each; a poisoned bag carries the union of its causes
  typedef struct packed {
    logic wr_resp;
    logic stride_short;
    logic target_fmt;
    logic row_order;
    logic ref_bad;
    logic out_resp;
    logic table_bad;
    logic tlist_resp;
    logic csr_resp;
    logic bag_bad;
    logic row_addr;
    logic ecc_uncorr;
    logic row_resp;
  } err_t;

  localparam int ERR_W = $bits(err_t);

  // placement map
  typedef struct packed {
    logic [1:0] rsvd;
    fmt_e fmt;
    tier_e tier;
    logic [LINE_ADDR_W-1:0] base;
    logic [STRIDE_W-1:0] stride;
    logic [INDEX_W-1:0] last_row;
  } range_t;

  localparam int RANGE_W = $bits(range_t);

  typedef range_t [NUM_RANGES-1:0] map_word_t;

  localparam int MAP_WORD_W = $bits(map_word_t);
  localparam int MAP_STAGE_WORDS = MAP_WORD_W / 32;

  // exp_offset is two's complement, -16 to 15, and scales the table's FP8 ranges
  typedef struct packed {
    logic [EXP_OFFSET_W-1:0] exp_offset;
    logic [DIM_W-1:0] dim;
    logic [RANGE_CNT_W-1:0] count;
  } map_meta_t;

  typedef struct packed {
    logic write;
    logic copy;
    logic [TABLE_W-1:0] table_id;
    map_meta_t meta;
    map_word_t word;
  } map_cmd_t;

  // jobs
  typedef struct packed {
    logic [JOB_TAG_W-1:0] tag;
    logic copy;
    omode_e omode;
    ofmt_e ofmt;
    logic irq_en;
    job_kind_e kind;
    optim_e optim;
    gfmt_e gfmt;
    logic [31:0] lr;
    logic [31:0] eps;
    logic [BATCH_W-1:0] batch;
    logic [NUM_T_W-1:0] tables;
    logic [ADDR_W-1:0] tlist_addr;
    logic [ADDR_W-1:0] out_addr;
    logic [ADDR_W-1:0] bitmap_addr;
  } job_desc_t;

  typedef struct packed {
    logic [JOB_TAG_W-1:0] tag;
    job_kind_e kind;
    omode_e omode;
    logic irq_en;
    logic [ADDR_W-1:0] out_addr;
    logic [ADDR_W-1:0] bitmap_addr;
    logic [VEC_CNT_W-1:0] vectors;
    err_t err;
  } job_out_t;

  // rows
  // tpos is the table's position in the job's table list, sample_start marks the first
  // row of a sample on its tier and job_start the first of a job; the lookahead scheduler
  // keys its history on them
  typedef struct packed {
    row_kind_e kind;
    logic [TABLE_W-1:0] tpos;
    logic job_start;
    logic sample_start;
    logic [BAG_SLOT_W-1:0] bag;
    logic [ORD_W-1:0] ord;
    logic last;
    fmt_e fmt;
    logic [EXP_OFFSET_W-1:0] exp_offset;
    logic [DIM_W-1:0] dim;
    logic weighted;
    logic [31:0] weight;
  } row_meta_t;

  typedef struct packed {
    row_meta_t meta;
    logic [LINE_ADDR_W-1:0] line;
    logic [ROW_LINES_W-1:0] lines;
  } row_t;

  typedef struct packed {
    row_meta_t meta;
    logic [LINE_ADDR_W-1:0] line;
    logic [ROW_LINES_W-1:0] lines;
    logic port;
  } iss_t;

  typedef struct packed {
    logic [LND_SLOT_W-1:0] slot;
    logic [LND_LINE_W-1:0] ring;
    logic [LINE_ADDR_W-1:0] line;
    logic [ROW_LINES_W-1:0] lines;
    logic port;
  } rd_req_t;

  typedef struct packed {
    logic [LND_SLOT_W-1:0] slot;
    logic [LND_LINE_W-1:0] ring;
    logic last;
    logic err;
    logic [LINE_W-1:0] data;
  } lbeat_t;

  // credits handed back to the scheduler in one cycle
  typedef struct packed {
    logic [5:0] lines;
    logic [1:0] slots;
    logic [1:0] readers;
    logic [TBL_PORTS-1:0] ids;
  } cred_t;

  // row data into a reducer, two lines a beat
  typedef struct packed {
    row_meta_t meta;
    logic [RBEAT_IDX_W-1:0] beat;
    logic beat_last;
    err_t err;
    logic [RBEAT_W-1:0] data;
  } rbeat_t;

  // path partial into the merger, 16 FP32 a beat
  typedef struct packed {
    logic [BAG_SLOT_W-1:0] bag;
    logic [PBEAT_IDX_W-1:0] beat;
    logic beat_last;
    err_t err;
    logic [PART_LANES*32-1:0] data;
  } pbeat_t;

  typedef struct packed {
    logic [BAG_SLOT_W-1:0] bag;
    logic [JOB_TAG_W-1:0] tag;
    logic [BATCH_W-1:0] sample;
    logic [TABLE_W-1:0] table_id;
    logic [DIM_W-1:0] dim;
    pool_e pool;
    ofmt_e ofmt;
    logic [BAG_LEN_W-1:0] len;
    logic [ROW_CNT_W-1:0] rows_on;
    logic [ROW_CNT_W-1:0] rows_off;
    logic bwd;
    err_t err;
  } close_t;

  // target row or state line into the optimizer's staging, one reducer beat unpacked to FP32:
  // 64 lanes for 16-bit formats, the low 32 for FP32; a state line is beat 0 with its 16 words
  // in lanes 0 to 15
  typedef struct packed {
    logic [BAG_SLOT_W-1:0] bag;
    logic state;
    fmt_e fmt;
    logic [RBEAT_IDX_W-1:0] beat;
    logic beat_last;
    logic poison;
    logic [LANES*32-1:0] data;
  } tbeat_t;

  // aggregated gradient of a backward bag from the merger, 16 FP32 a beat, no mean or rounding
  typedef struct packed {
    logic [BAG_SLOT_W-1:0] bag;
    logic [PBEAT_IDX_W-1:0] beat;
    logic beat_last;
    err_t err;
    logic [PART_LANES*32-1:0] data;
  } gbeat_t;

  typedef enum logic [1:0] {
    UPD_JOB = 2'd0,
    UPD_ROW = 2'd1,
    UPD_END = 2'd2
  } upd_kind_e;

  // front end to optimizer, in bag order: a job record, one record per backward bag, an end record
  typedef struct packed {
    upd_kind_e kind;
    logic [JOB_TAG_W-1:0] tag;
    optim_e optim;
    logic [31:0] lr;
    logic [31:0] eps;
    logic [BAG_SLOT_W-1:0] bag;
    logic [TABLE_W-1:0] table_id;
    logic [UNIQ_W-1:0] uniq;
    tier_e tier;
    fmt_e fmt;
    logic [DIM_W-1:0] dim;
    logic [LINE_ADDR_W-1:0] line;
    logic [ROW_LINES_W-1:0] lines;
    logic [LINE_ADDR_W-1:0] state_line;
    logic [3:0] state_word;
  } upd_t;

  // optimizer write-back beat to a table port; the first beat carries the burst
  typedef struct packed {
    logic port;
    logic first;
    logic last;
    logic [LINE_ADDR_W-1:0] line;
    logic [ROW_LINES_W-1:0] beats;
    logic [WR_INFO_W-1:0] info;
    logic [AXI_STRB_W-1:0] strb;
    logic [LINE_W-1:0] data;
  } wbeat_t;

  // optimizer write of one tier line, a partial strobe is a read-modify-write
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [AXI_STRB_W-1:0] strb;
    logic [LINE_W-1:0] data;
  } twrite_t;

  // pooled vector into the output stage, 64 bytes a beat
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] keep;
    logic last;
    logic poison;
    logic [JOB_TAG_W-1:0] tag;
  } vbeat_t;

  typedef struct packed {
    logic [JOB_TAG_W-1:0] tag;
    logic [BATCH_W-1:0] sample;
    logic [TABLE_W-1:0] table_id;
    err_t cause;
  } errlog_t;

  typedef struct packed {
    logic enable;
    logic stop;
    logic full_credit;
    logic [LND_LINE_W:0] merge_window;
    logic [LND_LINE_W:0] sched_margin;
  } cfg_t;

  // register bus from msm_regs into msm_status, read data one cycle after the request
  typedef struct packed {
    logic valid;
    logic write;
    logic [9:0] addr;
    logic [31:0] wdata;
  } sreg_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic err;
  } sreg_rsp_t;

  // on-chip tier maintenance accesses, as granted and as tagged through the read pipeline
  typedef enum logic [2:0] {
    MOP_LOAD_READ    = 3'd0,
    MOP_READ_ERR     = 3'd1,
    MOP_RMW_READ     = 3'd2,
    MOP_WRITE        = 3'd3,
    MOP_RMW_WRITE    = 3'd4,
    MOP_SCRUB        = 3'd5,
    MOP_UPD_WRITE    = 3'd6,
    MOP_UPD_RMW_READ = 3'd7
  } mop_e;

  // lines that the tier's ecc reports in one cycle, one per read slot at most
  localparam int ECC_EV_W = 2;

  // Terms of the counted events as the units drive them. The status unit
  // forms the events after its own input, so the block's top holds no logic.
  typedef struct packed {
    logic on_busy;
    logic on_rb_valid;
    logic off_busy;
    logic off_rb_valid;
    logic off_wait;
    logic on_row_valid;
    logic on_row_ready;
    logic off_row_valid;
    logic off_row_ready;
    logic bag_done;
    logic merge_hit;
    logic [ECC_EV_W-1:0] ecc_corr;
    logic [ECC_EV_W-1:0] ecc_uncorr;
    logic tbl0_rvalid;
    logic tbl0_rready;
    logic tbl1_rvalid;
    logic tbl1_rready;
    logic out_tvalid;
    logic out_tready;
    logic row_updated;
    logic fe_skip;
    logic opt_skip;
    logic tbl0_awvalid;
    logic tbl0_awready;
    logic tbl1_awvalid;
    logic tbl1_awready;
  } stat_term_t;

  // counted events of one cycle; the ecc fields count lines
  typedef struct packed {
    logic on_busy;
    logic on_stall;
    logic off_busy;
    logic off_stall;
    logic off_wait;
    logic on_row;
    logic off_row;
    logic bag_done;
    logic merge_hit;
    logic [ECC_EV_W-1:0] ecc_corr;
    logic [ECC_EV_W-1:0] ecc_uncorr;
    logic tbl0_beat;
    logic tbl1_beat;
    logic out_stall;
    logic row_updated;
    logic [1:0] row_skipped;
    logic tbl0_write;
    logic tbl1_write;
  } stat_ev_t;

  // register map, byte offsets on the AXI4-Lite port
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_CTRL = 16'h0004;
  localparam logic [15:0] REG_STATUS = 16'h0008;
  localparam logic [15:0] REG_RING_PROD = 16'h000C;
  localparam logic [15:0] REG_RING_CONS = 16'h0010;
  localparam logic [15:0] REG_MERGE_WINDOW = 16'h0014;
  localparam logic [15:0] REG_SCHED_MARGIN = 16'h0018;
  localparam logic [15:0] REG_MAP_META = 16'h0020;
  localparam logic [15:0] REG_MAP_CMD = 16'h0024;
  localparam logic [15:0] REG_MAP_STAGE = 16'h0100;
  localparam logic [15:0] REG_JOB_STATUS = 16'h0200;
  localparam logic [15:0] REG_STAT_BASE = 16'h0400;
  localparam logic [15:0] REG_RING_BASE = 16'h1000;

  localparam logic [31:0] ID_VALUE = 32'h4D53_4D03;

  // CTRL fields
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_STOP = 1;
  localparam int CTRL_FULL_CREDIT = 2;

  // STATUS fields
  localparam int STATUS_IDLE = 0;
  localparam int STATUS_HALTED = 1;

  // MAP_CMD fields: table in [7:0], copy in [8], write in [9], busy in [31] on read
  localparam int MAP_CMD_COPY = 8;
  localparam int MAP_CMD_WRITE = 9;
  localparam int MAP_CMD_BUSY = 31;

  // status window, byte offsets from REG_STAT_BASE
  localparam logic [9:0] SREG_IRQ_STATUS = 10'h000;
  localparam logic [9:0] SREG_IRQ_ENABLE = 10'h004;
  localparam logic [9:0] SREG_ERRLOG_COUNT = 10'h010;
  localparam logic [9:0] SREG_ERRLOG_OVERFLOW = 10'h014;
  localparam logic [9:0] SREG_ERRLOG_HEAD0 = 10'h018;
  localparam logic [9:0] SREG_ERRLOG_HEAD1 = 10'h01C;
  localparam logic [9:0] SREG_ERRLOG_POP = 10'h020;
  localparam logic [9:0] SREG_ECC_ADDR = 10'h024;
  localparam logic [9:0] SREG_CYCLES = 10'h040;
  localparam logic [9:0] SREG_ON_BUSY = 10'h044;
  localparam logic [9:0] SREG_ON_STALL = 10'h048;
  localparam logic [9:0] SREG_OFF_BUSY = 10'h04C;
  localparam logic [9:0] SREG_OFF_STALL = 10'h050;
  localparam logic [9:0] SREG_OFF_WAIT = 10'h054;
  localparam logic [9:0] SREG_ON_ROWS = 10'h058;
  localparam logic [9:0] SREG_OFF_ROWS = 10'h05C;
  localparam logic [9:0] SREG_BAGS = 10'h060;
  localparam logic [9:0] SREG_MERGES = 10'h064;
  localparam logic [9:0] SREG_ECC_CORR = 10'h068;
  localparam logic [9:0] SREG_ECC_UNCORR = 10'h06C;
  localparam logic [9:0] SREG_TBL0_BEATS = 10'h070;
  localparam logic [9:0] SREG_TBL1_BEATS = 10'h074;
  localparam logic [9:0] SREG_OUT_STALL = 10'h078;
  localparam logic [9:0] SREG_ERRORS = 10'h07C;
  localparam logic [9:0] SREG_LAND_OCC = 10'h080;
  localparam logic [9:0] SREG_LAND_PEAK = 10'h084;
  localparam logic [9:0] SREG_ROWS_UPDATED = 10'h088;
  localparam logic [9:0] SREG_ROWS_SKIPPED = 10'h08C;
  localparam logic [9:0] SREG_TBL0_WRITES = 10'h090;
  localparam logic [9:0] SREG_TBL1_WRITES = 10'h094;

  // IRQ bits
  localparam int IRQ_JOB_DONE = 0;
  localparam int IRQ_ERROR = 1;

  // descriptor layouts, bit offsets within the 512-bit entry
  localparam int JD_TAG_LSB = 0;
  localparam int JD_COPY_BIT = 16;
  localparam int JD_OMODE_BIT = 17;
  localparam int JD_OFMT_BIT = 18;
  localparam int JD_IRQ_BIT = 19;
  localparam int JD_KIND_BIT = 20;
  localparam int JD_OPTIM_BIT = 21;
  localparam int JD_GFMT_BIT = 22;
  localparam int JD_LR_LSB = 320;
  localparam int JD_EPS_LSB = 352;
  localparam int JD_BATCH_LSB = 32;
  localparam int JD_TABLES_LSB = 64;
  localparam int JD_TLIST_LSB = 128;
  localparam int JD_OUT_LSB = 192;
  localparam int JD_BITMAP_LSB = 256;

  localparam int TD_TABLE_LSB = 0;
  localparam int TD_POOL_LSB = 8;
  localparam int TD_OFFSETS_LSB = 64;
  localparam int TD_INDICES_LSB = 128;
  localparam int TD_WEIGHTS_LSB = 192;

  // backward table descriptor; offsets, references and factors sit where the forward
  // descriptor keeps offsets, indices and weights
  localparam int TD_FACTORS_BIT = 10;
  localparam int TD_UNIQ_LSB = 32;
  localparam int TD_ROWS_LSB = 256;
  localparam int TD_GRAD_LSB = 320;
  localparam int TD_GROWS_LSB = 384;
  localparam int TD_PITCH_LSB = 416;
  localparam int TD_STATE_LSB = 448;

  function automatic job_desc_t job_decode(input logic [LINE_W-1:0] entry);
    job_desc_t job;
    job.tag = entry[JD_TAG_LSB+:JOB_TAG_W];
    job.copy = entry[JD_COPY_BIT];
    job.omode = omode_e'(entry[JD_OMODE_BIT]);
    job.ofmt = ofmt_e'(entry[JD_OFMT_BIT]);
    job.irq_en = entry[JD_IRQ_BIT];
    job.kind = job_kind_e'(entry[JD_KIND_BIT]);
    job.optim = optim_e'(entry[JD_OPTIM_BIT]);
    job.gfmt = gfmt_e'(entry[JD_GFMT_BIT]);
    job.lr = entry[JD_LR_LSB+:32];
    job.eps = entry[JD_EPS_LSB+:32];
    job.batch = entry[JD_BATCH_LSB+:BATCH_W];
    job.tables = entry[JD_TABLES_LSB+:NUM_T_W];
    job.tlist_addr = entry[JD_TLIST_LSB+:ADDR_W];
    job.out_addr = entry[JD_OUT_LSB+:ADDR_W];
    job.bitmap_addr = entry[JD_BITMAP_LSB+:ADDR_W];
    return job;
  endfunction

  // lines a row occupies, INT8 carries a 4-byte scale and bias after the padded elements
  function automatic logic [ROW_LINES_W-1:0] row_lines(input fmt_e fmt, input logic [DIM_W-1:0] dim);
    logic [11:0] bytes;
    unique case (fmt)
      FMT_FP32: bytes = {1'b0, dim, 2'b00};
      FMT_BF16, FMT_FP16: bytes = {2'b00, dim, 1'b0};
      FMT_E4M3, FMT_E5M2: bytes = {3'b000, dim};
      default: bytes = ({3'b000, dim} + 12'd7) & ~12'd3;
    endcase
    return ROW_LINES_W'((bytes + 12'd63) >> 6);
  endfunction

  // table port of an off-chip row, hashed from the line address above the 4 KB page;
  // the line within the page takes no part, so lint is told the low bits are unread
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic port_hash(input logic [LINE_ADDR_W-1:0] line);
    return ^line[LINE_ADDR_W-1:6];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // secded (72,64) hsiao code: the 56 weight-three columns in ascending
  // order, then the first eight weight-five columns
  localparam int SECDED_DATA_W = 64;
  localparam int SECDED_CHECK_W = 8;

  function automatic logic [SECDED_DATA_W-1:0][SECDED_CHECK_W-1:0] hsiao_columns();
    logic [SECDED_DATA_W-1:0][SECDED_CHECK_W-1:0] columns;
    int column;
    columns = '0;
    column  = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < 2 ** SECDED_CHECK_W; value++) begin
        if ($countones(value) == weight && column < SECDED_DATA_W) begin
          columns[column] = SECDED_CHECK_W'(value);
          column++;
        end
      end
    end
    return columns;
  endfunction

  localparam logic [SECDED_DATA_W-1:0][SECDED_CHECK_W-1:0] SECDED_COLUMNS = hsiao_columns();

endpackage
