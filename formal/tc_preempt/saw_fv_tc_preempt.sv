// =============================================================================
// saw_fv_tc_preempt.sv : extra misses after one preemption
// =============================================================================

module saw_fv_tc_preempt
  import saw_pkg::*;
  import saw_tc_pkg::*;
#(
    parameter int unsigned        LINE_W = 4,
    parameter logic        [11:0] GOALS  = '1,
    parameter logic        [ 7:0] WAYS   = '1,
    parameter bit                 SPLIT  = 1'b0,
    parameter bit                 DERIVE = 1'b0
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_access,
    input logic [LINE_W-1:0] i_access_line,
    input logic              i_resume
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
  // Stacks of the preempted context
  // ---------------------------------------------------------------------------
  // Each copy keeps the preempted context's lines as a stack of ways, youngest
  // first, and the position of each such way in it. The invariants compare
  // positions, which the solvers handle far better than ages counted across
  // the ways. An access of the context moves its way to the front exactly as
  // the ages move, and an install of the preempting context over a line of
  // the preempted one drops the last entry. The start state is any cache
  // state with the stack that sorts its lines by age, which is unique.
  localparam int unsigned COUNT_UW = $clog2(TC_WAYS + 1);

  typedef logic [COUNT_UW-1:0] ucount_t;

  tc_way_t               stack_r  [2] [TC_WAYS];
  ucount_t               pos_r    [2] [TC_WAYS];
  ucount_t               depth_r  [2];
  tc_way_t               stack_nxt[2] [TC_WAYS];
  ucount_t               pos_nxt  [2] [TC_WAYS];
  ucount_t               depth_nxt[2];
  logic    [TC_WAYS-1:0] own_way  [2];
  ucount_t               own_count[2];
  tc_way_t               touch_way[2];
  logic                  touch_own[2];
  ucount_t               touch_pos[2];

  for (genvar k = 0; k < 2; k++) begin : g_stack
    always_comb begin
      own_count[k] = '0;
      for (int w = 0; w < TC_WAYS; w++) begin
        own_way[k][w] = copy_valid[k][w] && (tag_r[k][w].ctx == VICTIM_CTX);
        own_count[k]  = own_count[k] + ucount_t'(own_way[k][w]);
      end

      // A new line moves every entry back
      touch_way[k] = copy_hit[k] ? copy_hit_way[k] : copy_victim[k];
      touch_own[k] = own_way[k][touch_way[k]];
      touch_pos[k] = touch_own[k] ? pos_r[k][touch_way[k]] : depth_r[k];

      stack_nxt[k] = stack_r[k];
      pos_nxt[k]   = pos_r[k];
      depth_nxt[k] = depth_r[k];
      if (copy_access[k] && (access_ctx == VICTIM_CTX)) begin
        stack_nxt[k][0] = touch_way[k];
        for (int i = 1; i < TC_WAYS; i++) begin
          if (ucount_t'(i) <= touch_pos[k]) begin
            stack_nxt[k][i] = stack_r[k][i-1];
          end
        end
        for (int w = 0; w < TC_WAYS; w++) begin
          if (tc_way_t'(w) == touch_way[k]) begin
            pos_nxt[k][w] = '0;
          end else if (pos_r[k][w] < touch_pos[k]) begin
            pos_nxt[k][w] = pos_r[k][w] + 1'b1;
          end
        end
        if (!touch_own[k]) begin
          depth_nxt[k] = depth_r[k] + 1'b1;
        end
      end else if (copy_access[k] && !copy_hit[k] && touch_own[k]) begin
        depth_nxt[k] = depth_r[k] - 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      stack_r[k] <= stack_nxt[k];
      pos_r[k]   <= pos_nxt[k];
      depth_r[k] <= depth_nxt[k];
    end
  end

  // Way of the same line in the other copy, for the lines of the first copy
  // and for those of the second within the depth of the first, so that no
  // invariant searches one copy for the lines of the other. An access after
  // the resumption puts its line in both copies and links the two ways.
  tc_way_t link_r[TC_WAYS];
  tc_way_t back_r[TC_WAYS];

  always_ff @(posedge i_clk) begin
    if (access_shadow) begin
      link_r[touch_way[0]] <= touch_way[1];
      back_r[touch_way[1]] <= touch_way[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // The stack of each copy lists exactly the preempted context's lines, in
  // age order, and the stack of the first copy is a prefix of the second,
  // because those lines are evicted oldest first and reordered only by their
  // own accesses. Each line the preempting context brings in shortens the
  // prefix by at most one, and a touched line can itself be evicted only once
  // the prefix is empty. After the resumption every extra miss lengthens the
  // prefix again.
  logic copy_ok[2];
  logic stack_ok[2];
  logic order_ok[2];
  logic prefix_ok;
  logic back_ok;
  logic [TC_WAYS-1:0] link_ok;
  logic [TC_WAYS-1:0] back_way_ok;
  logic touched_ok;
  count_t gap;

  for (genvar k = 0; k < 2; k++) begin : g_check
    always_comb begin
      copy_ok[k]  = 1'b1;
      stack_ok[k] = own_count[k] == depth_r[k];
      order_ok[k] = 1'b1;
      for (int w = 0; w < TC_WAYS; w++) begin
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

          // Positions follow the ages
          if (own_way[k][v] && own_way[k][w] &&
              ((g_copy[k].u_repl.age_r[SET][v] < g_copy[k].u_repl.age_r[SET][w]) !=
               (pos_r[k][v] < pos_r[k][w]))) begin
            order_ok[k] = 1'b0;
          end
        end

        // Every line of the context has a position on the stack
        if (own_way[k][w] && (pos_r[k][w] >= depth_r[k])) begin
          stack_ok[k] = 1'b0;
        end
      end

      // Every entry is a line of the context at its own position
      for (int i = 0; i < TC_WAYS; i++) begin
        if ((ucount_t'(i) < depth_r[k]) &&
            (!own_way[k][stack_r[k][i]] || (pos_r[k][stack_r[k][i]] != ucount_t'(i)))) begin
          stack_ok[k] = 1'b0;
        end
      end
    end
  end

  // Every line of the first copy is held by the second at the same position,
  // and so is every line of the second within the depth of the first
  always_comb begin
    for (int w = 0; w < TC_WAYS; w++) begin
      link_ok[w] = !own_way[0][w] || (own_way[1][link_r[w]] && (tag_r[1][link_r[w]] == tag_r[0][w]) &&
                                      (pos_r[1][link_r[w]] == pos_r[0][w]));
      back_way_ok[w] = !own_way[1][w] || (pos_r[1][w] >= depth_r[0]) ||
          (own_way[0][back_r[w]] && (tag_r[0][back_r[w]] == tag_r[1][w]) &&
           (pos_r[0][back_r[w]] == pos_r[1][w]));
    end
    prefix_ok = (depth_r[0] <= depth_r[1]) && (&(link_ok | ~WAYS[TC_WAYS-1:0]));
    back_ok = &(back_way_ok | ~WAYS[TC_WAYS-1:0]);
    gap = count_t'(depth_r[1]) - count_t'(depth_r[0]);

    // A touched line missing from the first copy leaves the prefix empty
    touched_ok = 1'b1;
    for (int n = 0; n < LINES; n++) begin
      logic present;
      present = 1'b0;
      for (int w = 0; w < TC_WAYS; w++) begin
        if (copy_valid[0][w] && (tag_r[0][w] == line_tag_t
'{ctx: PREEMPT_CTX, line: line_t'(n)}
            )) begin
          present = 1'b1;
        end
      end
      if (touched_r[n] && !present && (depth_r[0] != '0)) begin
        touched_ok = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Start
  // ---------------------------------------------------------------------------
  // Ages form a permutation, every valid line is owned by the context in its
  // tag, no two valid ways hold one tag, the two copies are equal, and the
  // stacks sort the preempted context's lines.
  always_comb begin
    start_ok = (phase_r == PHASE_PREEMPT) && (touched_r == '0) && (extra_r == '0) &&
        copy_ok[0] && stack_ok[0] && order_ok[0] && (depth_r[0] == depth_r[1]);
    for (int w = 0; w < TC_WAYS; w++) begin
      if ((g_copy[0].u_repl.valid_r[SET][w] != g_copy[1].u_repl.valid_r[SET][w])
          || (g_copy[0].u_repl.owner_r[SET][w] != g_copy[1].u_repl.owner_r[SET][w])
          || (g_copy[0].u_repl.age_r[SET][w] != g_copy[1].u_repl.age_r[SET][w])
          || (tag_r[0][w] != tag_r[1][w]) || (stack_r[0][w] != stack_r[1][w])
          || (pos_r[0][w] != pos_r[1][w]) || (link_r[w] != tc_way_t'(w))
          || (back_r[w] != tc_way_t'(w))) begin
        start_ok = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------
  // Facts about the access of the current cycle that follow from the
  // invariants of the same cycle: a hit in the first copy is a hit at the
  // linked way of the second at the same position, a line that only the
  // second copy holds lies beyond the depth of the first, and a miss that
  // evicts a line of the preempted context evicts its last entry.
  logic lemma_ok;

  always_comb begin
    lemma_ok = 1'b1;
    if (access_shadow) begin
      if (copy_hit[0] && (!copy_hit[1] || (link_r[copy_hit_way[0]] != copy_hit_way[1]) ||
                          (pos_r[0][copy_hit_way[0]] != pos_r[1][copy_hit_way[1]]))) begin
        lemma_ok = 1'b0;
      end
      if (copy_hit[1] && !copy_hit[0] && (pos_r[1][copy_hit_way[1]] < depth_r[0])) begin
        lemma_ok = 1'b0;
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (copy_access[k] && !copy_hit[k] && touch_own[k] &&
          (pos_r[k][touch_way[k]] != depth_r[k] - 1'b1)) begin
        lemma_ok = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // GOALS selects the properties asserted, and WAYS the ways whose links are
  // asserted. With SPLIT a task assumes that every property held in the cycle
  // before, so tasks that together assert all of them are one induction, each
  // step a smaller problem for the solver. With DERIVE a task assumes the
  // invariants of the current cycle, from which the lemmas follow.
  localparam int unsigned PROPS = 12;

  typedef enum int unsigned {
    P_EXTRA   = 0,
    P_COPY    = 1,
    P_STACK   = 2,
    P_ORDER   = 3,
    P_PREFIX  = 4,
    P_TOUCHED = 5,
    P_GAP     = 6,
    P_STACK1  = 7,
    P_ORDER1  = 8,
    P_COPY1   = 9,
    P_BACK    = 10,
    P_LEMMA   = 11
  } prop_e;

  logic [PROPS-1:0] held;
  logic             held_r = 1'b1;

  always_comb begin
    held[P_EXTRA] = extra_r <= touched_count;
    held[P_COPY] = copy_ok[0];
    held[P_COPY1] = copy_ok[1];
    held[P_STACK] = stack_ok[0];
    held[P_STACK1] = stack_ok[1];
    held[P_ORDER] = order_ok[0];
    held[P_ORDER1] = order_ok[1];
    held[P_PREFIX] = (depth_r[0] <= depth_r[1]) && (&link_ok);
    held[P_BACK] = &back_way_ok;
    held[P_LEMMA] = lemma_ok;
    held[P_TOUCHED] = (phase_r != PHASE_PREEMPT) || touched_ok;
    held[P_GAP]     = (phase_r == PHASE_PREEMPT) ? ((extra_r == '0) && (gap <= touched_count)) :
        ((extra_r >= '0) && (extra_r + gap <= touched_count));
  end

  always_ff @(posedge i_clk) begin
    held_r <= &held;
  end

  always_comb begin
    if (SPLIT) begin
      assume (held_r);
    end
    if (DERIVE) begin
      assume (&held[P_BACK:0]);
    end
    if (i_rst_n) begin
      if (GOALS[P_EXTRA]) begin
        a_extra_bounded : assert (held[P_EXTRA]);
      end
      if (GOALS[P_COPY]) begin
        a_copy_consistent : assert (held[P_COPY]);
      end
      if (GOALS[P_COPY1]) begin
        a_copy_consistent1 : assert (held[P_COPY1]);
      end
      if (GOALS[P_STACK]) begin
        a_stack : assert (held[P_STACK]);
      end
      if (GOALS[P_STACK1]) begin
        a_stack1 : assert (held[P_STACK1]);
      end
      if (GOALS[P_ORDER]) begin
        a_order : assert (held[P_ORDER]);
      end
      if (GOALS[P_ORDER1]) begin
        a_order1 : assert (held[P_ORDER1]);
      end
      if (GOALS[P_PREFIX]) begin
        a_prefix : assert (prefix_ok);
      end
      if (GOALS[P_BACK]) begin
        a_prefix_back : assert (back_ok);
      end
      if (GOALS[P_LEMMA]) begin
        a_lemma : assert (lemma_ok);
      end
      if (GOALS[P_TOUCHED]) begin
        a_touched : assert (held[P_TOUCHED]);
      end
      if (GOALS[P_GAP]) begin
        a_gap : assert (held[P_GAP]);
      end
    end
  end

endmodule
