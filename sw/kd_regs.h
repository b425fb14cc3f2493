#ifndef KD_REGS_H
#define KD_REGS_H

/* Single-bit fields below are bit numbers, as in the RTL, and multi-bit
 * fields have a shift and an in-place mask. */
#define KD_BIT(n)              (1u << (n))

/* SIZES */
#define KD_NLINK               256u
#define KD_NONU                128u
#define KD_NGP                 21u
#define KD_NCNT                36u
#define KD_REGF_DEPTH          16u
#define KD_EVT_DEPTH           32u
#define KD_BMON_DEPTH          512u /* expected windows */
#define KD_DISC_OPEN           8u   /* open discovery windows */
#define KD_MAP_DEPTH           256u /* windows per frame, framed build */
#define KD_MAP_MSG_DEPTH       32u
#define KD_FRAME_LEN_MIN       1024u
#define KD_TL_SEARCH_MAX       100u /* clocks, framed build */
#define KD_LLID_BCAST          0x7fffu
#define KD_GATE_STALL_MAX      128u /* clocks */
#define KD_TL_OUT_LAT_TQ       8u

/* REGISTER OFFSETS */
#define KD_A_ID                0x000u
#define KD_A_VERSION           0x004u
#define KD_A_CTRL              0x008u
#define KD_A_BUILD             0x00cu
#define KD_A_COMMIT            0x010u
#define KD_A_COMMIT_STAT       0x014u
#define KD_A_CNT_CLEAR         0x018u
#define KD_A_IRQ_STATUS        0x020u
#define KD_A_IRQ_ENABLE        0x024u
#define KD_A_LINK_CMD          0x030u
#define KD_A_LINK_DATA0        0x034u
#define KD_A_LINK_DATA1        0x038u
#define KD_A_LINK_DATA2        0x03cu
#define KD_A_LINK_DATA3        0x040u
#define KD_A_LINK_STATUS       0x044u
#define KD_A_LINK_DYN          0x048u
#define KD_A_ONU_CMD           0x050u
#define KD_A_ONU_DATA0         0x054u
#define KD_A_ONU_DATA1         0x058u
#define KD_A_ONU_DATA2         0x05cu
#define KD_A_ONU_UNBLOCK       0x060u
#define KD_A_ONU_BLOCKED0      0x064u
#define KD_A_REGF_STATUS       0x080u
#define KD_A_REGF_DATA0        0x084u
#define KD_A_REGF_DATA1        0x088u
#define KD_A_REGF_DATA2        0x08cu /* read pops the entry */
#define KD_A_EVT_STATUS        0x090u
#define KD_A_EVT_DATA          0x094u /* read pops the entry */
#define KD_A_STAT_CMD          0x0a0u
#define KD_A_STAT_DATA0        0x0a4u /* six words: granted, used, wasted, low word first */
#define KD_A_CYCLE_LAST        0x0c0u
#define KD_A_CYCLE_MIN         0x0c4u
#define KD_A_CYCLE_MAX         0x0c8u
#define KD_A_CYCLE_COUNT       0x0ccu
#define KD_A_UTIL_INTERVAL     0x0d0u
#define KD_A_UTIL_GRANTED      0x0d4u
#define KD_A_UTIL_USED         0x0d8u
#define KD_A_UTIL_SEQ          0x0dcu
#define KD_A_FRAME_NUMBER      0x0e0u
#define KD_A_FRAME_START       0x0e4u
#define KD_A_SHADOW            0x100u
#define KD_A_ACTIVE            0x180u
#define KD_A_COUNTER           0x200u

#define KD_A_LINK_DATA(w)      (KD_A_LINK_DATA0 + 4u * (w))
#define KD_A_ONU_DATA(w)       (KD_A_ONU_DATA0 + 4u * (w))
#define KD_A_ONU_BLOCKED(k)    (KD_A_ONU_BLOCKED0 + 4u * (k))
#define KD_A_SHADOW_GP(i)      (KD_A_SHADOW + 4u * (i))
#define KD_A_ACTIVE_GP(i)      (KD_A_ACTIVE + 4u * (i))
#define KD_A_CNT(i)            (KD_A_COUNTER + 4u * (i))
#define KD_A_STAT_DATA(w)      (KD_A_STAT_DATA0 + 4u * (w))

