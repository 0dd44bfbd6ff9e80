// =============================================================================
// saw_fv_seg_refs.sv : window buffer references, frees and free list
// =============================================================================

module saw_fv_seg_refs
  import saw_pkg::*;
#(
    parameter bit INDUCT = 1'b0
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input seg_id_t                                 i_watch,
    input logic     [NUM_PORTS-1:0]                i_alloc_req,
    input logic     [NUM_PORTS-1:0]                i_wr_valid,
    input wr_kind_e [NUM_PORTS-1:0]                i_wr_kind,
    input seg_id_t  [NUM_PORTS-1:0]                i_wr_seg,
    input logic     [NUM_PORTS-1:0][SEG_ROW_W-1:0] i_wr_row,
    input logic                                    i_claim_valid,
    input claim_t                                  i_claim,
    input logic                                    i_release_valid,
    input seg_id_t                                 i_release_seg,
    input logic                                    i_ld_valid,
    input seg_rd_t                                 i_ld,
    input logic     [NUM_SITES-1:0][SEG_CNT_W-1:0] i_reserve,
    input logic     [NUM_SITES-1:0][SEG_CNT_W-1:0] i_quota,
    input logic     [NUM_SITES-1:0]                i_site_flush
);

  typedef logic [SEG_CNT_W-1:0] count_t;
  typedef logic [SITE_W-1:0] site_t;
  typedef logic [REFCNT_W-1:0] refcnt_t;

  // Watched segment as the model of the claims sees it
  typedef enum logic [2:0] {
    WATCH_FREE      = 3'd0,
    WATCH_WRITING   = 3'd1,
    WATCH_CLAIMING  = 3'd2,
    WATCH_COMMITTED = 3'd3,
    WATCH_DROPPED   = 3'd4
  } watch_state_e;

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
  // Window buffer
  // ---------------------------------------------------------------------------
  logic    [NUM_PORTS-1:0] alloc_ack;
  logic    [NUM_PORTS-1:0] alloc_ok;
  seg_id_t                 alloc_seg     [NUM_PORTS];
  logic    [NUM_PORTS-1:0] wr_ready;
  seg_wr_t                 wr            [NUM_PORTS];
  logic                    commit_valid;
  commit_t                 commit;
  logic                    ld_data_valid;
  row_t                    ld_data;
  count_t                  reserve       [NUM_SITES];
  count_t                  quota         [NUM_SITES];
  logic    [NUM_SITES-1:0] site_flushed;
  count_t                  free_count;
  count_t                  site_used     [NUM_SITES];

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      wr[p].kind = i_wr_kind[p];
      wr[p].seg  = i_wr_seg[p];
      wr[p].row  = i_wr_row[p];
      wr[p].data = '0;
    end
    for (int s = 0; s < NUM_SITES; s++) begin
      reserve[s] = i_reserve[s];
      quota[s]   = i_quota[s];
    end
  end

  saw_seg u_seg (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc_req    (i_alloc_req),
      .o_alloc_ack    (alloc_ack),
      .o_alloc_ok     (alloc_ok),
      .o_alloc_seg    (alloc_seg),
      .i_wr_valid     (i_wr_valid),
      .o_wr_ready     (wr_ready),
      .i_wr           (wr),
      .o_commit_valid (commit_valid),
      .o_commit       (commit),
      .i_claim_valid  (i_claim_valid),
      .i_claim        (i_claim),
      .i_release_valid(i_release_valid),
      .i_release_seg  (i_release_seg),
      .i_ld_valid     (i_ld_valid),
      .i_ld           (i_ld),
      .o_ld_data_valid(ld_data_valid),
      .o_ld_data      (ld_data),
      .i_reserve      (reserve),
      .i_quota        (quota),
      .i_site_flush   (i_site_flush),
      .o_site_flushed (site_flushed),
      .o_free_count   (free_count),
      .o_site_used    (site_used)
  );

  // ---------------------------------------------------------------------------
  // Watched segment
  // ---------------------------------------------------------------------------
  // The watched segment is any one of the 256, chosen during reset, so every
  // property stated for it holds for all segments.
  seg_id_t      watch_r;
  watch_state_e wstate_r;
  watch_state_e wstate_nxt;
  site_t        wsite_r;
  site_t        wsite_nxt;
  refcnt_t      wrefs_r;
  refcnt_t      wrefs_nxt;
  logic         wnoticed_r;
  logic         wnoticed_nxt;
  logic         wheader_r;
  logic         wheader_nxt;

  logic         watch_granted;
  logic         watch_header;
  logic         watch_cancel;
  logic         watch_claim;
  logic         watch_release;
  logic         watch_flush;
  logic         watch_picked;
  logic         watch_listed;
  logic         watch_dut_free;

  always_comb begin
    watch_granted = 1'b0;
    watch_header  = 1'b0;
    watch_cancel  = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (alloc_ok[p] && (alloc_seg[p] == watch_r)) begin
        watch_granted = 1'b1;
      end
      if (i_wr_valid[p] && wr_ready[p] && (i_wr_seg[p] == watch_r)) begin
        watch_header = watch_header || (i_wr_kind[p] == WR_HEADER);
        watch_cancel = watch_cancel || (i_wr_kind[p] == WR_CANCEL);
      end
    end
  end

  assign watch_claim   = i_claim_valid && (i_claim.seg == watch_r);
  assign watch_release = i_release_valid && (i_release_seg == watch_r);
  assign watch_flush   = i_site_flush[wsite_r];

  always_comb begin
    wstate_nxt   = wstate_r;
    wsite_nxt    = wsite_r;
    wrefs_nxt    = wrefs_r;
    wnoticed_nxt = wnoticed_r;
    wheader_nxt  = 1'b0;

    if (watch_granted) begin
      wstate_nxt = WATCH_WRITING;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (alloc_ok[p]) begin
          wsite_nxt = site_t'(p);
        end
      end
    end

    if (watch_header) begin
      if (watch_flush) begin
        wstate_nxt = WATCH_FREE;
      end else begin
        wstate_nxt   = WATCH_CLAIMING;
        wnoticed_nxt = 1'b0;
        wheader_nxt  = 1'b1;
      end
    end
    if (watch_cancel) begin
      wstate_nxt = WATCH_FREE;
    end

    if (commit_valid && (commit.seg == watch_r)) begin
      wnoticed_nxt = 1'b1;
    end

    // Claim answer, then release
    if (watch_claim) begin
      if (i_claim.count == '0) begin
        wstate_nxt = WATCH_FREE;
      end else begin
        wstate_nxt = WATCH_COMMITTED;
        wrefs_nxt  = i_claim.count;
      end
    end
    if (watch_release) begin
      wrefs_nxt = wrefs_nxt - 1'b1;
      if (wrefs_nxt == '0) begin
        wstate_nxt = WATCH_FREE;
      end
    end

    // A flush drops every claim of the site, and the buffer frees the segment
    // in its own time.
    if (watch_flush && (wstate_r == WATCH_COMMITTED) && (wstate_nxt == WATCH_COMMITTED)) begin
      wstate_nxt = WATCH_DROPPED;
    end
    if ((wstate_r == WATCH_DROPPED) && (u_seg.state_r[watch_r] == SEG_FREE)) begin
      wstate_nxt = WATCH_FREE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r    <= i_watch;
      wstate_r   <= WATCH_FREE;
      wsite_r    <= '0;
      wrefs_r    <= '0;
      wnoticed_r <= 1'b0;
      wheader_r  <= 1'b0;
    end else begin
      wstate_r   <= wstate_nxt;
      wsite_r    <= wsite_nxt;
      wrefs_r    <= wrefs_nxt;
      wnoticed_r <= wnoticed_nxt;
      wheader_r  <= wheader_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Legal job table and capture behaviour
  // ---------------------------------------------------------------------------
  // Segments other than the watched one are held to the buffer's own view,
  // which the watched-segment properties show to be the model's view.
  logic    [NUM_PORTS-1:0] req_held_r;
  logic    [NUM_PORTS-1:0] wr_held_r;
  seg_wr_t                 wr_last_r     [NUM_PORTS];
  logic    [NUM_SITES-1:0] flush_held_r;
  logic                    release_legal;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_held_r   <= '0;
      wr_held_r    <= '0;
      flush_held_r <= '0;
    end else begin
      req_held_r   <= i_alloc_req & ~alloc_ack;
      wr_held_r    <= i_wr_valid & ~wr_ready;
      flush_held_r <= i_site_flush & ~site_flushed;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      wr_last_r[p] <= wr[p];
    end
  end

  always_comb begin
    if (watch_release) begin
      release_legal = ((wstate_r == WATCH_COMMITTED) && (wrefs_r != '0))
                      || (watch_claim && (i_claim.count != '0));
    end else begin
      release_legal = u_seg.release_hit[i_release_seg];
    end
  end

  always_comb begin
    if (i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        // Requests and writes wait for their answer
        if (req_held_r[p]) begin
          assume (i_alloc_req[p]);
        end
        if (wr_held_r[p]) begin
          assume (i_wr_valid[p] && (wr[p] == wr_last_r[p]));
        end

        // A port writes only a segment it was granted
        if (i_wr_valid[p]) begin
          assume (i_wr_kind[p] != wr_kind_e'(2'd3));
          if (i_wr_kind[p] == WR_DATA) begin
            assume ((i_wr_row[p] != '0) && (32'(i_wr_row[p]) <= WIN_ROWS));
          end
          if (i_wr_seg[p] == watch_r) begin
            assume ((wstate_r == WATCH_WRITING) && (wsite_r == site_t'(p)));
          end else begin
            assume ((u_seg.state_r[i_wr_seg[p]] == SEG_WRITING)
                    && (u_seg.owner_r[i_wr_seg[p]] == site_t'(p)));
          end
        end
      end

      // Claim answers follow the commit notice and count the site's contexts
      if (i_claim_valid) begin
        assume (32'(i_claim.count) <= CTX_PER_SITE);
        if (i_claim.seg == watch_r) begin
          assume ((wstate_r == WATCH_CLAIMING) && wnoticed_r);
        end else begin
          assume (u_seg.state_r[i_claim.seg] == SEG_CLAIMING);
        end
      end

      // Releases only of held claims
      if (i_release_valid) begin
        assume (release_legal);
      end

      // The loader reads committed windows only
      if (i_ld_valid) begin
        if (i_ld.seg == watch_r) begin
          assume (wstate_r == WATCH_COMMITTED);
        end else begin
          assume (u_seg.state_r[i_ld.seg] == SEG_COMMITTED);
        end
      end

      // A flush is held until the site holds no segment
      for (int s = 0; s < NUM_SITES; s++) begin
        if (flush_held_r[s] && !site_flushed[s]) begin
          assume (i_site_flush[s]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Segment census
  // ---------------------------------------------------------------------------
  // A segment is listed when it is free and back on the free list, and is
  // counted against its site from allocation until it is listed again.
  logic   [NUM_SEG-1:0] picked;
  logic   [NUM_SEG-1:0] listed;
  count_t               listed_count;
  count_t               held_count   [NUM_SITES];
  logic   [SEG_CNT_W:0] used_total;
  count_t               watch_copies;
  count_t               list_end;

  always_comb begin
    listed_count = '0;
    for (int s = 0; s < NUM_SITES; s++) begin
      held_count[s] = '0;
    end
    for (int i = 0; i < NUM_SEG; i++) begin
      picked[i] = u_seg.pick_valid_r && (u_seg.pick_seg_r == seg_id_t'(i));
      listed[i] = (u_seg.state_r[i] == SEG_FREE) && !u_seg.pend_r[i] && !picked[i];
      listed_count = listed_count + count_t'(listed[i]);
      held_count[u_seg.owner_r[i]] = held_count[u_seg.owner_r[i]] + count_t'(!listed[i]);
    end
    used_total = '0;
    for (int s = 0; s < NUM_SITES; s++) begin
      used_total = used_total + (SEG_CNT_W + 1)'(site_used[s]);
    end
  end

  // Copies of the watched segment between the read and write pointers
  assign list_end = count_t'(u_seg.list_rd_r) + free_count;

  always_comb begin
    watch_copies = '0;
    for (int j = 0; j < NUM_SEG; j++) begin
      count_t position;
      position = count_t'(j);
      if (position < count_t'(u_seg.list_rd_r)) begin
        position = position + count_t'(NUM_SEG);
      end
      if ((position < list_end) && (u_seg.list_r[j] == watch_r)) begin
        watch_copies = watch_copies + 1'b1;
      end
    end
  end

  assign watch_picked   = picked[watch_r];
  assign watch_listed   = listed[watch_r];
  assign watch_dut_free = u_seg.state_r[watch_r] == SEG_FREE;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (i_rst_n && started_r) begin
      // A granted segment was referenced by nobody
      if (watch_granted) begin
        a_grant_free : assert (wstate_r == WATCH_FREE);
      end

      // Every committed window is announced once, to its own site
      if (commit_valid && (commit.seg == watch_r)) begin
        a_commit_once :
        assert ((wstate_r == WATCH_CLAIMING) && !wnoticed_r && (commit.site == wsite_r));
      end
      if (wheader_r) begin
        a_commit_sent : assert (commit_valid && (commit.seg == watch_r));
      end

      // No segment is freed while it is referenced
      case (wstate_r)
        WATCH_WRITING: begin
          a_writing_held :
          assert ((u_seg.state_r[watch_r] == SEG_WRITING) && (u_seg.owner_r[watch_r] == wsite_r));
        end
        WATCH_CLAIMING: begin
          a_claiming_held :
          assert ((u_seg.state_r[watch_r] == SEG_CLAIMING) && (u_seg.owner_r[watch_r] == wsite_r));
        end
        WATCH_COMMITTED: begin
          a_referenced_held :
          assert ((u_seg.state_r[watch_r] == SEG_COMMITTED)
                                      && (u_seg.refcnt_r[watch_r] == wrefs_r)
                                      && (u_seg.owner_r[watch_r] == wsite_r)
                                      && !u_seg.pend_r[watch_r]);
        end
        WATCH_DROPPED: begin
          a_dropped_owner :
          assert ((u_seg.owner_r[watch_r] == wsite_r)
                                    && ((u_seg.state_r[watch_r] == SEG_COMMITTED)
                                        || (watch_dut_free && watch_picked)));
        end
        default: begin
          if (!watch_granted) begin
            a_free_free : assert (watch_dut_free);
          end
        end
      endcase

      // None leaks
      a_count_total : assert (32'(free_count) + 32'(used_total) == NUM_SEG);
      a_listed_once : assert (watch_copies == count_t'(watch_listed));
      a_free_listed : assert (free_count == listed_count);
      a_site_used : assert (site_used == held_count);
      a_list_pointers :
      assert ((free_count <= count_t'(NUM_SEG)) && (seg_id_t'(list_end) == u_seg.list_wr_r));
      if (watch_picked || u_seg.pend_r[watch_r]) begin
        a_pending_free :
        assert (watch_dut_free && ((wstate_r == WATCH_FREE) || (wstate_r == WATCH_DROPPED)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Strengthening invariants
  // ---------------------------------------------------------------------------
  // The watched-segment properties say nothing of the other segments, so an
  // induction step could start with one of them on the list twice or picked
  // while held. These close that gap over every segment.
  if (INDUCT) begin : g_induct
    count_t copies[NUM_SEG];

    always_comb begin
      for (int i = 0; i < NUM_SEG; i++) begin
        copies[i] = '0;
      end
      for (int j = 0; j < NUM_SEG; j++) begin
        count_t position;
        position = count_t'(j);
        if (position < count_t'(u_seg.list_rd_r)) begin
          position = position + count_t'(NUM_SEG);
        end
        if (position < list_end) begin
          copies[u_seg.list_r[j]] = copies[u_seg.list_r[j]] + 1'b1;
        end
      end
    end

    for (genvar i = 0; i < NUM_SEG; i++) begin : g_seg
      always_comb begin
        if (i_rst_n && started_r) begin
          a_all_listed_once : assert (copies[i] == count_t'(listed[i]));
          a_all_pending_free :
          assert (!(picked[i] || u_seg.pend_r[i]) || (u_seg.state_r[i] == SEG_FREE));
          a_picked_done : assert (!(picked[i] && u_seg.pend_r[i]));
        end
      end
    end

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      always_comb begin
        if (i_rst_n && started_r && alloc_ok[p] && (alloc_seg[p] == watch_r)) begin
          a_granted_held :
          assert ((u_seg.state_r[watch_r] == SEG_WRITING) && (u_seg.owner_r[watch_r] == site_t'(p)));
        end
      end
    end

    for (genvar s = 0; s < NUM_SITES; s++) begin : g_site
      always_comb begin
        if (i_rst_n && started_r) begin
          a_flushed_used : assert (site_flushed[s] == (site_used[s] == '0));
        end
      end
    end

    always_comb begin
      if (i_rst_n && started_r) begin
        a_ok_onehot : assert ((alloc_ok & (alloc_ok - 1'b1)) == '0);
        a_commit_header : assert ((commit_valid && (commit.seg == watch_r)) == wheader_r);
        a_refs_range : assert ((wstate_r <= WATCH_DROPPED) && (32'(wrefs_r) <= CTX_PER_SITE));
        a_pick_site :
        assert (!u_seg.pick_valid_r || (u_seg.pick_site_r == u_seg.owner_r[u_seg.pick_seg_r]));
      end
    end
  end

endmodule
