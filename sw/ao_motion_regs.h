/* ==========================================================================
 * ao_motion_regs.h : register map of the motion corrector
 * ========================================================================== */
#ifndef AO_MOTION_REGS_H
#define AO_MOTION_REGS_H

#include <stdint.h>

/* Registers (byte offsets on the AXI4-Lite port) */
#define AO_MC_ID                    0x000u
#define AO_MC_VERSION               0x004u
#define AO_MC_HW_CONFIG             0x008u
#define AO_MC_CTRL                  0x00Cu
#define AO_MC_STATUS                0x010u
#define AO_MC_STICKY                0x014u
#define AO_MC_IRQ_ENABLE            0x018u
#define AO_MC_RADIUS                0x020u
#define AO_MC_FOV_RADIUS            0x024u
#define AO_MC_CRYSTALS_PER_RING     0x028u
#define AO_MC_RING_COUNT            0x02Cu
#define AO_MC_RING_PITCH            0x030u
#define AO_MC_RING_PITCH_RECIP      0x034u
#define AO_MC_PHI0                  0x038u
#define AO_MC_ANGLE_STEP            0x03Cu
#define AO_MC_TOF_BIN_WIDTH         0x040u
#define AO_MC_TOF_BIN_RECIP         0x044u
#define AO_MC_TOF_LIMIT             0x048u
#define AO_MC_RESYNC_LENGTH         0x04Cu
#define AO_MC_POSE_WAIT             0x050u
#define AO_MC_NORM_TOL              0x054u
#define AO_MC_MARK_TIME_LO          0x080u
#define AO_MC_MARK_TIME_HI          0x084u
#define AO_MC_POSE_TIME_LO          0x088u
#define AO_MC_POSE_TIME_HI          0x08Cu
#define AO_MC_POSE_W                0x090u
#define AO_MC_POSE_X                0x094u
#define AO_MC_POSE_Y                0x098u
#define AO_MC_POSE_Z                0x09Cu
#define AO_MC_POSE_TX               0x0A0u
#define AO_MC_POSE_TY               0x0A4u
#define AO_MC_POSE_TZ               0x0A8u

/* Counter k: low word, then high word (latched by the low-word read) */
#define AO_MC_COUNTER_LO(k)         (0x400u + 8u * (uint32_t)(k))
#define AO_MC_COUNTER_HI(k)         (0x404u + 8u * (uint32_t)(k))

#define AO_MC_ID_VALUE              0x414F4D43u
#define AO_MC_VERSION_VALUE         0x00010002u

/* VERSION fields */
#define AO_MC_VERSION_MAJOR(v)      (((v) >> 16) & 0xFFFFu)
#define AO_MC_VERSION_MINOR(v)      ((v) & 0xFFFFu)

/* HW_CONFIG fields */
#define AO_MC_HW_POSE_DEPTH(v)      ((v) & 0xFFu)
#define AO_MC_HW_FIFO_DEPTH(v)      (((v) >> 8) & 0xFFFu)
#define AO_MC_HW_LATENCY(v)         (((v) >> 20) & 0xFFu)

/* CTRL bits */
#define AO_MC_CTRL_RUN              (1u << 0)
#define AO_MC_CTRL_COUNTER_CLEAR    (1u << 1)
#define AO_MC_CTRL_RESYNC           (1u << 2)
#define AO_MC_CTRL_POSE_CLEAR       (1u << 3)

/* STATUS fields */
#define AO_MC_STATUS_IDLE           (1u << 0)
#define AO_MC_STATUS_WAITING        (1u << 1)
#define AO_MC_STATUS_BANK           (1u << 2)
#define AO_MC_STATUS_EVENT_SEEDED   (1u << 3)
#define AO_MC_STATUS_POSE_SEEDED    (1u << 4)
#define AO_MC_STATUS_POSE_LEVEL(v)  (((v) >> 8) & 0xFu)

