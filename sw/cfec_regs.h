#ifndef CFEC_REGS_H
#define CFEC_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define CFEC_ID                 0x000u
#define CFEC_CAP                0x004u
#define CFEC_CTRL               0x008u
#define CFEC_STATUS             0x00Cu
#define CFEC_LLR_SCALE          0x010u
#define CFEC_STREAM_TIMEOUT     0x014u
#define CFEC_IRQ_STATUS         0x020u
#define CFEC_IRQ_ENABLE         0x024u
#define CFEC_COAL_COUNT         0x028u
#define CFEC_COAL_TIMER         0x02Cu
#define CFEC_ERR_ACK            0x030u
#define CFEC_ERR_REC(i)         (0x040u + 4u * (i))
#define CFEC_ERR_SLOT           0x050u
#define CFEC_STAT_JOBS          0x060u
#define CFEC_STAT_CRC_FAIL      0x064u
#define CFEC_STAT_STREAM_DROP   0x068u
#define CFEC_STAT_ERRORS        0x06Cu
#define CFEC_STAT_RETRIES       0x070u
#define CFEC_STAT_RETRY_OK      0x074u
#define CFEC_STAT_EARLY_TERM    0x078u
#define CFEC_RNTI(i)            (0x200u + 4u * (i))
#define CFEC_TAIL_STRIDE        32u
#define CFEC_TAIL_T(i)          (0x300u + CFEC_TAIL_STRIDE * (i))
#define CFEC_TAIL_S01(i)        (0x304u + CFEC_TAIL_STRIDE * (i))
#define CFEC_TAIL_S23(i)        (0x308u + CFEC_TAIL_STRIDE * (i))
#define CFEC_TAIL_S45(i)        (0x30Cu + CFEC_TAIL_STRIDE * (i))
#define CFEC_TAIL_S67(i)        (0x310u + CFEC_TAIL_STRIDE * (i))
#define CFEC_TAIL_ET(i)         (0x314u + CFEC_TAIL_STRIDE * (i))

/* Ring registers: CFEC_RING_DEC, _BLIND, _ENC or _CPL with one of the fields below */
#define CFEC_RING_DEC           0u
#define CFEC_RING_BLIND         1u
#define CFEC_RING_ENC           2u
#define CFEC_RING_CPL           3u
#define CFEC_RING_COUNT         4u
#define CFEC_RING_REG(ring, field) (0x100u + 0x20u * (ring) + (field))
#define CFEC_RING_BASE_LO       0x00u
#define CFEC_RING_BASE_HI       0x04u
#define CFEC_RING_SIZE          0x08u
#define CFEC_RING_PROD          0x0Cu
#define CFEC_RING_CONS          0x10u

#define CFEC_DEC_BASE_LO        CFEC_RING_REG(CFEC_RING_DEC, CFEC_RING_BASE_LO)
#define CFEC_DEC_BASE_HI        CFEC_RING_REG(CFEC_RING_DEC, CFEC_RING_BASE_HI)
#define CFEC_DEC_SIZE           CFEC_RING_REG(CFEC_RING_DEC, CFEC_RING_SIZE)
#define CFEC_DEC_PROD           CFEC_RING_REG(CFEC_RING_DEC, CFEC_RING_PROD)
#define CFEC_DEC_CONS           CFEC_RING_REG(CFEC_RING_DEC, CFEC_RING_CONS)
#define CFEC_BLIND_BASE_LO      CFEC_RING_REG(CFEC_RING_BLIND, CFEC_RING_BASE_LO)
#define CFEC_BLIND_BASE_HI      CFEC_RING_REG(CFEC_RING_BLIND, CFEC_RING_BASE_HI)
#define CFEC_BLIND_SIZE         CFEC_RING_REG(CFEC_RING_BLIND, CFEC_RING_SIZE)
#define CFEC_BLIND_PROD         CFEC_RING_REG(CFEC_RING_BLIND, CFEC_RING_PROD)
#define CFEC_BLIND_CONS         CFEC_RING_REG(CFEC_RING_BLIND, CFEC_RING_CONS)
#define CFEC_ENC_BASE_LO        CFEC_RING_REG(CFEC_RING_ENC, CFEC_RING_BASE_LO)
#define CFEC_ENC_BASE_HI        CFEC_RING_REG(CFEC_RING_ENC, CFEC_RING_BASE_HI)
#define CFEC_ENC_SIZE           CFEC_RING_REG(CFEC_RING_ENC, CFEC_RING_SIZE)
#define CFEC_ENC_PROD           CFEC_RING_REG(CFEC_RING_ENC, CFEC_RING_PROD)
#define CFEC_ENC_CONS           CFEC_RING_REG(CFEC_RING_ENC, CFEC_RING_CONS)
#define CFEC_CPL_BASE_LO        CFEC_RING_REG(CFEC_RING_CPL, CFEC_RING_BASE_LO)
#define CFEC_CPL_BASE_HI        CFEC_RING_REG(CFEC_RING_CPL, CFEC_RING_BASE_HI)
#define CFEC_CPL_SIZE           CFEC_RING_REG(CFEC_RING_CPL, CFEC_RING_SIZE)
#define CFEC_CPL_PROD           CFEC_RING_REG(CFEC_RING_CPL, CFEC_RING_PROD)
#define CFEC_CPL_CONS           CFEC_RING_REG(CFEC_RING_CPL, CFEC_RING_CONS)

