// =============================================================================
// saw_ctx_site.sv : site reset and halt sequencer
// =============================================================================

module saw_ctx_site
  import saw_ctx_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_site_rst,
    input  logic i_site_error,
    input  logic i_site_enable,
    input  logic i_contexts_down,
    input  logic i_contexts_idle,
    input  logic i_flushed,
    input  logic i_clean,
    input  logic i_inval_grant,
    output logic o_down,
    output logic o_reset,
    output logic o_flush,
    output logic o_inval_req,
    output logic o_quiet
);

  site_state_e state_r;
  site_state_e state_nxt;
  logic        reset_r;
  logic        reset_nxt;
  logic        enable_low_r;
  logic        enable_low_nxt;
  logic        flush_r;
  logic        flush_nxt;
  logic        inval_req_r;
  logic        inval_req_nxt;
  logic        quiet_r;
  logic        quiet_nxt;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // A ring error halts the site until software clears and sets ENABLE again. A
  // site reset arriving during a halt turns it into a reset.
  always_comb begin
    state_nxt      = state_r;
    reset_nxt      = reset_r || i_site_rst;
    enable_low_nxt = enable_low_r || !i_site_enable;
    flush_nxt      = flush_r;
    inval_req_nxt  = inval_req_r && !i_inval_grant;

    unique case (state_r)
      SITE_UP: begin
        reset_nxt      = i_site_rst;
        enable_low_nxt = 1'b0;
        if (i_site_rst || i_site_error) begin
          state_nxt = SITE_DRAIN;
        end
      end
      SITE_DRAIN: begin
        if (i_contexts_down) begin
          state_nxt     = SITE_FLUSH;
          flush_nxt     = 1'b1;
          inval_req_nxt = 1'b1;
        end
      end
      SITE_FLUSH: begin
        if (!inval_req_r && i_flushed && i_clean) begin
          state_nxt = SITE_HALTED;
        end
      end
      SITE_HALTED: begin
        if (reset_r ? !i_site_rst : (enable_low_r && i_site_enable && !i_site_rst)) begin
          state_nxt = SITE_UP;
          flush_nxt = 1'b0;
        end
      end
    endcase

    quiet_nxt = (state_nxt == SITE_HALTED) || ((state_nxt == SITE_UP) && i_contexts_idle);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= SITE_UP;
      reset_r      <= 1'b0;
      enable_low_r <= 1'b0;
      flush_r      <= 1'b0;
      inval_req_r  <= 1'b0;
      quiet_r      <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      reset_r      <= reset_nxt;
      enable_low_r <= enable_low_nxt;
      flush_r      <= flush_nxt;
      inval_req_r  <= inval_req_nxt;
      quiet_r      <= quiet_nxt;
    end
  end

  assign o_down      = (state_r != SITE_UP);
  assign o_reset     = reset_r;
  assign o_flush     = flush_r;
  assign o_inval_req = inval_req_r;
  assign o_quiet     = quiet_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_flush_only_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r |-> state_r != SITE_UP);

  a_flush_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      flush_r
  ) |-> $past(
      i_contexts_down
  ));

  a_inval_grant_has_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inval_grant |-> inval_req_r);
`endif

endmodule