/* STICKY and IRQ_ENABLE bits */
#define AO_MC_STICKY_EVENT_ERROR    (1u << 0)
#define AO_MC_STICKY_POSE_ERROR     (1u << 1)
#define AO_MC_STICKY_POSE_LATE      (1u << 2)
#define AO_MC_STICKY_SATURATED      (1u << 3)
#define AO_MC_STICKY_CONFIG_ERROR   (1u << 4)

/* Register formats: fraction bits and field masks */
#define AO_MC_LENGTH_FRAC           16      /* RADIUS, FOV_RADIUS, RING_PITCH, TOF_BIN_WIDTH */
#define AO_MC_RECIP_FRAC            28      /* RING_PITCH_RECIP, TOF_BIN_RECIP */
#define AO_MC_ANGLE_FRAC            32      /* PHI0, ANGLE_STEP, turns */
#define AO_MC_NORM_TOL_FRAC         32
#define AO_MC_RADIUS_MASK           0x1FFFFFFu
#define AO_MC_RING_PITCH_MASK       0x7FFFFu
#define AO_MC_RECIP_MASK            0x1FFFFFFFu
#define AO_MC_TOF_BIN_WIDTH_MASK    0x3FFFFFu
#define AO_MC_TOF_LIMIT_MASK        0x1FFu
#define AO_MC_POSE_WAIT_MASK        0xFFFFFFu
#define AO_MC_NORM_TOL_MASK         0xFFFFFFu

/* Host rules for the rounded reciprocals, lengths in Q.16 mm */
#define AO_MC_ANGLE_STEP_OF(n)      ((uint32_t)(((1ull << 33) / (uint64_t)(n) + 1u) >> 1))
#define AO_MC_RECIP_OF(length)      ((uint32_t)(((1ull << 45) / (uint64_t)(length) + 1u) >> 1))

/* Pose word fields: least significant bit and width */
#define AO_MC_PW_KIND_LSB           254
#define AO_MC_PW_QW_LSB             214
#define AO_MC_PW_QX_LSB             190
#define AO_MC_PW_QY_LSB             166
#define AO_MC_PW_QZ_LSB             142
#define AO_MC_PW_TX_LSB             116
#define AO_MC_PW_TY_LSB             90
#define AO_MC_PW_TZ_LSB             64
#define AO_MC_PW_TIME_LSB           16
#define AO_MC_PW_SEQ_LSB            8
#define AO_MC_PW_QUAT_W             24      /* signed Q1.22 */
#define AO_MC_PW_TRANS_W            26      /* signed Q9.16 mm */
#define AO_MC_PW_TIME_W             48

/* Counters */
enum ao_mc_counter {
    AO_MC_CNT_WORDS_RECEIVED    = 0,
    AO_MC_CNT_EVENTS_WRITTEN    = 1,
    AO_MC_CNT_MARKERS_WRITTEN   = 2,
    AO_MC_CNT_CRC               = 3,
    AO_MC_CNT_STALE             = 4,
    AO_MC_CNT_FORMAT            = 5,
    AO_MC_CNT_CRYSTAL           = 6,
    AO_MC_CNT_MISS              = 7,
    AO_MC_CNT_AXIAL             = 8,
    AO_MC_CNT_TOF               = 9,
    AO_MC_CNT_WORDS_LOST        = 10,
    AO_MC_CNT_RESYNCS           = 11,
    AO_MC_CNT_TIME_MARKS        = 12,
    AO_MC_CNT_POSES_RECEIVED    = 13,
    AO_MC_CNT_POSES_ACCEPTED    = 14,
    AO_MC_CNT_POSE_CRC          = 15,
    AO_MC_CNT_POSE_FORMAT       = 16,
    AO_MC_CNT_POSE_ORDER        = 17,
    AO_MC_CNT_POSE_NORM         = 18,
    AO_MC_CNT_POSES_LOST        = 19,
    AO_MC_CNT_POSES_APPLIED     = 20,
    AO_MC_CNT_POSE_LATE         = 21,
    AO_MC_CNT_COUNT             = 22
};

/* 48-bit counter from its two words, low word read first */
#define AO_MC_COUNTER_VALUE(lo, hi) ((((uint64_t)(hi) & 0xFFFFu) << 32) | (uint64_t)(lo))

#endif
