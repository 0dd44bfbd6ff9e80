// =============================================================================
// saw_tc_mshr.sv : template cache miss registers and fill master
// =============================================================================

module saw_tc_mshr
  import saw_pkg::*;
  import saw_tc_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  line_addr_t                  i_match_line,
    input  ctx_id_t                     i_match_ctx,
    output logic                        o_match_valid,
    output mshr_idx_t                   o_match_idx,
    output logic                        o_free_valid,
    output mshr_idx_t                   o_free_idx,
    output logic       [MSHR_CNT_W-1:0] o_free_count,
    input  logic                        i_alloc,
    input  logic                        i_alloc_read,
    input  stream_id_t                  i_alloc_stream,
    input  logic                        i_run_valid,
    input  stream_id_t                  i_run_stream,
    output logic       [MSHR_CNT_W-1:0] o_prefetch_held,
    output logic       [MSHR_CNT_W-1:0] o_touch_held,
    output logic                        o_run_held,
    input  logic                        i_merge,
    input  mshr_idx_t                   i_merge_idx,
    output logic                        o_resolve_valid,
    output mshr_idx_t                   o_resolve_idx,
    output line_addr_t                  o_resolve_line,
    output ctx_id_t                     o_resolve_ctx,
    input  logic                        i_resolve_take,
    input  logic                        i_retire,
    input  mshr_idx_t                   i_retire_idx,
    output ctx_mask_t                   o_retire_bits,
    output logic                        o_retire_drop,
    output logic                        o_retire_err,
    output logic       [ LINE_BITS-1:0] o_retire_data,
    input  logic                        i_clear,
    input  ctx_mask_t                   i_clear_mask,
    input  logic                        i_mark,
    input  line_addr_t                  i_mark_base,
    input  ctx_id_t                     i_mark_ctx,
    input  logic       [  TC_MSHRS-1:0] i_drop,
    output ctx_mask_t                   o_bits_any,
    output logic                        o_arvalid,
    input  logic                        i_arready,
    output logic       [   TC_ID_W-1:0] o_arid,
    output addr_t                       o_araddr,
    output logic       [           7:0] o_arlen,
    output logic       [           2:0] o_arsize,
    output logic       [           1:0] o_arburst,
    input  logic                        i_rvalid,
    output logic                        o_rready,
    input  logic       [   TC_ID_W-1:0] i_rid,
    input  logic       [AXI_DATA_W-1:0] i_rdata,
    input  logic       [           1:0] i_rresp,
    input  logic                        i_rlast
);

  localparam int unsigned BEAT_W = $clog2(LINE_BEATS);
  localparam logic [7:0] BURST_LEN = 8'(LINE_BEATS - 1);
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(AXI_DATA_W / 8));
  localparam logic [1:0] BURST_INCR = 2'b01;

  mshr_state_e                                  state_r      [TC_MSHRS];
  line_addr_t                                   line_r       [TC_MSHRS];
  ctx_id_t                                      ctx_r        [TC_MSHRS];
  logic        [  TC_MSHRS-1:0]                 want_r;
  logic        [  TC_MSHRS-1:0]                 want_nxt;
  logic        [    BEAT_W-1:0]                 beat_r       [TC_MSHRS];
  logic                                         err_r        [TC_MSHRS];
  logic                                         drop_r       [TC_MSHRS];
  logic        [LINE_BEATS-1:0][AXI_DATA_W-1:0] data_r       [TC_MSHRS];
  logic        [  TC_MSHRS-1:0]                 read_r;
  stream_id_t                                   stream_r     [TC_MSHRS];

  logic        [  TC_MSHRS-1:0]                 live;
  logic        [  TC_MSHRS-1:0]                 match_vec;
  logic        [  TC_MSHRS-1:0]                 free_vec;
  logic        [  TC_MSHRS-1:0]                 done_vec;
  logic        [  TC_MSHRS-1:0]                 send_vec;
  logic        [  TC_MSHRS-1:0]                 mark_vec;
  logic                                         alloc_marked;

  logic                                         ar_valid_r;
  mshr_idx_t                                    ar_idx_r;
  addr_t                                        ar_addr_r;
  logic                                         rready_r;
  logic                                         send_valid;
  mshr_idx_t                                    send_idx;

  function automatic logic in_template(input line_addr_t line, input line_addr_t base);
    line_addr_t offset;
    offset = line - base;
    return offset < line_addr_t'(TMPL_LINES);
  endfunction

  // ---------------------------------------------------------------------------
  // Lookup, free list and resolve requests
  // ---------------------------------------------------------------------------
  always_comb begin
    o_match_valid = 1'b0;
    o_match_idx   = '0;
    o_free_valid  = 1'b0;
    o_free_idx    = '0;
    o_free_count  = '0;
    for (int m = TC_MSHRS - 1; m >= 0; m--) begin
      live[m]      = (state_r[m] != MSHR_FREE) && !drop_r[m];
      match_vec[m] = live[m] && (line_r[m] == i_match_line) && (ctx_r[m] == i_match_ctx);
      free_vec[m]  = (state_r[m] == MSHR_FREE);
      done_vec[m]  = (state_r[m] == MSHR_DONE);
      send_vec[m]  = (state_r[m] == MSHR_ADDR) && !(ar_valid_r && (ar_idx_r == mshr_idx_t'(m)));
      if (match_vec[m]) begin
        o_match_valid = 1'b1;
        o_match_idx   = mshr_idx_t'(m);
      end
      if (free_vec[m]) begin
        o_free_valid = 1'b1;
        o_free_idx   = mshr_idx_t'(m);
        o_free_count = o_free_count + 1'b1;
      end
    end
  end

  always_comb begin
    o_resolve_valid = 1'b0;
    o_resolve_idx   = '0;
    send_valid      = 1'b0;
    send_idx        = '0;
    for (int m = TC_MSHRS - 1; m >= 0; m--) begin
      if (done_vec[m]) begin
        o_resolve_valid = 1'b1;
        o_resolve_idx   = mshr_idx_t'(m);
      end
      if (send_vec[m]) begin
        send_valid = 1'b1;
        send_idx   = mshr_idx_t'(m);
      end
    end
  end

  assign o_resolve_line = line_r[o_resolve_idx];
  assign o_resolve_ctx  = ctx_r[o_resolve_idx];

  // Registers taken by reads, by slot, and by touches
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= '0;
      for (int m = 0; m < TC_MSHRS; m++) begin
        stream_r[m] <= '0;
      end
    end else if (i_alloc) begin
      read_r[o_free_idx]   <= i_alloc_read;
      stream_r[o_free_idx] <= i_alloc_stream;
    end
  end

  always_comb begin
    o_prefetch_held = '0;
    o_touch_held    = '0;
    o_run_held      = 1'b0;
    for (int m = 0; m < TC_MSHRS; m++) begin
      if ((state_r[m] != MSHR_FREE) && !read_r[m]) begin
        o_touch_held = o_touch_held + 1'b1;
      end
      if ((state_r[m] != MSHR_FREE) && read_r[m] && i_run_valid) begin
        if (stream_r[m] == i_run_stream) begin
          o_run_held = 1'b1;
        end else begin
          o_prefetch_held = o_prefetch_held + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Retiring register
  // ---------------------------------------------------------------------------
  assign o_retire_bits = want_r[i_retire_idx] ? ctx_mask_t'(1) << ctx_r[i_retire_idx] : '0;
  assign o_retire_drop = drop_r[i_retire_idx];
  assign o_retire_err = err_r[i_retire_idx];
  assign o_retire_data = LINE_BITS'(data_r[i_retire_idx]);

  // ---------------------------------------------------------------------------
  // Requester bit
  // ---------------------------------------------------------------------------
  // A register serves one context. An abort clears its bit, and a later miss
  // of the same context to the line sets it again.
  assign alloc_marked = i_mark && (i_match_ctx == i_mark_ctx) && in_template(
      i_match_line, i_mark_base
  );

  always_comb begin
    for (int m = 0; m < TC_MSHRS; m++) begin
      want_nxt[m] = want_r[m];
      if ((i_alloc && (o_free_idx == mshr_idx_t'(m))) ||
          (i_merge && (i_merge_idx == mshr_idx_t'(m)))) begin
        want_nxt[m] = 1'b1;
      end
      if (i_clear && i_clear_mask[ctx_r[m]]) begin
        want_nxt[m] = 1'b0;
      end
      mark_vec[m] = (i_mark && (state_r[m] != MSHR_FREE) && (ctx_r[m] == i_mark_ctx) && in_template(
                     line_r[m], i_mark_base)) || (i_drop[m] && (state_r[m] != MSHR_FREE));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      want_r <= '0;
    end else begin
      want_r <= want_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < TC_MSHRS; m++) begin
        state_r[m] <= MSHR_FREE;
        line_r[m]  <= '0;
        ctx_r[m]   <= '0;
        beat_r[m]  <= '0;
        err_r[m]   <= 1'b0;
        drop_r[m]  <= 1'b0;
      end
    end else begin
      for (int m = 0; m < TC_MSHRS; m++) begin
        if (mark_vec[m]) begin
          drop_r[m] <= 1'b1;
        end
      end

      if (i_alloc) begin
        state_r[o_free_idx] <= MSHR_ADDR;
        line_r[o_free_idx]  <= i_match_line;
        ctx_r[o_free_idx]   <= i_match_ctx;
        beat_r[o_free_idx]  <= '0;
        err_r[o_free_idx]   <= 1'b0;
        drop_r[o_free_idx]  <= alloc_marked;
      end

      if (ar_valid_r && i_arready) begin
        state_r[ar_idx_r] <= MSHR_DATA;
      end

      if (i_rvalid && rready_r) begin
        beat_r[i_rid] <= beat_r[i_rid] + 1'b1;
        if ((i_rresp == RESP_SLVERR) || (i_rresp == RESP_DECERR)) begin
          err_r[i_rid] <= 1'b1;
        end
        if (i_rlast) begin
          state_r[i_rid] <= MSHR_DONE;
        end
      end

      if (i_resolve_take) begin
        state_r[o_resolve_idx] <= MSHR_RESOLVE;
      end

      if (i_retire) begin
        state_r[i_retire_idx] <= MSHR_FREE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fill buffers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_rvalid && rready_r) begin
      data_r[i_rid][beat_r[i_rid]] <= i_rdata;
    end
  end

  always_comb begin
    o_bits_any = '0;
    for (int m = 0; m < TC_MSHRS; m++) begin
      if ((state_r[m] != MSHR_FREE) && want_r[m]) begin
        o_bits_any[ctx_r[m]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4 read address and data
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_idx_r   <= '0;
      ar_addr_r  <= '0;
      rready_r   <= 1'b0;
    end else begin
      rready_r <= 1'b1;
      if (!ar_valid_r || i_arready) begin
        ar_valid_r <= send_valid;
        if (send_valid) begin
          ar_idx_r  <= send_idx;
          ar_addr_r <= {line_r[send_idx], 6'b0};
        end
      end
    end
  end

  assign o_arvalid = ar_valid_r && i_rst_n;
  assign o_arid    = TC_ID_W'(ar_idx_r);
  assign o_araddr  = ar_addr_r;
  assign o_arlen   = BURST_LEN;
  assign o_arsize  = BEAT_SIZE;
  assign o_arburst = BURST_INCR;
  assign o_rready  = rready_r && i_rst_n;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic unique_lines;

  always_comb begin
    unique_lines = 1'b1;
    for (int a = 0; a < TC_MSHRS; a++) begin
      for (int b = a + 1; b < TC_MSHRS; b++) begin
        if (live[a] && live[b] && (line_r[a] == line_r[b]) && (ctx_r[a] == ctx_r[b])) begin
          unique_lines = 1'b0;
        end
      end
    end
  end

  initial begin
    assert (TC_MSHRS == (1 << TC_ID_W))
    else $fatal(1, "saw_tc_mshr: one ARID per miss register");
  end

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_araddr
  ) && $stable(
      o_arid
  ));

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rvalid |-> state_r[i_rid] == MSHR_DATA);

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rvalid |-> i_rlast == (beat_r[i_rid] == BEAT_W'(LINE_BEATS - 1)));

  a_match_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match_vec));

  a_live_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unique_lines);

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_free_valid && !i_merge);

  a_merge_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_merge |-> live[i_merge_idx]);

  a_take_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resolve_take |-> o_resolve_valid);

  a_retire_resolving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_retire |-> state_r[i_retire_idx] == MSHR_RESOLVE);
`endif

endmodule
