#ifndef CMG_SYNC_H
#define CMG_SYNC_H

/* command page */
#define CMG_PAGE_SIZE                0x1000u
#define CMG_NUM_WINDOWS              16u
#define CMG_NUM_NEXT                 8u
#define CMG_WINDOW_STRIDE            0x80u
#define CMG_WINDOW(w)                ((w) * CMG_WINDOW_STRIDE)

/* window registers, relative to CMG_WINDOW(w) */
#define CMG_WIN_ARG0                 0x00u
#define CMG_WIN_ARG1                 0x08u
#define CMG_WIN_LOCK_ACQ             0x10u
#define CMG_WIN_LOCK_REL             0x18u
#define CMG_WIN_AMO                  0x20u
#define CMG_WIN_WAIT_ADDR            0x28u
#define CMG_WIN_RANGE_ADD            0x30u
#define CMG_WIN_RANGE_BEGIN          0x38u
#define CMG_WIN_RANGE_END            0x40u
#define CMG_WIN_BARRIER              0x48u
#define CMG_WIN_STATUS               0x50u
#define CMG_WIN_RESULT               0x58u
#define CMG_WIN_WAIT                 0x60u

/* page registers */
#define CMG_PAGE_IRQ_STATUS          0x800u
#define CMG_PAGE_IRQ_ENABLE          0x808u
#define CMG_PAGE_TILE_INFO           0x810u

/* LOCK_ACQ and LOCK_REL data */
#define CMG_LOCK_ADDR_SHIFT          0u
#define CMG_LOCK_ADDR_MASK           0xFFFFFFFFFFull
#define CMG_LOCK_SHARED              (1ull << 48)
#define CMG_REL_CLEAR_POISON         (1ull << 0)

/* AMO and WAIT_ADDR data */
#define CMG_SYNC_ADDR_SHIFT          0u
#define CMG_SYNC_ADDR_MASK           0x1FFFFull
#define CMG_AMO_OP_SHIFT             32u
#define CMG_AMO_OP_MASK              0xFull
#define CMG_SIZE_SHIFT               40u
#define CMG_SIZE_MASK                0x1ull
#define CMG_SIZE_32                  0u
#define CMG_SIZE_64                  1u
#define CMG_WAKE_SHIFT               44u
#define CMG_WAKE_MASK                0x3ull
#define CMG_SLICE_SYNC_BYTES         16384u

/* RANGE_ADD data, size in ARG0 */
#define CMG_RANGE_BASE_SHIFT         0u
#define CMG_RANGE_BASE_MASK          0xFFFFFFFFFFull
#define CMG_RANGE_DOMAIN_SHIFT       48u
#define CMG_RANGE_DOMAIN_MASK        0x1Full
#define CMG_RANGE_SIZE_MAX           0x100000000ull
#define CMG_RANGE_MAX_ITEMS          8u
#define CMG_DOMAINS_PER_SLICE        4u

/* BARRIER data */
#define CMG_BARRIER_ID_SHIFT         0u
#define CMG_BARRIER_ID_MASK          0x1FFull
#define CMG_BARRIER_MEMBERS_SHIFT    16u
#define CMG_BARRIER_MEMBERS_MASK     0x7Full
#define CMG_BARRIERS_PER_SLICE       64u

/* STATUS and WAIT */
#define CMG_STATUS_CODE_SHIFT        0u
#define CMG_STATUS_CODE_MASK         0xFull
#define CMG_STATUS_POISON            (1ull << 4)
#define CMG_STATUS_HOLD              (1ull << 5)
#define CMG_STATUS_SHARED            (1ull << 6)

/* status codes */
#define CMG_ST_IDLE                  0u
#define CMG_ST_PENDING               1u
#define CMG_ST_OK                    2u
#define CMG_ST_MISMATCH              3u
#define CMG_ST_FULL                  4u
#define CMG_ST_ECC                   5u
#define CMG_ST_NO_NEXT               6u
#define CMG_ST_DUP_LOCK              7u
#define CMG_ST_NOT_HELD              8u
#define CMG_ST_MISUSE                9u
#define CMG_ST_UNSUPPORTED           10u

