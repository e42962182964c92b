/* ==========================================================================
 * ao_sorter_regs.h : register map of the coincidence sorter
 * ========================================================================== */
#ifndef AO_SORTER_REGS_H
#define AO_SORTER_REGS_H

#include <stdint.h>

/* Registers (byte offsets on the AXI4-Lite port) */
#define AO_SO_ID                    0x000u
#define AO_SO_VERSION               0x004u
#define AO_SO_HW_CONFIG             0x008u
#define AO_SO_CTRL                  0x00Cu
#define AO_SO_STATUS                0x010u
#define AO_SO_STICKY                0x014u
#define AO_SO_IRQ_ENABLE            0x018u
#define AO_SO_WINDOW                0x020u
#define AO_SO_DELAY                 0x024u
#define AO_SO_E_LOW                 0x028u
#define AO_SO_E_HIGH                0x02Cu
#define AO_SO_RING_COUNT            0x030u
#define AO_SO_CRYSTALS_PER_RING     0x034u
#define AO_SO_NEAR_MIN              0x038u
#define AO_SO_RING_DIFF_MAX         0x03Cu
#define AO_SO_POLICY                0x040u
#define AO_SO_TOF_RECIP             0x044u
#define AO_SO_MULT                  0x048u
#define AO_SO_ADD                   0x04Cu
#define AO_SO_GATE                  0x050u
#define AO_SO_MARK_SHIFT            0x054u
#define AO_SO_TIMEOUT               0x058u
#define AO_SO_JUMP_MAX              0x05Cu
#define AO_SO_RESYNC_LENGTH         0x060u

/* Counter k: low word, then high word (latched by the low-word read) */
#define AO_SO_COUNTER_LO(k)         (0x400u + 8u * (uint32_t)(k))
#define AO_SO_COUNTER_HI(k)         (0x404u + 8u * (uint32_t)(k))

#define AO_SO_ID_VALUE              0x414F5343u
#define AO_SO_VERSION_VALUE         0x00010001u

/* VERSION fields */
#define AO_SO_VERSION_MAJOR(v)      (((v) >> 16) & 0xFFFFu)
#define AO_SO_VERSION_MINOR(v)      ((v) & 0xFFFFu)

/* HW_CONFIG fields */
#define AO_SO_HW_INPUTS(v)          ((v) & 0xFu)
#define AO_SO_HW_MULT_MAX(v)        (((v) >> 4) & 0xFu)
#define AO_SO_HW_OPENER_DEPTH(v)    (((v) >> 8) & 0xFFu)

/* CTRL bits */
#define AO_SO_CTRL_RUN              (1u << 0)
#define AO_SO_CTRL_FLUSH            (1u << 1)
#define AO_SO_CTRL_COUNTER_CLEAR    (1u << 2)

/* STATUS fields */
#define AO_SO_STATUS_EMPTY          (1u << 0)
#define AO_SO_STATUS_FLUSHING       (1u << 1)
#define AO_SO_STATUS_QUIET(n)       (1u << (8u + (uint32_t)(n)))

/* STICKY and IRQ_ENABLE bits */
#define AO_SO_STICKY_FLUSH_DONE     (1u << 0)
#define AO_SO_STICKY_TIMEOUT        (1u << 1)
#define AO_SO_STICKY_LATE           (1u << 2)
#define AO_SO_STICKY_SATURATED      (1u << 3)
#define AO_SO_STICKY_CONFIG_ERROR   (1u << 4)

/* POLICY values */
#define AO_SO_POLICY_DISCARD        0u
#define AO_SO_POLICY_ALL            1u
#define AO_SO_POLICY_ENERGY         2u

/* Field limits */
#define AO_SO_WINDOW_MASK           0xFFFFu
#define AO_SO_DELAY_MASK            0xFFFFFu
#define AO_SO_TOF_RECIP_ONE         0x10000u
#define AO_SO_TIMEOUT_MASK          0xFFFFFFu
#define AO_SO_JUMP_MAX_MASK         0x3FFFFFFu

/* Counters of input n: k = 16 n + class */
enum ao_so_input_counter {
    AO_SO_CNT_SINGLES           = 0,
    AO_SO_CNT_TIME_WORDS        = 1,
    AO_SO_CNT_CRC               = 2,
    AO_SO_CNT_KIND              = 3,
    AO_SO_CNT_RANGE             = 4,
    AO_SO_CNT_ORDER             = 5,
    AO_SO_CNT_ENERGY            = 6,
    AO_SO_CNT_TIMEOUTS          = 7,
    AO_SO_CNT_RESYNCS           = 8,
    AO_SO_CNT_LATE              = 9,
    AO_SO_CNT_INPUT_CLASSES     = 10
};

#define AO_SO_INPUT_COUNTER(n, c)   (16u * (uint32_t)(n) + (uint32_t)(c))

/* Global counters: k = 128 + g */
enum ao_so_global_counter {
    AO_SO_CNT_PROMPT_GROUPS         = 0,
    AO_SO_CNT_PROMPT_LONE           = 1,
    AO_SO_CNT_PROMPT_MULT_DISCARD   = 2,
    AO_SO_CNT_PROMPT_MULT_PAIRED    = 3,
    AO_SO_CNT_PROMPT_OVERFLOWS      = 4,
    AO_SO_CNT_PROMPT_GEOMETRY       = 5,
    AO_SO_CNT_PROMPT_TOF            = 6,
    AO_SO_CNT_PROMPTS               = 7,
    AO_SO_CNT_DELAYED_GROUPS        = 8,
    AO_SO_CNT_DELAYED_LONE          = 9,
    AO_SO_CNT_DELAYED_MULT_DISCARD  = 10,
    AO_SO_CNT_DELAYED_MULT_PAIRED   = 11,
    AO_SO_CNT_DELAYED_OVERFLOWS     = 12,
    AO_SO_CNT_DELAYED_GEOMETRY      = 13,
    AO_SO_CNT_DELAYED_TOF           = 14,
    AO_SO_CNT_DELAYEDS              = 15,
    AO_SO_CNT_TIME_MARKS            = 16,
    AO_SO_CNT_WINDOW_SINGLES        = 17,
    AO_SO_CNT_GLOBAL_COUNT          = 18
};

#define AO_SO_GLOBAL_COUNTER(g)     (128u + (uint32_t)(g))

/* 48-bit counter from its two words, low word read first */
#define AO_SO_COUNTER_VALUE(lo, hi) ((((uint64_t)(hi) & 0xFFFFu) << 32) | (uint64_t)(lo))

#endif
