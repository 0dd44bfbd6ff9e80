// =============================================================================
// saw_pkg.sv : build parameters, formats and unit interface types
// =============================================================================

`ifndef SAW_NUM_PORTS
`define SAW_NUM_PORTS 4
`endif
`ifndef SAW_NUM_CTX
`define SAW_NUM_CTX 16
`endif
`ifndef SAW_WIN_LEN
`define SAW_WIN_LEN 64
`endif
`ifndef SAW_NUM_PHASES
`define SAW_NUM_PHASES 16
`endif
`ifndef SAW_QUANTUM
`define SAW_QUANTUM 2048
`endif

package saw_pkg;

  // ---------------------------------------------------------------------------
  // Build parameters
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_PORTS = `SAW_NUM_PORTS;
  localparam int unsigned NUM_SITES = NUM_PORTS;
  localparam int unsigned NUM_CTX = `SAW_NUM_CTX;
  localparam int unsigned WIN_LEN = `SAW_WIN_LEN;
  localparam int unsigned NUM_PHASES = `SAW_NUM_PHASES;
  localparam int unsigned CTX_PER_SITE = NUM_CTX / NUM_SITES;

  localparam int unsigned SITE_W = (NUM_SITES > 1) ? $clog2(NUM_SITES) : 1;
  localparam int unsigned CTX_W = $clog2(NUM_CTX);
  localparam int unsigned CTX_SHIFT = $clog2(CTX_PER_SITE);
  localparam int unsigned LCTX_W = (CTX_PER_SITE > 1) ? CTX_SHIFT : 1;
  localparam int unsigned PHASE_W = $clog2(NUM_PHASES);

  // ---------------------------------------------------------------------------
  // Samples and rows
  // ---------------------------------------------------------------------------
  localparam int unsigned LANES = 8;
  localparam int unsigned SAMPLE_W = 12;
  localparam int unsigned CSAMPLE_W = 2 * SAMPLE_W;
  localparam int unsigned TDATA_W = LANES * CSAMPLE_W;
  localparam int unsigned ROW_BITS = 256;
  localparam int unsigned SLOT_BITS = 32;
  localparam int unsigned WIN_ROWS = WIN_LEN / LANES;
  localparam int unsigned WROW_W = $clog2(WIN_ROWS);
  localparam int unsigned LANE_IDX_W = $clog2(LANES);
  localparam int unsigned HALF_SLOT_W = SLOT_BITS / 2;

  typedef logic signed [SAMPLE_W-1:0] sample_t;

  // Stream lane and reference beat order: I in the low half
  typedef struct packed {
    sample_t q;
    sample_t i;
  } csample_t;

  typedef csample_t [LANES-1:0] beat_t;
  typedef logic [ROW_BITS-1:0] row_t;

  // Buffer row order: one 32-bit slot per sample, I in the low half
  function automatic beat_t row_to_beat(input row_t row);
    beat_t beat;
    for (int lane = 0; lane < LANES; lane++) begin
      beat[lane].i = row[SLOT_BITS*lane+:SAMPLE_W];
      beat[lane].q = row[SLOT_BITS*lane+HALF_SLOT_W+:SAMPLE_W];
    end
    return beat;
  endfunction

  // ---------------------------------------------------------------------------
  // Lags, groups and passes
  // ---------------------------------------------------------------------------
  localparam int NUM_LAGS = 64;
  localparam int LAG_MIN = -32;
  localparam int LAG_MAX = 31;
  localparam int GROUP_LAGS = 16;
  localparam int LAG_GROUPS = NUM_LAGS / GROUP_LAGS;
  localparam int LAG_W = 7;
  localparam int GROUP_CYCLES = WIN_ROWS;
  localparam int TAP_ROWS = (GROUP_LAGS + LANES) / LANES;
  localparam int SPAN_W = 5;

  typedef logic signed [LAG_W-1:0] lag_t;

  typedef enum logic {
    MODE_EXHAUSTIVE  = 1'b0,
    MODE_COARSE_FINE = 1'b1
  } mode_e;

  typedef enum logic {
    PASS_MAIN = 1'b0,
    PASS_FINE = 1'b1
  } pass_e;

  // ---------------------------------------------------------------------------
  // Arithmetic widths
  // ---------------------------------------------------------------------------
  localparam int unsigned CORR_W = 32;
  localparam int unsigned POWER_W = 63;
  localparam int unsigned ENERGY_W = 31;
  localparam int unsigned XMUL_W = POWER_W + ENERGY_W;
  localparam int unsigned RHO_W = 16;
  localparam int unsigned RHO2_W = 31;
  localparam int unsigned RHO2_FRAC = 30;

  typedef logic signed [CORR_W-1:0] corr_t;

  typedef struct packed {
    corr_t im;
    corr_t re;
  } ccorr_t;

  typedef logic [POWER_W-1:0] power_t;
  typedef logic [ENERGY_W-1:0] energy_t;
  typedef logic [RHO_W-1:0] rho_t;
  typedef logic [RHO2_W-1:0] rho2_t;

  // ---------------------------------------------------------------------------
  // Segments
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_SEG = 256;
  localparam int unsigned SEG_W = 8;
  localparam int unsigned SEG_ROWS = 32;
  localparam int unsigned SEG_ROW_W = 5;
  localparam int unsigned SEG_RD_LAT = 2;
  localparam int unsigned SEG_CNT_W = 9;
  localparam int unsigned REFCNT_W = $clog2(CTX_PER_SITE + 1);

  typedef logic [SEG_W-1:0] seg_id_t;

  typedef enum logic [1:0] {
    SEG_FREE      = 2'd0,
    SEG_WRITING   = 2'd1,
    SEG_CLAIMING  = 2'd2,
    SEG_COMMITTED = 2'd3
  } seg_state_e;

  // Header row fields
  localparam int unsigned HDR_TS_LSB = 0;
  localparam int unsigned HDR_TS_W = 64;
  localparam int unsigned HDR_SEQ_LSB = 64;
  localparam int unsigned HDR_SEQ_W = 32;
  localparam int unsigned HDR_PORT_LSB = 96;
  localparam int unsigned HDR_PORT_W = 8;
  localparam int unsigned HDR_FLAGS_LSB = 104;

  // ---------------------------------------------------------------------------
  // Timing constants
  // ---------------------------------------------------------------------------
  localparam int unsigned QUANTUM = `SAW_QUANTUM;
  localparam int unsigned CREDIT_UNIT = 8;
  localparam int unsigned T_CF = 16;
  localparam int unsigned DRAIN_MAX = 64;
  localparam int unsigned SWITCH_MAX = 16;
  localparam int unsigned WDOG_UNIT = 1024;
  localparam int unsigned CLAIM_DEPTH = 16;
  localparam int unsigned PULSE_WORK_EXH = LAG_GROUPS * NUM_PHASES * GROUP_CYCLES;
  localparam int unsigned PULSE_WORK_CF  = LAG_GROUPS * GROUP_CYCLES + T_CF
                                           + NUM_PHASES * GROUP_CYCLES;

  // ---------------------------------------------------------------------------
  // AXI
  // ---------------------------------------------------------------------------
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned QM_ID_W = 4;
  localparam int unsigned TC_ID_W = 2;
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;

  // Register fields shared between units
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned OVERRUN_W = 16;
  localparam int unsigned STAT_WORD_W = 4;

  typedef logic [AXI_ADDR_W-1:0] addr_t;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // ---------------------------------------------------------------------------
  // Template cache geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned TC_WAYS = 8;
  localparam int unsigned TC_SETS = 128;
  localparam int unsigned TC_LINE_B = 64;
  localparam int unsigned TC_MSHRS = 4;
  localparam int unsigned TC_SET_W = 7;
  localparam int unsigned TC_WAY_W = 3;
  localparam int unsigned TC_TAG_W = AXI_ADDR_W - TC_SET_W - 6;
  localparam int unsigned TC_STREAMS = 3;
  localparam int unsigned TC_STREAM_W = 2;
  localparam int unsigned TMPL_BYTES = NUM_PHASES * WIN_LEN * 4;
  localparam int unsigned TMPL_LINES = TMPL_BYTES / TC_LINE_B;
  localparam int unsigned TMPL_LINE_W = $clog2(TMPL_LINES);
  localparam int unsigned GEN_W = 8;

  typedef logic [AXI_ADDR_W-6-1:0] line_addr_t;
  typedef logic [AXI_ADDR_W-5-1:0] beat_addr_t;
  typedef logic [GEN_W-1:0] gen_t;

  // ---------------------------------------------------------------------------
  // Descriptor and completion records
  // ---------------------------------------------------------------------------
  localparam int unsigned REC_BYTES = 32;
  localparam int unsigned REC_W = 256;
  localparam int unsigned PCOUNT_W = 16;
  localparam int unsigned WDOG_W = 16;

  typedef enum logic [7:0] {
    REC_PULSE = 8'h01,
    REC_JOB   = 8'h02
  } rec_type_e;

  typedef enum logic [7:0] {
    JOB_OK       = 8'h00,
    JOB_BAD_DESC = 8'h01,
    JOB_TIMEOUT  = 8'h02,
    JOB_POISONED = 8'h03,
    JOB_ABORTED  = 8'h04
  } job_status_e;

  // Descriptor word 0
  localparam int unsigned DESC_CTX_LSB = 0;
  localparam int unsigned DESC_CTX_W = 5;
  localparam int unsigned DESC_RT_BIT = 8;
  localparam int unsigned DESC_PREC_BIT = 9;

  typedef struct packed {
    logic [31:0]         tag;
    logic [WDOG_W-1:0]   watchdog;
    logic [PCOUNT_W-1:0] pulses;
    logic                pulse_records;
    logic                rt;
    logic [LCTX_W-1:0]   lctx;
  } desc_t;

  // ---------------------------------------------------------------------------
  // Unit interfaces
  // ---------------------------------------------------------------------------

  // Capture row write into the window buffer
  typedef enum logic [1:0] {
    WR_DATA   = 2'd0,
    WR_HEADER = 2'd1,
    WR_CANCEL = 2'd2
  } wr_kind_e;

  typedef struct packed {
    wr_kind_e             kind;
    seg_id_t              seg;
    logic [SEG_ROW_W-1:0] row;
    row_t                 data;
  } seg_wr_t;

  // Window loader read
  typedef struct packed {
    seg_id_t              seg;
    logic [SEG_ROW_W-1:0] row;
  } seg_rd_t;

  // Commit notice and claim answer
  typedef struct packed {
    logic [SITE_W-1:0] site;
    seg_id_t           seg;
  } commit_t;

  typedef struct packed {
    seg_id_t             seg;
    logic [REFCNT_W-1:0] count;
  } claim_t;

  // Correlator pulse slots: running, next and suspended
  localparam int unsigned XCOR_SLOTS = 3;

  typedef logic [1:0] slot_t;
  typedef logic [3:0] ticket_t;

  // Pulse dispatched to the correlator
  typedef struct packed {
    ticket_t           ticket;
    logic [CTX_W-1:0]  ctx;
    logic [SITE_W-1:0] site;
    seg_id_t           seg;
    mode_e             mode;
    logic              rt;
    logic [SPAN_W-1:0] span;
    rho_t              main_min;
    rho_t              side_max;
    line_addr_t        tmpl_base;
    gen_t              gen;
  } pulse_t;


  // Correlator to normalizer tokens
  typedef struct packed {
    slot_t             slot;
    ticket_t           ticket;
    logic [CTX_W-1:0]  ctx;
    seg_id_t           seg;
    mode_e             mode;
    logic [SPAN_W-1:0] span;
    rho_t              main_min;
    rho_t              side_max;
    logic [63:0]       timestamp;
    logic [31:0]       seq;
    gen_t              gen;
  } norm_begin_t;

  typedef struct packed {
    slot_t slot;
    logic  last;
    beat_t data;
  } norm_win_t;

  typedef struct packed {
    slot_t              slot;
    logic [PHASE_W-1:0] phase;
    logic               first;
    logic               last;
    beat_t              data;
  } norm_ref_t;

  typedef struct packed {
    slot_t                   slot;
    pass_e                   pass;
    logic [PHASE_W-1:0]      phase;
    lag_t                    lag_start;
    logic                    first_of_phase;
    logic                    last_of_phase;
    logic                    last_of_pulse;
    ccorr_t [GROUP_LAGS-1:0] corr;
  } norm_group_t;

  // Normalizer result
  typedef struct packed {
    ticket_t            ticket;
    logic [CTX_W-1:0]   ctx;
    seg_id_t            seg;
    logic [63:0]        timestamp;
    logic [31:0]        seq;
    gen_t               gen;
    lag_t               lag;
    logic [PHASE_W-1:0] phase;
    rho_t               rho;
    rho_t               rho_side;
    rho2_t              rho2;
    logic               valid;
    logic               edge_hit;
    logic               pass;
    mode_e              mode;
  } result_t;

  // Template cache read
  typedef struct packed {
    slot_t            slot;
    logic             epoch;
    logic [CTX_W-1:0] ctx;
    beat_addr_t       addr;
  } tc_req_t;

  typedef struct packed {
    slot_t slot;
    logic  epoch;
    logic  err;
    row_t  data;
  } tc_rsp_t;

  // Template cache maintenance
  typedef enum logic [1:0] {
    TCM_INVAL_CTX  = 2'd0,
    TCM_INVAL_SITE = 2'd1,
    TCM_PURGE      = 2'd2,
    TCM_TOUCH      = 2'd3
  } tc_maint_op_e;

  typedef struct packed {
    tc_maint_op_e      op;
    logic [CTX_W-1:0]  ctx;
    logic [SITE_W-1:0] site;
    line_addr_t        base;
    gen_t              gen;
  } tc_maint_t;

  // Touch completion from the cache
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    gen_t             gen;
    logic             full;
  } tc_touch_done_t;

  // Completion record to the rings
  typedef struct packed {
    logic [SITE_W-1:0] site;
    logic [REC_W-1:0]  data;
  } cpl_t;

  // Per-context configuration from the registers
  typedef struct packed {
    line_addr_t        tmpl_base;
    gen_t              gen;
    mode_e             mode;
    logic [SPAN_W-1:0] span;
    rho_t              main_min;
    rho_t              side_max;
  } ctx_cfg_t;

  // Per-port capture configuration
  typedef struct packed {
    logic        enable;
    logic [31:0] threshold;
    logic [15:0] holdoff;
    logic [6:0]  pre;
  } cap_cfg_t;

  typedef struct packed {
    logic [31:0] triggers;
    logic [31:0] drop_noseg;
    logic [31:0] drop_drain;
    logic [31:0] committed;
  } cap_cnt_t;

  // Site containment, ERR_CAUSE bits and sequencer states
  localparam int unsigned CAUSE_W = 5;
  localparam int unsigned CAUSE_DESC_FETCH = 0;
  localparam int unsigned CAUSE_CPL_WRITE = 1;
  localparam int unsigned CAUSE_TIMEOUT = 2;
  localparam int unsigned CAUSE_POISON = 3;
  localparam int unsigned CAUSE_BAD_DESC = 4;
  localparam int unsigned RING_ERR_W = 2;

  typedef enum logic [2:0] {
    FAULT_RUN    = 3'd0,
    FAULT_ABORT  = 3'd1,
    FAULT_FLUSH  = 3'd2,
    FAULT_CLEAN  = 3'd3,
    FAULT_HALTED = 3'd4
  } fault_state_e;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [SITE_W-1:0] ctx_site(input logic [CTX_W-1:0] ctx);
    return SITE_W'(32'(ctx) >> CTX_SHIFT);
  endfunction

endpackage