#define CFEC_REG_WINDOW         0x1000u

/* FIELD ACCESS */
#define CFEC_FIELD(name, value) (((uint32_t)(value) << name##_SHIFT) & name##_MASK)
#define CFEC_GET(name, reg)     (((uint32_t)(reg) & name##_MASK) >> name##_SHIFT)

/* ID */
#define CFEC_ID_RESET           0xCFEC0101u
#define CFEC_ID_MAGIC_SHIFT     16
#define CFEC_ID_MAGIC_MASK      0xFFFF0000u
#define CFEC_ID_MAGIC           0xCFECu
#define CFEC_ID_MAJOR_SHIFT     8
#define CFEC_ID_MAJOR_MASK      0x0000FF00u
#define CFEC_ID_MINOR_SHIFT     0
#define CFEC_ID_MINOR_MASK      0x000000FFu

/* CAP */
#define CFEC_CAP_DECODER        (1u << 0)
#define CFEC_CAP_BLIND          (1u << 1)
#define CFEC_CAP_ENCODER        (1u << 2)
#define CFEC_CAP_TAIL           (1u << 3)
#define CFEC_CAP_SEGMENTATION   (1u << 4)
#define CFEC_CAP_FAST_NODES     (1u << 5)
#define CFEC_CAP_RETRY          (1u << 6)
#define CFEC_CAP_EARLY_TERM     (1u << 7)       /* reads 0 until early termination is built */
#define CFEC_CAP_L_SHIFT        8
#define CFEC_CAP_L_MASK         0x00000F00u
#define CFEC_CAP_LOG2_N_SHIFT   12
#define CFEC_CAP_LOG2_N_MASK    0x0000F000u
#define CFEC_CAP_LOG2_RING_SHIFT 16
#define CFEC_CAP_LOG2_RING_MASK 0x000F0000u

/* CTRL */
#define CFEC_CTRL_DEC_EN        (1u << 0)
#define CFEC_CTRL_BLIND_EN      (1u << 1)
#define CFEC_CTRL_ENC_EN        (1u << 2)
#define CFEC_CTRL_CPL_EN        (1u << 3)
#define CFEC_CTRL_MASK          0x0000000Fu

/* STATUS */
#define CFEC_STATUS_DEC_BUSY    (1u << 0)
#define CFEC_STATUS_ENC_BUSY    (1u << 1)
#define CFEC_STATUS_CPL_HALTED  (1u << 2)
#define CFEC_STATUS_IDLE        (1u << 3)

/* LLR_SCALE */
#define CFEC_LLR_SCALE_RESET        0x00000001u
#define CFEC_LLR_SCALE_FACTOR_SHIFT 0
#define CFEC_LLR_SCALE_FACTOR_MASK  0x000000FFu
#define CFEC_LLR_SCALE_SHIFT_SHIFT  8
#define CFEC_LLR_SCALE_SHIFT_MASK   0x00000F00u

/* IRQ_STATUS and IRQ_ENABLE */
#define CFEC_IRQ_CPL            (1u << 0)
#define CFEC_IRQ_CPL_WRITE_ERR  (1u << 1)
#define CFEC_IRQ_STREAM_DROP    (1u << 2)
#define CFEC_IRQ_JOB_ERR        (1u << 3)
#define CFEC_IRQ_MASK           0x0000000Fu

/* Coalescing */
#define CFEC_COAL_COUNT_RESET   0x00000001u
#define CFEC_COAL_COUNT_MASK    0x000000FFu
#define CFEC_COAL_TIMER_MASK    0x0000FFFFu

/* ERR_ACK and ERR_SLOT */
#define CFEC_ERR_ACK_RETRY      (1u << 0)
#define CFEC_ERR_SLOT_MASK      0x00000FFFu

