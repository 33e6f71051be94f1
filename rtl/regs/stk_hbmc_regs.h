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
#define STK_STATUS_RESET                0x00000000u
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

#endif
