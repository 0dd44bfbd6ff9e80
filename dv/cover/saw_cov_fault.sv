// =============================================================================
// saw_cov_fault.sv : site containment cover items
// =============================================================================

module saw_cov_fault
  import saw_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic         [NUM_SITES-1:0] i_reset_req,
    input fault_state_e                 state_r    [NUM_SITES],
    input logic         [  CAUSE_W-1:0] o_err_set  [NUM_SITES]
);

  // ---------------------------------------------------------------------------
  // States, transitions and reset requests
  // ---------------------------------------------------------------------------
  // Transitions are coded as eight times the old state plus the new one
  function automatic int step(input fault_state_e from, input fault_state_e to);
    return 8 * int'(from) + int'(to);
  endfunction

  for (genvar s = 0; s < NUM_SITES; s++) begin : g_site
    fault_state_e state_old;
    int           transition;

    always @(posedge i_clk) begin
      state_old <= state_r[s];
    end

    assign transition = step(state_old, state_r[s]);

    covergroup fault_state @(posedge i_clk iff i_rst_n);
      state: coverpoint state_r[s] {
        bins run    = {FAULT_RUN};
        bins abort  = {FAULT_ABORT};
        bins flush  = {FAULT_FLUSH};
        bins clean  = {FAULT_CLEAN};
        bins halted = {FAULT_HALTED};
      }
      transition: coverpoint transition iff (state_old != state_r[s]) {
        bins run_abort    = {8 * FAULT_RUN + FAULT_ABORT};
        bins abort_flush  = {8 * FAULT_ABORT + FAULT_FLUSH};
        bins flush_clean  = {8 * FAULT_FLUSH + FAULT_CLEAN};
        bins clean_flush  = {8 * FAULT_CLEAN + FAULT_FLUSH};
        bins clean_run    = {8 * FAULT_CLEAN + FAULT_RUN};
        bins clean_halted = {8 * FAULT_CLEAN + FAULT_HALTED};
        bins halted_abort = {8 * FAULT_HALTED + FAULT_ABORT};
        bins halted_run   = {8 * FAULT_HALTED + FAULT_RUN};
      }
      reset_in: coverpoint state_r[s] iff (i_reset_req[s]) {
        bins run    = {FAULT_RUN};
        bins abort  = {FAULT_ABORT};
        bins flush  = {FAULT_FLUSH};
        bins clean  = {FAULT_CLEAN};
        bins halted = {FAULT_HALTED};
      }
    endgroup

    fault_state state_cover = new;
  end

  // ---------------------------------------------------------------------------
  // ERR_CAUSE bits
  // ---------------------------------------------------------------------------
  covergroup err_cause with function sample (int code);
    cause: coverpoint code {
      bins desc_fetch = {CAUSE_DESC_FETCH};
      bins cpl_write  = {CAUSE_CPL_WRITE};
      bins timeout    = {CAUSE_TIMEOUT};
      bins poison     = {CAUSE_POISON};
      bins bad_desc   = {CAUSE_BAD_DESC};
    }
  endgroup

  err_cause cause_cover = new;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int s = 0; s < NUM_SITES; s++) begin
        for (int b = 0; b < CAUSE_W; b++) begin
          if (o_err_set[s][b]) begin
            cause_cover.sample(b);
          end
        end
      end
    end
  end

endmodule

bind saw_fault saw_cov_fault u_cov_fault (.*);
