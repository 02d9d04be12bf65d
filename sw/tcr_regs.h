#ifndef TCR_REGS_H
#define TCR_REGS_H

/* Register map of the Tucuman-RDC read data path, byte addresses on APB. */

#define TCR_ID                 0x000u
#define TCR_STATUS             0x004u
#define TCR_EVT_STICKY         0x008u
#define TCR_ZONE_VALID         0x010u
#define TCR_ZONE_COMMIT        0x014u
#define TCR_SYNC_QUAL          0x020u
#define TCR_SYNC_ACQ_LIMIT     0x024u
#define TCR_SYNC_WINDOW        0x028u
#define TCR_ERASE_CFG          0x02Cu
#define TCR_LOOP_CFG           0x030u
#define TCR_TAP_CTRL           0x034u
#define TCR_SYNC_POS           0x040u
#define TCR_LOOP_FREQ          0x044u
#define TCR_EQ_GAIN            0x048u
#define TCR_EQ_DC              0x04Cu
#define TCR_EQ_TAP(t)          (0x050u + 4u * (t))
#define TCR_CNT_CORRECTED      0x080u
#define TCR_CNT_ERASURES       0x084u
#define TCR_CNT_FAILED         0x088u
#define TCR_CNT_DELIVERED      0x08Cu
#define TCR_CNT_TIMEOUT        0x090u
#define TCR_CNT_OVERRUN        0x094u
#define TCR_CNT_ABORT          0x098u
#define TCR_ZONE_SHADOW        0x1000u
#define TCR_ZONE_ACTIVE        0x1800u

/* zone z, word w, 32-bit part d of a 256-bit zone word */
#define TCR_ZONE_ADDR(base, z, w, d) ((base) + 0x80u * (z) + 0x20u * (w) + 4u * (d))

#define TCR_ID_VALUE           0x54435244u

/* STATUS */
#define TCR_STATUS_INIT_DONE   (1u << 0)
#define TCR_STATUS_SYNC_SHIFT  1
#define TCR_STATUS_SYNC_MASK   (7u << 1)

/* EVT_STICKY */
#define TCR_EVT_SYNC_FOUND     (1u << 0)
#define TCR_EVT_SYNC_TIMEOUT   (1u << 1)
#define TCR_EVT_SECTOR_END     (1u << 2)
#define TCR_EVT_ABORT          (1u << 3)
#define TCR_EVT_OVERRUN        (1u << 4)
#define TCR_EVT_ZONE_ERROR     (1u << 5)

/* reset values */
#define TCR_SYNC_QUAL_RESET        0x30u
#define TCR_SYNC_ACQ_LIMIT_RESET   0x800u
#define TCR_SYNC_WINDOW_RESET      0x200u
#define TCR_ERASE_CFG_RESET        0x2826u
#define TCR_LOOP_FREQ_RESET        0x1000000u

/* ERASE_CFG */
#define TCR_ERASE_THR_EDC_SHIFT    0
#define TCR_ERASE_THR_LOW_SHIFT    4
#define TCR_ERASE_CAP_SHIFT        8

/* LOOP_CFG */
#define TCR_LOOP_FREEZE_TIMING     (1u << 0)
#define TCR_LOOP_FREEZE_GAIN       (1u << 1)
#define TCR_LOOP_FREEZE_DC         (1u << 2)
#define TCR_LOOP_FREEZE_LMS        (1u << 3)

/* TAP_CTRL */
#define TCR_TAP_ENABLE             (1u << 0)

/* zone fields: bit offset into the 1,024-bit zone and width */
#define TCR_F_OMEGA            0
#define TCR_W_OMEGA            26
#define TCR_F_START_PHASE      26
#define TCR_W_START_PHASE      24
#define TCR_F_KP_ACQ           50
#define TCR_F_KI_ACQ           55
#define TCR_F_KP_TRK           60
#define TCR_F_KI_TRK           65
#define TCR_W_LOOP_SHIFT       5
#define TCR_F_EQ_TAP(t)        (70 + 10 * (t))
#define TCR_W_EQ_TAP           10
#define TCR_F_EQ_GAIN          170
#define TCR_W_EQ_GAIN          10
#define TCR_F_EQ_DC            180
#define TCR_W_EQ_DC            8
#define TCR_F_SLICE_THR        188
#define TCR_W_SLICE_THR        8
#define TCR_F_LMS_SHIFT        196
#define TCR_F_GAIN_SHIFT       200
#define TCR_F_DC_SHIFT         204
#define TCR_W_ADAPT_SHIFT      4
#define TCR_F_TRACK_DELAY      208
#define TCR_W_TRACK_DELAY      8
#define TCR_F_DET_Q(m, j)      (256 + 10 * (3 * (m) + (j)))
#define TCR_W_DET_Q            10
#define TCR_F_DET_THR(c, b)    (346 + 12 * (5 * (c) + (b)))
#define TCR_W_DET_THR          12
#define TCR_F_RESP(i)          (466 + 8 * (i))
#define TCR_W_RESP             8
#define TCR_F_DTAB(c)          (512 + 32 * (c))
#define TCR_W_DTAB             32
#define TCR_F_REL_SCALE(b)     (576 + 8 * (b))
#define TCR_W_REL_SCALE        8
#define TCR_F_REL_SHIFT        616
#define TCR_W_REL_SHIFT        4

#endif
