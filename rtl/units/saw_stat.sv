// =============================================================================
// saw_stat.sv : per-context result statistics
// =============================================================================

module saw_stat
  import saw_pkg::*;
#(
    localparam int unsigned WORD_W = STAT_WORD_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Results from the normalizer, passed on to the job table
    input  logic    i_res_valid,
    input  result_t i_res,
    output logic    o_res_valid,
    output result_t o_res,

    // Results taken by their jobs
    input logic i_res_count,

    // Register read
    input  logic                   i_rd_valid,
    input  logic [      CTX_W-1:0] i_rd_ctx,
    input  logic [     WORD_W-1:0] i_rd_word,
    output logic [AXIL_DATA_W-1:0] o_rd_data,

    // Site reset
    input logic [NUM_SITES-1:0] i_site_clear
);

  localparam int unsigned STAT_W = 32;
  localparam int unsigned HIST_BINS = 8;
  localparam int unsigned HIST_BIN_W = $clog2(HIST_BINS);
  localparam int unsigned HIST_SHIFT = $clog2(NUM_LAGS / HIST_BINS);

  typedef logic [STAT_W-1:0] count_t;
  typedef logic [HIST_BIN_W-1:0] bin_t;
  typedef logic [LAG_W-1:0] lag_offset_t;

  typedef enum logic [WORD_W-1:0] {
    WORD_PULSES  = 4'd0,
    WORD_PASSED  = 4'd1,
    WORD_FAILED  = 4'd2,
    WORD_INVALID = 4'd3,
    WORD_EDGE    = 4'd4,
    WORD_RHO_SUM = 4'd5,
    WORD_RHO_MIN = 4'd6,
    WORD_RHO_MAX = 4'd7
  } stat_word_e;

  typedef struct packed {
    count_t [HIST_BINS-1:0] hist;
    rho_t                   rho_max;
    rho_t                   rho_min;
    count_t                 rho_sum;
    count_t                 edges;
    count_t                 invalid;
    count_t                 failed;
    count_t                 passed;
    count_t                 pulses;
  } ctx_stat_t;

  // Increments of one result, decoded on arrival
  typedef struct packed {
    logic [HIST_BINS-1:0] hist;
    logic                 valid;
    logic                 edges;
    logic                 invalid;
    logic                 failed;
    logic                 passed;
    rho_t                 rho;
  } incr_t;

  localparam ctx_stat_t STAT_RESET = '{
      hist: '0,
      rho_max: '0,
      rho_min: '1,
      rho_sum: '0,
      edges: '0,
      invalid: '0,
      failed: '0,
      passed: '0,
      pulses: '0
  };

  function automatic incr_t decode(input logic valid, input logic pass, input logic edge_hit,
                                   input rho_t rho, input lag_t lag);
    bin_t  bin;
    incr_t incr;
    bin          = bin_t'(lag_offset_t'(lag - lag_t'(LAG_MIN)) >> HIST_SHIFT);
    incr.valid   = valid;
    incr.passed  = pass;
    incr.failed  = valid && !pass;
    incr.invalid = !valid;
    incr.edges   = edge_hit;
    incr.rho     = rho;
    for (int k = 0; k < HIST_BINS; k++) begin
      incr.hist[k] = valid && (bin == bin_t'(k));
    end
    return incr;
  endfunction

  // Every word has its own incrementer or adder, so no arithmetic is chained
  // behind another in the update stage.
  function automatic ctx_stat_t apply(input ctx_stat_t old, input incr_t incr);
    ctx_stat_t stat;
    stat         = old;
    stat.pulses  = old.pulses + 1'b1;
    stat.passed  = old.passed + count_t'(incr.passed);
    stat.failed  = old.failed + count_t'(incr.failed);
    stat.invalid = old.invalid + count_t'(incr.invalid);
    stat.edges   = old.edges + count_t'(incr.edges);
    for (int k = 0; k < HIST_BINS; k++) begin
      stat.hist[k] = old.hist[k] + count_t'(incr.hist[k]);
    end
    if (incr.valid) begin
      stat.rho_sum = old.rho_sum + count_t'(incr.rho);
      if (incr.rho < old.rho_min) begin
        stat.rho_min = incr.rho;
      end
      if (incr.rho > old.rho_max) begin
        stat.rho_max = incr.rho;
      end
    end
    return stat;
  endfunction

  function automatic count_t read_word(input ctx_stat_t stat, input logic [WORD_W-1:0] word);
    count_t data;
    if (word[WORD_W-1]) begin
      data = stat.hist[word[HIST_BIN_W-1:0]];
    end else begin
      case (stat_word_e'(word))
        WORD_PULSES:  data = stat.pulses;
        WORD_PASSED:  data = stat.passed;
        WORD_FAILED:  data = stat.failed;
        WORD_INVALID: data = stat.invalid;
        WORD_EDGE:    data = stat.edges;
        WORD_RHO_SUM: data = stat.rho_sum;
        WORD_RHO_MIN: data = count_t'(stat.rho_min);
        WORD_RHO_MAX: data = count_t'(stat.rho_max);
        default:      data = '0;
      endcase
    end
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Statistics storage
  // ---------------------------------------------------------------------------
  // Kept in flops, not a RAM macro, because a site clear resets all of the
  // site's contexts in one cycle and the register read needs its own port.
  ctx_stat_t [NUM_CTX-1:0] stat_r;
  ctx_stat_t               upd_stat;

  // ---------------------------------------------------------------------------
  // Result pass-through
  // ---------------------------------------------------------------------------
  logic                    s1_valid_r;
  result_t                 s1_res_r;
  logic                    out_valid_r;
  result_t                 out_res_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r  <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      s1_valid_r  <= i_res_valid;
      out_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_res_valid) begin
      s1_res_r <= i_res;
    end
    if (s1_valid_r) begin
      out_res_r <= s1_res_r;
    end
  end

  assign o_res_valid = out_valid_r;
  assign o_res       = out_res_r;

  // ---------------------------------------------------------------------------
  // Stage 1: decode and read the context
  // ---------------------------------------------------------------------------
  // saw_ctx judges the result in the cycle in which it leaves o_res and
  // answers on i_res_count one cycle later. The read runs in the judging
  // cycle and the update waits for the answer, so a result that its job
  // drops is counted nowhere. A result that follows another of its context
  // takes the value being written, because the array still holds the older
  // one.
  logic                  read_count;
  logic                  upd_take;
  logic                  forward;
  ctx_stat_t             read_old;
  logic                  upd_count_r;
  logic      [CTX_W-1:0] upd_ctx_r;
  incr_t                 upd_incr_r;
  ctx_stat_t             upd_old_r;

  assign read_count = out_valid_r && !i_site_clear[ctx_site(out_res_r.ctx)];
  assign upd_take   = upd_count_r && i_res_count;
  assign forward    = upd_take && (upd_ctx_r == out_res_r.ctx);
  assign read_old   = forward ? upd_stat : stat_r[out_res_r.ctx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_count_r <= 1'b0;
    end else begin
      upd_count_r <= read_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_valid_r) begin
      upd_ctx_r <= out_res_r.ctx;
      upd_incr_r <= decode(
          out_res_r.valid, out_res_r.pass, out_res_r.edge_hit, out_res_r.rho, out_res_r.lag
      );
      upd_old_r <= read_old;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: update and write back
  // ---------------------------------------------------------------------------
  // A site clear in the update cycle wins over the update, so a result that
  // meets a clear in either of its two cycles leaves no trace.
  assign upd_stat = apply(upd_old_r, upd_incr_r);

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!i_rst_n || i_site_clear[ctx_site(CTX_W'(c))]) begin
        stat_r[c] <= STAT_RESET;
      end else if (upd_take && (upd_ctx_r == CTX_W'(c))) begin
        stat_r[c] <= upd_stat;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register read
  // ---------------------------------------------------------------------------
  count_t rd_data_r;

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_data_r <= read_word(stat_r[i_rd_ctx], i_rd_word);
    end
  end

  assign o_rd_data = rd_data_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_res_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_res_valid |-> 32'(i_res.ctx) < NUM_CTX);

  a_res_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_res_valid && !i_res.valid |-> !i_res.pass && !i_res.edge_hit);

  a_rd_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> 32'(i_rd_ctx) < NUM_CTX);

  a_res_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_valid |-> ##2 o_res_valid);

  a_res_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_valid |-> $past(i_res_valid, 2));

  a_res_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_valid |-> $past(
      i_res, 2
  ) == o_res);

  a_count_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_count |-> $past(o_res_valid));

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_check
    count_t hist_total;

    always_comb begin
      hist_total = '0;
      for (int k = 0; k < HIST_BINS; k++) begin
        hist_total = hist_total + stat_r[c].hist[k];
      end
    end

    a_outcomes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     stat_r[c].passed + stat_r[c].failed + stat_r[c].invalid
                     == stat_r[c].pulses);

    a_hist_total :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     hist_total == stat_r[c].passed + stat_r[c].failed);

    a_rho_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (stat_r[c].passed + stat_r[c].failed == '0)
                     || (stat_r[c].rho_min <= stat_r[c].rho_max));
  end
`endif

endmodule
