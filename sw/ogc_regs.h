/* Ogeechee-SCL register map */

#ifndef OGC_REGS_H
#define OGC_REGS_H

#include <stdint.h>

/* Block registers (byte offsets from the register base) */
#define OGC_REG_ID              0x0000u
#define OGC_REG_BUILD           0x0004u
#define OGC_REG_IRQ_STATUS      0x0010u
#define OGC_REG_IRQ_MASK        0x0014u
#define OGC_REG_FATAL           0x0018u
#define OGC_REG_CQ_BASE_LO      0x0020u
#define OGC_REG_CQ_BASE_HI      0x0024u
#define OGC_REG_CQ_LOG2SIZE     0x0028u
#define OGC_REG_CQ_PROD         0x002Cu
#define OGC_REG_CQ_CONS         0x0030u
#define OGC_REG_ABORT_REQ       0x0040u
#define OGC_REG_ABORT_STATUS    0x0044u
#define OGC_REG_COMB_BASE_LO    0x0050u
#define OGC_REG_COMB_BASE_HI    0x0054u
#define OGC_REG_COMB_TIMEOUT    0x0058u
#define OGC_REG_SLOT_TICK       0x005Cu
#define OGC_REG_LAST_DEC_CYCLES 0x0060u

/* Ring registers, ring r from 0 to 3 */
#define OGC_NUM_RINGS               4u
#define OGC_REG_RING(r, offset)     (0x0100u + 0x20u * (uint32_t)(r) + (offset))
#define OGC_RING_BASE_LO            0x00u
#define OGC_RING_BASE_HI            0x04u
#define OGC_RING_LOG2SIZE           0x08u
#define OGC_RING_PROD               0x0Cu
#define OGC_RING_CONS               0x10u
#define OGC_RING_CTRL               0x14u
#define OGC_RING_STATUS             0x18u
#define OGC_REG_RING_BASE_LO(r)     OGC_REG_RING(r, OGC_RING_BASE_LO)
#define OGC_REG_RING_BASE_HI(r)     OGC_REG_RING(r, OGC_RING_BASE_HI)
#define OGC_REG_RING_LOG2SIZE(r)    OGC_REG_RING(r, OGC_RING_LOG2SIZE)
#define OGC_REG_RING_PROD(r)        OGC_REG_RING(r, OGC_RING_PROD)
#define OGC_REG_RING_CONS(r)        OGC_REG_RING(r, OGC_RING_CONS)
#define OGC_REG_RING_CTRL(r)        OGC_REG_RING(r, OGC_RING_CTRL)
#define OGC_REG_RING_STATUS(r)      OGC_REG_RING(r, OGC_RING_STATUS)

/* Combining context registers, context c from 0 to 31 */
#define OGC_REG_COMB_CTX_BASE       0x0400u
#define OGC_REG_COMB_CTX_STRIDE     0x0008u
#define OGC_REG_COMB_CTX_STATE(c)   (OGC_REG_COMB_CTX_BASE + OGC_REG_COMB_CTX_STRIDE * (uint32_t)(c))
#define OGC_REG_COMB_CTX_TICK(c)    (OGC_REG_COMB_CTX_BASE + OGC_REG_COMB_CTX_STRIDE * (uint32_t)(c) + 4u)
#define OGC_COMB_CTX_STATE_VALID    (1u << 0)
#define OGC_COMB_CTX_STATE_BUSY     (1u << 1)
#define OGC_COMB_CTX_STATE_SEG      (1u << 2)
#define OGC_COMB_CTX_STATE_SCALE_SHIFT 4u
#define OGC_COMB_CTX_STATE_SCALE_MASK  0x00000070u
#define OGC_COMB_CTX_STATE_LOG2N_SHIFT 8u
#define OGC_COMB_CTX_STATE_LOG2N_MASK  0x00000F00u
#define OGC_COMB_CTX_STATE_COUNT_SHIFT 12u
#define OGC_COMB_CTX_STATE_COUNT_MASK  0x0000F000u
#define OGC_COMB_CTX_STATE_E_SHIFT  16u
#define OGC_COMB_CTX_STATE_E_MASK   0x3FFF0000u
#define OGC_COMB_CTX_TICK_MASK      0x0000FFFFu

