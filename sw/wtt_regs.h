/* =============================================================================
 * wtt_regs.h : Wasatch-TTC register map
 * ============================================================================= */

#ifndef WTT_REGS_H
#define WTT_REGS_H

#include <stdint.h>

/* ---------------------------------------------------------------------------
 * Identification and control
 * --------------------------------------------------------------------------- */

#define WTT_ID                  0x000u
#define WTT_VERSION             0x004u
#define WTT_FEATURES            0x008u
#define WTT_CTRL                0x00Cu
#define WTT_ROLES               0x010u
#define WTT_SYNC_CFG            0x014u
#define WTT_XCHG_TIMEOUT        0x018u
#define WTT_RTT_MAX             0x01Cu
#define WTT_LINK_CFG            0x020u
#define WTT_DDMTD_CFG           0x024u
#define WTT_STATUS              0x028u
#define WTT_IRQ_STATUS          0x02Cu
#define WTT_IRQ_ENABLE          0x030u
#define WTT_PHASE               0x034u
#define WTT_FREQ0               0x038u
#define WTT_FREQ1               0x03Cu

#define WTT_ID_VALUE            0x57545443u

#define WTT_FEATURES_PORT1      (1u << 0)
#define WTT_FEATURES_PPS        (1u << 1)
#define WTT_FEATURES_EVENTS     (1u << 2)
#define WTT_FEATURES_LOG2N(v)   (((v) >> 8) & 0xFu)

#define WTT_CTRL_SERVO_EN       (1u << 0)
#define WTT_CTRL_PPS_EN         (1u << 1)
#define WTT_CTRL_EVENTS_EN      (1u << 2)

#define WTT_ROLE_DISABLED       0u
#define WTT_ROLE_MASTER         1u
#define WTT_ROLE_SLAVE          2u
#define WTT_ROLES_VALUE(p0, p1) (((p0) & 3u) | (((p1) & 3u) << 2))

#define WTT_SYNC_LOG2_MIN       14u
#define WTT_SYNC_LOG2_MAX       24u

#define WTT_LINK_CFG_UP_RUN(v)      ((v) & 0xFFu)
#define WTT_LINK_CFG_ERR_LIMIT(v)   (((v) & 0xFFu) << 8)
#define WTT_LINK_CFG_ERR_WINDOW(v)  (((v) & 0xFFu) << 16)

#define WTT_DDMTD_CFG_AVG_LOG2(v)   ((v) & 0x7u)
#define WTT_DDMTD_CFG_PHASE_TOL(v)  (((v) & 0xFFu) << 8)

#define WTT_STATUS_LINK_UP(p)       (1u << (p))
#define WTT_STATUS_PHASE_VALID(p)   (1u << (2 + (p)))
#define WTT_STATUS_FREQ_VALID(p)    (1u << (4 + (p)))
#define WTT_STATUS_FREQ_LOCK        (1u << 6)
#define WTT_STATUS_PHASE_LOCK       (1u << 7)
#define WTT_STATUS_HOLDOVER         (1u << 8)
#define WTT_STATUS_RAIL_HIGH        (1u << 9)
#define WTT_STATUS_RAIL_LOW         (1u << 10)
#define WTT_STATUS_SERVO_STATE(v)   (((v) >> 12) & 0x7u)
#define WTT_STATUS_STEP_BUSY        (1u << 15)
#define WTT_STATUS_SLEW_BUSY        (1u << 16)
#define WTT_STATUS_EPOCH(v)         (((v) >> 24) & 0xFFu)

#define WTT_SERVO_IDLE          0u
#define WTT_SERVO_FREQ          1u
#define WTT_SERVO_STEP          2u
#define WTT_SERVO_PHASE         3u
#define WTT_SERVO_HOLDOVER      4u

/* ---------------------------------------------------------------------------
 * Interrupts
 * --------------------------------------------------------------------------- */