#define KD_ID_VALUE            0x4b444241u
#define KD_VERSION_VALUE       0x00020000u

/* CTRL, COMMIT, CNT_CLEAR */
#define KD_CTRL_ENABLE         0u
#define KD_COMMIT_START        0u
#define KD_CNT_CLEAR_ALL       0u

/* BUILD */
#define KD_BUILD_FRAMED        0u
#define KD_BUILD_NONU_M1_SHIFT 8
#define KD_BUILD_NONU_M1_MASK  (0xffu << KD_BUILD_NONU_M1_SHIFT)
#define KD_BUILD_NLINK_SHIFT   16
#define KD_BUILD_NLINK_MASK    (0x1ffu << KD_BUILD_NLINK_SHIFT)

/* COMMIT_STATUS */
#define KD_CS_PENDING          0u
#define KD_CS_BUSY             1u
#define KD_CS_ERROR            2u
#define KD_CS_CAUSE_SHIFT      4
#define KD_CS_CAUSE_MASK       (0xfu << KD_CS_CAUSE_SHIFT)
#define KD_CS_EPOCH_SHIFT      8
#define KD_CS_EPOCH_MASK       (0xffu << KD_CS_EPOCH_SHIFT)

/* COMMIT ERROR CAUSES */
#define KD_CE_NONE             0u
#define KD_CE_BASE_SUM         1u
#define KD_CE_FA_PEAK          2u
#define KD_CE_GMAX             3u
#define KD_CE_WEIGHT           4u
#define KD_CE_MARGIN           5u
#define KD_CE_LOOKAHEAD        6u
#define KD_CE_LIMITED_SUM      7u
#define KD_CE_REBIND           8u
#define KD_CE_RTT_RANGE        9u
#define KD_CE_MODE             10u
#define KD_CE_MAP_LEAD         11u /* framed build */
#define KD_CE_FRAME_LEN        12u /* framed build */
#define KD_CE_DRAINING         13u

/* IRQ_STATUS AND IRQ_ENABLE BITS */
#define KD_IRQ_COMMIT          0u
#define KD_IRQ_COMMIT_ERR      1u
#define KD_IRQ_EVENT           2u
#define KD_IRQ_REGFIFO         3u
#define KD_IRQ_OVERLAP         4u
#define KD_IRQ_DEADLINE        5u
#define KD_IRQ_OVERFLOW        6u
#define KD_IRQ_TIME_LOAD       7u
#define KD_IRQ_ROGUE           8u
#define KD_IRQ_QUARANTINE      9u
#define KD_IRQ_MASK_ALL        0x3ffu

/* LINK_CMD AND ONU_CMD */
#define KD_CMD_INDEX_MASK      0xffu
#define KD_CMD_ONU_INDEX_MASK  0x7fu
#define KD_CMD_ACTIVE          8u
#define KD_CMD_WRITE           9u
#define KD_CMD_BUSY            31u

/* LINK_STATUS */
#define KD_LS_STATE_MASK       0x7u
#define KD_LS_BLOCKED          3u
#define KD_LS_AWAITING         4u
#define KD_LS_BUSY             5u
#define KD_LS_DIRTY            6u
#define KD_LS_BANK             7u
#define KD_LS_SERIAL_SHIFT     8
#define KD_LS_SERIAL_MASK      (0xffu << KD_LS_SERIAL_SHIFT)
#define KD_LS_RTT_SHIFT        16
#define KD_LS_RTT_MASK         (0xffffu << KD_LS_RTT_SHIFT)

/* LINK_DYN */
#define KD_LDY_DEMAND_MASK     0xffffffu
#define KD_LDY_RTT_VALID       31u

/* LINK STATES */
#define KD_ST_FREE             0u
#define KD_ST_RANGING          1u
#define KD_ST_ACTIVE           2u
#define KD_ST_DRAINING         3u
#define KD_ST_QUARANTINED      4u