/* Rings */
#define CFEC_RING_BASE_LO_MASK  0xFFFFFFF0u
#define CFEC_RING_BASE_HI_MASK  0x000000FFu
#define CFEC_RING_SIZE_MASK     0x0000000Fu
#define CFEC_RING_SIZE_MAX      12u
#define CFEC_RING_INDEX_MASK    0x00000FFFu

/* RNTI table */
#define CFEC_RNTI_ENTRIES       8u
#define CFEC_RNTI_VALUE_SHIFT   0
#define CFEC_RNTI_VALUE_MASK    0x0000FFFFu
#define CFEC_RNTI_ENABLE        (1u << 16)

/* Tail table */
#define CFEC_TAIL_ENTRIES       16u
#define CFEC_TAIL_S_ENTRIES     8u
#define CFEC_TAIL_T_SHIFT       0
#define CFEC_TAIL_T_MASK        0x000007FFu
#define CFEC_TAIL_FORKS_SHIFT   12
#define CFEC_TAIL_FORKS_MASK    0x0000F000u
#define CFEC_TAIL_S0_SHIFT      0
#define CFEC_TAIL_S0_MASK       0x000003FFu
#define CFEC_TAIL_S0_VALID      (1u << 15)
#define CFEC_TAIL_S1_SHIFT      16
#define CFEC_TAIL_S1_MASK       0x03FF0000u
#define CFEC_TAIL_S1_VALID      (1u << 31)
#define CFEC_TAIL_S2_SHIFT      CFEC_TAIL_S0_SHIFT
#define CFEC_TAIL_S2_MASK       CFEC_TAIL_S0_MASK
#define CFEC_TAIL_S2_VALID      CFEC_TAIL_S0_VALID
#define CFEC_TAIL_S3_SHIFT      CFEC_TAIL_S1_SHIFT
#define CFEC_TAIL_S3_MASK       CFEC_TAIL_S1_MASK
#define CFEC_TAIL_S3_VALID      CFEC_TAIL_S1_VALID
#define CFEC_TAIL_S4_SHIFT      CFEC_TAIL_S0_SHIFT
#define CFEC_TAIL_S4_MASK       CFEC_TAIL_S0_MASK
#define CFEC_TAIL_S4_VALID      CFEC_TAIL_S0_VALID
#define CFEC_TAIL_S5_SHIFT      CFEC_TAIL_S1_SHIFT
#define CFEC_TAIL_S5_MASK       CFEC_TAIL_S1_MASK
#define CFEC_TAIL_S5_VALID      CFEC_TAIL_S1_VALID
#define CFEC_TAIL_S6_SHIFT      CFEC_TAIL_S0_SHIFT
#define CFEC_TAIL_S6_MASK       CFEC_TAIL_S0_MASK
#define CFEC_TAIL_S6_VALID      CFEC_TAIL_S0_VALID
#define CFEC_TAIL_S7_SHIFT      CFEC_TAIL_S1_SHIFT
#define CFEC_TAIL_S7_MASK       CFEC_TAIL_S1_MASK
#define CFEC_TAIL_S7_VALID      CFEC_TAIL_S1_VALID
#define CFEC_TAIL_S_MASK        (CFEC_TAIL_S0_MASK | CFEC_TAIL_S0_VALID | CFEC_TAIL_S1_MASK | CFEC_TAIL_S1_VALID)
#define CFEC_TAIL_ET_P_SHIFT    0
#define CFEC_TAIL_ET_P_MASK     0x000007FFu
#define CFEC_TAIL_ET_THETA_SHIFT 16
#define CFEC_TAIL_ET_THETA_MASK 0xFFFF0000u
#define CFEC_TAIL_ET_MASK       (CFEC_TAIL_ET_P_MASK | CFEC_TAIL_ET_THETA_MASK)

/* STATUS CODES */
#define CFEC_ST_OK              0x00u
#define CFEC_ST_CRC_FAIL        0x01u
#define CFEC_ST_DESC_READ_ERR   0x02u
#define CFEC_ST_LLR_READ_ERR    0x03u
#define CFEC_ST_WRITE_ERR       0x04u
#define CFEC_ST_PARAM_ERR       0x05u
#define CFEC_ST_LENGTH_ERR      0x06u
#define CFEC_ST_TIMEOUT         0x07u
#define CFEC_ST_UNSUPPORTED     0x08u
#define CFEC_ST_MISSING_FRAME   0x09u
#define CFEC_ST_TABLE_ERR       0x0Au
#define CFEC_ST_CAND_ERR        0x0Bu
#define CFEC_ST_EARLY_TERM      0x0Cu   /* result entries only */

/* DESCRIPTORS (32 bytes, little-endian words) */
#define CFEC_DESC_BYTES         32u
#define CFEC_DESC_WORDS         8u

