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
  // A miss is applied to the copy at its lookup, ahead of its fill. The
  // trace sections of the bench never overlap two accesses of one set.
  logic       access;
  logic       dut_hit;
  ctx_id_t    access_ctx;
  line_addr_t access_line;
  tc_set_t    access_set;

  assign access = (((saw_tc.u_lookup.s2_r.kind == OP_READ) && !saw_tc.u_lookup.cancel2) ||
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
  // Mirror of the replacement state
  // ---------------------------------------------------------------------------
  // The invariants of the proof relate the cache to a second copy that takes
  // the cache's own hits and installs as they reach the replacement state, as
  // the proof's copies do, and skips those of the preempting context while
  // the preemption lasts. Its extra misses count installs of the preempted
  // context that the mirror hits. An invalidate, or an access of a third
  // context during or after the preemption, ends the comparison until the
  // next reset.
  logic    mirror_valid  [TC_SETS] [TC_WAYS];
  key_t    mirror_key    [TC_SETS] [TC_WAYS];
  int      mirror_age    [TC_SETS] [TC_WAYS];
  int      mirror_extra  [TC_SETS];
  int      mirror_touch  [TC_SETS];
  key_t    mirror_seen   [TC_SETS] [      $];
  logic    event_valid;
  logic    event_install;
  key_t    event_key;
  tc_set_t event_set;
  logic    event_skip;
  logic    lost;
  logic    in_sync_r;
  logic    settle_r;
  tc_set_t settle_set_r;

  // Ways of each context's lines, youngest first, in the cache and in the
  // mirror, kept as the proof keeps them. An access moves its way to the
  // front, and an install over another context's line drops that context's
  // last entry.
  int      dut_stack     [TC_SETS] [NUM_CTX] [$];
  int      mirror_stack  [TC_SETS] [NUM_CTX] [$];
  int      dut_pos;
  int      dut_depth;
  logic    lemma_ok;
  logic    lemma_ok_r;

  assign event_valid = saw_tc.u_lookup.u_repl.i_access;
  assign event_install = saw_tc.u_lookup.install;
  assign event_key = '{
          ctx: saw_tc.u_lookup.s2_r.ctx,
          line: line_addr_t'(saw_tc.u_lookup.s2_r.line)
      };
  assign event_set = saw_tc.u_lookup.set2;
  assign event_skip = i_preempt && (event_key.ctx == i_preempt_ctx);

  assign lost = saw_tc.u_lookup.u_repl.i_flash || saw_tc.u_lookup.u_repl.i_inval ||
      (event_valid && i_preempt && (event_key.ctx != i_preempt_ctx)) ||
      (event_valid && i_resume && (event_key.ctx != i_resume_ctx));

  // An access of a held line of the same context moves its entry, found by
  // way, and any other access pushes a new entry
  function automatic void stack_update(ref int stack[NUM_CTX][$], input ctx_id_t ctx, input int way,
                                       input logic held, input ctx_id_t owner);
    if (held && (owner != ctx) && (stack[owner].size() != 0)) begin
      void'(stack[owner].pop_back());
    end
    if (held && (owner == ctx)) begin
      for (int i = 0; i < stack[ctx].size(); i++) begin
        if (stack[ctx][i] == way) begin
          stack[ctx].delete(i);
          break;
        end
      end
    end
    stack[ctx].push_front(way);
  endfunction

  function automatic int stack_find(input int stack[$], input int way);
    for (int i = 0; i < stack.size(); i++) begin
      if (stack[i] == way) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic logic last_entry(input int stack[$], input int way);
    return (stack.size() != 0) && (stack[stack.size()-1] == way);
  endfunction

  function automatic int mirror_victim(input tc_set_t set, input ctx_id_t ctx);
    int best;
    int best_key;
    best     = 0;
    best_key = -1;
    for (int w = 0; w < TC_WAYS; w++) begin
      int key;
      if (!mirror_valid[set][w]) begin
        return w;
      end
      key = mirror_age[set][w] + ((mirror_key[set][w].ctx != ctx) ? TC_WAYS : 0);
      if (key > best_key) begin
        best     = w;
        best_key = key;
      end
    end
    return best;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < TC_SETS; s++) begin
        for (int w = 0; w < TC_WAYS; w++) begin
          mirror_valid[s][w] = 1'b0;
          mirror_age[s][w]   = w;
        end
        mirror_extra[s] = 0;
        mirror_touch[s] = 0;
        mirror_seen[s].delete();
        for (int c = 0; c < NUM_CTX; c++) begin
          dut_stack[s][c].delete();
          mirror_stack[s][c].delete();
        end
      end
      in_sync_r    <= 1'b1;
      lemma_ok_r   <= 1'b1;
      settle_r     <= 1'b0;
      settle_set_r <= '0;
    end else begin
      if (event_valid && event_skip) begin
        logic known;
        known = 1'b0;
        for (int n = 0; n < mirror_seen[event_set].size(); n++) begin
          if (mirror_seen[event_set][n] == event_key) begin
            known = 1'b1;
          end
        end
        if (!known) begin
          mirror_seen[event_set].push_back(event_key);
          mirror_touch[event_set]++;
        end
      end
      lemma_ok = 1'b1;
      if (event_valid) begin
        int      way;
        ctx_id_t owner;
        logic    held;
        way       = int'(saw_tc.u_lookup.u_repl.i_access_way);
        owner     = saw_tc.u_lookup.u_repl.owner_r[event_set][way];
        held      = saw_tc.u_lookup.u_repl.valid_r[event_set][way];
        dut_pos   = stack_find(dut_stack[event_set][event_key.ctx], way);
        dut_depth = dut_stack[event_set][event_key.ctx].size();
        if (event_install && held && !last_entry(dut_stack[event_set][owner], way)) begin
          lemma_ok = 1'b0;
        end
        stack_update(dut_stack[event_set], event_key.ctx, way, held, owner);
      end
      if (event_valid && !event_skip) begin
        logic hit;
        int   way;
        hit = 1'b0;
        way = 0;
        for (int w = 0; w < TC_WAYS; w++) begin
          if (mirror_valid[event_set][w] && (mirror_key[event_set][w] == event_key)) begin
            hit = 1'b1;
            way = w;
          end
        end
        if (!hit) begin
          way = mirror_victim(event_set, event_key.ctx);
        end
        if (!hit && mirror_valid[event_set][way] && !last_entry(
                mirror_stack[event_set][mirror_key[event_set][way].ctx], way
            )) begin
          lemma_ok = 1'b0;
        end

        // A hit of the resumed context in the cache is a hit at the same
        // stack position in the mirror, and a line that only the mirror
        // holds lies beyond the cache's stack
        if (i_resume && (event_key.ctx == i_resume_ctx)) begin
          int mirror_pos;
          mirror_pos = stack_find(mirror_stack[event_set][event_key.ctx], way);
          if (!event_install && (!hit || (mirror_pos != dut_pos))) begin
            lemma_ok = 1'b0;
          end
          if (event_install && hit && (mirror_pos < dut_depth)) begin
            lemma_ok = 1'b0;
          end
        end
        stack_update(mirror_stack[event_set], event_key.ctx, way, mirror_valid[event_set][way],
                     mirror_key[event_set][way].ctx);
        if (!hit) begin
          mirror_valid[event_set][way] = 1'b1;
          mirror_key[event_set][way]   = event_key;
        end
        for (int w = 0; w < TC_WAYS; w++) begin
          if (mirror_age[event_set][w] < mirror_age[event_set][way]) begin
            mirror_age[event_set][w]++;
          end
        end
        mirror_age[event_set][way] = 0;
        if (i_resume) begin
          mirror_extra[event_set] += int'(event_install) - int'(!hit);
        end
      end
      in_sync_r    <= in_sync_r && !lost;
      lemma_ok_r   <= lemma_ok;
      settle_r     <= event_valid;
      settle_set_r <= event_set;
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants of the proof
  // ---------------------------------------------------------------------------
  // The stack of every context lists its lines in age order, in the cache and
  // in the mirror. For a context other than the preempting one the cache's
  // stack is a prefix of the mirror's. The lines missing from the cache
  // number no more than the lines touched, and after the resumption the extra
  // misses shrink that gap.
  function automatic tag_entry_t tag_at(input tc_set_t set, input int way);
    case (way)
      0:       return saw_tc.u_lookup.g_tag[0].u_tag.mem_r[set];
      1:       return saw_tc.u_lookup.g_tag[1].u_tag.mem_r[set];
      2:       return saw_tc.u_lookup.g_tag[2].u_tag.mem_r[set];
      3:       return saw_tc.u_lookup.g_tag[3].u_tag.mem_r[set];
      4:       return saw_tc.u_lookup.g_tag[4].u_tag.mem_r[set];
      5:       return saw_tc.u_lookup.g_tag[5].u_tag.mem_r[set];
      6:       return saw_tc.u_lookup.g_tag[6].u_tag.mem_r[set];
      default: return saw_tc.u_lookup.g_tag[7].u_tag.mem_r[set];
    endcase
  endfunction

  function automatic tag_entry_t key_tag(input key_t key);
    return '{ctx: key.ctx, tag: key.line[$bits(line_addr_t)-1:TC_SET_W]};
  endfunction

  function automatic tag_entry_t mirror_tag(input tc_set_t set, input tc_way_t way);
    return key_tag(mirror_key[set][way]);
  endfunction

  logic check;
  logic phase_before;
  logic consistent_ok;
  logic stack_ok;
  logic order_ok;
  logic same_ok;
  logic prefix_ok;
  logic touched_ok;
  logic gap_ok;
  int   gap_now;
  int   extra_set;
  int   touched_set;

  assign check = i_rst_n && in_sync_r && settle_r;
  assign phase_before = !i_preempt && !i_resume;

  always_comb begin
    tc_set_t    set;
    logic       dut_valid    [TC_WAYS];
    tag_entry_t dut_tag      [TC_WAYS];
    int         dut_age      [TC_WAYS];
    int         dut_count;
    int         mirror_count;
    logic       other_left;
    logic       present;

    set           = settle_set_r;
    dut_count     = 0;
    mirror_count  = 0;
    consistent_ok = 1'b1;
    stack_ok      = 1'b1;
    order_ok      = 1'b1;
    same_ok       = 1'b1;
    prefix_ok     = 1'b1;
    touched_ok    = 1'b1;
    gap_ok        = 1'b1;
    gap_now       = 0;
    extra_set     = mirror_extra[set];
    touched_set   = mirror_touch[set];
    other_left    = 1'b0;
    present       = 1'b0;

    for (int w = 0; w < TC_WAYS; w++) begin
      dut_valid[w] = saw_tc.u_lookup.u_repl.valid_r[set][w];
      dut_tag[w]   = tag_at(set, w);
      dut_age[w]   = int'(saw_tc.u_lookup.u_repl.age_r[set][w]);
      if (dut_valid[w] && (dut_tag[w].ctx != i_preempt_ctx)) begin
        other_left = 1'b1;
      end
    end

    // Ages a permutation, owners in the tags, one way per tag
    for (int w = 0; w < TC_WAYS; w++) begin
      if (dut_valid[w] && (saw_tc.u_lookup.u_repl.owner_r[set][w] != dut_tag[w].ctx)) begin
        consistent_ok = 1'b0;
      end
      for (int v = w + 1; v < TC_WAYS; v++) begin
        if (dut_age[v] == dut_age[w]) begin
          consistent_ok = 1'b0;
        end
        if (dut_valid[v] && dut_valid[w] && (dut_tag[v] == dut_tag[w])) begin
          consistent_ok = 1'b0;
        end
      end
    end

    // Equal before the preemption
    for (int w = 0; w < TC_WAYS; w++) begin
      if ((dut_valid[w] != mirror_valid[set][w]) || (dut_age[w] != mirror_age[set][w]) ||
          (dut_valid[w] && (dut_tag[w] != mirror_tag(
              set, tc_way_t'(w)
          )))) begin
        same_ok = 1'b0;
      end
    end

    // Stacks of every context against the lines and ages of the set
    for (int c = 0; c < NUM_CTX; c++) begin
      dut_count    = 0;
      mirror_count = 0;
      for (int w = 0; w < TC_WAYS; w++) begin
        dut_count += int'(dut_valid[w] && (dut_tag[w].ctx == ctx_id_t'(c)));
        mirror_count += int'(mirror_valid[set][w] && (mirror_key[set][w].ctx == ctx_id_t'(c)));
      end
      if ((dut_stack[set][c].size() != dut_count) ||
          (mirror_stack[set][c].size() != mirror_count)) begin
        stack_ok = 1'b0;
      end
      for (int i = 0; i < dut_stack[set][c].size(); i++) begin
        int way;
        way = dut_stack[set][c][i];
        if (!dut_valid[way] || (dut_tag[way].ctx != ctx_id_t'(c))) begin
          stack_ok = 1'b0;
        end
        if ((i > 0) && (dut_age[dut_stack[set][c][i-1]] >= dut_age[way])) begin
          order_ok = 1'b0;
        end
      end
      for (int i = 0; i < mirror_stack[set][c].size(); i++) begin
        int way;
        way = mirror_stack[set][c][i];
        if (!mirror_valid[set][way] || (mirror_key[set][way].ctx != ctx_id_t'(c))) begin
          stack_ok = 1'b0;
        end
        if ((i > 0) && (mirror_age[set][mirror_stack[set][c][i-1]] >= mirror_age[set][way])) begin
          order_ok = 1'b0;
        end
      end
    end

    // Prefix and gap of every context that the preemption can cost lines
    for (int c = 0; c < NUM_CTX; c++) begin
      logic watched;
      watched = i_preempt ? (ctx_id_t'(c) != i_preempt_ctx) : (ctx_id_t'(c) == i_resume_ctx);
      if (watched && !phase_before) begin
        dut_count    = dut_stack[set][c].size();
        mirror_count = mirror_stack[set][c].size();
        if (dut_count > mirror_count) begin
          prefix_ok = 1'b0;
        end else begin
          for (int i = 0; i < dut_count; i++) begin
            if (dut_tag[dut_stack[set][c][i]] != mirror_tag(
                    set, tc_way_t'(mirror_stack[set][c][i])
                )) begin
              prefix_ok = 1'b0;
            end
          end
        end
        if (mirror_count - dut_count > gap_now) begin
          gap_now = mirror_count - dut_count;
        end
      end
    end

    // A touched line is gone from the cache only once no other line is left
    if (i_preempt) begin
      for (int n = 0; n < mirror_seen[set].size(); n++) begin
        present = 1'b0;
        for (int w = 0; w < TC_WAYS; w++) begin
          if (dut_valid[w] && (dut_tag[w] == key_tag(mirror_seen[set][n]))) begin
            present = 1'b1;
          end
        end
        if (!present && other_left) begin
          touched_ok = 1'b0;
        end
      end
      gap_ok = gap_now <= touched_set;
    end else if (i_resume) begin
      gap_ok = (extra_set >= 0) && (extra_set + gap_now <= touched_set);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_extra_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counted |-> extra_now <= touched_now);

  a_resume_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_preempt && i_resume));

  a_copy_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settle_r |-> consistent_ok);

  a_same_before :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check && phase_before |-> same_ok);

  a_stack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check |-> stack_ok);

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check |-> order_ok);

  a_lemma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check |-> lemma_ok_r);

  a_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check && !phase_before |-> prefix_ok);

  a_touched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check && i_preempt |-> touched_ok);

  a_gap_preempt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check && i_preempt |-> gap_ok);

  a_gap_after :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check && i_resume |-> gap_ok);

  // Checks made, read by the bench at the end
  int unsigned checks = 0;
  int unsigned extra_checks = 0;
  int unsigned before_checks = 0;
  int unsigned preempt_checks = 0;
  int unsigned after_checks = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && counted) begin
      checks++;
      extra_checks += int'(extra_now > 0);
    end
    if (check) begin
      before_checks += int'(phase_before);
      preempt_checks += int'(i_preempt);
      after_checks += int'(i_resume);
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
