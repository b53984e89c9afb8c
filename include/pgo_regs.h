/* Poggio-MMU monitor registers, ownership table and violation log */

#ifndef PGO_REGS_H
#define PGO_REGS_H

#include <stdint.h>

/* Register offsets from the block's APB base; every register is 32 bits */
#define PGO_ID              0x000u
#define PGO_NODE            0x004u
#define PGO_OWN_BASE_LO     0x010u
#define PGO_OWN_BASE_HI     0x014u
#define PGO_OWN_LIMIT       0x018u
#define PGO_OWN_CTRL        0x01Cu
#define PGO_EPOCH_BUMP      0x020u
#define PGO_EPOCH_SELECT    0x024u
#define PGO_EPOCH_VALUE     0x028u
#define PGO_SHOOTDOWN       0x030u
#define PGO_SD_STATUS       0x034u
#define PGO_SD_TIMEOUT      0x038u
#define PGO_LOG_BASE_LO     0x040u
#define PGO_LOG_BASE_HI     0x044u
#define PGO_LOG_SIZE        0x048u
#define PGO_LOG_HEAD        0x04Cu
#define PGO_LOG_TAIL        0x050u
#define PGO_LOG_OVERFLOW    0x054u
#define PGO_IRQ_STATUS      0x060u
#define PGO_IRQ_ENABLE      0x064u
#define PGO_ERROR           0x068u

/* ID */
#define PGO_ID_VALUE        0x50474F01u

/* NODE */
#define PGO_NODE_ID_MASK          0x3u
#define PGO_NODE_RING_SIZE_SHIFT  8
#define PGO_NODE_RING_SIZE_MASK   0xFu

/* OWN_BASE_LO holds PA[31:3] in place, OWN_BASE_HI holds PA[39:32] in [7:0] */
#define PGO_OWN_BASE_LO_MASK  0xFFFFFFF8u
#define PGO_BASE_HI_MASK      0xFFu
#define PGO_OWN_LIMIT_MASK    0x7FFFFu
#define PGO_OWN_CTRL_ENABLE   (1u << 0)

/* EPOCH_BUMP, EPOCH_SELECT and SHOOTDOWN take an enclave ID in [5:0] */
#define PGO_ENCLAVE_MASK          0x3Fu
#define PGO_SHOOTDOWN_SCOPE_ALL   (1u << 8)

/* EPOCH_VALUE */
#define PGO_EPOCH_VALUE_EPOCH_SHIFT     0
#define PGO_EPOCH_VALUE_CURRENT_SHIFT   8
#define PGO_EPOCH_VALUE_PREVIOUS_SHIFT  16
#define PGO_EPOCH_VALUE_FIELD_MASK      0xFFu
#define PGO_EPOCH_VALUE_PARKED          (1u << 24)

/* SD_STATUS */
#define PGO_SD_STATUS_BUSY     (1u << 0)
#define PGO_SD_STATUS_DONE     (1u << 1)
#define PGO_SD_STATUS_TIMEOUT  (1u << 2)

#define PGO_SD_TIMEOUT_RESET   0x00010000u

/* LOG_BASE_LO holds PA[31:5] in place, LOG_BASE_HI holds PA[39:32] in [7:0] */
#define PGO_LOG_BASE_LO_MASK   0xFFFFFFE0u
#define PGO_LOG_INDEX_MASK     0xFFFFu

/* IRQ_STATUS and IRQ_ENABLE; LOG_NOT_EMPTY follows LOG_HEAD != LOG_TAIL and ignores writes */
#define PGO_IRQ_LOG_NOT_EMPTY    (1u << 0)
#define PGO_IRQ_LOG_WRITE_ERROR  (1u << 1)
#define PGO_IRQ_UNDERFLOW        (1u << 2)
#define PGO_IRQ_SD_DONE          (1u << 3)
#define PGO_IRQ_SD_TIMEOUT       (1u << 4)

/* ERROR */
#define PGO_ERROR_UNDERFLOW      (1u << 0)
#define PGO_ERROR_LOG_WRITE      (1u << 1)

/* Ownership table: one 64-bit region descriptor per 2 MiB region, at OWN_BASE + PA[39:21] * 8 */
#define PGO_REGION_SHIFT         21
#define PGO_DESC_KIND_MASK       0x3ull
#define PGO_DESC_INVALID         0x0ull
#define PGO_DESC_UNIFORM         0x1ull
#define PGO_DESC_TABLE           0x2ull
#define PGO_DESC_RESERVED        0x3ull
#define PGO_DESC_UNIFORM_SHIFT   16
#define PGO_DESC_TABLE_MASK      0x000000FFFFFFF000ull

/* A table region points to 512 page entries of 16 bits, entry i at table + i * 2 */
#define PGO_PAGE_ENTRIES         512u
#define PGO_PAGE_INDEX(pa)       (((pa) >> 12) & 0x1FFu)

/* Page entry */
#define PGO_ENTRY_OWNED          (1u << 15)
#define PGO_ENTRY_OWNER_SHIFT    9
#define PGO_ENTRY_OWNER_MASK     0x3Fu
#define PGO_ENTRY_STATE_SHIFT    7
#define PGO_ENTRY_STATE_MASK     0x3u
#define PGO_ENTRY_KEY_MASK       0x3Fu

#define PGO_STATE_PRIVATE        0u
#define PGO_STATE_SHARED_READ    1u
#define PGO_STATE_SHARED_WRITE   2u
#define PGO_STATE_RESERVED       3u

#define PGO_PAGE_ENTRY(owner, state, key) \
  ((uint16_t)(PGO_ENTRY_OWNED | (((owner) & PGO_ENTRY_OWNER_MASK) << PGO_ENTRY_OWNER_SHIFT) | \
              (((state) & PGO_ENTRY_STATE_MASK) << PGO_ENTRY_STATE_SHIFT) | ((key) & PGO_ENTRY_KEY_MASK)))

/* Violation log: LOG_SIZE records of 32 bytes, record n at LOG_BASE + n * 32 */
#define PGO_LOG_RECORD_BYTES     32u

struct pgo_log_record {
  uint64_t info;
  uint64_t vaddr;
  uint64_t gpa;
  uint64_t paddr;
};

/* Fields of pgo_log_record.info */
#define PGO_LOG_REQUESTER_SHIFT   0
#define PGO_LOG_OWNER_SHIFT       8
#define PGO_LOG_ENCLAVE_MASK      0x3Full
#define PGO_LOG_OWNED             (1ull << 16)
#define PGO_LOG_STATE_SHIFT       17
#define PGO_LOG_STATE_MASK        0x3ull
#define PGO_LOG_ACCESS_SHIFT      20
#define PGO_LOG_ACCESS_MASK       0x3ull
#define PGO_LOG_TABLE_PAGE        (1ull << 22)
#define PGO_LOG_G_STAGE           (1ull << 23)
#define PGO_LOG_NODE_SHIFT        24
#define PGO_LOG_NODE_MASK         0x3ull

#define PGO_ACCESS_LOAD           0u
#define PGO_ACCESS_STORE          1u
#define PGO_ACCESS_AMO            2u
#define PGO_ACCESS_EXEC           3u

#endif
