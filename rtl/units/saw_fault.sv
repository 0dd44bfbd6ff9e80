// =============================================================================
// saw_fault.sv : per-site error containment and abort sequencer
// =============================================================================

module saw_fault
  import saw_pkg::*;
#(
    localparam int unsigned AGE_MIN = 4,
    localparam int unsigned AGE_W   = $clog2(AGE_MIN + 1)
) (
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
  // State
  // ---------------------------------------------------------------------------
  fault_state_e                 state_r        [NUM_SITES];
  fault_state_e                 state_nxt      [NUM_SITES];
  logic         [NUM_SITES-1:0] keep_r;
  logic         [NUM_SITES-1:0] keep_nxt;
  logic         [NUM_SITES-1:0] flush_r;
  logic         [NUM_SITES-1:0] flush_nxt;
  logic         [NUM_SITES-1:0] inval_req_r;
  logic         [NUM_SITES-1:0] inval_req_nxt;
  logic         [NUM_SITES-1:0] inval_wait_r;
  logic         [NUM_SITES-1:0] inval_wait_nxt;
  logic         [    AGE_W-1:0] age_r          [NUM_SITES];
  logic         [    AGE_W-1:0] age_nxt        [NUM_SITES];

  // Intake
  logic         [  CAUSE_W-1:0] cause_r        [NUM_SITES];
  logic         [  CAUSE_W-1:0] cause_nxt      [NUM_SITES];
  logic         [NUM_SITES-1:0] site_err_r;
  logic         [NUM_SITES-1:0] drained_r;
  logic         [NUM_SITES-1:0] quiet_r;

  logic         [NUM_SITES-1:0] aged;
  logic         [NUM_SITES-1:0] finish;

  // ---------------------------------------------------------------------------
  // Error intake
  // ---------------------------------------------------------------------------
  // Ring errors carry a mask of the two site-level causes. Job-level causes
  // only set their ERR_CAUSE bit, and device faults are counted by their own
  // units and never reach ERR_CAUSE.
  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      cause_nxt[s] = '0;
      if (i_ring_err_valid && (i_ring_err_site == SITE_W'(s))) begin
        cause_nxt[s][CAUSE_DESC_FETCH] = i_ring_err_code[0];
        cause_nxt[s][CAUSE_CPL_WRITE]  = i_ring_err_code[1];
      end
      cause_nxt[s][CAUSE_TIMEOUT]  = i_err_timeout[s];
      cause_nxt[s][CAUSE_POISON]   = i_err_poison[s];
      cause_nxt[s][CAUSE_BAD_DESC] = i_err_bad_desc[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_SITES; s++) begin
        cause_r[s] <= '0;
      end
      site_err_r <= '0;
      drained_r  <= '0;
      quiet_r    <= '0;
    end else begin
      for (int s = 0; s < NUM_SITES; s++) begin
        cause_r[s]    <= cause_nxt[s];
        site_err_r[s] <= cause_nxt[s][CAUSE_DESC_FETCH] || cause_nxt[s][CAUSE_CPL_WRITE];
      end
      drained_r <= i_ctx_quiet;
      quiet_r   <= i_ctx_quiet & i_seg_flushed & i_tc_clean & i_q_quiet;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencers
  // ---------------------------------------------------------------------------
  // The quiet reports are registered, so each wait starts with AGE_MIN cycles
  // in which a report from before the action is not trusted.
  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      aged[s]   = age_r[s] == AGE_W'(AGE_MIN);
      finish[s] = (state_r[s] == FAULT_CLEAN) && quiet_r[s] && !i_reset_req[s];
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      state_nxt[s]      = state_r[s];
      keep_nxt[s]       = keep_r[s];
      flush_nxt[s]      = flush_r[s];
      inval_req_nxt[s]  = inval_req_r[s] && !i_tc_inval_grant[s];
      inval_wait_nxt[s] = (inval_wait_r[s] || i_tc_inval_grant[s]) && !i_tc_inval_done[s];
      age_nxt[s]        = aged[s] ? age_r[s] : age_r[s] + 1'b1;
      if (i_tc_inval_done[s]) begin
        age_nxt[s] = '0;
      end

      case (state_r[s])
        FAULT_RUN: begin
          if (i_reset_req[s] || site_err_r[s]) begin
            state_nxt[s] = FAULT_ABORT;
            keep_nxt[s]  = !i_reset_req[s];
            age_nxt[s]   = '0;
          end
        end
        FAULT_ABORT: begin
          if (aged[s] && drained_r[s]) begin
            state_nxt[s]     = FAULT_FLUSH;
            flush_nxt[s]     = 1'b1;
            inval_req_nxt[s] = 1'b1;
            age_nxt[s]       = '0;
          end
        end
        FAULT_FLUSH: begin
          if (aged[s] && !inval_req_r[s] && !inval_wait_r[s] && quiet_r[s]) begin
            state_nxt[s] = FAULT_CLEAN;
          end
        end
        FAULT_CLEAN: begin
          if (!quiet_r[s]) begin
            state_nxt[s] = FAULT_FLUSH;
          end else if (finish[s]) begin
            state_nxt[s] = keep_r[s] ? FAULT_HALTED : FAULT_RUN;
            flush_nxt[s] = keep_r[s];
            keep_nxt[s]  = 1'b0;
          end
        end
        FAULT_HALTED: begin
          if (i_reset_req[s]) begin
            state_nxt[s] = FAULT_ABORT;
            age_nxt[s]   = '0;
          end else if (i_restart_req[s]) begin
            state_nxt[s] = FAULT_RUN;
            flush_nxt[s] = 1'b0;
          end
        end
        default: state_nxt[s] = FAULT_RUN;
      endcase

      // A reset request during an abort turns it into a site reset
      if (i_reset_req[s] && (state_r[s] != FAULT_RUN) && (state_r[s] != FAULT_HALTED)) begin
        keep_nxt[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_SITES; s++) begin
        state_r[s] <= FAULT_RUN;
        age_r[s]   <= '0;
      end
      keep_r       <= '0;
      flush_r      <= '0;
      inval_req_r  <= '0;
      inval_wait_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SITES; s++) begin
        state_r[s] <= state_nxt[s];
        age_r[s]   <= age_nxt[s];
      end
      keep_r       <= keep_nxt;
      flush_r      <= flush_nxt;
      inval_req_r  <= inval_req_nxt;
      inval_wait_r <= inval_wait_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // Halt and restore are taken by the registers at the edge that ends CLEAN,
  // so IN_RESET falls in the cycle in which the registers change.
  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      o_site_abort[s] = (state_r[s] == FAULT_ABORT) || (state_r[s] == FAULT_FLUSH) ||
                        (state_r[s] == FAULT_CLEAN);
      o_site_down[s] = state_r[s] != FAULT_RUN;
      o_halted[s] = state_r[s] == FAULT_HALTED;
      o_halt[s] = finish[s] && keep_r[s];
      o_restore[s] = finish[s] && !keep_r[s];
      o_stat_clear[s] = o_site_abort[s] && !keep_r[s];
      o_err_set[s] = cause_r[s];
    end
  end

  assign o_site_keep    = keep_r;
  assign o_seg_flush    = flush_r;
  assign o_tc_inval_req = inval_req_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Device faults are observed here only, to check that they stay contained
  logic [NUM_SITES-1:0] device_fault_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      device_fault_r <= '0;
    end else begin
      device_fault_r <= i_seg_refused[NUM_SITES-1:0] | i_claim_overrun;
    end
  end

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_tc_inval_grant & ~inval_req_r) == '0);

  a_done_awaited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_tc_inval_done & ~inval_wait_r) == '0);

  if (NUM_SITES < (1 << SITE_W)) begin : g_err_range
    a_ring_err_site :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_ring_err_valid |-> i_ring_err_site < SITE_W'(NUM_SITES));
  end

  for (genvar s = 0; s < NUM_SITES; s++) begin : g_site
    // Each action on a site follows from that site's own state, so an abort
    // of one site never flushes, invalidates or drops anything of another.
    a_abort_own_cause :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        o_site_down[s]
    ) |-> $past(
        i_reset_req[s] || site_err_r[s]
    ));

    a_flush_own_site :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_seg_flush[s] |-> state_r[s] != FAULT_RUN);

    logic flush_d;
    logic drained_abort_d;

    always_ff @(posedge i_clk) begin
      flush_d         <= i_rst_n && o_seg_flush[s];
      drained_abort_d <= (state_r[s] == FAULT_ABORT) && drained_r[s];
    end

    a_flush_after_drain :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_seg_flush[s] && !flush_d |-> drained_abort_d);

    a_inval_own_site :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_tc_inval_req[s] |-> state_r[s] == FAULT_FLUSH);

    a_stat_clear_own_reset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_stat_clear[s] |-> o_site_abort[s] && !o_site_keep[s]);

    a_clean_before_leaving :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_halt[s] || o_restore[s] |-> quiet_r[s] && !inval_req_r[s]
                     && !inval_wait_r[s] && o_seg_flush[s]);

    a_keep_only_down :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) keep_r[s] |-> o_site_abort[s]);

    a_device_fault_contained :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     device_fault_r[s] && (state_r[s] == FAULT_RUN)
                     && !site_err_r[s] && !i_reset_req[s] |=> state_r[s] == FAULT_RUN);

    a_abort_min_length :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        o_site_abort[s]
    ) |-> o_site_abort[s] [* AGE_MIN + 3]);
  end
`endif

endmodule
