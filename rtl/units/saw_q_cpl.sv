// =============================================================================
// saw_q_cpl.sv : completion record writes, producer indices and credits
// =============================================================================

module saw_q_cpl
  import saw_pkg::*;
#(
    localparam int unsigned RING_W    = 16,
    localparam int unsigned RESERVE_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write address, data and response
    output logic                   o_awvalid,
    input  logic                   i_awready,
    output logic  [    SITE_W-1:0] o_awsite,
    output addr_t                  o_awaddr,
    output logic                   o_wvalid,
    input  logic                   i_wready,
    output logic  [AXI_DATA_W-1:0] o_wdata,
    output logic                   o_wlast,
    input  logic                   i_bvalid,
    output logic                   o_bready,
    input  logic  [   QM_ID_W-1:0] i_bid,
    input  logic  [           1:0] i_bresp,

    // Completion ring registers
    input  addr_t                 i_cq_base   [NUM_SITES],
    input  logic  [   RING_W-1:0] i_cq_size   [NUM_SITES],
    input  logic  [   RING_W-1:0] i_cq_cons   [NUM_SITES],
    output logic  [   RING_W-1:0] o_cq_prod   [NUM_SITES],
    output logic  [NUM_SITES-1:0] o_cpl_posted,

    // Site state
    input logic [NUM_SITES-1:0] i_site_rst,
    input logic [NUM_SITES-1:0] i_site_keep,

    // Records and reservations from the job table
    input  logic                 i_cpl_valid,
    output logic                 o_cpl_ready,
    input  cpl_t                 i_cpl,
    input  logic [RESERVE_W-1:0] i_cpl_reserve[NUM_SITES],
    output logic [   RING_W-1:0] o_cpl_credit [NUM_SITES],

    // Errors and activity
    output logic [NUM_SITES-1:0] o_err,
    output logic [NUM_SITES-1:0] o_busy
);

  localparam int unsigned RING_LSB = $clog2(REC_BYTES);
  localparam int unsigned BEATS = REC_W / AXI_DATA_W;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PHASE_BIT = REC_W - 1;
  localparam int unsigned WIDE_W = RING_W + 1;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                   ready_r;
  logic                   aw_valid_r;
  logic  [    SITE_W-1:0] aw_site_r;
  addr_t                  aw_addr_r;
  logic                   w_valid_r;
  logic                   w_last_r;
  logic  [AXI_DATA_W-1:0] w_data_r;
  logic  [AXI_DATA_W-1:0] w_next_r;
  logic                   bready_r;

  logic  [ NUM_SITES-1:0] halt_r;
  logic  [ NUM_SITES-1:0] posted_r;
  logic  [    RING_W-1:0] prod_r         [NUM_SITES];
  logic  [    RING_W-1:0] prod_nxt       [NUM_SITES];
  logic  [ NUM_SITES-1:0] prod_phase_r;
  logic  [ NUM_SITES-1:0] prod_phase_nxt;
  logic  [    RING_W-1:0] wr_idx_r       [NUM_SITES];
  logic  [    RING_W-1:0] wr_idx_nxt     [NUM_SITES];
  logic  [ NUM_SITES-1:0] wr_phase_r;
  logic  [ NUM_SITES-1:0] wr_phase_nxt;
  addr_t                  wr_addr_r      [NUM_SITES];
  logic  [    RING_W-1:0] alloc_r        [NUM_SITES];
  logic  [    RING_W-1:0] alloc_nxt      [NUM_SITES];
  logic  [    RING_W-1:0] credit_r       [NUM_SITES];
  logic  [    RING_W-1:0] credit_nxt     [NUM_SITES];
  logic  [     CNT_W-1:0] queued_r       [NUM_SITES];
  logic  [    RING_W-1:0] inflight_r     [NUM_SITES];

  // Buffer and issue
  logic                   push;
  logic                   pop;
  logic                   fifo_full;
  logic                   fifo_empty;
  logic  [     CNT_W-1:0] fifo_count;
  cpl_t                   head;
  logic  [ NUM_SITES-1:0] drop;
  logic                   head_drop;
  logic                   issue_free;
  logic                   load;
  logic                   b_fire;
  logic                   b_bad;
  logic  [ NUM_SITES-1:0] b_hit;
  logic  [ NUM_SITES-1:0] b_ok;
  logic  [ NUM_SITES-1:0] b_err;
  logic  [ NUM_SITES-1:0] load_hit;
  logic  [ NUM_SITES-1:0] push_hit;
  logic  [ NUM_SITES-1:0] pop_hit;

  // ---------------------------------------------------------------------------
  // Record buffer
  // ---------------------------------------------------------------------------
  // Records of a site that is halted or in reset are taken and dropped, both
  // on arrival and at the head of the buffer.
  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      drop[s] = i_site_rst[s] || halt_r[s];
    end
  end

  assign push = i_cpl_valid && ready_r && !drop[i_cpl.site];

  saw_fifo #(
      .WIDTH($bits(cpl_t)),
      .DEPTH(DEPTH)
  ) u_buf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (push),
      .i_data (i_cpl),
      .o_full (fifo_full),
      .i_pop  (pop),
      .o_data (head),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  assign issue_free = (!aw_valid_r || i_awready) && (!w_valid_r || (i_wready && w_last_r));
  assign head_drop  = !fifo_empty && drop[head.site];
  assign load       = !fifo_empty && !drop[head.site] && issue_free;
  assign pop        = head_drop || load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= (fifo_count + CNT_W'(push) - CNT_W'(pop)) < CNT_W'(DEPTH);
    end
  end

  assign o_cpl_ready = ready_r;

  // ---------------------------------------------------------------------------
  // Write issue
  // ---------------------------------------------------------------------------
  // AW and both W beats are offered together. The phase bit replaces the top
  // bit of the record as the second beat is staged.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      w_valid_r  <= 1'b0;
      w_last_r   <= 1'b0;
      bready_r   <= 1'b0;
    end else begin
      bready_r <= 1'b1;
      if (load) begin
        aw_valid_r <= 1'b1;
        w_valid_r  <= 1'b1;
        w_last_r   <= 1'b0;
      end else begin
        if (i_awready) begin
          aw_valid_r <= 1'b0;
        end
        if (w_valid_r && i_wready) begin
          w_valid_r <= !w_last_r;
          w_last_r  <= 1'b1;
        end
      end
    end
  end

  // The channel payload is cleared in reset, so that every output of the unit
  // is known from the first cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_site_r <= '0;
      aw_addr_r <= '0;
      w_data_r  <= '0;
    end else if (load) begin
      aw_site_r <= head.site;
      aw_addr_r <= wr_addr_r[head.site];
      w_data_r  <= head.data[AXI_DATA_W-1:0];
    end else if (w_valid_r && i_wready && !w_last_r) begin
      w_data_r <= w_next_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      w_next_r <= {wr_phase_r[head.site], head.data[PHASE_BIT-1:AXI_DATA_W]};
    end
  end

  assign o_awvalid = aw_valid_r;
  assign o_awsite = aw_site_r;
  assign o_awaddr = aw_addr_r;
  assign o_wvalid = w_valid_r;
  assign o_wdata = w_data_r;
  assign o_wlast = w_last_r;
  assign o_bready = bready_r;

  // ---------------------------------------------------------------------------
  // Responses and per-site indices
  // ---------------------------------------------------------------------------
  assign b_fire = i_bvalid && bready_r;
  assign b_bad = i_bresp != RESP_OKAY;

  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      b_hit[s]    = b_fire && (i_bid == QM_ID_W'(s));
      b_ok[s]     = b_hit[s] && !b_bad && !drop[s];
      b_err[s]    = b_hit[s] && b_bad && !drop[s];
      load_hit[s] = load && (head.site == SITE_W'(s));
      pop_hit[s]  = pop && (head.site == SITE_W'(s));
      push_hit[s] = push && (i_cpl.site == SITE_W'(s));
    end
  end

  // The indices are written in every cycle, so that the reset stays outside
  // their hold path. A conditional write of an unpacked array becomes a
  // memory write port in synthesis, which puts the reset under the write
  // enable, and the netlist then leaves reset only from a known index.
  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      prod_nxt[s]       = prod_r[s];
      prod_phase_nxt[s] = prod_phase_r[s];
      if (i_site_rst[s] && !i_site_keep[s]) begin
        prod_nxt[s]       = '0;
        prod_phase_nxt[s] = 1'b1;
      end else if (b_ok[s]) begin
        if (prod_r[s] == i_cq_size[s] - 1'b1) begin
          prod_nxt[s]       = '0;
          prod_phase_nxt[s] = !prod_phase_r[s];
        end else begin
          prod_nxt[s] = prod_r[s] + 1'b1;
        end
      end

      // Writes restart at the producer index after an abort
      wr_idx_nxt[s]   = wr_idx_r[s];
      wr_phase_nxt[s] = wr_phase_r[s];
      if (i_site_rst[s]) begin
        wr_idx_nxt[s]   = i_site_keep[s] ? prod_r[s] : '0;
        wr_phase_nxt[s] = i_site_keep[s] ? prod_phase_r[s] : 1'b1;
      end else if (load_hit[s]) begin
        if (wr_idx_r[s] == i_cq_size[s] - 1'b1) begin
          wr_idx_nxt[s]   = '0;
          wr_phase_nxt[s] = !wr_phase_r[s];
        end else begin
          wr_idx_nxt[s] = wr_idx_r[s] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SITES; s++) begin
      if (!i_rst_n) begin
        halt_r[s]       <= 1'b0;
        posted_r[s]     <= 1'b0;
        prod_r[s]       <= '0;
        prod_phase_r[s] <= 1'b1;
        wr_idx_r[s]     <= '0;
        wr_phase_r[s]   <= 1'b1;
        queued_r[s]     <= '0;
        inflight_r[s]   <= '0;
      end else begin
        halt_r[s] <= (halt_r[s] && !i_site_rst[s]) || b_err[s];
        posted_r[s] <= b_ok[s];
        queued_r[s] <= queued_r[s] + CNT_W'(push_hit[s]) - CNT_W'(pop_hit[s]);
        inflight_r[s] <= inflight_r[s] + RING_W'(load_hit[s]) - RING_W'(b_hit[s]);
        prod_r[s] <= prod_nxt[s];
        prod_phase_r[s] <= prod_phase_nxt[s];
        wr_idx_r[s] <= wr_idx_nxt[s];
        wr_phase_r[s] <= wr_phase_nxt[s];
      end
    end
  end

  // The next record address trails the write index by one cycle. A site's
  // records load at most every second cycle, so it is current at each load.
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SITES; s++) begin
      wr_addr_r[s] <= i_cq_base[s] + (addr_t'(wr_idx_r[s]) << RING_LSB);
    end
  end

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  // alloc is the producer index plus every entry reserved and not yet posted.
  // Posting moves an entry from the second term to the first, so only
  // reservations and aborts change it. The credit is the free space from
  // alloc up to the entry behind the consumer index, and it reflects a
  // reservation in the next cycle.
  //
  // A halted site keeps its credit until its abort starts. The job table
  // learns of a write error only from the abort, and it reserves against the
  // credit of the cycle before, so a credit that fell at the halt would be
  // overdrawn by the reservations of the cycles in between.
  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      logic [WIDE_W-1:0] sum;
      logic [WIDE_W-1:0] wrapped;
      logic [WIDE_W-1:0] gap;
      sum     = WIDE_W'(alloc_r[s]) + WIDE_W'(i_cpl_reserve[s]);
      wrapped = sum - WIDE_W'(i_cq_size[s]);
      if (i_site_rst[s]) begin
        alloc_nxt[s] = i_site_keep[s] ? prod_r[s] : '0;
      end else if (!wrapped[WIDE_W-1]) begin
        alloc_nxt[s] = wrapped[RING_W-1:0];
      end else begin
        alloc_nxt[s] = sum[RING_W-1:0];
      end

      gap = WIDE_W'(i_cq_cons[s]) - WIDE_W'(alloc_r[s]) - WIDE_W'(i_cpl_reserve[s]) - 1'b1;
      if (i_site_rst[s] || i_cq_size[s] < RING_W'(2) || i_cq_cons[s] >= i_cq_size[s]) begin
        credit_nxt[s] = '0;
      end else if (gap[WIDE_W-1]) begin
        credit_nxt[s] = gap[RING_W-1:0] + i_cq_size[s];
      end else begin
        credit_nxt[s] = gap[RING_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SITES; s++) begin
      if (!i_rst_n) begin
        alloc_r[s]  <= '0;
        credit_r[s] <= '0;
      end else begin
        alloc_r[s]  <= alloc_nxt[s];
        credit_r[s] <= credit_nxt[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      o_cq_prod[s]    = prod_r[s];
      o_cpl_credit[s] = credit_r[s];
      o_busy[s]       = (queued_r[s] != '0) || (inflight_r[s] != '0);
    end
  end

  assign o_cpl_posted = posted_r;
  assign o_err        = b_err;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [RING_W-1:0] unused_res_r[NUM_SITES];
  logic [RING_W-1:0] cq_size_d   [NUM_SITES];
  logic [RING_W-1:0] cq_cons_d   [NUM_SITES];

  // Records beyond the reservations of a site would overrun its ring
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SITES; s++) begin
      if (!i_rst_n || i_site_rst[s]) begin
        unused_res_r[s] <= '0;
      end else begin
        unused_res_r[s] <= unused_res_r[s] + RING_W'(i_cpl_reserve[s])
            - RING_W'(i_cpl_valid && ready_r && i_cpl.site == SITE_W'(s));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SITES; s++) begin
      cq_size_d[s] <= i_cq_size[s];
      cq_cons_d[s] <= i_cq_cons[s];
    end
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   aw_valid_r && !i_awready |=> aw_valid_r && $stable(
      aw_addr_r
  ) && $stable(
      aw_site_r
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   w_valid_r && !i_wready |=> w_valid_r && $stable(
      w_data_r
  ) && $stable(
      w_last_r
  ));

  if (NUM_SITES < (1 << SITE_W)) begin : g_site_range
    a_cpl_site :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_cpl_valid |-> i_cpl.site < SITE_W'(NUM_SITES));
  end

  a_cpl_phase_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_valid |-> !i_cpl.data[PHASE_BIT]);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !fifo_full);

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   b_fire |-> i_bid < QM_ID_W'(NUM_SITES)
                   && inflight_r[SITE_W'(i_bid)] != '0);

  for (genvar s = 0; s < NUM_SITES; s++) begin : g_check
    a_reserve_in_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_site_rst[s])
                     RING_W'(i_cpl_reserve[s]) <= credit_r[s]);

    // The job table reserves against the credit of the cycle before, so the
    // credit may fall only by its reservations while the ring registers hold
    a_credit_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_site_rst[s])
                     i_cq_size[s] == cq_size_d[s] && i_cq_cons[s] == cq_cons_d[s]
                     |-> WIDE_W'(credit_nxt[s]) + WIDE_W'(i_cpl_reserve[s]) >= WIDE_W'(credit_r[s]));

    a_record_reserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_site_rst[s])
                     i_cpl_valid && ready_r && i_cpl.site == SITE_W'(s)
                     |-> unused_res_r[s] != '0);

    a_load_address :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     load_hit[s] |-> wr_addr_r[s]
                     == i_cq_base[s] + (addr_t'(wr_idx_r[s]) << RING_LSB));

    // Only a site's own abort or halt drops its records and voids its writes
    a_record_drop_own_site :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_cpl_valid && ready_r && (i_cpl.site == SITE_W'(s)) && !push
                     |-> i_site_rst[s] || halt_r[s]);

    a_head_drop_own_site :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     head_drop && (head.site == SITE_W'(s)) |-> i_site_rst[s] || halt_r[s]);

    a_response_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     b_hit[s] && !b_bad && !i_site_rst[s] && !halt_r[s] |-> b_ok[s]);
  end

  if (BEATS != 2) begin : g_beats
    initial $fatal(1, "saw_q_cpl: a record must take two beats");
  end
`endif

endmodule