/* Counters */
#define OGC_REG_CNT_STATUS(s)       (0x0200u + 4u * (uint32_t)(s))
#define OGC_REG_CNT_FETCH_ERR       0x0220u
#define OGC_REG_CNT_RD_ERR          0x0224u
#define OGC_REG_CNT_WR_ERR          0x0228u
#define OGC_REG_CNT_RETRY           0x022Cu
/* Search counters, which read 0 and ignore writes where BUILD has ENABLE_ENC 0 */
#define OGC_REG_CNT_SRCH_ENT        0x0230u
#define OGC_REG_CNT_SRCH_EARLY      0x0234u
#define OGC_REG_CNT_SRCH_HIT        0x0238u
#define OGC_REG_CNT_SHORT           0x023Cu
#define OGC_CNT_MAX                 0xFFFFFFFFu

/* ID and BUILD */
#define OGC_ID_VALUE                0x4F474353u
#define OGC_BUILD_ENABLE_ENC_SHIFT  0u
#define OGC_BUILD_ENABLE_ENC_MASK   0x00000001u
#define OGC_BUILD_ENABLE_COMB_SHIFT 1u
#define OGC_BUILD_ENABLE_COMB_MASK  0x00000002u
#define OGC_BUILD_MAX_L_SHIFT       4u
#define OGC_BUILD_MAX_L_MASK        0x000000F0u
#define OGC_BUILD_VERSION_SHIFT     16u
#define OGC_BUILD_VERSION_MASK      0xFFFF0000u
#define OGC_MAP_VERSION             4u

/* Interrupt sources in IRQ_STATUS and IRQ_MASK */
#define OGC_IRQ_CPL                 (1u << 0)
#define OGC_IRQ_RING_HALT(r)        (1u << (1u + (uint32_t)(r)))
#define OGC_IRQ_FATAL               (1u << 5)
#define OGC_IRQ_ABORT               (1u << 6)
#define OGC_IRQ_ALL                 0x0000007Fu

/* FATAL */
#define OGC_FATAL_CPL_WRITE         (1u << 0)

/* Base and size fields */
#define OGC_CQ_BASE_LO_MASK         0xFFFFFFF0u
#define OGC_CQ_LOG2SIZE_MASK        0x0000000Fu
#define OGC_CQ_LOG2SIZE_MIN         1u
#define OGC_CQ_LOG2SIZE_MAX         10u
#define OGC_CQ_INDEX_MASK           0x000003FFu
#define OGC_COMB_BASE_LO_MASK       0xFFFFF800u
#define OGC_COMB_TIMEOUT_MASK       0x0000FFFFu
#define OGC_RING_BASE_LO_MASK       0xFFFFFFC0u
#define OGC_RING_LOG2SIZE_MASK      0x0000000Fu
#define OGC_RING_LOG2SIZE_MIN       1u
#define OGC_RING_LOG2SIZE_MAX       8u
#define OGC_RING_INDEX_MASK         0x000000FFu

/* RING_CTRL and RING_STATUS */
#define OGC_RING_CTRL_ENABLE        (1u << 0)
#define OGC_RING_STATUS_HALTED      (1u << 0)
#define OGC_RING_STATUS_FATAL       (1u << 1)

/* ABORT_REQ and ABORT_STATUS */
#define OGC_ABORT_INDEX_SHIFT       0u
#define OGC_ABORT_INDEX_MASK        0x000000FFu
#define OGC_ABORT_RING_SHIFT        8u
#define OGC_ABORT_RING_MASK         0x00000300u
#define OGC_ABORT_REQ(ring, index)  ((((uint32_t)(ring) << OGC_ABORT_RING_SHIFT) & OGC_ABORT_RING_MASK) | \
                                     ((uint32_t)(index) & OGC_ABORT_INDEX_MASK))
#define OGC_ABORT_STATUS_MASK       0x00000003u
#define OGC_ABORT_IDLE              0u
#define OGC_ABORT_BUSY              1u
#define OGC_ABORT_FOUND             2u
#define OGC_ABORT_NOT_FOUND         3u

