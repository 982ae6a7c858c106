/* Semnan last-level cache, APB register map */

#ifndef SMN_REGS_H
#define SMN_REGS_H

#include <stdint.h>

/* Identification and status */
#define SMN_REG_ID                 0x0000u
#define SMN_REG_STATUS             0x0004u
#define SMN_ID_VALUE               0x534D4E01u
#define SMN_STATUS_INIT_DONE_SHIFT 0u
#define SMN_STATUS_INIT_DONE_MASK  0x00000001u

/* Per slice */
#define SMN_REG_SLICE_MODE(s)      (0x0100u + 4u * (uint32_t)(s))
#define SMN_REG_LFSR_SEED(s)       (0x0140u + 4u * (uint32_t)(s))

#define SMN_SLICE_MODE_SECURE_SHIFT 0u
#define SMN_SLICE_MODE_SECURE_MASK  0x00000001u
#define SMN_SLICE_MODE_MASKS_SHIFT  1u
#define SMN_SLICE_MODE_MASKS_MASK   0x00000002u
#define SMN_SLICE_MODE_RESET        0x00000000u

#define SMN_LFSR_SEED_SHIFT        0u
#define SMN_LFSR_SEED_MASK         0x0000FFFFu
#define SMN_LFSR_SEED_RESET        0x0000ACE1u

/* Per class */
#define SMN_REG_WAY_MASK(c)        (0x0200u + 4u * (uint32_t)(c))
#define SMN_REG_QUOTA(c)           (0x0240u + 4u * (uint32_t)(c))
#define SMN_REG_RAND_THRESH(c)     (0x0280u + 4u * (uint32_t)(c))
#define SMN_REG_XCORE_THRESH(c)    (0x02C0u + 4u * (uint32_t)(c))
#define SMN_REG_RAND_COUNT(c)      (0x0300u + 4u * (uint32_t)(c))
#define SMN_REG_XCORE_COUNT(c)     (0x0340u + 4u * (uint32_t)(c))

#define SMN_WAY_MASK_SHIFT         0u
#define SMN_WAY_MASK_MASK          0x0000FFFFu
#define SMN_WAY_MASK_RESET         0x0000FFFFu

#define SMN_QUOTA_SHIFT            0u
#define SMN_QUOTA_MASK             0x0000001Fu
#define SMN_QUOTA_RESET            16u
#define SMN_QUOTA_MAX              16u

#define SMN_THRESH_RESET           0x00000000u
#define SMN_COUNT_RESET            0x00000000u

/* Counter save and restore, window */
#define SMN_REG_SWAP_SELECT        0x0380u
#define SMN_REG_SWAP_DATA          0x0384u
#define SMN_REG_WINDOW_LENGTH      0x0390u
#define SMN_REG_WINDOW_SEQ         0x0394u
#define SMN_REG_IO_IRQ_CORE        0x0398u

#define SMN_SWAP_SELECT_CLASS_SHIFT   0u
#define SMN_SWAP_SELECT_CLASS_MASK    0x0000000Fu
#define SMN_SWAP_SELECT_COUNTER_SHIFT 4u
#define SMN_SWAP_SELECT_COUNTER_MASK  0x00000010u
#define SMN_SWAP_COUNTER_RAND         0u
#define SMN_SWAP_COUNTER_XCORE        1u

#define SMN_WINDOW_LENGTH_RESET    0xFFFFFFFFu

#define SMN_IO_IRQ_CORE_SHIFT      0u
#define SMN_IO_IRQ_CORE_MASK       0x0000000Fu

/* Per agent, 17 each */
#define SMN_REG_CAUSED_COUNT(a)    (0x0400u + 4u * (uint32_t)(a))
#define SMN_REG_RECEIVED_COUNT(a)  (0x0480u + 4u * (uint32_t)(a))
#define SMN_NUM_AGENTS             17u
#define SMN_IO_AGENT               16u

/* Slice controls shared by all slices */
#define SMN_REG_TRACKER_LIMIT      0x0500u
#define SMN_REG_TIMEOUT            0x0504u
#define SMN_REG_SCRUB_CTRL         0x0508u

