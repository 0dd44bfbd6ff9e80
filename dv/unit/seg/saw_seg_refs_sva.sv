// =============================================================================
// saw_seg_refs_sva.sv : segment reference checks bound to saw_seg
// =============================================================================

module saw_seg_refs_sva
  import saw_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic       [NUM_PORTS-1:0] i_alloc_req,
    input logic       [NUM_PORTS-1:0] o_alloc_ack,
    input logic       [NUM_PORTS-1:0] o_alloc_ok,
    input seg_id_t                    o_alloc_seg    [NUM_PORTS],
    input logic       [NUM_PORTS-1:0] i_wr_valid,
    input logic       [NUM_PORTS-1:0] o_wr_ready,
    input seg_wr_t                    i_wr           [NUM_PORTS],
    input logic                       o_commit_valid,
    input commit_t                    o_commit,
    input logic                       i_claim_valid,
    input claim_t                     i_claim,
    input logic                       i_release_valid,
    input seg_id_t                    i_release_seg,
    input logic                       i_ld_valid,
    input seg_rd_t                    i_ld,
    input logic       [NUM_SITES-1:0] i_site_flush,
    input logic       [NUM_SITES-1:0] o_site_flushed,
    input logic       [SEG_CNT_W-1:0] o_free_count,
    input logic       [SEG_CNT_W-1:0] o_site_used    [NUM_SITES],
    input seg_state_e                 state_r        [  NUM_SEG],
    input logic       [   SITE_W-1:0] owner_r        [  NUM_SEG],
    input logic       [ REFCNT_W-1:0] refcnt_r       [  NUM_SEG],
    input logic       [  NUM_SEG-1:0] pend_r,
    input logic                       pick_valid_r,
    input seg_id_t                    pick_seg_r,
    input logic       [   SITE_W-1:0] pick_site_r,
    input seg_id_t                    list_r         [  NUM_SEG],
    input seg_id_t                    list_rd_r,
    input seg_id_t                    list_wr_r
);

  typedef logic [SEG_CNT_W-1:0] count_t;
  typedef logic [SITE_W-1:0] site_t;
  typedef logic [REFCNT_W-1:0] refcnt_t;

  typedef enum logic [2:0] {
    REF_FREE      = 3'd0,
    REF_WRITING   = 3'd1,
    REF_CLAIMING  = 3'd2,
    REF_COMMITTED = 3'd3,
    REF_DROPPED   = 3'd4
  } ref_state_e;

  // ---------------------------------------------------------------------------
  // Claims model
  // ---------------------------------------------------------------------------
  // Every segment as the claims of saw_ctx see it, kept from the ports alone
  ref_state_e               ref_r          [NUM_SEG];
  ref_state_e               ref_nxt        [NUM_SEG];
  site_t                    site_r         [NUM_SEG];
  site_t                    site_nxt       [NUM_SEG];
  refcnt_t                  refs_r         [NUM_SEG];
  refcnt_t                  refs_nxt       [NUM_SEG];
  logic       [NUM_SEG-1:0] noticed_r;
  logic       [NUM_SEG-1:0] noticed_nxt;
  logic                     header_r;
  seg_id_t                  header_seg_r;
  logic                     header_nxt;
  seg_id_t                  header_seg_nxt;

  always_comb begin
    header_nxt     = 1'b0;
    header_seg_nxt = header_seg_r;
    for (int i = 0; i < NUM_SEG; i++) begin
      logic granted;
      logic header;
      logic cancel;
      logic flush;

      ref_nxt[i]     = ref_r[i];
      site_nxt[i]    = site_r[i];
      refs_nxt[i]    = refs_r[i];
      noticed_nxt[i] = noticed_r[i];
      granted        = 1'b0;
      header         = 1'b0;
      cancel         = 1'b0;
      flush          = i_site_flush[site_r[i]];

      for (int p = 0; p < NUM_PORTS; p++) begin
        if (o_alloc_ok[p] && (o_alloc_seg[p] == seg_id_t'(i))) begin
          granted     = 1'b1;
          site_nxt[i] = site_t'(p);
        end
        if (i_wr_valid[p] && o_wr_ready[p] && (i_wr[p].seg == seg_id_t'(i))) begin
          header = header || (i_wr[p].kind == WR_HEADER);
          cancel = cancel || (i_wr[p].kind == WR_CANCEL);
        end
      end
      if (granted) begin
        ref_nxt[i] = REF_WRITING;
      end

      if (header) begin
        if (flush) begin
          ref_nxt[i] = REF_FREE;
        end else begin
          ref_nxt[i]     = REF_CLAIMING;
          noticed_nxt[i] = 1'b0;
          header_nxt     = 1'b1;
          header_seg_nxt = seg_id_t'(i);
        end
      end
      if (cancel) begin
        ref_nxt[i] = REF_FREE;
      end

      if (o_commit_valid && (o_commit.seg == seg_id_t'(i))) begin
        noticed_nxt[i] = 1'b1;
      end

      if (i_claim_valid && (i_claim.seg == seg_id_t'(i))) begin
        if (i_claim.count == '0) begin
          ref_nxt[i] = REF_FREE;
        end else begin
          ref_nxt[i]  = REF_COMMITTED;
          refs_nxt[i] = i_claim.count;
        end
      end
      if (i_release_valid && (i_release_seg == seg_id_t'(i))) begin
        refs_nxt[i] = refs_nxt[i] - 1'b1;
        if (refs_nxt[i] == '0) begin
          ref_nxt[i] = REF_FREE;
        end
      end

      // A flush drops the claims of its site, and the buffer frees the
      // segment in its own time
      if (flush && (ref_r[i] == REF_COMMITTED) && (ref_nxt[i] == REF_COMMITTED)) begin
        ref_nxt[i] = REF_DROPPED;
      end
      if ((ref_r[i] == REF_DROPPED) && (state_r[i] == SEG_FREE)) begin
        ref_nxt[i] = REF_FREE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_SEG; i++) begin
        ref_r[i]  <= REF_FREE;
        site_r[i] <= '0;
        refs_r[i] <= '0;
      end
      noticed_r    <= '0;
      header_r     <= 1'b0;
      header_seg_r <= '0;
    end else begin
      ref_r        <= ref_nxt;
      site_r       <= site_nxt;
      refs_r       <= refs_nxt;
      noticed_r    <= noticed_nxt;
      header_r     <= header_nxt;
      header_seg_r <= header_seg_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The formal harness assumes these of the units around the buffer.
  logic    [NUM_PORTS-1:0] req_held_r;
  logic    [NUM_PORTS-1:0] wr_held_r;
  seg_wr_t                 wr_last_r       [NUM_PORTS];
  logic    [NUM_SITES-1:0] flush_held_r;
  logic    [NUM_PORTS-1:0] env_write_bad;
  logic                    env_claim_bad;
  logic                    env_release_bad;
  logic                    env_load_bad;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_held_r   <= '0;
      wr_held_r    <= '0;
      flush_held_r <= '0;
    end else begin
      req_held_r   <= i_alloc_req & ~o_alloc_ack;
      wr_held_r    <= i_wr_valid & ~o_wr_ready;
      flush_held_r <= i_site_flush & ~o_site_flushed;
    end
    wr_last_r <= i_wr;
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      env_write_bad[p] = i_wr_valid[p]
                         && ((i_wr[p].kind == wr_kind_e'(2'd3))
                             || ((i_wr[p].kind == WR_DATA)
                                 && ((i_wr[p].row == '0) || (32'(i_wr[p].row) > WIN_ROWS)))
                             || (ref_r[i_wr[p].seg] != REF_WRITING)
                             || (site_r[i_wr[p].seg] != site_t'(p)));
    end
    env_claim_bad = i_claim_valid
                    && ((32'(i_claim.count) > CTX_PER_SITE)
                        || (ref_r[i_claim.seg] != REF_CLAIMING) || !noticed_r[i_claim.seg]);
    env_release_bad = i_release_valid
                      && !(((ref_r[i_release_seg] == REF_COMMITTED)
                            && (refs_r[i_release_seg] != '0))
                           || (i_claim_valid && (i_claim.seg == i_release_seg)
                               && (i_claim.count != '0)));
    env_load_bad = i_ld_valid && (ref_r[i_ld.seg] != REF_COMMITTED);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_env_request_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) req_held_r[p] |-> i_alloc_req[p]);

    a_env_write_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     wr_held_r[p] |-> i_wr_valid[p] && (i_wr[p] == wr_last_r[p]));

    a_env_write_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !env_write_bad[p]);
  end

  for (genvar s = 0; s < NUM_SITES; s++) begin : g_site
    a_env_flush_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     flush_held_r[s] && !o_site_flushed[s] |-> i_site_flush[s]);
  end

  a_env_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !env_claim_bad);

  a_env_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !env_release_bad);

  a_env_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !env_load_bad);

  // ---------------------------------------------------------------------------
  // Segment census
  // ---------------------------------------------------------------------------
  logic   [NUM_SEG-1:0] picked;
  logic   [NUM_SEG-1:0] listed;
  count_t               copies       [  NUM_SEG];
  count_t               listed_count;
  count_t               held_count   [NUM_SITES];
  logic   [SEG_CNT_W:0] used_total;
  count_t               list_end;

  assign list_end = count_t'(list_rd_r) + o_free_count;

  always_comb begin
    listed_count = '0;
    for (int s = 0; s < NUM_SITES; s++) begin
      held_count[s] = '0;
    end
    for (int i = 0; i < NUM_SEG; i++) begin
      picked[i] = pick_valid_r && (pick_seg_r == seg_id_t'(i));
      listed[i] = (state_r[i] == SEG_FREE) && !pend_r[i] && !picked[i];
      copies[i] = '0;
      listed_count = listed_count + count_t'(listed[i]);
      held_count[owner_r[i]] = held_count[owner_r[i]] + count_t'(!listed[i]);
    end
    for (int j = 0; j < NUM_SEG; j++) begin
      count_t position;
      position = count_t'(j);
      if (position < count_t'(list_rd_r)) begin
        position = position + count_t'(NUM_SEG);
      end
      if (position < list_end) begin
        copies[list_r[j]] = copies[list_r[j]] + 1'b1;
      end
    end
    used_total = '0;
    for (int s = 0; s < NUM_SITES; s++) begin
      used_total = used_total + (SEG_CNT_W + 1)'(o_site_used[s]);
    end
  end

  // ---------------------------------------------------------------------------
  // Per-segment checks
  // ---------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] grant_bad;
  logic                 commit_bad;
  logic [  NUM_SEG-1:0] writing_bad;
  logic [  NUM_SEG-1:0] claiming_bad;
  logic [  NUM_SEG-1:0] referenced_bad;
  logic [  NUM_SEG-1:0] dropped_bad;
  logic [  NUM_SEG-1:0] free_bad;
  logic [  NUM_SEG-1:0] pending_bad;
  logic [  NUM_SEG-1:0] listed_bad;
  logic [  NUM_SEG-1:0] picked_bad;
  logic [  NUM_SEG-1:0] refs_bad;
  logic [NUM_SITES-1:0] used_bad;
  logic [NUM_SITES-1:0] flushed_bad;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      grant_bad[p] = o_alloc_ok[p] && (ref_r[o_alloc_seg[p]] != REF_FREE);
    end
    commit_bad = o_commit_valid
                 && ((ref_r[o_commit.seg] != REF_CLAIMING) || noticed_r[o_commit.seg]
                     || (o_commit.site != site_r[o_commit.seg]));

    for (int i = 0; i < NUM_SEG; i++) begin
      logic granted_now;
      granted_now = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        granted_now = granted_now || (o_alloc_ok[p] && (o_alloc_seg[p] == seg_id_t'(i)));
      end
      writing_bad[i] = (ref_r[i] == REF_WRITING)
                       && ((state_r[i] != SEG_WRITING) || (owner_r[i] != site_r[i]));
      claiming_bad[i] = (ref_r[i] == REF_CLAIMING)
                        && ((state_r[i] != SEG_CLAIMING) || (owner_r[i] != site_r[i]));
      referenced_bad[i] = (ref_r[i] == REF_COMMITTED)
                          && ((state_r[i] != SEG_COMMITTED) || (refcnt_r[i] != refs_r[i])
                              || (owner_r[i] != site_r[i]) || pend_r[i]);
      dropped_bad[i] = (ref_r[i] == REF_DROPPED)
                       && ((owner_r[i] != site_r[i])
                           || !((state_r[i] == SEG_COMMITTED)
                                || ((state_r[i] == SEG_FREE) && picked[i])));
      free_bad[i] = (ref_r[i] == REF_FREE) && !granted_now && (state_r[i] != SEG_FREE);
      pending_bad[i] = (picked[i] || pend_r[i])
                       && ((state_r[i] != SEG_FREE)
                           || ((ref_r[i] != REF_FREE) && (ref_r[i] != REF_DROPPED)));
      listed_bad[i] = copies[i] != count_t'(listed[i]);
      picked_bad[i] = picked[i] && pend_r[i];
      refs_bad[i] = (ref_r[i] > REF_DROPPED) || (32'(refs_r[i]) > CTX_PER_SITE);
    end
    for (int s = 0; s < NUM_SITES; s++) begin
      used_bad[s]    = o_site_used[s] != held_count[s];
      flushed_bad[s] = o_site_flushed[s] != (o_site_used[s] == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_grant_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_bad == '0);

  a_commit_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !commit_bad);

  a_commit_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   header_r |-> o_commit_valid && (o_commit.seg == header_seg_r));

  a_writing_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writing_bad == '0);

  a_claiming_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claiming_bad == '0);

  a_referenced_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) referenced_bad == '0);

  a_dropped_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dropped_bad == '0);

  a_free_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_bad == '0);

  a_pending_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_bad == '0);

  a_count_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(o_free_count) + 32'(used_total) == NUM_SEG);

  a_free_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_count == listed_count);

  a_site_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_bad == '0);

  a_listed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) listed_bad == '0);

  a_list_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_free_count <= count_t'(NUM_SEG)) && (seg_id_t'(list_end) == list_wr_r));

  // Invariants of the unbounded proof
  a_picked_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) picked_bad == '0);

  a_refs_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refs_bad == '0);

  a_flushed_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flushed_bad == '0);

  a_ok_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_alloc_ok));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_held
    a_granted_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_alloc_ok[p] |-> (state_r[o_alloc_seg[p]] == SEG_WRITING)
                                       && (owner_r[o_alloc_seg[p]] == site_t'(p)));
  end

  a_commit_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_commit_valid |-> header_r && (o_commit.seg == header_seg_r));

  a_pick_site :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pick_valid_r |-> pick_site_r == owner_r[pick_seg_r]);

endmodule

bind saw_seg saw_seg_refs_sva u_refs_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_alloc_req    (i_alloc_req),
    .o_alloc_ack    (o_alloc_ack),
    .o_alloc_ok     (o_alloc_ok),
    .o_alloc_seg    (o_alloc_seg),
    .i_wr_valid     (i_wr_valid),
    .o_wr_ready     (o_wr_ready),
    .i_wr           (i_wr),
    .o_commit_valid (o_commit_valid),
    .o_commit       (o_commit),
    .i_claim_valid  (i_claim_valid),
    .i_claim        (i_claim),
    .i_release_valid(i_release_valid),
    .i_release_seg  (i_release_seg),
    .i_ld_valid     (i_ld_valid),
    .i_ld           (i_ld),
    .i_site_flush   (i_site_flush),
    .o_site_flushed (o_site_flushed),
    .o_free_count   (o_free_count),
    .o_site_used    (o_site_used),
    .state_r        (state_r),
    .owner_r        (owner_r),
    .refcnt_r       (refcnt_r),
    .pend_r         (pend_r),
    .pick_valid_r   (pick_valid_r),
    .pick_seg_r     (pick_seg_r),
    .pick_site_r    (pick_site_r),
    .list_r         (list_r),
    .list_rd_r      (list_rd_r),
    .list_wr_r      (list_wr_r)
);
