/* ============================================================================
 * stk_hbmc_regs.h
 * Stikine-HBMC register offsets, fields and reset values
 * ============================================================================
 */

#ifndef STK_HBMC_REGS_H
#define STK_HBMC_REGS_H

/* ---- Global registers ---------------------------------------------------- */

#define STK_ID_OFFSET                   0x000u
#define STK_ID_RESET                    0x53544B01u

#define STK_CONFIG_OFFSET               0x004u
#define STK_CONFIG_PORTS_SHIFT          0u
#define STK_CONFIG_PORTS_MASK           0x0000000Fu
#define STK_CONFIG_CHANNELS_SHIFT       4u
#define STK_CONFIG_CHANNELS_MASK        0x000000F0u
#define STK_CONFIG_TENANTS_SHIFT        8u
#define STK_CONFIG_TENANTS_MASK         0x00000F00u
#define STK_CONFIG_RESET_AXI            0x00000844u
#define STK_CONFIG_RESET_NAT            0x00000848u

#define STK_CTRL_OFFSET                 0x008u
#define STK_CTRL_RESET                  0x00000000u
#define STK_CTRL_INIT_START_SHIFT       0u
#define STK_CTRL_INIT_START_MASK        0x00000001u

#define STK_COMMIT_OFFSET               0x00Cu
#define STK_COMMIT_RESET                0x00000000u
#define STK_COMMIT_TIMING_SHIFT         0u
#define STK_COMMIT_TIMING_MASK          0x00000001u
#define STK_COMMIT_QOS_SHIFT            1u
#define STK_COMMIT_QOS_MASK             0x00000002u
#define STK_COMMIT_ERASURE_SHIFT        4u
#define STK_COMMIT_ERASURE_MASK         0x000000F0u

#define STK_STATUS_OFFSET               0x010u
#define STK_STATUS_RESET                0x00002000u
#define STK_STATUS_INIT_DONE_SHIFT      0u
#define STK_STATUS_INIT_DONE_MASK       0x00000001u
#define STK_STATUS_INIT_BUSY_SHIFT      1u
#define STK_STATUS_INIT_BUSY_MASK       0x00000002u
#define STK_STATUS_INIT_FAIL_SHIFT      2u
#define STK_STATUS_INIT_FAIL_MASK       0x00000004u
#define STK_STATUS_TIMING_PENDING_SHIFT 3u
#define STK_STATUS_TIMING_PENDING_MASK  0x00000008u
#define STK_STATUS_ERASURE_PENDING_SHIFT 4u
#define STK_STATUS_ERASURE_PENDING_MASK 0x000000F0u
#define STK_STATUS_ERASURE_FULL_SHIFT   8u
#define STK_STATUS_ERASURE_FULL_MASK    0x00000F00u
#define STK_STATUS_MAP_CONFLICT_SHIFT   12u
#define STK_STATUS_MAP_CONFLICT_MASK    0x00001000u
#define STK_STATUS_IDLE_SHIFT           13u
#define STK_STATUS_IDLE_MASK            0x00002000u

/* IRQ_STATUS (W1C) and IRQ_ENABLE share one layout */
#define STK_IRQ_STATUS_OFFSET           0x014u
#define STK_IRQ_STATUS_RESET            0x00000000u
#define STK_IRQ_ENABLE_OFFSET           0x018u
#define STK_IRQ_ENABLE_RESET            0x00000000u
#define STK_IRQ_UNCORRECTABLE_SHIFT     0u
#define STK_IRQ_UNCORRECTABLE_MASK      0x00000001u
#define STK_IRQ_POISON_SHIFT            1u
#define STK_IRQ_POISON_MASK             0x00000002u
#define STK_IRQ_PHY_ERROR_SHIFT         4u
#define STK_IRQ_PHY_ERROR_MASK          0x00000010u
#define STK_IRQ_INIT_FAIL_SHIFT         5u
#define STK_IRQ_INIT_FAIL_MASK          0x00000020u
#define STK_IRQ_ERASURE_FULL_SHIFT      6u
#define STK_IRQ_ERASURE_FULL_MASK       0x00000040u
#define STK_IRQ_LOG_OVERFLOW_SHIFT      2u
#define STK_IRQ_LOG_OVERFLOW_MASK       0x00000004u
#define STK_IRQ_RECORD_OVERFLOW_SHIFT   3u
#define STK_IRQ_RECORD_OVERFLOW_MASK    0x00000008u
#define STK_IRQ_REFRESH_OVERRUN_SHIFT   7u
#define STK_IRQ_REFRESH_OVERRUN_MASK    0x00000080u
#define STK_IRQ_SCRUB_PASS_SHIFT        8u
#define STK_IRQ_SCRUB_PASS_MASK         0x00000100u
#define STK_IRQ_ALL_MASK                0x000001FFu

