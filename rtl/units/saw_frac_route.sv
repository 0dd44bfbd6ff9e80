// =============================================================================
// saw_frac_route.sv : reference beat routing queue with kill
// =============================================================================

module saw_frac_route
  import saw_pkg::*;
#(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned NUM_BUFS = 3,
    localparam int unsigned BUF_W = $clog2(NUM_BUFS),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_push,
    input  logic [   BUF_W-1:0] i_push_buf,
    input  logic [  WROW_W-1:0] i_push_beat,
    input  logic                i_pop,
    input  logic                i_flush,
    output logic                o_head_live,
    output logic [   BUF_W-1:0] o_head_buf,
    output logic [  WROW_W-1:0] o_head_beat,
    input  logic [NUM_BUFS-1:0] i_kill,
    output logic                o_full,
    output logic                o_empty
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [ DEPTH-1:0] live_r;
  logic [ BUF_W-1:0] buf_r    [DEPTH];
  logic [WROW_W-1:0] beat_r   [DEPTH];
  logic [ PTR_W-1:0] wr_ptr_r;
  logic [ PTR_W-1:0] rd_ptr_r;
  logic [ CNT_W-1:0] count_r;
  logic              push_ok;
  logic              pop_ok;

  assign push_ok = i_push && !o_full;
  assign pop_ok  = i_pop && !o_empty;

  // ---------------------------------------------------------------------------
  // Pointers and count
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_flush) begin
        rd_ptr_r <= wr_ptr_r;
        count_r  <= '0;
      end else begin
        if (push_ok) begin
          wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
        end
        if (pop_ok) begin
          rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
        end
        count_r <= count_r + CNT_W'(push_ok) - CNT_W'(pop_ok);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  // A kill clears the live bit of every entry of the buffer, valid or not.
  // The entry pushed in the same cycle is never for a killed buffer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        for (int b = 0; b < NUM_BUFS; b++) begin
          if (i_kill[b] && buf_r[e] == BUF_W'(b)) begin
            live_r[e] <= 1'b0;
          end
        end
      end
      if (push_ok) begin
        live_r[wr_ptr_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_ok) begin
      buf_r[wr_ptr_r]  <= i_push_buf;
      beat_r[wr_ptr_r] <= i_push_beat;
    end
  end

  assign o_head_live = live_r[rd_ptr_r] && !o_empty;
  assign o_head_buf  = buf_r[rd_ptr_r];
  assign o_head_beat = beat_r[rd_ptr_r];
  assign o_full      = (count_r == CNT_W'(DEPTH));
  assign o_empty     = (count_r == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);

  a_no_push_at_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !i_push);

  a_push_not_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !i_kill[i_push_buf]);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));
`endif

endmodule
