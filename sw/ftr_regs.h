/* =============================================================================
 * ftr_regs.h
 * Fafe-TR register offsets and fields
 * ============================================================================= */

#ifndef FTR_REGS_H
#define FTR_REGS_H

/* =============================================================================
 * Block control and status
 * ============================================================================= */

#define FTR_ID                        0x0000u
#define FTR_VERSION                   0x0004u
#define FTR_BUILD                     0x0008u
#define FTR_CTRL                      0x0010u
#define FTR_JUMP_LO                   0x0014u
#define FTR_JUMP_HI                   0x0018u
#define FTR_JUMP_CMD                  0x001Cu
#define FTR_STATUS                    0x0040u
#define FTR_TS_LO                     0x0044u
#define FTR_TS_HI                     0x0048u
#define FTR_TOD_LO                    0x004Cu
#define FTR_TOD_HI                    0x0050u
#define FTR_OFFSET_LO                 0x0054u
#define FTR_OFFSET_HI                 0x0058u
#define FTR_DELAY_LO                  0x005Cu
#define FTR_DELAY_HI                  0x0060u
#define FTR_CORRECTION                0x0064u
#define FTR_STRAY_SAMPLES             0x0068u

#define FTR_ID_VALUE                  0x46545231u
#define FTR_VERSION_VALUE             0x00010000u

#define FTR_BUILD_CHANNELS_SHIFT      0
#define FTR_BUILD_CHANNELS_MASK       0x000000FFu
#define FTR_BUILD_LINKS_SHIFT         8
#define FTR_BUILD_LINKS_MASK          0x00000F00u

#define FTR_CTRL_SERVO_ENABLE         0x00000001u
#define FTR_CTRL_PREFERRED_LINK_SHIFT 4
#define FTR_CTRL_PREFERRED_LINK_MASK  0x00000010u
#define FTR_CTRL_STATS_CLEAR          0x00000100u
#define FTR_CTRL_RESET                0x00000001u

#define FTR_JUMP_HI_MASK              0x0000FFFFu
#define FTR_JUMP_CMD_GO               0x00000001u

#define FTR_STATUS_SERVO_STATE_SHIFT  0
#define FTR_STATUS_SERVO_STATE_MASK   0x00000007u
#define FTR_STATUS_LOCKED             0x00000010u
#define FTR_STATUS_HOLDOVER           0x00000020u
#define FTR_STATUS_ACTIVE_LINK        0x00000100u
#define FTR_STATUS_LINK0_UP           0x00010000u
#define FTR_STATUS_LINK1_UP           0x00020000u

#define FTR_SERVO_STATE_FREE          0u
#define FTR_SERVO_STATE_STEP          1u
#define FTR_SERVO_STATE_FREQ          2u
#define FTR_SERVO_STATE_PHASE         3u
#define FTR_SERVO_STATE_LOCKED        4u
#define FTR_SERVO_STATE_HOLDOVER      5u

/* =============================================================================
 * Interrupts
 * ============================================================================= */

#define FTR_IRQ_STATUS                0x0080u
#define FTR_IRQ_ENABLE                0x0084u

#define FTR_IRQ_LOCK                  0x00000001u
#define FTR_IRQ_UNLOCK                0x00000002u
#define FTR_IRQ_HOLDOVER              0x00000004u
#define FTR_IRQ_FAILOVER              0x00000008u
#define FTR_IRQ_LINK_DOWN             0x00000010u
#define FTR_IRQ_JUMP                  0x00000020u
#define FTR_IRQ_OVERFLOW              0x00000040u
#define FTR_IRQ_SYNC_SLIP             0x00000080u

/* =============================================================================
 * Servo
 * ============================================================================= */

#define FTR_STEP_THRESHOLD            0x0100u
#define FTR_LOCK_THRESHOLD            0x0104u
#define FTR_SLEW_LIMIT                0x0108u
#define FTR_SERVO_GAINS               0x010Cu
#define FTR_SERVO_COUNTS              0x0110u
#define FTR_DELAY_MARGIN              0x0114u