/* Completion status codes */
#define OGC_ST_OK                   0u
#define OGC_ST_CRC_FAIL             1u
#define OGC_ST_INVALID              2u
#define OGC_ST_FETCH_ERR            3u
#define OGC_ST_READ_ERR             4u
#define OGC_ST_WRITE_ERR            5u
#define OGC_ST_ABORTED              6u
#define OGC_ST_COMB_ERR             7u
#define OGC_NUM_STATUS              8u

/* Descriptor, 64 bytes, little-endian words */
#define OGC_DESC_BYTES              64u
#define OGC_DESC_WORDS              16u
#define OGC_DESC_W0_OPCODE_SHIFT    0u
#define OGC_DESC_W0_OPCODE_MASK     0x0000000Fu
#define OGC_DESC_W0_LOG2L_SHIFT     4u
#define OGC_DESC_W0_LOG2L_MASK      0x00000030u
#define OGC_DESC_W0_IBIL_SHIFT      6u
#define OGC_DESC_W0_IBIL_MASK       0x00000040u
#define OGC_DESC_W0_SCALE_SHIFT     8u
#define OGC_DESC_W0_SCALE_MASK      0x00000700u
#define OGC_DESC_W0_LEAF            (1u << 7)
#define OGC_DESC_W0_ADAPT           (1u << 11)
#define OGC_DESC_W0_COMB_OP_SHIFT   12u
#define OGC_DESC_W0_COMB_OP_MASK    0x00003000u
#define OGC_DESC_W0_COMB_CTX_SHIFT  16u
#define OGC_DESC_W0_COMB_CTX_MASK   0x001F0000u
/* Short-code decode (A of 11 or less): modulation order for A of 1 or 2 */
#define OGC_DESC_W0_QM_SHIFT        24u
#define OGC_DESC_W0_QM_MASK         0x0F000000u
#define OGC_SHORT_A_MAX             11u
#define OGC_DESC_W1_TAG             1u
#define OGC_DESC_W2_A_SHIFT         0u
#define OGC_DESC_W2_A_MASK          0x000007FFu
#define OGC_DESC_W2_E_SHIFT         16u
#define OGC_DESC_W2_E_MASK          0x3FFF0000u
#define OGC_DESC_W3_RNTI_SHIFT      0u
#define OGC_DESC_W3_RNTI_MASK       0x0000FFFFu
#define OGC_DESC_W_IN_ADDR_LO       4u
#define OGC_DESC_W_IN_ADDR_HI       5u
#define OGC_DESC_W_OUT_ADDR_LO      6u
#define OGC_DESC_W_OUT_ADDR_HI      7u

/* Search descriptor (opcode 4): fields beside LOG2L, LEAF and SCALE */
#define OGC_DESC_W0_FULL            (1u << 14)
#define OGC_DESC_W0_NENT_SHIFT      24u
#define OGC_DESC_W0_NENT_MASK       0x0F000000u
#define OGC_DESC_W0_NRNTI_SHIFT     28u
#define OGC_DESC_W0_NRNTI_MASK      0x70000000u
#define OGC_DESC_W2_A1_SHIFT        16u
#define OGC_DESC_W2_A1_MASK         0x07FF0000u
#define OGC_DESC_W3_RNTI1_SHIFT     16u
#define OGC_DESC_W3_RNTI1_MASK      0xFFFF0000u
#define OGC_DESC_W_ENTRIES          8u
#define OGC_DESC_W_RNTI23           15u
#define OGC_DESC_W15_RNTI2_SHIFT    0u
#define OGC_DESC_W15_RNTI2_MASK     0x0000FFFFu
#define OGC_DESC_W15_RNTI3_SHIFT    16u
#define OGC_DESC_W15_RNTI3_MASK     0xFFFF0000u

