#ifndef TCR_SERVO_REGS_H
#define TCR_SERVO_REGS_H

/* Register map of the Tucuman-RDC servo demodulator, byte addresses on its own APB port. */

#define TCR_SERVO_ID               0x000u
#define TCR_SERVO_CTRL             0x004u
#define TCR_SERVO_STATUS           0x008u
#define TCR_SERVO_PERIOD_EST       0x00Cu
#define TCR_SERVO_FORMAT           0x010u
#define TCR_SERVO_SAM              0x014u
#define TCR_SERVO_QUAL             0x018u
#define TCR_SERVO_WINDOW           0x01Cu
#define TCR_SERVO_GATE_LEAD        0x020u
#define TCR_SERVO_EVENTS           0x024u
#define TCR_SERVO_TB_LO            0x028u
#define TCR_SERVO_TB_HI            0x02Cu
#define TCR_SERVO_CNT_WEDGES       0x030u
#define TCR_SERVO_CNT_SAMS         0x034u
#define TCR_SERVO_CNT_MISSES       0x038u
#define TCR_SERVO_CNT_PARITY       0x03Cu
#define TCR_SERVO_CNT_LOST         0x040u
#define TCR_SERVO_RESULT(w)        (0x080u + 4u * (w))
#define TCR_SERVO_ZONE_FREQ(z)     (0x100u + 8u * (z))
#define TCR_SERVO_ZONE_PERIOD(z)   (0x104u + 8u * (z))

#define TCR_SERVO_ID_VALUE         0x54435356u
#define TCR_SERVO_RESULT_WORDS     9u
#define TCR_SERVO_ZONES            16u

/* CTRL */
#define TCR_SERVO_CTRL_ENABLE      (1u << 0)
#define TCR_SERVO_CTRL_SEARCH      (1u << 1)

/* STATUS */
#define TCR_SERVO_STATUS_MODE_SHIFT      0
#define TCR_SERVO_STATUS_MODE_MASK       (0x3u << 0)
#define TCR_SERVO_STATUS_GATE            (1u << 2)
#define TCR_SERVO_STATUS_MISSES_SHIFT    4
#define TCR_SERVO_STATUS_MISSES_MASK     (0xFu << 4)
#define TCR_SERVO_STATUS_HELD            (1u << 8)
#define TCR_SERVO_STATUS_EXPECTED_SHIFT  16
#define TCR_SERVO_STATUS_EXPECTED_MASK   (0x3FFu << 16)

#define TCR_SERVO_MODE_IDLE        0u
#define TCR_SERVO_MODE_SEARCH      1u
#define TCR_SERVO_MODE_TRACK       2u

/* PERIOD_EST */
#define TCR_SERVO_PERIOD_EST_MASK  0x0FFFFFFFu

/* FORMAT */
#define TCR_SERVO_FORMAT_RESET     0x00082010u
#define TCR_SERVO_PAD_SHIFT        0
#define TCR_SERVO_PAD_MASK         (0xFFu << 0)
#define TCR_SERVO_BURST_SHIFT      8
#define TCR_SERVO_BURST_MASK       (0xFFu << 8)
#define TCR_SERVO_GAP_SHIFT        16
#define TCR_SERVO_GAP_MASK         (0xFFu << 16)

/* SAM */
#define TCR_SERVO_SAM_RESET              0x0100F1A4u
#define TCR_SERVO_SAM_PATTERN_SHIFT      0
#define TCR_SERVO_SAM_PATTERN_MASK       (0xFFFFu << 0)
#define TCR_SERVO_WEDGE_COUNT_SHIFT      16
#define TCR_SERVO_WEDGE_COUNT_MASK       (0x3FFu << 16)

/* QUAL */
#define TCR_SERVO_QUAL_RESET             0x40141F40u
#define TCR_SERVO_QUAL_THR_SHIFT         0
#define TCR_SERVO_QUAL_THR_MASK          (0xFFFFu << 0)
#define TCR_SERVO_QUAL_COUNT_SHIFT       16
#define TCR_SERVO_QUAL_COUNT_MASK        (0xFu << 16)
#define TCR_SERVO_SAM_ERRORS_SHIFT       20
#define TCR_SERVO_SAM_ERRORS_MASK        (0x3u << 20)
#define TCR_SERVO_SAM_SEARCH_SHIFT       24
#define TCR_SERVO_SAM_SEARCH_MASK        (0xFFu << 24)

