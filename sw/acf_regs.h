/* Acanthus-FEC register map */
#ifndef ACF_REGS_H
#define ACF_REGS_H

#include <stdint.h>

#define ACF_ID                      0x000u
#define ACF_STATUS                  0x004u
#define ACF_ABORT                   0x008u
#define ACF_COMMIT                  0x00Cu
#define ACF_COMMIT_STATUS           0x010u
#define ACF_PARITY_INJECT           0x014u
#define ACF_DROP_COUNT              0x018u
#define ACF_RESTART_LIMIT           0x01Cu
#define ACF_STATE_INJECT            0x020u
#define ACF_CONTEXTS                0x024u
#define ACF_TRACK_BOUND             0x028u
#define ACF_LIVE(slot)              (0x040u + 4u * (slot))
#define ACF_STAGING(slot, word)     (0x100u + 0x40u * (slot) + 4u * (word))
#define ACF_BANK0(slot, word)       (0x110u + 0x40u * (slot) + 4u * (word))
#define ACF_BANK1(slot, word)       (0x120u + 0x40u * (slot) + 4u * (word))
#define ACF_IRQ_STATUS              0x400u
#define ACF_IRQ_ENABLE              0x404u
#define ACF_STATE_ERROR_LAST        0x408u
#define ACF_TRACK_OFFSET(slot)      (0x440u + 4u * (slot))
#define ACF_TRACK_ACCUMULATOR(slot) (0x460u + 4u * (slot))
#define ACF_CORRECTED(slot)         (0x500u + 0x40u * (slot))
#define ACF_UNCORRECTABLE(slot)     (0x504u + 0x40u * (slot))
#define ACF_HISTOGRAM(slot, iter)   (0x508u + 0x40u * (slot) + 4u * (iter))
#define ACF_STATE_ERRORS(slot)      (0x52Cu + 0x40u * (slot))
#define ACF_UP(slot)                (0x530u + 0x40u * (slot))

#define ACF_ID_VALUE                0x41434631u
#define ACF_SLOTS                   8u
#define ACF_PROFILE_WORDS           4u
#define ACF_HISTOGRAM_BINS          9u

/* STATUS */
#define ACF_STATUS_PENDING(v)       ((v) & 0x1Fu)
#define ACF_STATUS_IN_FLIGHT(v)     (((v) >> 8) & 0x7u)

/* COMMIT_STATUS */
#define ACF_COMMIT_PENDING(v, slot) (((v) >> (slot)) & 1u)
#define ACF_ADMISSION_BANK(v, slot) (((v) >> (8 + (slot))) & 1u)

/* PARITY_INJECT */
#define ACF_INJECT(slot, store, word) \
  (((uint32_t)(slot) & 7u) | (((uint32_t)(store) & 3u) << 4) | (((uint32_t)(word) & 3u) << 8))
#define ACF_STORE_BANK0             0u
#define ACF_STORE_BANK1             1u
#define ACF_STORE_STAGING           2u

/* DROP_COUNT */
#define ACF_DROP_COUNT_VALUE(v)     ((v) & 0xFFFFu)

/* RESTART_LIMIT: restarts allowed per job, latched at dispatch */
#define ACF_RESTART_LIMIT_VALUE(v)  ((v) & 3u)
#define ACF_RESTART_LIMIT_RESET     1u

/* CONTEXTS: contexts that a job's first line phase may bind, 2 or 3 */
#define ACF_CONTEXTS_VALUE(v)       ((v) & 3u)
#define ACF_CONTEXTS_MIN            2u
#define ACF_CONTEXTS_MAX            3u
#define ACF_CONTEXTS_RESET          3u

/* TRACK_BOUND: offsets stay within -bound..+bound, 0 to 127 */
#define ACF_TRACK_BOUND_VALUE(v)    ((v) & 0x7Fu)
#define ACF_TRACK_BOUND_MAX         127u
#define ACF_TRACK_BOUND_RESET       127u

/* TRACK_OFFSET and TRACK_ACCUMULATOR read back sign-extended to 32 bits. A write of TRACK_OFFSET
   takes a 32-bit two's complement value within the bound, with all four strobes. */
#define ACF_TRACK_OFFSET_VALUE(v)   ((int32_t)(v))

/* STATE_INJECT: index is a slot at once, or a position or bundle on the next write. The context
   is 0 to 2, and for the shared channel ring it is checked but has no effect. */
#define ACF_STATE_INJECT_WORD(store, index, context, next_write)                                \
  (((uint32_t)(index) & 0x3FFu) | (((uint32_t)(store) & 3u) << 12) |                            \
   (((uint32_t)(context) & 3u) << 16) | (((uint32_t)(next_write) & 1u) << 20))
