/* ============================================================================
 * hsm_regs.h : Hongshui-ME register offsets, fields and resets
 * ============================================================================
 */

#ifndef HSM_REGS_H
#define HSM_REGS_H

/* ============================================================================
 * Offsets (bytes from the APB base)
 * ============================================================================
 */

#define HSM_ID                         0x000u
#define HSM_CTRL                       0x004u
#define HSM_STATUS                     0x008u
#define HSM_PORT_ENABLE                0x00Cu
#define HSM_LANE_ENABLE                0x010u
#define HSM_HOLD_WINDOW                0x014u
#define HSM_MAX_QUANTITY               0x018u
#define HSM_ACTIVITY                   0x01Cu
#define HSM_SEQ_BASE_LO                0x020u
#define HSM_SEQ_BASE_HI                0x024u
#define HSM_NEXT_SEQ_LO                0x028u
#define HSM_NEXT_SEQ_HI                0x02Cu
#define HSM_JRN_BASE_LO                0x030u
#define HSM_JRN_BASE_HI                0x034u
#define HSM_JRN_PAGES_LOG2             0x038u
#define HSM_JRN_IDLE_FLUSH             0x03Cu
#define HSM_JRN_COMMIT_LO              0x040u
#define HSM_JRN_COMMIT_HI              0x044u
#define HSM_JRN_CONSUMER_LO            0x048u
#define HSM_JRN_CONSUMER_HI            0x04Cu
#define HSM_JRN_STATUS                 0x050u
#define HSM_JRN_RETRY                  0x054u
#define HSM_KILL_SESSION               0x060u
#define HSM_SESS_INDEX                 0x080u
#define HSM_SESS_DATA0                 0x084u
#define HSM_SESS_DATA1                 0x088u
#define HSM_SESS_DATA2                 0x08Cu
#define HSM_SESS_DATA3                 0x090u
#define HSM_SESS_FLAGS                 0x094u
#define HSM_SESS_CMD                   0x098u
#define HSM_INSTR_INDEX                0x0A0u
#define HSM_INSTR_BASE                 0x0A4u
#define HSM_INSTR_REF                  0x0A8u
#define HSM_INSTR_INFO                 0x0ACu
#define HSM_INSTR_CMD                  0x0B0u
#define HSM_INSTR_LEGS                 0x0B4u
#define HSM_INSTR_STATUS               0x0B8u
#define HSM_MIRROR_CTRL                0x0C0u
#define HSM_MIRROR_IDLE                0x0C4u
#define HSM_MIRROR_STATUS              0x0C8u
#define HSM_MIRROR_FAIL_INTERVAL       0x0CCu
#define HSM_MIRROR_FAIL_FIRST_LO       0x0D0u
#define HSM_MIRROR_FAIL_FIRST_HI       0x0D4u
#define HSM_MIRROR_FAIL_LAST_LO        0x0D8u
#define HSM_MIRROR_FAIL_LAST_HI        0x0DCu
#define HSM_MIRROR_LAST_COMPARED       0x0E0u

/* Counters are 64-bit LO/HI pairs. Reading LO latches HI. */
#define HSM_CNT_RELEASED               0x100u
#define HSM_CNT_LATE                   0x108u
#define HSM_CNT_STALL_JOURNAL          0x110u
#define HSM_CNT_STALL_ROUTER           0x118u
#define HSM_CNT_REPORTS                0x120u
#define HSM_CNT_REJECTS                0x128u
#define HSM_CNT_FILLS                  0x130u
#define HSM_CNT_MD_UPDATES             0x138u
#define HSM_CNT_MIR_RECORDS            0x140u
#define HSM_CNT_MIR_INTERVALS          0x148u
#define HSM_CNT_MIR_COMPARED           0x150u
#define HSM_CNT_MIR_DISCARDED          0x158u
#define HSM_CNT_MIR_DROPPED            0x160u
#define HSM_CNT_HI                     0x004u

/* Port counters at HSM_PORT_CNT(p) + counter, lane counters likewise */
#define HSM_PORT_CNT_BASE              0x200u
#define HSM_PORT_CNT_STRIDE            0x020u
#define HSM_PORT_CNT(p)                (HSM_PORT_CNT_BASE + HSM_PORT_CNT_STRIDE * (p))
#define HSM_PORT_ACCEPTED              0x000u
#define HSM_PORT_REJECTED              0x008u
#define HSM_PORT_THROTTLED             0x010u
#define HSM_PORT_LATE                  0x018u

