/* =============================================================================
 * saw_regs.h : Sawyer-UWB register offsets and fields
 * ========================================================================== */

#ifndef SAW_REGS_H
#define SAW_REGS_H

/* -----------------------------------------------------------------------------
 * Windows
 * -------------------------------------------------------------------------- */
#define SAW_GLOBAL_BASE              0x0000u
#define SAW_SITE_BASE(s)             (0x1000u * ((s) + 1u))
#define SAW_WINDOW_SIZE              0x1000u

/* -----------------------------------------------------------------------------
 * Global window
 * -------------------------------------------------------------------------- */
#define SAW_ID                       0x000u
#define SAW_BUILD                    0x004u
#define SAW_CTRL                     0x008u
#define SAW_FAULT                    0x00Cu
#define SAW_CYCLE_LO                 0x010u
#define SAW_CYCLE_HI                 0x014u
#define SAW_SEG_FREE                 0x018u
#define SAW_WEIGHT(s)                (0x100u + 4u * (s))
#define SAW_RESERVE(s)               (0x140u + 4u * (s))
#define SAW_QUOTA(s)                 (0x180u + 4u * (s))
#define SAW_SEG_USED(s)              (0x1C0u + 4u * (s))

#define SAW_ID_VALUE                 0x53570100u

#define SAW_BUILD_NUM_PORTS_SHIFT    0u
#define SAW_BUILD_NUM_PORTS_MASK     0x0000000Fu
#define SAW_BUILD_NUM_CTX_SHIFT      4u
#define SAW_BUILD_NUM_CTX_MASK       0x000003F0u
#define SAW_BUILD_WIN_LEN_SHIFT      10u
#define SAW_BUILD_WIN_LEN_MASK       0x0003FC00u
#define SAW_BUILD_NUM_PHASES_SHIFT   18u
#define SAW_BUILD_NUM_PHASES_MASK    0x007C0000u

#define SAW_CTRL_ENABLE              0x00000001u

#define SAW_SEG_FREE_MASK            0x000001FFu
#define SAW_SEG_FREE_RESET           256u
#define SAW_WEIGHT_MASK              0x000000FFu
#define SAW_RESERVE_MASK             0x000001FFu
#define SAW_QUOTA_MASK               0x000001FFu
#define SAW_SEG_USED_MASK            0x000001FFu

/* Reset values depend on the number of ports (np) */
#define SAW_WEIGHT_RESET(np)         ((256u / (np)) > 255u ? 255u : (256u / (np)))
#define SAW_RESERVE_RESET(np)        (256u / (4u * (np)))
#define SAW_QUOTA_RESET(np)          (256u / (np))

/* -----------------------------------------------------------------------------
 * Site window
 * -------------------------------------------------------------------------- */
#define SAW_SITE_CTRL                0x000u
#define SAW_SITE_STATUS              0x004u
#define SAW_IRQ_STATUS               0x008u
#define SAW_IRQ_ENABLE               0x00Cu
#define SAW_ERR_CAUSE                0x010u
#define SAW_DQ_BASE_LO               0x020u
#define SAW_DQ_BASE_HI               0x024u
#define SAW_DQ_SIZE                  0x028u
#define SAW_DQ_PROD                  0x02Cu
#define SAW_DQ_CONS                  0x030u
#define SAW_CQ_BASE_LO               0x040u
#define SAW_CQ_BASE_HI               0x044u
#define SAW_CQ_SIZE                  0x048u
#define SAW_CQ_PROD                  0x04Cu
#define SAW_CQ_CONS                  0x050u
#define SAW_CAP_CTRL                 0x080u
#define SAW_CAP_THRESHOLD            0x084u
#define SAW_CAP_HOLDOFF              0x088u
#define SAW_CAP_PRE                  0x08Cu
#define SAW_CAP_TRIGGERS             0x090u
#define SAW_CAP_DROP_NOSEG           0x094u
#define SAW_CAP_DROP_DRAIN           0x098u
#define SAW_CAP_COMMITTED            0x09Cu

#define SAW_SITE_CTRL_ENABLE         0x00000001u
#define SAW_SITE_CTRL_RESET          0x00000002u

#define SAW_SITE_STATUS_IN_RESET     0x00000001u
#define SAW_SITE_STATUS_HALTED       0x00000002u
#define SAW_SITE_STATUS_ERROR        0x00000004u

