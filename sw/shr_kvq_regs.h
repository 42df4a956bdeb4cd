#ifndef SHR_KVQ_REGS_H
#define SHR_KVQ_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define SHR_KVQ_ID                     0x000u
#define SHR_KVQ_VERSION                0x004u
#define SHR_KVQ_CTRL                   0x008u
#define SHR_KVQ_STATUS                 0x00Cu
#define SHR_KVQ_DESC_BASE_LO           0x010u
#define SHR_KVQ_DESC_BASE_HI           0x014u
#define SHR_KVQ_DESC_SIZE              0x018u
#define SHR_KVQ_DESC_HEAD              0x01Cu
#define SHR_KVQ_DESC_TAIL              0x020u
#define SHR_KVQ_COMP_BASE_LO           0x024u
#define SHR_KVQ_COMP_BASE_HI           0x028u
#define SHR_KVQ_COMP_SIZE              0x02Cu
#define SHR_KVQ_COMP_HEAD              0x030u
#define SHR_KVQ_COMP_TAIL              0x034u
#define SHR_KVQ_IRQ_STATUS             0x040u
#define SHR_KVQ_IRQ_ENABLE             0x044u
#define SHR_KVQ_ERR_ADDR_LO            0x050u
#define SHR_KVQ_ERR_ADDR_HI            0x054u
#define SHR_KVQ_ERR_INFO               0x058u
#define SHR_KVQ_FATAL_INFO             0x05Cu
#define SHR_KVQ_PERF_PAGES             0x060u
#define SHR_KVQ_PERF_READ_BEATS        0x064u
#define SHR_KVQ_PERF_WRITE_BEATS       0x068u
#define SHR_KVQ_PERF_JOBS              0x06Cu

/* FIXED VALUES */
#define SHR_KVQ_ID_VALUE               0x53484B51u
#define SHR_KVQ_VERSION_VALUE          0x00010000u

/* CTRL */
#define SHR_KVQ_CTRL_ENABLE_SHIFT          0
#define SHR_KVQ_CTRL_ENABLE_MASK           0x00000001u
#define SHR_KVQ_CTRL_CLEAR_COUNTERS_SHIFT  1
#define SHR_KVQ_CTRL_CLEAR_COUNTERS_MASK   0x00000002u

/* STATUS */
#define SHR_KVQ_STATUS_BUSY_SHIFT          0
#define SHR_KVQ_STATUS_BUSY_MASK           0x00000001u
#define SHR_KVQ_STATUS_HALTED_SHIFT        1
#define SHR_KVQ_STATUS_HALTED_MASK         0x00000002u
#define SHR_KVQ_STATUS_ASLEEP_SHIFT        2
#define SHR_KVQ_STATUS_ASLEEP_MASK         0x00000004u
#define SHR_KVQ_STATUS_IN_FLIGHT_SHIFT     4
#define SHR_KVQ_STATUS_IN_FLIGHT_MASK      0x000000F0u

/* RING REGISTERS */
#define SHR_KVQ_RING_BASE_LO_MASK          0xFFFFFFC0u
#define SHR_KVQ_RING_BASE_HI_MASK          0x000000FFu
#define SHR_KVQ_RING_INDEX_MASK            0x0000FFFFu
#define SHR_KVQ_RING_ENTRY_BYTES           64u
#define SHR_KVQ_RING_MIN_ENTRIES           2u
#define SHR_KVQ_RING_MAX_ENTRIES           65535u
#define SHR_KVQ_JOBS_IN_FLIGHT             8u

/* IRQ_STATUS AND IRQ_ENABLE */
#define SHR_KVQ_IRQ_DONE_SHIFT             0
#define SHR_KVQ_IRQ_DONE_MASK              0x00000001u
#define SHR_KVQ_IRQ_ERROR_SHIFT            1
#define SHR_KVQ_IRQ_ERROR_MASK             0x00000002u
#define SHR_KVQ_IRQ_FATAL_SHIFT            2
#define SHR_KVQ_IRQ_FATAL_MASK             0x00000004u
#define SHR_KVQ_IRQ_ALL_MASK               0x00000007u