#define HSM_LANE_CNT_BASE              0x400u
#define HSM_LANE_CNT_STRIDE            0x040u
#define HSM_LANE_CNT(l)                (HSM_LANE_CNT_BASE + HSM_LANE_CNT_STRIDE * (l))
#define HSM_LANE_ADDS                  0x000u
#define HSM_LANE_CANCELS               0x008u
#define HSM_LANE_FILLS                 0x010u
#define HSM_LANE_UNCROSSES             0x018u
#define HSM_LANE_RESTING               0x020u
#define HSM_LANE_FREE_SLOTS            0x028u

/* ============================================================================
 * Fields
 * ============================================================================
 */

#define HSM_ID_VALUE                   0x48530101u
#define HSM_ID_BLOCK_MASK              0xFFFF0000u
#define HSM_ID_BLOCK_SHIFT             16u
#define HSM_ID_MAJOR_MASK              0x0000FF00u
#define HSM_ID_MAJOR_SHIFT             8u
#define HSM_ID_MINOR_MASK              0x000000FFu
#define HSM_ID_MINOR_SHIFT             0u
#define HSM_ID_BLOCK_CODE              0x4853u
#define HSM_ID_MAJOR                   1u
#define HSM_ID_MINOR                   1u

#define HSM_CTRL_RUN                   0x00000001u

#define HSM_STATUS_IDLE                0x00000001u
#define HSM_STATUS_JRN_ERROR           0x00000002u
#define HSM_STATUS_JRN_IDLE            0x00000004u

#define HSM_PORT_ENABLE_MASK           0x0000FFFFu
#define HSM_LANE_ENABLE_MASK           0x0000000Fu
#define HSM_HOLD_WINDOW_MASK           0x00001FFFu
#define HSM_MAX_QUANTITY_MASK          0x0000FFFFu

#define HSM_ACTIVITY_JOURNAL           0x00000001u
#define HSM_ACTIVITY_REPORT            0x00000002u
#define HSM_ACTIVITY_MARKET_DATA       0x00000004u

#define HSM_JRN_BASE_LO_MASK           0xFFFFF000u
#define HSM_JRN_BASE_HI_MASK           0x0000FFFFu
#define HSM_JRN_PAGES_LOG2_MASK        0x0000001Fu
#define HSM_JRN_IDLE_FLUSH_MASK        0x0000FFFFu

#define HSM_JRN_STATUS_ERROR           0x00000001u
#define HSM_JRN_STATUS_FAILED          0x000000F0u
#define HSM_JRN_STATUS_FAILED_SHIFT    4u

#define HSM_JRN_RETRY_GO               0x00000001u

#define HSM_KILL_SESSION_MASK          0x00000FFFu

#define HSM_SESS_INDEX_MASK            0x00000FFFu
#define HSM_SESS_INDEX_PORT_SHIFT      8u
#define HSM_SESS_FLAGS_CONFIGURED      0x00000001u
#define HSM_SESS_FLAGS_ENABLED         0x00000002u
#define HSM_SESS_FLAGS_KILLED          0x00000004u

/* Session entry words (SESS_DATA0 holds bits 31:0) */
#define HSM_SESS_FIRM_MASK             0x00000FFFu
#define HSM_SESS_PRIV_CONTROL          0x00001000u
#define HSM_SESS_PRIV_FIRM             0x00002000u

/* Throttle interval bits 15:0 in SESS_DATA0, 19:16 in SESS_DATA1 */
#define HSM_SESS_INTERVAL_LO_SHIFT     16u
#define HSM_SESS_INTERVAL_LO_MASK      0xFFFF0000u
#define HSM_SESS_INTERVAL_HI_MASK      0x0000000Fu

/* Throttle depth in SESS_DATA1, tat in SESS_DATA2 (low) and SESS_DATA3 */
#define HSM_SESS_DEPTH_SHIFT           4u
#define HSM_SESS_DEPTH_MASK            0xFFFFFFF0u

