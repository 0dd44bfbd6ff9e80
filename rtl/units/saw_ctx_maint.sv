// =============================================================================
// saw_ctx_maint.sv : cache invalidates and touches of the job table
// =============================================================================

module saw_ctx_maint
  import saw_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input ctx_cfg_t i_ctx_cfg[NUM_CTX],

    // Sites
    input  logic [NUM_SITES-1:0] i_site_down,
    input  logic [NUM_SITES-1:0] i_site_inval_req,
    output logic [NUM_SITES-1:0] o_site_inval_grant,
    output logic [NUM_SITES-1:0] o_site_inval_done,

    // Contexts
    input  logic       [NUM_CTX-1:0] i_inval_req,
    output logic       [NUM_CTX-1:0] o_inval_grant,
    input  logic       [NUM_CTX-1:0] i_poison,
    input  logic       [NUM_CTX-1:0] i_touch_req,
    input  logic       [NUM_CTX-1:0] i_touch_open,
    output logic       [NUM_CTX-1:0] o_touch_grant,
    output line_addr_t               o_touch_base [NUM_SITES],
    output logic       [NUM_CTX-1:0] o_touch_done,
    output logic                     o_touch_full,
    output gen_t                     o_touch_gen,

    // Template cache
    output logic           o_maint_valid,
    input  logic           i_maint_ready,
    output tc_maint_t      o_maint,
    input  logic           i_touch_done_valid,
    input  tc_touch_done_t i_touch_done
);

  logic       [NUM_SITES-1:0] site_inval_grant;
  logic       [NUM_SITES-1:0] touch_site_any;
  logic       [NUM_SITES-1:0] touch_site_grant;
  logic       [   SITE_W-1:0] touch_site;
  logic                       touch_site_valid;
  logic       [   LCTX_W-1:0] touch_site_pick    [NUM_SITES];
  logic       [  NUM_CTX-1:0] touch_grant_vec;
  logic       [    CTX_W-1:0] touch_grant_ctx;
  logic                       touch_take;
  logic                       touch_load;
  line_addr_t                 touch_base_r       [NUM_SITES];
  logic                       touch_done_valid_r;
  logic       [    CTX_W-1:0] touch_done_ctx_r;
  gen_t                       touch_done_gen_r;
  logic                       touch_done_full_r;
  logic       [  NUM_CTX-1:0] inval_grant_vec;
  logic       [    CTX_W-1:0] inval_grant_ctx;
  logic                       inval_grant_valid;
  logic                       maint_valid_r;
  tc_maint_t                  maint_r;
  logic                       maint_load;

  // ---------------------------------------------------------------------------
  // Context invalidates
  // ---------------------------------------------------------------------------
  saw_rr_arb #(
      .N(NUM_CTX)
  ) u_inval_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_inval_req),
      .i_advance  (|o_inval_grant),
      .o_grant    (inval_grant_vec),
      .o_grant_idx(inval_grant_ctx),
      .o_valid    (inval_grant_valid)
  );

  assign o_inval_grant = inval_grant_vec & {NUM_CTX{maint_load && !(|i_site_inval_req)}};

  // ---------------------------------------------------------------------------
  // Touches
  // ---------------------------------------------------------------------------
  // Each site has at most one touch open, from its grant to its done report,
  // and its contexts take turns. Sites take turns for the channel. A winner
  // whose site goes down or whose context is poisoned in the cycle is held
  // back, so a touch never overtakes the invalidate that follows.
  for (genvar s = 0; s < NUM_SITES; s++) begin : g_touch_site
    localparam int unsigned FIRST = s * CTX_PER_SITE;

    logic [CTX_PER_SITE-1:0] site_req;
    logic [CTX_PER_SITE-1:0] site_grant;
    logic                    site_valid;

    assign site_req = i_touch_req[FIRST+:CTX_PER_SITE] &
                      {CTX_PER_SITE{!(|i_touch_open[FIRST+:CTX_PER_SITE])}};

    saw_rr_arb #(
        .N(CTX_PER_SITE)
    ) u_touch_ctx_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (site_req),
        .i_advance  (touch_load && touch_site_grant[s]),
        .o_grant    (site_grant),
        .o_grant_idx(touch_site_pick[s]),
        .o_valid    (site_valid)
    );

    assign touch_site_any[s] = site_valid;
    assign touch_grant_vec[FIRST+:CTX_PER_SITE] = site_grant & {CTX_PER_SITE{touch_site_grant[s]}};

    always_ff @(posedge i_clk) begin
      if (touch_load && touch_site_grant[s]) begin
        touch_base_r[s] <= i_ctx_cfg[touch_grant_ctx].tmpl_base;
      end
    end
  end

  saw_rr_arb #(
      .N(NUM_SITES)
  ) u_touch_site_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (touch_site_any),
      .i_advance  (touch_load),
      .o_grant    (touch_site_grant),
      .o_grant_idx(touch_site),
      .o_valid    (touch_site_valid)
  );

  assign touch_grant_ctx = CTX_W'(int'(touch_site) * CTX_PER_SITE) +
                           CTX_W'(touch_site_pick[touch_site]);
  assign touch_take = touch_site_valid && !i_site_down[touch_site] && !i_poison[touch_grant_ctx];
  assign touch_load = touch_take && maint_load && !(|i_site_inval_req) && !(|i_inval_req);

  assign o_touch_grant = touch_grant_vec & {NUM_CTX{touch_load}};
  assign o_touch_base = touch_base_r;

  // Done reports enter through a register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      touch_done_valid_r <= 1'b0;
    end else begin
      touch_done_valid_r <= i_touch_done_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    touch_done_ctx_r  <= i_touch_done.ctx;
    touch_done_gen_r  <= i_touch_done.gen;
    touch_done_full_r <= i_touch_done.full;
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_touch_done[c] = touch_done_valid_r && (touch_done_ctx_r == CTX_W'(c));
    end
  end

  assign o_touch_full = touch_done_full_r;
  assign o_touch_gen  = touch_done_gen_r;

  // ---------------------------------------------------------------------------
  // Maintenance channel
  // ---------------------------------------------------------------------------
  assign maint_load   = !maint_valid_r || i_maint_ready;

  always_comb begin
    site_inval_grant = '0;
    for (int s = NUM_SITES - 1; s >= 0; s--) begin
      if (i_site_inval_req[s]) begin
        site_inval_grant    = '0;
        site_inval_grant[s] = maint_load;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_valid_r <= 1'b0;
    end else if (maint_load) begin
      maint_valid_r <= (|i_site_inval_req) || inval_grant_valid || touch_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (maint_load) begin
      maint_r.base <= '0;
      maint_r.gen  <= '0;
      if (|i_site_inval_req) begin
        maint_r.op <= TCM_INVAL_SITE;
        for (int s = NUM_SITES - 1; s >= 0; s--) begin
          if (i_site_inval_req[s]) begin
            maint_r.site <= SITE_W'(s);
            maint_r.ctx  <= CTX_W'(s * CTX_PER_SITE);
          end
        end
      end else if (inval_grant_valid) begin
        maint_r.op   <= TCM_INVAL_CTX;
        maint_r.ctx  <= inval_grant_ctx;
        maint_r.site <= ctx_site(inval_grant_ctx);
      end else begin
        maint_r.op   <= TCM_TOUCH;
        maint_r.ctx  <= touch_grant_ctx;
        maint_r.site <= ctx_site(touch_grant_ctx);
        maint_r.base <= i_ctx_cfg[touch_grant_ctx].tmpl_base;
        maint_r.gen  <= i_ctx_cfg[touch_grant_ctx].gen;
      end
    end
  end

  assign o_maint_valid = maint_valid_r;
  assign o_maint       = maint_r;

  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      o_site_inval_grant[s] = site_inval_grant[s];
      o_site_inval_done[s]  = maint_valid_r && i_maint_ready && (maint_r.op == TCM_INVAL_SITE) &&
                              (maint_r.site == SITE_W'(s));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_maint_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_maint_valid && !i_maint_ready |=> o_maint_valid && $stable(
      o_maint
  ));

  for (genvar s = 0; s < NUM_SITES; s++) begin : g_site_check
    a_inval_site_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_site_inval_grant[s] |-> i_site_inval_req[s] && i_site_down[s]);
  end

  for (genvar s = 0; s < NUM_SITES; s++) begin : g_touch_check
    a_one_touch_per_site :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        i_touch_open[s*CTX_PER_SITE+:CTX_PER_SITE]
    ));
  end

  a_touch_done_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   touch_done_valid_r |-> i_touch_open[touch_done_ctx_r]);

  a_inval_site_only_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_maint_valid && (o_maint.op == TCM_INVAL_SITE) |-> i_site_down[o_maint.site]);
`endif

endmodule
