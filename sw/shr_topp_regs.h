#ifndef SHR_TOPP_REGS_H
#define SHR_TOPP_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define SHR_TOPP_ID                     0x000u
#define SHR_TOPP_VERSION                0x004u
#define SHR_TOPP_CTRL                   0x008u
#define SHR_TOPP_STATUS                 0x00Cu
#define SHR_TOPP_DESC_BASE_LO           0x010u
#define SHR_TOPP_DESC_BASE_HI           0x014u
#define SHR_TOPP_DESC_SIZE              0x018u
#define SHR_TOPP_DESC_HEAD              0x01Cu
#define SHR_TOPP_DESC_TAIL              0x020u
#define SHR_TOPP_COMP_BASE_LO           0x024u
#define SHR_TOPP_COMP_BASE_HI           0x028u
#define SHR_TOPP_COMP_SIZE              0x02Cu
#define SHR_TOPP_COMP_HEAD              0x030u
#define SHR_TOPP_COMP_TAIL              0x034u
#define SHR_TOPP_IRQ_STATUS             0x040u
#define SHR_TOPP_IRQ_ENABLE             0x044u
#define SHR_TOPP_ERR_ADDR_LO            0x050u
#define SHR_TOPP_ERR_ADDR_HI            0x054u
#define SHR_TOPP_ERR_INFO               0x058u
#define SHR_TOPP_FATAL_INFO             0x05Cu
#define SHR_TOPP_PERF_PASSES            0x060u
#define SHR_TOPP_PERF_READ_BEATS        0x064u
#define SHR_TOPP_PERF_WRITE_BEATS       0x068u
#define SHR_TOPP_PERF_JOBS              0x06Cu

/* FIXED VALUES */
#define SHR_TOPP_ID_VALUE               0x53485450u
#define SHR_TOPP_VERSION_VALUE          0x00000009u

/* CTRL */
#define SHR_TOPP_CTRL_ENABLE_SHIFT          0
#define SHR_TOPP_CTRL_ENABLE_MASK           0x00000001u
#define SHR_TOPP_CTRL_CLEAR_COUNTERS_SHIFT  1
#define SHR_TOPP_CTRL_CLEAR_COUNTERS_MASK   0x00000002u

/* STATUS */
#define SHR_TOPP_STATUS_BUSY_SHIFT          0
#define SHR_TOPP_STATUS_BUSY_MASK           0x00000001u
#define SHR_TOPP_STATUS_HALTED_SHIFT        1
#define SHR_TOPP_STATUS_HALTED_MASK         0x00000002u
#define SHR_TOPP_STATUS_ASLEEP_SHIFT        2
#define SHR_TOPP_STATUS_ASLEEP_MASK         0x00000004u
#define SHR_TOPP_STATUS_IN_FLIGHT_SHIFT     4
#define SHR_TOPP_STATUS_IN_FLIGHT_MASK      0x000000F0u

/* RING REGISTERS */
#define SHR_TOPP_RING_BASE_LO_MASK          0xFFFFFFC0u
#define SHR_TOPP_RING_BASE_HI_MASK          0x000000FFu
#define SHR_TOPP_RING_INDEX_MASK            0x0000FFFFu
#define SHR_TOPP_RING_ENTRY_BYTES           64u
#define SHR_TOPP_RING_MIN_ENTRIES           2u
#define SHR_TOPP_RING_MAX_ENTRIES           65535u
#define SHR_TOPP_JOBS_IN_FLIGHT             4u
#define SHR_TOPP_DESC_PREFETCH              4u

/* IRQ_STATUS AND IRQ_ENABLE */
#define SHR_TOPP_IRQ_DONE_SHIFT             0
#define SHR_TOPP_IRQ_DONE_MASK              0x00000001u
#define SHR_TOPP_IRQ_ERROR_SHIFT            1
#define SHR_TOPP_IRQ_ERROR_MASK             0x00000002u
#define SHR_TOPP_IRQ_FATAL_SHIFT            2
#define SHR_TOPP_IRQ_FATAL_MASK             0x00000004u
#define SHR_TOPP_IRQ_ALL_MASK               0x00000007u

/* ERROR CAPTURE */
#define SHR_TOPP_ERR_ADDR_HI_MASK           0x000000FFu
#define SHR_TOPP_ERR_INFO_VALID_SHIFT       0
#define SHR_TOPP_ERR_INFO_VALID_MASK        0x00000001u
#define SHR_TOPP_ERR_INFO_WRITE_SHIFT       1
#define SHR_TOPP_ERR_INFO_WRITE_MASK        0x00000002u
#define SHR_TOPP_ERR_INFO_RESP_SHIFT        2
#define SHR_TOPP_ERR_INFO_RESP_MASK         0x0000000Cu
#define SHR_TOPP_ERR_INFO_JOB_SHIFT         4
#define SHR_TOPP_ERR_INFO_JOB_MASK          0x00000030u
#define SHR_TOPP_ERR_INFO_SOURCE_SHIFT      8
#define SHR_TOPP_ERR_INFO_SOURCE_MASK       0x00000F00u
#define SHR_TOPP_ERR_SOURCE_DESCRIPTOR      0u
#define SHR_TOPP_ERR_SOURCE_LOGITS          1u
#define SHR_TOPP_ERR_SOURCE_COMPLETION      4u