#define STK_PHY_ERROR_OFFSET            0x01Cu
#define STK_PHY_ERROR_RESET             0x00000000u
#define STK_PHY_ERROR_MISSING_SHIFT     0u
#define STK_PHY_ERROR_MISSING_MASK      0x0000000Fu
#define STK_PHY_ERROR_SPURIOUS_SHIFT    4u
#define STK_PHY_ERROR_SPURIOUS_MASK     0x000000F0u

/* ---- Timing registers (DRAM clocks, right-aligned) ----------------------- */

#define STK_T_RCD_RD_OFFSET             0x100u
#define STK_T_RCD_RD_MASK               0x000000FFu
#define STK_T_RCD_RD_RESET              20u
#define STK_T_RCD_WR_OFFSET             0x104u
#define STK_T_RCD_WR_MASK               0x000000FFu
#define STK_T_RCD_WR_RESET              14u
#define STK_T_RP_OFFSET                 0x108u
#define STK_T_RP_MASK                   0x000000FFu
#define STK_T_RP_RESET                  20u
#define STK_T_RAS_OFFSET                0x10Cu
#define STK_T_RAS_MASK                  0x000000FFu
#define STK_T_RAS_RESET                 45u
#define STK_T_RC_OFFSET                 0x110u
#define STK_T_RC_MASK                   0x000000FFu
#define STK_T_RC_RESET                  65u
#define STK_T_RRD_S_OFFSET              0x114u
#define STK_T_RRD_S_MASK                0x000000FFu
#define STK_T_RRD_S_RESET               6u
#define STK_T_RRD_L_OFFSET              0x118u
#define STK_T_RRD_L_MASK                0x000000FFu
#define STK_T_RRD_L_RESET               9u
#define STK_T_FAW_OFFSET                0x11Cu
#define STK_T_FAW_MASK                  0x000000FFu
#define STK_T_FAW_RESET                 22u
#define STK_T_CCD_S_OFFSET              0x120u
#define STK_T_CCD_S_MASK                0x000000FFu
#define STK_T_CCD_S_RESET               2u
#define STK_T_CCD_L_OFFSET              0x124u
#define STK_T_CCD_L_MASK                0x000000FFu
#define STK_T_CCD_L_RESET               4u
#define STK_T_RD2WR_OFFSET              0x128u
#define STK_T_RD2WR_MASK                0x000000FFu
#define STK_T_RD2WR_RESET               16u
#define STK_T_WR2RD_S_OFFSET            0x12Cu
#define STK_T_WR2RD_S_MASK              0x000000FFu
#define STK_T_WR2RD_S_RESET             14u
#define STK_T_WR2RD_L_OFFSET            0x130u
#define STK_T_WR2RD_L_MASK              0x000000FFu
#define STK_T_WR2RD_L_RESET             21u
#define STK_T_RD2PRE_OFFSET             0x134u
#define STK_T_RD2PRE_MASK               0x000000FFu
#define STK_T_RD2PRE_RESET              6u
#define STK_T_WR2PRE_OFFSET             0x138u
#define STK_T_WR2PRE_MASK               0x000000FFu
#define STK_T_WR2PRE_RESET              32u
#define STK_T_RREFD_OFFSET              0x13Cu
#define STK_T_RREFD_MASK                0x000000FFu
#define STK_T_RREFD_RESET               12u
#define STK_T_RFC_AB_OFFSET             0x140u
#define STK_T_RFC_AB_MASK               0x00000FFFu
#define STK_T_RFC_AB_RESET              504u
#define STK_T_RFC_PB_OFFSET             0x144u
#define STK_T_RFC_PB_MASK               0x00000FFFu
#define STK_T_RFC_PB_RESET              230u
#define STK_T_REFI_OFFSET               0x148u
#define STK_T_REFI_MASK                 0x0000FFFFu
#define STK_T_REFI_RESET                5616u
#define STK_T_XP_OFFSET                 0x14Cu
#define STK_T_XP_MASK                   0x000000FFu
#define STK_T_XP_RESET                  11u
#define STK_T_CKE_OFFSET                0x150u
#define STK_T_CKE_MASK                  0x000000FFu
#define STK_T_CKE_RESET                 8u
#define STK_T_XS_OFFSET                 0x154u
#define STK_T_XS_MASK                   0x00000FFFu
#define STK_T_XS_RESET                  519u
#define STK_T_CKESR_OFFSET              0x158u
#define STK_T_CKESR_MASK                0x000000FFu
#define STK_T_CKESR_RESET               11u
#define STK_T_MOD_OFFSET                0x15Cu
#define STK_T_MOD_MASK                  0x000000FFu
#define STK_T_MOD_RESET                 22u

