// =============================================================================
// saw_ctx_pkg.sv : job table types and completion record layout
// =============================================================================

package saw_ctx_pkg;

  import saw_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Results of pulses already past the correlator arrive within DRAIN_MAX of
  // their last MAC cycle. The margin covers the registered abandon path.
  localparam int unsigned FLUSH_WAIT = DRAIN_MAX + 8;
  localparam int unsigned FLUSH_W = $clog2(FLUSH_WAIT + 1);
  localparam int unsigned CLAIM_PTR_W = $clog2(CLAIM_DEPTH);
  localparam int unsigned CLAIM_CNT_W = $clog2(CLAIM_DEPTH + 1);
  localparam int unsigned WATCHDOG_CNT_W = WDOG_W + $clog2(WDOG_UNIT);
  localparam int unsigned CREDIT_W = 16;
  localparam int unsigned SPARE_W = $clog2(CLAIM_DEPTH * CTX_PER_SITE + 1);
  localparam int unsigned RT_SLACK = 32;
  localparam int unsigned RT_MAX_EXH = (QUANTUM - RT_SLACK) / PULSE_WORK_EXH;
  localparam int unsigned RT_MAX_CF = (QUANTUM - RT_SLACK) / PULSE_WORK_CF;
  localparam int unsigned LCTX_FIELD_W = DESC_CTX_W;

  // ---------------------------------------------------------------------------
  // Descriptor fields
  // ---------------------------------------------------------------------------
  localparam int unsigned DESC_W = 256;
  localparam int unsigned DESC_PULSES_LSB = 32;
  localparam int unsigned DESC_WDOG_LSB = 64;
  localparam int unsigned DESC_TAG_LSB = 96;

  // Every bit that must be zero in a good descriptor
  localparam logic [DESC_W-1:0] DESC_RESERVED = {
    128'hFFFF_FFFF_FFFF_FFFF_FFFF_FFFF_FFFF_FFFF,
    32'h0000_0000,
    32'hFFFF_0000,
    32'hFFFF_0000,
    32'hFFFF_FCE0
  };

  // ---------------------------------------------------------------------------
  // Context state
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CTX_RUN           = 3'd0,
    CTX_REWIND        = 3'd1,
    CTX_ABORT_DRAIN   = 3'd2,
    CTX_ABORT_RELEASE = 3'd3,
    CTX_ABORT_CLOSE   = 3'd4,
    CTX_DOWN_DRAIN    = 3'd5,
    CTX_DOWN          = 3'd6
  } ctx_state_e;

  // Local context field of descriptors and records
  typedef logic [LCTX_FIELD_W-1:0] lctx_field_t;

  // Job fields that go into its record
  typedef struct packed {
    logic                rt;
    logic                rt_overrun;
    logic                window_skipped;
    logic [31:0]         tag;
    logic [31:0]         ready_cycle;
    logic [PCOUNT_W-1:0] done;
    logic [PCOUNT_W-1:0] passed;
    logic [PCOUNT_W-1:0] failed;
    logic [PCOUNT_W-1:0] invalid;
    logic [PCOUNT_W-1:0] overruns;
  } job_report_t;

  // One job slot
  typedef struct packed {
    logic                valid;
    logic [PCOUNT_W-1:0] pulses;
    logic [WDOG_W-1:0]   watchdog;
    logic                pulse_records;
    logic                rt_live;
    mode_e               mode;
    logic [SPAN_W-1:0]   span;
    rho_t                main_min;
    rho_t                side_max;
    logic                ready;
    logic                touch_due;
    logic                touch_sent;
    logic [PCOUNT_W-1:0] claimed;
    job_report_t         report;
  } job_t;

  // Fields of the active job that the scheduler reads with its offer
  typedef struct packed {
    logic              rt;
    logic              pulse_records;
    mode_e             mode;
    logic [SPAN_W-1:0] span;
    rho_t              main_min;
    rho_t              side_max;
  } offer_t;

  // Record queue entry, DONE_CYCLE is stamped on the way out
  typedef struct packed {
    logic              job;
    logic [SITE_W-1:0] site;
    logic [REC_W-1:0]  data;
  } rec_entry_t;

  // ---------------------------------------------------------------------------
  // Completion record layout
  // ---------------------------------------------------------------------------
  // Fields common to both records
  localparam int unsigned REC_TYPE_LSB = 0;
  localparam int unsigned REC_TYPE_W = 8;
  localparam int unsigned REC_CTX_LSB = 8;
  localparam int unsigned REC_TAG_LSB = 32;
  localparam int unsigned REC_TAG_W = 32;
  localparam int unsigned REC_CYCLE_W = 32;

  // Pulse record
  localparam int unsigned REC_GEN_LSB = 16;
  localparam int unsigned REC_VALID_BIT = 24;
  localparam int unsigned REC_EDGE_BIT = 25;
  localparam int unsigned REC_PASS_BIT = 26;
  localparam int unsigned REC_MODE_BIT = 27;
  localparam int unsigned REC_TS_LSB = 64;
  localparam int unsigned REC_TS_W = 64;
  localparam int unsigned REC_RHO_LSB = 128;
  localparam int unsigned REC_RHO_SIDE_LSB = 144;
  localparam int unsigned REC_RHO2_LSB = 160;
  localparam int unsigned REC_LAG_LSB = 192;
  localparam int unsigned REC_LAG_W = 8;
  localparam int unsigned REC_PHASE_LSB = 200;
  localparam int unsigned REC_INDEX_LSB = 208;
  localparam int unsigned REC_SEQ_LSB = 224;
  localparam int unsigned REC_SEQ_W = 31;

  // Job record
  localparam int unsigned REC_STATUS_LSB = 16;
  localparam int unsigned REC_STATUS_W = 8;
  localparam int unsigned REC_RT_OVERRUN_BIT = 24;
  localparam int unsigned REC_SKIPPED_BIT = 25;
  localparam int unsigned REC_RT_BIT = 26;
  localparam int unsigned REC_DONE_LSB = 64;
  localparam int unsigned REC_PASSED_LSB = 80;
  localparam int unsigned REC_FAILED_LSB = 96;
  localparam int unsigned REC_INVALID_LSB = 112;
  localparam int unsigned REC_READY_CYCLE_LSB = 128;
  localparam int unsigned REC_DONE_CYCLE_LSB = 160;
  localparam int unsigned REC_OVERRUNS_LSB = 192;

  function automatic lctx_field_t local_ctx(input logic [CTX_W-1:0] ctx);
    return LCTX_FIELD_W'(ctx & CTX_W'(CTX_PER_SITE - 1));
  endfunction

  function automatic logic [15:0] sat_inc16(input logic [15:0] value);
    return (value == 16'hFFFF) ? value : value + 16'd1;
  endfunction

  function automatic logic [REC_W-1:0] pulse_record(
      input logic [LCTX_FIELD_W-1:0] lctx, input logic [REC_TAG_W-1:0] tag,
      input logic [PCOUNT_W-1:0] index, input gen_t gen, input logic valid, input logic edge_hit,
      input logic pass, input mode_e mode, input logic [REC_TS_W-1:0] timestamp, input rho_t rho,
      input rho_t rho_side, input rho2_t rho2, input lag_t lag, input logic [PHASE_W-1:0] phase,
      input logic [REC_SEQ_W-1:0] seq);
    logic [REC_W-1:0] rec;
    rec                            = '0;
    rec[REC_TYPE_LSB+:REC_TYPE_W]  = REC_PULSE;
    rec[REC_CTX_LSB+:LCTX_FIELD_W] = lctx;
    rec[REC_GEN_LSB+:GEN_W]        = gen;
    rec[REC_VALID_BIT]             = valid;
    rec[REC_EDGE_BIT]              = edge_hit;
    rec[REC_PASS_BIT]              = pass;
    rec[REC_MODE_BIT]              = mode;
    rec[REC_TAG_LSB+:REC_TAG_W]    = tag;
    rec[REC_TS_LSB+:REC_TS_W]      = timestamp;
    rec[REC_RHO_LSB+:RHO_W]        = rho;
    rec[REC_RHO_SIDE_LSB+:RHO_W]   = rho_side;
    rec[REC_RHO2_LSB+:RHO2_W]      = rho2;
    rec[REC_LAG_LSB+:REC_LAG_W]    = REC_LAG_W'(lag);
    rec[REC_PHASE_LSB+:PHASE_W]    = phase;
    rec[REC_INDEX_LSB+:PCOUNT_W]   = index;
    rec[REC_SEQ_LSB+:REC_SEQ_W]    = seq;
    return rec;
  endfunction

  function automatic logic [REC_W-1:0] job_record(
      input logic [LCTX_FIELD_W-1:0] lctx, input job_status_e status, input job_report_t report);
    logic [REC_W-1:0] rec;
    rec                                   = '0;
    rec[REC_TYPE_LSB+:REC_TYPE_W]         = REC_JOB;
    rec[REC_CTX_LSB+:LCTX_FIELD_W]        = lctx;
    rec[REC_STATUS_LSB+:REC_STATUS_W]     = status;
    rec[REC_RT_OVERRUN_BIT]               = report.rt_overrun;
    rec[REC_SKIPPED_BIT]                  = report.window_skipped;
    rec[REC_RT_BIT]                       = report.rt;
    rec[REC_TAG_LSB+:REC_TAG_W]           = report.tag;
    rec[REC_DONE_LSB+:PCOUNT_W]           = report.done;
    rec[REC_PASSED_LSB+:PCOUNT_W]         = report.passed;
    rec[REC_FAILED_LSB+:PCOUNT_W]         = report.failed;
    rec[REC_INVALID_LSB+:PCOUNT_W]        = report.invalid;
    rec[REC_READY_CYCLE_LSB+:REC_CYCLE_W] = report.ready_cycle;
    rec[REC_OVERRUNS_LSB+:PCOUNT_W]       = report.overruns;
    return rec;
  endfunction

endpackage