#define FTR_STEP_THRESHOLD_RESET      0x00051EB8u
#define FTR_LOCK_THRESHOLD_RESET      0x0000029Fu
#define FTR_SLEW_LIMIT_RESET          0x00200000u
#define FTR_SERVO_GAINS_RESET         0x0000D683u
#define FTR_SERVO_COUNTS_RESET        0x00004040u
#define FTR_DELAY_MARGIN_RESET        0x00000FBBu

#define FTR_SERVO_GAINS_KP_ACQUIRE_SHIFT    0
#define FTR_SERVO_GAINS_KI_ACQUIRE_SHIFT    4
#define FTR_SERVO_GAINS_KP_TRACK_SHIFT      8
#define FTR_SERVO_GAINS_KI_TRACK_SHIFT      12
#define FTR_SERVO_GAINS_FIELD_MASK          0xFu
#define FTR_SERVO_COUNTS_FREQ_SHIFT         0
#define FTR_SERVO_COUNTS_LOCK_SHIFT         8
#define FTR_SERVO_COUNTS_FIELD_MASK         0xFFu

/* =============================================================================
 * Burst
 * ============================================================================= */

#define FTR_BURST_CTRL                0x0140u
#define FTR_HORIZON                   0x0144u
#define FTR_DEADLINE_MARGIN           0x0148u

#define FTR_BURST_CTRL_SYNC_SHIFT_SHIFT 0
#define FTR_BURST_CTRL_SYNC_SHIFT_MASK  0x0000001Fu
#define FTR_BURST_CTRL_PDET_SHIFT_SHIFT 8
#define FTR_BURST_CTRL_PDET_SHIFT_MASK  0x00000700u
#define FTR_BURST_CTRL_RESET            0x0000060Au
#define FTR_HORIZON_RESET               0x00002000u
#define FTR_DEADLINE_MARGIN_RESET       0x00000100u

/* =============================================================================
 * Links
 * ============================================================================= */

#define FTR_LINK_BASE(l)              (0x0200u + 0x20u * (l))
#define FTR_LINK_CTRL(l)              (FTR_LINK_BASE(l) + 0x00u)
#define FTR_LINK_ASYMMETRY(l)         (FTR_LINK_BASE(l) + 0x04u)
#define FTR_LINK_STATUS(l)            (FTR_LINK_BASE(l) + 0x08u)
#define FTR_LINK_FRAMES(l)            (FTR_LINK_BASE(l) + 0x0Cu)
#define FTR_LINK_CRC_ERRORS(l)        (FTR_LINK_BASE(l) + 0x10u)
#define FTR_LINK_FRAMING_ERRORS(l)    (FTR_LINK_BASE(l) + 0x14u)
#define FTR_LINK_MISSING(l)           (FTR_LINK_BASE(l) + 0x18u)

#define FTR_LINK_CTRL_ENABLE            0x00000001u
#define FTR_LINK_CTRL_DOWN_FRAMES_SHIFT 8
#define FTR_LINK_CTRL_DOWN_FRAMES_MASK  0x0000FF00u
#define FTR_LINK_CTRL_RESET             0x00000401u
#define FTR_LINK_STATUS_UP              0x00000001u

/* =============================================================================
 * Channels
 * ============================================================================= */

#define FTR_CHAN_BASE(c)              (0x0400u + 0x10u * (c))
#define FTR_CHAN_CTRL(c)              (FTR_CHAN_BASE(c) + 0x0u)
#define FTR_CHAN_LATENCY(c)           (FTR_CHAN_BASE(c) + 0x4u)
#define FTR_CHAN_CALIBRATION(c)       (FTR_CHAN_BASE(c) + 0x8u)

