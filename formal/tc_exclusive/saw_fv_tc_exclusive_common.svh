// =============================================================================
// saw_fv_tc_exclusive_common.svh : cache, stand-ins and ownership checks
// =============================================================================

// The including harness declares rd, maint, ctx_cfg, slot_base, swap_old_base
// and swap_pending ahead of this file, and defines TAG_SETS, tag_set_t,
// tag_set, cache_set and gone for its own sizes and invalidate bookkeeping.
localparam int unsigned BEAT_W = $clog2(LINE_BEATS);

// -----------------------------------------------------------------------------
// Reset at the start
// -----------------------------------------------------------------------------
logic started_r = 1'b0;

always_ff @(posedge i_clk) begin
  started_r <= 1'b1;
end

always_comb begin
  if (!started_r) begin
    assume (!i_rst_n);
  end
end

// -----------------------------------------------------------------------------
// Cache
// -----------------------------------------------------------------------------
logic                           rd_ready;
logic                           rsp_valid;
tc_rsp_t                        rsp;
logic                           maint_ready;
logic                           poison_valid;
logic           [  NUM_CTX-1:0] poison_ctx;
logic           [NUM_SITES-1:0] site_clean;
logic                           touch_done_valid;
tc_touch_done_t                 touch_done;
logic                           arvalid;
logic           [  TC_ID_W-1:0] arid;
addr_t                          araddr;
logic           [          7:0] arlen;
logic           [          2:0] arsize;
logic           [          1:0] arburst;
logic                           rready;
logic                           rlast;