/* ---- Channel control registers ------------------------------------------- */

#define STK_LATENCY_OFFSET              0x180u
#define STK_LATENCY_RESET               0x00000608u
#define STK_LATENCY_RL_SHIFT            0u
#define STK_LATENCY_RL_MASK             0x0000001Fu
#define STK_LATENCY_RL_MIN              2u
#define STK_LATENCY_WL_SHIFT            8u
#define STK_LATENCY_WL_MASK             0x00001F00u
#define STK_LATENCY_WL_MIN              4u

#define STK_REFRESH_OFFSET              0x184u
#define STK_REFRESH_RESET               0x00000880u
#define STK_REFRESH_MODE_SHIFT          0u
#define STK_REFRESH_MODE_MASK           0x00000001u
#define STK_REFRESH_MODE_ALL_BANK       0u
#define STK_REFRESH_MODE_PER_BANK       1u
#define STK_REFRESH_POSTPONE_MAX_SHIFT  4u
#define STK_REFRESH_POSTPONE_MAX_MASK   0x000000F0u
#define STK_REFRESH_POSTPONE_MAX_MIN    1u
#define STK_REFRESH_POSTPONE_MAX_MAX    8u
#define STK_REFRESH_PULLIN_MAX_SHIFT    8u
#define STK_REFRESH_PULLIN_MAX_MASK     0x00000F00u
#define STK_REFRESH_PULLIN_MAX_MAX      8u

#define STK_IDLE_CLOSE_OFFSET           0x188u
#define STK_IDLE_CLOSE_RESET            16u
#define STK_IDLE_CLOSE_CYCLES_SHIFT     0u
#define STK_IDLE_CLOSE_CYCLES_MASK      0x000000FFu

/* ---- Init registers ------------------------------------------------------ */

#define STK_INIT_LEN_OFFSET             0x200u
#define STK_INIT_LEN_RESET              0x00000000u
#define STK_INIT_LEN_SHIFT              0u
#define STK_INIT_LEN_MASK               0x0000003Fu
#define STK_INIT_LEN_MAX                32u

#define STK_INIT_TRAIN_TIMEOUT_OFFSET   0x204u
#define STK_INIT_TRAIN_TIMEOUT_RESET    0x00000000u

