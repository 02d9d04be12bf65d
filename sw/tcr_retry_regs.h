#ifndef TCR_RETRY_REGS_H
#define TCR_RETRY_REGS_H

/* Register map of the Tucuman-RDC retry decoder, byte addresses on its own APB port. */

#define TCR_RETRY_ID               0x00u
#define TCR_RETRY_CTRL             0x04u
#define TCR_RETRY_STATUS           0x08u
#define TCR_RETRY_EVT_STICKY       0x0Cu
#define TCR_RETRY_CFG              0x10u
#define TCR_RETRY_TRIAL_COUNT      0x14u
#define TCR_RETRY_TRIAL(i)         (0x20u + 4u * (i))
#define TCR_RETRY_CNT_CAPTURED     0x40u
#define TCR_RETRY_CNT_DELIVERED    0x44u
#define TCR_RETRY_CNT_FAILED       0x48u
#define TCR_RETRY_CNT_RECOVERED    0x4Cu
#define TCR_RETRY_CNT_DROPPED      0x50u
#define TCR_RETRY_CNT_TRIALS       0x54u

#define TCR_RETRY_ID_VALUE         0x54435252u
#define TCR_RETRY_TABLE_ENTRIES    8u

/* CTRL */
#define TCR_RETRY_CTRL_ENABLE      (1u << 0)
#define TCR_RETRY_CTRL_RESET       0x1u

/* STATUS */
#define TCR_RETRY_STATUS_SLOT_BUSY(s)  (1u << (s))
#define TCR_RETRY_STATUS_DECODE_BUSY   (1u << 2)

/* EVT_STICKY */
#define TCR_RETRY_EVT_OVERRUN      (1u << 0)
#define TCR_RETRY_EVT_PROTOCOL     (1u << 1)

/* RETRY_CFG */
#define TCR_RETRY_CFG_RESET        0x102u
#define TCR_RETRY_MARGIN_SHIFT     0
#define TCR_RETRY_MARGIN_MASK      (0xFu << 0)
#define TCR_RETRY_WINDOW_SHIFT     8
#define TCR_RETRY_WINDOW_MASK      (0x3u << 8)

/* TRIAL_COUNT */
#define TCR_RETRY_COUNT_MASK       0xFu
#define TCR_RETRY_COUNT_RESET      0x8u

/* TRIAL */
#define TCR_RETRY_TRIAL_K_SHIFT    0
#define TCR_RETRY_TRIAL_K_MASK     (0x3Fu << 0)
#define TCR_RETRY_TRIAL_K_CAND     63u
#define TCR_RETRY_TRIAL_SUSPECT    (1u << 8)

/* TRIAL reset values, entries 0 to 7 */
#define TCR_RETRY_TRIAL_RESET \
  { 0x020u, 0x018u, 0x010u, 0x008u, 0x000u, 0x124u, 0x114u, 0x108u }

#endif
