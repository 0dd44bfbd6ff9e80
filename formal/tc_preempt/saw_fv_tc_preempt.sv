// =============================================================================
// saw_fv_tc_preempt.sv : extra misses after one preemption
// =============================================================================

module saw_fv_tc_preempt
  import saw_pkg::*;
  import saw_tc_pkg::*;
#(
    parameter int unsigned LINE_W     = 3,
    parameter bit          INVARIANTS = 1'b1
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_access,
    input logic    [LINE_W-1:0] i_access_line,
    input logic                 i_resume
);

  localparam tc_set_t SET = '0;
  localparam ctx_id_t VICTIM_CTX = ctx_id_t'(0);
  localparam ctx_id_t PREEMPT_CTX = ctx_id_t'(1);
  localparam int unsigned LINES = 1 << LINE_W;
  localparam int unsigned COUNT_W = LINE_W + 3;

  typedef logic [LINE_W-1:0] line_t;
  typedef logic signed [COUNT_W-1:0] count_t;

  typedef struct packed {
    ctx_id_t ctx;
    line_t   line;
  } line_tag_t;

  typedef enum logic {
    PHASE_PREEMPT = 1'b0,
    PHASE_AFTER   = 1'b1
  } phase_e;

  // ---------------------------------------------------------------------------
  // Start
  // ---------------------------------------------------------------------------
  // A run starts at the preemption, from any consistent state of two equal
  // copies instead of reset, so every cache state, with lines of any context
  // at any address, is a preemption point. Every state reached from reset is
  // one of them. Starting there also keeps the two copies from running in
  // lockstep, which the solvers find hard to prove equal.
  logic started_r = 1'b0;
  logic start_ok;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n);
    if (!started_r) begin
      assume (start_ok);
    end
  end

  // ---------------------------------------------------------------------------
  // Run phases
  // ---------------------------------------------------------------------------
  phase_e phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PHASE_PREEMPT;
    end else if (i_resume) begin
      phase_r <= PHASE_AFTER;
    end
  end

  // During the preemption only the preempting context runs, in the first
  // copy, and after it only the preempted one, in both
  logic    access;
  ctx_id_t access_ctx;
  logic    access_shadow;

  assign access        = i_rst_n && i_access;
  assign access_ctx    = (phase_r == PHASE_AFTER) ? VICTIM_CTX : PREEMPT_CTX;
  assign access_shadow = access && (phase_r == PHASE_AFTER);

  // ---------------------------------------------------------------------------
  // Two copies of one set: with the preemption and without it
  // ---------------------------------------------------------------------------
  line_tag_t                 tag_r         [2] [TC_WAYS];
  logic      [          1:0] copy_access;
  logic      [          1:0] copy_hit;
  tc_way_t                   copy_hit_way  [2];
  tc_way_t                   copy_victim   [2];
  logic      [  TC_WAYS-1:0] copy_valid    [2];
  logic      [NUM_SITES-1:0] copy_site_used[2];
  line_tag_t                 access_tag;

  assign access_tag  = '{ctx: access_ctx, line: i_access_line};
  assign copy_access = {access_shadow, access};

  for (genvar k = 0; k < 2; k++) begin : g_copy
    always_comb begin
      copy_hit[k]     = 1'b0;
      copy_hit_way[k] = '0;
      for (int w = 0; w < TC_WAYS; w++) begin
        if (copy_valid[k][w] && (tag_r[k][w] == access_tag)) begin
          copy_hit[k]     = 1'b1;
          copy_hit_way[k] = tc_way_t'(w);
        end
      end
    end

    saw_tc_repl #(
        .SETS(1)
    ) u_repl (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_set            (SET),
        .i_req_ctx        (access_ctx),
        .o_valid_row      (copy_valid[k]),
        .o_victim         (copy_victim[k]),
        .i_access         (copy_access[k]),
        .i_install        (copy_access[k] && !copy_hit[k]),
        .i_access_way     (copy_hit[k] ? copy_hit_way[k] : copy_victim[k]),
        .i_access_ctx     (access_ctx),
        .i_inval          (1'b0),
        .i_inval_way      ('0),
        .i_flash          (1'b0),
        .i_flash_site_mode(1'b0),
        .i_flash_ctx      ('0),
        .i_flash_site     ('0),
        .o_site_used      (copy_site_used[k])
    );

    always_ff @(posedge i_clk) begin
      if (copy_access[k] && !copy_hit[k]) begin
        tag_r[k][copy_victim[k]] <= access_tag;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  // Lines of the preempting context accessed during the preemption, hits
  // included, and the miss difference of the preempted context afterwards.
  // The difference saturates at its lower end, which can only raise it.
  logic   [LINES-1:0] touched_r;
  count_t             touched_count;
  count_t             extra_r;
  count_t             extra_nxt;

  always_comb begin
    touched_count = '0;
    for (int n = 0; n < LINES; n++) begin
      touched_count = touched_count + count_t'(touched_r[n]);
    end
  end

  always_comb begin
    extra_nxt = extra_r;
    if ((phase_r == PHASE_AFTER) && access) begin
      extra_nxt = extra_r + count_t'(!copy_hit[0]) - count_t'(!copy_hit[1]);
    end
    if (extra_nxt < -count_t'(TC_WAYS)) begin
      extra_nxt = -count_t'(TC_WAYS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      touched_r <= '0;
      extra_r   <= '0;
    end else begin
      if ((phase_r == PHASE_PREEMPT) && access) begin
        touched_r[i_access_line] <= 1'b1;
      end
      extra_r <= extra_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Consistent start state
  // ---------------------------------------------------------------------------
  // Ages form a permutation, every valid line is owned by the context in its
  // tag, no two valid ways hold one tag, and the two copies are equal.
  always_comb begin
    start_ok = (phase_r == PHASE_PREEMPT) && (touched_r == '0) && (extra_r == '0);
    for (int w = 0; w < TC_WAYS; w++) begin
      if ((g_copy[0].u_repl.valid_r[SET][w] != g_copy[1].u_repl.valid_r[SET][w])
          || (g_copy[0].u_repl.owner_r[SET][w] != g_copy[1].u_repl.owner_r[SET][w])
          || (g_copy[0].u_repl.age_r[SET][w] != g_copy[1].u_repl.age_r[SET][w])
          || (tag_r[0][w] != tag_r[1][w])) begin
        start_ok = 1'b0;
      end
      if (g_copy[0].u_repl.valid_r[SET][w] && (g_copy[0].u_repl.owner_r[SET][w] != tag_r[0][w].ctx))
          begin
        start_ok = 1'b0;
      end
      for (int v = w + 1; v < TC_WAYS; v++) begin
        if (g_copy[0].u_repl.age_r[SET][v] == g_copy[0].u_repl.age_r[SET][w]) begin
          start_ok = 1'b0;
        end
        if (g_copy[0].u_repl.valid_r[SET][v] && g_copy[0].u_repl.valid_r[SET][w]
            && (tag_r[0][v] == tag_r[0][w])) begin
          start_ok = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants for induction
  // ---------------------------------------------------------------------------
  // The preempted context's lines are evicted oldest first and reordered only
  // by its own accesses, so in the copy with the preemption they are always
  // the youngest of its lines in the other copy, in the same order. Each line
  // the preempting context brings in removes at most one of them, and a
  // touched line can itself be evicted only once none of them is left. After
  // the resumption every extra miss shrinks the gap between the two copies.
  // The order is stated pair by pair and the gap as an explicit count,
  // because counting arguments over the ways are hard for the solvers.
  localparam int unsigned COUNT_UW = $clog2(TC_WAYS + 1);

  typedef logic [COUNT_UW-1:0] ucount_t;

  logic    [TC_WAYS-1:0] own_way     [2];
  ucount_t               own_count   [2];
  logic                  copy_ok     [2];
  logic    [TC_WAYS-1:0] partner_any;
  tc_age_t               partner_age [TC_WAYS];
  logic    [TC_WAYS-1:0] missing;
  ucount_t               missing_count;
  logic                  prefix_ok;
  logic                  touched_ok;

  for (genvar k = 0; k < 2; k++) begin : g_check
    always_comb begin
      copy_ok[k]   = 1'b1;
      own_count[k] = '0;
      for (int w = 0; w < TC_WAYS; w++) begin
        own_way[k][w] = copy_valid[k][w] && (tag_r[k][w].ctx == VICTIM_CTX);
        own_count[k]  = own_count[k] + ucount_t'(own_way[k][w]);
        if (copy_valid[k][w] && (g_copy[k].u_repl.owner_r[SET][w] != tag_r[k][w].ctx)) begin
          copy_ok[k] = 1'b0;
        end
        for (int v = w + 1; v < TC_WAYS; v++) begin
          if (g_copy[k].u_repl.age_r[SET][v] == g_copy[k].u_repl.age_r[SET][w]) begin
            copy_ok[k] = 1'b0;
          end
          if (copy_valid[k][v] && copy_valid[k][w] && (tag_r[k][v] == tag_r[k][w])) begin
            copy_ok[k] = 1'b0;
          end
        end
      end
    end
  end

  // Partner in the second copy of each own line of the first, and own lines
  // of the second copy that the first has lost
  always_comb begin
    missing_count = '0;
    for (int w = 0; w < TC_WAYS; w++) begin
      partner_any[w] = 1'b0;
      partner_age[w] = '0;
      missing[w]     = own_way[1][w];
      for (int v = 0; v < TC_WAYS; v++) begin
        if (own_way[1][v] && (tag_r[1][v] == tag_r[0][w])) begin
          partner_any[w] = 1'b1;
          partner_age[w] = g_copy[1].u_repl.age_r[SET][v];
        end
        if (own_way[0][v] && (tag_r[0][v] == tag_r[1][w])) begin
          missing[w] = 1'b0;
        end
      end
      missing_count = missing_count + ucount_t'(missing[w]);
    end
  end

  always_comb begin
    prefix_ok = own_count[1] == own_count[0] + missing_count;
    for (int w = 0; w < TC_WAYS; w++) begin
      if (own_way[0][w] && !partner_any[w]) begin
        prefix_ok = 1'b0;
      end
      for (int v = 0; v < TC_WAYS; v++) begin
        // Same order in both copies
        if (own_way[0][w] && own_way[0][v] &&
            ((g_copy[0].u_repl.age_r[SET][w] < g_copy[0].u_repl.age_r[SET][v]) !=
             (partner_age[w] < partner_age[v]))) begin
          prefix_ok = 1'b0;
        end
        // Lost lines are older than every kept one
        if (own_way[0][w] && missing[v] && (partner_age[w] >= g_copy[1].u_repl.age_r[SET][v])) begin
          prefix_ok = 1'b0;
        end
      end
    end

    // A touched line missing from the preempted copy leaves no own line there
    touched_ok = 1'b1;
    for (int n = 0; n < LINES; n++) begin
      logic present;
      present = 1'b0;
      for (int w = 0; w < TC_WAYS; w++) begin
        if (copy_valid[0][w] && (tag_r[0][w] == line_tag_t'{ctx: PREEMPT_CTX, line: line_t'(n)}))
            begin
          present = 1'b1;
        end
      end
      if (touched_r[n] && !present && (own_count[0] != '0)) begin
        touched_ok = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (i_rst_n) begin
      a_extra_bounded : assert (extra_r <= touched_count);
      a_copy_consistent : assert (copy_ok[0] && copy_ok[1]);
    end

    // The bounded check leaves the invariants out, because they serve only
    // the induction and slow its solver down several times
    if (i_rst_n && INVARIANTS) begin
      case (phase_r)
        PHASE_PREEMPT: begin
          a_prefix_preempt : assert (prefix_ok && touched_ok && (extra_r == '0));
          a_gap_preempt : assert (count_t'(missing_count) <= touched_count);
        end
        PHASE_AFTER: begin
          a_prefix_after : assert (prefix_ok && (extra_r >= '0));
          a_gap_after : assert (extra_r + count_t'(missing_count) <= touched_count);
        end
      endcase
    end
  end

endmodule
