// =============================================================================
// saw_fv_tc_owner.sv : line ownership and invalidate completion
// =============================================================================

module saw_fv_tc_owner
  import saw_pkg::*;
  import saw_tc_pkg::*;
#(
    parameter int unsigned LINE_W = 3,
    parameter int unsigned SETS   = 2
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_access,
    input logic     [$clog2(SETS)-1:0] i_set,
    input ctx_id_t                     i_ctx,
    input logic     [      LINE_W-1:0] i_line,
    input logic                        i_inval,
    input logic                        i_flash,
    input logic                        i_flash_site_mode,
    input ctx_id_t                     i_flash_ctx,
    input site_id_t                    i_flash_site
);

  localparam int unsigned SET_IDX_W = $clog2(SETS);

  typedef struct packed {
    ctx_id_t           ctx;
    logic [LINE_W-1:0] line;
  } line_tag_t;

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
  // Replacement state
  // ---------------------------------------------------------------------------
  tc_set_t                   set;
  logic      [  TC_WAYS-1:0] valid_row;
  tc_way_t                   victim;
  logic                      access;
  tc_way_t                   access_way;
  logic                      inval;
  logic                      flash;
  logic      [NUM_SITES-1:0] site_used;
  line_tag_t                 request;
  line_tag_t                 tag_r      [SETS][TC_WAYS];
  logic                      hit;
  tc_way_t                   hit_way;

  assign set     = tc_set_t'(i_set);
  assign request = '{ctx: i_ctx, line: i_line};

  always_comb begin
    hit     = 1'b0;
    hit_way = '0;
    for (int w = 0; w < TC_WAYS; w++) begin
      if (valid_row[w] && (tag_r[i_set][w] == request)) begin
        hit     = 1'b1;
        hit_way = tc_way_t'(w);
      end
    end
  end

  // An access that misses installs the line at the victim. An invalidate
  // probes for the line and drops it when found.
  assign access     = i_rst_n && i_access;
  assign access_way = hit ? hit_way : victim;
  assign inval      = i_rst_n && i_inval && !i_access && hit;
  assign flash      = i_rst_n && i_flash;

  saw_tc_repl #(
      .SETS(SETS)
  ) u_repl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_set            (set),
      .i_req_ctx        (i_ctx),
      .o_valid_row      (valid_row),
      .o_victim         (victim),
      .i_access         (access),
      .i_install        (access && !hit),
      .i_access_way     (access_way),
      .i_access_ctx     (i_ctx),
      .i_inval          (inval),
      .i_inval_way      (hit_way),
      .i_flash          (flash),
      .i_flash_site_mode(i_flash_site_mode),
      .i_flash_ctx      (i_flash_ctx),
      .i_flash_site     (i_flash_site),
      .o_site_used      (site_used)
  );

  always_ff @(posedge i_clk) begin
    if (access && !hit) begin
      tag_r[i_set][victim] <= request;
    end
  end

  // ---------------------------------------------------------------------------
  // Ownership model
  // ---------------------------------------------------------------------------
  // A line belongs to the context that brought it in, and a hit leaves the
  // owner alone. An install in the same cycle as a flash invalidate is
  // ordered before it.
  logic                    model_valid_r  [SETS][TC_WAYS];
  ctx_id_t                 model_owner_r  [SETS][TC_WAYS];
  logic    [NUM_SITES-1:0] site_flushed_r;
  logic    [  NUM_CTX-1:0] ctx_flushed_r;

  function automatic logic flash_hits(input ctx_id_t owner);
    if (i_flash_site_mode) begin
      return ctx_site(owner) == i_flash_site;
    end
    return owner == i_flash_ctx;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < TC_WAYS; w++) begin
          model_valid_r[s][w] <= 1'b0;
          model_owner_r[s][w] <= '0;
        end
      end
      site_flushed_r <= '0;
      ctx_flushed_r  <= '0;
    end else begin
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < TC_WAYS; w++) begin
          logic    line_valid;
          ctx_id_t line_owner;
          line_valid = model_valid_r[s][w];
          line_owner = model_owner_r[s][w];
          if (access && !hit && (i_set == SET_IDX_W'(s)) && (victim == tc_way_t'(w))) begin
            line_valid = 1'b1;
            line_owner = i_ctx;
          end
          if (inval && (i_set == SET_IDX_W'(s)) && (hit_way == tc_way_t'(w))) begin
            line_valid = 1'b0;
          end
          if (flash && flash_hits(line_owner)) begin
            line_valid = 1'b0;
          end
          model_valid_r[s][w] <= line_valid;
          model_owner_r[s][w] <= line_owner;
        end
      end

      // Completed invalidates, until the next access of the site or context
      for (int c = 0; c < NUM_CTX; c++) begin
        if (access && (i_ctx == ctx_id_t'(c))) begin
          ctx_flushed_r[c] <= 1'b0;
        end
        if (flash && !i_flash_site_mode && (i_flash_ctx == ctx_id_t'(c))) begin
          ctx_flushed_r[c] <= 1'b1;
        end
      end
      for (int s = 0; s < NUM_SITES; s++) begin
        if (access && (ctx_site(i_ctx) == site_id_t'(s))) begin
          site_flushed_r[s] <= 1'b0;
        end
        if (flash && i_flash_site_mode && (i_flash_site == site_id_t'(s))) begin
          site_flushed_r[s] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic owner_ok;
  logic unique_ok;
  logic flushed_ok;

  always_comb begin
    owner_ok   = 1'b1;
    unique_ok  = 1'b1;
    flushed_ok = 1'b1;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < TC_WAYS; w++) begin
        logic    line_valid;
        ctx_id_t line_owner;
        line_valid = u_repl.valid_r[s][w];
        line_owner = u_repl.owner_r[s][w];

        // One owner, the context that brought the line in and that its tag
        // names
        if (line_valid != model_valid_r[s][w]) begin
          owner_ok = 1'b0;
        end
        if (line_valid && ((line_owner != model_owner_r[s][w]) ||
                           (line_owner != tag_r[s][w].ctx))) begin
          owner_ok = 1'b0;
        end

        // No line of a context or site whose invalidate has completed
        if (line_valid && (site_flushed_r[ctx_site(line_owner)] || ctx_flushed_r[line_owner])) begin
          flushed_ok = 1'b0;
        end

        // One way per line and owner
        for (int v = w + 1; v < TC_WAYS; v++) begin
          if (line_valid && u_repl.valid_r[s][v] && (tag_r[s][v] == tag_r[s][w])) begin
            unique_ok = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n && started_r) begin
      a_one_owner : assert (owner_ok);
      if (access && hit) begin
        a_hit_own : assert (u_repl.owner_r[set][hit_way] == i_ctx);
      end
      a_unique_tag : assert (unique_ok);
      a_flushed_clean : assert (flushed_ok);
    end
  end

endmodule