#define SAW_IRQ_CPL                  0x00000001u
#define SAW_IRQ_ERR                  0x00000002u

#define SAW_ERR_DESC_FETCH           0x00000001u
#define SAW_ERR_CPL_WRITE            0x00000002u
#define SAW_ERR_TIMEOUT              0x00000004u
#define SAW_ERR_POISON               0x00000008u
#define SAW_ERR_BAD_DESC             0x00000010u

#define SAW_RING_BASE_LO_MASK        0xFFFFFFE0u
#define SAW_RING_BASE_HI_MASK        0x000000FFu
#define SAW_RING_INDEX_MASK          0x0000FFFFu

#define SAW_CAP_CTRL_ENABLE          0x00000001u
#define SAW_CAP_THRESHOLD_MASK       0x07FFFFFFu
#define SAW_CAP_THRESHOLD_RESET      0x07FFFFFFu
#define SAW_CAP_HOLDOFF_MASK         0x0000FFFFu
#define SAW_CAP_PRE_MASK             0x0000007Fu

/* Reset values depend on the window length (w) */
#define SAW_CAP_HOLDOFF_RESET(w)     (w)
#define SAW_CAP_PRE_RESET(w)         ((w) / 2u)

/* -----------------------------------------------------------------------------
 * Context registers, c from 0 to CTX_PER_SITE - 1
 * -------------------------------------------------------------------------- */
#define SAW_TMPL_BASE_LO(c)          (0x100u + 0x20u * (c))
#define SAW_TMPL_BASE_HI(c)          (0x104u + 0x20u * (c))
#define SAW_CTX_CFG(c)               (0x108u + 0x20u * (c))
#define SAW_MAIN_MIN(c)              (0x10Cu + 0x20u * (c))
#define SAW_SIDE_MAX(c)              (0x110u + 0x20u * (c))
#define SAW_CTX_STATUS(c)            (0x114u + 0x20u * (c))
#define SAW_CTX_OVERRUN(c)           (0x118u + 0x20u * (c))

#define SAW_TMPL_BASE_LO_MASK        0xFFFFFFC0u
#define SAW_TMPL_BASE_HI_MASK        0x000000FFu

#define SAW_CTX_CFG_MODE             0x00000001u
#define SAW_CTX_CFG_SPAN_SHIFT       8u
#define SAW_CTX_CFG_SPAN_MASK        0x00001F00u

#define SAW_RHO_MASK                 0x0000FFFFu
#define SAW_SIDE_MAX_RESET           0x00008000u

#define SAW_CTX_STATUS_SWAP_PENDING  0x00000001u
#define SAW_CTX_STATUS_JOB_ACTIVE    0x00000002u
#define SAW_CTX_STATUS_JOB_PENDING   0x00000004u
#define SAW_CTX_STATUS_GEN_SHIFT     8u
#define SAW_CTX_STATUS_GEN_MASK      0x0000FF00u

#define SAW_CTX_OVERRUN_MASK         0x0000FFFFu

/* -----------------------------------------------------------------------------
 * Context statistics, c from 0 to CTX_PER_SITE - 1
 * -------------------------------------------------------------------------- */
#define SAW_STAT_PULSES(c)           (0x800u + 0x40u * (c))
#define SAW_STAT_PASSED(c)           (0x804u + 0x40u * (c))
#define SAW_STAT_FAILED(c)           (0x808u + 0x40u * (c))
#define SAW_STAT_INVALID(c)          (0x80Cu + 0x40u * (c))
#define SAW_STAT_EDGE(c)             (0x810u + 0x40u * (c))
#define SAW_STAT_RHO_SUM(c)          (0x814u + 0x40u * (c))
#define SAW_STAT_RHO_MIN(c)          (0x818u + 0x40u * (c))
#define SAW_STAT_RHO_MAX(c)          (0x81Cu + 0x40u * (c))
#define SAW_STAT_HIST(c,             k)        (0x820u + 0x40u * (c) + 4u * (k))

#define SAW_STAT_HIST_BINS           8u
#define SAW_STAT_RHO_MIN_RESET       0x0000FFFFu

/* -----------------------------------------------------------------------------
 * Ring entries
 * -------------------------------------------------------------------------- */
#define SAW_RING_ENTRY_BYTES         32u
#define SAW_RECORD_PHASE_WORD        7u
#define SAW_RECORD_PHASE_BIT         0x80000000u

#endif /* SAW_REGS_H */
