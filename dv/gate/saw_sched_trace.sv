// =============================================================================
// saw_sched_trace.sv : port trace of saw_sched for the gate-level check
// =============================================================================

module saw_sched_trace
  import saw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Registers
    input logic                 i_global_enable,
    input logic [          7:0] i_weight       [NUM_SITES],
    input logic [NUM_SITES-1:0] i_site_rst,

    // Job table
    input logic   [NUM_CTX-1:0] i_ready,
    input logic   [NUM_CTX-1:0] i_rt,
    input logic   [NUM_CTX-1:0] i_last,
    input pulse_t               i_pulse        [NUM_CTX],
    input logic   [NUM_CTX-1:0] i_job_end,
    input logic                 i_abandon_valid,
    input logic   [  CTX_W-1:0] i_abandon_ctx,
    input logic                 o_pick_valid,
    input logic   [  CTX_W-1:0] o_pick_ctx,
    input logic                 o_offer_valid,
    input logic   [  CTX_W-1:0] o_offer_ctx,
    input logic                 o_demote_valid,
    input logic   [  CTX_W-1:0] o_demote_ctx,
    input logic                 o_rewind_valid,
    input logic   [  CTX_W-1:0] o_rewind_ctx,

    // Correlator
    input logic               o_disp_valid,
    input logic               i_disp_ready,
    input pulse_t             o_disp,
    input logic               i_occ_valid,
    input logic   [CTX_W-1:0] i_occ_ctx,
    input logic               i_start_valid,
    input logic   [CTX_W-1:0] i_start_ctx,
    input logic               i_end_valid,
    input logic   [CTX_W-1:0] i_end_ctx
);

  // ---------------------------------------------------------------------------
  // Unpacked ports, element 0 at the top as synthesis packs them
  // ---------------------------------------------------------------------------
  localparam int unsigned PULSE_W = $bits(pulse_t);
  logic [    NUM_SITES*8-1:0] weight_flat;
  logic [NUM_CTX*PULSE_W-1:0] pulse_flat;

  for (genvar s = 0; s < NUM_SITES; s++) begin : g_weight
    assign weight_flat[(NUM_SITES-1-s)*8+:8] = i_weight[s];
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_pulse
    assign pulse_flat[(NUM_CTX-1-c)*PULSE_W+:PULSE_W] = i_pulse[c];
  end

  // ---------------------------------------------------------------------------
  // Port trace, in the order of the netlist ports
  // ---------------------------------------------------------------------------
  saw_gate_trace #(
      .IN_W($bits(
          {
            i_rst_n,
            i_global_enable,
            weight_flat,
            i_site_rst,
            i_ready,
            i_rt,
            i_last,
            pulse_flat,
            i_job_end,
            i_abandon_valid,
            i_abandon_ctx,
            i_disp_ready,
            i_occ_valid,
            i_occ_ctx,
            i_start_valid,
            i_start_ctx,
            i_end_valid,
            i_end_ctx
          }
      )),
      .OUT_W($bits(
          {
            o_pick_valid,
            o_pick_ctx,
            o_offer_valid,
            o_offer_ctx,
            o_demote_valid,
            o_demote_ctx,
            o_rewind_valid,
            o_rewind_ctx,
            o_disp_valid,
            o_disp
          }
      ))
  ) trace (
      .i_clk(i_clk),
      .i_inputs({
        i_rst_n,
        i_global_enable,
        weight_flat,
        i_site_rst,
        i_ready,
        i_rt,
        i_last,
        pulse_flat,
        i_job_end,
        i_abandon_valid,
        i_abandon_ctx,
        i_disp_ready,
        i_occ_valid,
        i_occ_ctx,
        i_start_valid,
        i_start_ctx,
        i_end_valid,
        i_end_ctx
      }),
      .i_outputs({
        o_pick_valid,
        o_pick_ctx,
        o_offer_valid,
        o_offer_ctx,
        o_demote_valid,
        o_demote_ctx,
        o_rewind_valid,
        o_rewind_ctx,
        o_disp_valid,
        o_disp
      })
  );

endmodule

// Bound to the RTL in its own bench, and to the shell around the netlist
bind saw_sched saw_sched_trace gate_trace (.*);