#define ACF_STATE_CHAN              0u
#define ACF_STATE_LLR               1u
#define ACF_STATE_MSG               2u
#define ACF_STATE_BUNDLE            3u
#define ACF_INJECT_AT_ONCE          0u
#define ACF_INJECT_NEXT_WRITE       1u
#define ACF_RING_SLOTS              1023u
#define ACF_BUNDLE_SLOTS            33u
#define ACF_CONTEXT_COUNT           3u

/* STATE_ERROR_LAST */
#define ACF_ERROR_LAST_TAG(v)       ((v) & 0xFFu)
#define ACF_ERROR_LAST_STORE(v)     (((v) >> 12) & 3u)
#define ACF_ERROR_LAST_CONTEXT(v)   (((v) >> 16) & 3u)
#define ACF_ERROR_LAST_BIT_PHASE(v) (((v) >> 20) & 1u)
#define ACF_ERROR_LAST_VALID(v)     (((v) >> 31) & 1u)

/* LIVE */
#define ACF_LIVE_BANK0(v)           ((v) & 0x1Fu)
#define ACF_LIVE_BANK1(v)           (((v) >> 8) & 0x1Fu)

/* Profile words, the w of ACF_STAGING, ACF_BANK0 and ACF_BANK1 */
#define ACF_WORD_CFG                0u
#define ACF_WORD_MAP1               1u
#define ACF_WORD_MAP3_LO            2u
#define ACF_WORD_MAP3_HI            3u

/* Profile word 0, CFG */
#define ACF_CODE_63_45              0u
#define ACF_CODE_255_191            1u
#define ACF_CODE_1023_813           2u
#define ACF_POLICY_HARD             1u
#define ACF_POLICY_SOFT1            2u
#define ACF_POLICY_SOFT3            4u
#define ACF_CFG(code, shortening, kmax, tau8, lambda8, policy)                                   \
  (((uint32_t)(code) & 3u) | (((uint32_t)(shortening) & 0x3FFu) << 4) |                          \
   (((uint32_t)(kmax) & 0xFu) << 16) | (((uint32_t)(tau8) & 0xFu) << 20) |                       \
   (((uint32_t)(lambda8) & 0xFu) << 24) | (((uint32_t)(policy) & 7u) << 28))

/* ALGORITHM, bit 31 of CFG, ORed into an ACF_CFG word. Table mode ignores tau8, which must still
   be in range. */
#define ACF_CFG_ALGORITHM(algorithm)  (((uint32_t)(algorithm) & 1u) << 31)
#define ACF_CFG_ALGORITHM_VALUE(v)    (((v) >> 31) & 1u)
#define ACF_ALGORITHM_MINSUM          0u
#define ACF_ALGORITHM_TABLE           1u

/* Profile words 1 to 3: 5-bit LLRs in the low bits of each byte */
#define ACF_MAP_ENTRY(llr, index)   (((uint32_t)(llr) & 0x1Fu) << (8u * (index)))

/* Profile word 1, MAP1: the tracking limit L in bits 31:16, 0 (tracking off) to 1023 */
#define ACF_MAP1_LIMIT(limit)       (((uint32_t)(limit) & 0xFFFFu) << 16)
#define ACF_MAP1_LIMIT_VALUE(v)     (((v) >> 16) & 0xFFFFu)
#define ACF_MAP1_LIMIT_MAX          1023u

/* IRQ_STATUS and IRQ_ENABLE */
#define ACF_IRQ_DONE                (1u << 0)
#define ACF_IRQ_UNCORRECTABLE       (1u << 1)
#define ACF_IRQ_ERROR               (1u << 2)
#define ACF_IRQ_DROP                (1u << 3)
#define ACF_IRQ_COMMIT              (1u << 4)
#define ACF_IRQ_STATE               (1u << 5)
#define ACF_IRQ_TRACK               (1u << 6)

/* Command and completion fields */
#define ACF_OP_DECODE               0u
#define ACF_OP_ENCODE               1u
#define ACF_STATUS_OK               0u
#define ACF_STATUS_UNCORRECTABLE    1u
#define ACF_STATUS_PROFILE_ERROR    2u
#define ACF_STATUS_FRAMING_ERROR    3u
#define ACF_STATUS_INVALID          4u
#define ACF_STATUS_ABORTED          5u
#define ACF_STATUS_STATE_ERROR      6u
#define ACF_STAGE_NONE              0u
#define ACF_STAGE_HARD              1u
#define ACF_STAGE_SOFT1             2u
#define ACF_STAGE_SOFT3             3u

/* Input TUSER: first-beat flag, pass index, tag */
#define ACF_TUSER(first, pass, tag) \
  ((((uint32_t)(first) & 1u) << 10) | (((uint32_t)(pass) & 3u) << 8) | ((uint32_t)(tag) & 0xFFu))

#endif
