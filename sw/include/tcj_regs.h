/* Tisdale-CJT register map */

#ifndef TCJ_REGS_H
#define TCJ_REGS_H

/* Control and status */
#define TCJ_ID              0x000u
#define TCJ_ID_VALUE        0x54434A01u
#define TCJ_BUILD           0x004u
#define TCJ_BUILD_N_ETA(v)   ((v) & 0xFFu)
#define TCJ_BUILD_N_PHI(v)   (((v) >> 8) & 0xFFu)
#define TCJ_BUILD_JET_WIN(v) (((v) >> 16) & 0xFu)
#define TCJ_BUILD_N_JET(v)   (((v) >> 20) & 0x1Fu)
#define TCJ_CTRL            0x008u
#define TCJ_CTRL_SOFT_RESET  (1u << 0)
#define TCJ_CTRL_PARITY_TEST (1u << 1)
#define TCJ_CTRL_CNT_CLEAR   (1u << 2)
#define TCJ_STATUS          0x00Cu
#define TCJ_STATUS_LIVE_BANK   (1u << 0)
#define TCJ_STATUS_ARM_PENDING (1u << 1)
#define TCJ_STATUS_IDLE_LOCKED (1u << 2)
#define TCJ_STATUS_SYNCED      (1u << 3)
#define TCJ_ORBIT_LENGTH    0x010u
#define TCJ_ORBIT_LENGTH_RESET 3564u
#define TCJ_ORBIT_LENGTH_MIN   2u
#define TCJ_SLOT            0x014u
#define TCJ_BUNCH           0x018u
#define TCJ_ORBIT           0x01Cu
#define TCJ_ARM             0x020u
#define TCJ_ARM_CANCEL      0x024u
#define TCJ_IRQ_STATUS      0x028u
#define TCJ_IRQ_ENABLE      0x02Cu
#define TCJ_IRQ_LANE         (1u << 0)
#define TCJ_IRQ_CRC          (1u << 1)
#define TCJ_IRQ_CAL_PARITY   (1u << 2)
#define TCJ_IRQ_JET_PARITY   (1u << 3)
#define TCJ_IRQ_MARKER       (1u << 4)
#define TCJ_IRQ_SWAP         (1u << 5)
#define TCJ_IRQ_UNLOCK       (1u << 6)
#define TCJ_IRQ_SLOT_DROP    (1u << 7)
#define TCJ_IRQ_TMR          (1u << 8)
#define TCJ_IRQ_SPY_FROZEN   (1u << 9)
#define TCJ_IRQ_PLAY_DONE    (1u << 10)
#define TCJ_LANE_LOCKED     0x030u
#define TCJ_LANE_FAIL       0x034u
#define TCJ_LANE_CRC        0x038u
#define TCJ_TIMING          0x03Cu
#define TCJ_TIMING_L(v)      ((v) & 0xFFu)
#define TCJ_TIMING_F(v)      (((v) >> 8) & 0xFu)
#define TCJ_TIMING_D_MIN(v)  (((v) >> 16) & 0xFFu)

/* Counters */
#define TCJ_CNT_LANE_FAIL   0x040u
#define TCJ_CNT_CRC         0x044u
#define TCJ_CNT_CAL_PARITY  0x048u
#define TCJ_CNT_JET_PARITY  0x04Cu
#define TCJ_CNT_MARKER      0x050u
#define TCJ_CNT_SLOT_DROP   0x054u
#define TCJ_CNT_FRAMES      0x058u
#define TCJ_CNT_TMR         0x05Cu
#define TCJ_LANE_CNT(l)     (0x100u + 4u * (l))
#define TCJ_LANE_CNT_FAILS(v) ((v) & 0xFFFFu)
#define TCJ_LANE_CNT_CRC(v)   (((v) >> 16) & 0xFFFFu)

/* Thresholds, idle bank (read-write) and live bank (read-only) */
#define TCJ_THR_IDLE        0x200u
#define TCJ_THR_LIVE        0x240u
#define TCJ_JET_SEED_THR    0x00u
#define TCJ_HT_THR          0x04u
#define TCJ_EG_SEED_THR     0x08u
#define TCJ_EG_CLUS_THR     0x0Cu
#define TCJ_EG_CUTS         0x10u
#define TCJ_EG_CUTS_HOE_MAX(v) ((unsigned)(v) & 0x7u)
#define TCJ_EG_CUTS_SHAPE_EN (1u << 8)
#define TCJ_EG_ISO          0x14u
#define TCJ_TAU_CLUS_THR    0x18u
#define TCJ_TAU_ISO         0x1Cu
#define TCJ_ISO(base, slope) (((unsigned)(slope) << 16) | ((unsigned)(base) & 0xFFFFu))

