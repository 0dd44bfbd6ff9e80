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
  localparam int unsigned LCTX_FIELD_W = 5;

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
    logic [PCOUNT_W-1:0] claimed;
    job_report_t         report;
  } job_t;

  // Record queue entry, DONE_CYCLE is stamped on the way out
  typedef struct packed {
    logic              job;
    logic [SITE_W-1:0] site;
    logic [REC_W-1:0]  data;
  } rec_entry_t;

  // ---------------------------------------------------------------------------
  // Completion record layout
  // ---------------------------------------------------------------------------
  localparam int unsigned REC_DONE_CYCLE_LSB = 160;

  function automatic logic [15:0] sat_inc16(input logic [15:0] value);
    return (value == 16'hFFFF) ? value : value + 16'd1;
  endfunction

  function automatic logic [REC_W-1:0] pulse_record(
      input logic [LCTX_FIELD_W-1:0] lctx, input logic [31:0] tag, input logic [15:0] index,
      input gen_t gen, input logic valid, input logic edge_hit, input logic pass, input mode_e mode,
      input logic [63:0] timestamp, input rho_t rho, input rho_t rho_side, input rho2_t rho2,
      input lag_t lag, input logic [PHASE_W-1:0] phase, input logic [30:0] seq);
    logic [REC_W-1:0] rec;
    rec               = '0;
    rec[7:0]          = REC_PULSE;
    rec[12:8]         = lctx;
    rec[23:16]        = gen;
    rec[24]           = valid;
    rec[25]           = edge_hit;
    rec[26]           = pass;
    rec[27]           = mode;
    rec[63:32]        = tag;
    rec[127:64]       = timestamp;
    rec[143:128]      = rho;
    rec[159:144]      = rho_side;
    rec[190:160]      = rho2;
    rec[199:192]      = 8'(lag);
    rec[200+:PHASE_W] = phase;
    rec[223:208]      = index;
    rec[254:224]      = seq;
    return rec;
  endfunction

  function automatic logic [REC_W-1:0] job_record(
      input logic [LCTX_FIELD_W-1:0] lctx, input job_status_e status, input job_report_t report);
    logic [REC_W-1:0] rec;
    rec          = '0;
    rec[7:0]     = REC_JOB;
    rec[12:8]    = lctx;
    rec[23:16]   = status;
    rec[24]      = report.rt_overrun;
    rec[25]      = report.window_skipped;
    rec[26]      = report.rt;
    rec[63:32]   = report.tag;
    rec[79:64]   = report.done;
    rec[95:80]   = report.passed;
    rec[111:96]  = report.failed;
    rec[127:112] = report.invalid;
    rec[159:128] = report.ready_cycle;
    rec[207:192] = report.overruns;
    return rec;
  endfunction

endpackage
