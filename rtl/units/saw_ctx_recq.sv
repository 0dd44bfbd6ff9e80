// =============================================================================
// saw_ctx_recq.sv : completion record queue with cycle stamp
// =============================================================================

module saw_ctx_recq
  import saw_pkg::*;
  import saw_ctx_pkg::*;
#(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic       [     31:0] i_cycle,
    input  logic                   i_push0,
    input  rec_entry_t             i_data0,
    input  logic                   i_push1,
    input  rec_entry_t             i_data1,
    output logic       [CNT_W-1:0] o_count,
    output logic                   o_valid,
    input  logic                   i_ready,
    output cpl_t                   o_cpl
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef logic [PTR_W-1:0] ptr_t;

  // Pointer step with wrap, for a depth that need not be a power of two
  function automatic ptr_t advance(input ptr_t ptr, input logic [1:0] step);
    logic [PTR_W:0] sum;
    sum = {1'b0, ptr} + (PTR_W + 1)'(step);
    if (sum >= (PTR_W + 1)'(DEPTH)) begin
      sum = sum - (PTR_W + 1)'(DEPTH);
    end
    return sum[PTR_W-1:0];
  endfunction

  rec_entry_t             mem_r         [DEPTH];
  logic       [PTR_W-1:0] wr_ptr_r;
  logic       [PTR_W-1:0] wr_ptr_nxt;
  logic       [PTR_W-1:0] rd_ptr_r;
  logic       [PTR_W-1:0] rd_ptr_nxt;
  logic       [CNT_W-1:0] count_r;
  logic       [CNT_W-1:0] count_nxt;
  logic                   out_valid_r;
  logic                   out_valid_nxt;
  cpl_t                   out_r;
  cpl_t                   out_nxt;

  logic                   out_free;
  logic                   load;
  logic                   bypass;
  rec_entry_t             load_entry;
  logic                   write0;
  logic                   write1;
  rec_entry_t             write0_entry;
  rec_entry_t             write1_entry;

  // ---------------------------------------------------------------------------
  // Output load, queue first, else straight from the push
  // ---------------------------------------------------------------------------
  assign out_free   = !out_valid_r || i_ready;
  assign bypass     = out_free && (count_r == '0) && i_push0;
  assign load       = out_free && ((count_r != '0) || i_push0);
  assign load_entry = (count_r != '0) ? mem_r[rd_ptr_r] : i_data0;

  always_comb begin
    write0       = 1'b0;
    write1       = 1'b0;
    write0_entry = i_data0;
    write1_entry = i_data1;
    if (bypass) begin
      write0       = i_push1;
      write0_entry = i_data1;
    end else begin
      write0 = i_push0;
      write1 = i_push1;
    end
  end

  always_comb begin
    out_valid_nxt = out_valid_r && !i_ready;
    out_nxt       = out_r;
    if (load) begin
      out_valid_nxt = 1'b1;
      out_nxt.site  = load_entry.site;
      out_nxt.data  = load_entry.data;
      if (load_entry.job) begin
        out_nxt.data[REC_DONE_CYCLE_LSB+:REC_CYCLE_W] = i_cycle + REC_CYCLE_W'(1);
      end
    end

    wr_ptr_nxt = advance(wr_ptr_r, 2'(write0) + 2'(write1));
    rd_ptr_nxt = advance(rd_ptr_r, 2'(load && !bypass));
    count_nxt  = count_r + CNT_W'(write0) + CNT_W'(write1) - CNT_W'(load && !bypass);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      count_r     <= '0;
      out_valid_r <= 1'b0;
    end else begin
      wr_ptr_r    <= wr_ptr_nxt;
      rd_ptr_r    <= rd_ptr_nxt;
      count_r     <= count_nxt;
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r <= out_nxt;
    if (write0) begin
      mem_r[wr_ptr_r] <= write0_entry;
    end
    if (write1) begin
      mem_r[advance(wr_ptr_r, 2'd1)] <= write1_entry;
    end
  end

  assign o_count = count_r;
  assign o_valid = out_valid_r;
  assign o_cpl   = out_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "saw_ctx_recq: DEPTH must be at least 2");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   count_r + CNT_W'(i_push0) + CNT_W'(i_push1) <= CNT_W'(DEPTH) + CNT_W'(load));

  a_push_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push1 |-> i_push0);

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !i_ready |=> o_valid && $stable(
      o_cpl
  ));
`endif

endmodule
