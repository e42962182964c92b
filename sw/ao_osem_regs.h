/* ==========================================================================
 * ao_osem_regs.h : register map of the Anchoveta-OSEM kernel
 * ========================================================================== */
#ifndef AO_OSEM_REGS_H
#define AO_OSEM_REGS_H

#include <stdint.h>

/* Registers (byte offsets on the AXI4-Lite port) */
#define AO_ID                   0x0000u
#define AO_VERSION              0x0004u
#define AO_HW_SIZE              0x0008u
#define AO_HW_UNITS             0x000Cu
#define AO_CTRL                 0x0010u
#define AO_STATUS               0x0014u
#define AO_STICKY               0x0018u
#define AO_IRQ_ENABLE           0x001Cu
#define AO_RING_COUNT           0x0020u
#define AO_CRYSTALS_PER_RING    0x0024u
#define AO_NEAR_MIN             0x0028u
#define AO_TOF_LIMIT            0x002Cu
#define AO_GATE_MASK            0x0030u
#define AO_RESYNC_LENGTH        0x0034u
#define AO_SUBSET_NEXT          0x0038u
#define AO_SUBSET_COUNT         0x003Cu
#define AO_OPTIONS              0x0040u
#define AO_TOF_BIN              0x0044u
#define AO_TOF_WINDOW           0x0048u
#define AO_TOF_SCALE            0x004Cu
#define AO_IMG_FRAC             0x0050u
#define AO_ACC_FRAC             0x0054u
#define AO_UPDATE_SHIFT         0x0058u
#define AO_FLOOR                0x005Cu
#define AO_SENS_SCALE           0x0060u
#define AO_TIME_LO              0x0070u
#define AO_TIME_HI              0x0074u
#define AO_COUNTER(n)           (0x0100u + 4u * (uint32_t)(n))
#define AO_TOF_TABLE(k)         (0x1000u + 4u * (uint32_t)(k))
#define AO_INRING_X(k)          (0x2000u + 8u * (uint32_t)(k))
#define AO_INRING_Y(k)          (0x2004u + 8u * (uint32_t)(k))
#define AO_RING_Z(k)            (0x4000u + 4u * (uint32_t)(k))

#define AO_ID_VALUE             0x414F534Du
#define AO_VERSION_VALUE        0x00010001u

/* VERSION fields */
#define AO_VERSION_MAJOR(v)     (((v) >> 16) & 0xFFFFu)
#define AO_VERSION_MINOR(v)     ((v) & 0xFFFFu)

/* HW_UNITS fields */
#define AO_HW_UNITS_LANES(v)    ((v) & 0xFu)
#define AO_HW_UNITS_BANKS(v)    (((v) >> 8) & 0x1Fu)
#define AO_HW_UNITS_LATENCY(v)  (((v) >> 16) & 0x3u)
#define AO_HW_UNITS_SENS        (1u << 24)

/* CTRL bits */
#define AO_CTRL_RUN             (1u << 0)
#define AO_CTRL_CLEAR_ACC       (1u << 1)
#define AO_CTRL_COUNTER_CLEAR   (1u << 2)
#define AO_CTRL_RESYNC          (1u << 3)
#define AO_CTRL_FLUSH           (1u << 4)

/* STATUS fields */
#define AO_STATUS_STATE(v)      ((v) & 0x7u)
#define AO_STATUS_BURST_OPEN    (1u << 4)
#define AO_STATUS_FLUSHING      (1u << 5)
#define AO_STATUS_SEQ_SEEDED    (1u << 6)
#define AO_STATUS_ACC_DIRTY     (1u << 7)

/* Control states */
#define AO_STATE_IDLE           0u
#define AO_STATE_RUN            1u
#define AO_STATE_DRAIN          2u
#define AO_STATE_SWEEP          3u
#define AO_STATE_CLEAR          4u

/* STICKY and IRQ_ENABLE bits */
#define AO_STICKY_SWEEP_DONE    (1u << 0)
#define AO_STICKY_ACC_SAT       (1u << 1)
#define AO_STICKY_UPDATE_SAT    (1u << 2)
#define AO_STICKY_FRAME_ERR     (1u << 3)
#define AO_STICKY_SUBSET_ERR    (1u << 4)
#define AO_STICKY_CLEAR_DONE    (1u << 5)
#define AO_STICKY_EMPTY_SUBSET  (1u << 6)

/* OPTIONS bits */
#define AO_OPTIONS_TOF_EN       (1u << 0)

/* Counter indices */
enum ao_counter {
    AO_CNT_WORDS_RECEIVED     = 0,
    AO_CNT_EVENTS_ACCEPTED    = 1,
    AO_CNT_REJECT_CRC         = 2,
    AO_CNT_REJECT_STALE       = 3,
    AO_CNT_REJECT_FORMAT      = 4,
    AO_CNT_REJECT_CRYSTAL     = 5,
    AO_CNT_REJECT_TOF         = 6,
    AO_CNT_REJECT_NEAR        = 7,
    AO_CNT_REJECT_GATE        = 8,
    AO_CNT_WORDS_LOST         = 9,
    AO_CNT_SUBSET_MARKERS     = 10,
    AO_CNT_TIME_MARKS         = 11,
    AO_CNT_EMPTY_RANGE        = 12,
    AO_CNT_RATIO_CLAMPS       = 13,
    AO_CNT_ACC_SATURATED      = 14,
    AO_CNT_UPDATE_SATURATIONS = 15,
    AO_CNT_FRAME_ERRORS       = 16,
    AO_CNT_EMPTY_SUBSETS      = 17,
    AO_CNT_SWEEPS             = 18,
    AO_CNT_SUBSET_ERRORS      = 19,
    AO_CNT_RESYNCS            = 20,
    AO_CNT_COUNT              = 21
};

/* Host memory windows on the AXI4 port */
#define AO_MEM_IMAGE_BASE       0x000000u
#define AO_MEM_ACC_BASE         0x800000u
#define AO_MEM_BEAT_BYTES       32u

/* TOF table word */
#define AO_TOF_ENTRY(value)     ((uint32_t)(value) & 0x1FFFFFFu)

#endif
