// =============================================================================
// tb_q.sv : ring unit testbench with host memory and job table
// =============================================================================

module tb_q;
  import saw_pkg::*;
  import saw_ctx_pkg::*;

  localparam int unsigned RING_W = 16;
  localparam int unsigned NSITE = NUM_SITES;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned ERR_AGE = 12;
  localparam logic [39:0] MEM_TOP = 40'h9A_0000_0000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic                   awvalid;
  logic                   awready = 1'b0;
  logic  [   QM_ID_W-1:0] awid;
  logic  [AXI_ADDR_W-1:0] awaddr;
  logic  [           7:0] awlen;
  logic  [           2:0] awsize;
  logic  [           1:0] awburst;
  logic                   wvalid;
  logic                   wready = 1'b0;
  logic  [AXI_DATA_W-1:0] wdata;
  logic  [AXI_STRB_W-1:0] wstrb;
  logic                   wlast;
  logic                   bvalid = 1'b0;
  logic                   bready;
  logic  [   QM_ID_W-1:0] bid = '0;
  logic  [           1:0] bresp = '0;
  logic                   arvalid;
  logic                   arready = 1'b0;
  logic  [   QM_ID_W-1:0] arid;
  logic  [AXI_ADDR_W-1:0] araddr;
  logic  [           7:0] arlen;
  logic  [           2:0] arsize;
  logic  [           1:0] arburst;
  logic                   rvalid = 1'b0;
  logic                   rready;
  logic  [   QM_ID_W-1:0] rid = '0;
  logic  [AXI_DATA_W-1:0] rdata = '0;
  logic  [           1:0] rresp = '0;
  logic                   rlast = 1'b0;

  addr_t                  dq_base          [NSITE];
  logic  [    RING_W-1:0] dq_size          [NSITE];
  logic  [    RING_W-1:0] dq_prod          [NSITE];
  logic  [    RING_W-1:0] dq_cons          [NSITE];
  addr_t                  cq_base          [NSITE];
  logic  [    RING_W-1:0] cq_size          [NSITE];
  logic  [    RING_W-1:0] cq_cons          [NSITE];
  logic  [    RING_W-1:0] cq_prod          [NSITE];
  logic  [     NSITE-1:0] cpl_posted;
  logic  [     NSITE-1:0] site_enable = '0;
  logic  [     NSITE-1:0] site_rst = '0;
  logic  [     NSITE-1:0] site_keep = '0;
  logic  [     NSITE-1:0] site_quiet;
  logic  [     NSITE-1:0] desc_valid;
  logic  [     NSITE-1:0] desc_ready = '0;
  logic  [     REC_W-1:0] desc             [NSITE];
  logic                   cpl_valid = 1'b0;
  logic                   cpl_ready;
  cpl_t                   cpl = '0;
  logic  [           1:0] cpl_reserve      [NSITE];
  logic  [    RING_W-1:0] cpl_credit       [NSITE];
  logic                   err_valid;
  logic  [    SITE_W-1:0] err_site;
  logic  [           1:0] err_code;

  saw_q dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .o_mq_awvalid    (awvalid),
      .i_mq_awready    (awready),
      .o_mq_awid       (awid),
      .o_mq_awaddr     (awaddr),
      .o_mq_awlen      (awlen),
      .o_mq_awsize     (awsize),
      .o_mq_awburst    (awburst),
      .o_mq_wvalid     (wvalid),
      .i_mq_wready     (wready),
      .o_mq_wdata      (wdata),
      .o_mq_wstrb      (wstrb),
      .o_mq_wlast      (wlast),
      .i_mq_bvalid     (bvalid),
      .o_mq_bready     (bready),
      .i_mq_bid        (bid),
      .i_mq_bresp      (bresp),
      .o_mq_arvalid    (arvalid),
      .i_mq_arready    (arready),
      .o_mq_arid       (arid),
      .o_mq_araddr     (araddr),
      .o_mq_arlen      (arlen),
      .o_mq_arsize     (arsize),
      .o_mq_arburst    (arburst),
      .i_mq_rvalid     (rvalid),
      .o_mq_rready     (rready),
      .i_mq_rid        (rid),
      .i_mq_rdata      (rdata),
      .i_mq_rresp      (rresp),
      .i_mq_rlast      (rlast),
      .i_dq_base       (dq_base),
      .i_dq_size       (dq_size),
      .i_dq_prod       (dq_prod),
      .o_dq_cons       (dq_cons),
      .i_cq_base       (cq_base),
      .i_cq_size       (cq_size),
      .i_cq_cons       (cq_cons),
      .o_cq_prod       (cq_prod),
      .o_cpl_posted    (cpl_posted),
      .i_site_enable   (site_enable),
      .i_site_rst      (site_rst),
      .i_site_keep     (site_keep),
      .o_site_quiet    (site_quiet),
      .o_desc_valid    (desc_valid),
      .i_desc_ready    (desc_ready),
      .o_desc          (desc),
      .i_cpl_valid     (cpl_valid),
      .o_cpl_ready     (cpl_ready),
      .i_cpl           (cpl),
      .i_cpl_reserve   (cpl_reserve),
      .o_cpl_credit    (cpl_credit),
      .o_site_err_valid(err_valid),
      .o_site_err_site (err_site),
      .o_site_err_code (err_code)
  );

  // ---------------------------------------------------------------------------
  // Reservation logic of the job table
  // ---------------------------------------------------------------------------
  // In the halt phase the reservations come from the job table's own intake,
  // which sees the site go down only with its abort, as it does in the block.
  bit                   use_intake = 1'b0;
  logic     [NSITE-1:0] intake_draw = '0;
  logic     [NSITE-1:0] intake_down;
  logic     [NSITE-1:0] intake_ok;
  logic     [      1:0] intake_reserve    [       NSITE];
  ctx_cfg_t             intake_cfg        [CTX_PER_SITE];

  assign intake_down = site_rst | ~site_enable;

  always_comb begin
    for (int k = 0; k < CTX_PER_SITE; k++) begin
      intake_cfg[k] = '0;
    end
  end

  for (genvar s = 0; s < NSITE; s++) begin : g_intake
    saw_ctx_intake u_intake (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_cycle        ('0),
        .i_site_down    (intake_down[s]),
        .i_site_rst     (site_rst[s]),
        .i_desc_valid   (1'b0),
        .i_desc         ('0),
        .i_ctx_cfg      (intake_cfg),
        .i_slot_free    ('0),
        .i_bad_grant    (1'b0),
        .o_take         (),
        .o_bad_req      (),
        .o_lctx         (),
        .o_job          (),
        .i_credit       (cpl_credit[s]),
        .i_dispatch_draw(intake_draw[s]),
        .i_spare_inc    (1'b0),
        .o_credit_ok    (intake_ok[s]),
        .o_reserve      (intake_reserve[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit cond, input string what);
    if (cond) begin
      passed++;
    end else begin
      failed++;
      $display("tb_q: FAIL at %0t: %s", $time, what);
      $display("tb_q: %0d passed, %0d failed", passed, failed);
      $fatal(1, "tb_q: check failed");
    end
  endfunction

  int unsigned now = 0;
  always @(posedge clk) begin
    now <= now + 1;
    if (now > WATCHDOG) begin
      $fatal(1, "tb_q: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Host memory and its AXI4 slave
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [QM_ID_W-1:0] id;
    logic [39:0]        addr;
    int                 beat;
    int unsigned        due;
    logic [1:0]         err_beats;
  } rd_t;

  typedef struct {
    logic [QM_ID_W-1:0] id;
    logic [39:0]        addr;
  } aw_t;

  typedef struct {
    logic [127:0] data;
    logic         last;
  } wbeat_t;

  typedef struct {
    logic [1:0]  resp;
    int unsigned due;
    logic [39:0] addr;
  } bq_t;

  logic        [127:0] mem            [logic   [39:0]];
  bit                  bad_read       [logic   [39:0]];
  bit                  bad_write      [logic   [39:0]];
  rd_t                 rd_q           [NSITE]          [$];
  aw_t                 aw_q           [    $];
  wbeat_t              w_q            [    $];
  bq_t                 b_q            [NSITE]          [$];
  int unsigned         latency        [NSITE];
  int                  ready_pct = 70;
  int                  valid_pct = 70;

  function automatic bit coin(input int pct);
    return int'($urandom_range(0, 99)) < pct;
  endfunction

  function automatic int outstanding(input int s);
    int n;
    n = rd_q[s].size() + b_q[s].size();
    foreach (aw_q[i]) begin
      if (aw_q[i].id == QM_ID_W'(s)) begin
        n++;
      end
    end
    if (rvalid && rid == QM_ID_W'(s)) begin
      n++;
    end
    if (bvalid && bid == QM_ID_W'(s)) begin
      n++;
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Host and job table models
  // ---------------------------------------------------------------------------
  logic [255:0] exp_desc             [NSITE] [$];
  logic [255:0] exp_rec              [NSITE] [$];
  int           desc_target          [NSITE];
  int           desc_made            [NSITE];
  int           desc_taken           [NSITE];
  int           rec_target           [NSITE];
  int           rec_made             [NSITE];
  int           rec_posted           [NSITE];
  int           reserved             [NSITE];
  int           res_total            [NSITE];
  int           post_total           [NSITE];
  int           exp_dq_cons          [NSITE];
  int           exp_cq_prod          [NSITE];
  int           host_rd              [NSITE];
  bit           host_phase           [NSITE];
  bit           halt_fetch           [NSITE];
  bit           halt_cpl             [NSITE];
  int           err_exp              [NSITE];
  int           err_age              [NSITE];
  int           stable               [NSITE];
  bit           abort_req            [NSITE];
  int           abort_lag = 0;
  int           draw_pct = 20;
  int           settled              [NSITE];
  int           halt_credit_seen = 0;
  int           halt_credit_bad = 0;
  int           halt_reserved = 0;
  int           cons_pct = 30;
  bit           rd_bad               [NSITE];
  int           fetched              [NSITE];
  int           first_post           [NSITE];
  int           first_ar = -1;
  int           aborts_done = 0;
  int           resets_done = 0;
  int           ready_low = 0;
  int           ready_cycles = 0;

  function automatic int ring_next(input int idx, input int size);
    return (idx + 1 == size) ? 0 : idx + 1;
  endfunction

  function automatic logic [39:0] slot(input addr_t base, input int idx);
    return base + 40'(idx) * 40'(REC_BYTES);
  endfunction

  function automatic logic [255:0] mem_entry(input logic [39:0] addr);
    logic [255:0] v;
    v[127:0]   = mem.exists(addr) ? mem[addr] : 'x;
    v[255:128] = mem.exists(addr + 16) ? mem[addr+16] : 'x;
    return v;
  endfunction

  // Handshakes judged at the previous falling edge
  bit                 hs_ar;
  bit                 hs_r;
  bit                 hs_aw;
  bit                 hs_w;
  bit                 hs_b;
  bit                 hs_cpl;
  bit   [  NSITE-1:0] hs_desc;
  logic [      255:0] desc_seen        [NSITE];
  logic [QM_ID_W-1:0] ar_id_seen;
  logic [       39:0] ar_addr_seen;
  logic [       12:0] ar_attr_seen;
  logic [QM_ID_W-1:0] aw_id_seen;
  logic [       39:0] aw_addr_seen;
  logic [       12:0] aw_attr_seen;
  logic [      127:0] w_data_seen;
  logic [       15:0] w_strb_seen;
  logic               w_last_seen;
  int                 res_now          [NSITE];
  logic [  NSITE-1:0] rst_seen = '0;
  logic [  NSITE-1:0] desc_rst_r = '0;
  bit                 arvalid_q = 1'b0;
  bit                 awvalid_q = 1'b0;

  // ---------------------------------------------------------------------------
  // Cycle model
  // ---------------------------------------------------------------------------
  // Every event of the rising edge is accounted at the following falling
  // edge, outputs are checked, and the next stimulus is chosen. Inputs owned
  // by the test sequence change one time step after the falling edge, and
  // handshakes are judged one step later still.
  always @(negedge clk) begin
    if (!rst_n) begin
      check(!awvalid && !wvalid && !arvalid && !bready && !rready,
            "no valid or ready during reset");
      hs_ar = 1'b0;
      hs_r = 1'b0;
      hs_aw = 1'b0;
      hs_w = 1'b0;
      hs_b = 1'b0;
      hs_cpl = 1'b0;
      hs_desc = '0;
      cpl_valid = 1'b0;
      desc_ready = '0;
      for (int s = 0; s < NSITE; s++) begin
        res_now[s]     = 0;
        cpl_reserve[s] = '0;
      end
    end else begin
      account_events();
      check_outputs();
      drive_memory();
      drive_host();
      drive_job_table();
      #2;
      judge_handshakes();
    end
  end

  // ---------------------------------------------------------------------------
  // Events of the last rising edge
  // ---------------------------------------------------------------------------
  task automatic account_events();
    bit b_ok_site [NSITE];
    bit halt_f_old[NSITE];
    bit halt_c_old[NSITE];
    for (int s = 0; s < NSITE; s++) begin
      b_ok_site[s]  = 1'b0;
      halt_f_old[s] = halt_fetch[s];
      halt_c_old[s] = halt_cpl[s];
      halt_fetch[s] = halt_fetch[s] && !site_rst[s];
      halt_cpl[s]   = halt_cpl[s] && !site_rst[s];
      if (site_rst[s]) begin
        reserved[s] = 0;
      end
      if (site_rst[s] && !site_keep[s]) begin
        exp_dq_cons[s] = 0;
        exp_cq_prod[s] = 0;
      end
      res_total[s] += res_now[s];
      reserved[s] += res_now[s];
      res_now[s] = 0;
    end

    // A new request may only come from a site that was running last cycle
    if (arvalid && (!arvalid_q || hs_ar)) begin
      check(int'(arid) < NSITE && !halt_f_old[arid] && !site_rst[arid] && site_enable[arid],
            $sformatf("descriptor read of site %0d only while it runs", arid));
    end
    if (awvalid && (!awvalid_q || hs_aw)) begin
      check(int'(awid) < NSITE && !halt_c_old[awid] && !site_rst[awid], $sformatf(
            "record write of site %0d only while it runs", awid));
    end
    arvalid_q = arvalid;
    awvalid_q = awvalid;

    if (hs_ar) begin
      rd_t rd;
      check(ar_attr_seen == {8'd1, 3'd4, 2'b01}, "descriptor read burst");
      check(ar_addr_seen[4:0] == '0, "descriptor read aligned");
      check(int'(ar_id_seen) < NSITE, "descriptor read ID is a site");
      rd.id = ar_id_seen;
      rd.addr = ar_addr_seen;
      rd.beat = 0;
      rd.due = now + latency[ar_id_seen] + $urandom_range(0, 8);
      rd.err_beats = bad_read.exists(ar_addr_seen) ? 2'($urandom_range(1, 3)) : 2'b00;
      rd_q[ar_id_seen].push_back(rd);
    end

    if (hs_r) begin
      int s;
      s = int'(rid);
      if (rlast) begin
        bit bad;
        bad = rd_bad[s] || (rresp != RESP_OKAY);
        rd_bad[s] = 1'b0;
        if (!(site_rst[s] || halt_f_old[s])) begin
          if (bad) begin
            halt_fetch[s] = 1'b1;
            err_exp[s] |= 1;
          end else begin
            exp_dq_cons[s] = ring_next(exp_dq_cons[s], int'(dq_size[s]));
            fetched[s]++;
          end
        end
      end else begin
        rd_bad[s] = rresp != RESP_OKAY;
      end
    end

    if (hs_aw) begin
      aw_t aw;
      check(aw_attr_seen == {8'd1, 3'd4, 2'b01}, "record write burst");
      check(aw_addr_seen[4:0] == '0, "record write aligned");
      check(int'(aw_id_seen) < NSITE, "record write ID is a site");
      aw.id   = aw_id_seen;
      aw.addr = aw_addr_seen;
      aw_q.push_back(aw);
    end

    if (hs_w) begin
      wbeat_t wb;
      check(w_strb_seen == '1, "record write strobes");
      wb.data = w_data_seen;
      wb.last = w_last_seen;
      w_q.push_back(wb);
    end

    // A write completes once its address and both beats are in
    while (aw_q.size() != 0 && w_q.size() >= 2) begin
      aw_t aw;
      bq_t b;
      int  s;
      aw = aw_q.pop_front();
      s  = int'(aw.id);
      check(!w_q[0].last && w_q[1].last, "WLAST on the second beat only");
      b.addr = aw.addr;
      b.due  = now + latency[s] + $urandom_range(0, 8);
      b.resp = bad_write.exists(aw.addr) ? RESP_SLVERR : RESP_OKAY;
      if (b.resp == RESP_OKAY) begin
        mem[aw.addr]    = w_q[0].data;
        mem[aw.addr+16] = w_q[1].data;
      end
      void'(w_q.pop_front());
      void'(w_q.pop_front());
      b_q[s].push_back(b);
    end

    if (hs_b) begin
      int s;
      s = int'(bid);
      if (!(site_rst[s] || halt_c_old[s])) begin
        if (bresp == RESP_OKAY) begin
          exp_cq_prod[s] = ring_next(exp_cq_prod[s], int'(cq_size[s]));
          b_ok_site[s]   = 1'b1;
          post_total[s]++;
        end else begin
          halt_cpl[s] = 1'b1;
          err_exp[s] |= 2;
        end
      end
    end

    for (int s = 0; s < NSITE; s++) begin
      check(cpl_posted[s] == b_ok_site[s], $sformatf("CPL strobe of site %0d follows B", s));
    end

    for (int s = 0; s < NSITE; s++) begin
      if (hs_desc[s]) begin
        check(exp_desc[s].size() != 0, $sformatf("descriptor of site %0d expected", s));
        check(desc_seen[s] == exp_desc[s][0], $sformatf("descriptor of site %0d in ring order", s));
        void'(exp_desc[s].pop_front());
        desc_taken[s]++;
      end
    end

    // Records taken during a reset are dropped by the unit
    if (hs_cpl) begin
      int s;
      s = int'(cpl.site);
      check(reserved[s] > 0 || site_rst[s], "record sent only against a reservation");
      if (reserved[s] > 0) begin
        reserved[s]--;
      end
      if (!site_rst[s]) begin
        exp_rec[s].push_back(cpl.data);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------
  task automatic check_outputs();
    for (int s = 0; s < NSITE; s++) begin
      int size;
      int occupied;
      int free;
      size = int'(cq_size[s]);
      check(int'(dq_cons[s]) == exp_dq_cons[s], $sformatf(
            "DQ_CONS of site %0d is %0d, expected %0d", s, dq_cons[s], exp_dq_cons[s]));
      check(int'(cq_prod[s]) == exp_cq_prod[s], $sformatf(
            "CQ_PROD of site %0d is %0d, expected %0d", s, cq_prod[s], exp_cq_prod[s]));

      // Credits, exact whenever the site has been settled for two cycles
      stable[s]  = (site_rst[s] || halt_cpl[s]) ? 0 : stable[s] + 1;
      settled[s] = site_rst[s] ? 0 : settled[s] + 1;
      if (size >= 2) begin
        occupied = (exp_cq_prod[s] - int'(cq_cons[s]) + size) % size;
        free     = size - 1 - occupied - (res_total[s] - post_total[s]);
        if (stable[s] >= 2) begin
          check(int'(cpl_credit[s]) == free, $sformatf(
                "credit of site %0d is %0d, expected %0d", s, cpl_credit[s], free));
        end

        // A halted ring keeps its credit until the abort, counted for the
        // halt phase
        if (halt_cpl[s] && settled[s] >= 2) begin
          halt_credit_seen++;
          if (int'(cpl_credit[s]) != free) begin
            halt_credit_bad++;
          end
        end
      end
      if (site_rst[s] && rst_seen[s]) begin
        check(cpl_credit[s] == '0, $sformatf("no credit for site %0d in reset", s));
      end

      // New posts are read back from the ring
      while (host_rd[s] != exp_cq_prod[s] && !site_rst[s]) begin
        logic [255:0] got;
        logic [255:0] want;
        got = mem_entry(slot(cq_base[s], host_rd[s]));
        check(exp_rec[s].size() != 0, $sformatf("record of site %0d expected", s));
        want      = exp_rec[s].pop_front();
        want[255] = host_phase[s];
        check(got == want, $sformatf(
              "record of site %0d at %0d with phase %0d", s, host_rd[s], host_phase[s]));
        host_rd[s] = ring_next(host_rd[s], size);
        if (host_rd[s] == 0) begin
          host_phase[s] = !host_phase[s];
        end
        rec_posted[s]++;
        if (first_post[s] < 0) begin
          first_post[s] = now;
        end
      end

      // Quiet means nothing of the site is left on the bus
      if (site_rst[s] && rst_seen[s] && site_quiet[s]) begin
        check(outstanding(s) == 0, $sformatf("site %0d quiet with transfers outstanding", s));
      end

      // Every error is reported within a few cycles, once
      if (err_exp[s] != 0) begin
        err_age[s]++;
        check(err_age[s] < ERR_AGE, $sformatf("error of site %0d reported", s));
      end else begin
        err_age[s] = 0;
      end
    end

    if (err_valid) begin
      int s;
      s = int'(err_site);
      check(s < NSITE && err_code != 0 && (int'(err_code) & ~err_exp[s]) == 0, $sformatf(
            "site error strobe site %0d code %0d expected %0d", s, err_code, err_exp[s]));
      err_exp[s] &= ~int'(err_code);
      abort_req[s] = 1'b1;
    end

    if (arvalid && first_ar < 0) begin
      first_ar = now;
    end

    ready_cycles++;
    if (!cpl_ready) begin
      ready_low++;
    end
    rst_seen = site_rst;
  endtask

  // ---------------------------------------------------------------------------
  // Memory stimulus
  // ---------------------------------------------------------------------------
  task automatic drive_memory();
    arready = coin(ready_pct);
    awready = coin(ready_pct);
    wready  = coin(ready_pct);

    // Read beats interleave across IDs
    if (!rvalid || hs_r) begin
      int pick[$];
      rvalid = 1'b0;
      for (int s = 0; s < NSITE; s++) begin
        if (rd_q[s].size() != 0 && rd_q[s][0].due <= now) begin
          pick.push_back(s);
        end
      end
      if (pick.size() != 0 && coin(valid_pct)) begin
        int    s;
        logic [39:0] a;
        s      = pick[$urandom_range(0, pick.size()-1)];
        a      = rd_q[s][0].addr + 40'(16 * rd_q[s][0].beat);
        rvalid = 1'b1;
        rid    = QM_ID_W'(s);
        rdata  = mem.exists(a) ? mem[a] : 128'(0);
        rlast  = rd_q[s][0].beat == 1;
        rresp  = rd_q[s][0].err_beats[rd_q[s][0].beat] ? RESP_SLVERR : RESP_OKAY;
        if (rlast) begin
          void'(rd_q[s].pop_front());
        end else begin
          rd_q[s][0].beat = 1;
        end
      end
    end

    // Write responses return in order per ID
    if (!bvalid || hs_b) begin
      int pick[$];
      bvalid = 1'b0;
      for (int s = 0; s < NSITE; s++) begin
        if (b_q[s].size() != 0 && b_q[s][0].due <= now) begin
          pick.push_back(s);
        end
      end
      if (pick.size() != 0 && coin(valid_pct)) begin
        int  s;
        bq_t b;
        s      = pick[$urandom_range(0, pick.size()-1)];
        b      = b_q[s].pop_front();
        bvalid = 1'b1;
        bid    = QM_ID_W'(s);
        bresp  = b.resp;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Host software
  // ---------------------------------------------------------------------------
  task automatic drive_host();
    for (int s = 0; s < NSITE; s++) begin
      int size;
      size = int'(dq_size[s]);
      // Post descriptors while the ring has room
      if (!site_rst[s] && size >= 2 && desc_made[s] < desc_target[s] && ring_next(
              int'(dq_prod[s]), size
          ) != int'(dq_cons[s]) && coin(
              40
          )) begin
        logic [255:0] d;
        for (int k = 0; k < 8; k++) begin
          d[32*k+:32] = $urandom;
        end
        d[31:0]                                    = {8'(s), 24'(desc_made[s])};
        mem[slot(dq_base[s], int'(dq_prod[s]))]    = d[127:0];
        mem[slot(dq_base[s], int'(dq_prod[s]))+16] = d[255:128];
        exp_desc[s].push_back(d);
        dq_prod[s] = RING_W'(ring_next(int'(dq_prod[s]), size));
        desc_made[s]++;
      end
      // Free completion entries after a while
      if (!site_rst[s] && coin(cons_pct)) begin
        cq_cons[s] = RING_W'(host_rd[s]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Job table stand-in
  // ---------------------------------------------------------------------------
  task automatic drive_job_table();
    int pick[$];
    for (int s = 0; s < NSITE; s++) begin
      desc_ready[s]  = coin(60) && !site_rst[s];
      cpl_reserve[s] = '0;
      intake_draw[s] = 1'b0;
      if (use_intake) begin
        // Dispatches draw whenever the intake shows room, halted ring or not
        cpl_reserve[s] = intake_reserve[s];
        res_now[s] = int'(intake_reserve[s]);
        intake_draw[s] = intake_ok[s] && !intake_down[s] && coin(draw_pct) &&
            (rec_made[s] + reserved[s] + res_now[s] < rec_target[s]);
        if (halt_cpl[s] && !site_rst[s] && res_now[s] != 0) begin
          halt_reserved++;
        end
      end else if (!site_rst[s] && site_enable[s] && rec_made[s] + reserved[s] < rec_target[s] && coin(
              50
          )) begin
        int want;
        want = int'($urandom_range(1, 2));
        if (want > rec_target[s] - rec_made[s] - reserved[s]) begin
          want = rec_target[s] - rec_made[s] - reserved[s];
        end
        if (want <= int'(cpl_credit[s])) begin
          cpl_reserve[s] = 2'(want);
          res_now[s]     = want;
        end
      end
    end

    if (!cpl_valid || hs_cpl) begin
      cpl_valid = 1'b0;
      for (int s = 0; s < NSITE; s++) begin
        if (reserved[s] > 0 && !site_rst[s]) begin
          pick.push_back(s);
        end
      end
      if (pick.size() != 0 && coin(60)) begin
        int s;
        s = pick[$urandom_range(0, pick.size()-1)];
        for (int k = 0; k < 8; k++) begin
          cpl.data[32*k+:32] = $urandom;
        end
        cpl.data[31:0] = {8'(s), 24'(rec_made[s])};
        cpl.data[255]  = 1'b0;
        cpl.site       = SITE_W'(s);
        cpl_valid      = 1'b1;
        rec_made[s]++;
      end
    end
  endtask

  task automatic judge_handshakes();
    // Stale records of a site in reset are offered as well, and must vanish
    if (!cpl_valid && cpl_ready) begin
      for (int s = 0; s < NSITE; s++) begin
        if (!cpl_valid && site_rst[s] && coin(20)) begin
          for (int k = 0; k < 8; k++) begin
            cpl.data[32*k+:32] = $urandom;
          end
          cpl.data[255] = 1'b0;
          cpl.site      = SITE_W'(s);
          cpl_valid     = 1'b1;
        end
      end
    end
    hs_ar = arvalid && arready;
    hs_r = rvalid && rready;
    ar_id_seen = arid;
    ar_addr_seen = araddr;
    ar_attr_seen = {arlen, arsize, arburst};
    aw_id_seen = awid;
    aw_addr_seen = awaddr;
    aw_attr_seen = {awlen, awsize, awburst};
    w_data_seen = wdata;
    w_strb_seen = wstrb;
    w_last_seen = wlast;
    hs_aw = awvalid && awready;
    hs_w = wvalid && wready;
    hs_b = bvalid && bready;
    hs_cpl = cpl_valid && cpl_ready;
    // The job table takes no descriptor while a site is in reset, and the
    // offer may stay up only in the first cycle of the reset
    for (int s = 0; s < NSITE; s++) begin
      check(!(desc_valid[s] && site_rst[s] && desc_rst_r[s]), $sformatf(
            "descriptor of site %0d offered after the first cycle of a reset", s));
      desc_rst_r[s] = site_rst[s];
      hs_desc[s]    = desc_valid[s] && desc_ready[s];
      desc_seen[s]  = desc[s];
    end
  endtask

  // ---------------------------------------------------------------------------
  // Register file stand-in
  // ---------------------------------------------------------------------------
  task automatic step();
    @(negedge clk);
    #1;
  endtask

  task automatic configure_site(input int s, input int dsize, input int csize);
    dq_base[s] = MEM_TOP + 40'(s) * 40'h10000;
    cq_base[s] = MEM_TOP + 40'(s) * 40'h10000 + 40'h8000;
    dq_size[s] = RING_W'(dsize);
    cq_size[s] = RING_W'(csize);
  endtask

  // Mirrors the register file: hold the site in reset until it is quiet.
  // A kept abort leaves the indices and disables the site.
  task automatic site_reset(input int s, input bit keep);
    int cycles_in;
    site_rst[s]  = 1'b1;
    site_keep[s] = keep;
    cycles_in    = 0;
    while (!(site_quiet[s] && cycles_in >= 4)) begin
      step();
      cycles_in++;
    end
    site_rst[s] = 1'b0;
    site_keep[s] = 1'b0;
    site_enable[s] = 1'b0;
    if (keep) begin
      aborts_done++;
    end else begin
      resets_done++;
    end

    // Work of the site in flight is gone
    exp_rec[s].delete();
    rec_made[s] = rec_posted[s];
    for (int i = desc_taken[s]; i < fetched[s]; i++) begin
      void'(exp_desc[s].pop_front());
    end
    desc_taken[s] = fetched[s];
    res_total[s]  = post_total[s];
    if (!keep) begin
      check(dq_cons[s] == '0 && cq_prod[s] == '0, $sformatf("site %0d indices cleared", s));
      exp_dq_cons[s] = 0;
      exp_cq_prod[s] = 0;
      host_rd[s]     = 0;
      host_phase[s]  = 1'b1;
      dq_prod[s]     = '0;
      cq_cons[s]     = '0;
      exp_desc[s].delete();
      desc_made[s] = desc_taken[s];
    end else begin
      // Descriptors not yet fetched are read again after the restart
      desc_made[s] = desc_taken[s] + exp_desc[s].size();
    end
  endtask

  // Every error strobe is answered like the register file does
  for (genvar s = 0; s < NSITE; s++) begin : g_abort
    initial begin
      forever begin
        step();
        if (abort_req[s]) begin
          repeat ($urandom_range(abort_lag, 20)) step();
          site_reset(s, 1'b1);
          abort_req[s] = 1'b0;
        end
      end
    end
  end

  task automatic wait_done(input int limit);
    int t;
    bit done;
    t = 0;
    do begin
      step();
      t++;
      done = 1'b1;
      for (int s = 0; s < NSITE; s++) begin
        if (site_enable[s] && (rec_posted[s] < rec_target[s] || desc_taken[s] < desc_target[s])) begin
          done = 1'b0;
        end
      end
    end while (!done && t < limit);
    check(done, "all records posted and descriptors taken");
  endtask

  task automatic add_work(input int s, input int descs, input int recs);
    desc_target[s] = desc_taken[s] + descs;
    rec_target[s]  = rec_posted[s] + recs;
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic phase_basic();
    for (int s = 0; s < NSITE; s++) begin
      latency[s] = $urandom_range(2, 30);
      site_enable[s] = 1'b1;
      add_work(s, 100, 250);
    end
    wait_done(60000);
  endtask

  // One site's memory answers after 3,000 cycles. The other sites must
  // finish all their work before that site posts its first record.
  task automatic phase_slow_site();
    int slow;
    int fast_done;
    int start;
    slow  = (NSITE > 1) ? 1 : 0;
    start = now;
    for (int s = 0; s < NSITE; s++) begin
      latency[s]    = (s == slow) ? 3000 : $urandom_range(2, 20);
      first_post[s] = -1;
      add_work(s, (s == slow) ? 3 : 10, (s == slow) ? 6 : 40);
    end
    fast_done = -1;
    while (rec_posted[slow] < rec_target[slow]) begin
      bit fast_all;
      step();
      fast_all = 1'b1;
      for (int s = 0; s < NSITE; s++) begin
        if (s != slow && (rec_posted[s] < rec_target[s] || desc_taken[s] < desc_target[s])) begin
          fast_all = 1'b0;
        end
      end
      if (fast_all && fast_done < 0) begin
        fast_done = now;
      end
      check(now - start < 100000, "slow site phase finishes");
    end
    $display("tb_q: slow site first post after %0d cycles, other sites done after %0d",
             first_post[slow] - start, fast_done - start);
    if (NSITE > 1) begin
      check(fast_done >= 0 && fast_done < first_post[slow],
            "other sites finish before the slow site posts");
    end
    wait_done(60000);
    for (int s = 0; s < NSITE; s++) begin
      latency[s] = $urandom_range(2, 30);
    end
  endtask

  // A read error on one site and a write error on another, both while every
  // site is busy. With fewer than four sites they take turns.
  task automatic phase_errors();
    int rs;
    int ws;
    rs = (NSITE > 2) ? 2 : 0;
    ws = (NSITE > 3) ? 3 : NSITE - 1;
    bad_read[slot(dq_base[rs], int'(dq_prod[rs]))] = 1'b1;
    if (ws != rs) begin
      bad_write[slot(cq_base[ws], exp_cq_prod[ws])] = 1'b1;
    end
    for (int s = 0; s < NSITE; s++) begin
      add_work(s, 12, 30);
    end
    repeat (3000) step();
    check(halt_seen(rs, 1), $sformatf("site %0d stopped by its read error", rs));
    if (ws != rs) begin
      check(halt_seen(ws, 2), $sformatf("site %0d stopped by its write error", ws));
    end
    if (NSITE > 3) begin
      check(!site_halted(0) && !site_halted(1), "sites 0 and 1 keep running");
    end
    bad_read.delete();
    bad_write.delete();
    while (abort_req[rs] || abort_req[ws]) step();
    check(!site_enable[rs] && !site_enable[ws], "aborted sites disabled");
    // Software restarts both sites at the kept indices
    site_enable[rs] = 1'b1;
    site_enable[ws] = 1'b1;
    wait_done(60000);
    if (ws == rs) begin
      bad_write[slot(cq_base[ws], exp_cq_prod[ws])] = 1'b1;
      add_work(ws, 4, 10);
      repeat (3000) step();
      check(halt_seen(ws, 2), $sformatf("site %0d stopped by its write error", ws));
      bad_write.delete();
      while (abort_req[ws]) step();
      site_enable[ws] = 1'b1;
      wait_done(60000);
    end
  endtask

  int err_seen[NSITE];
  always @(negedge clk) begin
    if (rst_n && err_valid) begin
      err_seen[err_site] |= int'(err_code);
    end
  end

  function automatic bit halt_seen(input int s, input int code);
    return (err_seen[s] & code) != 0;
  endfunction

  function automatic bit site_halted(input int s);
    return err_seen[s] != 0;
  endfunction

  task automatic phase_site_reset();
    int s;
    s = 0;
    latency[s] = 200;
    add_work(s, 20, 40);
    for (int t = 1; t < NSITE; t++) begin
      add_work(t, 8, 20);
    end
    // Wait until reads and writes of the site are in flight
    while (!(rd_q[s].size() != 0 && b_q[s].size() != 0)) step();
    check(outstanding(s) > 1, "site reset with transfers outstanding");
    site_reset(s, 1'b0);
    latency[s] = 10;
    configure_site(s, 5, 4);
    site_enable[s] = 1'b1;
    add_work(s, 10, 20);
    wait_done(60000);
  endtask

  // Random work with site resets and read and write errors thrown in
  task automatic phase_mixed(input int rounds);
    for (int r = 0; r < rounds; r++) begin
      int action;
      int s;
      for (int t = 0; t < NSITE; t++) begin
        latency[t] = $urandom_range(2, 120);
        add_work(t, int'($urandom_range(3, 10)), int'($urandom_range(5, 30)));
      end
      action = int'($urandom_range(0, 3));
      s      = int'($urandom_range(0, NSITE - 1));
      repeat ($urandom_range(20, 300)) step();
      while (abort_req[s]) step();
      case (action)
        0: begin
          site_reset(s, 1'b0);
          configure_site(s, int'($urandom_range(2, 7)), int'($urandom_range(2, 8)));
          site_enable[s] = 1'b1;
          add_work(s, int'($urandom_range(3, 10)), int'($urandom_range(5, 30)));
        end
        1, 2: begin
          int t;
          err_seen[s] = 0;
          for (int i = 0; i < 8; i++) begin
            if (action == 1) begin
              bad_read[slot(dq_base[s], i)] = 1'b1;
            end else begin
              bad_write[slot(cq_base[s], i)] = 1'b1;
            end
          end
          t = 0;
          while (err_seen[s] == 0 && t < 3000) begin
            step();
            t++;
          end
          bad_read.delete();
          bad_write.delete();
          repeat (2) step();
          while (abort_req[s]) step();
          site_enable[s] = 1'b1;
        end
        default: ;
      endcase
      wait_done(60000);
    end
  endtask

  // Write errors while the job table goes on reserving through the halt.
  // The abort starts two cycles after the error strobe, as saw_fault starts
  // it, and only then does the intake see the site go down.
  task automatic phase_halt_credit(input int rounds);
    halt_credit_seen = 0;
    halt_credit_bad  = 0;
    halt_reserved    = 0;
    abort_lag        = 2;
    cons_pct         = 60;
    for (int s = 0; s < NSITE; s++) begin
      site_reset(s, 1'b0);
      configure_site(s, 6, int'($urandom_range(4, 16)));
      latency[s]     = $urandom_range(2, 40);
      site_enable[s] = 1'b1;
    end
    use_intake = 1'b1;

    for (int r = 0; r < rounds; r++) begin
      int s;
      int t;
      for (int u = 0; u < NSITE; u++) begin
        add_work(u, 2, int'($urandom_range(100, 300)));
      end
      s = int'($urandom_range(0, NSITE - 1));
      repeat ($urandom_range(10, 100)) step();
      err_seen[s] = 0;
      for (int i = 0; i < int'(cq_size[s]); i++) begin
        bad_write[slot(cq_base[s], i)] = 1'b1;
      end
      t = 0;
      while (err_seen[s] == 0 && t < 3000) begin
        step();
        t++;
      end
      check(err_seen[s] == 2, $sformatf("write error of site %0d reported", s));
      bad_write.delete();
      repeat (2) step();
      while (abort_req[s]) step();
      site_enable[s] = 1'b1;
      wait_done(60000);
    end

    use_intake = 1'b0;
    abort_lag  = 0;
    cons_pct   = 30;
    $display("tb_q: %0d reservations met a halted ring, its credit checked in %0d cycles",
             halt_reserved, halt_credit_seen);
    check(halt_reserved > 0, "reservations made while a ring was halted");
    check(halt_credit_bad == 0, "a halted ring keeps its credit until the abort");
  endtask

  task automatic phase_global_reset();
    int start;
    int busy;
    // Reset lands in the middle of traffic. Rings stay programmed across it,
    // so the first fetch leaves in the first cycles after it.
    for (int s = 0; s < NSITE; s++) begin
      latency[s] = $urandom_range(20, 60);
      add_work(s, 10, 30);
    end
    busy = 0;
    while (busy == 0) begin
      step();
      for (int s = 0; s < NSITE; s++) begin
        busy += outstanding(s);
      end
    end
    rst_n = 1'b0;
    cpl_valid = 1'b0;
    rvalid = 1'b0;
    bvalid = 1'b0;
    repeat (4) step();
    for (int s = 0; s < NSITE; s++) begin
      rd_q[s].delete();
      b_q[s].delete();
      exp_desc[s].delete();
      exp_rec[s].delete();
      desc_made[s]   = 0;
      desc_taken[s]  = 0;
      fetched[s]     = 0;
      rec_made[s]    = 0;
      rec_posted[s]  = 0;
      reserved[s]    = 0;
      res_total[s]   = 0;
      post_total[s]  = 0;
      exp_dq_cons[s] = 0;
      exp_cq_prod[s] = 0;
      host_rd[s]     = 0;
      host_phase[s]  = 1'b1;
      halt_fetch[s]  = 1'b0;
      halt_cpl[s]    = 1'b0;
      rd_bad[s]      = 1'b0;
      err_exp[s]     = 0;
      abort_req[s]   = 1'b0;
      stable[s]      = 0;
      dq_prod[s]     = '0;
      cq_cons[s]     = '0;
      site_enable[s] = 1'b1;
      desc_target[s] = 0;
      rec_target[s]  = 0;
    end
    aw_q.delete();
    w_q.delete();
    // One descriptor is waiting in each ring when reset ends
    for (int s = 0; s < NSITE; s++) begin
      logic [255:0] d;
      for (int k = 0; k < 8; k++) begin
        d[32*k+:32] = $urandom;
      end
      mem[slot(dq_base[s], 0)]    = d[127:0];
      mem[slot(dq_base[s], 0)+16] = d[255:128];
      exp_desc[s].push_back(d);
      dq_prod[s]     = 1;
      desc_made[s]   = 1;
      desc_target[s] = 1;
    end
    first_ar = -1;
    rst_n    = 1'b1;
    start    = now;
    repeat (6) step();
    check(first_ar >= 0 && first_ar - start <= 3, "first fetch leaves right after reset");
    for (int s = 0; s < NSITE; s++) begin
      add_work(s, 10, 30);
    end
    wait_done(60000);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    for (int s = 0; s < NSITE; s++) begin
      configure_site(s, int'($urandom_range(2, 7)), int'($urandom_range(2, 8)));
      dq_prod[s]     = '0;
      cq_cons[s]     = '0;
      cpl_reserve[s] = '0;
      host_phase[s]  = 1'b1;
      latency[s]     = 10;
    end
    repeat (5) step();
    rst_n = 1'b1;

    $display("tb_q: phase basic at %0d", now);
    phase_basic();
    ready_pct = 30;
    valid_pct = 40;
    $display("tb_q: phase backpressure at %0d", now);
    phase_basic();
    ready_pct = 70;
    valid_pct = 70;
    $display("tb_q: phase slow site at %0d", now);
    phase_slow_site();
    $display("tb_q: phase errors at %0d", now);
    phase_errors();
    $display("tb_q: phase site reset at %0d", now);
    phase_site_reset();
    $display("tb_q: phase mixed at %0d", now);
    phase_mixed(40);
    ready_pct = 50;
    $display("tb_q: phase global reset at %0d", now);
    phase_global_reset();
    $display("tb_q: phase halt credit at %0d", now);
    phase_halt_credit(16);

    $display("tb_q: record buffer ready low in %0d of %0d cycles", ready_low, ready_cycles);
    $display("tb_q: %0d site resets and %0d site aborts", resets_done, aborts_done);
    check(resets_done >= 5 && aborts_done >= 10, "resets and aborts exercised");
    $display("tb_q: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_q: failures");
    end
    $finish;
  end

endmodule
