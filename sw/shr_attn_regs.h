#ifndef SHR_ATTN_REGS_H
#define SHR_ATTN_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define SHR_ID                 0x000u
#define SHR_VERSION            0x004u
#define SHR_CTRL               0x008u
#define SHR_STATUS             0x00Cu
#define SHR_DESC_BASE_LO       0x010u
#define SHR_DESC_BASE_HI       0x014u
#define SHR_DESC_SIZE          0x018u
#define SHR_DESC_HEAD          0x01Cu
#define SHR_DESC_TAIL          0x020u
#define SHR_COMP_BASE_LO       0x024u
#define SHR_COMP_BASE_HI       0x028u
#define SHR_COMP_SIZE          0x02Cu
#define SHR_COMP_HEAD          0x030u
#define SHR_COMP_TAIL          0x034u
#define SHR_IRQ_STATUS         0x040u
#define SHR_IRQ_ENABLE         0x044u
#define SHR_ERR_ADDR_LO        0x050u
#define SHR_ERR_ADDR_HI        0x054u
#define SHR_ERR_INFO           0x058u
#define SHR_FATAL_INFO         0x05Cu
#define SHR_PERF_PASS1         0x060u
#define SHR_PERF_PASS2         0x064u
#define SHR_PERF_READ_BEATS    0x068u
#define SHR_PERF_JOBS          0x06Cu

/* FIXED VALUES */
#define SHR_ID_VALUE           0x53485241u
#define SHR_VERSION_VALUE      0x00010000u

/* CTRL */
#define SHR_CTRL_ENABLE_SHIFT          0
#define SHR_CTRL_ENABLE_MASK           0x00000001u
#define SHR_CTRL_CLEAR_COUNTERS_SHIFT  1
#define SHR_CTRL_CLEAR_COUNTERS_MASK   0x00000002u

/* STATUS */
#define SHR_STATUS_BUSY_SHIFT          0
#define SHR_STATUS_BUSY_MASK           0x00000001u
#define SHR_STATUS_HALTED_SHIFT        1
#define SHR_STATUS_HALTED_MASK         0x00000002u
#define SHR_STATUS_ASLEEP_SHIFT        2
#define SHR_STATUS_ASLEEP_MASK         0x00000004u
#define SHR_STATUS_IN_FLIGHT_SHIFT     4
#define SHR_STATUS_IN_FLIGHT_MASK      0x00000070u

/* RING REGISTERS */
#define SHR_RING_BASE_LO_MASK          0xFFFFFFC0u
#define SHR_RING_BASE_HI_MASK          0x000000FFu
#define SHR_RING_INDEX_MASK            0x0000FFFFu
#define SHR_RING_ENTRY_BYTES           64u
#define SHR_RING_MIN_ENTRIES           2u

/* IRQ_STATUS AND IRQ_ENABLE */
#define SHR_IRQ_DONE_SHIFT             0
#define SHR_IRQ_DONE_MASK              0x00000001u
#define SHR_IRQ_ERROR_SHIFT            1
#define SHR_IRQ_ERROR_MASK             0x00000002u
#define SHR_IRQ_FATAL_SHIFT            2
#define SHR_IRQ_FATAL_MASK             0x00000004u
#define SHR_IRQ_ALL_MASK               0x00000007u

/* ERROR CAPTURE */
#define SHR_ERR_ADDR_HI_MASK           0x000000FFu
#define SHR_ERR_INFO_VALID_SHIFT       0
#define SHR_ERR_INFO_VALID_MASK        0x00000001u
#define SHR_ERR_INFO_WRITE_SHIFT       1
#define SHR_ERR_INFO_WRITE_MASK        0x00000002u
#define SHR_ERR_INFO_RESP_SHIFT        2
#define SHR_ERR_INFO_RESP_MASK         0x0000000Cu
#define SHR_ERR_INFO_JOB_SHIFT         4
#define SHR_ERR_INFO_JOB_MASK          0x00000030u
#define SHR_ERR_INFO_SOURCE_SHIFT      8
#define SHR_ERR_INFO_SOURCE_MASK       0x00000F00u

/* FATAL_INFO */
#define SHR_FATAL_INFO_INDEX_SHIFT      0
#define SHR_FATAL_INFO_INDEX_MASK       0x0000FFFFu
#define SHR_FATAL_INFO_COMPLETION_SHIFT 16
#define SHR_FATAL_INFO_COMPLETION_MASK  0x00010000u

/* DESCRIPTOR WORDS */
#define SHR_DESC_WORDS                 16
#define SHR_DESC_W_CONTROL             0
#define SHR_DESC_W_COOKIE              1
#define SHR_DESC_W_SHAPE               2
#define SHR_DESC_W_LENGTH              3
#define SHR_DESC_W_BLOCK_TABLE_LO      4
#define SHR_DESC_W_BLOCK_TABLE_HI      5
#define SHR_DESC_W_POOL_LO             6
#define SHR_DESC_W_POOL_HI             7
#define SHR_DESC_W_QUERY_LO            8
#define SHR_DESC_W_QUERY_HI            9
#define SHR_DESC_W_OUTPUT_LO           10
#define SHR_DESC_W_OUTPUT_HI           11
#define SHR_DESC_W_PAGE_LIST_LO        12
#define SHR_DESC_W_PAGE_LIST_HI        13
#define SHR_DESC_W_APPEND              14
#define SHR_DESC_ADDR_HI_MASK          0x000000FFu