/* Search entry, 16 bits: entry n in half n % 2 of word 8 + n / 2 */
#define OGC_SRCH_ENTRY_BITS         16u
#define OGC_SRCH_ENTRY_CCE_SHIFT    0u
#define OGC_SRCH_ENTRY_CCE_MASK     0x0000007Fu
#define OGC_SRCH_ENTRY_ALC_SHIFT    8u
#define OGC_SRCH_ENTRY_ALC_MASK     0x00000700u
#define OGC_SRCH_ENTRY_SEL          (1u << 12)
#define OGC_SRCH_ENTRIES_MAX        14u
#define OGC_SRCH_RNTIS_MAX          4u
#define OGC_SRCH_CCES               128u
#define OGC_SRCH_CCE_LLRS           108u
#define OGC_SRCH_ALC_MAX            4u

/* Search hit record, 32 bytes at OUT_ADDR + 32 h */
#define OGC_SRCH_REC_BYTES          32u
#define OGC_SRCH_REC_W0_ENTRY_SHIFT 0u
#define OGC_SRCH_REC_W0_ENTRY_MASK  0x0000000Fu
#define OGC_SRCH_REC_W0_RNTI_SHIFT  8u
#define OGC_SRCH_REC_W0_RNTI_MASK   0x00000300u
#define OGC_SRCH_REC_W0_A_SHIFT     16u
#define OGC_SRCH_REC_W0_A_MASK      0x00FF0000u
#define OGC_SRCH_REC_W1_METRIC_SHIFT 0u
#define OGC_SRCH_REC_W1_METRIC_MASK 0x00000FFFu
#define OGC_SRCH_REC_PAYLOAD_BYTE   8u

/* Opcodes */
#define OGC_OP_DECODE               1u
#define OGC_OP_ENC_DCI              2u
#define OGC_OP_ENC_BCH              3u
#define OGC_OP_SEARCH               4u

/* Combining operations */
#define OGC_COMB_NONE               0u
#define OGC_COMB_FIRST              1u
#define OGC_COMB_ACC                2u
#define OGC_COMB_CONTEXTS           32u
#define OGC_COMB_CONTEXT_BYTES      2048u
#define OGC_COMB_SEGMENT_OFFSET     1024u

/* Completion record, 16 bytes, little-endian words */
#define OGC_CPL_BYTES               16u
#define OGC_CPL_W0_TAG              0u
#define OGC_CPL_W1                  1u
#define OGC_CPL_W1_INDEX_SHIFT      0u
#define OGC_CPL_W1_INDEX_MASK       0x000000FFu
#define OGC_CPL_W1_RING_SHIFT       8u
#define OGC_CPL_W1_RING_MASK        0x00000300u
#define OGC_CPL_W1_STATUS_SHIFT     16u
#define OGC_CPL_W1_STATUS_MASK      0x000F0000u
#define OGC_CPL_W1_CRC0             (1u << 24)
#define OGC_CPL_W1_CRC1             (1u << 25)
#define OGC_CPL_W1_SEG              (1u << 26)
#define OGC_CPL_W1_RETRY0           (1u << 27)
#define OGC_CPL_W1_RETRY1           (1u << 28)
#define OGC_CPL_W2_CYCLES           2u
#define OGC_CPL_W3                  3u
#define OGC_CPL_W3_HITS_SHIFT       0u
#define OGC_CPL_W3_HITS_MASK        0x0000000Fu
#define OGC_CPL_W3_EARLY_SHIFT      8u
#define OGC_CPL_W3_EARLY_MASK       0x00000F00u
#define OGC_CPL_W3_CORR_SHIFT       0u
#define OGC_CPL_W3_CORR_MASK        0x000007FFu
#define OGC_CPL_W3_MARGIN_SHIFT     16u
#define OGC_CPL_W3_MARGIN_MASK      0x07FF0000u

/* Field helpers */
#define OGC_FIELD_GET(value, field) (((uint32_t)(value) & field##_MASK) >> field##_SHIFT)
#define OGC_FIELD_PUT(value, field) (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

/* In-memory layouts */
struct ogc_desc {
  uint32_t word[OGC_DESC_WORDS];
};

struct ogc_cpl {
  uint32_t tag;
  uint32_t info;
  uint32_t cycles;
  uint32_t result;
};

struct ogc_srch_rec {
  uint32_t info;
  uint32_t metric;
  uint8_t payload[OGC_SRCH_REC_BYTES - OGC_SRCH_REC_PAYLOAD_BYTE];
};

#endif /* OGC_REGS_H */