#define FTR_CHAN_CTRL_ENABLE               0x00000001u
#define FTR_CHAN_CTRL_MINISLOT_SHIFT_SHIFT 4
#define FTR_CHAN_CTRL_MINISLOT_SHIFT_MASK  0x00000070u
#define FTR_CHAN_CTRL_RESET                0x00000001u
#define FTR_CHAN_LATENCY_MASK              0x00FFFFFFu
#define FTR_CHAN_CALIBRATION_MASK          0x0000FFFFu

/* =============================================================================
 * Profiles
 * ============================================================================= */

#define FTR_PROFILES                  16u
#define FTR_PROF_BASE(p)              (0x0800u + 0x40u * (p))
#define FTR_PROF_MODE(p)              (FTR_PROF_BASE(p) + 0x00u)
#define FTR_PROF_PREAMBLE(p)          (FTR_PROF_BASE(p) + 0x04u)
#define FTR_PROF_WINDOW(p)            (FTR_PROF_BASE(p) + 0x08u)
#define FTR_PROF_DETECT(p)            (FTR_PROF_BASE(p) + 0x0Cu)
#define FTR_PROF_LOOP(p)              (FTR_PROF_BASE(p) + 0x10u)
#define FTR_PROF_CARRIER(p)           (FTR_PROF_BASE(p) + 0x14u)
#define FTR_PROF_GAINS(p)             (FTR_PROF_BASE(p) + 0x18u)
#define FTR_PROF_RANGING(p)           (FTR_PROF_BASE(p) + 0x1Cu)
#define FTR_PROF_START(p)             (FTR_PROF_BASE(p) + 0x20u)

#define FTR_PROF_MODE_K_SHIFT              0
#define FTR_PROF_MODE_K_MASK               0x00000007u
#define FTR_PROF_MODE_MODULATION_SHIFT     4
#define FTR_PROF_MODE_MODULATION_MASK      0x00000030u
#define FTR_PROF_MODE_DETECTOR_SHIFT       8
#define FTR_PROF_MODE_DETECTOR_MASK        0x00000700u
#define FTR_PROF_MODE_COEF_SET_SHIFT       12
#define FTR_PROF_MODE_COEF_SET_MASK        0x00003000u
#define FTR_PROF_MODE_RESET(p)             (0x00000010u | (((p) % 6u) + 1u))

#define FTR_PROF_PREAMBLE_OFFSET_SHIFT     0
#define FTR_PROF_PREAMBLE_OFFSET_MASK      0x000003FFu
#define FTR_PROF_PREAMBLE_LENGTH_SHIFT     16
#define FTR_PROF_PREAMBLE_LENGTH_MASK      0x01FF0000u
#define FTR_PROF_PREAMBLE_RESET            0x00200000u

#define FTR_PROF_WINDOW_PRE_SHIFT          0
#define FTR_PROF_WINDOW_PRE_MASK           0x000000FFu
#define FTR_PROF_WINDOW_POST_SHIFT         8
#define FTR_PROF_WINDOW_POST_MASK          0x0000FF00u
#define FTR_PROF_WINDOW_RESET              0x00000404u

#define FTR_PROF_DETECT_ENERGY_THR_SHIFT   0
#define FTR_PROF_DETECT_ENERGY_THR_MASK    0x0000FFFFu
#define FTR_PROF_DETECT_PEAK_THR_SHIFT     16
#define FTR_PROF_DETECT_PEAK_THR_MASK      0x00FF0000u
#define FTR_PROF_DETECT_COLLISION_SHIFT    24
#define FTR_PROF_DETECT_COLLISION_MASK     0xFF000000u
#define FTR_PROF_DETECT_RESET              0x80800100u