/* WINDOW */
#define TCR_SERVO_WINDOW_RESET           0x04003080u
#define TCR_SERVO_SAM_TOL_SHIFT          0
#define TCR_SERVO_SAM_TOL_MASK           (0xFFFu << 0)
#define TCR_SERVO_MISS_LIMIT_SHIFT       12
#define TCR_SERVO_MISS_LIMIT_MASK        (0xFu << 12)
#define TCR_SERVO_SEARCH_LIMIT_SHIFT     16
#define TCR_SERVO_SEARCH_LIMIT_MASK      (0xFFFFu << 16)

/* GATE_LEAD */
#define TCR_SERVO_GATE_LEAD_RESET        0x00000800u
#define TCR_SERVO_GATE_LEAD_MASK         0x000FFFFFu

/* EVENTS */
#define TCR_SERVO_EVT_SAM_FOUND          (1u << 0)
#define TCR_SERVO_EVT_RESULT             (1u << 1)
#define TCR_SERVO_EVT_MISS               (1u << 2)
#define TCR_SERVO_EVT_LOST               (1u << 3)
#define TCR_SERVO_EVT_SEARCH_TIMEOUT     (1u << 4)
#define TCR_SERVO_EVT_LATE_GATE          (1u << 5)
#define TCR_SERVO_EVT_ZONE_CHANGE        (1u << 6)
#define TCR_SERVO_EVT_ALL                0x7Fu

/* TB_HI */
#define TCR_SERVO_TB_HI_MASK             0xFFu

/* RESULT0 */
#define TCR_SERVO_R0_FOUND               (1u << 0)
#define TCR_SERVO_R0_COASTED             (1u << 1)
#define TCR_SERVO_R0_LOST                (1u << 2)
#define TCR_SERVO_R0_ZONE_CHANGE         (1u << 3)
#define TCR_SERVO_R0_RESTART             (1u << 4)
#define TCR_SERVO_R0_PARITY_ERR          (1u << 5)
#define TCR_SERVO_R0_WEDGE_MISMATCH      (1u << 6)
#define TCR_SERVO_R0_ZERO_DEN            (1u << 7)
#define TCR_SERVO_R0_MODE_SHIFT          8
#define TCR_SERVO_R0_MODE_MASK           (0x3u << 8)
#define TCR_SERVO_R0_ZONE_SHIFT          10
#define TCR_SERVO_R0_ZONE_MASK           (0xFu << 10)
#define TCR_SERVO_R0_REL_MIN_SHIFT       16
#define TCR_SERVO_R0_REL_MIN_MASK        (0xFFu << 16)

/* RESULT1 */
#define TCR_SERVO_R1_TRACK_SHIFT         0
#define TCR_SERVO_R1_TRACK_MASK          (0xFFFFFu << 0)
#define TCR_SERVO_R1_WEDGE_SHIFT         20
#define TCR_SERVO_R1_WEDGE_MASK          (0x3FFu << 20)

/* RESULT2, RESULT3 and RESULT6: low and high half */
#define TCR_SERVO_HALF_LO_SHIFT          0
#define TCR_SERVO_HALF_LO_MASK           (0xFFFFu << 0)
#define TCR_SERVO_HALF_HI_SHIFT          16
#define TCR_SERVO_HALF_HI_MASK           (0xFFFFu << 16)

/* PES_N and PES_Q fraction bits */
#define TCR_SERVO_PES_FRAC_BITS          14

/* ZONE_FREQ and ZONE_PERIOD */
#define TCR_SERVO_ZONE_FREQ_RESET        0x00200000u
#define TCR_SERVO_ZONE_FREQ_MASK         0x00FFFFFFu
#define TCR_SERVO_ZONE_PERIOD_RESET      0x007D0000u
#define TCR_SERVO_ZONE_PERIOD_MASK       0x0FFFFFFFu

#endif