#define STK_INIT_ENTRY_OFFSET(i)        (0x280u + 4u * (unsigned)(i))
#define STK_INIT_ENTRY_COUNT            32u
#define STK_INIT_ENTRY_RESET            0x00000000u
#define STK_INIT_ENTRY_MR_SHIFT         24u
#define STK_INIT_ENTRY_MR_MASK          0xFF000000u
#define STK_INIT_ENTRY_VALUE_SHIFT      16u
#define STK_INIT_ENTRY_VALUE_MASK       0x00FF0000u
#define STK_INIT_ENTRY_WAIT_SHIFT       0u
#define STK_INIT_ENTRY_WAIT_MASK        0x0000FFFFu

/* ---- Address map registers ----------------------------------------------- */

/* Select k of a map register is at bits [4k+3:4k] */
#define STK_MAP_SEL_SHIFT(k)            (4u * (unsigned)(k))
#define STK_MAP_SEL_MASK(k)             (0xFu << STK_MAP_SEL_SHIFT(k))

#define STK_MAP_COLUMN_OFFSET           0x300u
#define STK_MAP_COLUMN_RESET            0x00003210u
#define STK_MAP_CHANNEL_OFFSET          0x304u
#define STK_MAP_CHANNEL_RESET           0x00000054u
#define STK_MAP_BANK_GROUP_OFFSET       0x308u
#define STK_MAP_BANK_GROUP_RESET        0x00000076u
#define STK_MAP_BANK_OFFSET             0x30Cu
#define STK_MAP_BANK_RESET              0x00000098u
#define STK_MAP_CTRL_OFFSET             0x310u
#define STK_MAP_CTRL_RESET              0x00000000u
#define STK_MAP_CTRL_XOR_EN_SHIFT       0u
#define STK_MAP_CTRL_XOR_EN_MASK        0x00000001u

/* ---- Tenant window registers (tenant t) ---------------------------------- */

#define STK_TENANT_COUNT                8u
#define STK_TENANT_BASE(t)              (0x400u + 0x20u * (unsigned)(t))

#define STK_WIN_BASE_LO_OFFSET(t)       (STK_TENANT_BASE(t) + 0x00u)
#define STK_WIN_BASE_LO_RESET           0x00000000u
#define STK_WIN_BASE_LO_MASK            0xFFFFFFC0u
#define STK_WIN_BASE_HI_OFFSET(t)       (STK_TENANT_BASE(t) + 0x04u)
#define STK_WIN_BASE_HI_RESET           0x00000000u
#define STK_WIN_BASE_HI_MASK            0x000000FFu
#define STK_WIN_SIZE_OFFSET(t)          (STK_TENANT_BASE(t) + 0x08u)
#define STK_WIN_SIZE_RESET              0x00000000u
#define STK_WIN_SIZE_LOG2_SHIFT         0u
#define STK_WIN_SIZE_LOG2_MASK          0x0000001Fu
#define STK_WIN_SIZE_LOG2_MAX           25u
#define STK_CONFINE_OFFSET(t)           (STK_TENANT_BASE(t) + 0x0Cu)
#define STK_CONFINE_RESET               0x00000000u
#define STK_CONFINE_CHANNEL_MASK_SHIFT  0u
#define STK_CONFINE_CHANNEL_MASK_MASK   0x00000003u
#define STK_CONFINE_CHANNEL_VALUE_SHIFT 4u
#define STK_CONFINE_CHANNEL_VALUE_MASK  0x00000030u
#define STK_CONFINE_BANK_MASK_SHIFT     8u
#define STK_CONFINE_BANK_MASK_MASK      0x00000F00u
#define STK_CONFINE_BANK_VALUE_SHIFT    12u
#define STK_CONFINE_BANK_VALUE_MASK     0x0000F000u
#define STK_ROW_BASE_OFFSET(t)          (STK_TENANT_BASE(t) + 0x10u)
#define STK_ROW_BASE_RESET              0x00000000u
#define STK_ROW_BASE_MASK               0x00007FFFu
#define STK_WIN_CTRL_OFFSET(t)          (STK_TENANT_BASE(t) + 0x14u)
#define STK_WIN_CTRL_RESET              0x00000000u
#define STK_WIN_CTRL_ENABLE_SHIFT       0u
#define STK_WIN_CTRL_ENABLE_MASK        0x00000001u

