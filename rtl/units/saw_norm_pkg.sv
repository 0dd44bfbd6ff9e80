// =============================================================================
// saw_norm_pkg.sv : normalizer widths, latencies and records
// =============================================================================

package saw_norm_pkg;

  import saw_pkg::*;

  // ---------------------------------------------------------------------------
  // Slots and lag blocks
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_SLOTS = XCOR_SLOTS;
  localparam int unsigned BLOCK_LAGS = 4;
  localparam int unsigned GROUP_BLOCKS = GROUP_LAGS / BLOCK_LAGS;
  localparam int unsigned NUM_BLOCKS = NUM_LAGS / BLOCK_LAGS;
  localparam int unsigned BLOCK_W = $clog2(NUM_BLOCKS);
  localparam int unsigned LANE_W = $clog2(BLOCK_LAGS);
  localparam int unsigned LAG_IDX_W = $clog2(NUM_LAGS);

  // ---------------------------------------------------------------------------
  // Arithmetic widths
  // ---------------------------------------------------------------------------
  localparam int unsigned HALF_W = 16;
  localparam int unsigned DENOM_W = 2 * ENERGY_W;
  localparam int unsigned REM_W = DENOM_W + 2;
  localparam int unsigned QUOT_W = 32;
  localparam int unsigned DIV_STEPS = QUOT_W / 2;

  // ---------------------------------------------------------------------------
  // Stage counts
  // ---------------------------------------------------------------------------
  localparam int unsigned SIDE_LAT = 5;
  localparam int unsigned XCMP_LAT = 3;
  localparam int unsigned DIV_LAT = DIV_STEPS + 1;

  typedef logic [LAG_IDX_W-1:0] lag_idx_t;
  typedef logic [DENOM_W-1:0] denom_t;
  typedef logic [REM_W-1:0] denom3_t;
  typedef power_t [BLOCK_LAGS-1:0] block_t;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  // Winner of one evaluated phase
  typedef struct packed {
    slot_t              slot;
    logic               id;
    logic [PHASE_W-1:0] phase;
    lag_idx_t           lag;
    power_t             power;
    logic               start;
    logic               last;
    logic               coarse;
    logic               fine;
  } phase_rec_t;

  // Peak and side lobe of a finished pulse
  typedef struct packed {
    logic               ok;
    logic [PHASE_W-1:0] phase;
    lag_idx_t           lag;
    power_t             power;
    energy_t            energy;
    power_t             side_power;
    energy_t            side_energy;
  } pulse_final_t;

  // Header fields that travel to the result
  typedef struct packed {
    ticket_t          ticket;
    logic [CTX_W-1:0] ctx;
    seg_id_t          seg;
    mode_e            mode;
    rho_t             main_min;
    rho_t             side_max;
    logic [63:0]      timestamp;
    logic [31:0]      seq;
    gen_t             gen;
  } pulse_meta_t;

  // Lag index 0 is the lowest lag
  function automatic lag_t lag_of(input lag_idx_t index);
    return lag_t'({1'b0, index}) + lag_t'(LAG_MIN);
  endfunction

endpackage