saw_tc u_tc (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_rd_valid        (i_rd_valid),
    .o_rd_ready        (rd_ready),
    .i_rd              (rd),
    .o_rsp_valid       (rsp_valid),
    .o_rsp             (rsp),
    .i_run_valid       (i_run_valid),
    .i_run_slot        (i_run_slot),
    .i_cancel          (i_cancel),
    .i_slot_base_valid (i_slot_valid),
    .i_slot_base       (slot_base),
    .i_ctx_cfg         (ctx_cfg),
    .i_maint_valid     (i_maint_valid),
    .o_maint_ready     (maint_ready),
    .i_maint           (maint),
    .i_swap_valid      (i_swap_valid),
    .i_swap_ctx        (i_swap_ctx),
    .i_swap_old_base   (swap_old_base),
    .o_swap_pending    (swap_pending),
    .o_poison_valid    (poison_valid),
    .o_poison_ctx      (poison_ctx),
    .o_site_clean      (site_clean),
    .o_touch_done_valid(touch_done_valid),
    .o_touch_done      (touch_done),
    .o_arvalid         (arvalid),
    .i_arready         (i_arready),
    .o_arid            (arid),
    .o_araddr          (araddr),
    .o_arlen           (arlen),
    .o_arsize          (arsize),
    .o_arburst         (arburst),
    .i_rvalid          (i_rvalid),
    .o_rready          (rready),
    .i_rid             (i_rid),
    .i_rdata           ('0),
    .i_rresp           (i_rresp),
    .i_rlast           (rlast)
);

// -----------------------------------------------------------------------------
// Requester and memory behaviour
// -----------------------------------------------------------------------------
logic                      touch_accept;
logic                      rd_held_r;
tc_req_t                   rd_last_r;
logic                      maint_held_r;
tc_maint_t                 maint_last_r;
logic      [NUM_SITES-1:0] touch_open_r;
logic      [ TC_MSHRS-1:0] burst_open_r;
logic      [   BEAT_W-1:0] burst_beat_r [TC_MSHRS];

assign touch_accept = i_maint_valid && maint_ready && (i_maint_op == TCM_TOUCH);
assign rlast = burst_beat_r[i_rid] == BEAT_W'(LINE_BEATS - 1);

always_ff @(posedge i_clk) begin
  if (!i_rst_n) begin
    rd_held_r    <= 1'b0;
    maint_held_r <= 1'b0;
    burst_open_r <= '0;
    touch_open_r <= '0;
    for (int m = 0; m < TC_MSHRS; m++) begin
      burst_beat_r[m] <= '0;
    end
  end else begin
    rd_held_r    <= i_rd_valid && !rd_ready;
    maint_held_r <= i_maint_valid && !maint_ready;
    if (touch_done_valid) begin
      touch_open_r[ctx_site(touch_done.ctx)] <= 1'b0;
    end
    if (touch_accept) begin
      touch_open_r[i_maint_site] <= 1'b1;
    end
    if (arvalid && i_arready) begin
      burst_open_r[arid] <= 1'b1;
      burst_beat_r[arid] <= '0;
    end
    if (i_rvalid && rready) begin
      burst_beat_r[i_rid] <= burst_beat_r[i_rid] + 1'b1;
      if (rlast) begin
        burst_open_r[i_rid] <= 1'b0;
      end
    end
  end
  rd_last_r    <= rd;
  maint_last_r <= maint;
end

always_comb begin
  if (i_rst_n) begin
    // Requests hold until taken
    if (rd_held_r) begin
      assume (i_rd_valid && (rd == rd_last_r));
    end
    if (maint_held_r) begin
      assume (i_maint_valid && (maint == maint_last_r));
    end
    if (i_rd_valid) begin
      assume (32'(rd.slot) < TC_STREAMS);
    end
    assume (32'(i_run_slot) < TC_STREAMS);

    // A touch names its context's site, and a site has one touch open
    // until its end is reported
    if (i_maint_valid && (i_maint_op == TCM_TOUCH)) begin
      assume (i_maint_site == ctx_site(i_maint_ctx));
      assume (!touch_open_r[i_maint_site] || (touch_done_valid && (ctx_site(
          touch_done.ctx
      ) == i_maint_site)));
    end

    // TMPL_BASE is not rewritten while its swap is pending
    if (i_swap_valid) begin
      assume (!swap_pending[i_swap_ctx]);
    end

    // Read data only for an open burst, while ready
    if (i_rvalid) begin
      assume (burst_open_r[i_rid] && rready && (i_rresp != RESP_EXOKAY));
    end
  end
end

// -----------------------------------------------------------------------------
// Tag RAMs
// -----------------------------------------------------------------------------
// The RAM wrappers are cut points. The tag RAMs are modelled here over the
// rows that tag_set maps the cache sets onto, with the wrapper's timing: read
// data one cycle after an enable without write, held until the next read.
// Data RAM contents are free, because no property depends on them.
tag_entry_t tag_mem_r [TC_WAYS] [TAG_SETS];
tag_entry_t tag_read_r[TC_WAYS];

always_ff @(posedge i_clk) begin
  for (int w = 0; w < TC_WAYS; w++) begin
    if (u_tc.u_lookup.tag_en[w]) begin
      if (u_tc.u_lookup.tag_we[w]) begin
        tag_mem_r[w][tag_set(u_tc.u_lookup.tag_addr)] <= u_tc.u_lookup.tag_wdata;
      end else begin
        tag_read_r[w] <= tag_mem_r[w][tag_set(u_tc.u_lookup.tag_addr)];
      end
    end
  end
end

always_comb begin
  for (int w = 0; w < TC_WAYS; w++) begin
    assume (u_tc.u_lookup.tag_rdata[w] == tag_read_r[w]);
  end
end

// -----------------------------------------------------------------------------
// Ownership properties
// -----------------------------------------------------------------------------
// The owner check is asserted by each harness, because the whole-cache one
// also covers the sets that must stay empty.
logic unique_ok;
logic owner_ok;
logic lines_ok;
logic bits_ok;

always_comb begin
  unique_ok = 1'b1;
  owner_ok  = 1'b1;
  lines_ok  = 1'b1;
  bits_ok   = 1'b1;
  for (int t = 0; t < TAG_SETS; t++) begin
    for (int w = 0; w < TC_WAYS; w++) begin
      tc_set_t    set;
      logic       line_valid;
      ctx_id_t    line_owner;
      tag_entry_t line_tag;
      set        = cache_set(tag_set_t'(t));
      line_valid = u_tc.u_lookup.u_repl.valid_r[set][w];
      line_owner = u_tc.u_lookup.u_repl.owner_r[set][w];
      line_tag   = tag_mem_r[w][t];

      // One owner, the context in the line's tag
      if (line_valid && (line_owner != line_tag.ctx)) begin
        owner_ok = 1'b0;
      end

      // No owner whose invalidate has completed
      if (line_valid && gone(line_owner)) begin
        lines_ok = 1'b0;
      end

      // One valid way per tag and owner
      for (int v = w + 1; v < TC_WAYS; v++) begin
        if (line_valid && u_tc.u_lookup.u_repl.valid_r[set][v] && (tag_mem_r[v][t] == line_tag))
            begin
          unique_ok = 1'b0;
        end
      end
    end
  end

  // Requester bits name live contexts only
  for (int m = 0; m < TC_MSHRS; m++) begin
    if ((u_tc.u_mshr.state_r[m] != MSHR_FREE) && u_tc.u_mshr.want_r[m] && gone(
            u_tc.u_mshr.ctx_r[m]
        )) begin
      bits_ok = 1'b0;
    end
  end
end

always_comb begin
  if (i_rst_n && started_r) begin
    a_unique_tag : assert (unique_ok);
    a_gone_lines : assert (lines_ok);
    a_gone_requests : assert (bits_ok);
  end
end