/* FATAL_INFO */
#define SHR_TOPP_FATAL_INFO_INDEX_SHIFT      0
#define SHR_TOPP_FATAL_INFO_INDEX_MASK       0x0000FFFFu
#define SHR_TOPP_FATAL_INFO_COMPLETION_SHIFT 16
#define SHR_TOPP_FATAL_INFO_COMPLETION_MASK  0x00010000u

/* DESCRIPTOR WORDS */
#define SHR_TOPP_DESC_WORDS                 16
#define SHR_TOPP_DESC_W_CONTROL             0
#define SHR_TOPP_DESC_W_COOKIE              1
#define SHR_TOPP_DESC_W_ROW_LO              2
#define SHR_TOPP_DESC_W_ROW_HI              3
#define SHR_TOPP_DESC_W_LENGTH              4
#define SHR_TOPP_DESC_W_SCALE               5
#define SHR_TOPP_DESC_W_TOP_P               6
#define SHR_TOPP_DESC_W_DRAW                7
#define SHR_TOPP_DESC_ROW_HI_MASK           0x000000FFu

/* DESCRIPTOR FIELDS */
#define SHR_TOPP_DESC_OPCODE_SHIFT          0
#define SHR_TOPP_DESC_OPCODE_MASK           0x0000000Fu
#define SHR_TOPP_DESC_IRQ_SHIFT             9
#define SHR_TOPP_DESC_IRQ_MASK              0x00000200u
#define SHR_TOPP_DESC_LENGTH_SHIFT          0
#define SHR_TOPP_DESC_LENGTH_MASK           0x0007FFFFu
#define SHR_TOPP_DESC_TOP_P_SHIFT           0
#define SHR_TOPP_DESC_TOP_P_MASK            0x0001FFFFu

/* OPCODES */
#define SHR_TOPP_OP_SAMPLE                  1u
#define SHR_TOPP_OP_GREEDY                  2u

/* LIMITS AND ALIGNMENT */
#define SHR_TOPP_MAX_LENGTH                 262144u
#define SHR_TOPP_LOGITS_PER_BEAT            16u
#define SHR_TOPP_ROW_ALIGN                  64u
#define SHR_TOPP_TOP_P_ONE                  65536u

/* COMPLETION RECORD WORDS AND FIELDS */
#define SHR_TOPP_COMP_WORDS                 16
#define SHR_TOPP_COMP_W_COOKIE              0
#define SHR_TOPP_COMP_W_STATUS              1
#define SHR_TOPP_COMP_W_TOKEN               2
#define SHR_TOPP_COMP_W_ARGMAX              3
#define SHR_TOPP_COMP_W_MAX                 4
#define SHR_TOPP_COMP_W_NUCLEUS             5
#define SHR_TOPP_COMP_STATUS_SHIFT          0
#define SHR_TOPP_COMP_STATUS_MASK           0x000000FFu
#define SHR_TOPP_COMP_OPCODE_SHIFT          8
#define SHR_TOPP_COMP_OPCODE_MASK           0x00000F00u
#define SHR_TOPP_COMP_PASS_SHIFT            12
#define SHR_TOPP_COMP_PASS_MASK             0x00007000u
#define SHR_TOPP_COMP_SKIPPED_SHIFT         15
#define SHR_TOPP_COMP_SKIPPED_MASK          0x00008000u
#define SHR_TOPP_COMP_DESC_INDEX_SHIFT      16
#define SHR_TOPP_COMP_DESC_INDEX_MASK       0xFFFF0000u
#define SHR_TOPP_COMP_TOKEN_MASK            0x0003FFFFu
#define SHR_TOPP_COMP_ARGMAX_MASK           0x0003FFFFu
#define SHR_TOPP_COMP_NUCLEUS_MASK          0x0007FFFFu

/* STATUS CODES */
#define SHR_TOPP_STATUS_OK                  0x00u
#define SHR_TOPP_STATUS_BAD_OPCODE          0x01u
#define SHR_TOPP_STATUS_BAD_LENGTH          0x02u
#define SHR_TOPP_STATUS_BAD_SCALE           0x03u
#define SHR_TOPP_STATUS_BAD_TOP_P           0x04u
#define SHR_TOPP_STATUS_BAD_ALIGN           0x05u
#define SHR_TOPP_STATUS_BAD_ADDRESS         0x06u
#define SHR_TOPP_STATUS_NONFINITE           0x09u
#define SHR_TOPP_STATUS_NO_FINITE           0x0Au
#define SHR_TOPP_STATUS_CHANGED             0x0Bu
#define SHR_TOPP_STATUS_READ_SLVERR         0x11u
#define SHR_TOPP_STATUS_READ_DECERR         0x21u

/* DESCRIPTOR AND RECORD IMAGES */
struct shr_topp_desc {
    uint32_t word[SHR_TOPP_DESC_WORDS];
};

struct shr_topp_comp {
    uint32_t word[SHR_TOPP_COMP_WORDS];
};

#endif