/* ERROR CAPTURE */
#define SHR_KVQ_ERR_ADDR_HI_MASK           0x000000FFu
#define SHR_KVQ_ERR_INFO_VALID_SHIFT       0
#define SHR_KVQ_ERR_INFO_VALID_MASK        0x00000001u
#define SHR_KVQ_ERR_INFO_WRITE_SHIFT       1
#define SHR_KVQ_ERR_INFO_WRITE_MASK        0x00000002u
#define SHR_KVQ_ERR_INFO_RESP_SHIFT        2
#define SHR_KVQ_ERR_INFO_RESP_MASK         0x0000000Cu
#define SHR_KVQ_ERR_INFO_JOB_SHIFT         4
#define SHR_KVQ_ERR_INFO_JOB_MASK          0x00000070u
#define SHR_KVQ_ERR_INFO_SOURCE_SHIFT      8
#define SHR_KVQ_ERR_INFO_SOURCE_MASK       0x00000F00u

/* FATAL_INFO */
#define SHR_KVQ_FATAL_INFO_INDEX_SHIFT      0
#define SHR_KVQ_FATAL_INFO_INDEX_MASK       0x0000FFFFu
#define SHR_KVQ_FATAL_INFO_COMPLETION_SHIFT 16
#define SHR_KVQ_FATAL_INFO_COMPLETION_MASK  0x00010000u

/* DESCRIPTOR WORDS */
#define SHR_KVQ_DESC_WORDS                 16
#define SHR_KVQ_DESC_W_CONTROL             0
#define SHR_KVQ_DESC_W_COOKIE              1
#define SHR_KVQ_DESC_W_SHAPE               2
#define SHR_KVQ_DESC_W_SRC_TABLE_LO        4
#define SHR_KVQ_DESC_W_SRC_TABLE_HI        5
#define SHR_KVQ_DESC_W_DST_TABLE_LO        6
#define SHR_KVQ_DESC_W_DST_TABLE_HI        7
#define SHR_KVQ_DESC_W_SRC_POOL_LO         8
#define SHR_KVQ_DESC_W_SRC_POOL_HI         9
#define SHR_KVQ_DESC_W_DST_POOL_LO         10
#define SHR_KVQ_DESC_W_DST_POOL_HI         11
#define SHR_KVQ_DESC_ADDR_HI_MASK          0x000000FFu

/* DESCRIPTOR FIELDS */
#define SHR_KVQ_DESC_OPCODE_SHIFT          0
#define SHR_KVQ_DESC_OPCODE_MASK           0x0000000Fu
#define SHR_KVQ_DESC_IRQ_SHIFT             9
#define SHR_KVQ_DESC_IRQ_MASK              0x00000200u
#define SHR_KVQ_DESC_FORMAT_SHIFT          16
#define SHR_KVQ_DESC_FORMAT_MASK           0x00030000u
#define SHR_KVQ_DESC_PAGES_SHIFT           0
#define SHR_KVQ_DESC_PAGES_MASK            0x0000FFFFu
#define SHR_KVQ_DESC_LAST_TOKENS_SHIFT     16
#define SHR_KVQ_DESC_LAST_TOKENS_MASK      0x001F0000u

/* OPCODES AND FORMATS */
#define SHR_KVQ_OP_QUANTIZE                1u
#define SHR_KVQ_FORMAT_E4M3                0u
#define SHR_KVQ_FORMAT_E5M2                1u

/* LIMITS AND ALIGNMENT */
#define SHR_KVQ_MAX_PAGES                  65535u
#define SHR_KVQ_PAGE_TOKENS                16u
#define SHR_KVQ_CHANNELS                   128u
#define SHR_KVQ_TABLE_ALIGN                64u
#define SHR_KVQ_POOL_ALIGN                 512u

