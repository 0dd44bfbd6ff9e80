// =============================================================================
// tb_regs.sv : register file testbench against its own register table
// =============================================================================

module tb_regs;
  import saw_pkg::*;

  localparam int unsigned RING_W = 16;
  localparam int unsigned ERR_W = 5;
  localparam int unsigned NSITE = NUM_SITES;
  localparam int unsigned CPS = CTX_PER_SITE;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned SWEEP_MAX = 16'hFFFF;

  typedef enum int {
    ACC_RW,
    ACC_RO,
    ACC_W1C
  } acc_e;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic                           awvalid = 1'b0;
  logic                           awready;
  logic       [  AXIL_ADDR_W-1:0] awaddr = '0;
  logic                           wvalid = 1'b0;
  logic                           wready;
  logic       [  AXIL_DATA_W-1:0] wdata = '0;
  logic       [AXIL_DATA_W/8-1:0] wstrb = '0;
  logic                           bvalid;
  logic                           bready = 1'b0;
  logic       [              1:0] bresp;
  logic                           arvalid = 1'b0;
  logic                           arready;
  logic       [  AXIL_ADDR_W-1:0] araddr = '0;
  logic                           rvalid;
  logic                           rready = 1'b0;
  logic       [  AXIL_DATA_W-1:0] rdata;
  logic       [              1:0] rresp;

  logic                           global_enable;
  logic       [             63:0] cycle;
  logic       [              7:0] weight            [    NSITE];
  logic       [    SEG_CNT_W-1:0] reserve           [    NSITE];
  logic       [    SEG_CNT_W-1:0] quota             [    NSITE];
  logic       [    SEG_CNT_W-1:0] seg_free;
  logic       [    SEG_CNT_W-1:0] seg_used          [    NSITE];
  cap_cfg_t                       cap_cfg           [NUM_PORTS];
  cap_cnt_t                       cap_cnt           [NUM_PORTS];
  ctx_cfg_t                       ctx_cfg           [  NUM_CTX];
  logic                           swap_valid;
  logic       [        CTX_W-1:0] swap_ctx;
  line_addr_t                     swap_old_base;
  logic       [      NUM_CTX-1:0] swap_pending = '0;
  logic       [      NUM_CTX-1:0] ctx_active;
  logic       [      NUM_CTX-1:0] ctx_pending;
  logic       [       RING_W-1:0] ctx_overrun       [  NUM_CTX];
  logic       [        NSITE-1:0] site_enable;
  logic       [        NSITE-1:0] site_rst;
  logic       [        NSITE-1:0] site_keep;
  logic       [        NSITE-1:0] site_clean;
  logic       [        ERR_W-1:0] err_set           [    NSITE];
  addr_t                          dq_base           [    NSITE];
  logic       [       RING_W-1:0] dq_size           [    NSITE];
  logic       [       RING_W-1:0] dq_prod           [    NSITE];
  logic       [       RING_W-1:0] dq_cons           [    NSITE];
  addr_t                          cq_base           [    NSITE];
  logic       [       RING_W-1:0] cq_size           [    NSITE];
  logic       [       RING_W-1:0] cq_cons           [    NSITE];
  logic       [       RING_W-1:0] cq_prod           [    NSITE];
  logic       [        NSITE-1:0] cpl_posted;
  logic       [        NSITE-1:0] irq;

  // Statistics block stand-in: answers a fixed function of context and word
  // one cycle after the request, like the statistics unit's read port.
  logic                           stat_rd_valid;
  logic       [        CTX_W-1:0] stat_rd_ctx;
  logic       [              3:0] stat_rd_word;
  logic       [  AXIL_DATA_W-1:0] stat_rd_data;
  logic       [        NSITE-1:0] stat_clear;

  function automatic logic [31:0] stat_value(input int ctx, input int word);
    return 32'hC0DE_0000 ^ (ctx << 8) ^ (word << 2) ^ (ctx * 32'h9E37);
  endfunction

  always_ff @(posedge clk) begin
    stat_rd_data <= stat_rd_valid ? stat_value(int'(stat_rd_ctx), int'(stat_rd_word)) :
        32'hDEAD_BEEF;
  end

  saw_regs dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_axil_awvalid (awvalid),
      .o_axil_awready (awready),
      .i_axil_awaddr  (awaddr),
      .i_axil_wvalid  (wvalid),
      .o_axil_wready  (wready),
      .i_axil_wdata   (wdata),
      .i_axil_wstrb   (wstrb),
      .o_axil_bvalid  (bvalid),
      .i_axil_bready  (bready),
      .o_axil_bresp   (bresp),
      .i_axil_arvalid (arvalid),
      .o_axil_arready (arready),
      .i_axil_araddr  (araddr),
      .o_axil_rvalid  (rvalid),
      .i_axil_rready  (rready),
      .o_axil_rdata   (rdata),
      .o_axil_rresp   (rresp),
      .o_global_enable(global_enable),
      .o_cycle        (cycle),
      .o_weight       (weight),
      .o_reserve      (reserve),
      .o_quota        (quota),
      .i_seg_free     (seg_free),
      .i_seg_used     (seg_used),
      .o_cap_cfg      (cap_cfg),
      .i_cap_cnt      (cap_cnt),
      .o_ctx_cfg      (ctx_cfg),
      .o_swap_valid   (swap_valid),
      .o_swap_ctx     (swap_ctx),
      .o_swap_old_base(swap_old_base),
      .i_swap_pending (swap_pending),
      .i_ctx_active   (ctx_active),
      .i_ctx_pending  (ctx_pending),
      .i_ctx_overrun  (ctx_overrun),
      .o_site_enable  (site_enable),
      .o_reset_req    (reset_req),
      .o_restart_req  (restart_req),
      .i_site_abort   (site_rst),
      .i_site_halted  (site_halted),
      .i_site_halt    (site_halt),
      .i_site_restore (site_restore),
      .i_err_set      (fault_err_set),
      .o_dq_base      (dq_base),
      .o_dq_size      (dq_size),
      .o_dq_prod      (dq_prod),
      .i_dq_cons      (dq_cons),
      .o_cq_base      (cq_base),
      .o_cq_size      (cq_size),
      .o_cq_cons      (cq_cons),
      .i_cq_prod      (cq_prod),
      .i_cpl_posted   (cpl_posted),
      .o_irq          (irq),
      .o_stat_rd_valid(stat_rd_valid),
      .o_stat_rd_ctx  (stat_rd_ctx),
      .o_stat_rd_word (stat_rd_word),
      .i_stat_rd_data (stat_rd_data)
  );

  // The site sequencer runs as in the block. Every quiet report follows the
  // testbench's clean flag, and error bits 1:0 arrive as a ring error.
  logic [ NSITE-1:0] reset_req;
  logic [ NSITE-1:0] restart_req;
  logic [ NSITE-1:0] site_halted;
  logic [ NSITE-1:0] site_halt;
  logic [ NSITE-1:0] site_restore;
  logic [ NSITE-1:0] site_down;
  logic [ NSITE-1:0] inval_req;
  logic [ NSITE-1:0] inval_done = '0;
  logic [ ERR_W-1:0] fault_err_set   [NSITE];
  logic              ring_err_valid;
  logic [SITE_W-1:0] ring_err_site;
  logic [       1:0] ring_err_code;
  logic [ NSITE-1:0] job_timeout;
  logic [ NSITE-1:0] job_poison;
  logic [ NSITE-1:0] job_bad_desc;

  always_comb begin
    ring_err_valid = 1'b0;
    ring_err_site  = '0;
    ring_err_code  = '0;
    for (int s = 0; s < NSITE; s++) begin
      if (err_set[s][1:0] != '0) begin
        ring_err_valid = 1'b1;
        ring_err_site  = SITE_W'(s);
        ring_err_code  = err_set[s][1:0];
      end
      job_timeout[s]  = err_set[s][2];
      job_poison[s]   = err_set[s][3];
      job_bad_desc[s] = err_set[s][4];
    end
  end

  always @(posedge clk) begin
    inval_done <= rst_n ? inval_req : '0;
  end

  saw_fault u_fault (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_reset_req     (reset_req),
      .i_restart_req   (restart_req),
      .i_err_timeout   (job_timeout),
      .i_err_poison    (job_poison),
      .i_err_bad_desc  (job_bad_desc),
      .i_ring_err_valid(ring_err_valid),
      .i_ring_err_site (ring_err_site),
      .i_ring_err_code (ring_err_code),
      .i_seg_refused   ('0),
      .i_claim_overrun ('0),
      .i_ctx_quiet     (site_clean),
      .i_seg_flushed   (site_clean),
      .i_tc_clean      (site_clean),
      .i_q_quiet       (site_clean),
      .o_site_abort    (site_rst),
      .o_site_down     (site_down),
      .o_site_keep     (site_keep),
      .o_seg_flush     (),
      .o_tc_inval_req  (inval_req),
      .i_tc_inval_grant(inval_req),
      .i_tc_inval_done (inval_done),
      .o_stat_clear    (stat_clear),
      .o_halted        (site_halted),
      .o_halt          (site_halt),
      .o_restore       (site_restore),
      .o_err_set       (fault_err_set)
  );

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
      $display("tb_regs: FAIL at %0t: %s", $time, what);
      $display("tb_regs: %0d passed, %0d failed", passed, failed);
      $fatal(1, "tb_regs: check failed");
    end
  endfunction

  int unsigned cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $fatal(1, "tb_regs: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Register table
  // ---------------------------------------------------------------------------
  string        reg_name[int];
  acc_e         reg_acc [int];
  logic  [31:0] reg_rst [int];
  logic  [31:0] reg_mask[int];
  int           reg_site[int];
  int           reg_ctx [int];
  logic  [31:0] mdl     [int];

  function automatic void add(input int addr, input string name, input acc_e acc,
                              input logic [31:0] rst, input logic [31:0] mask, input int site,
                              input int ctx);
    reg_name[addr] = name;
    reg_acc[addr]  = acc;
    reg_rst[addr]  = rst;
    reg_mask[addr] = mask;
    reg_site[addr] = site;
    reg_ctx[addr]  = ctx;
  endfunction

  function automatic int site_base(input int s);
    return 'h1000 * (s + 1);
  endfunction

  function automatic void build_table();
    int w;
    int np;
    np = NSITE;
    w  = WIN_LEN;
    add('h000, "ID", ACC_RO, 32'h5357_0100, '0, -1, -1);
    add('h004, "BUILD", ACC_RO, NUM_PORTS | (NUM_CTX << 4) | (WIN_LEN << 10) | (NUM_PHASES << 18),
        '0, -1, -1);
    add('h008, "CTRL", ACC_RW, 0, 32'h1, -1, -1);
    add('h00C, "FAULT", ACC_RO, 0, '0, -1, -1);
    add('h010, "CYCLE_LO", ACC_RO, 0, '0, -1, -1);
    add('h014, "CYCLE_HI", ACC_RO, 0, '0, -1, -1);
    add('h018, "SEG_FREE", ACC_RO, 256, '0, -1, -1);
    for (int s = 0; s < np; s++) begin
      add('h100 + 4 * s, "WEIGHT", ACC_RW, (256 / np > 255) ? 255 : 256 / np, 32'hFF, s, -1);
      add('h140 + 4 * s, "RESERVE", ACC_RW, 256 / (4 * np), 32'h1FF, s, -1);
      add('h180 + 4 * s, "QUOTA", ACC_RW, 256 / np, 32'h1FF, s, -1);
      add('h1C0 + 4 * s, "SEG_USED", ACC_RO, 0, '0, s, -1);
    end
    for (int s = 0; s < np; s++) begin
      int b;
      b = site_base(s);
      add(b + 'h000, "SITE_CTRL", ACC_RW, 0, 32'h3, s, -1);
      add(b + 'h004, "SITE_STATUS", ACC_RO, 0, '0, s, -1);
      add(b + 'h008, "IRQ_STATUS", ACC_W1C, 0, 32'h3, s, -1);
      add(b + 'h00C, "IRQ_ENABLE", ACC_RW, 0, 32'h3, s, -1);
      add(b + 'h010, "ERR_CAUSE", ACC_W1C, 0, 32'h1F, s, -1);
      add(b + 'h020, "DQ_BASE_LO", ACC_RW, 0, 32'hFFFF_FFE0, s, -1);
      add(b + 'h024, "DQ_BASE_HI", ACC_RW, 0, 32'hFF, s, -1);
      add(b + 'h028, "DQ_SIZE", ACC_RW, 0, 32'hFFFF, s, -1);
      add(b + 'h02C, "DQ_PROD", ACC_RW, 0, 32'hFFFF, s, -1);
      add(b + 'h030, "DQ_CONS", ACC_RO, 0, '0, s, -1);
      add(b + 'h040, "CQ_BASE_LO", ACC_RW, 0, 32'hFFFF_FFE0, s, -1);
      add(b + 'h044, "CQ_BASE_HI", ACC_RW, 0, 32'hFF, s, -1);
      add(b + 'h048, "CQ_SIZE", ACC_RW, 0, 32'hFFFF, s, -1);
      add(b + 'h04C, "CQ_PROD", ACC_RO, 0, '0, s, -1);
      add(b + 'h050, "CQ_CONS", ACC_RW, 0, 32'hFFFF, s, -1);
      add(b + 'h080, "CAP_CTRL", ACC_RW, 0, 32'h1, s, -1);
      add(b + 'h084, "CAP_THRESHOLD", ACC_RW, 32'h07FF_FFFF, 32'h07FF_FFFF, s, -1);
      add(b + 'h088, "CAP_HOLDOFF", ACC_RW, w, 32'hFFFF, s, -1);
      add(b + 'h08C, "CAP_PRE", ACC_RW, w / 2, 32'h7F, s, -1);
      add(b + 'h090, "CAP_TRIGGERS", ACC_RO, 0, '0, s, -1);
      add(b + 'h094, "CAP_DROP_NOSEG", ACC_RO, 0, '0, s, -1);
      add(b + 'h098, "CAP_DROP_DRAIN", ACC_RO, 0, '0, s, -1);
      add(b + 'h09C, "CAP_COMMITTED", ACC_RO, 0, '0, s, -1);
      for (int c = 0; c < CPS; c++) begin
        int cb;
        cb = b + 'h100 + 'h20 * c;
        add(cb + 'h00, "TMPL_BASE_LO", ACC_RW, 0, 32'hFFFF_FFC0, s, c);
        add(cb + 'h04, "TMPL_BASE_HI", ACC_RW, 0, 32'hFF, s, c);
        add(cb + 'h08, "CTX_CFG", ACC_RW, 0, 32'h1F01, s, c);
        add(cb + 'h0C, "MAIN_MIN", ACC_RW, 0, 32'hFFFF, s, c);
        add(cb + 'h10, "SIDE_MAX", ACC_RW, 32'h8000, 32'hFFFF, s, c);
        add(cb + 'h14, "CTX_STATUS", ACC_RO, 0, '0, s, c);
        add(cb + 'h18, "CTX_OVERRUN", ACC_RO, 0, '0, s, c);
        for (int k = 0; k < 16; k++) begin
          add(b + 'h800 + 'h40 * c + 4 * k, "STAT", ACC_RO, 0, '0, s, c);
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  typedef enum int {
    SITE_IDLE,
    SITE_RESETTING,
    SITE_ABORTING
  } site_mode_e;

  site_mode_e        site_mode      [  NSITE];
  bit                halted         [  NSITE];
  logic       [33:0] installed      [NUM_CTX];
  logic       [ 7:0] gen            [NUM_CTX];
  bit                tb_clean       [  NSITE];
  bit                cq_locked      [  NSITE];
  logic       [31:0] cycle_hi_latch;

  typedef struct {
    int          ctx;
    logic [33:0] old_base;
  } swap_t;
  swap_t swaps_expected[$];

  function automatic int gctx(input int s, input int c);
    return s * CPS + c;
  endfunction

  function automatic void model_reset_site(input int s);
    foreach (reg_name[a]) begin
      if (reg_site[a] == s && a >= 'h1000) begin
        mdl[a] = reg_rst[a];
      end
    end
    for (int c = 0; c < CPS; c++) begin
      installed[gctx(s, c)] = '0;
      gen[gctx(s, c)]       = '0;
    end
    halted[s]    = 1'b0;
    cq_locked[s] = 1'b0;
    site_mode[s] = SITE_IDLE;
  endfunction

  function automatic void model_reset();
    foreach (reg_name[a]) begin
      mdl[a] = reg_rst[a];
    end
    for (int s = 0; s < NSITE; s++) begin
      model_reset_site(s);
    end
    cycle_hi_latch = '0;
  endfunction

  function automatic logic [31:0] site_reg(input int s, input int ofs);
    return mdl[site_base(s)+ofs];
  endfunction

  function automatic bit in_reset(input int s);
    return site_mode[s] != SITE_IDLE;
  endfunction

  // A new consumer index lies no further ahead of CQ_CONS than CQ_PROD
  function automatic bit cons_allowed(input int s, input logic [15:0] value);
    logic [15:0] size;
    logic [15:0] cons;
    size = site_reg(s, 'h048);
    cons = site_reg(s, 'h050);
    return value < size && 16'(value - cons) <= 16'(cq_prod[s] - cons);
  endfunction

  // Expected answer of a read, given the model and the testbench inputs
  function automatic void expect_read(input int addr, output bit ok, output logic [31:0] value);
    int    s;
    int    c;
    string n;
    ok    = 1'b0;
    value = '0;
    if (!reg_name.exists(addr)) begin
      return;
    end
    n = reg_name[addr];
    s = reg_site[addr];
    c = reg_ctx[addr];
    if (addr >= 'h1000 && in_reset(s) && n != "SITE_CTRL") begin
      return;
    end
    ok = 1'b1;
    case (n)
      "FAULT": begin
        for (int t = 0; t < NSITE; t++) begin
          value[t] = site_reg(t, 'h010) != 0;
        end
      end
      "SEG_FREE":       value = 32'(seg_free);
      "SEG_USED":       value = 32'(seg_used[s]);
      "CYCLE_HI":       value = cycle_hi_latch;
      "SITE_STATUS":    value = {29'b0, site_reg(s, 'h010) != 0, halted[s], in_reset(s)};
      "DQ_CONS":        value = 32'(dq_cons[s]);
      "CQ_PROD":        value = 32'(cq_prod[s]);
      "CAP_TRIGGERS":   value = cap_cnt[s].triggers;
      "CAP_DROP_NOSEG": value = cap_cnt[s].drop_noseg;
      "CAP_DROP_DRAIN": value = cap_cnt[s].drop_drain;
      "CAP_COMMITTED":  value = cap_cnt[s].committed;
      "TMPL_BASE_LO":   value = {installed[gctx(s, c)][25:0], 6'b0};
      "CTX_STATUS": begin
        value[0]    = swap_pending[gctx(s, c)];
        value[1]    = ctx_active[gctx(s, c)];
        value[2]    = ctx_pending[gctx(s, c)];
        value[15:8] = gen[gctx(s, c)];
      end
      "CTX_OVERRUN":    value = 32'(ctx_overrun[gctx(s, c)]);
      "STAT":           value = stat_value(gctx(s, c), (addr >> 2) & 15);
      default:          value = mdl[addr];
    endcase
  endfunction

  // Expected answer of a write, applied to the model when it is OKAY
  function automatic bit expect_write(input int addr, input logic [31:0] data,
                                      input logic [3:0] strb);
    int    s;
    int    c;
    string n;
    if (!reg_name.exists(addr) || strb != 4'hF) begin
      return 1'b0;
    end
    n = reg_name[addr];
    s = reg_site[addr];
    c = reg_ctx[addr];
    if (addr >= 'h1000 && in_reset(s) && n != "SITE_CTRL") begin
      return 1'b0;
    end
    if (n == "TMPL_BASE_LO" && swap_pending[gctx(s, c)]) begin
      return 1'b0;
    end
    if ((n == "CQ_BASE_LO" || n == "CQ_BASE_HI" || n == "CQ_SIZE") && cq_locked[s]) begin
      return 1'b0;
    end
    if (n == "CQ_CONS" && !cons_allowed(s, data[15:0])) begin
      return 1'b0;
    end
    case (reg_acc[addr])
      ACC_RO:  ;
      ACC_W1C: mdl[addr] = mdl[addr] & ~(data & reg_mask[addr]);
      default: begin
        if (n == "SITE_CTRL") begin
          if (data[1]) begin
            mdl[addr][1] = 1'b1;
            site_mode[s] = SITE_RESETTING;
          end else if (!in_reset(s)) begin
            mdl[addr][0] = data[0];
            if (data[0]) begin
              halted[s]    = 1'b0;
              cq_locked[s] = 1'b1;
            end
          end
        end else begin
          mdl[addr] = data & reg_mask[addr];
        end
        if (n == "TMPL_BASE_LO") begin
          swap_t sw;
          sw.ctx      = gctx(s, c);
          sw.old_base = installed[gctx(s, c)];
          swaps_expected.push_back(sw);
          installed[gctx(s, c)] = {mdl[addr+4][7:0], data[31:6]};
          gen[gctx(s, c)]       = gen[gctx(s, c)] + 1;
        end
      end
    endcase
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-Lite master
  // ---------------------------------------------------------------------------
  // One process drives the write channels and one the read channels. Tests
  // queue requests and wait for their tickets, which keeps the timed code in
  // one place. Stimulus changes just after the falling edge and handshakes
  // are judged at the falling edge, so the DUT samples stable values.
  typedef struct {
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } req_t;

  int          max_delay = 3;
  bit          abort_xfer = 1'b0;
  req_t        wr_req            [$];
  req_t        rd_req            [$];
  int          wr_issued = 0;
  int          wr_done = 0;
  int          rd_issued = 0;
  int          rd_done = 0;
  bit          wr_busy = 1'b0;
  bit          rd_busy = 1'b0;
  logic [ 1:0] wr_resp           [int];
  logic [ 1:0] rd_resp           [int];
  logic [31:0] rd_data           [int];

  function automatic int pause();
    return (max_delay == 0) ? 0 : int'($urandom_range(0, max_delay));
  endfunction

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // The channel drivers take a request one time unit after the falling edge
  // and count an access done two units later, so a request that the script
  // posts on seeing an access done is taken in the next cycle by either
  // driver.

  // Write channels
  initial begin
    forever begin
      req_t       r;
      int         aw_wait;
      int         w_wait;
      bit         aw_done;
      bit         w_done;
      bit         aw_fire;
      bit         w_fire;
      bit         b_fire;
      logic [1:0] resp;
      @(negedge clk);
      #1;
      if (!rst_n || abort_xfer || wr_req.size() == 0) begin
        continue;
      end
      r       = wr_req.pop_front();
      wr_busy = 1'b1;
      aw_wait = pause();
      w_wait  = pause();
      aw_done = 1'b0;
      w_done  = 1'b0;
      resp    = 2'bxx;
      while (!(aw_done && w_done) && !abort_xfer) begin
        awvalid = !aw_done && aw_wait == 0;
        wvalid  = !w_done && w_wait == 0;
        awaddr  = awvalid ? r.addr : 16'($urandom);
        wdata   = wvalid ? r.data : $urandom;
        wstrb   = r.strb;
        aw_fire = awvalid && awready;
        w_fire  = wvalid && wready;
        @(negedge clk);
        #1;
        aw_done = aw_done || aw_fire;
        w_done  = w_done || w_fire;
        aw_wait = (aw_wait > 0) ? aw_wait - 1 : 0;
        w_wait  = (w_wait > 0) ? w_wait - 1 : 0;
      end
      awvalid = 1'b0;
      wvalid  = 1'b0;
      while (!abort_xfer) begin
        bready = ($urandom_range(0, 3) != 0) || max_delay == 0;
        b_fire = bvalid && bready;
        resp   = bresp;
        @(negedge clk);
        #1;
        if (b_fire) begin
          break;
        end
      end
      bready = 1'b0;
      #2;
      wr_resp[wr_done] = resp;
      wr_done++;
      wr_busy = 1'b0;
    end
  end

  // Read channels
  initial begin
    forever begin
      req_t r;
      int   ar_wait;
      bit   ar_fire;
      bit   r_fire;
      @(negedge clk);
      #1;
      if (!rst_n || abort_xfer || rd_req.size() == 0) begin
        continue;
      end
      r       = rd_req.pop_front();
      rd_busy = 1'b1;
      ar_wait = pause();
      while (!abort_xfer) begin
        arvalid = ar_wait == 0;
        araddr  = arvalid ? r.addr : 16'($urandom);
        ar_fire = arvalid && arready;
        @(negedge clk);
        #1;
        if (ar_fire) begin
          break;
        end
        ar_wait = (ar_wait > 0) ? ar_wait - 1 : 0;
      end
      arvalid = 1'b0;
      rd_resp[rd_done] = 2'bxx;
      while (!abort_xfer) begin
        rready = ($urandom_range(0, 3) != 0) || max_delay == 0;
        r_fire = rvalid && rready;
        rd_resp[rd_done] = rresp;
        rd_data[rd_done] = rdata;
        @(negedge clk);
        #1;
        if (r_fire) begin
          break;
        end
      end
      rready = 1'b0;
      #2;
      rd_done++;
      rd_busy = 1'b0;
    end
  end

  function automatic int post_write(input int addr, input logic [31:0] data,
                                    input logic [3:0] strb);
    req_t r;
    r.addr = 16'(addr);
    r.data = data;
    r.strb = strb;
    wr_req.push_back(r);
    return wr_issued++;
  endfunction

  function automatic int post_read(input int addr);
    req_t r;
    r.addr = 16'(addr);
    r.data = '0;
    r.strb = '0;
    rd_req.push_back(r);
    return rd_issued++;
  endfunction

  // ---------------------------------------------------------------------------
  // Checked accesses
  // ---------------------------------------------------------------------------
  function automatic void judge_read(input int addr, input logic [31:0] data,
                                     input logic [1:0] resp);
    bit          ok;
    logic [31:0] value;
    expect_read(addr, ok, value);
    if (ok && reg_name[addr] == "CYCLE_LO") begin
      check(resp == RESP_OKAY, "CYCLE_LO answers OKAY");
      check(data <= 32'(cycle) && 32'(cycle) - data < 64, $sformatf(
            "CYCLE_LO %0d close to counter %0d", data, 32'(cycle)));
      cycle_hi_latch = cycle[63:32];
      return;
    end
    check(resp == (ok ? RESP_OKAY : RESP_SLVERR), $sformatf(
          "read 0x%04x %s resp %0d expected %s",
          addr,
          reg_name.exists(
              addr
          ) ? reg_name[addr] : "-",
          resp,
          ok ? "OKAY" : "SLVERR"
          ));
    if (ok) begin
      check(data == value, $sformatf(
            "read 0x%04x %s = 0x%08x expected 0x%08x", addr, reg_name[addr], data, value));
    end else begin
      check(data == '0, $sformatf("read 0x%04x with SLVERR returns zero", addr));
    end
  endfunction

  function automatic void judge_write(input int addr, input logic [3:0] strb, input bit ok,
                                      input logic [1:0] resp);
    check(resp == (ok ? RESP_OKAY : RESP_SLVERR), $sformatf(
          "write 0x%04x %s strb %x resp %0d expected %s",
          addr,
          reg_name.exists(
              addr
          ) ? reg_name[addr] : "-",
          strb,
          resp,
          ok ? "OKAY" : "SLVERR"
          ));
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------
  function automatic logic [39:0] ring_base(input int s, input int lo);
    logic [31:0] low;
    logic [31:0] high;
    low  = mdl[site_base(s)+lo];
    high = mdl[site_base(s)+lo+4];
    return {high[7:0], low[31:5], 5'b0};
  endfunction

  function automatic void check_outputs();
    check(global_enable == mdl['h008][0], "o_global_enable");
    for (int s = 0; s < NSITE; s++) begin
      logic [7:0] w;
      logic       cap_on;
      w = mdl['h100+4*s][7:0];
      check(weight[s] == ((w == 0) ? 8'd1 : w), $sformatf("o_weight[%0d]", s));
      check(32'(reserve[s]) == mdl['h140+4*s], $sformatf("o_reserve[%0d]", s));
      check(32'(quota[s]) == mdl['h180+4*s], $sformatf("o_quota[%0d]", s));
      check(site_enable[s] == mdl[site_base(s)+'h000][0], $sformatf("o_site_enable[%0d]", s));
      check(site_rst[s] == in_reset(s), $sformatf("o_site_rst[%0d]", s));
      if (in_reset(s)) begin
        check(site_keep[s] == (site_mode[s] == SITE_ABORTING), $sformatf("o_site_keep[%0d]", s));
      end
      check(irq[s] == |(site_reg(s, 'h008) & site_reg(s, 'h00C)), $sformatf("o_irq[%0d]", s));
      check(dq_base[s] == ring_base(s, 'h020), $sformatf("o_dq_base[%0d]", s));
      check(32'(dq_size[s]) == site_reg(s, 'h028), $sformatf("o_dq_size[%0d]", s));
      check(32'(dq_prod[s]) == site_reg(s, 'h02C), $sformatf("o_dq_prod[%0d]", s));
      check(cq_base[s] == ring_base(s, 'h040), $sformatf("o_cq_base[%0d]", s));
      check(32'(cq_size[s]) == site_reg(s, 'h048), $sformatf("o_cq_size[%0d]", s));
      check(32'(cq_cons[s]) == site_reg(s, 'h050), $sformatf("o_cq_cons[%0d]", s));
      cap_on = mdl[site_base(s)+'h080][0] && mdl[site_base(s)+'h000][0] && !in_reset(s);
      check(cap_cfg[s].enable == cap_on, $sformatf("o_cap_cfg[%0d].enable", s));
      check(cap_cfg[s].threshold == site_reg(s, 'h084), $sformatf("o_cap_cfg[%0d].threshold", s));
      check(32'(cap_cfg[s].holdoff) == site_reg(s, 'h088), $sformatf("o_cap_cfg[%0d].holdoff", s));
      check(32'(cap_cfg[s].pre) == site_reg(s, 'h08C), $sformatf("o_cap_cfg[%0d].pre", s));
      for (int c = 0; c < CPS; c++) begin
        int g;
        int cb;
        g  = gctx(s, c);
        cb = 'h100 + 'h20 * c;
        check(ctx_cfg[g].tmpl_base == installed[g], $sformatf("o_ctx_cfg[%0d].tmpl_base", g));
        check(ctx_cfg[g].gen == gen[g], $sformatf("o_ctx_cfg[%0d].gen", g));
        check(ctx_cfg[g].mode == mode_e'(mdl[site_base(s)+cb+'h08][0]), $sformatf(
              "o_ctx_cfg[%0d].mode", g));
        check(32'(ctx_cfg[g].span) == 32'(mdl[site_base(s)+cb+'h08][12:8]), $sformatf(
              "o_ctx_cfg[%0d].span", g));
        check(32'(ctx_cfg[g].main_min) == site_reg(s, cb + 'h0C), $sformatf(
              "o_ctx_cfg[%0d].main_min", g));
        check(32'(ctx_cfg[g].side_max) == site_reg(s, cb + 'h10), $sformatf(
              "o_ctx_cfg[%0d].side_max", g));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  // The monitors sample two time units after the falling edge, once the
  // script and the channel drivers have set the inputs of the cycle, so they
  // do not race the script's own falling-edge writes.

  // Swap strobes must match the writes that install a base
  always @(negedge clk) begin
    #2;
    if (rst_n && swap_valid) begin
      swap_t sw;
      check(swaps_expected.size() != 0, "unexpected swap strobe");
      sw = swaps_expected.pop_front();
      check(int'(swap_ctx) == sw.ctx, $sformatf("swap ctx %0d expected %0d", swap_ctx, sw.ctx));
      check(swap_old_base == sw.old_base, "swap old base");
    end
  end

  // Template cache stand-in: SWAP_PENDING rises the cycle after the strobe
  // and is held until the test releases it.
  always @(posedge clk) begin
    if (rst_n && swap_valid) begin
      swap_pending[swap_ctx] <= 1'b1;
    end
  end

  // Site cleaning stand-in and the end of a site reset or abort
  logic [NSITE-1:0] site_rst_d = '0;
  logic [NSITE-1:0] clean_d = '0;

  always_comb begin
    for (int s = 0; s < NSITE; s++) begin
      site_clean[s] = tb_clean[s];
    end
  end

  always @(negedge clk) begin
    #2;
    if (rst_n) begin
      for (int s = 0; s < NSITE; s++) begin
        if (site_rst_d[s] && !site_rst[s]) begin
          check(clean_d[s], $sformatf("site %0d reset ended while not clean", s));
          check(in_reset(s), $sformatf("site %0d reset ended unexpectedly", s));
          if (site_mode[s] == SITE_ABORTING) begin
            halted[s] = 1'b1;
            mdl[site_base(s)][0] = 1'b0;
            site_mode[s] = SITE_IDLE;
          end else begin
            model_reset_site(s);
          end
        end
      end
      site_rst_d <= site_rst;
      clean_d    <= site_clean;
    end else begin
      site_rst_d <= '0;
    end
  end

  // Cycle counter against cycles since reset
  logic [63:0] since_reset = '0;
  logic [63:0] cycle_offset = '0;
  bit          cycle_check_on = 1'b1;

  always @(posedge clk) begin
    since_reset <= rst_n ? since_reset + 1 : '0;
  end

  always @(negedge clk) begin
    #2;
    if (rst_n && cycle_check_on) begin
      check(cycle == since_reset + cycle_offset, $sformatf(
            "o_cycle %0h expected %0h", cycle, since_reset + cycle_offset));
    end
  end

  // Handshakes that meet the read address handshake
  bit awvalid_at_ar = 1'b0;
  bit wvalid_at_ar = 1'b0;
  always @(negedge clk) begin
    #2;
    if (rst_n && arvalid && arready) begin
      awvalid_at_ar = awvalid && awready;
      wvalid_at_ar  = wvalid && wready;
    end
  end

  // Nothing is accepted or offered during reset
  always @(negedge clk) begin
    #2;
    if (!rst_n) begin
      check(!awready && !wready && !arready && !bvalid && !rvalid, "no handshake during reset");
    end
  end

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  function automatic void randomize_inputs();
    seg_free = SEG_CNT_W'($urandom);
    for (int s = 0; s < NSITE; s++) begin
      seg_used[s]           = SEG_CNT_W'($urandom);
      dq_cons[s]            = RING_W'($urandom);
      cq_prod[s]            = RING_W'($urandom);
      cap_cnt[s].triggers   = $urandom;
      cap_cnt[s].drop_noseg = $urandom;
      cap_cnt[s].drop_drain = $urandom;
      cap_cnt[s].committed  = $urandom;
    end
    for (int g = 0; g < NUM_CTX; g++) begin
      ctx_active[g]  = 1'($urandom);
      ctx_pending[g] = 1'($urandom);
      ctx_overrun[g] = RING_W'($urandom);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Script
  // ---------------------------------------------------------------------------
  // Test phases only queue commands, and one executor runs them. Verilator
  // inlines every task at each call, so keeping the timed code in one place
  // keeps the model small.
  typedef enum int {
    C_READ,
    C_WRITE,
    C_WAIT,
    C_ERR,
    C_CPL,
    C_CLEAN,
    C_UNPEND,
    C_OUTPUTS,
    C_INPUTS,
    C_EXPECT_RST,
    C_DELAY,
    C_RESET,
    C_SAME_CYCLE,
    C_CYCLE_WRAP,
    C_CQ_PROD
  } cmd_e;

  typedef struct {
    cmd_e        kind;
    int          addr;
    logic [31:0] data;
    logic [3:0]  strb;
    int          value;
  } cmd_t;

  cmd_t script[$];

  function automatic void push(input cmd_e kind, input int addr = 0, input logic [31:0] data = 0,
                               input logic [3:0] strb = 4'hF, input int value = 0);
    cmd_t c;
    c.kind  = kind;
    c.addr  = addr;
    c.data  = data;
    c.strb  = strb;
    c.value = value;
    script.push_back(c);
  endfunction

  function automatic void rd(input int addr);
    push(C_READ, addr);
  endfunction

  function automatic void wr(input int addr, input logic [31:0] data,
                             input logic [3:0] strb = 4'hF);
    push(C_WRITE, addr, data, strb);
  endfunction

  function automatic void idle(input int n);
    push(C_WAIT, 0, 0, 0, n);
  endfunction

  function automatic void readback_table();
    foreach (reg_name[a]) begin
      rd(a);
    end
  endfunction

  function automatic void sweep_all_addresses();
    push(C_DELAY, 0, 0, 0, 0);
    for (int a = 0; a <= SWEEP_MAX; a += 4) begin
      rd(a);
    end
    push(C_DELAY, 0, 0, 0, 3);
  endfunction

  function automatic void write_every_register();
    int addrs[$];
    foreach (reg_name[a]) begin
      if (reg_name[a] != "SITE_CTRL") begin
        addrs.push_back(a);
      end
    end
    addrs.shuffle();
    foreach (addrs[i]) begin
      wr(addrs[i], $urandom);
    end
    readback_table();
  endfunction

  function automatic void bad_writes(input int n);
    for (int i = 0; i < n; i++) begin
      int         a;
      logic [3:0] strb;
      a    = int'($urandom_range(0, SWEEP_MAX)) & ~3;
      strb = 4'hF;
      if (reg_name.exists(a)) begin
        strb = 4'($urandom_range(0, 14));
      end
      wr(a, $urandom, strb);
    end
    // Unaligned addresses name no register
    for (int i = 0; i < 32; i++) begin
      int a;
      a = int'($urandom_range(0, SWEEP_MAX)) | int'($urandom_range(1, 3));
      wr(a, $urandom);
      rd(a);
    end
    readback_table();
  endfunction

  function automatic void w1c_and_irq();
    for (int s = 0; s < NSITE; s++) begin
      int b;
      b = site_base(s);
      wr(b + 'h00C, 32'h3);
      push(C_CPL, 0, 0, 0, s);
      push(C_ERR, 0, 32'b00100, 0, s);
      push(C_ERR, 0, 32'b10000, 0, s);
      idle(2);
      push(C_OUTPUTS);
      rd(b + 'h008);
      rd(b + 'h010);
      rd(b + 'h004);
      rd('h00C);
      wr(b + 'h010, 32'h4);
      rd(b + 'h010);
      wr(b + 'h008, 32'h1);
      rd(b + 'h008);
      wr(b + 'h008, 32'h2);
      wr(b + 'h010, 32'h1F);
      rd(b + 'h004);
      rd('h00C);
      wr(b + 'h00C, 32'h1);
      push(C_ERR, 0, 32'b01000, 0, s);
      idle(2);
      push(C_OUTPUTS);
      push(C_CPL, 0, 0, 0, s);
      idle(2);
      push(C_OUTPUTS);
      wr(b + 'h010, 32'h1F);
      wr(b + 'h008, 32'h3);
    end
  endfunction

  function automatic void swap_sequence();
    for (int s = 0; s < NSITE; s++) begin
      for (int c = 0; c < CPS; c++) begin
        int cb;
        cb = site_base(s) + 'h100 + 'h20 * c;
        wr(cb + 4, $urandom);
        rd(cb + 4);
        wr(cb, $urandom);
        rd(cb + 'h14);
        // While pending the low half is refused and nothing changes
        wr(cb, $urandom);
        wr(cb + 4, $urandom);
        rd(cb);
        rd(cb + 4);
        rd(cb + 'h14);
        push(C_UNPEND, 0, 0, 0, gctx(s, c));
        rd(cb + 'h14);
        wr(cb, $urandom);
        push(C_UNPEND, 0, 0, 0, gctx(s, c));
        rd(cb);
        rd(cb + 'h14);
      end
    end
  endfunction

  function automatic void site_reset_sequence(input int s);
    int b;
    int other;
    b     = site_base(s);
    other = (s + 1) % NSITE;
    wr(b + 'h000, 32'h1);
    wr(b + 'h080, 32'h1);
    wr(b + 'h10C, $urandom);
    wr(b + 'h028, $urandom);
    wr('h100 + 4 * s, $urandom);
    push(C_CLEAN, 0, 0, 0, s * 2);
    wr(b + 'h000, 32'h2);
    // Only SITE_CTRL answers during the reset
    rd(b + 'h000);
    rd(b + 'h004);
    rd(b + 'h10C);
    wr(b + 'h028, $urandom);
    wr(b + 'h000, 32'h1);
    rd(b + 'h000);
    if (other != s) begin
      rd(site_base(other) + 'h004);
      wr(site_base(other) + 'h02C, $urandom);
      rd(site_base(other) + 'h02C);
    end
    idle(int'($urandom_range(5, 30)));
    push(C_EXPECT_RST, 0, 0, 0, s * 2 + 1);
    push(C_CLEAN, 0, 0, 0, s * 2 + 1);
    idle(16);
    push(C_EXPECT_RST, 0, 0, 0, s * 2);
    push(C_OUTPUTS);
    readback_table();
  endfunction

  function automatic void site_abort_sequence(input int s);
    int b;
    b = site_base(s);
    wr(b + 'h000, 32'h1);
    wr(b + 'h028, 32'h40);
    wr(b + 'h00C, 32'h2);
    push(C_CLEAN, 0, 0, 0, s * 2);
    push(C_ERR, 0, 32'b00010, 0, s);
    idle(3);
    push(C_OUTPUTS);
    rd(b + 'h004);
    rd(b + 'h028);
    rd(b + 'h000);
    idle(int'($urandom_range(5, 30)));
    push(C_EXPECT_RST, 0, 0, 0, s * 2 + 1);
    push(C_CLEAN, 0, 0, 0, s * 2 + 1);
    idle(16);
    push(C_OUTPUTS);
    rd(b + 'h004);
    rd(b + 'h000);
    rd(b + 'h028);
    rd(b + 'h010);
    // ENABLE restarts the site and clears HALTED
    wr(b + 'h000, 32'h1);
    rd(b + 'h004);
    // An abort turned into a site reset by software
    push(C_CLEAN, 0, 0, 0, s * 2);
    push(C_ERR, 0, 32'b00001, 0, s);
    idle(3);
    wr(b + 'h000, 32'h2);
    rd(b + 'h000);
    idle(int'($urandom_range(5, 30)));
    push(C_CLEAN, 0, 0, 0, s * 2 + 1);
    idle(16);
    push(C_EXPECT_RST, 0, 0, 0, s * 2);
    push(C_OUTPUTS);
    readback_table();
  endfunction

  // Completion ring writes against the producer index, then the geometry
  // once the site has been enabled, disabled and halted, and after its reset
  function automatic void cq_write_sequence(input int s);
    int b;
    b = site_base(s);
    push(C_CQ_PROD, 0, 32'd0, 0, s);
    wr(b + 'h050, 32'h0);
    wr(b + 'h050, 32'h1);
    wr(b + 'h048, 32'd16);
    wr(b + 'h040, $urandom);
    wr(b + 'h044, $urandom);
    rd(b + 'h048);

    push(C_CQ_PROD, 0, 32'd5, 0, s);
    wr(b + 'h050, 32'd3);
    wr(b + 'h050, 32'd2);
    wr(b + 'h050, 32'd6);
    wr(b + 'h050, 32'd5);
    wr(b + 'h050, 32'd16);
    wr(b + 'h050, 32'hFFFF);
    rd(b + 'h050);

    // Producer index wrapped past the end
    push(C_CQ_PROD, 0, 32'd2, 0, s);
    wr(b + 'h050, 32'd4);
    wr(b + 'h050, 32'd15);
    wr(b + 'h050, 32'd3);
    wr(b + 'h050, 32'd1);
    wr(b + 'h050, 32'd0);
    wr(b + 'h050, 32'd2);
    rd(b + 'h050);

    // Geometry fixed while enabled
    wr(b + 'h000, 32'h1);
    wr(b + 'h048, 32'd64);
    wr(b + 'h040, $urandom);
    wr(b + 'h044, $urandom);
    rd(b + 'h048);
    rd(b + 'h040);
    rd(b + 'h044);
    push(C_CQ_PROD, 0, 32'd9, 0, s);
    wr(b + 'h050, 32'd10);
    wr(b + 'h050, 32'd9);
    wr(b + 'h050, 32'd1);
    rd(b + 'h050);

    // and once disabled or halted
    wr(b + 'h000, 32'h0);
    wr(b + 'h048, 32'd64);
    rd(b + 'h048);
    push(C_CLEAN, 0, 0, 0, s * 2);
    push(C_ERR, 0, 32'b00010, 0, s);
    idle(int'($urandom_range(5, 30)));
    push(C_EXPECT_RST, 0, 0, 0, s * 2 + 1);
    push(C_CLEAN, 0, 0, 0, s * 2 + 1);
    idle(16);
    rd(b + 'h004);
    wr(b + 'h048, 32'd64);
    wr(b + 'h040, $urandom);
    rd(b + 'h048);
    rd(b + 'h040);

    // A site reset frees it again
    push(C_CLEAN, 0, 0, 0, s * 2);
    wr(b + 'h000, 32'h2);
    idle(int'($urandom_range(5, 30)));
    push(C_EXPECT_RST, 0, 0, 0, s * 2 + 1);
    push(C_CLEAN, 0, 0, 0, s * 2 + 1);
    idle(16);
    push(C_EXPECT_RST, 0, 0, 0, s * 2);
    push(C_CQ_PROD, 0, 32'd0, 0, s);
    wr(b + 'h048, 32'd64);
    wr(b + 'h040, $urandom);
    wr(b + 'h044, $urandom);
    readback_table();
  endfunction

  function automatic void random_traffic(input int n);
    int addrs[$];
    foreach (reg_name[a]) begin
      addrs.push_back(a);
    end
    for (int i = 0; i < n; i++) begin
      int a;
      int pick;
      pick = int'($urandom_range(0, 99));
      a    = addrs[$urandom_range(0, addrs.size() - 1)];
      if (pick < 40) begin
        rd(a);
      end else if (pick < 80) begin
        wr(a, (reg_name[a] == "SITE_CTRL") ? 32'($urandom_range(0, 1)) : $urandom);
      end else if (pick < 85) begin
        rd(int'($urandom_range(0, SWEEP_MAX)) & ~3);
      end else if (pick < 90) begin
        push(C_UNPEND, 0, 0, 0, int'($urandom_range(0, NUM_CTX - 1)));
      end else if (pick < 95) begin
        int s;
        s = int'($urandom_range(0, NSITE - 1));
        push(C_ERR, 0, 32'(1 << $urandom_range(2, 4)), 0, s);
        push(C_CPL, 0, 0, 0, s);
      end else begin
        idle(2);
        push(C_INPUTS);
        idle(1);
        push(C_OUTPUTS);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Executor
  // ---------------------------------------------------------------------------
  task automatic apply_reset(input int n);
    @(negedge clk);
    rst_n      = 1'b0;
    abort_xfer = 1'b1;
    wait (!wr_busy && !rd_busy);
    wr_req.delete();
    rd_req.delete();
    wr_issued    = wr_done;
    rd_issued    = rd_done;
    awvalid      = 1'b0;
    wvalid       = 1'b0;
    arvalid      = 1'b0;
    bready       = 1'b0;
    rready       = 1'b0;
    swap_pending = '0;
    swaps_expected.delete();
    wait_cycles(n);
    abort_xfer   = 1'b0;
    cycle_offset = '0;
    model_reset();
  endtask

  // The first accesses are queued during reset, so they are presented in the
  // cycle in which reset is released.
  task automatic release_with_access();
    int rd_ticket;
    int wr_ticket;
    int saved;
    saved     = max_delay;
    max_delay = 0;
    rd_ticket = post_read('h000);
    void'(expect_write('h008, 32'h1, 4'hF));
    wr_ticket = post_write('h008, 32'h1, 4'hF);
    rst_n     = 1'b1;
    #2;
    check(arvalid && awvalid && wvalid, "access presented in the first cycle after reset");
    wait (rd_done > rd_ticket && wr_done > wr_ticket);
    max_delay = saved;
    judge_read('h000, rd_data[rd_ticket], rd_resp[rd_ticket]);
    judge_write('h008, 4'hF, 1'b1, wr_resp[wr_ticket]);
    wait_cycles(2);
    check_outputs();
  endtask

  task automatic run_script();
    while (script.size() != 0) begin
      cmd_t c;
      int   ticket;
      int   ticket2;
      bit   ok;
      c = script.pop_front();
      case (c.kind)
        C_READ: begin
          ticket = post_read(c.addr);
          wait (rd_done > ticket);
          judge_read(c.addr, rd_data[ticket], rd_resp[ticket]);
        end
        C_WRITE: begin
          ok     = expect_write(c.addr, c.data, c.strb);
          ticket = post_write(c.addr, c.data, c.strb);
          wait (wr_done > ticket);
          judge_write(c.addr, c.strb, ok, wr_resp[ticket]);
          wait_cycles(2);
          check(swaps_expected.size() == 0, $sformatf("swap strobe after write 0x%04x", c.addr));
          check_outputs();
        end
        C_WAIT: wait_cycles(c.value);
        C_ERR, C_CPL: begin
          @(negedge clk);
          if (c.kind == C_ERR) begin
            err_set[c.value] = ERR_W'(c.data);
            mdl[site_base(c.value)+'h010] |= c.data;
            mdl[site_base(c.value)+'h008] |= 32'h2;
            if ((c.data[0] || c.data[1]) && !in_reset(c.value)) begin
              site_mode[c.value] = SITE_ABORTING;
            end
          end else begin
            cpl_posted[c.value] = 1'b1;
            mdl[site_base(c.value)+'h008] |= 32'h1;
          end
          @(negedge clk);
          err_set[c.value]    = '0;
          cpl_posted[c.value] = 1'b0;
        end
        C_CLEAN: begin
          @(negedge clk);
          tb_clean[c.value/2] = c.value[0];
        end
        C_UNPEND: begin
          @(negedge clk);
          swap_pending[c.value] = 1'b0;
        end
        C_OUTPUTS: check_outputs();
        C_INPUTS: randomize_inputs();
        C_EXPECT_RST:
        check(site_rst[c.value/2] == c.value[0], $sformatf(
              "site %0d reset is %0d", c.value / 2, site_rst[c.value/2]));
        C_DELAY: max_delay = c.value;
        C_RESET: begin
          max_delay = 6;
          void'(post_write(site_base(0) + 'h028, 32'h1234, 4'hF));
          void'(post_read(site_base(0) + 'h028));
          wait_cycles(int'($urandom_range(1, 6)));
          apply_reset(5);
          release_with_access();
          max_delay = 3;
        end
        C_SAME_CYCLE: begin
          max_delay = 0;
          void'(expect_write(c.addr, c.data, 4'hF));
          ticket  = post_write(c.addr, c.data, 4'hF);
          ticket2 = post_read(c.addr);
          wait (rd_done > ticket2 && wr_done > ticket);
          check(awvalid_at_ar && wvalid_at_ar, "read and write presented together");
          judge_write(c.addr, 4'hF, 1'b1, wr_resp[ticket]);
          judge_read(c.addr, rd_data[ticket2], rd_resp[ticket2]);
          max_delay = 3;
        end
        C_CQ_PROD: begin
          @(negedge clk);
          cq_prod[c.value] = RING_W'(c.data);
        end
        // A netlist keeps the counter in flops, which a force cannot load
`ifndef SAW_GATE
        C_CYCLE_WRAP: begin
          // Move the counter close to bit 32 instead of waiting 2^32 cycles
          logic [31:0] high;
          @(negedge clk);
          cycle_check_on = 1'b0;
          high           = cycle[63:32];
          force dut.cycle_lo_r = 32'hFFFF_FFF0;
          @(negedge clk);
          release dut.cycle_lo_r;
          cycle_offset   = {high, 32'hFFFF_FFF0} - since_reset;
          cycle_check_on = 1'b1;
          wait_cycles(40);
          check(cycle[63:32] == high + 1, "o_cycle carries into bit 32");
        end
`endif
        default: check(1'b0, "unknown command");
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    build_table();
    for (int s = 0; s < NSITE; s++) begin
      tb_clean[s]  = 1'b1;
      err_set[s]   = '0;
      site_mode[s] = SITE_IDLE;
    end
    cpl_posted = '0;
    randomize_inputs();
    seg_free = SEG_CNT_W'(256);
    for (int s = 0; s < NSITE; s++) begin
      seg_used[s] = '0;
    end
    model_reset();

    wait_cycles(4);
    release_with_access();

    wr('h008, 32'h0);
    sweep_all_addresses();
    push(C_INPUTS);
    readback_table();
    write_every_register();
    bad_writes(600);
    w1c_and_irq();
    swap_sequence();
    push(C_SAME_CYCLE, site_base(0) + 'h10C, 32'hA5A5_1234);
    for (int s = 0; s < NSITE; s++) begin
      site_reset_sequence(s);
      site_abort_sequence(s);
      cq_write_sequence(s);
    end
    random_traffic(3000);
    push(C_RESET);
    readback_table();
    random_traffic(1000);
    push(C_RESET);
    readback_table();
    // CYCLE_HI keeps the half latched by the last CYCLE_LO read
`ifndef SAW_GATE
    push(C_CYCLE_WRAP);
`endif
    rd('h010);
    rd('h014);
`ifndef SAW_GATE
    push(C_CYCLE_WRAP);
`endif
    rd('h000);
    rd('h018);
    rd('h014);
    rd('h010);
    rd('h014);
    // A weight of zero acts as one
    for (int s = 0; s < NSITE; s++) begin
      wr('h100 + 4 * s, 32'h0);
      rd('h100 + 4 * s);
      wr('h100 + 4 * s, 32'h40);
    end
    sweep_all_addresses();
    run_script();

    // The monitors take their sample of the last cycle
    wait_cycles(1);
    $display("tb_regs: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_regs: failures");
    end
    $finish;
  end

endmodule
