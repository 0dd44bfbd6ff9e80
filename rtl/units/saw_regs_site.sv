// =============================================================================
// saw_regs_site.sv : register window of one site
// =============================================================================

module saw_regs_site
  import saw_pkg::*;
#(
    localparam int unsigned RING_W = 16,
    localparam int unsigned WORD_W = 10
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic                   i_wr_en,
    input  logic [     WORD_W-1:0] i_wr_word,
    input  logic [AXIL_DATA_W-1:0] i_wr_data,
    output logic                   o_wr_err,
    input  logic [     WORD_W-1:0] i_rd_word,
    output logic [AXIL_DATA_W-1:0] o_rd_data,
    output logic                   o_rd_err,

    // Template swap
    output logic                    o_swap_fire,
    output logic       [LCTX_W-1:0] o_swap_lctx,
    output line_addr_t              o_swap_old_base,

    // Site control
    output logic               o_site_enable,
    output logic               o_reset_req,
    output logic               o_restart_req,
    input  logic               i_site_abort,
    input  logic               i_site_halted,
    input  logic               i_site_halt,
    input  logic               i_site_restore,
    input  logic [CAUSE_W-1:0] i_err_set,
    output logic               o_fault,
    output logic               o_irq,

    // Rings
    output addr_t              o_dq_base,
    output logic  [RING_W-1:0] o_dq_size,
    output logic  [RING_W-1:0] o_dq_prod,
    input  logic  [RING_W-1:0] i_dq_cons,
    output addr_t              o_cq_base,
    output logic  [RING_W-1:0] o_cq_size,
    output logic  [RING_W-1:0] o_cq_cons,
    input  logic  [RING_W-1:0] i_cq_prod,
    input  logic               i_cpl_posted,

    // Capture
    output cap_cfg_t o_cap_cfg,
    input  cap_cnt_t i_cap_cnt,

    // Contexts
    output ctx_cfg_t                    o_ctx_cfg     [CTX_PER_SITE],
    input  logic     [CTX_PER_SITE-1:0] i_swap_pending,
    input  logic     [CTX_PER_SITE-1:0] i_ctx_active,
    input  logic     [CTX_PER_SITE-1:0] i_ctx_pending,
    input  logic     [   OVERRUN_W-1:0] i_ctx_overrun [CTX_PER_SITE]
);

  // ---------------------------------------------------------------------------
  // Layout
  // ---------------------------------------------------------------------------
  localparam int unsigned OFS_W = 12;
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned BLK_LSB = 5;
  localparam int unsigned BLK_W = OFS_W - BLK_LSB;
  localparam int unsigned CTX_BLK0 = 8;
  localparam int unsigned RING_LSB = $clog2(REC_BYTES);
  localparam int unsigned RING_LO_W = 32 - RING_LSB;
  localparam int unsigned TMPL_LSB = $clog2(TC_LINE_B);
  localparam int unsigned TMPL_LO_W = 32 - TMPL_LSB;
  localparam int unsigned ADDR_HI_W = AXI_ADDR_W - 32;
  localparam int unsigned IRQ_W = 2;
  localparam int unsigned THRESHOLD_W = 27;
  localparam int unsigned HOLDOFF_W = 16;
  localparam int unsigned PRE_W = 7;
  localparam int unsigned SWAP_GUARD = 3;
  localparam int unsigned GUARD_W = 2;

  localparam logic [OFS_W-1:0] OFS_SITE_CTRL = 12'h000;
  localparam logic [OFS_W-1:0] OFS_SITE_STATUS = 12'h004;
  localparam logic [OFS_W-1:0] OFS_IRQ_STATUS = 12'h008;
  localparam logic [OFS_W-1:0] OFS_IRQ_ENABLE = 12'h00C;
  localparam logic [OFS_W-1:0] OFS_ERR_CAUSE = 12'h010;
  localparam logic [OFS_W-1:0] OFS_DQ_BASE_LO = 12'h020;
  localparam logic [OFS_W-1:0] OFS_DQ_BASE_HI = 12'h024;
  localparam logic [OFS_W-1:0] OFS_DQ_SIZE = 12'h028;
  localparam logic [OFS_W-1:0] OFS_DQ_PROD = 12'h02C;
  localparam logic [OFS_W-1:0] OFS_DQ_CONS = 12'h030;
  localparam logic [OFS_W-1:0] OFS_CQ_BASE_LO = 12'h040;
  localparam logic [OFS_W-1:0] OFS_CQ_BASE_HI = 12'h044;
  localparam logic [OFS_W-1:0] OFS_CQ_SIZE = 12'h048;
  localparam logic [OFS_W-1:0] OFS_CQ_PROD = 12'h04C;
  localparam logic [OFS_W-1:0] OFS_CQ_CONS = 12'h050;
  localparam logic [OFS_W-1:0] OFS_CAP_CTRL = 12'h080;
  localparam logic [OFS_W-1:0] OFS_CAP_THRESHOLD = 12'h084;
  localparam logic [OFS_W-1:0] OFS_CAP_HOLDOFF = 12'h088;
  localparam logic [OFS_W-1:0] OFS_CAP_PRE = 12'h08C;
  localparam logic [OFS_W-1:0] OFS_CAP_TRIGGERS = 12'h090;
  localparam logic [OFS_W-1:0] OFS_CAP_DROP_NOSEG = 12'h094;
  localparam logic [OFS_W-1:0] OFS_CAP_DROP_DRAIN = 12'h098;
  localparam logic [OFS_W-1:0] OFS_CAP_COMMITTED = 12'h09C;

  // Fields
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_RESET = 1;
  localparam int unsigned CAP_ENABLE = 0;
  localparam int unsigned STATUS_IN_RESET = 0;
  localparam int unsigned STATUS_HALTED = 1;
  localparam int unsigned STATUS_ERROR = 2;
  localparam int unsigned IRQ_CPL = 0;
  localparam int unsigned IRQ_ERR = 1;
  localparam int unsigned CFG_MODE = 0;
  localparam int unsigned CFG_SPAN_LSB = 8;
  localparam int unsigned CTX_SWAP_PENDING = 0;
  localparam int unsigned CTX_JOB_ACTIVE = 1;
  localparam int unsigned CTX_JOB_PENDING = 2;
  localparam int unsigned CTX_GEN_LSB = 8;

  // Reset values
  localparam logic [THRESHOLD_W-1:0] THRESHOLD_RESET = '1;
  localparam logic [HOLDOFF_W-1:0] HOLDOFF_RESET = HOLDOFF_W'(WIN_LEN);
  localparam logic [PRE_W-1:0] PRE_RESET = PRE_W'(WIN_LEN / 2);
  localparam rho_t SIDE_MAX_RESET = rho_t'(1 << (RHO_W - 1));

  typedef enum logic [4:0] {
    SR_NONE,
    SR_SITE_CTRL,
    SR_SITE_STATUS,
    SR_IRQ_STATUS,
    SR_IRQ_ENABLE,
    SR_ERR_CAUSE,
    SR_DQ_BASE_LO,
    SR_DQ_BASE_HI,
    SR_DQ_SIZE,
    SR_DQ_PROD,
    SR_DQ_CONS,
    SR_CQ_BASE_LO,
    SR_CQ_BASE_HI,
    SR_CQ_SIZE,
    SR_CQ_PROD,
    SR_CQ_CONS,
    SR_CAP_CTRL,
    SR_CAP_THRESHOLD,
    SR_CAP_HOLDOFF,
    SR_CAP_PRE,
    SR_CAP_TRIGGERS,
    SR_CAP_DROP_NOSEG,
    SR_CAP_DROP_DRAIN,
    SR_CAP_COMMITTED,
    SR_TMPL_BASE_LO,
    SR_TMPL_BASE_HI,
    SR_CTX_CFG,
    SR_MAIN_MIN,
    SR_SIDE_MAX,
    SR_CTX_STATUS,
    SR_CTX_OVERRUN
  } site_reg_e;

  typedef struct packed {
    site_reg_e         sel;
    logic [LCTX_W-1:0] lctx;
  } site_dec_t;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  function automatic site_dec_t decode(input logic [WORD_W-1:0] word);
    logic      [OFS_W-1:0] ofs;
    logic      [BLK_W-1:0] blk;
    logic      [BLK_W-1:0] rel;
    site_dec_t             dec;
    ofs      = {word, WORD_LSB'(0)};
    blk      = ofs[OFS_W-1:BLK_LSB];
    rel      = blk - BLK_W'(CTX_BLK0);
    dec.sel  = SR_NONE;
    dec.lctx = LCTX_W'(rel);
    if (blk >= BLK_W'(CTX_BLK0) && rel < BLK_W'(CTX_PER_SITE)) begin
      case (ofs[BLK_LSB-1:WORD_LSB])
        3'd0:    dec.sel = SR_TMPL_BASE_LO;
        3'd1:    dec.sel = SR_TMPL_BASE_HI;
        3'd2:    dec.sel = SR_CTX_CFG;
        3'd3:    dec.sel = SR_MAIN_MIN;
        3'd4:    dec.sel = SR_SIDE_MAX;
        3'd5:    dec.sel = SR_CTX_STATUS;
        3'd6:    dec.sel = SR_CTX_OVERRUN;
        default: dec.sel = SR_NONE;
      endcase
    end else begin
      case (ofs)
        OFS_SITE_CTRL:      dec.sel = SR_SITE_CTRL;
        OFS_SITE_STATUS:    dec.sel = SR_SITE_STATUS;
        OFS_IRQ_STATUS:     dec.sel = SR_IRQ_STATUS;
        OFS_IRQ_ENABLE:     dec.sel = SR_IRQ_ENABLE;
        OFS_ERR_CAUSE:      dec.sel = SR_ERR_CAUSE;
        OFS_DQ_BASE_LO:     dec.sel = SR_DQ_BASE_LO;
        OFS_DQ_BASE_HI:     dec.sel = SR_DQ_BASE_HI;
        OFS_DQ_SIZE:        dec.sel = SR_DQ_SIZE;
        OFS_DQ_PROD:        dec.sel = SR_DQ_PROD;
        OFS_DQ_CONS:        dec.sel = SR_DQ_CONS;
        OFS_CQ_BASE_LO:     dec.sel = SR_CQ_BASE_LO;
        OFS_CQ_BASE_HI:     dec.sel = SR_CQ_BASE_HI;
        OFS_CQ_SIZE:        dec.sel = SR_CQ_SIZE;
        OFS_CQ_PROD:        dec.sel = SR_CQ_PROD;
        OFS_CQ_CONS:        dec.sel = SR_CQ_CONS;
        OFS_CAP_CTRL:       dec.sel = SR_CAP_CTRL;
        OFS_CAP_THRESHOLD:  dec.sel = SR_CAP_THRESHOLD;
        OFS_CAP_HOLDOFF:    dec.sel = SR_CAP_HOLDOFF;
        OFS_CAP_PRE:        dec.sel = SR_CAP_PRE;
        OFS_CAP_TRIGGERS:   dec.sel = SR_CAP_TRIGGERS;
        OFS_CAP_DROP_NOSEG: dec.sel = SR_CAP_DROP_NOSEG;
        OFS_CAP_DROP_DRAIN: dec.sel = SR_CAP_DROP_DRAIN;
        OFS_CAP_COMMITTED:  dec.sel = SR_CAP_COMMITTED;
        default:            dec.sel = SR_NONE;
      endcase
    end
    return dec;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                          enable_r;
  logic                          enable_nxt;
  logic                          reset_req_r;
  logic                          reset_req_nxt;
  logic       [       IRQ_W-1:0] irq_status_r;
  logic       [       IRQ_W-1:0] irq_status_nxt;
  logic       [       IRQ_W-1:0] irq_enable_r;
  logic       [       IRQ_W-1:0] irq_enable_nxt;
  logic                          irq_r;
  logic       [     CAUSE_W-1:0] err_cause_r;
  logic       [     CAUSE_W-1:0] err_cause_nxt;

  logic       [   RING_LO_W-1:0] dq_base_lo_r;
  logic       [   RING_LO_W-1:0] dq_base_lo_nxt;
  logic       [   ADDR_HI_W-1:0] dq_base_hi_r;
  logic       [   ADDR_HI_W-1:0] dq_base_hi_nxt;
  logic       [      RING_W-1:0] dq_size_r;
  logic       [      RING_W-1:0] dq_size_nxt;
  logic       [      RING_W-1:0] dq_prod_r;
  logic       [      RING_W-1:0] dq_prod_nxt;
  logic       [   RING_LO_W-1:0] cq_base_lo_r;
  logic       [   RING_LO_W-1:0] cq_base_lo_nxt;
  logic       [   ADDR_HI_W-1:0] cq_base_hi_r;
  logic       [   ADDR_HI_W-1:0] cq_base_hi_nxt;
  logic       [      RING_W-1:0] cq_size_r;
  logic       [      RING_W-1:0] cq_size_nxt;
  logic       [      RING_W-1:0] cq_cons_r;
  logic       [      RING_W-1:0] cq_cons_nxt;
  logic                          cq_locked_r;
  logic                          cq_locked_nxt;

  logic                          cap_enable_r;
  logic                          cap_enable_nxt;
  logic                          cap_on_r;
  logic       [ THRESHOLD_W-1:0] cap_threshold_r;
  logic       [ THRESHOLD_W-1:0] cap_threshold_nxt;
  logic       [   HOLDOFF_W-1:0] cap_holdoff_r;
  logic       [   HOLDOFF_W-1:0] cap_holdoff_nxt;
  logic       [       PRE_W-1:0] cap_pre_r;
  logic       [       PRE_W-1:0] cap_pre_nxt;

  line_addr_t                    tmpl_base_r       [CTX_PER_SITE];
  line_addr_t                    tmpl_base_nxt     [CTX_PER_SITE];
  logic       [   ADDR_HI_W-1:0] tmpl_hi_r         [CTX_PER_SITE];
  logic       [   ADDR_HI_W-1:0] tmpl_hi_nxt       [CTX_PER_SITE];
  gen_t                          gen_r             [CTX_PER_SITE];
  gen_t                          gen_nxt           [CTX_PER_SITE];
  mode_e                         mode_r            [CTX_PER_SITE];
  mode_e                         mode_nxt          [CTX_PER_SITE];
  logic       [      SPAN_W-1:0] span_r            [CTX_PER_SITE];
  logic       [      SPAN_W-1:0] span_nxt          [CTX_PER_SITE];
  rho_t                          main_min_r        [CTX_PER_SITE];
  rho_t                          main_min_nxt      [CTX_PER_SITE];
  rho_t                          side_max_r        [CTX_PER_SITE];
  rho_t                          side_max_nxt      [CTX_PER_SITE];
  logic       [     GUARD_W-1:0] guard_r           [CTX_PER_SITE];
  logic       [     GUARD_W-1:0] guard_nxt         [CTX_PER_SITE];
  logic       [CTX_PER_SITE-1:0] swap_busy;

  site_dec_t                     wr_dec;
  site_dec_t                     rd_dec;
  logic                          wr_ok;
  logic       [ AXIL_DATA_W-1:0] wdata;
  logic                          ctrl_wr;
  logic                          reset_wr;
  logic                          site_clear;
  logic                          cq_geometry_wr;
  logic       [      RING_W-1:0] cons_new;
  logic                          cons_from_old;
  logic                          cons_to_prod;
  logic                          cons_ok;

  // ---------------------------------------------------------------------------
  // Access checks
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < CTX_PER_SITE; c++) begin
      swap_busy[c] = i_swap_pending[c] || (guard_r[c] != '0);
    end
  end

  assign wr_dec = decode(i_wr_word);
  assign rd_dec = decode(i_rd_word);
  assign wdata = i_wr_data;

  // The completion ring geometry is fixed from the first ENABLE until a
  // reset. Clearing ENABLE alone leaves accepted jobs, a fetched descriptor
  // and reserved entries behind, whose room a new geometry would not hold.
  assign cq_geometry_wr = (wr_dec.sel == SR_CQ_BASE_LO) || (wr_dec.sel == SR_CQ_BASE_HI)
      || (wr_dec.sel == SR_CQ_SIZE);

  // CQ_CONS may only move forward over posted records, up to CQ_PROD
  assign cons_new = wdata[RING_W-1:0];
  assign cons_from_old = cons_new >= cq_cons_r;
  assign cons_to_prod = cons_new <= i_cq_prod;
  assign cons_ok = (cons_new < cq_size_r)
      && ((i_cq_prod >= cq_cons_r) ? (cons_from_old && cons_to_prod) :
                                     (cons_from_old || cons_to_prod));

  // Only SITE_CTRL stays reachable while the site is being reset or aborted
  assign o_wr_err = (wr_dec.sel == SR_NONE)
      || (i_site_abort && wr_dec.sel != SR_SITE_CTRL)
      || (wr_dec.sel == SR_TMPL_BASE_LO && swap_busy[wr_dec.lctx])
      || (cq_geometry_wr && cq_locked_r)
      || (wr_dec.sel == SR_CQ_CONS && !cons_ok);
  assign o_rd_err = (rd_dec.sel == SR_NONE) || (i_site_abort && rd_dec.sel != SR_SITE_CTRL);

  // SITE_CTRL is never refused, so its write is decoded without the error
  // checks. The reset request then comes from registers of this unit alone,
  // which keeps the halt and restore answer of saw_fault within one cycle.
  assign wr_ok = i_wr_en && !o_wr_err;
  assign ctrl_wr = i_wr_en && wr_dec.sel == SR_SITE_CTRL;
  assign reset_wr = ctrl_wr && wdata[CTRL_RESET];

  // A finished site reset returns every register of the window to its reset
  // value through the same path as the global reset.
  assign site_clear = i_site_restore;

  // ---------------------------------------------------------------------------
  // Site control
  // ---------------------------------------------------------------------------
  // The fault sequencer runs resets and aborts. ENABLE is cleared when it
  // halts the site, and a write of ENABLE restarts a halted site.
  always_comb begin
    enable_nxt    = enable_r;
    reset_req_nxt = reset_req_r;
    o_restart_req = 1'b0;

    if (reset_wr) begin
      reset_req_nxt = 1'b1;
    end else if (ctrl_wr && !i_site_abort) begin
      enable_nxt    = wdata[CTRL_ENABLE];
      o_restart_req = wdata[CTRL_ENABLE];
    end

    if (i_site_halt) begin
      enable_nxt = 1'b0;
    end

    cq_locked_nxt = cq_locked_r || enable_nxt;
  end

  assign o_reset_req = reset_wr;

  // ---------------------------------------------------------------------------
  // Interrupts, errors, rings and capture
  // ---------------------------------------------------------------------------
  always_comb begin
    irq_status_nxt    = irq_status_r;
    irq_enable_nxt    = irq_enable_r;
    err_cause_nxt     = err_cause_r;
    dq_base_lo_nxt    = dq_base_lo_r;
    dq_base_hi_nxt    = dq_base_hi_r;
    dq_size_nxt       = dq_size_r;
    dq_prod_nxt       = dq_prod_r;
    cq_base_lo_nxt    = cq_base_lo_r;
    cq_base_hi_nxt    = cq_base_hi_r;
    cq_size_nxt       = cq_size_r;
    cq_cons_nxt       = cq_cons_r;
    cap_enable_nxt    = cap_enable_r;
    cap_threshold_nxt = cap_threshold_r;
    cap_holdoff_nxt   = cap_holdoff_r;
    cap_pre_nxt       = cap_pre_r;

    if (wr_ok) begin
      case (wr_dec.sel)
        SR_IRQ_STATUS:    irq_status_nxt = irq_status_r & ~wdata[IRQ_W-1:0];
        SR_IRQ_ENABLE:    irq_enable_nxt = wdata[IRQ_W-1:0];
        SR_ERR_CAUSE:     err_cause_nxt = err_cause_r & ~wdata[CAUSE_W-1:0];
        SR_DQ_BASE_LO:    dq_base_lo_nxt = wdata[31:RING_LSB];
        SR_DQ_BASE_HI:    dq_base_hi_nxt = wdata[ADDR_HI_W-1:0];
        SR_DQ_SIZE:       dq_size_nxt = wdata[RING_W-1:0];
        SR_DQ_PROD:       dq_prod_nxt = wdata[RING_W-1:0];
        SR_CQ_BASE_LO:    cq_base_lo_nxt = wdata[31:RING_LSB];
        SR_CQ_BASE_HI:    cq_base_hi_nxt = wdata[ADDR_HI_W-1:0];
        SR_CQ_SIZE:       cq_size_nxt = wdata[RING_W-1:0];
        SR_CQ_CONS:       cq_cons_nxt = wdata[RING_W-1:0];
        SR_CAP_CTRL:      cap_enable_nxt = wdata[CAP_ENABLE];
        SR_CAP_THRESHOLD: cap_threshold_nxt = wdata[THRESHOLD_W-1:0];
        SR_CAP_HOLDOFF:   cap_holdoff_nxt = wdata[HOLDOFF_W-1:0];
        SR_CAP_PRE:       cap_pre_nxt = wdata[PRE_W-1:0];
        default:          ;
      endcase
    end

    // Hardware sets win over a clear in the same cycle
    err_cause_nxt = err_cause_nxt | i_err_set;
    if (i_cpl_posted) begin
      irq_status_nxt[IRQ_CPL] = 1'b1;
    end
    if (i_err_set != '0) begin
      irq_status_nxt[IRQ_ERR] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Context registers
  // ---------------------------------------------------------------------------
  always_comb begin
    o_swap_fire     = 1'b0;
    o_swap_lctx     = wr_dec.lctx;
    o_swap_old_base = tmpl_base_r[0];
    for (int c = 0; c < CTX_PER_SITE; c++) begin
      tmpl_base_nxt[c] = tmpl_base_r[c];
      tmpl_hi_nxt[c]   = tmpl_hi_r[c];
      gen_nxt[c]       = gen_r[c];
      mode_nxt[c]      = mode_r[c];
      span_nxt[c]      = span_r[c];
      main_min_nxt[c]  = main_min_r[c];
      side_max_nxt[c]  = side_max_r[c];
      guard_nxt[c]     = (guard_r[c] != '0) ? guard_r[c] - 1'b1 : '0;

      if (wr_ok && wr_dec.lctx == LCTX_W'(c)) begin
        case (wr_dec.sel)
          SR_TMPL_BASE_LO: begin
            tmpl_base_nxt[c] = {tmpl_hi_r[c], wdata[31:TMPL_LSB]};
            gen_nxt[c]       = gen_r[c] + 1'b1;
            guard_nxt[c]     = GUARD_W'(SWAP_GUARD);
            o_swap_fire      = 1'b1;
            o_swap_old_base  = tmpl_base_r[c];
          end
          SR_TMPL_BASE_HI: tmpl_hi_nxt[c] = wdata[ADDR_HI_W-1:0];
          SR_CTX_CFG: begin
            mode_nxt[c] = mode_e'(wdata[CFG_MODE]);
            span_nxt[c] = wdata[CFG_SPAN_LSB+:SPAN_W];
          end
          SR_MAIN_MIN:     main_min_nxt[c] = wdata[RHO_W-1:0];
          SR_SIDE_MAX:     side_max_nxt[c] = wdata[RHO_W-1:0];
          default:         ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || site_clear) begin
      enable_r        <= 1'b0;
      reset_req_r     <= 1'b0;
      irq_status_r    <= '0;
      irq_enable_r    <= '0;
      irq_r           <= 1'b0;
      err_cause_r     <= '0;
      dq_base_lo_r    <= '0;
      dq_base_hi_r    <= '0;
      dq_size_r       <= '0;
      dq_prod_r       <= '0;
      cq_base_lo_r    <= '0;
      cq_base_hi_r    <= '0;
      cq_size_r       <= '0;
      cq_cons_r       <= '0;
      cq_locked_r     <= 1'b0;
      cap_enable_r    <= 1'b0;
      cap_on_r        <= 1'b0;
      cap_threshold_r <= THRESHOLD_RESET;
      cap_holdoff_r   <= HOLDOFF_RESET;
      cap_pre_r       <= PRE_RESET;
    end else begin
      enable_r        <= enable_nxt;
      reset_req_r     <= reset_req_nxt;
      irq_status_r    <= irq_status_nxt;
      irq_enable_r    <= irq_enable_nxt;
      irq_r           <= |(irq_status_nxt & irq_enable_nxt);
      err_cause_r     <= err_cause_nxt;
      dq_base_lo_r    <= dq_base_lo_nxt;
      dq_base_hi_r    <= dq_base_hi_nxt;
      dq_size_r       <= dq_size_nxt;
      dq_prod_r       <= dq_prod_nxt;
      cq_base_lo_r    <= cq_base_lo_nxt;
      cq_base_hi_r    <= cq_base_hi_nxt;
      cq_size_r       <= cq_size_nxt;
      cq_cons_r       <= cq_cons_nxt;
      cq_locked_r     <= cq_locked_nxt;
      cap_enable_r    <= cap_enable_nxt;
      cap_on_r        <= cap_enable_nxt && enable_nxt && !i_site_abort && !reset_wr;
      cap_threshold_r <= cap_threshold_nxt;
      cap_holdoff_r   <= cap_holdoff_nxt;
      cap_pre_r       <= cap_pre_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CTX_PER_SITE; c++) begin
      if (!i_rst_n || site_clear) begin
        tmpl_base_r[c] <= '0;
        tmpl_hi_r[c]   <= '0;
        gen_r[c]       <= '0;
        mode_r[c]      <= MODE_EXHAUSTIVE;
        span_r[c]      <= '0;
        main_min_r[c]  <= '0;
        side_max_r[c]  <= SIDE_MAX_RESET;
        guard_r[c]     <= '0;
      end else begin
        tmpl_base_r[c] <= tmpl_base_nxt[c];
        tmpl_hi_r[c]   <= tmpl_hi_nxt[c];
        gen_r[c]       <= gen_nxt[c];
        mode_r[c]      <= mode_nxt[c];
        span_r[c]      <= span_nxt[c];
        main_min_r[c]  <= main_min_nxt[c];
        side_max_r[c]  <= side_max_nxt[c];
        guard_r[c]     <= guard_nxt[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [LCTX_W-1:0] c;
    c         = rd_dec.lctx;
    o_rd_data = '0;
    case (rd_dec.sel)
      SR_SITE_CTRL: begin
        o_rd_data[CTRL_ENABLE] = enable_r;
        o_rd_data[CTRL_RESET]  = reset_req_r;
      end
      SR_SITE_STATUS: begin
        o_rd_data[STATUS_IN_RESET] = i_site_abort;
        o_rd_data[STATUS_HALTED]   = i_site_halted;
        o_rd_data[STATUS_ERROR]    = o_fault;
      end
      SR_IRQ_STATUS:     o_rd_data[IRQ_W-1:0] = irq_status_r;
      SR_IRQ_ENABLE:     o_rd_data[IRQ_W-1:0] = irq_enable_r;
      SR_ERR_CAUSE:      o_rd_data[CAUSE_W-1:0] = err_cause_r;
      SR_DQ_BASE_LO:     o_rd_data[31:RING_LSB] = dq_base_lo_r;
      SR_DQ_BASE_HI:     o_rd_data[ADDR_HI_W-1:0] = dq_base_hi_r;
      SR_DQ_SIZE:        o_rd_data[RING_W-1:0] = dq_size_r;
      SR_DQ_PROD:        o_rd_data[RING_W-1:0] = dq_prod_r;
      SR_DQ_CONS:        o_rd_data[RING_W-1:0] = i_dq_cons;
      SR_CQ_BASE_LO:     o_rd_data[31:RING_LSB] = cq_base_lo_r;
      SR_CQ_BASE_HI:     o_rd_data[ADDR_HI_W-1:0] = cq_base_hi_r;
      SR_CQ_SIZE:        o_rd_data[RING_W-1:0] = cq_size_r;
      SR_CQ_PROD:        o_rd_data[RING_W-1:0] = i_cq_prod;
      SR_CQ_CONS:        o_rd_data[RING_W-1:0] = cq_cons_r;
      SR_CAP_CTRL:       o_rd_data[CAP_ENABLE] = cap_enable_r;
      SR_CAP_THRESHOLD:  o_rd_data[THRESHOLD_W-1:0] = cap_threshold_r;
      SR_CAP_HOLDOFF:    o_rd_data[HOLDOFF_W-1:0] = cap_holdoff_r;
      SR_CAP_PRE:        o_rd_data[PRE_W-1:0] = cap_pre_r;
      SR_CAP_TRIGGERS:   o_rd_data = i_cap_cnt.triggers;
      SR_CAP_DROP_NOSEG: o_rd_data = i_cap_cnt.drop_noseg;
      SR_CAP_DROP_DRAIN: o_rd_data = i_cap_cnt.drop_drain;
      SR_CAP_COMMITTED:  o_rd_data = i_cap_cnt.committed;
      SR_TMPL_BASE_LO:   o_rd_data[31:TMPL_LSB] = tmpl_base_r[c][TMPL_LO_W-1:0];
      SR_TMPL_BASE_HI:   o_rd_data[ADDR_HI_W-1:0] = tmpl_hi_r[c];
      SR_CTX_CFG: begin
        o_rd_data[CFG_MODE]             = mode_r[c];
        o_rd_data[CFG_SPAN_LSB+:SPAN_W] = span_r[c];
      end
      SR_MAIN_MIN:       o_rd_data[RHO_W-1:0] = main_min_r[c];
      SR_SIDE_MAX:       o_rd_data[RHO_W-1:0] = side_max_r[c];
      SR_CTX_STATUS: begin
        o_rd_data[CTX_SWAP_PENDING]   = swap_busy[c];
        o_rd_data[CTX_JOB_ACTIVE]     = i_ctx_active[c];
        o_rd_data[CTX_JOB_PENDING]    = i_ctx_pending[c];
        o_rd_data[CTX_GEN_LSB+:GEN_W] = gen_r[c];
      end
      SR_CTX_OVERRUN:    o_rd_data[OVERRUN_W-1:0] = i_ctx_overrun[c];
      default:           o_rd_data = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_site_enable = enable_r;
  assign o_fault       = err_cause_r != '0;
  assign o_irq         = irq_r;

  assign o_dq_base     = {dq_base_hi_r, dq_base_lo_r, RING_LSB'(0)};
  assign o_dq_size     = dq_size_r;
  assign o_dq_prod     = dq_prod_r;
  assign o_cq_base     = {cq_base_hi_r, cq_base_lo_r, RING_LSB'(0)};
  assign o_cq_size     = cq_size_r;
  assign o_cq_cons     = cq_cons_r;

  always_comb begin
    o_cap_cfg           = '0;
    o_cap_cfg.enable    = cap_on_r;
    o_cap_cfg.threshold = 32'(cap_threshold_r);
    o_cap_cfg.holdoff   = cap_holdoff_r;
    o_cap_cfg.pre       = cap_pre_r;
  end

  always_comb begin
    for (int c = 0; c < CTX_PER_SITE; c++) begin
      o_ctx_cfg[c].tmpl_base = tmpl_base_r[c];
      o_ctx_cfg[c].gen       = gen_r[c];
      o_ctx_cfg[c].mode      = mode_r[c];
      o_ctx_cfg[c].span      = span_r[c];
      o_ctx_cfg[c].main_min  = main_min_r[c];
      o_ctx_cfg[c].side_max  = side_max_r[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_reset_req_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reset_req_r |-> i_site_abort);

  a_ctrl_never_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctrl_wr |-> wr_ok);

  a_no_write_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wr_ok && i_site_abort |-> wr_dec.sel == SR_SITE_CTRL);

  a_swap_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_swap_fire |-> !swap_busy[wr_dec.lctx]);

  a_halted_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_site_halted |-> !enable_r);

  a_enable_locks_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enable_r |-> cq_locked_r);

  a_ring_geometry_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cq_locked_r && !site_clear |=> $stable(
      cq_base_lo_r
  ) && $stable(
      cq_base_hi_r
  ) && $stable(
      cq_size_r
  ));

  a_cq_cons_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cq_cons_nxt != cq_cons_r |-> cq_cons_nxt < cq_size_r
                   && RING_W'(cq_cons_nxt - cq_cons_r) <= RING_W'(i_cq_prod - cq_cons_r));

  a_restore_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_site_restore || i_site_halt |-> i_site_abort);
`endif

endmodule
