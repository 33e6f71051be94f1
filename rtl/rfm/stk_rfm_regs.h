/* ============================================================================
 * stk_rfm_regs.h
 * Refresh-management unit register offsets, fields and resets
 * ============================================================================
 */

#ifndef STK_RFM_REGS_H
#define STK_RFM_REGS_H

/* Offsets are within the unit's 4 KiB APB page */

/* ---- Identification and control ------------------------------------------ */

#define STK_RFM_ID_OFFSET                   0x000u
#define STK_RFM_ID_RESET                    0x52464D01u

#define STK_RFM_CONFIG_OFFSET               0x004u
#define STK_RFM_CONFIG_CHANNELS_SHIFT       0u
#define STK_RFM_CONFIG_CHANNELS_MASK        0x0000000Fu
#define STK_RFM_CONFIG_ENTRIES_SHIFT        4u
#define STK_RFM_CONFIG_ENTRIES_MASK         0x00000FF0u
#define STK_RFM_CONFIG_TENANTS_M1_SHIFT     12u
#define STK_RFM_CONFIG_TENANTS_M1_MASK      0x0000F000u
#define STK_RFM_CONFIG_RESET_SHIPPED        0x00007084u

#define STK_RFM_CTRL_OFFSET                 0x008u
#define STK_RFM_CTRL_RESET                  0x00000001u
#define STK_RFM_CTRL_ENABLE_SHIFT           0u
#define STK_RFM_CTRL_ENABLE_MASK            0x00000001u

/* RO: bit c is set while a bank of channel c is held */
#define STK_RFM_STATUS_OFFSET               0x00Cu
#define STK_RFM_STATUS_RESET                0x00000000u
#define STK_RFM_STATUS_HELD_SHIFT           0u
#define STK_RFM_STATUS_HELD_MASK            0x0000000Fu

/* ---- Interrupts and sticky status ---------------------------------------- */

/* IRQ_STATUS (W1C) and IRQ_ENABLE share one layout */
#define STK_RFM_IRQ_STATUS_OFFSET           0x010u
#define STK_RFM_IRQ_STATUS_RESET            0x00000000u
#define STK_RFM_IRQ_ENABLE_OFFSET           0x014u
#define STK_RFM_IRQ_ENABLE_RESET            0x00000000u
#define STK_RFM_IRQ_TENANT_LIMIT_SHIFT      0u
#define STK_RFM_IRQ_TENANT_LIMIT_MASK       0x00000001u
#define STK_RFM_IRQ_RAA_SATURATED_SHIFT     1u
#define STK_RFM_IRQ_RAA_SATURATED_MASK      0x00000002u
#define STK_RFM_IRQ_TRACK_SATURATED_SHIFT   2u
#define STK_RFM_IRQ_TRACK_SATURATED_MASK    0x00000004u
#define STK_RFM_IRQ_ALL_MASK                0x00000007u

/* W1C: bit c of each field belongs to channel c */
#define STK_RFM_SAT_STATUS_OFFSET           0x018u
#define STK_RFM_SAT_STATUS_RESET            0x00000000u
#define STK_RFM_SAT_STATUS_RAA_SHIFT        0u
#define STK_RFM_SAT_STATUS_RAA_MASK         0x0000000Fu
#define STK_RFM_SAT_STATUS_TRACK_SHIFT      4u
#define STK_RFM_SAT_STATUS_TRACK_MASK       0x000000F0u

/* W1C: bit i is set when tenant i passes its DRFM limit */
#define STK_RFM_TENANT_STATUS_OFFSET        0x01Cu
#define STK_RFM_TENANT_STATUS_RESET         0x00000000u
#define STK_RFM_TENANT_STATUS_MASK          0x000000FFu

/* ---- Thresholds ------------------------------------------------------------ */

#define STK_RFM_RAA_IMT_OFFSET              0x020u
#define STK_RFM_RAA_IMT_RESET               64u
#define STK_RFM_RAA_IMT_MASK                0x0000FFFFu
#define STK_RFM_RAA_IMT_MIN                 1u

