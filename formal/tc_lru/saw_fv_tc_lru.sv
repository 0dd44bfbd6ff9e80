// =============================================================================
// saw_fv_tc_lru.sv : Selfish-LRU against plain LRU, one context
// =============================================================================

module saw_fv_tc_lru
  import saw_pkg::*;
  import saw_tc_pkg::*;
#(
    parameter int unsigned LINE_W = 4
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_access,
    input logic [LINE_W-1:0] i_access_line,
    input logic              i_flash
);

  localparam tc_set_t SET = '0;
  localparam ctx_id_t CTX = '0;
  localparam int unsigned DEPTH_W = $clog2(TC_WAYS + 1);

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [DEPTH_W-1:0] depth_t;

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
  // One set of the cache
  // ---------------------------------------------------------------------------
  logic    [  TC_WAYS-1:0] valid_row;
  tc_way_t                 victim;
  logic                    access;
  logic                    access_hit;
  tc_way_t                 access_way;
  logic                    flash;
  logic    [NUM_SITES-1:0] site_used;

  saw_tc_repl #(
      .SETS(1)
  ) u_repl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_set            (SET),
      .i_req_ctx        (CTX),
      .o_valid_row      (valid_row),
      .o_victim         (victim),
      .i_access         (access),
      .i_install        (access && !access_hit),
      .i_access_way     (access_way),
      .i_access_ctx     (CTX),
      .i_inval          (1'b0),
      .i_inval_way      ('0),
      .i_flash          (flash),
      .i_flash_site_mode(1'b0),
      .i_flash_ctx      (CTX),
      .i_flash_site     ('0),
      .o_site_used      (site_used)
  );

  // Tag store and lookup, in place of the tag RAM. A miss installs the line
  // at the victim.
  line_t   tag_r   [TC_WAYS];
  tc_way_t hit_way;

  always_comb begin
    access_hit = 1'b0;
    hit_way    = '0;
    for (int w = 0; w < TC_WAYS; w++) begin
      if (valid_row[w] && (tag_r[w] == i_access_line)) begin
        access_hit = 1'b1;
        hit_way    = tc_way_t'(w);
      end
    end
  end

  assign access     = i_rst_n && i_access;
  assign access_way = access_hit ? hit_way : victim;
  assign flash      = i_rst_n && i_flash;

  always_ff @(posedge i_clk) begin
    if (access && !access_hit) begin
      tag_r[victim] <= i_access_line;
    end
  end

  // ---------------------------------------------------------------------------
  // Plain LRU stack
  // ---------------------------------------------------------------------------
  // Entry 0 is the most recent line. Only the first depth_r entries are live.
  line_t stack_r[TC_WAYS];
  line_t stack_nxt[TC_WAYS];
  depth_t depth_r;
  depth_t depth_nxt;
  logic lru_hit;
  depth_t lru_pos;
  logic lru_evict;

  always_comb begin
    lru_hit = 1'b0;
    lru_pos = '0;
    for (int k = 0; k < TC_WAYS; k++) begin
      if ((depth_t'(k) < depth_r) && (stack_r[k] == i_access_line)) begin
        lru_hit = 1'b1;
        lru_pos = depth_t'(k);
      end
    end
  end

  assign lru_evict = !lru_hit && (depth_r == depth_t'(TC_WAYS));

  always_comb begin
    stack_nxt = stack_r;
    depth_nxt = depth_r;

    // An access moves its line to the front
    if (access) begin
      for (int k = 1; k < TC_WAYS; k++) begin
        if (!lru_hit || (depth_t'(k) <= lru_pos)) begin
          stack_nxt[k] = stack_r[k-1];
        end
      end
      stack_nxt[0] = i_access_line;
      if (!lru_hit && !lru_evict) begin
        depth_nxt = depth_r + 1'b1;
      end
    end

    if (flash) begin
      depth_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      depth_r <= '0;
    end else begin
      depth_r <= depth_nxt;
    end
    stack_r <= stack_nxt;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The valid ways are the youngest, and the way of age k holds stack entry k,
  // so the set holds exactly the LRU stack in its order.
  logic state_ok;

  always_comb begin
    state_ok = depth_r <= depth_t'(TC_WAYS);

    // Every age is held by some way
    for (int k = 0; k < TC_WAYS; k++) begin
      logic held;
      held = 1'b0;
      for (int w = 0; w < TC_WAYS; w++) begin
        if (u_repl.age_r[SET][w] == tc_age_t'(k)) begin
          held = 1'b1;
        end
      end
      if (!held) begin
        state_ok = 1'b0;
      end
    end
    for (int w = 0; w < TC_WAYS; w++) begin
      tc_age_t age;
      age = u_repl.age_r[SET][w];
      if (valid_row[w] != (depth_t'(age) < depth_r)) begin
        state_ok = 1'b0;
      end
      if (valid_row[w] && (stack_r[age] != tag_r[w])) begin
        state_ok = 1'b0;
      end
      if (u_repl.owner_r[SET][w] != CTX) begin
        state_ok = 1'b0;
      end
      for (int v = w + 1; v < TC_WAYS; v++) begin
        if (u_repl.age_r[SET][v] == age) begin
          state_ok = 1'b0;
        end
        if ((depth_t'(v) < depth_r) && (stack_r[v] == stack_r[w])) begin
          state_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n && started_r) begin
      // Hits and misses
      if (access) begin
        a_hit_equal : assert (access_hit == lru_hit);
      end

      // Victims
      if (access && !access_hit) begin
        a_evict_equal : assert (valid_row[victim] == lru_evict);
        if (lru_evict) begin
          a_victim_equal : assert (tag_r[victim] == stack_r[TC_WAYS-1]);
        end
      end

      // Contents and order
      a_state_equal : assert (state_ok);
    end
  end

endmodule
