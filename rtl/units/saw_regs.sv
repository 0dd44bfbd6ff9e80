// =============================================================================
// saw_regs.sv : AXI4-Lite register file, global and site windows
// =============================================================================

module saw_regs
  import saw_pkg::*;
#(
    localparam int unsigned RING_W  = 16,
    localparam int unsigned CYCLE_W = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register slave
    input  logic                     i_axil_awvalid,
    output logic                     o_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                     i_axil_wvalid,
    output logic                     o_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] i_axil_wstrb,
    output logic                     o_axil_bvalid,
    input  logic                     i_axil_bready,
    output logic [              1:0] o_axil_bresp,
    input  logic                     i_axil_arvalid,
    output logic                     o_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] i_axil_araddr,
    output logic                     o_axil_rvalid,
    input  logic                     i_axil_rready,
    output logic [  AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [              1:0] o_axil_rresp,

    // Global configuration and status
    output logic                 o_global_enable,
    output logic [  CYCLE_W-1:0] o_cycle,
    output logic [ WEIGHT_W-1:0] o_weight       [NUM_SITES],
    output logic [SEG_CNT_W-1:0] o_reserve      [NUM_SITES],
    output logic [SEG_CNT_W-1:0] o_quota        [NUM_SITES],
    input  logic [SEG_CNT_W-1:0] i_seg_free,
    input  logic [SEG_CNT_W-1:0] i_seg_used     [NUM_SITES],

    // Capture
    output cap_cfg_t o_cap_cfg[NUM_PORTS],
    input  cap_cnt_t i_cap_cnt[NUM_PORTS],

    // Contexts
    output ctx_cfg_t                   o_ctx_cfg      [NUM_CTX],
    output logic                       o_swap_valid,
    output logic       [    CTX_W-1:0] o_swap_ctx,
    output line_addr_t                 o_swap_old_base,
    input  logic       [  NUM_CTX-1:0] i_swap_pending,
    input  logic       [  NUM_CTX-1:0] i_ctx_active,
    input  logic       [  NUM_CTX-1:0] i_ctx_pending,
    input  logic       [OVERRUN_W-1:0] i_ctx_overrun  [NUM_CTX],

    // Sites
    output logic [NUM_SITES-1:0] o_site_enable,
    output logic [NUM_SITES-1:0] o_reset_req,
    output logic [NUM_SITES-1:0] o_restart_req,
    input  logic [NUM_SITES-1:0] i_site_abort,
    input  logic [NUM_SITES-1:0] i_site_halted,
    input  logic [NUM_SITES-1:0] i_site_halt,
    input  logic [NUM_SITES-1:0] i_site_restore,
    input  logic [  CAUSE_W-1:0] i_err_set     [NUM_SITES],

    // Rings
    output addr_t                 o_dq_base   [NUM_SITES],
    output logic  [   RING_W-1:0] o_dq_size   [NUM_SITES],
    output logic  [   RING_W-1:0] o_dq_prod   [NUM_SITES],
    input  logic  [   RING_W-1:0] i_dq_cons   [NUM_SITES],
    output addr_t                 o_cq_base   [NUM_SITES],
    output logic  [   RING_W-1:0] o_cq_size   [NUM_SITES],
    output logic  [   RING_W-1:0] o_cq_cons   [NUM_SITES],
    input  logic  [   RING_W-1:0] i_cq_prod   [NUM_SITES],
    input  logic  [NUM_SITES-1:0] i_cpl_posted,
    output logic  [NUM_SITES-1:0] o_irq,

    // Statistics
    output logic                   o_stat_rd_valid,
    output logic [      CTX_W-1:0] o_stat_rd_ctx,
    output logic [STAT_WORD_W-1:0] o_stat_rd_word,
    input  logic [AXIL_DATA_W-1:0] i_stat_rd_data
);

  // ---------------------------------------------------------------------------
  // Layout
  // ---------------------------------------------------------------------------
  localparam int unsigned WIN_LSB = 12;
  localparam int unsigned WIN_W = AXIL_ADDR_W - WIN_LSB;
  localparam int unsigned OFS_W = WIN_LSB;
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned WORD_W = OFS_W - WORD_LSB;
  localparam int unsigned STRB_W = AXIL_DATA_W / 8;
  localparam int unsigned HALF_W = CYCLE_W / 2;
  localparam int unsigned GROUP_LSB = 6;
  localparam int unsigned PAGE_LSB = 8;
  localparam int unsigned INDEX_W = GROUP_LSB - WORD_LSB;
  localparam int unsigned STAT_CTX_LSB = WORD_LSB + STAT_WORD_W;

  localparam logic [AXIL_DATA_W-1:0] ID_VALUE = 32'h5357_0100;

  localparam logic [AXIL_DATA_W-1:0] BUILD_VALUE = AXIL_DATA_W'(
      NUM_PORTS | (NUM_CTX << 4) | (WIN_LEN << 10) | (NUM_PHASES << 18));

  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET =
      WEIGHT_W'((NUM_SEG / NUM_SITES > 255) ? 255 : NUM_SEG / NUM_SITES);
  localparam logic [SEG_CNT_W-1:0] RESERVE_RESET = SEG_CNT_W'(NUM_SEG / (4 * NUM_SITES));
  localparam logic [SEG_CNT_W-1:0] QUOTA_RESET = SEG_CNT_W'(NUM_SEG / NUM_SITES);

  localparam logic [OFS_W-1:0] OFS_ID = 12'h000;
  localparam logic [OFS_W-1:0] OFS_BUILD = 12'h004;
  localparam logic [OFS_W-1:0] OFS_CTRL = 12'h008;
  localparam logic [OFS_W-1:0] OFS_FAULT = 12'h00C;
  localparam logic [OFS_W-1:0] OFS_CYCLE_LO = 12'h010;
  localparam logic [OFS_W-1:0] OFS_CYCLE_HI = 12'h014;
  localparam logic [OFS_W-1:0] OFS_SEG_FREE = 12'h018;
  localparam logic [3:0] PAGE_SITE = 4'h1;

  typedef enum logic [3:0] {
    GR_NONE,
    GR_ID,
    GR_BUILD,
    GR_CTRL,
    GR_FAULT,
    GR_CYCLE_LO,
    GR_CYCLE_HI,
    GR_SEG_FREE,
    GR_WEIGHT,
    GR_RESERVE,
    GR_QUOTA,
    GR_SEG_USED
  } glob_reg_e;

  typedef struct packed {
    glob_reg_e         sel;
    logic [SITE_W-1:0] site;
  } glob_dec_t;

  // Site-indexed registers sit in four blocks of 16 words from 0x100
  function automatic glob_dec_t decode(input logic [WORD_W-1:0] word);
    logic      [OFS_W-1:0] ofs;
    glob_dec_t             dec;
    ofs      = {word, WORD_LSB'(0)};
    dec.sel  = GR_NONE;
    dec.site = SITE_W'(ofs[GROUP_LSB-1:WORD_LSB]);
    if (ofs[OFS_W-1:PAGE_LSB] == PAGE_SITE) begin
      if (ofs[GROUP_LSB-1:WORD_LSB] < INDEX_W'(NUM_SITES)) begin
        case (ofs[PAGE_LSB-1:GROUP_LSB])
          2'd0: dec.sel = GR_WEIGHT;
          2'd1: dec.sel = GR_RESERVE;
          2'd2: dec.sel = GR_QUOTA;
          default: dec.sel = GR_SEG_USED;
        endcase
      end
    end else begin
      case (ofs)
        OFS_ID:       dec.sel = GR_ID;
        OFS_BUILD:    dec.sel = GR_BUILD;
        OFS_CTRL:     dec.sel = GR_CTRL;
        OFS_FAULT:    dec.sel = GR_FAULT;
        OFS_CYCLE_LO: dec.sel = GR_CYCLE_LO;
        OFS_CYCLE_HI: dec.sel = GR_CYCLE_HI;
        OFS_SEG_FREE: dec.sel = GR_SEG_FREE;
        default:      dec.sel = GR_NONE;
      endcase
    end
    return dec;
  endfunction

  // ---------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------
  logic                         awready_r;
  logic                         wready_r;
  logic                         arready_r;
  logic                         aw_held_r;
  logic                         aw_held_nxt;
  logic                         w_held_r;
  logic                         w_held_nxt;
  logic                         ar_held_r;
  logic                         ar_held_nxt;
  logic       [AXIL_ADDR_W-1:0] aw_addr_r;
  logic       [AXIL_DATA_W-1:0] w_data_r;
  logic       [     STRB_W-1:0] w_strb_r;
  logic       [AXIL_ADDR_W-1:0] ar_addr_r;
  logic                         bvalid_r;
  logic                         bvalid_nxt;
  logic       [            1:0] bresp_r;
  logic                         rvalid_r;
  logic                         rvalid_nxt;
  logic       [            1:0] rresp_r;
  logic       [AXIL_DATA_W-1:0] rdata_r;

  logic                         aw_fire;
  logic                         w_fire;
  logic                         ar_fire;
  logic                         wr_apply;
  logic                         rd_go;
  logic                         ar_aged_r;
  logic                         wr_stat;
  logic                         rd_stat;

  // Global registers
  logic                         enable_r;
  logic       [     HALF_W-1:0] cycle_lo_r;
  logic       [     HALF_W-1:0] cycle_hi_r;
  logic                         cycle_carry_r;
  logic       [     HALF_W-1:0] cycle_latch_r;
  logic       [   WEIGHT_W-1:0] weight_r      [NUM_SITES];
  logic       [   WEIGHT_W-1:0] weight_out_r  [NUM_SITES];
  logic       [  SEG_CNT_W-1:0] reserve_r     [NUM_SITES];
  logic       [  SEG_CNT_W-1:0] quota_r       [NUM_SITES];

  // Decode and site window results
  glob_dec_t                    wr_gdec;
  glob_dec_t                    rd_gdec;
  logic       [      WIN_W-1:0] wr_win;
  logic       [      WIN_W-1:0] rd_win;
  logic                         wr_strb_ok;
  logic                         wr_unaligned;
  logic                         rd_unaligned;
  logic                         wr_glob_ok;
  logic                         wr_err;
  logic                         rd_err;
  logic       [AXIL_DATA_W-1:0] rd_data;
  logic       [AXIL_DATA_W-1:0] glob_rd_data;
  logic       [  NUM_SITES-1:0] site_wr_en;
  logic       [  NUM_SITES-1:0] site_wr_err;
  logic       [  NUM_SITES-1:0] site_rd_err;
  logic       [AXIL_DATA_W-1:0] site_rd_data  [NUM_SITES];
  logic       [  NUM_SITES-1:0] site_fault;
  logic       [  NUM_SITES-1:0] swap_fire;
  logic       [     LCTX_W-1:0] swap_lctx     [NUM_SITES];
  line_addr_t                   swap_old      [NUM_SITES];

  logic                         swap_valid_r;
  logic       [      CTX_W-1:0] swap_ctx_r;
  line_addr_t                   swap_old_r;
  logic                         swap_any;
  logic       [      CTX_W-1:0] swap_ctx_nxt;
  line_addr_t                   swap_old_nxt;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  // A write is applied once both halves are held. A read waits one cycle when
  // a write is applied, so a read and a write accepted together see the write.
  assign aw_fire  = i_axil_awvalid && o_axil_awready;
  assign w_fire   = i_axil_wvalid && o_axil_wready;
  assign ar_fire  = i_axil_arvalid && o_axil_arready;
  assign wr_apply = aw_held_r && w_held_r;
  assign rd_go    = ar_held_r && !wr_apply && (!rd_stat || ar_aged_r);

  always_comb begin
    aw_held_nxt = (aw_held_r || aw_fire) && !wr_apply;
    w_held_nxt  = (w_held_r || w_fire) && !wr_apply;
    ar_held_nxt = (ar_held_r && !rd_go) || ar_fire;
    bvalid_nxt  = wr_apply || (bvalid_r && !i_axil_bready);
    rvalid_nxt  = rd_go || (rvalid_r && !i_axil_rready);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awready_r <= 1'b0;
      wready_r  <= 1'b0;
      arready_r <= 1'b0;
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      ar_held_r <= 1'b0;
      bvalid_r  <= 1'b0;
      rvalid_r  <= 1'b0;
      ar_aged_r <= 1'b0;
    end else begin
      awready_r <= !aw_held_nxt && !bvalid_nxt;
      wready_r  <= !w_held_nxt && !bvalid_nxt;
      arready_r <= !ar_held_nxt && !rvalid_nxt;
      aw_held_r <= aw_held_nxt;
      w_held_r  <= w_held_nxt;
      ar_held_r <= ar_held_nxt;
      bvalid_r  <= bvalid_nxt;
      rvalid_r  <= rvalid_nxt;
      ar_aged_r <= ar_held_r && !rd_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      aw_addr_r <= i_axil_awaddr;
    end
    if (w_fire) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
  end

  // The read address and the responses reach outputs, so they are reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_addr_r <= '0;
      bresp_r   <= RESP_OKAY;
      rresp_r   <= RESP_OKAY;
      rdata_r   <= '0;
    end else begin
      if (ar_fire) begin
        ar_addr_r <= i_axil_araddr;
      end
      if (wr_apply) begin
        bresp_r <= wr_err ? RESP_SLVERR : RESP_OKAY;
      end
      if (rd_go) begin
        rresp_r <= rd_err ? RESP_SLVERR : RESP_OKAY;
        rdata_r <= rd_err ? '0 : rd_data;
      end
    end
  end

  // Ready and valid outputs are forced low during reset, including the first
  // reset cycle, in which the flops still hold their previous values.
  assign o_axil_awready = awready_r && i_rst_n;
  assign o_axil_wready  = wready_r && i_rst_n;
  assign o_axil_arready = arready_r && i_rst_n;
  assign o_axil_bvalid  = bvalid_r && i_rst_n;
  assign o_axil_bresp   = bresp_r;
  assign o_axil_rvalid  = rvalid_r && i_rst_n;
  assign o_axil_rresp   = rresp_r;
  assign o_axil_rdata   = rdata_r;

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  assign wr_win         = aw_addr_r[AXIL_ADDR_W-1:WIN_LSB];
  assign wr_gdec        = decode(aw_addr_r[OFS_W-1:WORD_LSB]);
  assign wr_strb_ok     = (w_strb_r == '1);

  // Registers are whole words, so an address that is not word aligned names
  // no register.
  assign wr_unaligned   = aw_addr_r[WORD_LSB-1:0] != '0;

  always_comb begin
    wr_err     = 1'b1;
    wr_glob_ok = 1'b0;
    site_wr_en = '0;
    if (wr_win == '0) begin
      wr_err     = !wr_strb_ok || wr_gdec.sel == GR_NONE || wr_unaligned;
      wr_glob_ok = wr_apply && !wr_err;
    end
    for (int s = 0; s < NUM_SITES; s++) begin
      if (wr_win == WIN_W'(s + 1)) begin
        if (wr_stat) begin
          wr_err = !wr_strb_ok || wr_unaligned || i_site_abort[s];
        end else begin
          wr_err        = !wr_strb_ok || site_wr_err[s] || wr_unaligned;
          site_wr_en[s] = wr_apply && wr_strb_ok && !wr_unaligned;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics window
  // ---------------------------------------------------------------------------
  // The statistics block answers one cycle after its read request, so a read
  // of it is held one cycle longer. The request follows the held address in
  // every cycle, and the data of the second held cycle is taken.
  assign wr_stat = aw_addr_r[OFS_W-1] && (32'(aw_addr_r[OFS_W-2:STAT_CTX_LSB]) < CTX_PER_SITE);
  assign rd_stat = ar_addr_r[OFS_W-1] && (32'(ar_addr_r[OFS_W-2:STAT_CTX_LSB]) < CTX_PER_SITE)
      && (rd_win != '0) && (32'(rd_win) <= NUM_SITES);

  assign o_stat_rd_valid = ar_held_r && rd_stat;
  assign o_stat_rd_ctx = CTX_W'(32'(rd_win - 1'b1) * CTX_PER_SITE + 32'(ar_addr_r[OFS_W-2:STAT_CTX_LSB]));
  assign o_stat_rd_word = ar_addr_r[WORD_LSB+:STAT_WORD_W];

  // ---------------------------------------------------------------------------
  // Global registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r      <= 1'b0;
      cycle_lo_r    <= '0;
      cycle_hi_r    <= '0;
      cycle_carry_r <= 1'b0;
      cycle_latch_r <= '0;
      for (int s = 0; s < NUM_SITES; s++) begin
        weight_r[s]     <= WEIGHT_RESET;
        weight_out_r[s] <= WEIGHT_RESET;
        reserve_r[s]    <= RESERVE_RESET;
        quota_r[s]      <= QUOTA_RESET;
      end
    end else begin
      // The high half uses a carry registered one cycle early to keep the
      // 64-bit increment off one path.
      cycle_lo_r    <= cycle_lo_r + 1'b1;
      cycle_hi_r    <= cycle_hi_r + HALF_W'(cycle_carry_r);
      cycle_carry_r <= (cycle_lo_r == HALF_W'({{(HALF_W - 1) {1'b1}}, 1'b0}));

      if (rd_go && rd_win == '0 && rd_gdec.sel == GR_CYCLE_LO) begin
        cycle_latch_r <= cycle_hi_r;
      end

      if (wr_glob_ok) begin
        case (wr_gdec.sel)
          GR_CTRL:    enable_r <= w_data_r[0];
          GR_WEIGHT: begin
            weight_r[wr_gdec.site] <= w_data_r[WEIGHT_W-1:0];
            weight_out_r[wr_gdec.site] <= (w_data_r[WEIGHT_W-1:0] == '0) ?
                WEIGHT_W'(1) : w_data_r[WEIGHT_W-1:0];
          end
          GR_RESERVE: reserve_r[wr_gdec.site] <= w_data_r[SEG_CNT_W-1:0];
          GR_QUOTA:   quota_r[wr_gdec.site] <= w_data_r[SEG_CNT_W-1:0];
          default:    ;
        endcase
      end
    end
  end

  assign o_global_enable = enable_r;
  assign o_cycle         = {cycle_hi_r, cycle_lo_r};

  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      o_weight[s]  = weight_out_r[s];
      o_reserve[s] = reserve_r[s];
      o_quota[s]   = quota_r[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Read decode
  // ---------------------------------------------------------------------------
  assign rd_win = ar_addr_r[AXIL_ADDR_W-1:WIN_LSB];
  assign rd_gdec = decode(ar_addr_r[OFS_W-1:WORD_LSB]);
  assign rd_unaligned = ar_addr_r[WORD_LSB-1:0] != '0;

  always_comb begin
    glob_rd_data = '0;
    case (rd_gdec.sel)
      GR_ID:       glob_rd_data = ID_VALUE;
      GR_BUILD:    glob_rd_data = BUILD_VALUE;
      GR_CTRL:     glob_rd_data[0] = enable_r;
      GR_FAULT:    glob_rd_data[NUM_SITES-1:0] = site_fault;
      GR_CYCLE_LO: glob_rd_data = cycle_lo_r;
      GR_CYCLE_HI: glob_rd_data = cycle_latch_r;
      GR_SEG_FREE: glob_rd_data[SEG_CNT_W-1:0] = i_seg_free;
      GR_WEIGHT:   glob_rd_data[WEIGHT_W-1:0] = weight_r[rd_gdec.site];
      GR_RESERVE:  glob_rd_data[SEG_CNT_W-1:0] = reserve_r[rd_gdec.site];
      GR_QUOTA:    glob_rd_data[SEG_CNT_W-1:0] = quota_r[rd_gdec.site];
      GR_SEG_USED: glob_rd_data[SEG_CNT_W-1:0] = i_seg_used[rd_gdec.site];
      default:     glob_rd_data = '0;
    endcase
  end

  always_comb begin
    rd_err  = 1'b1;
    rd_data = '0;
    if (rd_win == '0) begin
      rd_err  = rd_gdec.sel == GR_NONE || rd_unaligned;
      rd_data = glob_rd_data;
    end
    for (int s = 0; s < NUM_SITES; s++) begin
      if (rd_win == WIN_W'(s + 1)) begin
        if (rd_stat) begin
          rd_err  = rd_unaligned || i_site_abort[s];
          rd_data = i_stat_rd_data;
        end else begin
          rd_err  = site_rd_err[s] || rd_unaligned;
          rd_data = site_rd_data[s];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Site windows
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < NUM_SITES; s++) begin : g_site
    ctx_cfg_t site_ctx_cfg[CTX_PER_SITE];
    logic [OVERRUN_W-1:0] site_overrun[CTX_PER_SITE];

    for (genvar c = 0; c < CTX_PER_SITE; c++) begin : g_ctx
      assign o_ctx_cfg[s*CTX_PER_SITE+c] = site_ctx_cfg[c];
      assign site_overrun[c]             = i_ctx_overrun[s*CTX_PER_SITE+c];
    end

    saw_regs_site u_site (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_wr_en        (site_wr_en[s]),
        .i_wr_word      (aw_addr_r[OFS_W-1:WORD_LSB]),
        .i_wr_data      (w_data_r),
        .o_wr_err       (site_wr_err[s]),
        .i_rd_word      (ar_addr_r[OFS_W-1:WORD_LSB]),
        .o_rd_data      (site_rd_data[s]),
        .o_rd_err       (site_rd_err[s]),
        .o_swap_fire    (swap_fire[s]),
        .o_swap_lctx    (swap_lctx[s]),
        .o_swap_old_base(swap_old[s]),
        .o_site_enable  (o_site_enable[s]),
        .o_reset_req    (o_reset_req[s]),
        .o_restart_req  (o_restart_req[s]),
        .i_site_abort   (i_site_abort[s]),
        .i_site_halted  (i_site_halted[s]),
        .i_site_halt    (i_site_halt[s]),
        .i_site_restore (i_site_restore[s]),
        .i_err_set      (i_err_set[s]),
        .o_fault        (site_fault[s]),
        .o_irq          (o_irq[s]),
        .o_dq_base      (o_dq_base[s]),
        .o_dq_size      (o_dq_size[s]),
        .o_dq_prod      (o_dq_prod[s]),
        .i_dq_cons      (i_dq_cons[s]),
        .o_cq_base      (o_cq_base[s]),
        .o_cq_size      (o_cq_size[s]),
        .o_cq_cons      (o_cq_cons[s]),
        .i_cq_prod      (i_cq_prod[s]),
        .i_cpl_posted   (i_cpl_posted[s]),
        .o_cap_cfg      (o_cap_cfg[s]),
        .i_cap_cnt      (i_cap_cnt[s]),
        .o_ctx_cfg      (site_ctx_cfg),
        .i_swap_pending (i_swap_pending[s*CTX_PER_SITE+:CTX_PER_SITE]),
        .i_ctx_active   (i_ctx_active[s*CTX_PER_SITE+:CTX_PER_SITE]),
        .i_ctx_pending  (i_ctx_pending[s*CTX_PER_SITE+:CTX_PER_SITE]),
        .i_ctx_overrun  (site_overrun)
    );
  end

  // ---------------------------------------------------------------------------
  // Template swap strobe
  // ---------------------------------------------------------------------------
  always_comb begin
    swap_any     = 1'b0;
    swap_ctx_nxt = '0;
    swap_old_nxt = '0;
    for (int s = 0; s < NUM_SITES; s++) begin
      if (swap_fire[s]) begin
        swap_any     = 1'b1;
        swap_ctx_nxt = CTX_W'((s << CTX_SHIFT) | int'(swap_lctx[s]));
        swap_old_nxt = swap_old[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swap_valid_r <= 1'b0;
      swap_ctx_r   <= '0;
      swap_old_r   <= '0;
    end else begin
      swap_valid_r <= swap_any;
      if (swap_any) begin
        swap_ctx_r <= swap_ctx_nxt;
        swap_old_r <= swap_old_nxt;
      end
    end
  end

  assign o_swap_valid    = swap_valid_r;
  assign o_swap_ctx      = swap_ctx_r;
  assign o_swap_old_base = swap_old_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ready_low_in_reset :
  assert property (@(posedge i_clk)
                   !i_rst_n |-> !o_axil_awready && !o_axil_wready && !o_axil_arready
                   && !o_axil_bvalid && !o_axil_rvalid);

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid
                   && $stable(
      o_axil_rresp
  ) && $stable(
      o_axil_rdata
  ));

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_held_r |-> !bvalid_r);

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_held_r |-> !rvalid_r);

  a_one_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(swap_fire));

  a_swap_on_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_any |-> wr_apply && !wr_err);
`endif

endmodule