/* ---- Port registers (port p) --------------------------------------------- */

#define STK_PORT_CFG_OFFSET(p)          (0x600u + 4u * (unsigned)(p))
#define STK_PORT_CFG_RESET              0x00000000u
#define STK_PORT_CFG_TENANT_ID_SHIFT    0u
#define STK_PORT_CFG_TENANT_ID_MASK     0x00000007u
#define STK_PORT_CFG_TENANT_SRC_SHIFT   8u
#define STK_PORT_CFG_TENANT_SRC_MASK    0x00000100u
#define STK_PORT_CFG_TENANT_SRC_REG     0u
#define STK_PORT_CFG_TENANT_SRC_USER    1u

/* ---- QoS registers (tenant t) -------------------------------------------- */

#define STK_QUANTUM_OFFSET(t)           (0x700u + 4u * (unsigned)(t))
#define STK_QUANTUM_RESET               0x00000001u
#define STK_QUANTUM_SHIFT               0u
#define STK_QUANTUM_MASK                0x000000FFu
#define STK_QUANTUM_MIN                 1u

#define STK_TOKEN_RATE_OFFSET(t)        (0x720u + 4u * (unsigned)(t))
#define STK_TOKEN_RATE_RESET            0x00000400u
#define STK_TOKEN_RATE_SHIFT            0u
#define STK_TOKEN_RATE_MASK             0x00000FFFu

#define STK_TOKEN_DEPTH_OFFSET(t)       (0x740u + 4u * (unsigned)(t))
#define STK_TOKEN_DEPTH_RESET           0x00000100u
#define STK_TOKEN_DEPTH_SHIFT           0u
#define STK_TOKEN_DEPTH_MASK            0x00000FFFu
#define STK_TOKEN_DEPTH_MIN             1u

#define STK_TENANT_QOS_OFFSET(t)        (0x760u + 4u * (unsigned)(t))
#define STK_TENANT_QOS_RESET            0x00004001u
#define STK_TENANT_QOS_WORK_CONSERVING_SHIFT 0u
#define STK_TENANT_QOS_WORK_CONSERVING_MASK 0x00000001u
#define STK_TENANT_QOS_LATENCY_CLASS_SHIFT 1u
#define STK_TENANT_QOS_LATENCY_CLASS_MASK 0x00000002u
#define STK_TENANT_QOS_ENTRY_CAP_SHIFT  8u
#define STK_TENANT_QOS_ENTRY_CAP_MASK   0x00007F00u
#define STK_TENANT_QOS_ENTRY_CAP_MIN    1u
#define STK_TENANT_QOS_ENTRY_CAP_MAX    64u

#define STK_STARVE_CAP_OFFSET           0x780u
#define STK_STARVE_CAP_RESET            0x00000400u
#define STK_STARVE_CAP_SHIFT            0u
#define STK_STARVE_CAP_MASK             0x0000FFFFu
#define STK_STARVE_CAP_MIN              1u

#define STK_LC_RESERVE_OFFSET           0x784u
#define STK_LC_RESERVE_RESET            0x00000000u
#define STK_LC_RESERVE_SHIFT            0u
#define STK_LC_RESERVE_MASK             0x0000007Fu
#define STK_LC_RESERVE_MAX              32u

/* AGE_CAP_LC, AGE_CAP_RD and AGE_CAP_WR share one layout */
#define STK_AGE_CAP_LC_OFFSET           0x788u
#define STK_AGE_CAP_LC_RESET            0x00000040u
#define STK_AGE_CAP_RD_OFFSET           0x78Cu
#define STK_AGE_CAP_RD_RESET            0x00000200u
#define STK_AGE_CAP_WR_OFFSET           0x790u
#define STK_AGE_CAP_WR_RESET            0x00000400u
#define STK_AGE_CAP_SHIFT               0u
#define STK_AGE_CAP_MASK                0x00000FFFu
#define STK_AGE_CAP_MIN                 1u