#define WTT_IRQ_EVENT(i)        (1u << (i))
#define WTT_IRQ_EVENT_OVERFLOW(i) (1u << (4 + (i)))
#define WTT_IRQ_FREQ_LOCK       (1u << 8)
#define WTT_IRQ_PHASE_LOCK      (1u << 9)
#define WTT_IRQ_HOLDOVER        (1u << 10)
#define WTT_IRQ_LINK_UP(p)      (1u << (11 + (p)))
#define WTT_IRQ_LINK_DOWN(p)    (1u << (13 + (p)))
#define WTT_IRQ_XCHG_ERROR      (1u << 15)
#define WTT_IRQ_PPS             (1u << 16)
#define WTT_IRQ_RAIL            (1u << 17)
#define WTT_IRQ_STEP_REFUSED    (1u << 18)
#define WTT_IRQ_STEP_DONE       (1u << 19)

/* ---------------------------------------------------------------------------
 * Calibration, port p
 * --------------------------------------------------------------------------- */

#define WTT_CAL_BASE(p)         (0x040u + 0x020u * (p))
#define WTT_CAL_TX_FIXED(p)     (WTT_CAL_BASE(p) + 0x00u)
#define WTT_CAL_RX_FIXED(p)     (WTT_CAL_BASE(p) + 0x04u)
#define WTT_CAL_ALPHA(p)        (WTT_CAL_BASE(p) + 0x08u)
#define WTT_CAL_COMMIT(p)       (WTT_CAL_BASE(p) + 0x0Cu)
#define WTT_CAL_ACTIVE_TX(p)    (WTT_CAL_BASE(p) + 0x10u)
#define WTT_CAL_ACTIVE_RX(p)    (WTT_CAL_BASE(p) + 0x14u)
#define WTT_CAL_ACTIVE_ALPHA(p) (WTT_CAL_BASE(p) + 0x18u)

/* ---------------------------------------------------------------------------
 * Servo
 * --------------------------------------------------------------------------- */

#define WTT_FREQ_KP             0x080u
#define WTT_FREQ_KI             0x084u
#define WTT_PHASE_KP            0x088u
#define WTT_PHASE_KI            0x08Cu
#define WTT_FREQ_THRESH         0x090u
#define WTT_FREQ_UNLOCK         0x094u
#define WTT_PHASE_THRESH        0x098u
#define WTT_PHASE_UNLOCK        0x09Cu
#define WTT_STEP_THRESH         0x0A0u
#define WTT_RUNS                0x0A4u
#define WTT_MISSED_RUN          0x0A8u
#define WTT_DAC_MANUAL          0x0ACu
#define WTT_DAC_WORD            0x0B0u
#define WTT_INTEGRATOR          0x0B4u
#define WTT_SERVO_STATE         0x0B8u
#define WTT_FREQ_ERROR          0x0BCu
#define WTT_PHASE_BOUND         0x0ECu
#define WTT_BOUND_FREQ          0x0F8u
#define WTT_ENTRY_THRESH        0x0FCu

#define WTT_GAIN(mant, shift)   (((mant) & 0xFFFFu) | (((shift) & 0x1Fu) << 16))
#define WTT_RUNS_VALUE(freq_lock, phase_lock, unlock, step) \
  (((freq_lock) & 0xFFu) | (((phase_lock) & 0xFFu) << 8) | \
   (((unlock) & 0xFFu) << 16) | (((step) & 0xFFu) << 24))

/* ---------------------------------------------------------------------------
 * Time, step and slew
 * --------------------------------------------------------------------------- */

#define WTT_TIME_SEC_LO         0x0C0u  /* read takes the snapshot */
#define WTT_TIME_SEC_HI         0x0C4u
#define WTT_TIME_NS             0x0C8u
#define WTT_TIME_FRAC           0x0CCu

#define WTT_STEP_SEC_LO         0x0D0u
#define WTT_STEP_SEC_HI         0x0D4u
#define WTT_STEP_SUB_LO         0x0D8u
#define WTT_STEP_SUB_HI         0x0DCu
#define WTT_STEP_CMD            0x0E0u
#define WTT_SLEW_RATE           0x0E4u
#define WTT_SLEW_TOTAL          0x0E8u

