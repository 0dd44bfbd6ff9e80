// =============================================================================
// saw_seg.sv : window buffer with free list and references
// =============================================================================

module saw_seg
  import saw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Allocation, one channel per port
    input  logic    [NUM_PORTS-1:0] i_alloc_req,
    output logic    [NUM_PORTS-1:0] o_alloc_ack,
    output logic    [NUM_PORTS-1:0] o_alloc_ok,
    output seg_id_t                 o_alloc_seg[NUM_PORTS],

    // Row writes, one channel per port
    input  logic    [NUM_PORTS-1:0] i_wr_valid,
    output logic    [NUM_PORTS-1:0] o_wr_ready,
    input  seg_wr_t                 i_wr      [NUM_PORTS],

    // Commit, claim and release
    output logic    o_commit_valid,
    output commit_t o_commit,
    input  logic    i_claim_valid,
    input  claim_t  i_claim,
    input  logic    i_release_valid,
    input  seg_id_t i_release_seg,

    // Window loader
    input  logic    i_ld_valid,
    input  seg_rd_t i_ld,
    output logic    o_ld_data_valid,
    output row_t    o_ld_data,

    // Site limits and flush
    input  logic [SEG_CNT_W-1:0] i_reserve     [NUM_SITES],
    input  logic [SEG_CNT_W-1:0] i_quota       [NUM_SITES],
    input  logic [NUM_SITES-1:0] i_site_flush,
    output logic [NUM_SITES-1:0] o_site_flushed,
    output logic [SEG_CNT_W-1:0] o_free_count,
    output logic [SEG_CNT_W-1:0] o_site_used   [NUM_SITES]
);

  localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned OTHERS_W = SEG_CNT_W + 3;
  localparam int unsigned NODES = 2 * NUM_SEG;

  typedef logic [SEG_CNT_W-1:0] count_t;
  typedef logic [OTHERS_W-1:0] others_t;
  typedef logic [SITE_W-1:0] site_t;
  typedef logic [REFCNT_W-1:0] refcnt_t;

  // The reserve sums hold up to eight sites
  if (NUM_SITES > (1 << (OTHERS_W - SEG_CNT_W))) begin : g_bad_sites
    $error(
        "saw_seg: reserve sums sized for %0d sites, build has %0d",
        1 << (OTHERS_W - SEG_CNT_W),
        NUM_SITES
    );
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  seg_state_e                 state_r        [  NUM_SEG];
  seg_state_e                 state_nxt      [  NUM_SEG];
  site_t                      owner_r        [  NUM_SEG];
  site_t                      owner_nxt      [  NUM_SEG];
  refcnt_t                    refcnt_r       [  NUM_SEG];
  refcnt_t                    refcnt_nxt     [  NUM_SEG];
  logic       [  NUM_SEG-1:0] pend_r;
  logic       [  NUM_SEG-1:0] pend_nxt;

  seg_id_t                    list_r         [  NUM_SEG];
  seg_id_t                    list_rd_r;
  seg_id_t                    list_wr_r;
  count_t                     list_count_r;
  count_t                     list_count_nxt;

  count_t                     used_r         [NUM_SITES];
  count_t                     used_nxt       [NUM_SITES];
  count_t                     reserve_r      [NUM_SITES];
  others_t                    others_r       [NUM_SITES];
  others_t                    others_nxt     [NUM_SITES];
  logic       [NUM_SITES-1:0] flushed_r;

  logic                       pick_valid_r;
  seg_id_t                    pick_seg_r;
  site_t                      pick_site_r;
  seg_id_t                    last_pick_r;

  logic       [NUM_PORTS-1:0] alloc_ack_r;
  logic       [NUM_PORTS-1:0] alloc_ok_r;
  seg_id_t                    alloc_seg_r    [NUM_PORTS];

  logic                       commit_valid_r;
  commit_t                    commit_r;

  logic                       ld_stage1_r;
  logic       [SEG_ROW_W-1:0] ld_row_r;
  logic                       ld_stage2_r;
  row_t                       ld_data_r;

  // ---------------------------------------------------------------------------
  // Reserve tracking
  // ---------------------------------------------------------------------------
  // others_r[s] holds the sum over t != s of max(0, RESERVE_t - USED_t) and is
  // kept exact by small increments. A changed reserve input is latched in one
  // cycle and applied in the next, one site at a time. Allocation answers and
  // free-list pushes pause in both cycles, so no answer ever sees a reserve
  // that differs from its input and the increments never meet a rebase.
  logic                       mismatch;
  site_t                      mismatch_site;
  logic                       resync;
  logic                       apply_r;
  site_t                      apply_site_r;
  count_t                     apply_value_r;
  count_t                     unused_old;
  count_t                     unused_new;
  others_t                    total_reserve;

  always_comb begin
    mismatch      = 1'b0;
    mismatch_site = '0;
    for (int s = NUM_SITES - 1; s >= 0; s--) begin
      if (i_reserve[s] != reserve_r[s]) begin
        mismatch      = 1'b1;
        mismatch_site = site_t'(s);
      end
    end
  end

  assign resync = mismatch || apply_r;

  always_comb begin
    unused_old = '0;
    unused_new = '0;
    if (reserve_r[apply_site_r] > used_r[apply_site_r]) begin
      unused_old = reserve_r[apply_site_r] - used_r[apply_site_r];
    end
    if (apply_value_r > used_r[apply_site_r]) begin
      unused_new = apply_value_r - used_r[apply_site_r];
    end
  end

  // Sum of all reserves, used only to preload others_r in reset, as a
  // balanced tree over a power-of-two number of leaves
  localparam int unsigned SUM_LEAVES = 1 << SITE_W;
  others_t sum_node[2*SUM_LEAVES];

  always_comb begin
    for (int n = 0; n < SUM_LEAVES; n++) begin
      sum_node[SUM_LEAVES+n] = (n < NUM_SITES) ? others_t'(i_reserve[n]) : '0;
    end
    for (int n = SUM_LEAVES - 1; n >= 1; n--) begin
      sum_node[n] = sum_node[2*n] + sum_node[2*n+1];
    end
    sum_node[0]   = '0;
    total_reserve = sum_node[1];
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  logic    [NUM_SITES-1:0] site_ok;
  logic    [NUM_PORTS-1:0] alloc_eligible;
  logic    [NUM_PORTS-1:0] alloc_grant;
  logic    [   PORT_W-1:0] alloc_port;
  logic                    alloc_any;
  logic                    alloc_answer;
  logic                    alloc_fire;
  site_t                   alloc_site;
  seg_id_t                 list_head;

  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      site_ok[s] = (used_r[s] < i_quota[s])
                   && ((used_r[s] < reserve_r[s]) || (others_t'(list_count_r) > others_r[s]))
                   && (list_count_r != '0)
                   && !i_site_flush[s];
    end
  end

  // A request stays high in the cycle its answer is shown, so that cycle is
  // masked to avoid answering it twice.
  assign alloc_eligible = i_alloc_req & ~alloc_ack_r;

  saw_rr_arb #(
      .N(NUM_PORTS)
  ) u_alloc_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (alloc_eligible),
      .i_advance  (!resync),
      .o_grant    (alloc_grant),
      .o_grant_idx(alloc_port),
      .o_valid    (alloc_any)
  );

  assign alloc_site   = site_t'(alloc_port);
  assign alloc_answer = alloc_any && !resync;
  assign alloc_fire   = |(alloc_grant & site_ok) && alloc_answer;
  assign list_head    = list_r[list_rd_r];

  // ---------------------------------------------------------------------------
  // Write and loader access
  // ---------------------------------------------------------------------------
  logic    [NUM_PORTS-1:0] wr_grant;
  logic    [   PORT_W-1:0] wr_port;
  logic                    wr_any;
  logic                    wr_go;
  seg_wr_t                 wr_sel;
  site_t                   wr_site;
  logic                    wr_header;
  logic                    wr_cancel;

  // Write register and skid
  // A granted row write is registered, with one copy of segment and data for
  // every group of macros, to keep the grant and its fanout off the macro
  // pins. The write goes out in the next cycle without a load. A write granted
  // while the register waits behind a load goes to the skid register, so the
  // grant depends only on registers of this unit and never on the loader
  // strobe of the same cycle. A load of a row still waiting in either
  // register takes its data from there, the skid first because it is younger.
  localparam int unsigned RAM_GROUPS = 4;
  localparam int unsigned GROUP_ROWS = SEG_ROWS / RAM_GROUPS;
  localparam int unsigned GROUP_W = $clog2(RAM_GROUPS);

  logic                    wr_room;
  logic                    wq_load;
  logic                    wq_issue;
  logic                    wq_take;
  logic                    wq_valid_r;
  logic    [ SEG_ROWS-1:0] wq_en_r;
  logic    [SEG_ROW_W-1:0] wq_row_r;
  seg_id_t                 wq_seg_r     [RAM_GROUPS];
  row_t                    wq_data_r    [RAM_GROUPS];
  logic                    skid_valid_r;
  logic    [SEG_ROW_W-1:0] skid_row_r;
  seg_id_t                 skid_seg_r;
  row_t                    skid_data_r;
  logic    [SEG_ROW_W-1:0] next_row;
  seg_id_t                 next_seg;
  row_t                    next_data;

  assign wr_room = !skid_valid_r;

  saw_rr_arb #(
      .N(NUM_PORTS)
  ) u_write_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_wr_valid),
      .i_advance  (wr_room),
      .o_grant    (wr_grant),
      .o_grant_idx(wr_port),
      .o_valid    (wr_any)
  );

  assign wr_go      = wr_any && wr_room;
  assign o_wr_ready = wr_room ? wr_grant : '0;
  assign wr_sel     = i_wr[wr_port];
  assign wr_site    = site_t'(wr_port);
  assign wr_header  = wr_go && (wr_sel.kind == WR_HEADER);
  assign wr_cancel  = wr_go && (wr_sel.kind == WR_CANCEL);

  assign wq_load    = wr_go && (wr_sel.kind != WR_CANCEL);
  assign wq_issue   = wq_valid_r && !i_ld_valid;
  assign wq_take    = !wq_valid_r || wq_issue;
  assign next_row   = skid_valid_r ? skid_row_r : wr_sel.row;
  assign next_seg   = skid_valid_r ? skid_seg_r : wr_sel.seg;
  assign next_data  = skid_valid_r ? skid_data_r : wr_sel.data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wq_valid_r   <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (wq_take) begin
        wq_valid_r <= skid_valid_r || wq_load;
      end
      skid_valid_r <= wq_take ? 1'b0 : (skid_valid_r || wq_load);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wq_take && (skid_valid_r || wq_load)) begin
      wq_row_r <= next_row;
      for (int r = 0; r < SEG_ROWS; r++) begin
        wq_en_r[r] <= (next_row == SEG_ROW_W'(r));
      end
      for (int g = 0; g < RAM_GROUPS; g++) begin
        wq_seg_r[g]  <= next_seg;
        wq_data_r[g] <= next_data;
      end
    end
    if (!wq_take && wq_load) begin
      skid_row_r  <= wr_sel.row;
      skid_seg_r  <= wr_sel.seg;
      skid_data_r <= wr_sel.data;
    end
  end

  // One macro per row, addressed by segment
  logic    [SEG_ROWS-1:0] ram_en;
  logic                   ram_we;
  seg_id_t                ram_addr [RAM_GROUPS];
  row_t                   ram_rdata[  SEG_ROWS];

  always_comb begin
    for (int r = 0; r < SEG_ROWS; r++) begin
      ram_en[r] = i_ld_valid ? (i_ld.row == SEG_ROW_W'(r)) : (wq_valid_r && wq_en_r[r]);
    end
    for (int g = 0; g < RAM_GROUPS; g++) begin
      ram_addr[g] = i_ld_valid ? i_ld.seg : wq_seg_r[g];
    end
  end

  assign ram_we = !i_ld_valid;

  for (genvar r = 0; r < SEG_ROWS; r++) begin : g_ram
    saw_ram_sp #(
        .DEPTH(NUM_SEG),
        .WIDTH(ROW_BITS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en[r]),
        .i_we   (ram_we),
        .i_addr (ram_addr[r/GROUP_ROWS]),
        .i_wdata(wq_data_r[r/GROUP_ROWS]),
        .o_rdata(ram_rdata[r])
    );
  end

  // Loader read, two cycles
  // Neither register moves in the cycle of a load: the write register does
  // not issue, and the skid is only filled then, so the forwarded data is
  // still in place one cycle later.
  logic               ld_hit;
  logic               ld_skid_hit;
  logic               ld_fwd_r;
  logic               ld_skid_r;
  logic [GROUP_W-1:0] ld_group;

  assign ld_hit      = wq_valid_r && (wq_row_r == i_ld.row) && (wq_seg_r[0] == i_ld.seg);
  assign ld_skid_hit = skid_valid_r && (skid_row_r == i_ld.row) && (skid_seg_r == i_ld.seg);
  assign ld_group    = ld_row_r[SEG_ROW_W-1-:GROUP_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld_stage1_r <= 1'b0;
      ld_stage2_r <= 1'b0;
    end else begin
      ld_stage1_r <= i_ld_valid;
      ld_stage2_r <= ld_stage1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ld_valid) begin
      ld_row_r  <= i_ld.row;
      ld_fwd_r  <= ld_hit;
      ld_skid_r <= ld_skid_hit;
    end
    if (ld_stage1_r) begin
      if (ld_skid_r) begin
        ld_data_r <= skid_data_r;
      end else if (ld_fwd_r) begin
        ld_data_r <= wq_data_r[ld_group];
      end else begin
        ld_data_r <= ram_rdata[ld_row_r];
      end
    end
  end

  assign o_ld_data_valid = ld_stage2_r;
  assign o_ld_data       = ld_data_r;

  // ---------------------------------------------------------------------------
  // Free picker
  // ---------------------------------------------------------------------------
  // Segments freed by a cancel, a claim of zero, a last release or a flush
  // wait here and enter the free list at one per cycle. A pending bit per
  // segment holds every free that cannot be pushed at once, so none is lost
  // however many arrive together.
  logic    [NUM_SEG-1:0] flush_cand;
  logic    [NUM_SEG-1:0] freeable;
  logic    [NUM_SEG-1:0] above_last;
  logic                  pick_hi_found;
  seg_id_t               pick_hi_idx;
  logic                  pick_any_found;
  seg_id_t               pick_any_idx;
  logic                  push_fire;
  logic                  pick_enable;
  logic                  pick_fire;
  seg_id_t               pick_idx;

  // Lowest set bit, as a balanced tree so the depth is log2 of the width
  function automatic logic [SEG_W:0] find_first(input logic [NUM_SEG-1:0] bits);
    logic             found[NODES];
    logic [SEG_W-1:0] index[NODES];
    for (int n = 0; n < NUM_SEG; n++) begin
      found[NUM_SEG+n] = bits[n];
      index[NUM_SEG+n] = SEG_W'(n);
    end
    for (int n = NUM_SEG - 1; n >= 1; n--) begin
      found[n] = found[2*n] || found[2*n+1];
      index[n] = found[2*n] ? index[2*n] : index[2*n+1];
    end
    found[0] = 1'b0;
    index[0] = '0;
    return {found[1], index[1]};
  endfunction

  always_comb begin
    for (int i = 0; i < NUM_SEG; i++) begin
      flush_cand[i] = (state_r[i] == SEG_COMMITTED) && i_site_flush[owner_r[i]];
      above_last[i] = SEG_W'(i) > last_pick_r;
    end
  end

  assign freeable = pend_r | flush_cand;
  assign {pick_hi_found, pick_hi_idx} = find_first(freeable & above_last);
  assign {pick_any_found, pick_any_idx} = find_first(freeable);

  assign push_fire   = pick_valid_r && !resync;
  assign pick_enable = !pick_valid_r || push_fire;
  assign pick_fire   = pick_enable && pick_any_found;
  assign pick_idx    = pick_hi_found ? pick_hi_idx : pick_any_idx;

  // ---------------------------------------------------------------------------
  // Segment state
  // ---------------------------------------------------------------------------
  logic [NUM_SEG-1:0] free_event;
  logic [NUM_SEG-1:0] release_hit;
  logic [NUM_SEG-1:0] claim_hit;

  always_comb begin
    for (int i = 0; i < NUM_SEG; i++) begin
      logic    freed;
      logic    committed;
      refcnt_t count;

      state_nxt[i]  = state_r[i];
      owner_nxt[i]  = owner_r[i];
      refcnt_nxt[i] = refcnt_r[i];
      pend_nxt[i]   = pend_r[i];
      freed         = 1'b0;

      // Allocation
      if (alloc_fire && (list_head == SEG_W'(i))) begin
        state_nxt[i] = SEG_WRITING;
        owner_nxt[i] = alloc_site;
      end

      // Header or cancel
      if (wr_go && (wr_sel.seg == SEG_W'(i))) begin
        if (wr_cancel || (wr_header && i_site_flush[wr_site])) begin
          freed = 1'b1;
        end else if (wr_header) begin
          state_nxt[i] = SEG_CLAIMING;
        end
      end

      // Claim answer, then release
      claim_hit[i] = i_claim_valid && (i_claim.seg == SEG_W'(i)) && (state_r[i] == SEG_CLAIMING);
      committed    = (state_r[i] == SEG_COMMITTED);
      count        = refcnt_r[i];
      if (claim_hit[i]) begin
        if (i_claim.count == '0) begin
          freed = 1'b1;
        end else begin
          state_nxt[i]  = SEG_COMMITTED;
          refcnt_nxt[i] = i_claim.count;
          committed     = 1'b1;
          count         = i_claim.count;
        end
      end

      // A flush that takes the segment this cycle is applied last, so it
      // wins over a release
      release_hit[i] = i_release_valid && (i_release_seg == SEG_W'(i)) && committed
                       && (count != '0);
      if (release_hit[i]) begin
        refcnt_nxt[i] = count - 1'b1;
        if (count == refcnt_t'(1)) begin
          freed = 1'b1;
        end
      end

      if (freed) begin
        state_nxt[i] = SEG_FREE;
        pend_nxt[i]  = 1'b1;
      end

      if (pick_fire && (pick_idx == SEG_W'(i))) begin
        state_nxt[i] = SEG_FREE;
        pend_nxt[i]  = 1'b0;
      end

      free_event[i] = freed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_SEG; i++) begin
        state_r[i]  <= SEG_FREE;
        owner_r[i]  <= '0;
        refcnt_r[i] <= '0;
      end
      pend_r <= '0;
    end else begin
      for (int i = 0; i < NUM_SEG; i++) begin
        state_r[i]  <= state_nxt[i];
        owner_r[i]  <= owner_nxt[i];
        refcnt_r[i] <= refcnt_nxt[i];
      end
      pend_r <= pend_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Free list and counts
  // ---------------------------------------------------------------------------
  // Per-site one-hot terms keep the arbiter index off the count adders, and
  // every count has its increment and decrement formed ahead of the select.
  logic [NUM_SITES-1:0] alloc_onehot;
  logic [NUM_SITES-1:0] push_onehot;
  logic [NUM_SITES-1:0] below_reserve;
  logic [NUM_SITES-1:0] within_reserve;
  logic [NUM_SITES-1:0] dec_unused;
  logic [NUM_SITES-1:0] inc_unused;

  always_comb begin
    list_count_nxt = list_count_r;
    if (push_fire && !alloc_fire) begin
      list_count_nxt = list_count_r + 1'b1;
    end else if (alloc_fire && !push_fire) begin
      list_count_nxt = list_count_r - 1'b1;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      alloc_onehot[s]   = alloc_answer && alloc_grant[s] && site_ok[s];
      push_onehot[s]    = push_fire && (pick_site_r == site_t'(s));
      below_reserve[s]  = used_r[s] < reserve_r[s];
      within_reserve[s] = used_r[s] <= reserve_r[s];
      dec_unused[s]     = alloc_onehot[s] && !push_onehot[s] && below_reserve[s];
      inc_unused[s]     = push_onehot[s] && !alloc_onehot[s] && within_reserve[s];
    end
    for (int s = 0; s < NUM_SITES; s++) begin
      logic [NUM_SITES-1:0] others_mask;
      logic                 others_inc;
      logic                 others_dec;
      others_mask    = '1;
      others_mask[s] = 1'b0;
      others_inc     = |(inc_unused & others_mask);
      others_dec     = |(dec_unused & others_mask);

      used_nxt[s]    = used_r[s];
      if (alloc_onehot[s] && !push_onehot[s]) begin
        used_nxt[s] = used_r[s] + 1'b1;
      end else if (push_onehot[s] && !alloc_onehot[s]) begin
        used_nxt[s] = used_r[s] - 1'b1;
      end

      others_nxt[s] = others_r[s];
      if (apply_r && (apply_site_r != site_t'(s))) begin
        others_nxt[s] = others_r[s] + others_t'(unused_new) - others_t'(unused_old);
      end else if (others_inc && !others_dec) begin
        others_nxt[s] = others_r[s] + 1'b1;
      end else if (others_dec && !others_inc) begin
        others_nxt[s] = others_r[s] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_rd_r    <= '0;
      list_wr_r    <= '0;
      list_count_r <= count_t'(NUM_SEG);
      for (int i = 0; i < NUM_SEG; i++) begin
        list_r[i] <= SEG_W'(i);
      end
      for (int s = 0; s < NUM_SITES; s++) begin
        used_r[s]    <= '0;
        reserve_r[s] <= i_reserve[s];
        others_r[s]  <= total_reserve - others_t'(i_reserve[s]);
      end
      flushed_r     <= '1;
      apply_r       <= 1'b0;
      apply_site_r  <= '0;
      apply_value_r <= '0;
      pick_valid_r  <= 1'b0;
      pick_seg_r    <= '0;
      pick_site_r   <= '0;
      last_pick_r   <= '0;
    end else begin
      if (alloc_fire) begin
        list_rd_r <= list_rd_r + 1'b1;
      end
      if (push_fire) begin
        list_r[list_wr_r] <= pick_seg_r;
        list_wr_r         <= list_wr_r + 1'b1;
      end
      list_count_r <= list_count_nxt;

      for (int s = 0; s < NUM_SITES; s++) begin
        used_r[s]    <= used_nxt[s];
        others_r[s]  <= others_nxt[s];
        flushed_r[s] <= (used_nxt[s] == '0);
      end
      apply_r <= mismatch && !apply_r;
      if (mismatch && !apply_r) begin
        apply_site_r  <= mismatch_site;
        apply_value_r <= i_reserve[mismatch_site];
      end
      if (apply_r) begin
        reserve_r[apply_site_r] <= apply_value_r;
      end

      if (pick_enable) begin
        pick_valid_r <= pick_fire;
      end
      if (pick_fire) begin
        pick_seg_r  <= pick_idx;
        pick_site_r <= owner_r[pick_idx];
        last_pick_r <= pick_idx;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Answers and commit notice
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ack_r    <= '0;
      alloc_ok_r     <= '0;
      commit_valid_r <= 1'b0;
      commit_r       <= '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        alloc_seg_r[p] <= '0;
      end
    end else begin
      alloc_ack_r    <= alloc_answer ? alloc_grant : '0;
      alloc_ok_r     <= alloc_fire ? alloc_grant : '0;
      commit_valid_r <= wr_header && !i_site_flush[wr_site];
      if (wr_header) begin
        commit_r.site <= wr_site;
        commit_r.seg  <= wr_sel.seg;
      end
      if (alloc_fire) begin
        alloc_seg_r[alloc_port] <= list_head;
      end
    end
  end

  assign o_alloc_ack    = alloc_ack_r;
  assign o_alloc_ok     = alloc_ok_r;
  assign o_alloc_seg    = alloc_seg_r;
  assign o_commit_valid = commit_valid_r;
  assign o_commit       = commit_r;
  assign o_free_count   = list_count_r;
  assign o_site_used    = used_r;
  assign o_site_flushed = flushed_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic        [  NUM_SEG-1:0] on_list_r;
  logic        [  NUM_SEG-1:0] held;
  logic        [  NUM_SEG-1:0] freed_referenced;
  logic        [  NUM_SEG-1:0] bad_release;
  logic        [  NUM_SEG-1:0] bad_claim;
  int unsigned                 held_total;
  int unsigned                 pend_total;
  int unsigned                 used_total;
  int unsigned                 others_check     [NUM_SITES];
  logic        [NUM_SITES-1:0] others_good;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      on_list_r <= '1;
    end else begin
      if (alloc_fire) begin
        on_list_r[list_head] <= 1'b0;
      end
      if (push_fire) begin
        on_list_r[pick_seg_r] <= 1'b1;
      end
    end
  end

  always_comb begin
    held_total = 0;
    pend_total = 0;
    used_total = 0;
    for (int i = 0; i < NUM_SEG; i++) begin
      held[i] = (state_r[i] != SEG_FREE);
      held_total += int'(held[i]);
      pend_total += int'(pend_r[i]);
      // Freed from COMMITTED other than by the last release
      freed_referenced[i] = (state_r[i] == SEG_COMMITTED)
                            && (free_event[i] || (pick_fire && (pick_idx == SEG_W'(i))))
                            && !(release_hit[i] && (refcnt_r[i] == refcnt_t'(1)))
                            && !flush_cand[i];
      bad_release[i] = i_release_valid && (i_release_seg == SEG_W'(i)) && !release_hit[i];
      bad_claim[i] = i_claim_valid && (i_claim.seg == SEG_W'(i)) && (state_r[i] != SEG_CLAIMING);
    end
    for (int s = 0; s < NUM_SITES; s++) begin
      used_total += int'(used_r[s]);
      others_check[s] = 0;
      for (int t = 0; t < NUM_SITES; t++) begin
        if ((t != s) && (reserve_r[t] > used_r[t])) begin
          others_check[s] += int'(reserve_r[t]) - int'(used_r[t]);
        end
      end
      others_good[s] = (int'(others_r[s]) == others_check[s]);
    end
  end

  a_no_leak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   int'(list_count_r) + used_total == NUM_SEG);

  a_used_matches_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   used_total == held_total + pend_total + int'(pick_valid_r));

  a_no_free_while_referenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) freed_referenced == '0);

  a_no_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_fire |-> !on_list_r[pick_seg_r]);

  a_free_list_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (on_list_r & (held | pend_r)) == '0);

  a_pop_from_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   alloc_fire |-> on_list_r[list_head] && (state_r[list_head] == SEG_FREE));

  a_free_events_only_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (free_event & ~held) == '0);

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ram_en));

  a_loader_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ld_valid |-> ram_en[i_ld.row] && !ram_we);

  a_skid_behind_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> wq_valid_r);

  a_write_held_by_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ld_valid && wq_valid_r |=> wq_valid_r && $stable(
      wq_row_r
  ));

  a_loader_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ld_valid |-> state_r[i_ld.seg] == SEG_COMMITTED);

  a_release_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_release == '0);

  a_claim_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_claim == '0);

  a_reserve_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) others_good == '1);

  // A referenced segment is freed only by the flush of its own site
  a_flush_own_site :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pick_fire && !pend_r[pick_idx] |-> i_site_flush[owner_r[pick_idx]]);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    seg_wr_t port_wr;
    seg_wr_t port_wr_last;
    logic    port_waiting;

    // Registered copy, used in place of $stable on an array element
    assign port_wr = i_wr[p];

    always_ff @(posedge i_clk) begin
      port_wr_last <= port_wr;
      port_waiting <= i_rst_n && i_wr_valid[p] && !o_wr_ready[p];
    end

    a_write_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_wr_valid[p] |-> (state_r[i_wr[p].seg] == SEG_WRITING)
                                       && (owner_r[i_wr[p].seg] == site_t'(p)));

    a_write_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_wr_valid[p] && (i_wr[p].kind == WR_DATA)
                     |-> (i_wr[p].row != '0) && (32'(i_wr[p].row) <= WIN_ROWS));

    a_write_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_wr_valid[p] |-> i_wr[p].kind != wr_kind_e'(2'd3));

    a_write_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     port_waiting |-> i_wr_valid[p] && (port_wr == port_wr_last));

    a_alloc_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_alloc_req[p] && !o_alloc_ack[p] |=> i_alloc_req[p]);
  end
`endif

endmodule
