// =============================================================================
// saw_fault.sv : gate-level shell of the synthesized saw_fault
// =============================================================================

module saw_fault
  import saw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Requests from the registers
    input logic [NUM_SITES-1:0] i_reset_req,
    input logic [NUM_SITES-1:0] i_restart_req,

    // Error intake
    input logic [ NUM_SITES-1:0] i_err_timeout,
    input logic [ NUM_SITES-1:0] i_err_poison,
    input logic [ NUM_SITES-1:0] i_err_bad_desc,
    input logic                  i_ring_err_valid,
    input logic [    SITE_W-1:0] i_ring_err_site,
    input logic [RING_ERR_W-1:0] i_ring_err_code,
    input logic [ NUM_PORTS-1:0] i_seg_refused,
    input logic [ NUM_SITES-1:0] i_claim_overrun,

    // Quiet reports of the units
    input logic [NUM_SITES-1:0] i_ctx_quiet,
    input logic [NUM_SITES-1:0] i_seg_flushed,
    input logic [NUM_SITES-1:0] i_tc_clean,
    input logic [NUM_SITES-1:0] i_q_quiet,

    // Containment actions
    output logic [NUM_SITES-1:0] o_site_abort,
    output logic [NUM_SITES-1:0] o_site_down,
    output logic [NUM_SITES-1:0] o_site_keep,
    output logic [NUM_SITES-1:0] o_seg_flush,
    output logic [NUM_SITES-1:0] o_tc_inval_req,
    input  logic [NUM_SITES-1:0] i_tc_inval_grant,
    input  logic [NUM_SITES-1:0] i_tc_inval_done,
    output logic [NUM_SITES-1:0] o_stat_clear,

    // Register updates
    output logic [NUM_SITES-1:0] o_halted,
    output logic [NUM_SITES-1:0] o_halt,
    output logic [NUM_SITES-1:0] o_restore,
    output logic [  CAUSE_W-1:0] o_err_set[NUM_SITES]
);

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  logic [NUM_SITES*CAUSE_W-1:0] err_set_flat;

  saw_fault_netlist netlist (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_reset_req     (i_reset_req),
      .i_restart_req   (i_restart_req),
      .i_err_timeout   (i_err_timeout),
      .i_err_poison    (i_err_poison),
      .i_err_bad_desc  (i_err_bad_desc),
      .i_ring_err_valid(i_ring_err_valid),
      .i_ring_err_site (i_ring_err_site),
      .i_ring_err_code (i_ring_err_code),
      .i_seg_refused   (i_seg_refused),
      .i_claim_overrun (i_claim_overrun),
      .i_ctx_quiet     (i_ctx_quiet),
      .i_seg_flushed   (i_seg_flushed),
      .i_tc_clean      (i_tc_clean),
      .i_q_quiet       (i_q_quiet),
      .o_site_abort    (o_site_abort),
      .o_site_down     (o_site_down),
      .o_site_keep     (o_site_keep),
      .o_seg_flush     (o_seg_flush),
      .o_tc_inval_req  (o_tc_inval_req),
      .i_tc_inval_grant(i_tc_inval_grant),
      .i_tc_inval_done (i_tc_inval_done),
      .o_stat_clear    (o_stat_clear),
      .o_halted        (o_halted),
      .o_halt          (o_halt),
      .o_restore       (o_restore),
      .o_err_set       (err_set_flat)
  );

  // Synthesis packs element 0 of an unpacked port at the top
  for (genvar s = 0; s < NUM_SITES; s++) begin : g_err_set
    assign o_err_set[s] = err_set_flat[(NUM_SITES-1-s)*CAUSE_W+:CAUSE_W];
  end

  // ---------------------------------------------------------------------------
  // State read by the testbench
  // ---------------------------------------------------------------------------
  logic [2:0] state_r[NUM_SITES];

  assign state_r[0] = {netlist.\state_r[0][2] , netlist.\state_r[0][1] , netlist.\state_r[0][0] };
  assign state_r[1] = {netlist.\state_r[1][2] , netlist.\state_r[1][1] , netlist.\state_r[1][0] };
  assign state_r[2] = {netlist.\state_r[2][2] , netlist.\state_r[2][1] , netlist.\state_r[2][0] };
  assign state_r[3] = {netlist.\state_r[3][2] , netlist.\state_r[3][1] , netlist.\state_r[3][0] };

endmodule