/* AMO opcodes */
#define CMG_AMO_LOAD                 0u
#define CMG_AMO_SWAP                 1u
#define CMG_AMO_ADD                  2u
#define CMG_AMO_AND                  3u
#define CMG_AMO_OR                   4u
#define CMG_AMO_XOR                  5u
#define CMG_AMO_SMIN                 6u
#define CMG_AMO_SMAX                 7u
#define CMG_AMO_UMIN                 8u
#define CMG_AMO_UMAX                 9u
#define CMG_AMO_CAS                  10u

/* wake modes */
#define CMG_WAKE_NONE                0u
#define CMG_WAKE_ONE                 1u
#define CMG_WAKE_ALL                 2u
#define CMG_WAKE_RESERVED            3u  /* ends MISUSE */

/* IRQ_STATUS and IRQ_ENABLE */
#define CMG_IRQ_LEASE                (1ull << 0)
#define CMG_IRQ_ERROR                (1ull << 1)
#define CMG_IRQ_DOORBELL             (1ull << 2)

/* TILE_INFO */
#define CMG_TILE_INFO_ID_SHIFT       0u
#define CMG_TILE_INFO_ID_MASK        0x3Full
#define CMG_TILE_INFO_TILES_SHIFT    8u
#define CMG_TILE_INFO_TILES_MASK     0xFFull
#define CMG_TILE_INFO_WINDOWS_SHIFT  16u
#define CMG_TILE_INFO_WINDOWS_MASK   0xFull
#define CMG_TILE_INFO_NEXT_SHIFT     20u
#define CMG_TILE_INFO_NEXT_MASK      0xFull

/* command launch values */
#define CMG_CMD_AMO(addr, op, size, wake) \
  ((((unsigned long long)(addr) & CMG_SYNC_ADDR_MASK) << CMG_SYNC_ADDR_SHIFT) | \
   (((unsigned long long)(op) & CMG_AMO_OP_MASK) << CMG_AMO_OP_SHIFT) | \
   (((unsigned long long)(size) & CMG_SIZE_MASK) << CMG_SIZE_SHIFT) | \
   (((unsigned long long)(wake) & CMG_WAKE_MASK) << CMG_WAKE_SHIFT))
#define CMG_CMD_WAIT(addr, size) \
  ((((unsigned long long)(addr) & CMG_SYNC_ADDR_MASK) << CMG_SYNC_ADDR_SHIFT) | \
   (((unsigned long long)(size) & CMG_SIZE_MASK) << CMG_SIZE_SHIFT))
#define CMG_CMD_RANGE(base, domain) \
  ((((unsigned long long)(base) & CMG_RANGE_BASE_MASK) << CMG_RANGE_BASE_SHIFT) | \
   (((unsigned long long)(domain) & CMG_RANGE_DOMAIN_MASK) << CMG_RANGE_DOMAIN_SHIFT))
#define CMG_CMD_BARRIER(id, members) \
  ((((unsigned long long)(id) & CMG_BARRIER_ID_MASK) << CMG_BARRIER_ID_SHIFT) | \
   (((unsigned long long)(members) & CMG_BARRIER_MEMBERS_MASK) << CMG_BARRIER_MEMBERS_SHIFT))
#define CMG_STATUS_CODE(status) \
  ((unsigned)(((status) >> CMG_STATUS_CODE_SHIFT) & CMG_STATUS_CODE_MASK))

/* APB registers, 32 bits */
#define CMG_CSR_ID                   0x000u
#define CMG_CSR_VERSION              0x004u
#define CMG_CSR_BUILD                0x008u
#define CMG_CSR_INIT_STATUS          0x00Cu
#define CMG_CSR_LEASE_LIMIT          0x010u
#define CMG_CSR_RECOVERY             0x014u
#define CMG_CSR_NACK_BACKOFF         0x018u
#define CMG_CSR_ERR_TARGET           0x01Cu
#define CMG_CSR_DOORBELL             0x020u
#define CMG_CSR_ECC_ADDR             0x024u
#define CMG_CSR_ECC_MASK_LO          0x028u
#define CMG_CSR_ECC_MASK_HI          0x02Cu
#define CMG_CSR_ECC_CTRL             0x030u
#define CMG_CSR_ERRLOG_STATUS        0x040u
#define CMG_CSR_ERRLOG_DATA0         0x044u
#define CMG_CSR_ERRLOG_DATA1         0x048u
#define CMG_CSR_ERRLOG_POP           0x04Cu
#define CMG_CSR_COUNTER_CLEAR        0x080u
#define CMG_CSR_SLICE_BASE           0x100u
#define CMG_CSR_SLICE_STRIDE         0x40u
#define CMG_CSR_SLICE(s)             (CMG_CSR_SLICE_BASE + (s) * CMG_CSR_SLICE_STRIDE)

