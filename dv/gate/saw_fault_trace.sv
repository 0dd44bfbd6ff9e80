// =============================================================================
// saw_fault_trace.sv : port trace of saw_fault for the gate-level check
// =============================================================================

module saw_fault_trace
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
    input logic [NUM_SITES-1:0] o_site_abort,
    input logic [NUM_SITES-1:0] o_site_down,
    input logic [NUM_SITES-1:0] o_site_keep,
    input logic [NUM_SITES-1:0] o_seg_flush,
    input logic [NUM_SITES-1:0] o_tc_inval_req,
    input logic [NUM_SITES-1:0] i_tc_inval_grant,
    input logic [NUM_SITES-1:0] i_tc_inval_done,
    input logic [NUM_SITES-1:0] o_stat_clear,

    // Register updates
    input logic [NUM_SITES-1:0] o_halted,
    input logic [NUM_SITES-1:0] o_halt,
    input logic [NUM_SITES-1:0] o_restore,
    input logic [  CAUSE_W-1:0] o_err_set[NUM_SITES]
);

  // ---------------------------------------------------------------------------
  // Unpacked ports, element 0 at the top as synthesis packs them
  // ---------------------------------------------------------------------------
  logic [NUM_SITES*CAUSE_W-1:0] err_set_flat;

  for (genvar s = 0; s < NUM_SITES; s++) begin : g_err_set
    assign err_set_flat[(NUM_SITES-1-s)*CAUSE_W+:CAUSE_W] = o_err_set[s];
  end

  // ---------------------------------------------------------------------------
  // Port trace, in the order of the netlist ports
  // ---------------------------------------------------------------------------
  saw_gate_trace #(
      .IN_W($bits(
          {
            i_rst_n,
            i_reset_req,
            i_restart_req,
            i_err_timeout,
            i_err_poison,
            i_err_bad_desc,
            i_ring_err_valid,
            i_ring_err_site,
            i_ring_err_code,
            i_seg_refused,
            i_claim_overrun,
            i_ctx_quiet,
            i_seg_flushed,
            i_tc_clean,
            i_q_quiet,
            i_tc_inval_grant,
            i_tc_inval_done
          }
      )),
      .OUT_W($bits(
          {
            o_site_abort,
            o_site_down,
            o_site_keep,
            o_seg_flush,
            o_tc_inval_req,
            o_stat_clear,
            o_halted,
            o_halt,
            o_restore,
            err_set_flat
          }
      ))
  ) trace (
      .i_clk(i_clk),
      .i_inputs({
        i_rst_n,
        i_reset_req,
        i_restart_req,
        i_err_timeout,
        i_err_poison,
        i_err_bad_desc,
        i_ring_err_valid,
        i_ring_err_site,
        i_ring_err_code,
        i_seg_refused,
        i_claim_overrun,
        i_ctx_quiet,
        i_seg_flushed,
        i_tc_clean,
        i_q_quiet,
        i_tc_inval_grant,
        i_tc_inval_done
      }),
      .i_outputs({
        o_site_abort,
        o_site_down,
        o_site_keep,
        o_seg_flush,
        o_tc_inval_req,
        o_stat_clear,
        o_halted,
        o_halt,
        o_restore,
        err_set_flat
      })
  );

endmodule

// Bound to the RTL in its own bench, and to the shell around the netlist
bind saw_fault saw_fault_trace gate_trace (.*);