#define STK_RFM_RAA_MMT_OFFSET              0x024u
#define STK_RFM_RAA_MMT_RESET               192u
#define STK_RFM_RAA_MMT_MASK                0x0000FFFFu
#define STK_RFM_RAA_MMT_MIN                 1u

#define STK_RFM_RAA_REF_DEC_OFFSET          0x028u
#define STK_RFM_RAA_REF_DEC_RESET           32u
#define STK_RFM_RAA_REF_DEC_MASK            0x0000FFFFu

#define STK_RFM_RAA_RFM_DEC_OFFSET          0x02Cu
#define STK_RFM_RAA_RFM_DEC_RESET           64u
#define STK_RFM_RAA_RFM_DEC_MASK            0x0000FFFFu
#define STK_RFM_RAA_RFM_DEC_MIN             1u

#define STK_RFM_TRACK_THRESHOLD_OFFSET      0x030u
#define STK_RFM_TRACK_THRESHOLD_RESET       1024u
#define STK_RFM_TRACK_THRESHOLD_MASK        0x0000FFFFu
#define STK_RFM_TRACK_THRESHOLD_MIN         1u

#define STK_RFM_TRACK_SLACK_OFFSET          0x034u
#define STK_RFM_TRACK_SLACK_RESET           64u
#define STK_RFM_TRACK_SLACK_MASK            0x000000FFu

/* Written only while CTRL.ENABLE is clear */
#define STK_RFM_TRACK_WINDOW_OFFSET         0x038u
#define STK_RFM_TRACK_WINDOW_RESET          13u
#define STK_RFM_TRACK_WINDOW_LOG2_SHIFT     0u
#define STK_RFM_TRACK_WINDOW_LOG2_MASK      0x0000000Fu

#define STK_RFM_BLAST_RADIUS_OFFSET         0x03Cu
#define STK_RFM_BLAST_RADIUS_RESET          1u
#define STK_RFM_BLAST_RADIUS_MASK           0x00000003u
#define STK_RFM_BLAST_RADIUS_MIN            1u
#define STK_RFM_BLAST_RADIUS_MAX            2u

/* ---- Tenant counts ----------------------------------------------------------- */

/* WO: CLEAR acts only together with SNAPSHOT */
#define STK_RFM_CNT_CTRL_OFFSET             0x040u
#define STK_RFM_CNT_CTRL_SNAPSHOT_SHIFT     0u
#define STK_RFM_CNT_CTRL_SNAPSHOT_MASK      0x00000001u
#define STK_RFM_CNT_CTRL_CLEAR_SHIFT        1u
#define STK_RFM_CNT_CTRL_CLEAR_MASK         0x00000002u

#define STK_RFM_TENANT_COUNT                8u

#define STK_RFM_DRFM_LIMIT_OFFSET(i)        (0x080u + 4u * (unsigned)(i))
#define STK_RFM_DRFM_LIMIT_RESET            0xFFFFFFFFu

/* RO snapshots of tenant i */
#define STK_RFM_ACTS_OFFSET(i)              (0x100u + 0x10u * (unsigned)(i))
#define STK_RFM_RFMS_OFFSET(i)              (0x104u + 0x10u * (unsigned)(i))
#define STK_RFM_DRFMS_OFFSET(i)             (0x108u + 0x10u * (unsigned)(i))
#define STK_RFM_COUNT_RESET                 0x00000000u
#define STK_RFM_COUNT_MAX                   0xFFFFFFFFu

/* ---- Live bank state (channel c, bank b) ------------------------------------- */

#define STK_RFM_CHANNEL_COUNT               4u
#define STK_RFM_BANK_COUNT                  16u

#define STK_RFM_RAA_COUNT_OFFSET(c, b)      (0x200u + 0x40u * (unsigned)(c) + 4u * (unsigned)(b))
#define STK_RFM_RAA_COUNT_RESET             0x00000000u
#define STK_RFM_RAA_COUNT_MASK              0x0000FFFFu

/* Bit b is set while bank b of channel c is held */
#define STK_RFM_HOLD_OFFSET(c)              (0x300u + 4u * (unsigned)(c))
#define STK_RFM_HOLD_RESET                  0x00000000u
#define STK_RFM_HOLD_MASK                   0x0000FFFFu

#endif
