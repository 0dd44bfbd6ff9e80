// =============================================================================
// tb_tc_preempt.sv : preemption bound against a copy without the preemption
// =============================================================================

module tb_tc_preempt
  import saw_pkg::*;
  import saw_tc_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_preempt,
    input ctx_id_t i_preempt_ctx,
    input logic    i_resume,
    input ctx_id_t i_resume_ctx
);

  typedef struct packed {
    ctx_id_t    ctx;
    line_addr_t line;
  } key_t;

  // ---------------------------------------------------------------------------
  // Accesses seen by the cache
  // ---------------------------------------------------------------------------
  // The bench never overlaps two accesses of one set, so a miss can be
  // applied to the copy at once, ahead of its fill.
  logic       access;
  logic       dut_hit;
  ctx_id_t    access_ctx;
  line_addr_t access_line;
  tc_set_t    access_set;

  assign access = ((saw_tc.u_lookup.s2_r.kind == OP_READ) ||
                   (saw_tc.u_lookup.s2_r.kind == OP_TOUCH)) && !saw_tc.u_lookup.abort2 &&
      !saw_tc.u_lookup.o_touch_retry;
  assign dut_hit = saw_tc.u_lookup.hit;
  assign access_ctx = saw_tc.u_lookup.s2_r.ctx;
  assign access_line = line_addr_t'(saw_tc.u_lookup.s2_r.line);
  assign access_set = saw_tc.u_lookup.set2;

  // ---------------------------------------------------------------------------
  // Copy without the preemption
  // ---------------------------------------------------------------------------
  // Selfish-LRU over the same sets, which skips the preempting context's
  // accesses while the preemption lasts.
  logic copy_valid  [TC_SETS] [TC_WAYS];
  key_t copy_key    [TC_SETS] [TC_WAYS];
  int   copy_age    [TC_SETS] [TC_WAYS];
  logic copy_hit;
  logic skip;
  int   extra       [TC_SETS];
  int   touched     [TC_SETS];
  bit   seen        [  key_t];
  logic counted;
  int   extra_now;
  int   touched_now;

  assign skip = i_preempt && (access_ctx == i_preempt_ctx);

  always @(posedge i_clk) begin
    counted = 1'b0;
    if (!i_rst_n) begin
      for (int s = 0; s < TC_SETS; s++) begin
        for (int w = 0; w < TC_WAYS; w++) begin
          copy_valid[s][w] = 1'b0;
          copy_age[s][w]   = w;
        end
        extra[s]   = 0;
        touched[s] = 0;
      end
      seen.delete();
    end else if (access) begin
      key_t key;
      int   way;
      key = '{ctx: access_ctx, line: access_line};
      if (skip && !seen.exists(key)) begin
        seen[key] = 1'b1;
        touched[access_set]++;
      end
      if (!skip) begin
        copy_hit = 1'b0;
        way      = 0;
        for (int w = 0; w < TC_WAYS; w++) begin
          if (copy_valid[access_set][w] && (copy_key[access_set][w] == key)) begin
            copy_hit = 1'b1;
            way      = w;
          end
        end
        if (!copy_hit) begin
          way = victim(access_set, access_ctx);
          copy_valid[access_set][way] = 1'b1;
          copy_key[access_set][way] = key;
        end
        for (int w = 0; w < TC_WAYS; w++) begin
          if (copy_age[access_set][w] < copy_age[access_set][way]) begin
            copy_age[access_set][w]++;
          end
        end
        copy_age[access_set][way] = 0;
        if (i_resume && (access_ctx == i_resume_ctx)) begin
          extra[access_set] += int'(!dut_hit) - int'(!copy_hit);
          counted     = 1'b1;
          extra_now   = extra[access_set];
          touched_now = touched[access_set];
        end
      end
    end
  end

  function automatic int victim(input tc_set_t set, input ctx_id_t ctx);
    int best;
    int best_key;
    best     = 0;
    best_key = -1;
    for (int w = 0; w < TC_WAYS; w++) begin
      int key;
      if (!copy_valid[set][w]) begin
        return w;
      end
      key = copy_age[set][w] + ((copy_key[set][w].ctx != ctx) ? TC_WAYS : 0);
      if (key > best_key) begin
        best     = w;
        best_key = key;
      end
    end
    return best;
  endfunction

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_extra_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counted |-> extra_now <= touched_now);

  a_resume_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_preempt && i_resume));

  // Checks made and checks with an extra miss, read by the bench at the end
  int unsigned checks = 0;
  int unsigned extra_checks = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && counted) begin
      checks++;
      extra_checks += int'(extra_now > 0);
    end
  end

endmodule

bind saw_tc tb_tc_preempt u_preempt (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_preempt    (tb_tc.preempt_on),
    .i_preempt_ctx(tb_tc.preempt_ctx),
    .i_resume     (tb_tc.resume_on),
    .i_resume_ctx (tb_tc.resume_ctx)
);