#define TCJ_JET_SEED_THR_RESET 320u
#define TCJ_HT_THR_RESET       120u
#define TCJ_EG_SEED_THR_RESET  128u
#define TCJ_EG_CLUS_THR_RESET  32u
#define TCJ_EG_CUTS_RESET      2u
#define TCJ_EG_ISO_RESET       TCJ_ISO(256u, 26u)
#define TCJ_TAU_CLUS_THR_RESET 32u
#define TCJ_TAU_ISO_RESET      TCJ_ISO(512u, 26u)

/* RAM windows of the idle bank */
#define TCJ_CAL_ROW(r, w)   (0x1000u + 0x40u * (r) + 4u * (w))
#define TCJ_JET_ROW(r, w)   (0x2000u + 0x20u * (r) + 4u * (w))
#define TCJ_CAL_MASK_WORDS(n_phi) ((n_phi) / 32u)
#define TCJ_CAL_GAIN_WORD(n_phi, g) ((n_phi) / 32u + (g) / 2u)
#define TCJ_JET_GAIN_WORD(g) ((g) / 2u)
#define TCJ_GAIN_SHIFT(g)   (16u * ((g) & 1u))
#define TCJ_GAIN_UNITY      512u

/* Spy pages, answered by the spy unit */
#define TCJ_SPY_BASE        0x3000u
/* Spy buffers and playback */
#define TCJ_SPY_CTRL        0x3000u
#define TCJ_SPY_CTRL_ARM     (1u << 0)
#define TCJ_SPY_CTRL_FREEZE  (1u << 1)
#define TCJ_SPY_CTRL_ARM_FRAME (1u << 2)
#define TCJ_SPY_STATUS      0x3004u
#define TCJ_SPY_STATUS_ARMED   (1u << 0)
#define TCJ_SPY_STATUS_FROZEN  (1u << 1)
#define TCJ_SPY_STATUS_HELD    (1u << 2)
#define TCJ_SPY_STATUS_PLAYING (1u << 3)
#define TCJ_SPY_STATUS_FRAME_ONLY (1u << 4)
#define TCJ_SPY_STATUS_FIRST_ROW(v) (((v) >> 8) & 0xFFu)
#define TCJ_SPY_STATUS_SLOT(v)      (((v) >> 16) & 0xFu)
#define TCJ_SPY_LANE        0x3008u
#define TCJ_SPY_COND        0x300Cu
#define TCJ_SPY_COND_BUNCH(b) ((unsigned)(b) & 0xFFFu)
#define TCJ_SPY_COND_BUNCH_EN (1u << 16)
#define TCJ_SPY_COND_ORBIT_EN (1u << 17)
#define TCJ_SPY_COND_ORBIT  0x3010u
#define TCJ_SPY_FLAG_MASK   0x3014u
#define TCJ_PLAY_CTRL       0x3018u
#define TCJ_PLAY_CTRL_START  (1u << 0)
#define TCJ_PLAY_CTRL_STOP   (1u << 1)
#define TCJ_PLAY_CFG        0x301Cu
#define TCJ_PLAY_CFG_VALUE(row, events, passes) \
  (((unsigned)(passes) << 16) | (((unsigned)(events) & 0x1Fu) << 8) | ((unsigned)(row) & 0xFFu))
#define TCJ_PLAY_CFG_RESET  0x00010100u
#define TCJ_SPY_RECORD(s, w) (0x3100u + 0x10u * (s) + 4u * (w))
#define TCJ_SPY_RECORD_BUNCH(v) ((v) & 0xFFFu)
#define TCJ_SPY_RECORD_TAG(v)   (((v) >> 12) & 0x7u)
#define TCJ_SPY_RECORD_BANK(v)  (((v) >> 15) & 0x1u)
#define TCJ_SPY_RECORD_VALID    (1u << 16)
#define TCJ_SPY_IN(r, w)    (0x4000u + 8u * (r) + 4u * (w))
#define TCJ_SPY_FRAME(r, v) (0x5000u + 0x20u * (r) + 4u * (v))
#define TCJ_SPY_IN_ROWS     256u
#define TCJ_SPY_EVENTS(n_eta)     (256u / (n_eta))
#define TCJ_SPY_FRAME_ROW(s, w)   (8u * (s) + (w))

/* Event flags in the frame */
#define TCJ_FLAG_LANE        (1u << 0)
#define TCJ_FLAG_CRC         (1u << 1)
#define TCJ_FLAG_CAL_PARITY  (1u << 2)
#define TCJ_FLAG_JET_PARITY  (1u << 3)
#define TCJ_FLAG_BUNCH       (1u << 4)
#define TCJ_FLAG_RESYNC      (1u << 5)
#define TCJ_FLAG_ET_SAT      (1u << 6)
#define TCJ_FLAG_HT_SAT      (1u << 7)
#define TCJ_FLAG_PLAYBACK    (1u << 8)

#endif