/* Word 0 */
#define CFEC_DESC_TAG_SHIFT         0
#define CFEC_DESC_TAG_MASK          0x0000FFFFu
#define CFEC_DESC_STREAM_TAG_SHIFT  16
#define CFEC_DESC_STREAM_TAG_MASK   0x00FF0000u
#define CFEC_DESC_SRC_STREAM        (1u << 24)
#define CFEC_DESC_LINK_UL           (1u << 25)
#define CFEC_DESC_TAIL_EN           (1u << 26)
#define CFEC_DESC_SCALE_OVR         (1u << 27)
#define CFEC_DESC_TAIL_IDX_SHIFT    28
#define CFEC_DESC_TAIL_IDX_MASK     0xF0000000u

/* Word 1 */
#define CFEC_DESC_A_SHIFT           0
#define CFEC_DESC_A_MASK            0x000007FFu
#define CFEC_DESC_ET_EN             (1u << 11)      /* blind search only */
#define CFEC_DESC_RETRIES_SHIFT     12
#define CFEC_DESC_RETRIES_MASK      0x0000F000u
#define CFEC_DESC_RETRIES_MAX       8u
#define CFEC_DESC_E_SHIFT           16
#define CFEC_DESC_E_MASK            0x3FFF0000u
#define CFEC_DESC_CANDIDATES_SHIFT  0
#define CFEC_DESC_CANDIDATES_MASK   0x0000007Fu

/* Word 2 */
#define CFEC_DESC_RNTI_MASK_SHIFT   0
#define CFEC_DESC_RNTI_MASK_MASK    0x000000FFu
#define CFEC_DESC_FACTOR_SHIFT      8
#define CFEC_DESC_FACTOR_MASK       0x0000FF00u
#define CFEC_DESC_SHIFT_SHIFT       16
#define CFEC_DESC_SHIFT_MASK        0x000F0000u
#define CFEC_DESC_ENC_RNTI_SHIFT    0
#define CFEC_DESC_ENC_RNTI_MASK     0x0000FFFFu

/* Words 4-5 and 6-7 */
#define CFEC_DESC_IN_ADDR_WORD      4u
#define CFEC_DESC_OUT_ADDR_WORD     6u

/* Blind-search candidate table entry (16 bytes) and result entry (32 bytes) */
#define CFEC_CAND_BYTES             16u
#define CFEC_CAND_MAX               64u
#define CFEC_RESULT_BYTES           32u
#define CFEC_RESULT_PAYLOAD_WORD    2u

/* COMPLETION RECORD (16 bytes) */
#define CFEC_CPL_BYTES              16u
#define CFEC_CPL_TAG_SHIFT          0
#define CFEC_CPL_TAG_MASK           0x0000FFFFu
#define CFEC_CPL_INDEX_SHIFT        16
#define CFEC_CPL_INDEX_MASK         0x0FFF0000u
#define CFEC_CPL_RING_SHIFT         28
#define CFEC_CPL_RING_MASK          0x30000000u
#define CFEC_CPL_PHASE_SHIFT        31
#define CFEC_CPL_PHASE_MASK         0x80000000u
#define CFEC_CPL_STATUS_SHIFT       0
#define CFEC_CPL_STATUS_MASK        0x000000FFu
#define CFEC_CPL_RNTI_IDX_SHIFT     8
#define CFEC_CPL_RNTI_IDX_MASK      0x00000700u
#define CFEC_CPL_RNTI_HIT_SHIFT     11
#define CFEC_CPL_RNTI_HIT_MASK      0x00000800u
#define CFEC_CPL_PATH_SHIFT         12
#define CFEC_CPL_PATH_MASK          0x00007000u
#define CFEC_CPL_METRIC_SHIFT       16
#define CFEC_CPL_METRIC_MASK        0x03FF0000u
#define CFEC_CPL_RNTI_SHIFT         0
#define CFEC_CPL_RNTI_MASK          0x0000FFFFu
#define CFEC_CPL_CYCLES_SHIFT       16
#define CFEC_CPL_CYCLES_MASK        0xFFFF0000u
#define CFEC_CPL_CAND_PASS_SHIFT    0
#define CFEC_CPL_CAND_PASS_MASK     0x0000007Fu
#define CFEC_CPL_ATTEMPT_SHIFT      8
#define CFEC_CPL_ATTEMPT_MASK       0x00000F00u

/* Result entry word 0 uses the completion word 1 layout, word 1 holds the RNTI */
#define CFEC_RESULT_STATUS_MASK     CFEC_CPL_STATUS_MASK

typedef struct {
  uint32_t word[CFEC_DESC_WORDS];
} cfec_desc_t;

typedef struct {
  uint32_t word[4];
} cfec_cpl_t;

#endif