#define FTR_PROF_LOOP_KP_PRE_SHIFT         0
#define FTR_PROF_LOOP_KI_PRE_SHIFT         4
#define FTR_PROF_LOOP_KP_DATA_SHIFT        8
#define FTR_PROF_LOOP_KI_DATA_SHIFT        12
#define FTR_PROF_LOOP_RESET                0x00009573u
#define FTR_PROF_CARRIER_KC_PHASE_SHIFT    0
#define FTR_PROF_CARRIER_KC_FREQ_SHIFT     4
#define FTR_PROF_CARRIER_RESET             0x00000083u

#define FTR_PROF_GAINS_DETECTOR_SHIFT      0
#define FTR_PROF_GAINS_DETECTOR_MASK       0x0000FFFFu
#define FTR_PROF_GAINS_RANGE_SHIFT         16
#define FTR_PROF_GAINS_RANGE_MASK          0xFFFF0000u
#define FTR_PROF_GAINS_RESET               0x551F4A5Cu

#define FTR_PROF_RANGING_SLOPE_SHIFT       0
#define FTR_PROF_RANGING_SLOPE_MASK        0x0000FFFFu
#define FTR_PROF_RANGING_SLOPE_FRAC_BITS   6
#define FTR_PROF_RANGING_OFFSET_SHIFT      16
#define FTR_PROF_RANGING_OFFSET_MASK       0xFFFF0000u
#define FTR_PROF_RANGING_OFFSET_FRAC_BITS  10
#define FTR_PROF_RANGING_RESET             0xFDDE067Au

#define FTR_PROF_START_SLOPE_SHIFT         0
#define FTR_PROF_START_SLOPE_MASK          0x0000FFFFu
#define FTR_PROF_START_SLOPE_FRAC_BITS     6
#define FTR_PROF_START_OFFSET_SHIFT        16
#define FTR_PROF_START_OFFSET_MASK         0xFFFF0000u
#define FTR_PROF_START_OFFSET_FRAC_BITS    10
#define FTR_PROF_START_RESET               0xFDDE067Au

#define FTR_GAIN_FIELD_MASK                0xFu
#define FTR_GAIN_OFF                       0xFu

#define FTR_MOD_BPSK                  0u
#define FTR_MOD_QPSK                  1u
#define FTR_MOD_QAM16                 2u
#define FTR_MOD_QAM64                 3u

#define FTR_TED_ZCD                   0u
#define FTR_TED_MZCD                  1u
#define FTR_TED_ELD                   2u
#define FTR_TED_MELD                  3u
#define FTR_TED_MMD                   4u

/* =============================================================================
 * Coefficients and preamble store
 * ============================================================================= */

#define FTR_COEF_SETS                 4u
#define FTR_COEF_PER_SET              9u
#define FTR_COEF(s, n)                (0x0C00u + 0x40u * (s) + 4u * (n))
#define FTR_COEF_MASK                 0x0000FFFFu
#define FTR_LAG_WORDS                 4u
#define FTR_LAG_WORD(s, j)            (0x0C24u + 0x40u * (s) + 4u * (j))
#define FTR_LAG_LOW_MASK              0x0000FFFFu
#define FTR_LAG_HIGH_SHIFT            16

#define FTR_PREAMBLE_SYMBOLS          1024u
#define FTR_PREAMBLE_WORDS            64u
#define FTR_PREAMBLE(w)               (0x1000u + 4u * (w))

/* =============================================================================
 * Statistics
 * ============================================================================= */

#define FTR_STAT_GRANTS               0u
#define FTR_STAT_REPORTS              1u
#define FTR_STAT_FOUND                2u
#define FTR_STAT_NO_ENERGY            3u
#define FTR_STAT_COLLISION            4u
#define FTR_STAT_TRUNCATED            5u
#define FTR_STAT_OVERFLOW             6u
#define FTR_STAT_SYNC_SLIP            7u
#define FTR_STAT_COUNTERS             8u

#define FTR_STAT_LO(c, t)             (0x2000u + 0x40u * (c) + 8u * (t))
#define FTR_STAT_HI(c, t)             (FTR_STAT_LO(c, t) + 4u)

#endif /* FTR_REGS_H */
