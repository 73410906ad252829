#ifndef WPTR_REGS_H
#define WPTR_REGS_H

#include <stdint.h>

/* AXI4-Lite register offsets */
#define WPTR_ID                      0x000u
#define WPTR_VERSION                 0x004u
#define WPTR_CONTROL                 0x008u
#define WPTR_STATUS                  0x00Cu
#define WPTR_EPOCH                   0x010u
#define WPTR_COMMIT                  0x014u
#define WPTR_COMMIT_SEQ_LO           0x018u
#define WPTR_COMMIT_SEQ_HI           0x01Cu
#define WPTR_KILL                    0x020u
#define WPTR_ARB_REPORT_RUN          0x024u
#define WPTR_LINK_STATUS             0x028u
#define WPTR_ARB_STEP_RUN            0x02Cu
#define WPTR_RING_BASE_LO            0x030u
#define WPTR_RING_BASE_HI            0x034u
#define WPTR_RING_SIZE_LOG2          0x038u
#define WPTR_RING_PRODUCER           0x03Cu
#define WPTR_RING_CONSUMER           0x040u
#define WPTR_RING_LOW_WATER          0x044u
#define WPTR_RING_DROPPED            0x048u
#define WPTR_FAIL_CLOSED             0x04Cu
#define WPTR_IRQ_STATUS              0x050u
#define WPTR_IRQ_ENABLE              0x054u
#define WPTR_MASS_CANCEL             0x058u
#define WPTR_MASS_CANCEL_STATUS      0x05Cu
#define WPTR_QUERY_KEY               0x060u
#define WPTR_QUERY_START             0x064u
#define WPTR_QUERY_STATUS            0x068u
#define WPTR_QUERY_SEQ_LO            0x070u
#define WPTR_QUERY_SEQ_HI            0x074u
#define WPTR_QUERY_OPEN_BUY_LO       0x078u
#define WPTR_QUERY_OPEN_BUY_HI       0x07Cu
#define WPTR_QUERY_OPEN_SELL_LO      0x080u
#define WPTR_QUERY_OPEN_SELL_HI      0x084u
#define WPTR_QUERY_NET_LO            0x088u
#define WPTR_QUERY_NET_HI            0x08Cu
#define WPTR_QUERY_ACCOUNT_OPEN(w)   (0x090u + 4u * (w))  /* w = 0..3, low word first */
#define WPTR_QUERY_GROUP_OPEN(w)     (0x0A0u + 4u * (w))
#define WPTR_QUERY_FIRM_OPEN(w)      (0x0B0u + 4u * (w))
#define WPTR_SESSION_RATE_INTERVAL(p) (0x0C0u + 8u * (p))  /* p = 0..7 */
#define WPTR_SESSION_RATE_BURST(p)   (0x0C4u + 8u * (p))
#define WPTR_COUNTER_LO(n)           (0x100u + 8u * (n))
#define WPTR_COUNTER_HI(n)           (0x104u + 8u * (n))  /* latched by the low-word read */
#define WPTR_COUNTER_CLEAR           0x158u

#define WPTR_ID_VALUE                0x57505452u

/* CONTROL */
#define WPTR_CONTROL_GATE_OPEN       (1u << 0)

/* STATUS */
#define WPTR_STATUS_INIT_DONE        (1u << 0)
#define WPTR_STATUS_GATE_OPEN        (1u << 1)
#define WPTR_STATUS_FAIL_CLOSED      (1u << 2)
#define WPTR_STATUS_COMMIT_BUSY      (1u << 3)
#define WPTR_STATUS_ACTIVE_BANK      (1u << 4)
#define WPTR_STATUS_MASS_CANCEL_BUSY (1u << 5)
#define WPTR_STATUS_QUERY_BUSY       (1u << 6)
#define WPTR_STATUS_AUDIT_ERROR      (1u << 7)

/* KILL */
#define WPTR_KILL_LEVEL_GLOBAL       0u
#define WPTR_KILL_LEVEL_FIRM         1u
#define WPTR_KILL_LEVEL_GROUP        2u
#define WPTR_KILL_LEVEL_ACCOUNT      3u
#define WPTR_KILL_WORD(level, index, set) \
  (((uint32_t)(index) & 0xFFFu) | (((uint32_t)(level) & 3u) << 12) | ((set) ? (1u << 16) : 0u))

/* IRQ_STATUS and IRQ_ENABLE */
#define WPTR_IRQ_FAIL_CLOSED         (1u << 0)
#define WPTR_IRQ_COMMIT_DONE         (1u << 1)
#define WPTR_IRQ_MASS_CANCEL_DONE    (1u << 2)
#define WPTR_IRQ_OVERFILL            (1u << 3)
#define WPTR_IRQ_REPORT_DISCARDED    (1u << 4)
#define WPTR_IRQ_AUDIT_ERROR         (1u << 5)
#define WPTR_IRQ_QUERY_DONE          (1u << 6)

/* MASS_CANCEL; every session only together with the account filter */
#define WPTR_MASS_CANCEL_WORD(session, filter, account) \
  (((uint32_t)(session) & 7u) | ((filter) ? (1u << 8) : 0u) | (((uint32_t)(account) & 0xFFFu) << 16))
