/* Malegaon-AD register map as seen from the APB port */
#ifndef MLG_REGS_H
#define MLG_REGS_H

#include <stdint.h>

#define MLG_ID_VALUE 0x4D4C4741u
#define MLG_CHANNELS_MAX 4u
#define MLG_PACKET_BYTES 104u

/* Global block */
#define MLG_ID 0x000u
#define MLG_BUILD 0x004u
#define MLG_STATUS 0x008u
#define MLG_SLOT_TABLE0 0x010u
#define MLG_SLOT_TABLE1 0x014u
#define MLG_SCRUB_CTRL 0x018u
#define MLG_IRQ_ERR_STATUS 0x020u
#define MLG_IRQ_ERR_ENABLE 0x024u
#define MLG_IRQ_EVT_STATUS 0x028u
#define MLG_IRQ_EVT_ENABLE 0x02Cu
#define MLG_SCRUB_ECC 0x030u
#define MLG_SCRUB_PASSES 0x034u
#define MLG_TMR_FIXES 0x038u
#define MLG_HOST_ECC 0x03Cu
#define MLG_AXI_ERRORS 0x040u

#define MLG_BUILD_CHANNELS(v) ((v) & 0x7u)
#define MLG_BUILD_DEPTH_LOG2(v) (((v) >> 8) & 0xFu)
#define MLG_BUILD_MAX_WIDTH(v) (((v) >> 16) & 0xFFFFu)

#define MLG_STATUS_INIT_DONE (1u << 0)
#define MLG_STATUS_ENABLED(c) (1u << (4 + (c)))
#define MLG_STATUS_BUSY(c) (1u << (8 + (c)))

#define MLG_SLOT_CHANNEL(c) (c)
#define MLG_SLOT_SCRUB 4u
#define MLG_SLOT_HOST 5u
#define MLG_SLOT_NONE 15u

/* Write SLOT_TABLE0 (slots 0 to 7) first. The SLOT_TABLE1 write (slots 8 to
   15) installs the whole table, or is refused with the CONFIG cause unless
   every channel owns a slot in any MLG_SLOT_CHANNEL_RUN consecutive slots,
   the scrubber owns a slot, the host one or two, and no owner's slots are
   closer than MLG_SLOT_SPACING_MIN round the wheel. */
#define MLG_SLOT_SPACING_MIN 3u
#define MLG_SLOT_CHANNEL_RUN 6u
#define MLG_SLOT_HOST_MAX 2u
#define MLG_SLOT_FIELD(slot, owner) (((uint32_t)(owner) & 0xFu) << (4u * ((uint32_t)(slot) & 7u)))

#define MLG_SCRUB_INTERVAL(v) ((uint32_t)(v) & 0xFFFFu)
#define MLG_SCRUB_ENABLE (1u << 16)

/* Error causes (IRQ_ERR_STATUS, IRQ_ERR_ENABLE) */
#define MLG_ERR_MALFORMED (1u << 0)
#define MLG_ERR_OVERRUN (1u << 1)
#define MLG_ERR_CORRECTED (1u << 2)
#define MLG_ERR_UNCORRECTABLE (1u << 3)
#define MLG_ERR_TMR (1u << 4)
#define MLG_ERR_WATCHDOG (1u << 5)
#define MLG_ERR_CONFIG (1u << 6)
#define MLG_ERR_AXI (1u << 7)
#define MLG_ERR_DROP (1u << 8)
#define MLG_ERR_ENCODER (1u << 9)

/* Event causes (IRQ_EVT_STATUS, IRQ_EVT_ENABLE) */
#define MLG_EVT_TRIGGER(c) (1u << (c))
#define MLG_EVT_DEGRADED(c) (1u << (4 + (c)))

/* Channel block */
#define MLG_CH_BASE(c) (0x100u + 0x100u * (uint32_t)(c))
#define MLG_CH_CTRL 0x00u
#define MLG_CH_STATUS 0x04u
#define MLG_CH_FRAME_SIZE 0x08u
#define MLG_CH_PARTITION 0x0Cu
#define MLG_CH_HASH_SEED 0x14u
#define MLG_CH_HASH_CFG 0x18u
#define MLG_CH_PIXEL 0x1Cu
#define MLG_CH_LEARN 0x20u
#define MLG_CH_TRIG_LEVEL 0x24u
#define MLG_CH_TRIG_THRESH 0x28u
#define MLG_CH_TOKEN_RATE 0x2Cu
#define MLG_CH_TOKEN_DEPTH 0x30u
#define MLG_CH_APID 0x34u
#define MLG_CH_WATCHDOG 0x38u
#define MLG_CH_DEAD(i) (0x40u + 4u * (uint32_t)(i))
#define MLG_CH_ERR_LINE 0x80u
#define MLG_CH_ERR_FRAME 0x84u
#define MLG_CH_ERR_EOF 0x88u
#define MLG_CH_ERR_PIPE 0x8Cu
#define MLG_CH_FRAMES 0x90u
#define MLG_CH_TILES 0x94u
#define MLG_CH_PACKETS 0x98u
#define MLG_CH_BP_DROPS 0x9Cu
#define MLG_CH_ECC_LOOKUP 0xA0u
#define MLG_CH_ECC_INSERT 0xA4u
#define MLG_CH_LATENCY 0xA8u
#define MLG_CH_AGING 0xACu

