// =============================================================================
// saw_q_fetch.sv : descriptor ring reads and per-site descriptor buffers
// =============================================================================

module saw_q_fetch
  import saw_pkg::*;
#(
    localparam int unsigned RING_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read address and data
    output logic                   o_arvalid,
    input  logic                   i_arready,
    output logic  [    SITE_W-1:0] o_arsite,
    output addr_t                  o_araddr,
    input  logic                   i_rvalid,
    output logic                   o_rready,
    input  logic  [   QM_ID_W-1:0] i_rid,
    input  logic  [AXI_DATA_W-1:0] i_rdata,
    input  logic  [           1:0] i_rresp,
    input  logic                   i_rlast,

    // Descriptor ring registers
    input  addr_t              i_dq_base[NUM_SITES],
    input  logic  [RING_W-1:0] i_dq_size[NUM_SITES],
    input  logic  [RING_W-1:0] i_dq_prod[NUM_SITES],
    output logic  [RING_W-1:0] o_dq_cons[NUM_SITES],

    // Site state
    input logic [NUM_SITES-1:0] i_site_enable,
    input logic [NUM_SITES-1:0] i_site_rst,
    input logic [NUM_SITES-1:0] i_site_keep,

    // Descriptors to the job table
    output logic [NUM_SITES-1:0] o_desc_valid,
    input  logic [NUM_SITES-1:0] i_desc_ready,
    output logic [    REC_W-1:0] o_desc      [NUM_SITES],

    // Errors and activity
    output logic [NUM_SITES-1:0] o_err,
    output logic [NUM_SITES-1:0] o_busy
);

  localparam int unsigned RING_LSB = $clog2(REC_BYTES);
  localparam int unsigned BEATS = REC_W / AXI_DATA_W;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                  ar_valid_r;
  logic  [   SITE_W-1:0] ar_site_r;
  addr_t                 ar_addr_r;
  logic                  rready_r;

  logic  [NUM_SITES-1:0] busy_r;
  logic  [NUM_SITES-1:0] beat_r;
  logic  [NUM_SITES-1:0] bad_r;
  logic  [NUM_SITES-1:0] halt_r;
  logic  [NUM_SITES-1:0] buf_valid_r;
  logic  [    REC_W-1:0] buf_r       [NUM_SITES];
  logic  [    REC_W-1:0] buf_nxt     [NUM_SITES];
  logic  [   RING_W-1:0] cons_r      [NUM_SITES];
  logic  [   RING_W-1:0] cons_nxt    [NUM_SITES];
  addr_t                 fetch_addr_r[NUM_SITES];

  logic  [NUM_SITES-1:0] req;
  logic  [NUM_SITES-1:0] grant;
  logic  [   SITE_W-1:0] grant_site;
  logic                  grant_valid;
  logic                  ar_load;
  logic                  r_fire;
  logic  [NUM_SITES-1:0] r_hit;
  logic                  r_bad;
  logic  [NUM_SITES-1:0] done_ok;
  logic  [NUM_SITES-1:0] done_bad;
  logic  [NUM_SITES-1:0] discard;

  // ---------------------------------------------------------------------------
  // Request selection
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      req[s] = i_site_enable[s] && !i_site_rst[s] && !halt_r[s]
          && (i_dq_size[s] >= RING_W'(2)) && (i_dq_prod[s] != cons_r[s])
          && !buf_valid_r[s] && !busy_r[s];
    end
  end

  saw_rr_arb #(
      .N(NUM_SITES)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (req),
      .i_advance  (ar_load),
      .o_grant    (grant),
      .o_grant_idx(grant_site),
      .o_valid    (grant_valid)
  );

  assign ar_load = grant_valid && (!ar_valid_r || i_arready);

  // The address and the descriptor buffers are cleared in reset as well, so
  // that every output of the unit is known from the first cycle after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_site_r  <= '0;
      ar_addr_r  <= '0;
      rready_r   <= 1'b0;
    end else begin
      rready_r <= 1'b1;
      if (ar_load) begin
        ar_valid_r <= 1'b1;
        ar_site_r  <= grant_site;
        ar_addr_r  <= fetch_addr_r[grant_site];
      end else if (i_arready) begin
        ar_valid_r <= 1'b0;
      end
    end
  end

  assign o_arvalid = ar_valid_r;
  assign o_arsite = ar_site_r;
  assign o_araddr = ar_addr_r;
  assign o_rready = rready_r;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  // Each site has at most one read in flight, so beats of one ID arrive in
  // order and fill the site's buffer low half first.
  assign r_fire = i_rvalid && rready_r;
  assign r_bad = i_rresp != RESP_OKAY;

  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      r_hit[s]    = r_fire && (i_rid == QM_ID_W'(s));
      discard[s]  = i_site_rst[s] || halt_r[s];
      done_ok[s]  = r_hit[s] && i_rlast && !(bad_r[s] || r_bad) && !discard[s];
      done_bad[s] = r_hit[s] && i_rlast && (bad_r[s] || r_bad) && !discard[s];
    end
  end

  // The index and the buffer are written in every cycle, so that the reset
  // stays outside their hold path. A conditional write of an unpacked array
  // becomes a memory write port in synthesis, which puts the reset under the
  // write enable, and the netlist then leaves reset only from known values.
  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      cons_nxt[s] = cons_r[s];
      if (i_site_rst[s] && !i_site_keep[s]) begin
        cons_nxt[s] = '0;
      end else if (done_ok[s]) begin
        cons_nxt[s] = (cons_r[s] == i_dq_size[s] - 1'b1) ? '0 : cons_r[s] + 1'b1;
      end

      buf_nxt[s] = buf_r[s];
      if (r_hit[s]) begin
        buf_nxt[s][beat_r[s]*AXI_DATA_W+:AXI_DATA_W] = i_rdata;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SITES; s++) begin
      if (!i_rst_n) begin
        busy_r[s]      <= 1'b0;
        beat_r[s]      <= 1'b0;
        bad_r[s]       <= 1'b0;
        halt_r[s]      <= 1'b0;
        buf_valid_r[s] <= 1'b0;
        cons_r[s]      <= '0;
        buf_r[s]       <= '0;
      end else begin
        if (ar_load && grant[s]) begin
          busy_r[s] <= 1'b1;
        end else if (r_hit[s] && i_rlast) begin
          busy_r[s] <= 1'b0;
        end

        if (r_hit[s]) begin
          beat_r[s] <= !i_rlast;
          bad_r[s]  <= !i_rlast && (bad_r[s] || r_bad);
        end

        halt_r[s] <= (halt_r[s] && !i_site_rst[s]) || done_bad[s];

        if (i_site_rst[s]) begin
          buf_valid_r[s] <= 1'b0;
        end else if (done_ok[s]) begin
          buf_valid_r[s] <= 1'b1;
        end else if (i_desc_ready[s]) begin
          buf_valid_r[s] <= 1'b0;
        end

        cons_r[s] <= cons_nxt[s];
        buf_r[s]  <= buf_nxt[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SITES; s++) begin
      fetch_addr_r[s] <= i_dq_base[s] + (addr_t'(cons_r[s]) << RING_LSB);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      o_dq_cons[s] = cons_r[s];
      o_desc[s]    = buf_r[s];
    end
  end

  // The offer comes straight from the buffer, so it stays up in the first
  // cycle of a site reset. The job table takes nothing from a site in reset,
  // and the buffer clears at the following edge.
  assign o_desc_valid = buf_valid_r;
  assign o_err        = done_bad;
  assign o_busy       = busy_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ar_valid_r && !i_arready |=> ar_valid_r && $stable(
      ar_site_r
  ) && $stable(
      ar_addr_r
  ));

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   r_fire |-> i_rid < QM_ID_W'(NUM_SITES) && (r_hit & busy_r) == r_hit);

  a_r_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   r_fire |-> i_rlast == beat_r[SITE_W'(i_rid)]);

  a_one_read_per_site :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & busy_r) == '0);

  a_buffer_free_on_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (busy_r & buf_valid_r) == '0);

  for (genvar s = 0; s < NUM_SITES; s++) begin : g_check
    logic [REC_W-1:0] desc_d;
    logic             held_d;

    always_ff @(posedge i_clk) begin
      desc_d <= buf_r[s];
      held_d <= i_rst_n && o_desc_valid[s] && !i_desc_ready[s] && !i_site_rst[s];
    end

    a_desc_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     held_d && !i_site_rst[s] |-> o_desc_valid[s] && buf_r[s] == desc_d);

    a_no_take_in_reset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_desc_valid[s] && i_desc_ready[s] |-> !i_site_rst[s]);

    // Only a site's own abort or halt completes its read without effect
    a_read_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     r_hit[s] && i_rlast && !i_site_rst[s] && !halt_r[s]
                     |-> done_ok[s] || done_bad[s]);
  end

  if (BEATS != 2) begin : g_beats
    initial $fatal(1, "saw_q_fetch: a descriptor must take two beats");
  end
`endif

endmodule