/* LINK ENTRY, LINK_DATA0 TO LINK_DATA3 */
#define KD_LE0_LLID_SHIFT      0
#define KD_LE0_LLID_MASK       0x7fffu
#define KD_LE0_ONU_SHIFT       16
#define KD_LE0_ONU_MASK        (0x7fu << KD_LE0_ONU_SHIFT)
#define KD_LE0_WEIGHT_SHIFT    24
#define KD_LE0_WEIGHT_MASK     (0xffu << KD_LE0_WEIGHT_SHIFT)
#define KD_LE1_F_MASK          0xffffffu
#define KD_LE1_ENABLE          31u
#define KD_LE2_A_MASK          0xffffffu
#define KD_LE3_P_MASK          0xffffffu
#define KD_LE_SW_SHIFT         24 /* words 2 and 3, reserved for software */
#define KD_LE_SW_MASK          (0xffu << KD_LE_SW_SHIFT) /* read as written, ignored by the hardware */

/* ONU ENTRY, ONU_DATA0 TO ONU_DATA2, all in TQ */
#define KD_OE0_GUARD_SHIFT     0
#define KD_OE0_GUARD_MASK      0xffffu
#define KD_OE0_REPORT_SHIFT    16
#define KD_OE0_REPORT_MASK     (0xffffu << KD_OE0_REPORT_SHIFT)
#define KD_OE1_LASER_ON_SHIFT  0
#define KD_OE1_LASER_ON_MASK   0xffffu
#define KD_OE1_LASER_OFF_SHIFT 16
#define KD_OE1_LASER_OFF_MASK  (0xffffu << KD_OE1_LASER_OFF_SHIFT)
#define KD_OE2_SYNC_SHIFT      0
#define KD_OE2_SYNC_MASK       0xffffu

/* ALLOCATION MODES */
#define KD_MODE_LIMITED        0u
#define KD_MODE_WEIGHTED       1u
#define KD_MODE_TIERED         2u

/* GLOBAL PARAMETER INDICES */
#define KD_GP_MODE             0u
#define KD_GP_GMAX             1u
#define KD_GP_BUDGET           2u
#define KD_GP_MIN_GRANT        3u
#define KD_GP_QSCALE           4u
#define KD_GP_GATE_LEAD        5u
#define KD_GP_MAC_MARGIN       6u
#define KD_GP_LOOKAHEAD        7u
#define KD_GP_RTT_MIN          8u
#define KD_GP_RTT_MAX          9u
#define KD_GP_RX_TOL           10u
#define KD_GP_DRIFT_LIMIT      11u
#define KD_GP_MISS_TMO         12u
#define KD_GP_MISS_LIMIT       13u
#define KD_GP_RETRIES          14u
#define KD_GP_DISC_PERIOD      15u
#define KD_GP_DISC_OH          16u
#define KD_GP_DISC_SPREAD      17u
#define KD_GP_BACKOFF          18u
#define KD_GP_FRAME_LEN        19u
#define KD_GP_MAP_LEAD         20u

/* GLOBAL PARAMETER FIELD MASKS */
#define KD_GPM_MODE            0x3u
#define KD_GPM_GMAX            0xffffffu
#define KD_GPM_BUDGET          0xffffffu
#define KD_GPM_MIN_GRANT       0xffffffu
#define KD_GPM_QSCALE          0x1ffffu
#define KD_GPM_GATE_LEAD       0xffffu
#define KD_GPM_MAC_MARGIN      0xffffu
#define KD_GPM_LOOKAHEAD       0xffffffffu
#define KD_GPM_RTT_MIN         0xffffu
#define KD_GPM_RTT_MAX         0xffffu
#define KD_GPM_RX_TOL          0xffffu
#define KD_GPM_DRIFT_LIMIT     0xffffu
#define KD_GPM_MISS_TMO        0xffffu
#define KD_GPM_MISS_LIMIT      0xffu
#define KD_GPM_RETRIES         0xfu
#define KD_GPM_DISC_PERIOD     0xffffffffu
#define KD_GPM_DISC_OH         0xffffu
#define KD_GPM_DISC_SPREAD     0xffffu
#define KD_GPM_BACKOFF         0x1fu
#define KD_GPM_FRAME_LEN       0x00ffffffu
#define KD_GPM_MAP_LEAD        0xffffu