#define SMN_TRACKER_LIMIT_SHIFT    0u
#define SMN_TRACKER_LIMIT_MASK     0x0000003Fu
#define SMN_TRACKER_LIMIT_RESET    16u

#define SMN_TIMEOUT_SHIFT          0u
#define SMN_TIMEOUT_MASK           0x0000FFFFu
#define SMN_TIMEOUT_RESET          4096u

#define SMN_SCRUB_CTRL_ENABLE_SHIFT   0u
#define SMN_SCRUB_CTRL_ENABLE_MASK    0x00000001u
#define SMN_SCRUB_CTRL_INTERVAL_SHIFT 16u
#define SMN_SCRUB_CTRL_INTERVAL_MASK  0xFFFF0000u
#define SMN_SCRUB_CTRL_RESET          0x00FF0000u

/* Flush engine */
#define SMN_REG_FLUSH_CTRL         0x0520u
#define SMN_REG_FLUSH_WAY          0x0524u
#define SMN_REG_FLUSH_START_LO     0x0528u
#define SMN_REG_FLUSH_START_HI     0x052Cu
#define SMN_REG_FLUSH_END_LO       0x0530u
#define SMN_REG_FLUSH_END_HI       0x0534u
#define SMN_REG_FLUSH_STATUS       0x0538u

#define SMN_FLUSH_CTRL_START_SHIFT 0u
#define SMN_FLUSH_CTRL_START_MASK  0x00000001u
#define SMN_FLUSH_CTRL_KIND_SHIFT  1u
#define SMN_FLUSH_CTRL_KIND_MASK   0x00000006u
#define SMN_FLUSH_KIND_WAY             0u
#define SMN_FLUSH_KIND_CLEAN_SHARED    1u
#define SMN_FLUSH_KIND_CLEAN_INVALID   2u

#define SMN_FLUSH_WAY_SLICE_SHIFT  0u
#define SMN_FLUSH_WAY_SLICE_MASK   0x0000000Fu
#define SMN_FLUSH_WAY_WAY_SHIFT    4u
#define SMN_FLUSH_WAY_WAY_MASK     0x000000F0u
#define SMN_FLUSH_WAY_SET_SHIFT    16u
#define SMN_FLUSH_WAY_SET_MASK     0x07FF0000u

#define SMN_FLUSH_ADDR_LO_SHIFT    6u
#define SMN_FLUSH_ADDR_LO_MASK     0xFFFFFFC0u
#define SMN_FLUSH_ADDR_HI_SHIFT    0u
#define SMN_FLUSH_ADDR_HI_MASK     0x00003FFFu

#define SMN_FLUSH_STATUS_BUSY_SHIFT  0u
#define SMN_FLUSH_STATUS_BUSY_MASK   0x00000001u
#define SMN_FLUSH_STATUS_DONE_SHIFT  1u
#define SMN_FLUSH_STATUS_DONE_MASK   0x00000002u
#define SMN_FLUSH_STATUS_ERROR_SHIFT 2u
#define SMN_FLUSH_STATUS_ERROR_MASK  0x00000004u

/* Errors */
#define SMN_REG_ERR_STATUS         0x0600u
#define SMN_REG_ERR_INFO           0x0604u
#define SMN_REG_ERR_ADDR_LO        0x0608u
#define SMN_REG_ERR_ADDR_HI        0x060Cu
#define SMN_REG_TAG_CORR_COUNT     0x0610u
#define SMN_REG_DATA_CORR_COUNT    0x0614u
#define SMN_REG_ERR_DROP_COUNT     0x0618u
#define SMN_REG_ERR_INJECT         0x0620u

#define SMN_ERR_STATUS_VALID_SHIFT    0u
#define SMN_ERR_STATUS_VALID_MASK     0x00000001u
#define SMN_ERR_STATUS_KIND_SHIFT     4u
#define SMN_ERR_STATUS_KIND_MASK      0x000000F0u
#define SMN_ERR_STATUS_OVERFLOW_SHIFT 8u
#define SMN_ERR_STATUS_OVERFLOW_MASK  0x00000100u

