// =============================================================================
// saw_tc_pkg.sv : template cache internal types
// =============================================================================

package saw_tc_pkg;

  import saw_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned MSHR_W = $clog2(TC_MSHRS);
  localparam int unsigned MSHR_CNT_W = $clog2(TC_MSHRS + 1);
  localparam int unsigned DATA_ROWS = 2 * TC_SETS;
  localparam int unsigned DATA_ROW_W = TC_SET_W + 1;
  localparam int unsigned AGE_W = TC_WAY_W;
  localparam int unsigned LINE_BEATS = TC_LINE_B / (AXI_DATA_W / 8);
  localparam int unsigned LINE_BITS = 8 * TC_LINE_B;
  localparam int unsigned ORDER_DEPTH = 1 << $clog2(2 * WIN_ROWS);
  localparam int unsigned ORDER_IDX_W = $clog2(ORDER_DEPTH);
  localparam int unsigned RETRY_DEPTH = 4;
  localparam int unsigned PREFETCH_MSHRS = 2;
  localparam int unsigned TOUCH_MSHRS = 1;
  localparam int unsigned SLOTS = XCOR_SLOTS;
  localparam int unsigned TOUCH_CNT_W = TMPL_LINE_W + 1;

  typedef logic [TC_TAG_W-1:0] tc_tag_t;
  typedef logic [TC_SET_W-1:0] tc_set_t;
  typedef logic [TC_WAY_W-1:0] tc_way_t;
  typedef logic [AGE_W-1:0] tc_age_t;
  typedef logic [MSHR_W-1:0] mshr_idx_t;
  typedef logic [ORDER_IDX_W-1:0] order_idx_t;
  typedef logic [NUM_CTX-1:0] ctx_mask_t;
  typedef logic [CTX_W-1:0] ctx_id_t;
  typedef logic [SITE_W-1:0] site_id_t;
  typedef logic [TC_STREAM_W-1:0] stream_id_t;

  typedef struct packed {
    ctx_id_t ctx;
    tc_tag_t tag;
  } tag_entry_t;

  typedef struct packed {
    tc_tag_t tag;
    tc_set_t set;
  } tc_line_t;


  // ---------------------------------------------------------------------------
  // Lookup pipeline operations
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    OP_NONE       = 4'd0,
    OP_READ       = 4'd1,
    OP_REPLAY     = 4'd2,
    OP_ERROR      = 4'd3,
    OP_TOUCH      = 4'd4,
    OP_PROBE      = 4'd5,
    OP_INSTALL    = 4'd6,
    OP_INSTALL_HI = 4'd7,
    OP_FETCH      = 4'd8
  } op_e;

  typedef struct packed {
    op_e        kind;
    stream_id_t stream;
    ctx_id_t    ctx;
    tc_line_t   line;
    logic       half;
    order_idx_t entry;
    logic       epoch;
    mshr_idx_t  mshr;
    logic       aborted;
    logic       pulse_epoch;
  } tc_op_t;

  // Install pair of a completed fill
  typedef enum logic [1:0] {
    INSTALL_IDLE   = 2'd0,
    INSTALL_UPPER  = 2'd1,
    INSTALL_BUBBLE = 2'd2
  } install_phase_e;

  // ---------------------------------------------------------------------------
  // Order queue entries and miss registers
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ENT_WAIT   = 2'd0,
    ENT_NOMSHR = 2'd1,
    ENT_READY  = 2'd2,
    ENT_ERROR  = 2'd3
  } entry_state_e;

  typedef enum logic [2:0] {
    MSHR_FREE    = 3'd0,
    MSHR_ADDR    = 3'd1,
    MSHR_DATA    = 3'd2,
    MSHR_DONE    = 3'd3,
    MSHR_RESOLVE = 3'd4
  } mshr_state_e;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic needs_lookup(input op_e kind);
    return (kind == OP_READ) || (kind == OP_REPLAY) || (kind == OP_TOUCH) ||
        (kind == OP_PROBE) || (kind == OP_INSTALL) || (kind == OP_FETCH);
  endfunction

  // Set of a line in the copy of one context. The context number, bit
  // reversed, is XORed into the top of the index, so every context sees a
  // bijection of the sets and the copies of one template spread over them.
  function automatic tc_set_t set_of(input tc_set_t index, input ctx_id_t ctx);
    tc_set_t skew;
    skew = '0;
    for (int b = 0; b < CTX_W; b++) begin
      skew[TC_SET_W-1-b] = ctx[b];
    end
    return index ^ skew;
  endfunction

  function automatic logic has_stream(input op_e kind);
    return (kind == OP_READ) || (kind == OP_REPLAY) || (kind == OP_ERROR) || (kind == OP_FETCH);
  endfunction

  function automatic logic has_ctx(input op_e kind);
    return (kind == OP_READ) || (kind == OP_REPLAY) || (kind == OP_ERROR) || (kind == OP_TOUCH) ||
        (kind == OP_FETCH);
  endfunction

endpackage
