/* Malegaon-AD lossless tile compressor register map as seen from the APB port */
#ifndef MLG_CMP_REGS_H
#define MLG_CMP_REGS_H

#include <stdint.h>

#define MLG_CMP_ID_VALUE 0x4D4C4743u
#define MLG_CMP_CHANNELS 4u
#define MLG_CMP_PACKET_MAX_WORDS 104u
#define MLG_CMP_TILE_MAX_WORDS 99u
#define MLG_CMP_RING_WORDS 512u
#define MLG_CMP_QUEUE_ENTRIES 8u

#define MLG_CMP_ID 0x000u
#define MLG_CMP_CTRL 0x004u
#define MLG_CMP_CHANNEL_MASK 0x008u
#define MLG_CMP_STATUS 0x00Cu
#define MLG_CMP_APID(c) (0x010u + 4u * (c))
#define MLG_CMP_HOLDOFF_LIMIT 0x020u
#define MLG_CMP_IRQ_ERR_STATUS 0x030u
#define MLG_CMP_IRQ_ERR_ENABLE 0x034u
#define MLG_CMP_IRQ_EVT_STATUS 0x038u
#define MLG_CMP_IRQ_EVT_ENABLE 0x03Cu
#define MLG_CMP_TILES_ACCEPTED 0x040u
#define MLG_CMP_PACKETS_SENT 0x044u
#define MLG_CMP_WORDS_SENT 0x048u
#define MLG_CMP_RING_CORRECTED 0x04Cu
#define MLG_CMP_RING_UNCORRECTABLE 0x050u
#define MLG_CMP_POISONED 0x054u
#define MLG_CMP_PARITY_ERRORS 0x058u
#define MLG_CMP_TMR_FIXES 0x05Cu
#define MLG_CMP_OVERRUNS 0x060u
#define MLG_CMP_HOLDOFFS 0x064u
#define MLG_CMP_DROP(kind) (0x080u + 4u * (kind))
#define MLG_CMP_SEQ_COUNT(c) (0x0C0u + 4u * (c))

/* CTRL and STATUS */
#define MLG_CMP_CTRL_ENABLE (1u << 0)
#define MLG_CMP_STATUS_ENABLE (1u << 0)
#define MLG_CMP_STATUS_IDLE (1u << 1)
#define MLG_CMP_APID_MASK 0x7FFu
#define MLG_CMP_HOLDOFF_MASK 0xFFFFFFu
#define MLG_CMP_SEQ_MASK 0x3FFFu

/* Drop kinds, the index of MLG_CMP_DROP() */
enum mlg_cmp_drop_kind {
  MLG_CMP_DROP_NO_DESCRIPTOR = 0,
  MLG_CMP_DROP_DESC_IN_TILE = 1,
  MLG_CMP_DROP_EARLY_LAST = 2,
  MLG_CMP_DROP_MISSING_LAST = 3,
  MLG_CMP_DROP_LAST_ON_DESCRIPTOR = 4,
  MLG_CMP_DROP_RESERVED = 5,
  MLG_CMP_DROP_PIXEL_RANGE = 6,
  MLG_CMP_DROP_CHANNEL_OFF = 7,
  MLG_CMP_DROP_DISABLED = 8,
  MLG_CMP_DROP_KINDS = 9
};

/* Error causes (IRQ_ERR_STATUS and IRQ_ERR_ENABLE) */
#define MLG_CMP_ERR_MALFORMED (1u << 0)
#define MLG_CMP_ERR_CORRECTED (1u << 1)
#define MLG_CMP_ERR_UNCORRECTABLE (1u << 2)
#define MLG_CMP_ERR_PARITY (1u << 3)
#define MLG_CMP_ERR_TMR (1u << 4)
#define MLG_CMP_ERR_POISONED (1u << 5)
#define MLG_CMP_ERR_OVERRUN (1u << 6)

/* Event causes (IRQ_EVT_STATUS and IRQ_EVT_ENABLE) */
#define MLG_CMP_EVT_HOLDOFF (1u << 0)
#define MLG_CMP_EVT_PACKET (1u << 1)

/* Descriptor beat */
#define MLG_CMP_DESC(channel, frame, row, column, score)                              \
  ((((uint32_t)(channel) & 0x3u) << 28) | (((uint32_t)(frame) & 0xFFFu) << 16) |      \
   (((uint32_t)(row) & 0x3Fu) << 10) | (((uint32_t)(column) & 0x3Fu) << 4) |          \
   ((uint32_t)(score) & 0xFu))

#endif
