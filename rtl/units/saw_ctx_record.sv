// =============================================================================
// saw_ctx_record.sv : completion records and their queue reservations
// =============================================================================

module saw_ctx_record
  import saw_pkg::*;
  import saw_ctx_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [31:0] i_cycle,

    // Result records
    input logic       [CTX_W-1:0] i_res_ctx,
    input logic                   i_res_normal,
    input logic                   i_res_close,
    input rec_entry_t             i_pulse_entry,
    input rec_entry_t             i_job_entry,

    // Contexts
    input  job_t                          i_job          [NUM_CTX],
    input  logic        [    NUM_CTX-1:0] i_last,
    input  logic        [    NUM_CTX-1:0] i_pulse_records,
    input  logic        [CLAIM_CNT_W-1:0] i_records_owed [NUM_CTX],
    input  logic        [    NUM_CTX-1:0] i_record_req,
    input  job_status_e                   i_record_status[NUM_CTX],
    output logic        [    NUM_CTX-1:0] o_record_grant,
    output logic        [    NUM_CTX-1:0] o_record_room,
    input  logic                          i_pick_valid,
    input  logic        [      CTX_W-1:0] i_pick_ctx,

    // Refused descriptors
    input  logic        [NUM_SITES-1:0] i_bad_req,
    output logic        [NUM_SITES-1:0] o_bad_grant,
    input  lctx_field_t                 i_desc_lctx[NUM_SITES],
    input  job_t                        i_desc_job [NUM_SITES],

    // Completion ring
    output logic o_cpl_valid,
    input  logic i_cpl_ready,
    output cpl_t o_cpl
);

  localparam int unsigned RECQ_DEPTH = 12;
  localparam int unsigned RECQ_CNT_W = $clog2(RECQ_DEPTH + 1);
  localparam int unsigned OWED_W = $clog2(NUM_CTX * (CLAIM_DEPTH + 1) + RECQ_DEPTH + 1);

  // Queue and reservations
  logic                        res_pulse_rec;
  logic                        recq_push0;
  logic                        recq_push1;
  rec_entry_t                  recq_data0;
  rec_entry_t                  recq_data1;
  logic       [RECQ_CNT_W-1:0] recq_count;
  logic       [    OWED_W-1:0] records_owed;
  logic       [    OWED_W-1:0] records_held;
  logic       [RECQ_CNT_W-1:0] recq_free;
  logic       [RECQ_CNT_W-1:0] recq_free_r;
  logic       [           1:0] records_need     [NUM_CTX];
  logic       [           1:0] pick_need_r;
  logic                        side_push;
  logic                        side_push_r;
  logic                        side_want;
  logic       [RECQ_CNT_W-1:0] record_spend;
  logic       [RECQ_CNT_W-1:0] record_avail;
  logic       [RECQ_CNT_W-1:0] record_room;
  logic                        side_room;

  // Side records
  logic                        abort_rec_any;
  logic       [   NUM_CTX-1:0] abort_rec_grant;
  logic       [     CTX_W-1:0] abort_rec_ctx;
  logic                        abort_rec_valid;
  logic       [   NUM_CTX-1:0] abort_rec_onehot;
  logic       [    SITE_W-1:0] bad_site;
  logic                        bad_valid;
  logic       [ NUM_SITES-1:0] bad_onehot;
  logic       [ NUM_SITES-1:0] bad_grant;
  logic                        bad_hold_valid_r;
  rec_entry_t                  bad_hold_r;
  logic                        bad_push;

  // ---------------------------------------------------------------------------
  // Side record arbiters
  // ---------------------------------------------------------------------------
  saw_rr_arb #(
      .N(NUM_CTX)
  ) u_abort_rec_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_record_req),
      .i_advance  (abort_rec_any),
      .o_grant    (abort_rec_onehot),
      .o_grant_idx(abort_rec_ctx),
      .o_valid    (abort_rec_valid)
  );

  saw_rr_arb #(
      .N(NUM_SITES)
  ) u_bad_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_bad_req),
      .i_advance  (|bad_grant),
      .o_grant    (bad_onehot),
      .o_grant_idx(bad_site),
      .o_valid    (bad_valid)
  );

  // ---------------------------------------------------------------------------
  // Queue reservations
  // ---------------------------------------------------------------------------
  // Every dispatched pulse holds queue entries for the records its result
  // will push, so a result always finds room and a stalled drain holds off
  // dispatch instead. The room is taken from last cycle's count and owed
  // records, less what last cycle's dispatch and side record took, so it is
  // never above the true room and no input reaches the dispatch view.
  always_comb begin
    records_owed = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      records_owed = records_owed + OWED_W'(i_records_owed[c]);
    end
    records_held = records_owed + OWED_W'(recq_count);
    recq_free = '0;
    if (records_held < OWED_W'(RECQ_DEPTH)) begin
      recq_free = RECQ_CNT_W'(OWED_W'(RECQ_DEPTH) - records_held);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recq_free_r <= RECQ_CNT_W'(RECQ_DEPTH);
      pick_need_r <= '0;
      side_push_r <= 1'b0;
    end else begin
      recq_free_r <= recq_free;
      pick_need_r <= i_pick_valid ? records_need[i_pick_ctx] : 2'd0;
      side_push_r <= side_push;
    end
  end

  assign side_want = bad_hold_valid_r || abort_rec_valid;
  assign record_spend = RECQ_CNT_W'(pick_need_r) + RECQ_CNT_W'(side_push_r);
  assign record_avail = (recq_free_r > record_spend) ? recq_free_r - record_spend : '0;
  assign record_room = (record_avail > RECQ_CNT_W'(side_want)) ?
                       record_avail - RECQ_CNT_W'(side_want) : '0;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      records_need[c]  = 2'(i_pulse_records[c]) + 2'(i_last[c]);
      o_record_room[c] = RECQ_CNT_W'(records_need[c]) <= record_room;
    end
  end

  // ---------------------------------------------------------------------------
  // Side records
  // ---------------------------------------------------------------------------
  // Side records wait for a cycle without a result and for an entry not held
  // by a dispatched pulse. A BAD_DESCRIPTOR record waits one cycle in a
  // holding register so that its reservation reaches the ring writer first.
  assign side_room = !i_res_normal && (record_avail != '0);
  assign bad_push = side_room && bad_hold_valid_r;
  assign abort_rec_any = side_room && !bad_hold_valid_r && abort_rec_valid;
  assign side_push = bad_push || abort_rec_any;

  always_comb begin
    abort_rec_grant = '0;
    bad_grant       = '0;
    if (abort_rec_any) begin
      abort_rec_grant = abort_rec_onehot;
    end
    if (!bad_hold_valid_r && bad_valid) begin
      bad_grant = bad_onehot;
    end
  end

  assign o_record_grant = abort_rec_grant;
  assign o_bad_grant    = bad_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_hold_valid_r <= 1'b0;
    end else if (|bad_grant) begin
      bad_hold_valid_r <= 1'b1;
    end else if (bad_push) begin
      bad_hold_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    job_report_t bad_report;
    bad_report            = i_desc_job[bad_site].report;
    bad_report.rt         = 1'b0;
    bad_report.rt_overrun = 1'b0;
    if (|bad_grant) begin
      bad_hold_r.job  <= 1'b1;
      bad_hold_r.site <= bad_site;
      bad_hold_r.data <= job_record(i_desc_lctx[bad_site], JOB_BAD_DESC, bad_report);
    end
  end

  // ---------------------------------------------------------------------------
  // Record queue
  // ---------------------------------------------------------------------------
  assign res_pulse_rec = i_res_normal && i_job[i_res_ctx].pulse_records;

  always_comb begin
    rec_entry_t side_entry;

    side_entry = bad_hold_r;
    if (!bad_hold_valid_r) begin
      side_entry.job = 1'b1;
      side_entry.site = ctx_site(abort_rec_ctx);
      side_entry.data = job_record(local_ctx(abort_rec_ctx), i_record_status[abort_rec_ctx],
                                   i_job[abort_rec_ctx].report);
    end

    recq_push0 = 1'b0;
    recq_push1 = 1'b0;
    recq_data0 = i_pulse_entry;
    recq_data1 = i_job_entry;
    if (res_pulse_rec) begin
      recq_push0 = 1'b1;
      recq_push1 = i_res_close;
    end else if (i_res_close) begin
      recq_push0 = 1'b1;
      recq_data0 = i_job_entry;
    end else if (abort_rec_any || bad_push) begin
      recq_push0 = 1'b1;
      recq_data0 = side_entry;
    end
  end

  saw_ctx_recq #(
      .DEPTH(RECQ_DEPTH)
  ) u_recq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cycle(i_cycle),
      .i_push0(recq_push0),
      .i_data0(recq_data0),
      .i_push1(recq_push1),
      .i_data1(recq_data1),
      .o_count(recq_count),
      .o_valid(o_cpl_valid),
      .i_ready(i_cpl_ready),
      .o_cpl  (o_cpl)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_record_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_res_normal |-> recq_count + RECQ_CNT_W'(recq_push0) + RECQ_CNT_W'(recq_push1)
                   <= RECQ_CNT_W'(RECQ_DEPTH));

  a_record_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) records_held <= OWED_W'(RECQ_DEPTH));

  a_record_estimate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_avail <= recq_free);

  a_cpl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_cpl_valid && !i_cpl_ready |=> o_cpl_valid && $stable(
      o_cpl
  ));
`endif

endmodule