#define STK_WR_BATCH_OFFSET             0x794u
#define STK_WR_BATCH_RESET              0x00080820u
#define STK_WR_BATCH_HIGH_SHIFT         0u
#define STK_WR_BATCH_HIGH_MASK          0x0000007Fu
#define STK_WR_BATCH_LOW_SHIFT          8u
#define STK_WR_BATCH_LOW_MASK           0x00007F00u
#define STK_WR_BATCH_MIN_BATCH_SHIFT    16u
#define STK_WR_BATCH_MIN_BATCH_MASK     0x007F0000u
#define STK_WR_BATCH_MAX                64u

#define STK_LC_POLICY_OFFSET            0x798u
#define STK_LC_POLICY_RESET             0x00040020u
#define STK_LC_POLICY_LC_WAIT_SHIFT     0u
#define STK_LC_POLICY_LC_WAIT_MASK      0x00000FFFu
#define STK_LC_POLICY_LC_WAIT_MIN       1u
#define STK_LC_POLICY_LC_PASS_MAX_SHIFT 16u
#define STK_LC_POLICY_LC_PASS_MAX_MASK  0x000F0000u

#define STK_PORT_CAP_OFFSET(t)          (0x7A0u + 4u * (unsigned)(t))
#define STK_PORT_CAP_RESET              0x00400080u
#define STK_PORT_CAP_RD_SLOTS_SHIFT     0u
#define STK_PORT_CAP_RD_SLOTS_MASK      0x000000FFu
#define STK_PORT_CAP_RD_SLOTS_MAX       128u
#define STK_PORT_CAP_WR_LINES_SHIFT     16u
#define STK_PORT_CAP_WR_LINES_MASK      0x007F0000u
#define STK_PORT_CAP_WR_LINES_MAX       64u

/* ---- ECC registers (channel c) ------------------------------------------- */

#define STK_ERASURE_MASK0_OFFSET(c)     (0x800u + 0x10u * (unsigned)(c))
#define STK_ERASURE_MASK1_OFFSET(c)     (0x804u + 0x10u * (unsigned)(c))
#define STK_ERASURE_MASK2_OFFSET(c)     (0x808u + 0x10u * (unsigned)(c))
#define STK_ERASURE_MASK_RESET          0x00000000u
#define STK_ERASURE_MASK2_MASK          0x000000FFu
#define STK_ERASURE_MAX_LANES           8u

#define STK_CNT_CORRECTED_OFFSET(c)     (0x880u + 0x10u * (unsigned)(c))
#define STK_CNT_UNCORRECTABLE_OFFSET(c) (0x884u + 0x10u * (unsigned)(c))
#define STK_CNT_POISON_OFFSET(c)        (0x888u + 0x10u * (unsigned)(c))
#define STK_CNT_PHY_ERROR_OFFSET(c)     (0x88Cu + 0x10u * (unsigned)(c))
#define STK_CNT_RESET                   0x00000000u
#define STK_CNT_MAX                     0xFFFFFFFFu

/* ---- Power and scrub registers ------------------------------------------- */

#define STK_POWER_CTRL_OFFSET           0x900u
#define STK_POWER_CTRL_RESET            0x00000000u
#define STK_POWER_CTRL_PD_EN_SHIFT      0u
#define STK_POWER_CTRL_PD_EN_MASK       0x00000001u
#define STK_POWER_CTRL_SR_EN_SHIFT      1u
#define STK_POWER_CTRL_SR_EN_MASK       0x00000002u
#define STK_POWER_CTRL_SR_REQ_SHIFT     2u
#define STK_POWER_CTRL_SR_REQ_MASK      0x00000004u