/* per-slice counters, relative to CMG_CSR_SLICE(s) */
#define CMG_CNT_ACQ                  0x00u
#define CMG_CNT_ACQ_CONTENDED        0x04u
#define CMG_CNT_RANGE_BLOCKED        0x08u
#define CMG_CNT_AMO                  0x0Cu
#define CMG_CNT_WAIT                 0x10u
#define CMG_CNT_BARRIER              0x14u
#define CMG_CNT_WAIT_SUM_LO          0x18u
#define CMG_CNT_WAIT_SUM_HI          0x1Cu
#define CMG_CNT_WAIT_MAX             0x20u
#define CMG_CNT_ACQ_SHARED           0x24u
#define CMG_CNT_DRAIN_GRANT          0x28u
#define CMG_CNT_CHI_OP               0x2Cu
#define CMG_CNT_CHI_ERR              0x30u

/* register values and fields */
#define CMG_ID_VALUE                 0x434D4753u
#define CMG_VERSION_VALUE            0x00000100u
#define CMG_BUILD_TILES_SHIFT        0u
#define CMG_BUILD_TILES_MASK         0xFFu
#define CMG_BUILD_MESH_X_SHIFT       8u
#define CMG_BUILD_MESH_X_MASK        0xFu
#define CMG_BUILD_MESH_Y_SHIFT       12u
#define CMG_BUILD_MESH_Y_MASK        0xFu
#define CMG_BUILD_SLICES_SHIFT       16u
#define CMG_BUILD_SLICES_MASK        0xFu
#define CMG_INIT_LOCK_TABLES         (1u << 0)
#define CMG_INIT_SYNC_MEMORY         (1u << 1)
#define CMG_RECOVERY_POISON          (1u << 0)
#define CMG_NACK_BACKOFF_MASK        0xFFFFu
#define CMG_NACK_BACKOFF_RESET       16u
#define CMG_TILE_MASK                0x3Fu
#define CMG_ECC_CTRL_CHECK_MASK      0xFFu
#define CMG_ECC_CTRL_ARM             (1u << 31)
#define CMG_ERRLOG_HELD_SHIFT        0u
#define CMG_ERRLOG_HELD_MASK         0xFFu
#define CMG_ERRLOG_DROPPED_SHIFT     8u
#define CMG_ERRLOG_DROPPED_MASK      0xFFu

/* error log record, DATA1:DATA0 */
#define CMG_ERR_ADDR_SHIFT           0u
#define CMG_ERR_ADDR_MASK            0xFFFFFFFFFFull
#define CMG_ERR_SLICE_SHIFT          40u
#define CMG_ERR_SLICE_MASK           0x7ull
#define CMG_ERR_TILE_SHIFT           43u
#define CMG_ERR_TILE_MASK            0x3Full
#define CMG_ERR_CODE_SHIFT           49u
#define CMG_ERR_CODE_MASK            0xFull

/* LeaseExpired record of a range group, in CMG_ERR_ADDR */
#define CMG_LEASE_RANGE_DOMAIN_SHIFT 0u
#define CMG_LEASE_RANGE_DOMAIN_MASK  0x1Full
#define CMG_LEASE_RANGE_WINDOW_SHIFT 8u
#define CMG_LEASE_RANGE_WINDOW_MASK  0xFull

/* leases count in steps of (LEASE_LIMIT >> CMG_LEASE_STEP_SHIFT) + 1 cycles */
#define CMG_LEASE_STEP_SHIFT         4u

/* error codes */
#define CMG_ERR_NONE                 0u
#define CMG_ERR_POISON_EVICTED       1u
#define CMG_ERR_ECC_CORRECTED        2u
#define CMG_ERR_ECC_FATAL            3u
#define CMG_ERR_LEASE_EXPIRED        4u
#define CMG_ERR_WAKE_DROPPED         5u
#define CMG_ERR_CHI_REFUSED          6u
#define CMG_ERR_CHI_ECC_CORRECTED    7u
#define CMG_ERR_CHI_ECC_FATAL        8u

#endif
