// =============================================================================
// saw_ctx_intake.sv : descriptor check, admission and ring reservations
// =============================================================================

module saw_ctx_intake
  import saw_pkg::*;
  import saw_ctx_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [31:0] i_cycle,
    input logic        i_site_down,
    input logic        i_site_rst,

    // Descriptor
    input  logic                        i_desc_valid,
    input  logic     [      DESC_W-1:0] i_desc,
    input  ctx_cfg_t                    i_ctx_cfg   [CTX_PER_SITE],
    input  logic     [CTX_PER_SITE-1:0] i_slot_free,
    input  logic                        i_bad_grant,
    output logic                        o_take,
    output logic                        o_bad_req,
    output logic     [LCTX_FIELD_W-1:0] o_lctx,
    output job_t                        o_job,

    // Ring room
    input  logic [CREDIT_W-1:0] i_credit,
    input  logic                i_dispatch_draw,
    input  logic                i_spare_inc,
    output logic                o_credit_ok,
    output logic [         1:0] o_reserve
);

  localparam int unsigned AVAIL_W = CREDIT_W + 2;

  typedef logic signed [AVAIL_W-1:0] avail_t;

  logic   [    PCOUNT_W-1:0] pulses;
  logic   [LCTX_FIELD_W-1:0] lctx;
  logic   [      LCTX_W-1:0] target;
  logic                      bad;
  logic                      admit;
  logic                      accept_ok;
  avail_t                    avail;
  avail_t                    credit;
  avail_t                    reserved;
  avail_t                    spare;
  logic   [             1:0] draw;
  logic   [             1:0] reserve_r;
  logic   [             1:0] reserve_nxt;
  logic   [     SPARE_W-1:0] spare_r;
  logic   [     SPARE_W-1:0] spare_nxt;

  // ---------------------------------------------------------------------------
  // Descriptor check
  // ---------------------------------------------------------------------------
  assign pulses = i_desc[DESC_PULSES_LSB+:PCOUNT_W];
  assign lctx = i_desc[DESC_CTX_LSB+:LCTX_FIELD_W];
  assign target = LCTX_W'(lctx & LCTX_FIELD_W'(CTX_PER_SITE - 1));
  assign bad = (32'(lctx) >= CTX_PER_SITE) || (pulses == '0) || ((i_desc & DESC_RESERVED) != '0);

  // ---------------------------------------------------------------------------
  // Admission with the configuration held before this cycle
  // ---------------------------------------------------------------------------
  assign admit = i_desc[DESC_RT_BIT] &&
                 (pulses <= ((i_ctx_cfg[target].mode == MODE_COARSE_FINE) ?
                             PCOUNT_W'(RT_MAX_CF) : PCOUNT_W'(RT_MAX_EXH)));

  always_comb begin
    o_job                    = '0;
    o_job.valid              = 1'b1;
    o_job.pulses             = pulses;
    o_job.watchdog           = i_desc[DESC_WDOG_LSB+:WDOG_W];
    o_job.pulse_records      = i_desc[DESC_PREC_BIT];
    o_job.rt_live            = admit;
    o_job.touch_due          = admit;
    o_job.mode               = i_ctx_cfg[target].mode;
    o_job.span               = i_ctx_cfg[target].span;
    o_job.main_min           = i_ctx_cfg[target].main_min;
    o_job.side_max           = i_ctx_cfg[target].side_max;
    o_job.report.rt          = admit;
    o_job.report.rt_overrun  = i_desc[DESC_RT_BIT] && !admit;
    o_job.report.tag         = i_desc[DESC_TAG_LSB+:32];
    o_job.report.ready_cycle = i_cycle;
  end

  // ---------------------------------------------------------------------------
  // Ring room
  // ---------------------------------------------------------------------------
  // The credit counts reservations from the previous cycle on. Acceptance
  // leaves the last free entry to pulse records, because job records reserved
  // by waiting jobs could otherwise take every entry and stall all the jobs.
  assign credit = avail_t'(i_credit);
  assign reserved = avail_t'(reserve_r);
  assign spare = avail_t'(spare_r);
  assign avail = credit - reserved + spare;

  // Both room flags are registered, so the credit of saw_q never reaches the
  // scheduler or the descriptor channel in the same cycle. They are formed
  // from the room left after this cycle's draws, counting no entry that the
  // host frees meanwhile, which the credit shows one cycle later.
  logic                 credit_ok_r;
  logic                 accept_ok_r;

  // The dispatch draw comes from the pick of saw_sched late in the cycle, so
  // the reservations and both flags are formed for either draw and the draw
  // only selects among them.
  logic   [        1:0] draw_of      [2];
  logic   [        1:0] from_spare_of[2];
  logic   [        1:0] reserve_of   [2];
  logic   [SPARE_W-1:0] spare_of     [2];
  avail_t               room_of      [2];
  logic   [        1:0] credit_ok_of;
  logic   [        1:0] accept_ok_of;

  always_comb begin
    for (int dispatch = 0; dispatch < 2; dispatch++) begin
      draw_of[dispatch] = 2'(o_take) + 2'(i_bad_grant) + 2'(dispatch);
      from_spare_of[dispatch] = (spare_r >= SPARE_W'(draw_of[dispatch])) ? draw_of[dispatch] :
          2'(spare_r);
      reserve_of[dispatch] = draw_of[dispatch] - from_spare_of[dispatch];
      spare_of[dispatch] = spare_r - SPARE_W'(from_spare_of[dispatch]) + SPARE_W'(i_spare_inc);
      if (i_site_down) begin
        reserve_of[dispatch] = '0;
        spare_of[dispatch]   = '0;
      end
      room_of[dispatch] = credit - reserved - avail_t'(reserve_of[dispatch]) +
          avail_t'(spare_of[dispatch]);
      credit_ok_of[dispatch] = room_of[dispatch] > 0;
      accept_ok_of[dispatch] = room_of[dispatch] > avail_t'(1);
    end
  end

  // The credit of saw_q is zero in reset, so the flags leave reset clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_ok_r <= 1'b0;
      accept_ok_r <= 1'b0;
    end else begin
      credit_ok_r <= credit_ok_of[i_dispatch_draw];
      accept_ok_r <= accept_ok_of[i_dispatch_draw];
    end
  end

  assign o_credit_ok = credit_ok_r;
  assign accept_ok = accept_ok_r;

  assign o_take = i_desc_valid && !bad && !i_site_down && !i_site_rst && i_slot_free[target] &&
                  accept_ok;
  assign o_bad_req = i_desc_valid && bad && !i_site_down && !i_site_rst && accept_ok;
  assign o_lctx = lctx;

  // ---------------------------------------------------------------------------
  // Reservations, spare entries first
  // ---------------------------------------------------------------------------
  // A pulse record reserved for a pulse that was dropped stays with the site
  // as a spare entry until another record takes it.
  assign draw = draw_of[i_dispatch_draw];
  assign reserve_nxt = reserve_of[i_dispatch_draw];
  assign spare_nxt = spare_of[i_dispatch_draw];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserve_r <= '0;
      spare_r   <= '0;
    end else begin
      reserve_r <= reserve_nxt;
      spare_r   <= spare_nxt;
    end
  end

  assign o_reserve = reserve_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_credit_not_overdrawn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_site_down |-> avail >= 0);

  a_reserve_within_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_site_down)
                   avail_t'(reserve_nxt) <= credit - reserved);

  a_draw_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_site_down) avail_t'(draw) <= avail);

  a_one_intake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_take && i_bad_grant));
`endif

endmodule