/* DESCRIPTOR FIELDS */
#define SHR_DESC_OPCODE_SHIFT          0
#define SHR_DESC_OPCODE_MASK           0x0000000Fu
#define SHR_DESC_PAGE_LIST_SHIFT       8
#define SHR_DESC_PAGE_LIST_MASK        0x00000100u
#define SHR_DESC_IRQ_SHIFT             9
#define SHR_DESC_IRQ_MASK              0x00000200u
#define SHR_DESC_HEADS_SHIFT           0
#define SHR_DESC_HEADS_MASK            0x00000007u
#define SHR_DESC_TOPK_SHIFT            16
#define SHR_DESC_TOPK_MASK             0x01FF0000u
#define SHR_DESC_LENGTH_SHIFT          0
#define SHR_DESC_LENGTH_MASK           0x0003FFFFu
#define SHR_DESC_APPEND_PAGE_SHIFT     0
#define SHR_DESC_APPEND_PAGE_MASK      0x00001FFFu
#define SHR_DESC_APPEND_SLOT_SHIFT     16
#define SHR_DESC_APPEND_SLOT_MASK      0x000F0000u

/* OPCODES */
#define SHR_OP_ATTEND                  1u
#define SHR_OP_APPEND                  2u

/* LIMITS */
#define SHR_MAX_HEADS                  4u
#define SHR_MAX_TOPK                   256u
#define SHR_MAX_LENGTH                 131072u
#define SHR_FORCED_PAGES               5u
#define SHR_PAGE_TOKENS                16u
#define SHR_BLOCK_TABLE_ALIGN          256u
#define SHR_POOL_ALIGN                 512u
#define SHR_QUERY_ALIGN                256u
#define SHR_OUTPUT_ALIGN               256u
#define SHR_PAGE_LIST_ALIGN            64u

/* COMPLETION RECORD WORDS AND FIELDS */
#define SHR_COMP_W_COOKIE              0
#define SHR_COMP_W_STATUS              1
#define SHR_COMP_W_PAGES               2
#define SHR_COMP_STATUS_SHIFT          0
#define SHR_COMP_STATUS_MASK           0x000000FFu
#define SHR_COMP_OPCODE_SHIFT          8
#define SHR_COMP_OPCODE_MASK           0x00000F00u
#define SHR_COMP_DESC_INDEX_SHIFT      16
#define SHR_COMP_DESC_INDEX_MASK       0xFFFF0000u
#define SHR_COMP_PAGES_SHIFT           0
#define SHR_COMP_PAGES_MASK            0x00003FFFu

/* STATUS CODES */
#define SHR_STATUS_OK                  0x00u
#define SHR_STATUS_BAD_OPCODE          0x01u
#define SHR_STATUS_BAD_HEADS           0x02u
#define SHR_STATUS_BAD_TOPK            0x03u
#define SHR_STATUS_BAD_LENGTH          0x04u
#define SHR_STATUS_BAD_ALIGN           0x05u
#define SHR_STATUS_BAD_ADDRESS         0x06u
#define SHR_STATUS_ADDRESS_FAULT       0x08u
#define SHR_STATUS_READ_SLVERR         0x10u
#define SHR_STATUS_READ_DECERR         0x20u
#define SHR_STATUS_WRITE_SLVERR        0x30u
#define SHR_STATUS_WRITE_DECERR        0x40u
#define SHR_STATUS_KIND_MASK           0xF0u
#define SHR_STATUS_SOURCE_MASK         0x0Fu

/* READ CLASSES */
#define SHR_CLASS_DESC                 0u
#define SHR_CLASS_BT_PASS1             1u
#define SHR_CLASS_BT_PASS2             2u
#define SHR_CLASS_BT_APPEND            3u
#define SHR_CLASS_QUERY                4u
#define SHR_CLASS_SUMMARY              5u
#define SHR_CLASS_KEY                  6u
#define SHR_CLASS_VALUE                7u
#define SHR_CLASS_APPEND_KEY           8u
#define SHR_CLASS_APPEND_SUMMARY       9u

/* WRITE POINTS */
#define SHR_WRITE_OUTPUT               1u
#define SHR_WRITE_SUMMARY              2u
#define SHR_WRITE_PAGE_LIST            3u
#define SHR_WRITE_COMPLETION           4u

/* DESCRIPTOR AND RECORD IMAGES */
struct shr_desc {
    uint32_t word[SHR_DESC_WORDS];
};

struct shr_comp {
    uint32_t word[16];
};

#endif
