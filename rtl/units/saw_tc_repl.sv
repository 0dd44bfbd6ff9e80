// =============================================================================
// saw_tc_repl.sv : Selfish-LRU ages, owners and valid bits
// =============================================================================

module saw_tc_repl
  import saw_pkg::*;
  import saw_tc_pkg::*;
#(
    parameter int unsigned SETS = TC_SETS
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  tc_set_t                  i_set,
    input  ctx_id_t                  i_req_ctx,
    output logic     [  TC_WAYS-1:0] o_valid_row,
    output tc_way_t                  o_victim,
    input  logic                     i_access,
    input  logic                     i_install,
    input  tc_way_t                  i_access_way,
    input  ctx_id_t                  i_access_ctx,
    input  logic                     i_inval,
    input  tc_way_t                  i_inval_way,
    input  logic                     i_flash,
    input  logic                     i_flash_site_mode,
    input  ctx_id_t                  i_flash_ctx,
    input  site_id_t                 i_flash_site,
    output logic     [NUM_SITES-1:0] o_site_used
);

  // Victim key {invalid, foreign owner, age}. Every valid key has a clear top
  // bit, so any invalid way outranks all valid ways.
  localparam int unsigned KEY_W = AGE_W + 2;

  typedef logic [KEY_W-1:0] key_t;

  logic    [TC_WAYS-1:0] valid_r     [   SETS];
  ctx_id_t [TC_WAYS-1:0] owner_r     [   SETS];
  tc_age_t [TC_WAYS-1:0] age_r       [   SETS];
  logic    [TC_WAYS-1:0] valid_nxt   [   SETS];

  ctx_id_t [TC_WAYS-1:0] owner_row;
  tc_age_t [TC_WAYS-1:0] age_row;
  tc_age_t [TC_WAYS-1:0] age_row_nxt;
  key_t                  node_key    [TC_WAYS];
  tc_way_t               node_way    [TC_WAYS];

  function automatic logic flash_hit(input ctx_id_t owner);
    if (i_flash_site_mode) begin
      return ctx_site(owner) == i_flash_site;
    end
    return owner == i_flash_ctx;
  endfunction

  // ---------------------------------------------------------------------------
  // Row of the set under decision
  // ---------------------------------------------------------------------------
  assign o_valid_row = valid_r[i_set];
  assign owner_row   = owner_r[i_set];
  assign age_row     = age_r[i_set];

  // ---------------------------------------------------------------------------
  // Victim choice
  // ---------------------------------------------------------------------------
  // Selfish-LRU after "Selfish-LRU: Preemption-Aware Caching for
  // Predictability and Performance", section III-B: the ownership bit ranks
  // lines of other contexts above every line of the requester. The pairwise
  // tree keeps the left way on equal keys, so ties go to the lower index.
  always_comb begin
    for (int w = 0; w < TC_WAYS; w++) begin
      if (o_valid_row[w]) begin
        node_key[w] = {1'b0, owner_row[w] != i_req_ctx, age_row[w]};
      end else begin
        node_key[w] = {1'b1, {(KEY_W - 1) {1'b0}}};
      end
      node_way[w] = tc_way_t'(w);
    end

    for (int span = 1; span < TC_WAYS; span = span * 2) begin
      for (int w = 0; w + span < TC_WAYS; w = w + 2 * span) begin
        if (node_key[w+span] > node_key[w]) begin
          node_key[w] = node_key[w+span];
          node_way[w] = node_way[w+span];
        end
      end
    end
  end

  assign o_victim = node_way[0];

  // ---------------------------------------------------------------------------
  // Access ageing
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int w = 0; w < TC_WAYS; w++) begin
      if (tc_way_t'(w) == i_access_way) begin
        age_row_nxt[w] = '0;
      end else if (age_row[w] < age_row[i_access_way]) begin
        age_row_nxt[w] = age_row[w] + 1'b1;
      end else begin
        age_row_nxt[w] = age_row[w];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Valid bits
  // ---------------------------------------------------------------------------
  // A flash invalidate in the same cycle as an install sees the new owner, so
  // the install is ordered first.
  always_comb begin
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < TC_WAYS; w++) begin
        logic    line_valid;
        ctx_id_t line_owner;
        logic    accessed;

        accessed   = i_access && (tc_set_t'(s) == i_set) && (tc_way_t'(w) == i_access_way);
        line_owner = (accessed && i_install) ? i_access_ctx : owner_r[s][w];
        line_valid = valid_r[s][w] || accessed;
        if (i_inval && (tc_set_t'(s) == i_set) && (tc_way_t'(w) == i_inval_way)) begin
          line_valid = 1'b0;
        end
        if (i_flash && flash_hit(line_owner)) begin
          line_valid = 1'b0;
        end
        valid_nxt[s][w] = line_valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SETS; s++) begin
        valid_r[s] <= '0;
        owner_r[s] <= '0;
        for (int w = 0; w < TC_WAYS; w++) begin
          age_r[s][w] <= tc_age_t'(w);
        end
      end
    end else begin
      for (int s = 0; s < SETS; s++) begin
        valid_r[s] <= valid_nxt[s];
      end
      if (i_access) begin
        age_r[i_set] <= age_row_nxt;
      end
      if (i_access && i_install) begin
        owner_r[i_set][i_access_way] <= i_access_ctx;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lines held per site
  // ---------------------------------------------------------------------------
  // Each site's flag is one OR over its own lines. Setting the flag line by
  // line in a loop elaborates to a chain of 1,024 multiplexers, which stalls
  // the logic optimization of ABC.
  for (genvar p = 0; p < NUM_SITES; p++) begin : g_site_used
    logic [SETS*TC_WAYS-1:0] held;

    always_comb begin
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < TC_WAYS; w++) begin
          held[s*TC_WAYS+w] = valid_r[s][w] && (ctx_site(owner_r[s][w]) == site_id_t'(p));
        end
      end
    end

    assign o_site_used[p] = |held;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic     ages_ok;
  logic     requester_only;
  tc_way_t  lru_victim;
  logic     flash_left;
  logic     flash_mode_r;
  ctx_id_t  flash_ctx_r;
  site_id_t flash_site_r;

  always_comb begin
    ages_ok = 1'b1;
    for (int s = 0; s < SETS; s++) begin
      logic [TC_WAYS-1:0] seen;
      seen = '0;
      for (int w = 0; w < TC_WAYS; w++) begin
        seen[age_r[s][w]] = 1'b1;
      end
      if (seen != '1) begin
        ages_ok = 1'b0;
      end
    end
  end

  // Plain LRU on the same ages: the first invalid way, else the oldest
  always_comb begin
    logic found;
    found          = 1'b0;
    lru_victim     = '0;
    requester_only = 1'b1;
    for (int w = 0; w < TC_WAYS; w++) begin
      if (o_valid_row[w] && (owner_row[w] != i_req_ctx)) begin
        requester_only = 1'b0;
      end
      if (!o_valid_row[w] && !found) begin
        found      = 1'b1;
        lru_victim = tc_way_t'(w);
      end
    end
    if (!found) begin
      for (int w = 0; w < TC_WAYS; w++) begin
        if (age_row[w] == tc_age_t'(TC_WAYS - 1)) begin
          lru_victim = tc_way_t'(w);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    flash_mode_r <= i_flash_site_mode;
    flash_ctx_r  <= i_flash_ctx;
    flash_site_r <= i_flash_site;
  end

  always_comb begin
    flash_left = 1'b0;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < TC_WAYS; w++) begin
        if (valid_r[s][w] && (flash_mode_r ? (ctx_site(
                owner_r[s][w]
            ) == flash_site_r) : (owner_r[s][w] == flash_ctx_r))) begin
          flash_left = 1'b1;
        end
      end
    end
  end

  a_age_permutation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ages_ok);

  a_lru_when_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) requester_only |-> o_victim == lru_victim);

  a_flash_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flash |=> !flash_left);

  a_one_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_access && i_inval));

  a_hit_own_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_access && !i_install |-> o_valid_row[i_access_way]
                   && owner_row[i_access_way] == i_access_ctx);

  a_install_victim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_access && i_install |-> i_access_way == o_victim);
`endif

endmodule