#define WPTR_MASS_CANCEL_ALL_SESSIONS (1u << 9)
#define WPTR_MASS_CANCEL_STATUS_BUSY (1u << 0)

/* QUERY_KEY and QUERY_STATUS */
#define WPTR_QUERY_KEY_WORD(account, instrument) \
  (((uint32_t)(account) & 0xFFFu) | (((uint32_t)(instrument) & 0xFFFFu) << 16))
#define WPTR_QUERY_STATUS_BUSY       (1u << 0)
#define WPTR_QUERY_STATUS_FOUND      (1u << 1)

/* COUNTER indices */
#define WPTR_COUNTER_SEQUENCED        0u
#define WPTR_COUNTER_NEW_ACCEPTED     1u
#define WPTR_COUNTER_REPLACE_ACCEPTED 2u
#define WPTR_COUNTER_CANCEL_ACCEPTED  3u
#define WPTR_COUNTER_REJECTED         4u
#define WPTR_COUNTER_REPORT_APPLIED   5u
#define WPTR_COUNTER_REPORT_DISCARDED 6u
#define WPTR_COUNTER_OVERFILL         7u
#define WPTR_COUNTER_VENUE_BUSY       8u
#define WPTR_COUNTER_MASS_CANCEL_STEP 9u
#define WPTR_COUNTER_CYCLES           10u
#define WPTR_COUNTER_CLEAR_ALL        0x3FFu  /* one bit per counter 0 to 9 */

/* Bulk-load address map (AXI4 slave, shadow bank) */
#define WPTR_LOAD_INSTRUMENT(i)      (0x00000000u + 64u * (uint32_t)(i))
#define WPTR_LOAD_TICK_BAND(t, b)    (0x00400000u + 32u * (8u * (uint32_t)(t) + (uint32_t)(b)))
#define WPTR_LOAD_ACCOUNT(a)         (0x00500000u + 128u * (uint32_t)(a))
#define WPTR_LOAD_GROUP(g)           (0x00600000u + 64u * (uint32_t)(g))
#define WPTR_LOAD_FIRM(f)            (0x00700000u + 64u * (uint32_t)(f))

#define WPTR_TRADING_CLOSED          0u
#define WPTR_TRADING_OPEN            1u
#define WPTR_TRADING_HALTED          2u

/* Reject reasons; the code is the priority, lowest first */
enum wptr_reason {
  WPTR_REASON_NONE = 0,
  WPTR_REASON_MALFORMED = 1,
  WPTR_REASON_GATE_CLOSED = 2,
  WPTR_REASON_SESSION_NOT_PERMITTED = 3,
  WPTR_REASON_KILL = 4,
  WPTR_REASON_INSTRUMENT_STATE = 5,
  WPTR_REASON_VENUE_NOT_ALLOWED = 6,
  WPTR_REASON_VENUE_DOWN = 7,
  WPTR_REASON_DUPLICATE_ID = 8,
  WPTR_REASON_UNKNOWN_ORDER = 9,
  WPTR_REASON_CANCEL_PENDING = 10,
  WPTR_REASON_REPLACE_PENDING = 11,
  WPTR_REASON_LOT = 12,
  WPTR_REASON_QUANTITY_LIMIT = 13,
  WPTR_REASON_TICK = 14,
  WPTR_REASON_COLLAR = 15,
  WPTR_REASON_STALE_REFERENCE = 16,
  WPTR_REASON_NOTIONAL_OVERFLOW = 17,
  WPTR_REASON_ORDER_NOTIONAL_LIMIT = 18,
  WPTR_REASON_RATE_LIMIT = 19,
  WPTR_REASON_POSITION_LIMIT = 20,
  WPTR_REASON_ACCOUNT_OPEN_LIMIT = 21,
  WPTR_REASON_GROUP_OPEN_LIMIT = 22,
  WPTR_REASON_FIRM_OPEN_LIMIT = 23,
  WPTR_REASON_POSITION_BUCKET_FULL = 24,
  WPTR_REASON_ORDER_INDEX_FULL = 25,
  WPTR_REASON_ORDER_TABLE_FULL = 26,
  WPTR_REASON_VENUE_BUSY = 27,
  WPTR_REASON_AUDIT_FAIL_CLOSED = 28
};

/* Report outcomes in the audit record */
#define WPTR_OUTCOME_STALE_HANDLE    0x40u
#define WPTR_OUTCOME_EPOCH_MISMATCH  0x41u
#define WPTR_OUTCOME_ECHO_MISMATCH   0x42u
#define WPTR_OUTCOME_UNEXPECTED      0x43u
#define WPTR_OUTCOME_OVERFILL        0x44u
#define WPTR_OUTCOME_WALK_SKIP       0x45u

/* Audit record, 32 bytes, little-endian */
struct wptr_audit_record {
  uint64_t sequence;
  uint64_t cycle;
  uint64_t ptp;
  uint64_t info; /* [7:0] type, [15:8] outcome, [20:16] source, [21] bank, [38:22] slot, [54:39] generation */
};

#endif