/* Setting ENABLE or CLEAR is also refused, with the CONFIG cause, when the
   channel's partition is not aligned to its size, runs past the memory or
   overlaps a channel that is enabled or busy. */
#define MLG_CTRL_ENABLE (1u << 0)
#define MLG_CTRL_LEARN (1u << 1)
#define MLG_CTRL_AGING (1u << 2)
#define MLG_CTRL_SWAP (1u << 3)
#define MLG_CTRL_CLEAR (1u << 4)
#define MLG_CTRL_PERIOD(n) (((uint32_t)(n) & 0xFFu) << 8)

#define MLG_CHST_ENABLED (1u << 0)
#define MLG_CHST_BUSY (1u << 1)
#define MLG_CHST_ACTIVE_HALF (1u << 2)
#define MLG_CHST_DEGRADED (1u << 3)
#define MLG_CHST_TRIGGER (1u << 4)
#define MLG_CHST_CLEARING (1u << 5)
#define MLG_CHST_SHADOW_ON (1u << 6)
#define MLG_CHST_SWAP_PENDING (1u << 7)
#define MLG_CHST_WEIGHT_BUSY (1u << 8)

#define MLG_FRAME_SIZE(w_tiles, h_tiles) \
  (((uint32_t)(w_tiles) & 0x7Fu) | (((uint32_t)(h_tiles) & 0x7Fu) << 16))
#define MLG_PARTITION(base_k, size_code) \
  (((uint32_t)(base_k) & 0x1Fu) | (((uint32_t)(size_code) & 0x7u) << 8))
#define MLG_HASH_CFG(bands, k) \
  (((uint32_t)(bands) & 0xFu) | (((uint32_t)(k) & 0x7u) << 8))
#define MLG_PIXEL(sat_level, fill) \
  (((uint32_t)(sat_level) & 0xFFFu) | (((uint32_t)(fill) & 0xFFFu) << 16))
#define MLG_LEARN(thresh, sat_limit) \
  (((uint32_t)(thresh) & 0xFu) | (((uint32_t)(sat_limit) & 0x1FFu) << 16))
#define MLG_TRIG_THRESH(on, off) \
  (((uint32_t)(on) & 0x1FFFu) | (((uint32_t)(off) & 0x1FFFu) << 16))
#define MLG_DEAD(column, row, whole) \
  (((uint32_t)(column) & 0x3FFu) | (((uint32_t)(row) & 0x3FFu) << 16) | \
   ((whole) ? (1u << 30) : 0u) | (1u << 31))

/* Encoder block. Every write of it is refused, with the CONFIG cause, while
   the channel is enabled, busy or weight busy, and setting CTRL.ENABLE is
   refused while weight busy. New weights change every signature, so clear
   the partition after loading them. */
#define MLG_ENC_BASE(c) (0x800u + 0x100u * (uint32_t)(c))
#define MLG_ENC_CONV1_KERNEL(i) (0x00u + 4u * (uint32_t)(i))
#define MLG_ENC_CONV1_THRESH(f) (0x20u + 4u * (uint32_t)(f))
#define MLG_ENC_WEIGHT_SEED 0x60u
#define MLG_ENC_WEIGHT_ROW 0x64u
#define MLG_ENC_WEIGHT_DATA(i) (0x68u + 4u * (uint32_t)(i))
#define MLG_ENC_WEIGHT_CMD 0x7Cu
#define MLG_ENC_WEIGHT_STATUS 0x80u
#define MLG_ENC_WEIGHT_ECC 0x84u
#define MLG_ENC_ERRORS 0x88u

#define MLG_CONV1_FILTERS 16u
#define MLG_CONV1_KERNEL(low, high) \
  (((uint32_t)(low) & 0x1FFu) | (((uint32_t)(high) & 0x1FFu) << 16))
#define MLG_CONV1_THRESH(t) ((uint32_t)(int32_t)(t) & 0x1FFFFFu)

/* A weight row is 152 bits: weights in 143:0 and T2 in 151:144. WEIGHT_DATA[i]
   stages bits 32i+31 to 32i, so WEIGHT_DATA[4] holds weights 143:128 in its
   bits 15:0 and T2 in 23:16. */
#define MLG_WEIGHT_ROWS 64u
#define MLG_WEIGHT_DATA_WORDS 5u
#define MLG_WEIGHT_DATA4(weights_high, t2) \
  (((uint32_t)(weights_high) & 0xFFFFu) | (((uint32_t)(t2) & 0xFFu) << 16))

/* Write exactly one command bit. WEIGHT_BUSY stays set until the command is done. */
#define MLG_WCMD_WRITE (1u << 0)
#define MLG_WCMD_READ (1u << 1)
#define MLG_WCMD_FILL (1u << 2)

#define MLG_WSTATUS_ERROR (1u << 0)
#define MLG_WSTATUS_READ_ERROR (1u << 1)

/* Counter registers hold two 16-bit counters */
#define MLG_LOW16(v) ((v) & 0xFFFFu)
#define MLG_HIGH16(v) (((v) >> 16) & 0xFFFFu)

/* AXI window */
#define MLG_WORD_BYTES 8u
#define MLG_WORD_ADDR(bank, row) ((((uint32_t)(row)) << 3 | ((uint32_t)(bank) & 7u)) * 8u)

#endif
