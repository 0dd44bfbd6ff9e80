// =============================================================================
// saw_xcor.sv : correlator with window slots and sequencer
// =============================================================================

module saw_xcor
  import saw_pkg::*;
#(
    localparam int unsigned NUM_SLOTS = XCOR_SLOTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dispatch and correlator events
    input  logic                   i_disp_valid,
    output logic                   o_disp_ready,
    input  pulse_t                 i_disp,
    input  logic                   i_abandon_valid,
    input  logic   [    CTX_W-1:0] i_abandon_ctx,
    input  logic                   i_withdraw_valid,
    input  logic   [    CTX_W-1:0] i_withdraw_ctx,
    output logic                   o_occ_valid,
    output logic   [    CTX_W-1:0] o_occ_ctx,
    output logic                   o_start_valid,
    output logic   [    CTX_W-1:0] o_start_ctx,
    output logic                   o_end_valid,
    output logic   [    CTX_W-1:0] o_end_ctx,
    output logic                   o_boundary,
    output logic   [NUM_SLOTS-1:0] o_slot_busy,
    output logic                   o_withdrawn_valid,
    output logic   [    CTX_W-1:0] o_withdrawn_ctx,
    output mode_e                  o_withdrawn_mode,

    // Window loader
    output logic    o_ld_valid,
    output seg_rd_t o_ld,
    input  logic    i_ld_data_valid,
    input  row_t    i_ld_data,

    // Normalizer
    output logic        o_begin_valid,
    output norm_begin_t o_begin,
    output logic        o_win_valid,
    output norm_win_t   o_win,
    output logic        o_ref_valid,
    output norm_ref_t   o_ref,
    output logic        o_group_valid,
    output norm_group_t o_group,
    output logic        o_norm_abandon_valid,
    output slot_t       o_norm_abandon_slot,
    input  logic        i_lc_valid,
    input  slot_t       i_lc_slot,
    input  lag_t        i_lc,

    // Reference presenter
    output logic  [    CTX_W-1:0] o_frac_slot_ctx     [NUM_SLOTS],
    output logic  [NUM_SLOTS-1:0] o_frac_slot_release,
    output logic                  o_frac_target_valid,
    output logic                  o_frac_target_urgent,
    output slot_t                 o_frac_target_slot,
    output logic  [  PHASE_W-1:0] o_frac_target_phase,
    output logic                  o_frac_switch_valid,
    output slot_t                 o_frac_switch_slot,
    output logic  [  PHASE_W-1:0] o_frac_switch_phase,
    output logic                  o_frac_stop,
    output logic                  o_frac_advance,
    output logic                  o_frac_issue_valid,
    output logic                  o_frac_issue_final,
    output logic  [   WROW_W-1:0] o_frac_beat_index,
    input  logic                  i_frac_beat_full,
    input  beat_t                 i_frac_beat,
    input  logic                  i_frac_switch_ready,

    // Template base of each dispatched pulse
    output logic       [NUM_SLOTS-1:0] o_slot_base_valid,
    output line_addr_t                 o_slot_base      [NUM_SLOTS]
);

  localparam int unsigned ROW_IDX_W = WROW_W + 2;

  logic        [NUM_SLOTS-1:0] slot_active;
  logic        [NUM_SLOTS-1:0] slot_release;
  logic        [NUM_SLOTS-1:0] kill;
  pulse_t                      slot_pulse             [NUM_SLOTS];
  logic        [NUM_SLOTS-1:0] slot_begun;
  logic        [NUM_SLOTS-1:0] slot_loaded;
  logic                        rows_ok;
  beat_t                       rows                   [ TAP_ROWS];
  slot_t                       run_slot;
  logic signed [ROW_IDX_W-1:0] row_index;

  logic                        issue_valid;
  pass_e                       mac_pass;
  logic        [  PHASE_W-1:0] mac_phase;
  lag_t                        mac_lag_start;
  logic                        mac_first_block;
  logic                        mac_last_block;
  logic                        mac_first_of_phase;
  logic                        mac_last_of_phase;
  logic                        mac_last_of_pulse;
  logic                        mac_send_ref;

  // ---------------------------------------------------------------------------
  // Strobes held low in reset
  // ---------------------------------------------------------------------------
  // The flops behind these strobes are cleared at the first reset edge, so
  // the strobes are also gated to stay low before it.
  logic                        occ_valid_raw;
  logic                        start_valid_raw;
  logic                        end_valid_raw;
  logic                        boundary_raw;
  logic                        withdrawn_valid_raw;
  logic                        norm_abandon_valid_raw;
  logic                        frac_target_valid_raw;
  logic                        frac_switch_valid_raw;
  logic                        ld_valid_raw;
  logic                        begin_valid_raw;
  logic                        win_valid_raw;
  logic                        ref_valid_raw;
  logic                        group_valid_raw;

  assign o_occ_valid = occ_valid_raw && i_rst_n;
  assign o_start_valid = start_valid_raw && i_rst_n;
  assign o_end_valid = end_valid_raw && i_rst_n;
  assign o_boundary = boundary_raw && i_rst_n;
  assign o_withdrawn_valid = withdrawn_valid_raw && i_rst_n;
  assign o_norm_abandon_valid = norm_abandon_valid_raw && i_rst_n;
  assign o_frac_target_valid = frac_target_valid_raw && i_rst_n;
  assign o_frac_switch_valid = frac_switch_valid_raw && i_rst_n;
  assign o_ld_valid = ld_valid_raw && i_rst_n;
  assign o_begin_valid = begin_valid_raw && i_rst_n;
  assign o_win_valid = win_valid_raw && i_rst_n;
  assign o_ref_valid = ref_valid_raw && i_rst_n;
  assign o_group_valid = group_valid_raw && i_rst_n;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  saw_xcor_seq u_seq (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_disp_valid        (i_disp_valid),
      .o_disp_ready        (o_disp_ready),
      .i_disp              (i_disp),
      .i_abandon_valid     (i_abandon_valid),
      .i_abandon_ctx       (i_abandon_ctx),
      .i_withdraw_valid    (i_withdraw_valid),
      .i_withdraw_ctx      (i_withdraw_ctx),
      .i_lc_valid          (i_lc_valid),
      .i_lc_slot           (i_lc_slot),
      .i_lc                (i_lc),
      .o_occ_valid         (occ_valid_raw),
      .o_occ_ctx           (o_occ_ctx),
      .o_start_valid       (start_valid_raw),
      .o_start_ctx         (o_start_ctx),
      .o_end_valid         (end_valid_raw),
      .o_end_ctx           (o_end_ctx),
      .o_boundary          (boundary_raw),
      .o_slot_busy         (o_slot_busy),
      .o_withdrawn_valid   (withdrawn_valid_raw),
      .o_withdrawn_ctx     (o_withdrawn_ctx),
      .o_withdrawn_mode    (o_withdrawn_mode),
      .o_norm_abandon_valid(norm_abandon_valid_raw),
      .o_norm_abandon_slot (o_norm_abandon_slot),
      .o_slot_active       (slot_active),
      .o_slot_release      (slot_release),
      .o_kill              (kill),
      .o_slot_pulse        (slot_pulse),
      .i_slot_begun        (slot_begun),
      .i_slot_loaded       (slot_loaded),
      .i_rows_ok           (rows_ok),
      .o_run_slot          (run_slot),
      .o_row_index         (row_index),
      .o_target_valid      (frac_target_valid_raw),
      .o_target_urgent     (o_frac_target_urgent),
      .o_target_slot       (o_frac_target_slot),
      .o_target_phase      (o_frac_target_phase),
      .o_switch_valid      (frac_switch_valid_raw),
      .o_switch_slot       (o_frac_switch_slot),
      .o_switch_phase      (o_frac_switch_phase),
      .o_stop              (o_frac_stop),
      .o_advance           (o_frac_advance),
      .o_issue_final       (o_frac_issue_final),
      .o_beat_index        (o_frac_beat_index),
      .i_beat_full         (i_frac_beat_full),
      .i_switch_ready      (i_frac_switch_ready),
      .o_issue_valid       (issue_valid),
      .o_mac_pass          (mac_pass),
      .o_mac_phase         (mac_phase),
      .o_mac_lag_start     (mac_lag_start),
      .o_mac_first_block   (mac_first_block),
      .o_mac_last_block    (mac_last_block),
      .o_mac_first_of_phase(mac_first_of_phase),
      .o_mac_last_of_phase (mac_last_of_phase),
      .o_mac_last_of_pulse (mac_last_of_pulse),
      .o_mac_send_ref      (mac_send_ref)
  );

  assign o_frac_issue_valid  = issue_valid && i_rst_n;
  assign o_frac_slot_release = slot_release;

  // A pulse reads the base it was dispatched with until its slot is released,
  // and counts as a user of that base for the purge in the cache.
  assign o_slot_base_valid   = slot_active;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_ctx
    assign o_frac_slot_ctx[s] = slot_pulse[s].ctx;
    assign o_slot_base[s]     = slot_pulse[s].tmpl_base;
  end

  // ---------------------------------------------------------------------------
  // Window slots
  // ---------------------------------------------------------------------------
  saw_xcor_win u_win (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_slot_active  (slot_active),
      .i_slot_release (slot_release),
      .i_slot_pulse   (slot_pulse),
      .i_run_slot     (run_slot),
      .i_row_index    (row_index),
      .o_rows         (rows),
      .o_rows_ok      (rows_ok),
      .o_slot_begun   (slot_begun),
      .o_slot_loaded  (slot_loaded),
      .o_ld_valid     (ld_valid_raw),
      .o_ld           (o_ld),
      .i_ld_data_valid(i_ld_data_valid),
      .i_ld_data      (i_ld_data),
      .o_begin_valid  (begin_valid_raw),
      .o_begin        (o_begin),
      .o_win_valid    (win_valid_raw),
      .o_win          (o_win)
  );

  // ---------------------------------------------------------------------------
  // MAC array
  // ---------------------------------------------------------------------------
  saw_xcor_array u_array (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (issue_valid),
      .i_slot          (run_slot),
      .i_pass          (mac_pass),
      .i_phase         (mac_phase),
      .i_lag_start     (mac_lag_start),
      .i_first_block   (mac_first_block),
      .i_last_block    (mac_last_block),
      .i_first_of_phase(mac_first_of_phase),
      .i_last_of_phase (mac_last_of_phase),
      .i_last_of_pulse (mac_last_of_pulse),
      .i_send_ref      (mac_send_ref),
      .i_rows          (rows),
      .i_ref           (i_frac_beat),
      .i_kill          (kill),
      .o_ref_valid     (ref_valid_raw),
      .o_ref           (o_ref),
      .o_group_valid   (group_valid_raw),
      .o_group         (o_group)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_issue_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue_valid |-> rows_ok && i_frac_beat_full && slot_begun[run_slot]);

  a_lc_known_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_lc_valid |-> i_lc_slot < slot_t'(NUM_SLOTS));
`endif

endmodule
