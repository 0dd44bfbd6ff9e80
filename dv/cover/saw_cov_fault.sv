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

  // The covergroups are sampled from an always block, so that each bin sees
  // the values before the clock edge. A value of -1 is outside every bin.

  // ---------------------------------------------------------------------------
  // States, transitions and reset requests
  // ---------------------------------------------------------------------------
  // Transitions are coded as eight times the old state plus the new one
  covergroup fault_state with function sample (int state_code, int transition_code, int reset_code);
    state: coverpoint state_code {
      bins run = {FAULT_RUN};
      bins abort = {FAULT_ABORT};
      bins flush = {FAULT_FLUSH};
      bins clean = {FAULT_CLEAN};
      bins halted = {FAULT_HALTED};
    }
    change: coverpoint transition_code {
      bins run_abort = {8 * FAULT_RUN + FAULT_ABORT};
      bins abort_flush = {8 * FAULT_ABORT + FAULT_FLUSH};
      bins flush_clean = {8 * FAULT_FLUSH + FAULT_CLEAN};
      bins clean_flush = {8 * FAULT_CLEAN + FAULT_FLUSH};
      bins clean_run = {8 * FAULT_CLEAN + FAULT_RUN};
      bins clean_halted = {8 * FAULT_CLEAN + FAULT_HALTED};
      bins halted_abort = {8 * FAULT_HALTED + FAULT_ABORT};
      bins halted_run = {8 * FAULT_HALTED + FAULT_RUN};
    }
    reset_in: coverpoint reset_code {
      bins run = {FAULT_RUN};
      bins abort = {FAULT_ABORT};
      bins flush = {FAULT_FLUSH};
      bins clean = {FAULT_CLEAN};
      bins halted = {FAULT_HALTED};
    }
  endgroup

  // ---------------------------------------------------------------------------
  // ERR_CAUSE bits
  // ---------------------------------------------------------------------------
  covergroup err_cause with function sample (int cause_code);
    cause: coverpoint cause_code {
      bins desc_fetch = {CAUSE_DESC_FETCH};
      bins cpl_write = {CAUSE_CPL_WRITE};
      bins timeout = {CAUSE_TIMEOUT};
      bins poison = {CAUSE_POISON};
      bins bad_desc = {CAUSE_BAD_DESC};
    }
  endgroup

  fault_state   state_cover = new;
  err_cause     cause_cover = new;
  fault_state_e state_old         [NUM_SITES];

  always @(posedge i_clk) begin
    for (int s = 0; s < NUM_SITES; s++) begin
      state_old[s] <= state_r[s];
    end
    if (i_rst_n) begin
      for (int s = 0; s < NUM_SITES; s++) begin
        state_cover.sample(
            int'(state_r[s]),
            (state_old[s] != state_r[s]) ? 8 * int'(state_old[s]) + int'(state_r[s]) : -1,
            i_reset_req[s] ? int'(state_r[s]) : -1);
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