/* GLOBAL PARAMETER RESET VALUES */
#define KD_GPR_MODE            0u
#define KD_GPR_GMAX            7812u
#define KD_GPR_BUDGET          125000u
#define KD_GPR_MIN_GRANT       0u
#define KD_GPR_QSCALE          3277u
#define KD_GPR_GATE_LEAD       256u
#define KD_GPR_MAC_MARGIN      64u
#define KD_GPR_LOOKAHEAD       262144u
#define KD_GPR_RTT_MIN         0u
#define KD_GPR_RTT_MAX         12500u
#define KD_GPR_RX_TOL          8u
#define KD_GPR_DRIFT_LIMIT     16u
#define KD_GPR_MISS_TMO        1000u
#define KD_GPR_MISS_LIMIT      3u
#define KD_GPR_RETRIES         3u
#define KD_GPR_DISC_PERIOD     0u
#define KD_GPR_DISC_OH         64u
#define KD_GPR_DISC_SPREAD     0u
#define KD_GPR_BACKOFF         6u
#define KD_GPR_FRAME_LEN       7812u
#define KD_GPR_MAP_LEAD        12800u

/* COUNTER INDICES */
#define KD_C_RPT_ACCEPT        0u
#define KD_C_DROP_MALF         1u
#define KD_C_DROP_DISABLE      2u
#define KD_C_DROP_STATE        3u
#define KD_C_DROP_TOKEN        4u
#define KD_C_DROP_WINDOW       5u
#define KD_C_DROP_LLID         6u
#define KD_C_DROP_STALE        7u
#define KD_C_DROP_DRIFT        8u
#define KD_C_QUEUE_SAT         9u
#define KD_C_GATE_SENT         10u
#define KD_C_GATE_CANCEL       11u
#define KD_C_OVERLAP           12u
#define KD_C_BURST_DROP        13u
#define KD_C_REPOLL            14u
#define KD_C_COMMIT            15u
#define KD_C_COMMIT_ERR        16u
#define KD_C_RANGE_OK          17u
#define KD_C_RANGE_FAIL        18u
#define KD_C_DRAIN_DONE        19u
#define KD_C_REG_REQ           20u
#define KD_C_EVT_OVF           21u
#define KD_C_REGF_OVF          22u
#define KD_C_TIME_LOAD         23u
#define KD_C_BURST_OK          24u
#define KD_C_BURST_EARLY       25u
#define KD_C_BURST_LATE        26u
#define KD_C_BURST_MISS        27u
#define KD_C_ROGUE             28u
#define KD_C_MISS_QUAR         29u
#define KD_C_DISC_OPEN         30u
#define KD_C_DISC_COLL         31u
#define KD_C_MAP_SENT          32u
#define KD_C_MAP_LATE          33u
#define KD_C_MAP_FULL          34u
#define KD_C_FRAME_SPLIT       35u

/* EVENT FIFO ENTRY */
#define KD_EV_CODE_SHIFT       28
#define KD_EV_CODE_MASK        (0xfu << KD_EV_CODE_SHIFT)
#define KD_EV_INFO_SHIFT       8
#define KD_EV_INFO_MASK        (0xffffu << KD_EV_INFO_SHIFT)
#define KD_EV_ID_MASK          0xffu
#define KD_EV_ID_UNDECODED     0xffu /* ROGUE with an undecoded source */
#define KD_EVT_COUNT_MASK      0x3fu

/* EVENT CODES */
#define KD_EVC_QUARANTINE      1u
#define KD_EVC_ROGUE           2u
#define KD_EVC_RANGE_FAIL      3u
#define KD_EVC_DRAIN_DONE      4u
#define KD_EVC_RANGED          5u
#define KD_EVC_OVERLAP         6u
#define KD_EVC_MISS_QUAR       7u /* info is the miss count */

/* REGISTRATION FIFO ENTRY */
#define KD_REGF_COUNT_MASK     0x1fu
#define KD_REGF1_MAC_HI_MASK   0xffffu
#define KD_REGF1_RTT_SHIFT     16
#define KD_REGF1_RTT_MASK      (0xffffu << KD_REGF1_RTT_SHIFT)

/* STAT_CMD */
#define KD_STAT_CMD_INDEX_MASK 0xffu
#define KD_STAT_CMD_CLEAR      8u
#define KD_STAT_CMD_BUSY       31u

/* m_map RECORDS (framed build); entry types are the GATE record types */
#define KD_MT_HEADER           8u
#define KD_M_BUNDLE            123u
#define KD_M_MORE              122u
#define KD_M_CONT              121u

#endif
