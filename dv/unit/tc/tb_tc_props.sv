// =============================================================================
// tb_tc_props.sv : cache proof properties as concurrent SVA
// =============================================================================

module tb_tc_props
  import saw_pkg::*;
  import saw_tc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n
);

  // ---------------------------------------------------------------------------
  // Installed set
  // ---------------------------------------------------------------------------
  // Tags change only at an install, so the set written last cycle is the only
  // one whose uniqueness and owners can have changed.
  logic    install_r;
  tc_set_t install_set_r;
  logic    change_r;
  tc_set_t change_set_r;
  logic    unique_ok;
  logic    owner_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      install_r     <= 1'b0;
      install_set_r <= '0;
      change_r      <= 1'b0;
      change_set_r  <= '0;
    end else begin
      install_r     <= saw_tc.u_lookup.install;
      install_set_r <= saw_tc.u_lookup.set2;
      change_r      <= saw_tc.u_lookup.u_repl.i_access || saw_tc.u_lookup.u_repl.i_inval;
      change_set_r  <= saw_tc.u_lookup.set2;
    end
  end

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

  function automatic tag_entry_t line_tag(input line_addr_t line, input ctx_id_t ctx);
    return '{ctx: ctx, tag: line[$bits(line_addr_t)-1:TC_SET_W]};
  endfunction

  always_comb begin
    unique_ok = 1'b1;
    owner_ok  = 1'b1;
    for (int w = 0; w < TC_WAYS; w++) begin
      if (saw_tc.u_lookup.u_repl.valid_r[install_set_r][w]) begin
        if (saw_tc.u_lookup.u_repl.owner_r[install_set_r][w] != tag_at(install_set_r, w).ctx) begin
          owner_ok = 1'b0;
        end
        for (int v = w + 1; v < TC_WAYS; v++) begin
          if (saw_tc.u_lookup.u_repl.valid_r[install_set_r][v] && (tag_at(
                  install_set_r, v
              ) == tag_at(
                  install_set_r, w
              ))) begin
            unique_ok = 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completed invalidates
  // ---------------------------------------------------------------------------
  // A context is gone from its invalidate, or its site's, until a read of it
  // enters the lookup or a touch of it is accepted.
  logic      [NUM_CTX-1:0] gone_r;
  ctx_mask_t               lines_held;
  ctx_mask_t               requests_held;
  logic                    touch_accept;

  assign touch_accept = saw_tc.i_maint_valid && saw_tc.o_maint_ready &&
      (saw_tc.i_maint.op == TCM_TOUCH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gone_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (saw_tc.flash && saw_tc.flash_mask[c]) begin
          gone_r[c] <= 1'b1;
        end else if (((saw_tc.op.kind == OP_READ) && (saw_tc.op.ctx == ctx_id_t'(c))) ||
                     (touch_accept && (saw_tc.i_maint.ctx == ctx_id_t'(c)))) begin
          gone_r[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    lines_held    = '0;
    requests_held = '0;
    if (gone_r != '0) begin
      for (int s = 0; s < TC_SETS; s++) begin
        for (int w = 0; w < TC_WAYS; w++) begin
          if (saw_tc.u_lookup.u_repl.valid_r[s][w]) begin
            lines_held[saw_tc.u_lookup.u_repl.owner_r[s][w]] = 1'b1;
          end
        end
      end
      for (int m = 0; m < TC_MSHRS; m++) begin
        if ((saw_tc.u_mshr.state_r[m] != MSHR_FREE) && saw_tc.u_mshr.want_r[m]) begin
          requests_held[saw_tc.u_mshr.ctx_r[m]] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line owners
  // ---------------------------------------------------------------------------
  // A line belongs to the context that brought it in, and a hit leaves the
  // owner alone. An install in the same cycle as a flash invalidate is
  // ordered before it.
  logic    model_valid  [TC_SETS][TC_WAYS];
  ctx_id_t model_owner  [TC_SETS][TC_WAYS];
  logic    flash_r;
  logic    model_ok;
  logic    hit_access;
  logic    hit_ok;

  function automatic logic flash_hits(input ctx_id_t owner);
    if (saw_tc.u_lookup.u_repl.i_flash_site_mode) begin
      return ctx_site(owner) == saw_tc.u_lookup.u_repl.i_flash_site;
    end
    return owner == saw_tc.u_lookup.u_repl.i_flash_ctx;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < TC_SETS; s++) begin
        for (int w = 0; w < TC_WAYS; w++) begin
          model_valid[s][w] = 1'b0;
          model_owner[s][w] = '0;
        end
      end
      flash_r <= 1'b0;
    end else begin
      if (saw_tc.u_lookup.install) begin
        model_valid[saw_tc.u_lookup.set2][saw_tc.u_lookup.victim] = 1'b1;
        model_owner[saw_tc.u_lookup.set2][saw_tc.u_lookup.victim] = saw_tc.u_lookup.s2_r.ctx;
      end
      if (saw_tc.u_lookup.u_repl.i_inval) begin
        model_valid[saw_tc.u_lookup.set2][saw_tc.u_lookup.u_repl.i_inval_way] = 1'b0;
      end
      if (saw_tc.u_lookup.u_repl.i_flash) begin
        for (int s = 0; s < TC_SETS; s++) begin
          for (int w = 0; w < TC_WAYS; w++) begin
            if (flash_hits(model_owner[s][w])) begin
              model_valid[s][w] = 1'b0;
            end
          end
        end
      end
      flash_r <= saw_tc.u_lookup.u_repl.i_flash;
    end
  end

  // The set changed last cycle, and every set after a flash
  always_comb begin
    logic line_valid;
    model_ok   = 1'b1;
    line_valid = 1'b0;
    for (int s = 0; s < TC_SETS; s++) begin
      if (flash_r || (tc_set_t'(s) == change_set_r)) begin
        for (int w = 0; w < TC_WAYS; w++) begin
          line_valid = saw_tc.u_lookup.u_repl.valid_r[s][w];
          if ((line_valid != model_valid[s][w]) || (line_valid && (
              (saw_tc.u_lookup.u_repl.owner_r[s][w] != model_owner[s][w]) ||
              (tag_at(tc_set_t'(s), w).ctx != model_owner[s][w])))) begin
            model_ok = 1'b0;
          end
        end
      end
    end
  end

  assign hit_access = saw_tc.u_lookup.u_repl.i_access && !saw_tc.u_lookup.install;
  assign hit_ok = (saw_tc.u_lookup.u_repl.owner_row[saw_tc.u_lookup.hit_way] ==
                   saw_tc.u_lookup.s2_r.ctx) &&
      (tag_at(saw_tc.u_lookup.set2, int'(saw_tc.u_lookup.hit_way)).ctx == saw_tc.u_lookup.s2_r.ctx);

  // ---------------------------------------------------------------------------
  // Requests of invalidated contexts
  // ---------------------------------------------------------------------------
  // Queued reads outside the error state, held or running touch walks, a
  // touch in the holding register, and unaborted reads, replays and touches
  // in the lookup pipeline all postdate the last invalidate of their
  // context. Walk states 1 and 2 are WALK_HOLD and WALK_RUN.
  logic queue_ok;
  logic touch_ok;
  logic pipe_ok;

  function automatic logic live_op(input tc_op_t op);
    return ((op.kind == OP_READ) || (op.kind == OP_REPLAY) || (op.kind == OP_TOUCH)) && !op.aborted;
  endfunction

  always_comb begin
    queue_ok = 1'b1;
    for (int e = 0; e < ORDER_DEPTH; e++) begin
      if ((saw_tc.g_order[0].u_order.state_r[e] != ENT_ERROR) &&
          gone_r[saw_tc.g_order[0].u_order.ctx_r[e]]) begin
        queue_ok = 1'b0;
      end
      if ((saw_tc.g_order[1].u_order.state_r[e] != ENT_ERROR) &&
          gone_r[saw_tc.g_order[1].u_order.ctx_r[e]]) begin
        queue_ok = 1'b0;
      end
      if ((saw_tc.g_order[2].u_order.state_r[e] != ENT_ERROR) &&
          gone_r[saw_tc.g_order[2].u_order.ctx_r[e]]) begin
        queue_ok = 1'b0;
      end
    end

    touch_ok = 1'b1;
    for (int s = 0; s < NUM_SITES; s++) begin
      if (((saw_tc.u_maint.walk_state_r[s] == 2'd1) || (saw_tc.u_maint.walk_state_r[s] == 2'd2)) &&
          gone_r[saw_tc.u_maint.walk_ctx_r[s]]) begin
        touch_ok = 1'b0;
      end
    end
    if (saw_tc.u_maint.maint_valid_r && (saw_tc.u_maint.maint_r.op == TCM_TOUCH) &&
        gone_r[saw_tc.u_maint.maint_r.ctx]) begin
      touch_ok = 1'b0;
    end

    pipe_ok = !(live_op(saw_tc.u_lookup.s1_r) && gone_r[saw_tc.u_lookup.s1_r.ctx]) &&
        !(live_op(saw_tc.u_lookup.s2_r) && gone_r[saw_tc.u_lookup.s2_r.ctx]);
  end

  // ---------------------------------------------------------------------------
  // Slot numbers
  // ---------------------------------------------------------------------------
  logic range_ok;

  function automatic logic slot_ok(input logic [1:0] slot);
    return 32'(slot) < TC_STREAMS;
  endfunction

  always_comb begin
    range_ok = slot_ok(saw_tc.u_issue.u_replay_arb.last_r);
    for (int m = 0; m < TC_MSHRS; m++) begin
      range_ok = range_ok && slot_ok(saw_tc.u_mshr.stream_r[m]);
    end
    range_ok = range_ok && (!has_stream(saw_tc.u_lookup.s1_r.kind) ||
                            slot_ok(saw_tc.u_lookup.s1_r.stream));
    range_ok = range_ok && (!has_stream(saw_tc.u_lookup.s2_r.kind) ||
                            slot_ok(saw_tc.u_lookup.s2_r.stream));
    range_ok = range_ok && (!saw_tc.u_issue.u_skid.out_valid_r ||
                            slot_ok(saw_tc.u_issue.u_skid.out_data_r[$bits(tc_req_t)-1-:2]));
    range_ok = range_ok && (!saw_tc.u_issue.u_skid.skid_valid_r ||
                            slot_ok(saw_tc.u_issue.u_skid.skid_data_r[$bits(tc_req_t)-1-:2]));
  end

  // ---------------------------------------------------------------------------
  // LRU stack of a context alone in its set
  // ---------------------------------------------------------------------------
  // A set counts as alone from the time it holds no valid line while every
  // line installed in it belongs to one context and no single line is
  // probed out of it. Its stack then follows plain LRU over that context's
  // hits and installs, and a flash of the context empties it. An empty set
  // starts alone with an empty stack.
  line_addr_t lru_line  [TC_SETS][TC_WAYS];
  int         lru_depth [TC_SETS];
  logic       lru_alone [TC_SETS];
  ctx_id_t    lru_ctx   [TC_SETS];
  logic       lookup;
  logic       lru_empty;
  logic       lru_applies;
  logic       lru_full;
  logic       lru_held;
  int         lru_pos;
  tag_entry_t lru_last;
  logic       state_ok;

  assign lookup = (((saw_tc.u_lookup.s2_r.kind == OP_READ) && !saw_tc.u_lookup.cancel2) ||
                   (saw_tc.u_lookup.s2_r.kind == OP_TOUCH)) && !saw_tc.u_lookup.abort2;

  always_comb begin
    tc_set_t set;
    set         = saw_tc.u_lookup.set2;
    lru_empty   = saw_tc.u_lookup.u_repl.valid_r[set] == '0;
    lru_applies = lru_empty || (lru_alone[set] &&
        ((lru_depth[set] == 0) || (lru_ctx[set] == saw_tc.u_lookup.s2_r.ctx)));
    lru_full    = !lru_empty && (lru_depth[set] == TC_WAYS);
    lru_held    = 1'b0;
    lru_pos     = 0;
    for (int k = 0; k < TC_WAYS; k++) begin
      if (!lru_empty && (k < lru_depth[set]) &&
          (lru_line[set][k] == line_addr_t'(saw_tc.u_lookup.s2_r.line))) begin
        lru_held = 1'b1;
        lru_pos  = k;
      end
    end
    lru_last = line_tag(lru_line[set][TC_WAYS-1], lru_ctx[set]);
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < TC_SETS; s++) begin
        lru_depth[s] = 0;
        lru_alone[s] = 1'b1;
        lru_ctx[s]   = '0;
      end
    end else begin
      tc_set_t    set;
      line_addr_t line;
      set  = saw_tc.u_lookup.set2;
      line = line_addr_t'(saw_tc.u_lookup.s2_r.line);

      // Hits and installs move the line to the front
      if (saw_tc.u_lookup.u_repl.i_access) begin
        if (lru_applies) begin
          int from;
          if (lru_empty) begin
            lru_alone[set] = 1'b1;
            lru_depth[set] = 0;
          end
          from = hit_access ? lru_pos : ((lru_depth[set] < TC_WAYS) ? lru_depth[set] : TC_WAYS - 1);
          for (int k = TC_WAYS - 1; k > 0; k--) begin
            if (k <= from) begin
              lru_line[set][k] = lru_line[set][k-1];
            end
          end
          lru_line[set][0] = line;
          lru_ctx[set]     = saw_tc.u_lookup.s2_r.ctx;
          if (!hit_access && (lru_depth[set] < TC_WAYS)) begin
            lru_depth[set]++;
          end
        end else begin
          lru_alone[set] = 1'b0;
        end
      end
      if (saw_tc.u_lookup.u_repl.i_inval) begin
        lru_alone[set] = 1'b0;
      end

      // A flash of the context empties its stacks
      if (saw_tc.u_lookup.u_repl.i_flash) begin
        for (int s = 0; s < TC_SETS; s++) begin
          if (lru_alone[s] && flash_hits(lru_ctx[s])) begin
            lru_depth[s] = 0;
          end
        end
      end
    end
  end

  // The valid ways of an alone set are the youngest, and the way of age k
  // holds stack entry k
  always_comb begin
    tc_set_t    set;
    int         age;
    tag_entry_t entry;
    set      = change_set_r;
    state_ok = 1'b1;
    age      = 0;
    entry    = '0;
    if (lru_alone[set]) begin
      for (int w = 0; w < TC_WAYS; w++) begin
        age   = int'(saw_tc.u_lookup.u_repl.age_r[set][w]);
        entry = tag_at(set, w);
        if (saw_tc.u_lookup.u_repl.valid_r[set][w] != (age < lru_depth[set])) begin
          state_ok = 1'b0;
        end
        if (saw_tc.u_lookup.u_repl.valid_r[set][w] &&
            (entry != line_tag(lru_line[set][age], lru_ctx[set]))) begin
          state_ok = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_unique_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) install_r |-> unique_ok);

  a_owner_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) install_r |-> owner_ok);

  a_gone_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lines_held & gone_r) == '0);

  a_gone_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (requests_held & gone_r) == '0);

  a_gone_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_ok);

  a_gone_touch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) touch_ok);

  a_gone_pipeline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pipe_ok);

  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) range_ok);

  a_fill_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   saw_tc.u_mshr.ar_valid_r |->
                   saw_tc.u_mshr.state_r[saw_tc.u_mshr.ar_idx_r] == MSHR_ADDR);

  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_ok);

  a_hit_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit_access |-> hit_ok);

  a_hit_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   lookup && lru_applies |-> saw_tc.u_lookup.hit == lru_held);

  a_evict_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   saw_tc.u_lookup.install && lru_applies
                   |-> saw_tc.u_lookup.valid_row[saw_tc.u_lookup.victim] == lru_full);

  a_victim_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   saw_tc.u_lookup.install && lru_applies && lru_full
                   |-> tag_at(saw_tc.u_lookup.set2, int'(saw_tc.u_lookup.victim)) == lru_last);

  a_state_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) change_r |-> state_ok);

  // Cycles in which a gone context was checked against held lines, and LRU
  // checks on a held stack and on a full one, read by the bench at the end
  int unsigned gone_checks = 0;
  int unsigned lru_checks = 0;
  int unsigned victim_checks = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && (gone_r != '0) && (lines_held != '0)) begin
      gone_checks++;
    end
    if (i_rst_n && lookup && lru_applies && !lru_empty) begin
      lru_checks++;
    end
    if (i_rst_n && saw_tc.u_lookup.install && lru_applies && lru_full) begin
      victim_checks++;
    end
  end

endmodule

bind saw_tc tb_tc_props u_props (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
);