#define SMN_ERR_KIND_TAG_CORRECTED    1u
#define SMN_ERR_KIND_TAG_UNCORR       2u
#define SMN_ERR_KIND_DATA_CORRECTED   3u
#define SMN_ERR_KIND_DATA_UNCORR      4u
#define SMN_ERR_KIND_AXI_READ         5u
#define SMN_ERR_KIND_AXI_WRITE        6u
#define SMN_ERR_KIND_PROTOCOL         7u
#define SMN_ERR_KIND_TIMEOUT          8u

#define SMN_ERR_INFO_SLICE_SHIFT   0u
#define SMN_ERR_INFO_SLICE_MASK    0x0000000Fu
#define SMN_ERR_INFO_WAY_SHIFT     4u
#define SMN_ERR_INFO_WAY_MASK      0x000000F0u
#define SMN_ERR_INFO_BEAT_SHIFT    8u
#define SMN_ERR_INFO_BEAT_MASK     0x00000100u
#define SMN_ERR_INFO_AGENT_SHIFT   9u
#define SMN_ERR_INFO_AGENT_MASK    0x00003E00u
#define SMN_ERR_INFO_OPCODE_SHIFT  14u
#define SMN_ERR_INFO_OPCODE_MASK   0x0003C000u
#define SMN_ERR_INFO_SET_SHIFT     18u
#define SMN_ERR_INFO_SET_MASK      0x1FFC0000u

#define SMN_ERR_ADDR_HI_SHIFT      0u
#define SMN_ERR_ADDR_HI_MASK       0x000000FFu

#define SMN_ERR_INJECT_SLICE_SHIFT 0u
#define SMN_ERR_INJECT_SLICE_MASK  0x0000000Fu
#define SMN_ERR_INJECT_KIND_SHIFT  4u
#define SMN_ERR_INJECT_KIND_MASK   0x00000070u
#define SMN_ERR_INJECT_BIT_SHIFT   8u
#define SMN_ERR_INJECT_BIT_MASK    0x00007F00u
#define SMN_ERR_INJECT_WORD_SHIFT  16u
#define SMN_ERR_INJECT_WORD_MASK   0x00030000u
#define SMN_ERR_INJECT_BEAT_SHIFT  18u
#define SMN_ERR_INJECT_BEAT_MASK   0x00040000u
#define SMN_INJECT_NONE            0u
#define SMN_INJECT_TAG_SINGLE      1u
#define SMN_INJECT_TAG_DOUBLE      2u
#define SMN_INJECT_DATA_DOUBLE     3u
#define SMN_INJECT_DATA_SINGLE     4u

/* Code word widths for BIT. A data word is 64 data bits and 8 check bits. A
   tag word depends on the build through log2 of the slice and set counts. */
#define SMN_DATA_CODE_BITS         72u
#define SMN_DATA_CHECK_FIRST_BIT   64u
#define SMN_TAG_ENTRY_BITS(slice_bits, set_bits) (69u - (slice_bits) - (set_bits))
#define SMN_TAG_CODE_BITS(slice_bits, set_bits)                \
  (SMN_TAG_ENTRY_BITS(slice_bits, set_bits) +                  \
   ((SMN_TAG_ENTRY_BITS(slice_bits, set_bits) <= 57u) ? 7u : 8u))

/* Interrupts */
#define SMN_REG_IRQ_STATUS         0x0700u
#define SMN_REG_IRQ_ENABLE         0x0704u
#define SMN_REG_RAND_ALARM         0x0708u
#define SMN_REG_XCORE_ALARM        0x070Cu

#define SMN_IRQ_CORE_SHIFT         0u
#define SMN_IRQ_CORE_MASK          0x0000FFFFu
#define SMN_IRQ_ERROR_SHIFT        16u
#define SMN_IRQ_ERROR_MASK         0x00010000u

#define SMN_ALARM_CLASS_SHIFT      0u
#define SMN_ALARM_CLASS_MASK       0x0000FFFFu

/* Cycles from the end of an APB write to the first pass whose victim choice
   sees it */
#define SMN_CONFIG_DELAY           4u

#endif