#define WTT_STEP_CMD_RELATIVE   (1u << 0)
#define WTT_STEP_CMD_ABSOLUTE   (1u << 1)
#define WTT_STEP_CMD_BUSY       (1u << 0)
#define WTT_STEP_CMD_REFUSED    (1u << 1)
#define WTT_STEP_CMD_DONE       (1u << 2)

#define WTT_PPS_CFG             0x0F0u
#define WTT_EVENT_CFG           0x0F4u
#define WTT_EVENT_EDGE(i, mode) (((mode) & 3u) << (2 * (i)))

/* ---------------------------------------------------------------------------
 * Last exchange record, read REC_SEQ first
 * --------------------------------------------------------------------------- */

#define WTT_REC_SEQ             0x100u
#define WTT_REC_DELAY_LO        0x104u
#define WTT_REC_DELAY_HI        0x108u
#define WTT_REC_OFFSET_LO       0x10Cu
#define WTT_REC_OFFSET_HI       0x110u
#define WTT_REC_RTT_LO          0x114u
#define WTT_REC_RTT_HI          0x118u
#define WTT_REC_OFF_SEC_LO      0x11Cu
#define WTT_REC_OFF_SEC_HI      0x120u
#define WTT_REC_OFF_SUB_LO      0x124u
#define WTT_REC_OFF_SUB_HI      0x128u
#define WTT_REC_FLAGS           0x12Cu
#define WTT_REC_T_SEC_LO(i)     (0x140u + 0x10u * ((i) - 1u))  /* i = 1 to 4 */
#define WTT_REC_T_SEC_HI(i)     (WTT_REC_T_SEC_LO(i) + 0x4u)
#define WTT_REC_T_NS(i)         (WTT_REC_T_SEC_LO(i) + 0x8u)
#define WTT_REC_T_FRAC(i)       (WTT_REC_T_SEC_LO(i) + 0xCu)

#define WTT_REC_FLAGS_COARSE    (1u << 0)
#define WTT_REC_FLAGS_WIDE      (1u << 1)

/* ---------------------------------------------------------------------------
 * Counters, port p, a write clears
 * --------------------------------------------------------------------------- */

#define WTT_COUNT(p, j)         (0x180u + 0x40u * (p) + 4u * (j))

enum wtt_count_index {
  WTT_COUNT_EXCHANGE_OK    = 0,
  WTT_COUNT_RESP_DROP      = 1,
  WTT_COUNT_FREED          = 2,
  WTT_COUNT_SLOT_REUSE     = 3,
  WTT_COUNT_RTT_BAD        = 4,
  WTT_COUNT_EPOCH_BAD      = 5,
  WTT_COUNT_TIMEOUT        = 6,
  WTT_COUNT_UNKNOWN_SEQ    = 7,
  WTT_COUNT_EVENT_DROP     = 8,
  WTT_COUNT_MSG_BAD        = 9,
  WTT_COUNT_CODE_ERROR     = 10,
  WTT_COUNT_LINK_DOWN      = 11,
  WTT_COUNT_MARKER_REFUSED = 12
};

/* ---------------------------------------------------------------------------
 * Event FIFOs, input i, read DATA0 first
 * --------------------------------------------------------------------------- */

#define WTT_EVENT_BASE(i)       (0x200u + 0x20u * (i))
#define WTT_EVENT_STATUS(i)     (WTT_EVENT_BASE(i) + 0x00u)
#define WTT_EVENT_DATA0(i)      (WTT_EVENT_BASE(i) + 0x04u)
#define WTT_EVENT_DATA1(i)      (WTT_EVENT_BASE(i) + 0x08u)
#define WTT_EVENT_DATA2(i)      (WTT_EVENT_BASE(i) + 0x0Cu)
#define WTT_EVENT_DATA3(i)      (WTT_EVENT_BASE(i) + 0x10u)

#define WTT_EVENT_STATUS_LEVEL(v)     ((v) & 0xFu)
#define WTT_EVENT_STATUS_OVERFLOW     (1u << 8)
#define WTT_EVENT_STATUS_OVF_COUNT(v) (((v) >> 16) & 0xFFFFu)
#define WTT_EVENT_DATA1_VALID         (1u << 31)
#define WTT_EVENT_DATA1_RISING        (1u << 30)

#endif
