// =============================================================================
// saw_tc_lookup.sv : template cache tag, decision and data pipeline
// =============================================================================

module saw_tc_lookup
  import saw_pkg::*;
  import saw_tc_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  tc_op_t                             i_op,
    output logic         [TC_STREAMS-1:0][1:0] o_read_flight,
    input  logic                               i_flash,
    input  logic                               i_flash_site_mode,
    input  ctx_id_t                            i_flash_ctx,
    input  site_id_t                           i_flash_site,
    input  ctx_mask_t                          i_flash_mask,
    input  logic         [TC_STREAMS-1:0]      i_order_empty,
    input  logic         [TC_STREAMS-1:0]      i_order_epoch,
    input  logic         [TC_STREAMS-1:0]      i_cancel,
    output logic                               o_push,
    output stream_id_t                         o_push_stream,
    output ctx_id_t                            o_push_ctx,
    output beat_addr_t                         o_push_addr,
    output logic                               o_push_epoch,
    output entry_state_e                       o_push_state,
    output mshr_idx_t                          o_push_mshr,
    output logic                               o_rewind,
    output stream_id_t                         o_rewind_stream,
    output order_idx_t                         o_rewind_entry,
    output entry_state_e                       o_rewind_state,
    output mshr_idx_t                          o_rewind_mshr,
    output logic                               o_pop,
    output stream_id_t                         o_pop_stream,
    output order_idx_t                         o_pop_entry,
    output logic                               o_fetch,
    output stream_id_t                         o_fetch_stream,
    output order_idx_t                         o_fetch_entry,
    output entry_state_e                       o_fetch_state,
    output mshr_idx_t                          o_fetch_mshr,
    output logic                               o_resolve,
    output mshr_idx_t                          o_resolve_mshr,
    output logic                               o_resolve_error,
    output line_addr_t                         o_match_line,
    output ctx_id_t                            o_match_ctx,
    input  logic                               i_match_valid,
    input  mshr_idx_t                          i_match_idx,
    input  logic                               i_free_valid,
    input  mshr_idx_t                          i_free_idx,
    input  logic         [TC_STREAMS-1:0]      i_alloc_hold,
    input  logic                               i_touch_room,
    input  logic                               i_touch_fresh_ok,
    input  ctx_mask_t                          i_touch_kill,
    output logic                               o_alloc,
    output logic                               o_merge,
    output mshr_idx_t                          o_merge_idx,
    output logic                               o_retire,
    output mshr_idx_t                          o_retire_idx,
    input  ctx_mask_t                          i_retire_bits,
    input  logic                               i_retire_drop,
    input  logic                               i_retire_err,
    input  logic         [ LINE_BITS-1:0]      i_retire_data,
    output logic                               o_touch_seen,
    output ctx_id_t                            o_touch_ctx,
    output logic                               o_touch_epoch,
    output logic                               o_touch_again,
    output logic                               o_touch_retry,
    output line_addr_t                         o_touch_retry_line,
    output logic                               o_touch_mshr,
    output mshr_idx_t                          o_touch_mshr_idx,
    output logic                               o_probe_seen,
    output logic                               o_poison_valid,
    output ctx_mask_t                          o_poison_ctx,
    output logic                               o_rsp_valid,
    output tc_rsp_t                            o_rsp,
    output logic         [ NUM_SITES-1:0]      o_site_used
);

  // Response stage
  typedef struct packed {
    logic       valid;
    stream_id_t stream;
    logic       pulse_epoch;
    logic       err;
    tc_way_t    way;
  } resp_t;

  // Stage registers
  tc_op_t                      s1_r;
  tc_set_t                     s1_set_r;
  tc_op_t                      s2_r;
  tc_set_t                     s2_set_r;
  logic       [   TC_WAYS-1:0] s2_match_r;
  resp_t                       s3_r;
  resp_t                       s3_nxt;
  logic                        rsp_valid_r;
  tc_rsp_t                     rsp_r;
  logic                        poison_valid_r;
  ctx_mask_t                   poison_ctx_r;

  // Tag and data arrays
  logic       [   TC_WAYS-1:0] tag_en;
  logic       [   TC_WAYS-1:0] tag_we;
  tc_set_t                     tag_addr;
  tag_entry_t                  tag_wdata;
  tag_entry_t                  tag_rdata       [TC_WAYS];
  logic       [   TC_WAYS-1:0] data_en;
  logic       [   TC_WAYS-1:0] data_we;
  logic       [DATA_ROW_W-1:0] data_addr;
  row_t                        data_wdata;
  row_t                        data_rdata      [TC_WAYS];
  row_t                        rsp_data;

  // Decision stage
  logic                        p0_lookup;
  tc_set_t                     set0;
  logic       [   TC_WAYS-1:0] match1;
  tc_set_t                     set2;
  logic       [   TC_WAYS-1:0] valid_row;
  logic       [   TC_WAYS-1:0] hit_vec;
  logic                        hit;
  tc_way_t                     hit_way;
  tc_way_t                     victim;
  logic                        abort2;
  logic                        cancel1_r;
  logic                        cancel2;
  logic                        epoch_ok;
  logic                        order_empty;
  logic                        touch_may_alloc;
  logic                        install;
  logic                        access;
  tc_way_t                     access_way;
  logic                        inval;
  logic                        read_data;
  logic                        ins_go_r;
  tc_way_t                     ins_way_r;

  // A touch of a walk that has just ended counts as flashed
  function automatic logic flashed(input op_e kind, input ctx_id_t ctx);
    return (has_ctx(kind) && i_flash_mask[ctx]) || ((kind == OP_TOUCH) && i_touch_kill[ctx]);
  endfunction

  function automatic logic cancel_hit(input op_e kind, input stream_id_t stream);
    return has_stream(kind) && i_cancel[stream];
  endfunction

  // ---------------------------------------------------------------------------
  // P0: tag read
  // ---------------------------------------------------------------------------
  assign p0_lookup = needs_lookup(i_op.kind);
  assign set0      = set_of(i_op.line.set, i_op.ctx);

  always_comb begin
    for (int w = 0; w < TC_WAYS; w++) begin
      tag_en[w] = p0_lookup || (install && (victim == tc_way_t'(w)));
      tag_we[w] = install && (victim == tc_way_t'(w));
    end
  end

  assign tag_addr  = (s2_r.kind == OP_INSTALL) ? set2 : set0;
  assign tag_wdata = '{ctx: s2_r.ctx, tag: s2_r.line.tag};

  for (genvar w = 0; w < TC_WAYS; w++) begin : g_tag
    saw_ram_sp #(
        .DEPTH(TC_SETS),
        .WIDTH($bits(tag_entry_t))
    ) u_tag (
        .i_clk  (i_clk),
        .i_en   (tag_en[w]),
        .i_we   (tag_we[w]),
        .i_addr (tag_addr),
        .i_wdata(tag_wdata),
        .o_rdata(tag_rdata[w])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r      <= '0;
      s1_r.kind <= OP_NONE;
      s1_set_r  <= '0;
    end else begin
      s1_r         <= i_op;
      s1_r.aborted <= i_op.aborted || flashed(i_op.kind, i_op.ctx);
      s1_set_r     <= set0;
    end
  end

  // ---------------------------------------------------------------------------
  // P1: tag compare
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int w = 0; w < TC_WAYS; w++) begin
      match1[w] = (tag_rdata[w].ctx == s1_r.ctx) && (tag_rdata[w].tag == s1_r.line.tag);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_r       <= '0;
      s2_r.kind  <= OP_NONE;
      s2_set_r   <= '0;
      s2_match_r <= '0;
    end else begin
      s2_r         <= s1_r;
      s2_set_r     <= s1_set_r;
      s2_r.aborted <= s1_r.aborted || flashed(s1_r.kind, s1_r.ctx);
      s2_match_r   <= needs_lookup(s1_r.kind) ? match1 : '0;
    end
  end

  // A cancel reaches reads between the tag and decision stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancel1_r <= 1'b0;
    end else begin
      cancel1_r <= cancel_hit(s1_r.kind, s1_r.stream);
    end
  end

  always_comb begin
    for (int k = 0; k < TC_STREAMS; k++) begin
      o_read_flight[k] = 2'((s1_r.kind == OP_READ) && (s1_r.stream == stream_id_t'(k))) +
          2'((s2_r.kind == OP_READ) && (s2_r.stream == stream_id_t'(k)));
    end
  end

  // ---------------------------------------------------------------------------
  // P2: decision
  // ---------------------------------------------------------------------------
  assign set2 = s2_set_r;
  assign hit_vec = s2_match_r & valid_row;
  assign hit = |hit_vec;
  assign abort2 = s2_r.aborted || flashed(s2_r.kind, s2_r.ctx);
  assign cancel2 = cancel1_r || cancel_hit(s2_r.kind, s2_r.stream);
  assign epoch_ok = (i_order_epoch[s2_r.stream] == s2_r.epoch);
  assign order_empty = i_order_empty[s2_r.stream];
  assign touch_may_alloc = i_touch_room && (s2_r.half || i_touch_fresh_ok);
  assign o_match_line = line_addr_t'(s2_r.line);
  assign o_match_ctx = s2_r.ctx;
  assign o_retire_idx = s2_r.mshr;

  always_comb begin
    hit_way = '0;
    for (int w = 0; w < TC_WAYS; w++) begin
      if (hit_vec[w]) begin
        hit_way = tc_way_t'(w);
      end
    end
  end

  saw_tc_repl u_repl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_set            (set2),
      .i_req_ctx        (s2_r.ctx),
      .o_valid_row      (valid_row),
      .o_victim         (victim),
      .i_access         (access),
      .i_install        (install),
      .i_access_way     (access_way),
      .i_access_ctx     (s2_r.ctx),
      .i_inval          (inval),
      .i_inval_way      (hit_way),
      .i_flash          (i_flash),
      .i_flash_site_mode(i_flash_site_mode),
      .i_flash_ctx      (i_flash_ctx),
      .i_flash_site     (i_flash_site),
      .o_site_used      (o_site_used)
  );

  always_comb begin
    access           = 1'b0;
    access_way       = hit_way;
    inval            = 1'b0;
    install          = 1'b0;
    read_data        = 1'b0;
    s3_nxt           = '0;
    o_push           = 1'b0;
    o_push_state     = ENT_READY;
    o_push_mshr      = '0;
    o_rewind         = 1'b0;
    o_rewind_state   = ENT_NOMSHR;
    o_rewind_mshr    = '0;
    o_fetch          = 1'b0;
    o_fetch_state    = ENT_NOMSHR;
    o_fetch_mshr     = '0;
    o_resolve        = 1'b0;
    o_resolve_error  = 1'b0;
    o_alloc          = 1'b0;
    o_merge          = 1'b0;
    o_retire         = 1'b0;
    o_touch_seen     = 1'b0;
    o_touch_retry    = 1'b0;
    o_touch_mshr     = 1'b0;
    o_touch_mshr_idx = '0;
    o_probe_seen     = 1'b0;
    s3_nxt.stream    = s2_r.stream;
    s3_nxt.way       = hit_way;

    // A cancelled read leaves no trace, but a fill it already started stays
    unique case (s2_r.kind)
      OP_READ: begin
        if (cancel2) begin
        end else if (abort2) begin
          s3_nxt.valid = order_empty;
          s3_nxt.err   = 1'b1;
          o_push       = !order_empty;
          o_push_state = ENT_ERROR;
        end else if (hit) begin
          access       = 1'b1;
          read_data    = order_empty;
          s3_nxt.valid = order_empty;
          o_push       = !order_empty;
          o_push_state = ENT_READY;
        end else begin
          o_push = 1'b1;
          if (i_match_valid) begin
            o_merge      = 1'b1;
            o_push_state = ENT_WAIT;
            o_push_mshr  = i_match_idx;
          end else if (i_free_valid && !i_alloc_hold[s2_r.stream]) begin
            o_alloc      = 1'b1;
            o_push_state = ENT_WAIT;
            o_push_mshr  = i_free_idx;
          end else begin
            o_push_state = ENT_NOMSHR;
          end
        end
      end

      OP_REPLAY: begin
        if (!epoch_ok || cancel2) begin
          s3_nxt.valid = 1'b0;
        end else if (abort2) begin
          s3_nxt.valid = 1'b1;
          s3_nxt.err   = 1'b1;
        end else if (hit) begin
          read_data    = 1'b1;
          s3_nxt.valid = 1'b1;
        end else begin
          o_rewind = 1'b1;
          if (i_match_valid) begin
            o_merge        = 1'b1;
            o_rewind_state = ENT_WAIT;
            o_rewind_mshr  = i_match_idx;
          end else if (i_free_valid && !i_alloc_hold[s2_r.stream]) begin
            o_alloc        = 1'b1;
            o_rewind_state = ENT_WAIT;
            o_rewind_mshr  = i_free_idx;
          end
        end
      end

      // A fetch answers nothing and leaves the replacement state alone
      OP_FETCH: begin
        o_fetch = !cancel2;
        if (cancel2 || abort2) begin
        end else if (hit) begin
          o_fetch_state = ENT_READY;
        end else if (i_match_valid) begin
          o_merge       = 1'b1;
          o_fetch_state = ENT_WAIT;
          o_fetch_mshr  = i_match_idx;
        end else if (i_free_valid && !i_alloc_hold[s2_r.stream]) begin
          o_alloc       = 1'b1;
          o_fetch_state = ENT_WAIT;
          o_fetch_mshr  = i_free_idx;
        end
      end

      OP_ERROR: begin
        s3_nxt.valid = epoch_ok && !cancel2;
        s3_nxt.err   = 1'b1;
      end

      OP_TOUCH: begin
        o_touch_seen = 1'b1;
        if (!abort2) begin
          if (hit) begin
            access = 1'b1;
          end else if (i_match_valid) begin
            o_merge          = 1'b1;
            o_touch_mshr     = 1'b1;
            o_touch_mshr_idx = i_match_idx;
          end else if (i_free_valid && touch_may_alloc) begin
            o_alloc          = 1'b1;
            o_touch_mshr     = 1'b1;
            o_touch_mshr_idx = i_free_idx;
          end else begin
            o_touch_retry = 1'b1;
          end
        end
      end

      OP_PROBE: begin
        o_probe_seen = 1'b1;
        inval        = hit;
      end

      OP_INSTALL: begin
        o_retire  = 1'b1;
        o_resolve = 1'b1;
        if (i_retire_drop) begin
          o_resolve_error = 1'b0;
        end else if (i_retire_err || (i_retire_bits == '0)) begin
          o_resolve_error = 1'b1;
        end else if (!hit) begin
          install    = 1'b1;
          access     = 1'b1;
          access_way = victim;
        end
      end

      OP_NONE, OP_INSTALL_HI: begin
      end
    endcase

    s3_nxt.pulse_epoch = s2_r.pulse_epoch;
  end

  assign o_merge_idx        = i_match_idx;
  assign o_push_stream      = s2_r.stream;
  assign o_push_ctx         = s2_r.ctx;
  assign o_push_addr        = {s2_r.line, s2_r.half};
  assign o_push_epoch       = s2_r.pulse_epoch;
  assign o_rewind_stream    = s2_r.stream;
  assign o_rewind_entry     = s2_r.entry;
  assign o_fetch_stream     = s2_r.stream;
  assign o_fetch_entry      = s2_r.entry;
  assign o_resolve_mshr     = s2_r.mshr;
  assign o_touch_retry_line = line_addr_t'(s2_r.line);
  assign o_touch_ctx        = s2_r.ctx;
  assign o_touch_epoch      = s2_r.epoch;
  assign o_touch_again      = s2_r.half;

  // ---------------------------------------------------------------------------
  // P2: data array access
  // ---------------------------------------------------------------------------
  // The install writes the lower half with its decision and the upper half one
  // cycle later. The lookup slot after the pair is left empty by the issue
  // stage, so no read can match the new tag before both halves are written.
  always_comb begin
    data_en    = '0;
    data_we    = '0;
    data_addr  = {set2, s2_r.half};
    data_wdata = i_retire_data[ROW_BITS-1:0];
    if (install) begin
      data_en[victim] = 1'b1;
      data_we[victim] = 1'b1;
      data_addr       = {set2, 1'b0};
    end else if ((s2_r.kind == OP_INSTALL_HI) && ins_go_r) begin
      data_en[ins_way_r] = 1'b1;
      data_we[ins_way_r] = 1'b1;
      data_addr          = {set2, 1'b1};
      data_wdata         = i_retire_data[LINE_BITS-1:ROW_BITS];
    end else if (read_data) begin
      data_en[hit_way] = 1'b1;
    end
  end

  for (genvar w = 0; w < TC_WAYS; w++) begin : g_data
    saw_ram_sp #(
        .DEPTH(DATA_ROWS),
        .WIDTH(ROW_BITS)
    ) u_data (
        .i_clk  (i_clk),
        .i_en   (data_en[w]),
        .i_we   (data_we[w]),
        .i_addr (data_addr),
        .i_wdata(data_wdata),
        .o_rdata(data_rdata[w])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ins_go_r       <= 1'b0;
      ins_way_r      <= '0;
      s3_r           <= '0;
      poison_valid_r <= 1'b0;
      poison_ctx_r   <= '0;
    end else begin
      ins_go_r <= install;
      ins_way_r <= victim;
      s3_r <= s3_nxt;
      poison_valid_r <= (s2_r.kind == OP_INSTALL) && !i_retire_drop && i_retire_err &&
          (i_retire_bits != '0);
      poison_ctx_r <= i_retire_bits;
    end
  end

  assign o_poison_valid = poison_valid_r;
  assign o_poison_ctx   = poison_ctx_r;

  // ---------------------------------------------------------------------------
  // P3: response
  // ---------------------------------------------------------------------------
  always_comb begin
    rsp_data = '0;
    for (int w = 0; w < TC_WAYS; w++) begin
      if (s3_r.way == tc_way_t'(w)) begin
        rsp_data = data_rdata[w];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= s3_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_r.valid) begin
      rsp_r.slot  <= slot_t'(s3_r.stream);
      rsp_r.epoch <= s3_r.pulse_epoch;
      rsp_r.err   <= s3_r.err;
      rsp_r.data  <= s3_r.err ? '0 : rsp_data;
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp       = rsp_r;

  // Order queue entries retire with their response
  order_idx_t s3_entry_r;
  logic       s3_pop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_pop_r   <= 1'b0;
      s3_entry_r <= '0;
    end else begin
      s3_pop_r   <= s3_nxt.valid && (s2_r.kind inside {OP_REPLAY, OP_ERROR});
      s3_entry_r <= s2_r.entry;
    end
  end

  assign o_pop        = s3_pop_r;
  assign o_pop_stream = s3_r.stream;
  assign o_pop_entry  = s3_entry_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  tag_entry_t shadow_tag [TC_SETS][TC_WAYS];
  logic       shadow_full[TC_SETS][TC_WAYS];

  always_ff @(posedge i_clk) begin
    if (install) begin
      shadow_tag[set2][victim]  <= tag_wdata;
      shadow_full[set2][victim] <= 1'b0;
    end
    if ((s2_r.kind == OP_INSTALL_HI) && ins_go_r) begin
      shadow_full[set2][ins_way_r] <= 1'b1;
    end
  end

  initial begin
    assert (CTX_W <= TC_SET_W)
    else $fatal(1, "saw_tc_lookup: context skew wider than the set index");
  end

  a_tag_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(p0_lookup && install));

  a_unique_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) needs_lookup(
      s2_r.kind
  ) |-> $onehot0(
      hit_vec
  ));

  a_install_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s2_r.kind == OP_INSTALL && !i_retire_drop && !i_retire_err
                   && i_retire_bits != '0 |-> !hit);

  a_read_matched_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   read_data |-> shadow_tag[set2][hit_way] == tag_entry_t
'{ctx: s2_r.ctx, tag: s2_r.line.tag}
  && shadow_full[set2][hit_way]);

  a_install_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s2_r.kind == OP_INSTALL |-> s1_r.kind == OP_INSTALL_HI && i_op.kind == OP_NONE);

  a_install_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) install |-> i_retire_bits[s2_r.ctx]);

  a_set_skew :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) needs_lookup(
      s2_r.kind
  ) |-> set2 == set_of(
      s2_r.line.set, s2_r.ctx
  ));

  a_owner_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   hit |-> u_repl.owner_row[hit_way] == s2_r.ctx);

  a_replay_rewind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rewind |-> s2_r.kind == OP_REPLAY);
`endif

endmodule