#define STK_PD_IDLE_OFFSET              0x904u
#define STK_PD_IDLE_RESET               0x00000040u
#define STK_PD_IDLE_MASK                0x0000FFFFu
#define STK_PD_IDLE_MIN                 1u

#define STK_SR_IDLE_OFFSET              0x908u
#define STK_SR_IDLE_RESET               0x00010000u
#define STK_SR_IDLE_MASK                0x00FFFFFFu
#define STK_SR_IDLE_MIN                 1u

#define STK_POWER_STATUS_OFFSET         0x90Cu
#define STK_POWER_STATUS_RESET          0x00000000u
#define STK_POWER_STATUS_PD_SHIFT       0u
#define STK_POWER_STATUS_PD_MASK        0x0000000Fu
#define STK_POWER_STATUS_SR_SHIFT       4u
#define STK_POWER_STATUS_SR_MASK        0x000000F0u

#define STK_SCRUB_CTRL_OFFSET           0x920u
#define STK_SCRUB_CTRL_RESET            0x00000000u
#define STK_SCRUB_CTRL_ENABLE_SHIFT     0u
#define STK_SCRUB_CTRL_ENABLE_MASK      0x00000001u

#define STK_SCRUB_INTERVAL_OFFSET       0x924u
#define STK_SCRUB_INTERVAL_RESET        0x00001000u
#define STK_SCRUB_INTERVAL_MASK         0x00FFFFFFu
#define STK_SCRUB_INTERVAL_MIN          1u

#define STK_SCRUB_RANGE_OFFSET          0x928u
#define STK_SCRUB_RANGE_RESET           0x7FFF0000u
#define STK_SCRUB_RANGE_ROW_FIRST_SHIFT 0u
#define STK_SCRUB_RANGE_ROW_FIRST_MASK  0x00007FFFu
#define STK_SCRUB_RANGE_ROW_LAST_SHIFT  16u
#define STK_SCRUB_RANGE_ROW_LAST_MASK   0x7FFF0000u

#define STK_SCRUB_PASSES_OFFSET(c)      (0x930u + 4u * (unsigned)(c))
#define STK_SCRUB_PASSES_RESET          0x00000000u

/* ---- Error log and poison record (RO unless noted) ------------------------ */

#define STK_ELOG_DEPTH                  32u

#define STK_ELOG_STATUS_OFFSET          0x940u
#define STK_ELOG_STATUS_RESET           0x00000000u
#define STK_ELOG_STATUS_COUNT_SHIFT     0u
#define STK_ELOG_STATUS_COUNT_MASK      0x0000003Fu
#define STK_ELOG_STATUS_HEAD_VALID_SHIFT 8u
#define STK_ELOG_STATUS_HEAD_VALID_MASK 0x00000100u

#define STK_ELOG_ADDR_OFFSET            0x944u
#define STK_ELOG_ADDR_RESET             0x00000000u
#define STK_ELOG_ADDR_ROW_SHIFT         0u
#define STK_ELOG_ADDR_ROW_MASK          0x00007FFFu
#define STK_ELOG_ADDR_COLUMN_SHIFT      15u
#define STK_ELOG_ADDR_COLUMN_MASK       0x00078000u
#define STK_ELOG_ADDR_BANK_SHIFT        19u
#define STK_ELOG_ADDR_BANK_MASK         0x00180000u
#define STK_ELOG_ADDR_BANK_GROUP_SHIFT  21u
#define STK_ELOG_ADDR_BANK_GROUP_MASK   0x00600000u
#define STK_ELOG_ADDR_CHANNEL_SHIFT     24u
#define STK_ELOG_ADDR_CHANNEL_MASK      0x03000000u

