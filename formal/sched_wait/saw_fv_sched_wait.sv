// =============================================================================
// saw_fv_sched_wait.sv : backlogged-site wait bound of the scheduler
// =============================================================================

module saw_fv_sched_wait
  import saw_pkg::*;
#(
    parameter int unsigned WEIGHT_MAX = 6,
    parameter bit          STEADY     = 1'b0,
    parameter bit          EXH_ONLY   = 1'b0
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic [   SITE_W-1:0]      i_watch,
    input logic [NUM_SITES-1:0][7:0] i_weight,
    input logic [  NUM_CTX-1:0]      i_ready,
    input logic [  NUM_CTX-1:0]      i_coarse_fine
);

  localparam int unsigned WORK_W = 8;
  localparam int unsigned WAIT_W = 12;

  typedef logic [SITE_W-1:0] site_t;
  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [WORK_W-1:0] work_t;
  typedef logic [WAIT_W-1:0] wait_t;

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
  // Registers, latched in reset
  // ---------------------------------------------------------------------------
  site_t       watch_r;
  logic  [7:0] weight_r[NUM_SITES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= i_watch;
      for (int s = 0; s < NUM_SITES; s++) begin
        weight_r[s] <= i_weight[s];
      end
    end
  end

  // The credit of every site covers one exhaustive pulse. With smaller
  // weights a site needs several visits to run one pulse, and the wait bound
  // of the specification does not hold.
  localparam int unsigned WEIGHT_MIN = (PULSE_WORK_EXH + CREDIT_UNIT - 1) / CREDIT_UNIT;

  always_comb begin
    if (!i_rst_n) begin
      assume (32'(i_watch) < NUM_SITES);
      for (int s = 0; s < NUM_SITES; s++) begin
        assume ((32'(i_weight[s]) >= WEIGHT_MIN) && (32'(i_weight[s]) <= WEIGHT_MAX));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------
  pulse_t pulse        [NUM_CTX];
  logic   pick_valid;
  ctx_t   pick_ctx;
  logic   offer_valid;
  ctx_t   offer_ctx;
  logic   demote_valid;
  ctx_t   demote_ctx;
  logic   rewind_valid;
  ctx_t   rewind_ctx;
  logic   disp_valid;
  logic   disp_ready;
  pulse_t disp;
  logic   occ_valid;
  ctx_t   occ_ctx;
  logic   start_valid;
  logic   end_valid;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      pulse[c]      = '0;
      pulse[c].ctx  = ctx_t'(c);
      pulse[c].site = ctx_site(ctx_t'(c));
      pulse[c].mode = (i_coarse_fine[c] && !EXH_ONLY) ? MODE_COARSE_FINE : MODE_EXHAUSTIVE;
    end
  end

  saw_sched u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_global_enable(1'b1),
      .i_weight       (weight_r),
      .i_site_rst     ('0),
      .i_ready        (i_ready),
      .i_rt           ('0),
      .i_last         ('0),
      .i_pulse        (pulse),
      .i_job_end      ('0),
      .i_abandon_valid(1'b0),
      .i_abandon_ctx  ('0),
      .o_pick_valid   (pick_valid),
      .o_pick_ctx     (pick_ctx),
      .o_offer_valid  (offer_valid),
      .o_offer_ctx    (offer_ctx),
      .o_demote_valid (demote_valid),
      .o_demote_ctx   (demote_ctx),
      .o_rewind_valid (rewind_valid),
      .o_rewind_ctx   (rewind_ctx),
      .o_disp_valid   (disp_valid),
      .i_disp_ready   (disp_ready),
      .o_disp         (disp),
      .i_occ_valid    (occ_valid),
      .i_occ_ctx      (occ_ctx),
      .i_start_valid  (start_valid),
      .i_start_ctx    (occ_ctx),
      .i_end_valid    (end_valid),
      .i_end_ctx      (occ_ctx)
  );

  // ---------------------------------------------------------------------------
  // Correlator
  // ---------------------------------------------------------------------------
  // A next slot and a running pulse. A pulse occupies the correlator for
  // exactly its nominal work, and a pulse waiting in the next slot starts in
  // the cycle after the running one ends.
  logic  next_valid_r;
  ctx_t  next_ctx_r;
  work_t next_work_r;
  logic  run_valid_r;
  ctx_t  run_ctx_r;
  work_t run_left_r;
  logic  run_first_r;
  logic  run_done;

  assign disp_ready  = !next_valid_r;
  assign occ_valid   = run_valid_r;
  assign occ_ctx     = run_ctx_r;
  assign start_valid = run_valid_r && run_first_r;
  assign end_valid   = run_valid_r && (run_left_r == work_t'(1));
  assign run_done    = !run_valid_r || end_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      next_ctx_r   <= '0;
      next_work_r  <= '0;
      run_valid_r  <= 1'b0;
      run_ctx_r    <= '0;
      run_left_r   <= '0;
      run_first_r  <= 1'b0;
    end else begin
      run_first_r <= 1'b0;
      if (run_valid_r) begin
        run_left_r <= run_left_r - 1'b1;
      end
      if (run_done) begin
        run_valid_r <= next_valid_r;
        run_ctx_r <= next_ctx_r;
        run_left_r <= next_work_r;
        run_first_r <= next_valid_r;
        next_valid_r <= 1'b0;
      end
      if (disp_valid && disp_ready) begin
        next_valid_r <= 1'b1;
        next_ctx_r <= disp.ctx;
        next_work_r  <= (disp.mode == MODE_COARSE_FINE) ? work_t'(PULSE_WORK_CF)
                                                        : work_t'(PULSE_WORK_EXH);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wait of the watched site
  // ---------------------------------------------------------------------------
  // The watched site waits while it has a ready pulse and none of its pulses
  // occupies the correlator.
  logic  backlogged;
  logic  served;
  wait_t wait_r;
  wait_t wait_bound;

  always_comb begin
    backlogged = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_ready[c] && (ctx_site(ctx_t'(c)) == watch_r)) begin
        backlogged = 1'b1;
      end
    end
    wait_bound = '0;
    for (int s = 0; s < NUM_SITES; s++) begin
      if (site_t'(s) != watch_r) begin
        wait_bound = wait_bound + wait_t'(CREDIT_UNIT) * wait_t'(weight_r[s])
                     + wait_t'(PULSE_WORK_EXH);
      end
    end
  end

  assign served = run_valid_r && (ctx_site(run_ctx_r) == watch_r);

  // In the steady variant the watched site is backlogged from reset on, so no
  // other site has run alone before it.
  always_comb begin
    if (STEADY && i_rst_n && started_r) begin
      assume (backlogged);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !backlogged || served) begin
      wait_r <= '0;
    end else if (wait_r != '1) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (i_rst_n && started_r) begin
      a_wait_bound : assert (wait_r <= wait_bound);
    end
  end

endmodule