/* FRAME LAYOUTS */
#define SHR_KVQ_SRC_FRAME_BYTES            8704u
#define SHR_KVQ_SRC_K_OFFSET               0u
#define SHR_KVQ_SRC_V_OFFSET               4096u
#define SHR_KVQ_SRC_TOKEN_BYTES            256u
#define SHR_KVQ_DST_FRAME_BYTES            4608u
#define SHR_KVQ_DST_K_OFFSET               0u
#define SHR_KVQ_DST_V_OFFSET               2048u
#define SHR_KVQ_DST_TRAILER_OFFSET         4096u
#define SHR_KVQ_DST_TRAILER_BYTES          320u
#define SHR_KVQ_DST_TOKEN_BYTES            128u

/* TRAILER BEAT 4 */
#define SHR_KVQ_TRAILER_MINMAX_BEATS       4u
#define SHR_KVQ_TRAILER_K_SCALE_BYTE       256u
#define SHR_KVQ_TRAILER_V_SCALE_BYTE       260u
#define SHR_KVQ_TRAILER_TOKENS_BYTE        264u
#define SHR_KVQ_TRAILER_FORMAT_BYTE        265u

/* COMPLETION RECORD WORDS AND FIELDS */
#define SHR_KVQ_COMP_WORDS                 16
#define SHR_KVQ_COMP_W_COOKIE              0
#define SHR_KVQ_COMP_W_STATUS              1
#define SHR_KVQ_COMP_W_PAGES               2
#define SHR_KVQ_COMP_STATUS_SHIFT          0
#define SHR_KVQ_COMP_STATUS_MASK           0x000000FFu
#define SHR_KVQ_COMP_OPCODE_SHIFT          8
#define SHR_KVQ_COMP_OPCODE_MASK           0x00000F00u
#define SHR_KVQ_COMP_DESC_INDEX_SHIFT      16
#define SHR_KVQ_COMP_DESC_INDEX_MASK       0xFFFF0000u
#define SHR_KVQ_COMP_PAGES_SHIFT           0
#define SHR_KVQ_COMP_PAGES_MASK            0x0000FFFFu
#define SHR_KVQ_COMP_NONFINITE_SHIFT       16
#define SHR_KVQ_COMP_NONFINITE_MASK        0x00010000u

/* STATUS CODES */
#define SHR_KVQ_STATUS_OK                  0x00u
#define SHR_KVQ_STATUS_BAD_OPCODE          0x01u
#define SHR_KVQ_STATUS_BAD_FORMAT          0x02u
#define SHR_KVQ_STATUS_BAD_PAGES           0x03u
#define SHR_KVQ_STATUS_BAD_TOKENS          0x04u
#define SHR_KVQ_STATUS_BAD_ALIGN           0x05u
#define SHR_KVQ_STATUS_BAD_ADDRESS         0x06u
#define SHR_KVQ_STATUS_ADDRESS_FAULT       0x08u
#define SHR_KVQ_STATUS_READ_SLVERR         0x10u
#define SHR_KVQ_STATUS_READ_DECERR         0x20u
#define SHR_KVQ_STATUS_WRITE_SLVERR        0x30u
#define SHR_KVQ_STATUS_WRITE_DECERR        0x40u
#define SHR_KVQ_STATUS_KIND_MASK           0xF0u
#define SHR_KVQ_STATUS_SOURCE_MASK         0x0Fu

/* READ CLASSES */
#define SHR_KVQ_CLASS_DESC                 0u
#define SHR_KVQ_CLASS_SRC_TABLE            1u
#define SHR_KVQ_CLASS_DST_TABLE            2u
#define SHR_KVQ_CLASS_KEY                  3u
#define SHR_KVQ_CLASS_VALUE                4u

/* WRITE POINTS */
#define SHR_KVQ_WRITE_KEY                  1u
#define SHR_KVQ_WRITE_VALUE                2u
#define SHR_KVQ_WRITE_TRAILER              3u
#define SHR_KVQ_WRITE_COMPLETION           4u

/* DESCRIPTOR AND RECORD IMAGES */
struct shr_kvq_desc {
    uint32_t word[SHR_KVQ_DESC_WORDS];
};

struct shr_kvq_comp {
    uint32_t word[SHR_KVQ_COMP_WORDS];
};

#endif