#define HSM_INSTR_INDEX_MASK           0x000003FFu
#define HSM_INSTR_BASE_MAX             0x7FFFFF00u
#define HSM_INSTR_INFO_LANE_MASK       0x00000003u
#define HSM_INSTR_INFO_LANE_SHIFT      0u
#define HSM_INSTR_INFO_LOCAL_MASK      0x000003FCu
#define HSM_INSTR_INFO_LOCAL_SHIFT     2u
#define HSM_INSTR_INFO_PHASE_MASK      0x00000C00u
#define HSM_INSTR_INFO_PHASE_SHIFT     10u
#define HSM_INSTR_INFO_CONFIGURED      0x00001000u
#define HSM_INSTR_INFO_SPREAD          0x00002000u
#define HSM_INSTR_INFO_LINK0_VALID     0x00004000u
#define HSM_INSTR_INFO_LINK1_VALID     0x00008000u

/* Spread legs, or the spreads of an outright */
#define HSM_INSTR_LEGS_LINK0_MASK      0x000003FFu
#define HSM_INSTR_LEGS_LINK0_SHIFT     0u
#define HSM_INSTR_LEGS_LINK1_MASK      0x03FF0000u
#define HSM_INSTR_LEGS_LINK1_SHIFT     16u

/* INSTR_STATUS outcome of the last INSTR_CMD write */
#define HSM_INSTR_STATUS_MASK          0x0000000Fu
#define HSM_TABLE_OK                   0u
#define HSM_TABLE_RUNNING              1u
#define HSM_TABLE_LEGS                 2u
#define HSM_TABLE_LEG_FULL             3u
#define HSM_TABLE_SAME_LEGS            4u
#define HSM_TABLE_SLOTS                5u
#define HSM_TABLE_LOCKED               6u
#define HSM_TABLE_OPEN                 7u

#define HSM_PHASE_CLOSED               0u
#define HSM_PHASE_PREOPEN              1u
#define HSM_PHASE_OPEN                 2u
#define HSM_PHASE_HALTED               3u

/* MIRROR_CTRL, INTERVAL is log2 of the records in an interval */
#define HSM_MIRROR_CTRL_MODE_MASK      0x00000003u
#define HSM_MIRROR_CTRL_MODE_SHIFT     0u
#define HSM_MIRROR_CTRL_QUIET          0x00000010u
#define HSM_MIRROR_CTRL_INTERVAL_MASK  0x00001F00u
#define HSM_MIRROR_CTRL_INTERVAL_SHIFT 8u
#define HSM_MIRROR_INTERVAL_MIN        2u
#define HSM_MIRROR_INTERVAL_MAX        16u
#define HSM_MIRROR_MODE_OFF            0u
#define HSM_MIRROR_MODE_PRIMARY        1u
#define HSM_MIRROR_MODE_STANDBY        2u

#define HSM_MIRROR_IDLE_MASK           0x0000FFFFu
#define HSM_MIRROR_IDLE_MIN            3u

#define HSM_MIRROR_STATUS_LINK_ERROR   0x00000001u
#define HSM_MIRROR_STATUS_CAUSE        0x0000000Eu
#define HSM_MIRROR_STATUS_CAUSE_SHIFT  1u
#define HSM_MIRROR_STATUS_MISMATCH_RPT 0x00000010u
#define HSM_MIRROR_STATUS_MISMATCH_MD  0x00000020u
#define HSM_MIRROR_STATUS_COMPARED     0x00000040u
#define HSM_MIRROR_STATUS_IN_FLIGHT    0x00000080u
#define HSM_MIRROR_STATUS_HELD         0x00000100u
#define HSM_MIRROR_STATUS_STARTED      0x00000200u

/* MIRROR_STATUS.LINK_CAUSE, the first link error seen */
#define HSM_LINK_NONE                  0u
#define HSM_LINK_UNKNOWN_KIND          1u
#define HSM_LINK_BOUNDARY_ORDER        2u
#define HSM_LINK_DIGEST_ORDER          3u
#define HSM_LINK_BOUNDARY_SEQ          4u

/* SESS_CMD and INSTR_CMD */
#define HSM_CMD_READ                   1u
#define HSM_CMD_WRITE                  2u

/* ============================================================================
 * Reset values (all others are 0, STATUS reads IDLE and JRN_IDLE, and
 * FREE_SLOTS reads the lane size)
 * ============================================================================
 */

#define HSM_MAX_QUANTITY_RESET         0x0000FFFFu
#define HSM_ACTIVITY_RESET             0x00000007u
#define HSM_JRN_IDLE_FLUSH_RESET       0x00000040u
#define HSM_MIRROR_CTRL_RESET          0x00000800u
#define HSM_MIRROR_IDLE_RESET          0x00000040u

#endif /* HSM_REGS_H */
