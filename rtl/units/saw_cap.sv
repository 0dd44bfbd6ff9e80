// =============================================================================
// saw_cap.sv : capture port with trigger and window staging
// =============================================================================

module saw_cap
  import saw_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Sample stream
    input  logic               i_tvalid,
    output logic               o_tready,
    input  logic [TDATA_W-1:0] i_tdata,

    // Configuration and site reset
    input cap_cfg_t i_cfg,
    input logic     i_site_rst,
    input logic     i_site_keep,

    // Segment allocation
    output logic    o_alloc_req,
    input  logic    i_alloc_ack,
    input  logic    i_alloc_ok,
    input  seg_id_t i_alloc_seg,

    // Row writes
    output logic    o_wr_valid,
    input  logic    i_wr_ready,
    output seg_wr_t o_wr,

    output cap_cnt_t o_cnt
);

  localparam int unsigned HIST_BEATS = WIN_ROWS + 4;
  localparam int unsigned HIST_W = $clog2(HIST_BEATS);
  localparam int unsigned STAGE_DEPTH = WIN_ROWS + 4;
  localparam int unsigned WIN_SLOTS = 4;
  localparam int unsigned TAG_W = $clog2(WIN_SLOTS);
  localparam int unsigned HOLD_W = 17;
  localparam int unsigned TS_W = HDR_TS_W;
  localparam int unsigned BEAT_IDX_W = TS_W - LANE_IDX_W;
  localparam int unsigned SLACK_W = 8;
  localparam int unsigned OFFSET_W = 9;
  localparam int unsigned OFFSET_BEATS_W = OFFSET_W - LANE_IDX_W;
  localparam int unsigned STAGE_W = TAG_W + SEG_ROW_W + TDATA_W;
  localparam int unsigned CNT_W = 32;

  typedef logic [HIST_W-1:0] slot_idx_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [TS_W-1:0] ts_t;
  typedef logic signed [SLACK_W-1:0] slack_t;
  typedef logic [CNT_W-1:0] count_t;
  typedef logic [HDR_SEQ_W-1:0] seq_t;

  typedef enum logic [1:0] {
    WIN_FREE  = 2'd0,
    WIN_WAIT  = 2'd1,
    WIN_OK    = 2'd2,
    WIN_NOSEG = 2'd3
  } win_state_e;

  typedef struct packed {
    tag_t                 tag;
    logic [SEG_ROW_W-1:0] row;
    beat_t                data;
  } stage_t;

  function automatic slot_idx_t slot_inc(input slot_idx_t slot);
    return (slot == slot_idx_t'(HIST_BEATS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Stream acceptance
  // ---------------------------------------------------------------------------
  logic tready_r;
  logic accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tready_r <= 1'b0;
    end else begin
      tready_r <= i_cfg.enable && !i_site_rst;
    end
  end

  // The site reset is taken straight into TREADY, because the register that
  // raises it also sets SITE_STATUS.IN_RESET and cancels the windows.
  assign o_tready = tready_r && i_rst_n && !i_site_rst;
  assign accept   = i_tvalid && o_tready;

  // ---------------------------------------------------------------------------
  // Detector
  // ---------------------------------------------------------------------------
  logic  [    HOLD_W-1:0] holdoff_r;
  logic  [  OFFSET_W-1:0] pre;
  logic                   det_valid;
  beat_t                  det_beat;
  logic                   det_trig;
  logic  [LANE_IDX_W-1:0] det_lane;

  // The effective holdoff is registered. A beat needs six cycles to reach
  // the trigger decision, so the value is current for the first beat after
  // reset and a change applies within two cycles.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holdoff_r <= HOLD_W'(WIN_LEN);
    end else if (i_cfg.holdoff < 16'(WIN_LEN)) begin
      holdoff_r <= HOLD_W'(WIN_LEN);
    end else begin
      holdoff_r <= HOLD_W'(i_cfg.holdoff);
    end
  end

  assign pre = (32'(i_cfg.pre) > WIN_LEN - 1) ? OFFSET_W'(WIN_LEN - 1) : OFFSET_W'(i_cfg.pre);

  saw_cap_detect #(
      .HOLD_W(HOLD_W)
  ) u_detect (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (accept),
      .i_beat     (beat_t'(i_tdata)),
      .i_threshold(i_cfg.threshold),
      .i_holdoff  (holdoff_r),
      .o_valid    (det_valid),
      .o_beat     (det_beat),
      .o_trig     (det_trig),
      .o_lane     (det_lane)
  );

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  // Beats enter the history as they leave the detector, so a trigger finds
  // its own beat already stored and needs at most W/8 older ones.
  beat_t                      hist_r       [HIST_BEATS];
  logic      [HIST_BEATS-1:0] hist_valid_r;
  slot_idx_t                  det_slot_r;
  logic      [BEAT_IDX_W-1:0] det_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_valid_r <= '0;
      det_slot_r   <= '0;
      det_index_r  <= '0;
    end else if (det_valid) begin
      hist_valid_r[det_slot_r] <= 1'b1;
      det_slot_r               <= slot_inc(det_slot_r);
      det_index_r              <= det_index_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (det_valid) begin
      hist_r[det_slot_r] <= det_beat;
    end
  end

  // ---------------------------------------------------------------------------
  // Trigger register
  // ---------------------------------------------------------------------------
  logic                     trig_valid_r;
  ts_t                      trig_ts_r;
  slot_idx_t                trig_slot_r;
  logic      [OFFSET_W-1:0] trig_offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_valid_r <= 1'b0;
    end else begin
      trig_valid_r <= det_valid && det_trig;
    end
  end

  always_ff @(posedge i_clk) begin
    if (det_valid && det_trig) begin
      trig_ts_r     <= {det_index_r, det_lane};
      trig_slot_r   <= det_slot_r;
      trig_offset_r <= OFFSET_W'(det_lane) - pre;
    end
  end

  // ---------------------------------------------------------------------------
  // Window table
  // ---------------------------------------------------------------------------
  win_state_e                       win_state_r   [WIN_SLOTS];
  seg_id_t                          win_seg_r     [WIN_SLOTS];
  ts_t                              win_ts_r      [WIN_SLOTS];
  logic        [     WIN_SLOTS-1:0] win_closed_r;
  logic        [     WIN_SLOTS-1:0] win_dropped_r;
  logic        [     WIN_SLOTS-1:0] win_cancel_r;
  tag_t                             win_new_r;
  tag_t                             win_req_r;
  tag_t                             win_out_r;
  logic                             alloc_req_r;

  // ---------------------------------------------------------------------------
  // Extractor
  // ---------------------------------------------------------------------------
  // Row k of a window holds samples s0 + 8k to s0 + 8k + 7, taken from the
  // beat holding s0 + 8k and the one after it. ext_slack_r is the newest
  // stored beat minus the last beat the current row needs, so a row can go
  // out once it is zero or above.
  logic                             ext_active_r;
  tag_t                             ext_tag_r;
  slot_idx_t                        ext_slot_r;
  logic        [    LANE_IDX_W-1:0] ext_shift_r;
  logic        [     SEG_ROW_W-1:0] ext_row_r;
  slack_t                           ext_slack_r;

  logic                             start;
  logic                             start_drop;
  logic                             ext_free;
  logic                             ext_ready;
  logic                             ext_stop;
  logic                             ext_push;
  logic                             ext_full_drop;
  logic                             ext_close;
  logic                             ext_last;
  beat_t                            row_lo;
  beat_t                            row_hi;
  beat_t                            row_data;
  logic signed [      OFFSET_W-1:0] load_offset;
  logic signed [OFFSET_BEATS_W-1:0] load_beats;
  logic        [    LANE_IDX_W-1:0] load_shift;
  slot_idx_t                        load_slot;
  slack_t                           load_need;
  logic signed [      OFFSET_W-1:0] load_sum;

  logic                             stage_full;
  logic                             stage_empty;
  stage_t                           stage_head;
  logic                             stage_pop;

  assign ext_ready = ext_active_r && (ext_slack_r >= 0);
  assign ext_stop = ext_active_r && ((win_state_r[ext_tag_r] == WIN_NOSEG) || i_site_rst);
  assign ext_full_drop = ext_ready && !ext_stop && stage_full;
  assign ext_push = ext_ready && !ext_stop && !stage_full;
  assign ext_last = (ext_row_r == SEG_ROW_W'(WIN_ROWS));
  assign ext_close = ext_stop || ext_full_drop || (ext_push && ext_last);
  assign ext_free = !ext_active_r || ext_close;

  // Holdoff keeps triggers at least W samples apart, so the previous window
  // has its last row out by the time the next one starts. start_drop only
  // guards against a full window table.
  assign start = trig_valid_r && !i_site_rst && ext_free && (win_state_r[win_new_r] == WIN_FREE);
  assign start_drop = trig_valid_r && !i_site_rst && !start;

  always_comb begin
    load_offset = trig_offset_r;
    load_beats  = load_offset[OFFSET_W-1:LANE_IDX_W];
    load_shift  = load_offset[LANE_IDX_W-1:0];
    load_sum    = OFFSET_W'(load_beats) + signed'(OFFSET_W'(trig_slot_r));
    if (load_sum < 0) begin
      load_slot = slot_idx_t'(load_sum + OFFSET_W'(HIST_BEATS));
    end else begin
      load_slot = slot_idx_t'(load_sum);
    end
    load_need = slack_t'(load_beats) + slack_t'(load_shift != '0);
  end

  always_comb begin
    row_lo = '0;
    row_hi = '0;
    if (hist_valid_r[ext_slot_r]) begin
      row_lo = hist_r[ext_slot_r];
    end
    if (hist_valid_r[slot_inc(ext_slot_r)]) begin
      row_hi = hist_r[slot_inc(ext_slot_r)];
    end
    for (int l = 0; l < LANES; l++) begin
      logic [LANE_IDX_W:0] pick;
      pick = (LANE_IDX_W + 1)'(l) + (LANE_IDX_W + 1)'(ext_shift_r);
      row_data[l] = pick[LANE_IDX_W] ? row_hi[pick[LANE_IDX_W-1:0]] : row_lo[pick[LANE_IDX_W-1:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ext_active_r <= 1'b0;
      ext_tag_r    <= '0;
      ext_slot_r   <= '0;
      ext_shift_r  <= '0;
      ext_row_r    <= '0;
      ext_slack_r  <= '0;
    end else begin
      if (start) begin
        ext_active_r <= 1'b1;
        ext_tag_r    <= win_new_r;
        ext_slot_r   <= load_slot;
        ext_shift_r  <= load_shift;
        ext_row_r    <= SEG_ROW_W'(1);
        ext_slack_r  <= slack_t'(det_valid) - load_need;
      end else begin
        if (ext_close) begin
          ext_active_r <= 1'b0;
        end
        if (ext_push) begin
          ext_slot_r <= slot_inc(ext_slot_r);
          ext_row_r  <= ext_row_r + 1'b1;
        end
        ext_slack_r <= ext_slack_r + slack_t'(det_valid) - slack_t'(ext_push);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Staging FIFO
  // ---------------------------------------------------------------------------
  stage_t                             stage_in;
  logic   [$clog2(STAGE_DEPTH+1)-1:0] stage_count;

  assign stage_in.tag  = ext_tag_r;
  assign stage_in.row  = ext_row_r;
  assign stage_in.data = row_data;

  saw_fifo #(
      .WIDTH(STAGE_W),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_site_rst),
      .i_push (ext_push),
      .i_data (stage_in),
      .o_full (stage_full),
      .i_pop  (stage_pop),
      .o_data (stage_head),
      .o_empty(stage_empty),
      .o_count(stage_count)
  );

  // ---------------------------------------------------------------------------
  // Write output
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    FINAL_NONE   = 2'd0,
    FINAL_COMMIT = 2'd1,
    FINAL_DRAIN  = 2'd2
  } final_e;

  logic       out_valid_r;
  seg_wr_t    out_r;
  final_e     out_final_r;
  seq_t       seq_r;

  logic       out_load;
  logic       head_mine;
  logic       row_send;
  logic       row_discard;
  logic       final_send;
  logic       retire;
  logic       noseg_retire;
  seg_wr_t    out_nxt;
  final_e     final_nxt;
  row_t       row_wide;
  row_t       header;
  win_state_e out_state;
  logic       accepted;
  logic       out_cancel;
  logic       out_dropped;
  logic       header_taken;
  logic       header_lost;

  // A site reset counts as a cancel from its first cycle, before the table
  // flags are set, so no header can follow a flushed row.
  assign out_load    = !out_valid_r || i_wr_ready;
  assign out_state   = win_state_r[win_out_r];
  assign out_cancel  = win_cancel_r[win_out_r] || i_site_rst;
  assign out_dropped = win_dropped_r[win_out_r];
  assign head_mine   = !stage_empty && (stage_head.tag == win_out_r) && !i_site_rst;
  assign accepted    = out_valid_r && i_wr_ready;

  // A header taken in a site reset or abort commits nothing, because the
  // buffer frees the segment with the rest of the site's. Its sequence
  // number is handed back so that a site-error abort leaves no gap.
  assign header_taken = accepted && (out_final_r == FINAL_COMMIT);
  assign header_lost  = header_taken && i_site_rst;

  // Rows of a window that will not commit are dropped here rather than
  // written, to leave the shared write port to the other ports.
  always_comb begin
    row_send     = 1'b0;
    row_discard  = 1'b0;
    final_send   = 1'b0;
    noseg_retire = 1'b0;
    if (out_load) begin
      if (head_mine) begin
        row_discard = out_cancel || out_dropped || (out_state == WIN_NOSEG);
        row_send    = !row_discard && (out_state == WIN_OK);
      end else if (win_closed_r[win_out_r] || i_site_rst) begin
        final_send   = (out_state == WIN_OK);
        noseg_retire = (out_state == WIN_NOSEG);
      end
    end
  end

  assign stage_pop = row_send || row_discard;
  assign retire    = final_send || noseg_retire;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      row_wide[SLOT_BITS*l+:HALF_SLOT_W]             = HALF_SLOT_W'(stage_head.data[l].i);
      row_wide[SLOT_BITS*l+HALF_SLOT_W+:HALF_SLOT_W] = HALF_SLOT_W'(stage_head.data[l].q);
    end
    header                           = '0;
    header[HDR_TS_LSB+:TS_W]         = win_ts_r[win_out_r];
    header[HDR_SEQ_LSB+:HDR_SEQ_W]   = seq_r;
    header[HDR_PORT_LSB+:HDR_PORT_W] = HDR_PORT_W'(PORT);
  end

  always_comb begin
    out_nxt   = out_r;
    final_nxt = FINAL_NONE;
    if (row_send) begin
      out_nxt.kind = WR_DATA;
      out_nxt.seg  = win_seg_r[win_out_r];
      out_nxt.row  = stage_head.row;
      out_nxt.data = row_wide;
    end else if (final_send) begin
      out_nxt.seg = win_seg_r[win_out_r];
      out_nxt.row = '0;
      if (out_cancel || out_dropped) begin
        out_nxt.kind = WR_CANCEL;
        out_nxt.data = '0;
        final_nxt    = out_cancel ? FINAL_NONE : FINAL_DRAIN;
      end else begin
        out_nxt.kind = WR_HEADER;
        out_nxt.data = header;
        final_nxt    = FINAL_COMMIT;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_final_r <= FINAL_NONE;
      out_r       <= '0;
      seq_r       <= '0;
    end else begin
      if (out_load) begin
        out_valid_r <= row_send || final_send;
        out_final_r <= final_nxt;
        out_r       <= out_nxt;
      end
      if (i_site_rst && !i_site_keep) begin
        seq_r <= '0;
      end else if (header_lost) begin
        seq_r <= seq_r - 1'b1;
      end else if (final_send && (final_nxt == FINAL_COMMIT)) begin
        seq_r <= seq_r + 1'b1;
      end
    end
  end

  assign o_wr_valid = out_valid_r;
  assign o_wr       = out_r;

  // ---------------------------------------------------------------------------
  // Window table update
  // ---------------------------------------------------------------------------
  win_state_e win_state_nxt[WIN_SLOTS];
  tag_t       win_req_nxt;

  always_comb begin
    for (int w = 0; w < WIN_SLOTS; w++) begin
      win_state_nxt[w] = win_state_r[w];
    end
    win_req_nxt = win_req_r;
    if (start) begin
      win_state_nxt[win_new_r] = WIN_WAIT;
    end
    if (i_alloc_ack) begin
      win_state_nxt[win_req_r] = i_alloc_ok ? WIN_OK : WIN_NOSEG;
      win_req_nxt              = win_req_r + 1'b1;
    end
    if (retire) begin
      win_state_nxt[win_out_r] = WIN_FREE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int w = 0; w < WIN_SLOTS; w++) begin
        win_state_r[w] <= WIN_FREE;
        win_seg_r[w]   <= '0;
      end
      win_closed_r  <= '0;
      win_dropped_r <= '0;
      win_cancel_r  <= '0;
      win_new_r     <= '0;
      win_req_r     <= '0;
      win_out_r     <= '0;
      alloc_req_r   <= 1'b0;
    end else begin
      for (int w = 0; w < WIN_SLOTS; w++) begin
        win_state_r[w] <= win_state_nxt[w];
      end
      win_req_r   <= win_req_nxt;
      alloc_req_r <= (win_state_nxt[win_req_nxt] == WIN_WAIT);

      if (start) begin
        win_closed_r[win_new_r]  <= 1'b0;
        win_dropped_r[win_new_r] <= 1'b0;
        win_cancel_r[win_new_r]  <= 1'b0;
        win_new_r                <= win_new_r + 1'b1;
      end
      if (i_alloc_ack) begin
        win_seg_r[win_req_r] <= i_alloc_seg;
      end
      if (ext_close) begin
        win_closed_r[ext_tag_r] <= 1'b1;
      end
      if (ext_full_drop) begin
        win_dropped_r[ext_tag_r] <= 1'b1;
      end
      if (retire) begin
        win_out_r <= win_out_r + 1'b1;
      end

      // A site reset cancels every window in flight
      if (i_site_rst) begin
        for (int w = 0; w < WIN_SLOTS; w++) begin
          if (win_state_r[w] != WIN_FREE) begin
            win_cancel_r[w] <= 1'b1;
            win_closed_r[w] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      win_ts_r[win_new_r] <= trig_ts_r;
    end
  end

  assign o_alloc_req = alloc_req_r;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // Counters wrap. Every stored or dropped window is counted once, when it
  // leaves the port.
  count_t cnt_triggers_r;
  count_t cnt_noseg_r;
  count_t cnt_drain_r;
  count_t cnt_committed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_site_rst && !i_site_keep)) begin
      cnt_triggers_r  <= '0;
      cnt_noseg_r     <= '0;
      cnt_drain_r     <= '0;
      cnt_committed_r <= '0;
    end else begin
      cnt_triggers_r <= cnt_triggers_r + count_t'(trig_valid_r);
      cnt_noseg_r <= cnt_noseg_r + count_t'(noseg_retire && !out_cancel);
      cnt_drain_r    <= cnt_drain_r + count_t'(start_drop)
                        + count_t'(accepted && (out_final_r == FINAL_DRAIN));
      cnt_committed_r <= cnt_committed_r + count_t'(header_taken && !i_site_rst);
    end
  end

  assign o_cnt.triggers   = cnt_triggers_r;
  assign o_cnt.drop_noseg = cnt_noseg_r;
  assign o_cnt.drop_drain = cnt_drain_r;
  assign o_cnt.committed  = cnt_committed_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic    [BEAT_IDX_W-1:0] ext_beat_r;
  logic                     wr_waiting_r;
  seg_wr_t                  wr_last_r;

  always_ff @(posedge i_clk) begin
    wr_waiting_r <= i_rst_n && o_wr_valid && !i_wr_ready;
    wr_last_r    <= o_wr;
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      ext_beat_r <= trig_ts_r[TS_W-1:LANE_IDX_W] + BEAT_IDX_W'(signed'(load_beats));
    end else if (ext_push) begin
      ext_beat_r <= ext_beat_r + 1'b1;
    end
  end

  a_no_ready_in_site_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_site_rst |-> !o_tready);

  a_alloc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_alloc_req && !i_alloc_ack |=> o_alloc_req);

  a_ack_with_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_ack |-> o_alloc_req);

  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wr_waiting_r |-> o_wr_valid && (o_wr == wr_last_r));

  a_extractor_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   trig_valid_r && !i_site_rst |-> ext_free);

  // The oldest beat a row reads must still be in the history
  a_history_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ext_push |-> (det_index_r - ext_beat_r) <= BEAT_IDX_W'(HIST_BEATS));

  a_drop_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ext_full_drop |-> 32'(stage_count) == STAGE_DEPTH);

  a_req_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_alloc_req |-> win_state_r[win_req_r] == WIN_WAIT);
`endif

endmodule
