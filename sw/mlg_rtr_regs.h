/* Malegaon-AD downlink packet router register map as seen from the APB port */
#ifndef MLG_RTR_REGS_H
#define MLG_RTR_REGS_H

#include <stdint.h>

#define MLG_RTR_ID_VALUE 0x4D4C4752u
#define MLG_RTR_MAX_INPUTS 4u
#define MLG_RTR_MAX_OUTPUTS 2u
#define MLG_RTR_ROUTES 16u
#define MLG_RTR_QUEUE_ENTRIES 16u
#define MLG_RTR_MIN_WORDS 2u
#define MLG_RTR_MAX_WORDS_CAP 256u
#define MLG_RTR_QUANTUM_RESET 256u

#define MLG_RTR_ID 0x000u
#define MLG_RTR_IN_ENABLE 0x004u
#define MLG_RTR_OUT_ENABLE 0x008u
#define MLG_RTR_STATUS 0x00Cu
#define MLG_RTR_MAX_WORDS(i) (0x010u + 4u * (i))
#define MLG_RTR_HOLDOFF(o) (0x020u + 4u * (o))
#define MLG_RTR_DEFAULT_ROUTE 0x028u
#define MLG_RTR_BUILD 0x02Cu
#define MLG_RTR_IRQ_ERR_STATUS 0x030u
#define MLG_RTR_IRQ_ERR_ENABLE 0x034u
#define MLG_RTR_IRQ_EVT_STATUS 0x038u
#define MLG_RTR_IRQ_EVT_ENABLE 0x03Cu
#define MLG_RTR_QUANTUM(i, o) (0x040u + 8u * (i) + 4u * (o))
#define MLG_RTR_CORRECTED 0x060u
#define MLG_RTR_UNCORRECTABLE 0x064u
#define MLG_RTR_TMR_FIXES 0x068u
#define MLG_RTR_ROUTE_MATCH(n) (0x100u + 8u * (n))
#define MLG_RTR_ROUTE_DEST(n) (0x104u + 8u * (n))

/* Counters of input i and output o */
#define MLG_RTR_PACKETS_IN(i) (0x200u + 0x40u * (i))
#define MLG_RTR_WORDS_IN(i) (0x204u + 0x40u * (i))
#define MLG_RTR_DROP(i, kind) (0x208u + 0x40u * (i) + 4u * (kind))
#define MLG_RTR_PACKETS_OUT(o) (0x300u + 0x20u * (o))
#define MLG_RTR_WORDS_OUT(o) (0x304u + 0x20u * (o))
#define MLG_RTR_FLUSHED(o) (0x308u + 0x20u * (o))
#define MLG_RTR_POISONED(o) (0x30Cu + 0x20u * (o))
#define MLG_RTR_FLUSHES(o) (0x310u + 0x20u * (o))

/* STATUS and BUILD */
#define MLG_RTR_STATUS_EMPTY(i) (1u << (i))
#define MLG_RTR_STATUS_CLOSED(o) (1u << (8 + (o)))
#define MLG_RTR_BUILD_INPUTS(word) ((word) & 0x7u)
#define MLG_RTR_BUILD_OUTPUTS(word) (((word) >> 4) & 0x3u)
#define MLG_RTR_BUILD_RING_ADDR_W(word) (((word) >> 8) & 0xFu)

/* Field masks */
#define MLG_RTR_MAX_WORDS_MASK 0x1FFu
#define MLG_RTR_HOLDOFF_MASK 0xFFFFFFu
#define MLG_RTR_QUANTUM_MASK 0xFFFu
#define MLG_RTR_APID_MASK 0x7FFu

/* DEFAULT_ROUTE: destination mask of input i */
#define MLG_RTR_DEFAULT_ROUTE_OF(i, outputs) (((uint32_t)(outputs) & 0x3u) << (2 * (i)))

/* ROUTE_MATCH and ROUTE_DEST words of one table entry */
#define MLG_RTR_MATCH_VALID (1u << 31)
#define MLG_RTR_MATCH(apid, mask)                                                       \
  (MLG_RTR_MATCH_VALID | (((uint32_t)(mask) & MLG_RTR_APID_MASK) << 16) |             \
   ((uint32_t)(apid) & MLG_RTR_APID_MASK))
#define MLG_RTR_DEST(inputs, outputs) (((uint32_t)(inputs) & 0xFu) | (((uint32_t)(outputs) & 0x3u) << 8))

/* Drop kinds, the index of MLG_RTR_DROP() */
enum mlg_rtr_drop_kind {
  MLG_RTR_DROP_NO_START = 0,
  MLG_RTR_DROP_CUT = 1,
  MLG_RTR_DROP_VERSION = 2,
  MLG_RTR_DROP_LENGTH = 3,
  MLG_RTR_DROP_EARLY_LAST = 4,
  MLG_RTR_DROP_MISSING_LAST = 5,
  MLG_RTR_DROP_DISABLED = 6,
  MLG_RTR_DROP_IDLE = 7,
  MLG_RTR_DROP_UNROUTED = 8,
  MLG_RTR_DROP_UNPERMITTED = 9,
  MLG_RTR_DROP_KINDS = 10
};

/* Error causes (IRQ_ERR_STATUS and IRQ_ERR_ENABLE) */
#define MLG_RTR_ERR_MALFORMED (1u << 0)
#define MLG_RTR_ERR_UNROUTED (1u << 1)
#define MLG_RTR_ERR_CORRECTED (1u << 2)
#define MLG_RTR_ERR_UNCORRECTABLE (1u << 3)
#define MLG_RTR_ERR_TMR (1u << 4)
#define MLG_RTR_ERR_POISONED (1u << 5)

/* Event causes (IRQ_EVT_STATUS and IRQ_EVT_ENABLE) */
#define MLG_RTR_EVT_FLUSH(o) (1u << (o))

/* Words of a packet of L words carry a data length of 4 L - 7 */
#define MLG_RTR_DATA_LENGTH(words) (4u * (uint32_t)(words) - 7u)

#endif