#define STK_ELOG_INFO_OFFSET            0x948u
#define STK_ELOG_INFO_RESET             0x00000000u
#define STK_ELOG_INFO_CLASS_SHIFT       0u
#define STK_ELOG_INFO_CLASS_MASK        0x00000003u
#define STK_ELOG_INFO_CLASS_CLEAN       0u
#define STK_ELOG_INFO_CLASS_CORRECTED   1u
#define STK_ELOG_INFO_CLASS_UNCORRECTABLE 2u
#define STK_ELOG_INFO_CLASS_POISON      3u
#define STK_ELOG_INFO_MISSING_SHIFT     2u
#define STK_ELOG_INFO_MISSING_MASK      0x00000004u
#define STK_ELOG_INFO_SCRUB_SHIFT       3u
#define STK_ELOG_INFO_SCRUB_MASK        0x00000008u
#define STK_ELOG_INFO_RECORD_SHIFT      4u
#define STK_ELOG_INFO_RECORD_MASK       0x00000010u
#define STK_ELOG_INFO_ERRORS_SHIFT      8u
#define STK_ELOG_INFO_ERRORS_MASK       0x00000F00u
#define STK_ELOG_INFO_ERASURES_SHIFT    12u
#define STK_ELOG_INFO_ERASURES_MASK     0x0000F000u

/* WO: write 1 removes the head entry */
#define STK_ELOG_POP_OFFSET             0x94Cu
#define STK_ELOG_POP_RESET              0x00000000u
#define STK_ELOG_POP_MASK               0x00000001u

/* RW: any write clears */
#define STK_ELOG_DROPS_OFFSET           0x950u
#define STK_ELOG_DROPS_RESET            0x00000000u

#define STK_POISON_STATUS_OFFSET        0x960u
#define STK_POISON_STATUS_RESET         0x00000000u
#define STK_POISON_STATUS_RECORD_COMPLETE_SHIFT 0u
#define STK_POISON_STATUS_RECORD_COMPLETE_MASK 0x0000000Fu
#define STK_POISON_STATUS_RECORD_OVERFLOW_SHIFT 4u
#define STK_POISON_STATUS_RECORD_OVERFLOW_MASK 0x000000F0u

/* RW: software states no line from before the last reset is read again */
#define STK_POISON_CTRL_OFFSET          0x964u
#define STK_POISON_CTRL_RESET           0x00000000u
#define STK_POISON_CTRL_CLEAN_SHIFT     0u
#define STK_POISON_CTRL_CLEAN_MASK      0x0000000Fu

/* ---- Tenant counters and latency histograms (tenant t, bin b) ------------- */

#define STK_RD_LINES_LO_OFFSET(t)       (0xA00u + 0x10u * (unsigned)(t))
#define STK_RD_LINES_HI_OFFSET(t)       (0xA04u + 0x10u * (unsigned)(t))
#define STK_WR_LINES_LO_OFFSET(t)       (0xA08u + 0x10u * (unsigned)(t))
#define STK_WR_LINES_HI_OFFSET(t)       (0xA0Cu + 0x10u * (unsigned)(t))
#define STK_LINES_RESET                 0x00000000u
#define STK_LINES_HI_MASK               0x0000FFFFu
#define STK_LINES_BITS                  48u

#define STK_CNT_CTRL_OFFSET             0xA80u
#define STK_CNT_CTRL_RESET              0x00000000u
#define STK_CNT_CTRL_SNAPSHOT_SHIFT     0u
#define STK_CNT_CTRL_SNAPSHOT_MASK      0x00000001u
#define STK_CNT_CTRL_CLEAR_SHIFT        1u
#define STK_CNT_CTRL_CLEAR_MASK         0x00000002u

#define STK_HIST_EDGE_COUNT             15u
#define STK_HIST_EDGE_OFFSET(i)         (0xA84u + 4u * (unsigned)(i))
#define STK_HIST_EDGE_RESET(i)          (24u + 8u * (unsigned)(i))
#define STK_HIST_EDGE_MASK              0x0000FFFFu

#define STK_HIST_BINS                   16u
#define STK_HIST_OFFSET(t, b)           (0xB00u + 0x40u * (unsigned)(t) + 4u * (unsigned)(b))
#define STK_HIST_RESET                  0x00000000u
#define STK_HIST_MAX                    0xFFFFFFFFu

#endif
