// =============================================================================
// saw_fv_xcor_slot.sv : no preemption finds the suspended slot taken
// =============================================================================

module saw_fv_xcor_slot
  import saw_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_disp_valid,
    input pulse_t                  i_disp,
    input logic                    i_abandon_valid,
    input logic   [     CTX_W-1:0] i_abandon_ctx,
    input logic                    i_withdraw_valid,
    input logic   [     CTX_W-1:0] i_withdraw_ctx,
    input logic                    i_lc_valid,
    input slot_t                   i_lc_slot,
    input lag_t                    i_lc,
    input logic   [XCOR_SLOTS-1:0] i_slot_begun,
    input logic   [XCOR_SLOTS-1:0] i_slot_loaded,
    input logic                    i_rows_ok,
    input logic                    i_beat_full,
    input logic                    i_switch_ready
);

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer with every input free
  // ---------------------------------------------------------------------------
  saw_xcor_seq u_seq (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_disp_valid        (i_disp_valid),
      .o_disp_ready        (),
      .i_disp              (i_disp),
      .i_abandon_valid     (i_abandon_valid),
      .i_abandon_ctx       (i_abandon_ctx),
      .i_withdraw_valid    (i_withdraw_valid),
      .i_withdraw_ctx      (i_withdraw_ctx),
      .i_lc_valid          (i_lc_valid),
      .i_lc_slot           (i_lc_slot),
      .i_lc                (i_lc),
      .o_occ_valid         (),
      .o_occ_ctx           (),
      .o_start_valid       (),
      .o_start_ctx         (),
      .o_end_valid         (),
      .o_end_ctx           (),
      .o_boundary          (),
      .o_slot_busy         (),
      .o_withdrawn_valid   (),
      .o_withdrawn_ctx     (),
      .o_withdrawn_mode    (),
      .o_norm_abandon_valid(),
      .o_norm_abandon_slot (),
      .o_slot_active       (),
      .o_slot_release      (),
      .o_kill              (),
      .o_slot_pulse        (),
      .i_slot_begun        (i_slot_begun),
      .i_slot_loaded       (i_slot_loaded),
      .i_rows_ok           (i_rows_ok),
      .o_run_slot          (),
      .o_row_index         (),
      .o_target_valid      (),
      .o_target_urgent     (),
      .o_target_slot       (),
      .o_target_phase      (),
      .o_switch_valid      (),
      .o_switch_slot       (),
      .o_switch_phase      (),
      .o_stop              (),
      .o_advance           (),
      .o_issue_final       (),
      .o_beat_index        (),
      .i_beat_full         (i_beat_full),
      .i_switch_ready      (i_switch_ready),
      .o_issue_valid       (),
      .o_mac_pass          (),
      .o_mac_phase         (),
      .o_mac_lag_start     (),
      .o_mac_first_block   (),
      .o_mac_last_block    (),
      .o_mac_first_of_phase(),
      .o_mac_last_of_phase (),
      .o_mac_last_of_pulse (),
      .o_mac_send_ref      ()
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_no_displace : assert (!(u_seq.preempt && u_seq.suspended_valid_r));
    end
  end

endmodule
