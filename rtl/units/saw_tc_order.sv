// =============================================================================
// saw_tc_order.sv : per-stream queue of deferred template reads
// =============================================================================

module saw_tc_order
  import saw_pkg::*;
  import saw_tc_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_push,
    input  ctx_id_t                      i_push_ctx,
    input  beat_addr_t                   i_push_addr,
    input  logic                         i_push_epoch,
    input  entry_state_e                 i_push_state,
    input  mshr_idx_t                    i_push_mshr,
    output logic                         o_empty,
    output logic         [ORDER_IDX_W:0] o_count,
    output logic                         o_issue_valid,
    output logic                         o_issue_error,
    output ctx_id_t                      o_issue_ctx,
    output beat_addr_t                   o_issue_addr,
    output order_idx_t                   o_issue_entry,
    output logic                         o_epoch,
    output logic                         o_issue_epoch,
    input  logic                         i_issue_take,
    input  logic                         i_pop,
    input  order_idx_t                   i_pop_entry,
    input  logic                         i_rewind,
    input  order_idx_t                   i_rewind_entry,
    input  entry_state_e                 i_rewind_state,
    input  mshr_idx_t                    i_rewind_mshr,
    input  logic                         i_resolve,
    input  mshr_idx_t                    i_resolve_mshr,
    input  logic                         i_resolve_error,
    output logic                         o_fetch_valid,
    output ctx_id_t                      o_fetch_ctx,
    output beat_addr_t                   o_fetch_addr,
    output order_idx_t                   o_fetch_entry,
    input  logic                         i_fetch_take,
    input  logic                         i_fetch_done,
    input  order_idx_t                   i_fetch_done_entry,
    input  entry_state_e                 i_fetch_state,
    input  mshr_idx_t                    i_fetch_mshr,
    input  logic                         i_flash,
    input  ctx_mask_t                    i_flash_mask,
    input  logic                         i_cancel
);

  // Pointers carry one wrap bit above the entry index
  typedef logic [ORDER_IDX_W:0] ptr_t;

  entry_state_e state_r       [ORDER_DEPTH];
  entry_state_e state_nxt     [ORDER_DEPTH];
  ctx_id_t      ctx_r         [ORDER_DEPTH];
  mshr_idx_t    mshr_r        [ORDER_DEPTH];
  beat_addr_t   addr_r        [ORDER_DEPTH];
  logic         pulse_epoch_r [ORDER_DEPTH];
  logic         fetching_r    [ORDER_DEPTH];

  ptr_t         head_r;
  ptr_t         issue_r;
  ptr_t         tail_r;
  ptr_t         issue_nxt;
  ptr_t         rewind_ptr;
  order_idx_t   rewind_offset;
  logic         epoch_r;
  order_idx_t   issue_idx;
  logic         unissued;
  logic         fetch_found;
  order_idx_t   fetch_idx;

  assign issue_idx = issue_r[ORDER_IDX_W-1:0];
  assign unissued = (issue_r != tail_r);
  assign o_count = tail_r - head_r;
  assign o_empty = (tail_r == head_r);

  // ---------------------------------------------------------------------------
  // Issue port
  // ---------------------------------------------------------------------------
  assign o_issue_valid = unissued &&
      ((state_r[issue_idx] == ENT_READY) || (state_r[issue_idx] == ENT_ERROR));
  assign o_issue_error = (state_r[issue_idx] == ENT_ERROR);
  assign o_issue_ctx = ctx_r[issue_idx];
  assign o_issue_addr = addr_r[issue_idx];
  assign o_issue_entry = issue_idx;
  assign o_epoch = epoch_r;
  assign o_issue_epoch = pulse_epoch_r[issue_idx];

  // ---------------------------------------------------------------------------
  // Register fetch
  // ---------------------------------------------------------------------------
  // The oldest entry that found no miss register is offered for a lookup that
  // only takes a register, or merges into one, and answers nothing. Every
  // entry without a register gets its fill started as soon as a register
  // frees, rather than one fill at a time when the in-order replay reaches it.
  always_comb begin
    fetch_found = 1'b0;
    fetch_idx   = issue_idx;
    for (int k = ORDER_DEPTH - 1; k >= 0; k--) begin
      order_idx_t e;
      e = issue_idx + order_idx_t'(k);
      if ((ptr_t'(k) < (tail_r - issue_r)) && (state_r[e] == ENT_NOMSHR) && !fetching_r[e]) begin
        fetch_found = 1'b1;
        fetch_idx   = e;
      end
    end
  end

  assign o_fetch_valid = fetch_found;
  assign o_fetch_ctx = ctx_r[fetch_idx];
  assign o_fetch_addr = addr_r[fetch_idx];
  assign o_fetch_entry = fetch_idx;

  // A replay that misses again sends the issue pointer back to its own entry.
  // Younger replays already in the pipeline carry the old epoch and are
  // dropped at the decision stage.
  assign rewind_offset = i_rewind_entry - head_r[ORDER_IDX_W-1:0];
  assign rewind_ptr = head_r + ptr_t'(rewind_offset);

  always_comb begin
    issue_nxt = issue_r;
    if (i_cancel) begin
      issue_nxt = tail_r;
    end else if (i_rewind) begin
      issue_nxt = rewind_ptr;
    end else if (i_issue_take) begin
      issue_nxt = issue_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry states
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int e = 0; e < ORDER_DEPTH; e++) begin
      state_nxt[e] = state_r[e];
      if (i_resolve && (state_r[e] == ENT_WAIT) && (mshr_r[e] == i_resolve_mshr)) begin
        state_nxt[e] = i_resolve_error ? ENT_ERROR : ENT_READY;
      end
      if (i_fetch_done && (i_fetch_done_entry == order_idx_t'(e)) && (state_r[e] == ENT_NOMSHR)) begin
        state_nxt[e] = i_fetch_state;
      end
      if (i_rewind && (i_rewind_entry == order_idx_t'(e))) begin
        state_nxt[e] = i_rewind_state;
      end
      if (i_flash && i_flash_mask[ctx_r[e]]) begin
        state_nxt[e] = ENT_ERROR;
      end
      if (i_push && (tail_r[ORDER_IDX_W-1:0] == order_idx_t'(e))) begin
        state_nxt[e] = i_push_state;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      issue_r <= '0;
      tail_r  <= '0;
      epoch_r <= 1'b0;
      for (int e = 0; e < ORDER_DEPTH; e++) begin
        state_r[e]    <= ENT_ERROR;
        ctx_r[e]      <= '0;
        mshr_r[e]     <= '0;
        fetching_r[e] <= 1'b0;
      end
    end else begin
      state_r <= state_nxt;
      issue_r <= issue_nxt;
      for (int e = 0; e < ORDER_DEPTH; e++) begin
        if (i_cancel || (i_fetch_done && (i_fetch_done_entry == order_idx_t'(e)))) begin
          fetching_r[e] <= 1'b0;
        end else if (i_fetch_take && (fetch_idx == order_idx_t'(e))) begin
          fetching_r[e] <= 1'b1;
        end
      end
      if (i_rewind) begin
        epoch_r                <= !epoch_r;
        mshr_r[i_rewind_entry] <= i_rewind_mshr;
      end
      if (i_fetch_done && (state_r[i_fetch_done_entry] == ENT_NOMSHR)) begin
        mshr_r[i_fetch_done_entry] <= i_fetch_mshr;
      end
      if (i_push) begin
        tail_r                          <= tail_r + 1'b1;
        ctx_r[tail_r[ORDER_IDX_W-1:0]]  <= i_push_ctx;
        mshr_r[tail_r[ORDER_IDX_W-1:0]] <= i_push_mshr;
      end
      if (i_cancel) begin
        head_r <= tail_r;
      end else if (i_pop) begin
        head_r <= head_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      addr_r[tail_r[ORDER_IDX_W-1:0]]        <= i_push_addr;
      pulse_epoch_r[tail_r[ORDER_IDX_W-1:0]] <= i_push_epoch;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ptr_t       issued_count;
  ptr_t       queued_count;
  order_idx_t fetch_offset;

  assign fetch_offset = i_fetch_done_entry - issue_idx;

  assign issued_count = issue_r - head_r;
  assign queued_count = tail_r - head_r;

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_push |-> queued_count < ptr_t'(ORDER_DEPTH) || i_pop);

  a_pop_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_pop |-> !o_empty && i_pop_entry == head_r[ORDER_IDX_W-1:0]);

  a_pop_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> issued_count != '0);

  a_issue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issued_count <= queued_count);

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_take |-> o_issue_valid);

  // A cancel empties the queue, and nothing of its slot is pushed with it
  a_cancel_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cancel |-> !i_push && !i_rewind);

  // A fetch lookup is offered only for an entry without a register
  a_fetch_nomshr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_fetch_take |-> o_fetch_valid && !i_cancel);

  a_fetch_unissued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_fetch_done && state_r[i_fetch_done_entry] == ENT_NOMSHR
                   |-> ptr_t'(fetch_offset) < (tail_r - issue_r));

  a_rewind_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rewind |-> ptr_t'(rewind_offset) < issued_count);
`endif

endmodule
