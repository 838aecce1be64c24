/* ==========================================================================
 * gw_regs.h : register map and host-memory formats
 * ========================================================================== */

#ifndef GW_REGS_H
#define GW_REGS_H

#include <stdint.h>

/* --------------------------------------------------------------------------
 * Register offsets (bytes)
 * -------------------------------------------------------------------------- */

#define GW_REG_ID               0x000u
#define GW_REG_BUILD            0x004u
#define GW_REG_CTRL             0x008u
#define GW_REG_STATUS           0x00Cu
#define GW_REG_IRQ_STATUS       0x010u
#define GW_REG_IRQ_MASK         0x014u
#define GW_REG_IRQ_COALESCE     0x018u
#define GW_REG_ERR_STATUS       0x01Cu
#define GW_REG_ERR_DESC         0x020u
#define GW_REG_ERR_RESULT       0x024u
#define GW_REG_ERR_TAG          0x028u
#define GW_REG_POOL             0x02Cu

#define GW_REG_CNT_DONE         0x040u
#define GW_REG_CNT_CRC_FAIL     0x044u
#define GW_REG_CNT_REJECT       0x048u
#define GW_REG_CNT_DEADLINE     0x04Cu
#define GW_REG_CNT_MISS         0x050u
#define GW_REG_CNT_BUSY0        0x054u
#define GW_REG_CNT_BUSY1        0x058u
#define GW_REG_CNT_SLOT         0x05Cu
#define GW_REG_CNT_BUSY2        0x060u

/* descriptor ring r, r = 0 is the highest priority */
#define GW_REG_RING_BASE        0x100u
#define GW_REG_RING_STRIDE      16u
#define GW_RING_ADDR            0x0u
#define GW_RING_SIZE            0x4u
#define GW_RING_PROD            0x8u
#define GW_RING_CONS            0xCu
#define GW_REG_RING(r, field)   (GW_REG_RING_BASE + (r) * GW_REG_RING_STRIDE + (field))

#define GW_REG_CPL_ADDR         0x180u
#define GW_REG_CPL_SIZE         0x184u
#define GW_REG_CPL_PROD         0x188u
#define GW_REG_CPL_CONS         0x18Cu

/* LLR tag t */
#define GW_REG_TAG_BASE         0x200u
#define GW_REG_TAG_STRIDE       16u
#define GW_TAG_ADDR             0x0u
#define GW_TAG_LEN              0x4u
#define GW_TAG_CFG              0x8u
#define GW_TAG_STATE            0xCu
#define GW_REG_TAG(t, field)    (GW_REG_TAG_BASE + (t) * GW_REG_TAG_STRIDE + (field))

#define GW_NUM_RINGS            4u
#define GW_NUM_TAGS             16u
#define GW_ID_VALUE             0x47575343u
#define GW_RELEASE              7u

/* --------------------------------------------------------------------------
 * Register fields
 * -------------------------------------------------------------------------- */

/* BUILD */
#define GW_BUILD_ID_SHIFT       0u
#define GW_BUILD_ID_MASK        0xFu
#define GW_BUILD_NDEC_SHIFT     4u
#define GW_BUILD_NDEC_MASK      0xFu
#define GW_BUILD_NENC_SHIFT     8u
#define GW_BUILD_NENC_MASK      0xFu
#define GW_BUILD_CORES_SHIFT    12u
#define GW_BUILD_CORES_MASK     0xFu
#define GW_BUILD_LMAX_SHIFT     16u
#define GW_BUILD_LMAX_MASK      0xFu
#define GW_BUILD_LANES_SHIFT    20u
#define GW_BUILD_LANES_MASK     0xFFu
#define GW_BUILD_RELEASE_SHIFT  28u
#define GW_BUILD_RELEASE_MASK   0xFu
#define GW_BUILD_HANDSET        1u
#define GW_BUILD_SMALLCELL      2u
#define GW_BUILD_LAYOUT         3u
#define GW_BUILD_L16            4u

/* List field of BUILD and of descriptor word 0, where 0 means 16. A
 * descriptor whose list size is above the BUILD limit completes INVALID. */
#define GW_LIST_SIZE(field)     ((field) == 0u ? 16u : (field))
#define GW_LIST_FIELD(size)     ((size) & 0xFu)

/* CTRL */
#define GW_CTRL_ENABLE_BIT      0u
#define GW_CTRL_SC_RATE0_BIT    1u
#define GW_CTRL_SC_RATE1_BIT    2u
#define GW_CTRL_SC_REP_BIT      3u
#define GW_CTRL_SC_SPC_BIT      4u
#define GW_CTRL_CLK_ON_BIT      5u
#define GW_CTRL_RING_EN_BIT     8u
#define GW_CTRL_ENABLE          (1u << GW_CTRL_ENABLE_BIT)
#define GW_CTRL_SC_RATE0        (1u << GW_CTRL_SC_RATE0_BIT)
#define GW_CTRL_SC_RATE1        (1u << GW_CTRL_SC_RATE1_BIT)
#define GW_CTRL_SC_REP          (1u << GW_CTRL_SC_REP_BIT)
#define GW_CTRL_SC_SPC          (1u << GW_CTRL_SC_SPC_BIT)
#define GW_CTRL_CLK_ON          (1u << GW_CTRL_CLK_ON_BIT)
#define GW_CTRL_RING_EN(r)      (1u << (GW_CTRL_RING_EN_BIT + (r)))

/* STATUS */
#define GW_STATUS_HALTED(r)     (1u << (r))
#define GW_STATUS_IDLE          (1u << 4)
#define GW_STATUS_POOL_SHIFT    8u
#define GW_STATUS_POOL_MASK     0x1Fu

/* IRQ_STATUS and IRQ_MASK */
#define GW_IRQ_CPL_BIT          0u
#define GW_IRQ_ERR_BIT          1u
#define GW_IRQ_CPL              (1u << GW_IRQ_CPL_BIT)
#define GW_IRQ_ERR              (1u << GW_IRQ_ERR_BIT)

/* ERR_STATUS */
#define GW_ERR_DESC_FETCH_BIT   0u
#define GW_ERR_LLR_FETCH_BIT    1u
#define GW_ERR_TAG_LEN_BIT      2u
#define GW_ERR_TAG_MEM_BIT      3u
#define GW_ERR_TAG_REARM_BIT    4u
#define GW_ERR_RESULT_BIT       5u
#define GW_ERR_ENC_MEM_BIT      6u
#define GW_ERR_REG_BIT          7u

/* tag CFG and STATE */
#define GW_TAG_CFG_ACCUMULATE   (1u << 0)
#define GW_TAG_CFG_ARM          (1u << 31)
#define GW_TAG_STATE_GEN_MASK   0xFFu
#define GW_TAG_STATE_ARMED      (1u << 8)
#define GW_TAG_STATE_WRITING    (1u << 9)
#define GW_TAG_STATE_ERROR      (1u << 10)
#define GW_TAG_STATE_RDR_SHIFT  16u
#define GW_TAG_STATE_RDR_MASK   0x1Fu

/* --------------------------------------------------------------------------
 * Job types and result status
 * -------------------------------------------------------------------------- */

#define GW_JOB_DEC_DCI          0u
#define GW_JOB_DEC_PBCH         1u
#define GW_JOB_DEC_UCI          2u
#define GW_JOB_ENC_DCI          4u
#define GW_JOB_ENC_PBCH         5u
#define GW_JOB_ENC_UCI          6u

#define GW_ST_OK                0u
#define GW_ST_CRC_FAIL          1u
#define GW_ST_INVALID           2u
#define GW_ST_DEADLINE          3u
#define GW_ST_LLR_FETCH         4u
#define GW_ST_LLR_TAG           5u
#define GW_ST_MEM_ERR           6u

/* --------------------------------------------------------------------------
 * Host-memory formats
 * -------------------------------------------------------------------------- */

/* Each field is given as its 32-bit word, shift and width. Word 0 is the
 * lowest address. */
#define GW_FIELD_GET(words, name) \
  (((words)[name##_WORD] >> name##_SHIFT) & ((name##_WIDTH == 32u) ? 0xFFFFFFFFu : ((1u << name##_WIDTH) - 1u)))

#define GW_DESC_BYTES           64u
#define GW_RECORD_BYTES         32u
#define GW_CPL_BYTES            16u
#define GW_PAYLOAD_OFFSET       32u

/* descriptor */
#define GW_DESC_JOB_TYPE_WORD         0u
#define GW_DESC_JOB_TYPE_SHIFT        0u
#define GW_DESC_JOB_TYPE_WIDTH        4u
#define GW_DESC_LIST_SIZE_WORD        0u
#define GW_DESC_LIST_SIZE_SHIFT       4u
#define GW_DESC_LIST_SIZE_WIDTH       4u
#define GW_DESC_TAG_EN_WORD           0u
#define GW_DESC_TAG_EN_SHIFT          8u
#define GW_DESC_TAG_EN_WIDTH          1u
#define GW_DESC_TAG_WORD              0u
#define GW_DESC_TAG_SHIFT             9u
#define GW_DESC_TAG_WIDTH             4u
#define GW_DESC_TAG_GEN_WORD          0u
#define GW_DESC_TAG_GEN_SHIFT         16u
#define GW_DESC_TAG_GEN_WIDTH         8u
#define GW_DESC_LLR_SHIFT_WORD        0u
#define GW_DESC_LLR_SHIFT_SHIFT       24u
#define GW_DESC_LLR_SHIFT_WIDTH       3u
#define GW_DESC_FIRST_LIST_WORD       0u
#define GW_DESC_FIRST_LIST_SHIFT      28u
#define GW_DESC_FIRST_LIST_WIDTH      4u
#define GW_DESC_A_LEN_WORD            1u
#define GW_DESC_A_LEN_SHIFT           0u
#define GW_DESC_A_LEN_WIDTH           11u
#define GW_DESC_E_LEN_WORD            1u
#define GW_DESC_E_LEN_SHIFT           16u
#define GW_DESC_E_LEN_WIDTH           14u
#define GW_DESC_JOB_ID_WORD           2u
#define GW_DESC_JOB_ID_SHIFT          0u
#define GW_DESC_JOB_ID_WIDTH          16u
#define GW_DESC_RNTI_COUNT_WORD       2u
#define GW_DESC_RNTI_COUNT_SHIFT      16u
#define GW_DESC_RNTI_COUNT_WIDTH      3u
#define GW_DESC_DEADLINE_WORD         3u
#define GW_DESC_DEADLINE_SHIFT        0u
#define GW_DESC_DEADLINE_WIDTH        32u
#define GW_DESC_IN_ADDR_WORD          4u
#define GW_DESC_IN_ADDR_SHIFT         0u
#define GW_DESC_IN_ADDR_WIDTH         32u
#define GW_DESC_RESULT_ADDR_WORD      5u
#define GW_DESC_RESULT_ADDR_SHIFT     0u
#define GW_DESC_RESULT_ADDR_WIDTH     32u
#define GW_DESC_OUT_ADDR_WORD         6u
#define GW_DESC_OUT_ADDR_SHIFT        0u
#define GW_DESC_OUT_ADDR_WIDTH        32u
#define GW_DESC_RNTI0_WORD            8u
#define GW_DESC_RNTI0_SHIFT           0u
#define GW_DESC_RNTI0_WIDTH           16u
#define GW_DESC_RNTI1_WORD            8u
#define GW_DESC_RNTI1_SHIFT           16u
#define GW_DESC_RNTI1_WIDTH           16u
#define GW_DESC_RNTI2_WORD            9u
#define GW_DESC_RNTI2_SHIFT           0u
#define GW_DESC_RNTI2_WIDTH           16u
#define GW_DESC_RNTI3_WORD            9u
#define GW_DESC_RNTI3_SHIFT           16u
#define GW_DESC_RNTI3_WIDTH           16u
/* Known payload bits, bit i for a_i. A decode job with a mask bit at or
 * above A completes INVALID, and encode jobs ignore both words. */
#define GW_DESC_KNOWN_MASK_WORD       10u
#define GW_DESC_KNOWN_MASK_SHIFT      0u
#define GW_DESC_KNOWN_MASK_WIDTH      32u
#define GW_DESC_KNOWN_VALUE_WORD      11u
#define GW_DESC_KNOWN_VALUE_SHIFT     0u
#define GW_DESC_KNOWN_VALUE_WIDTH     32u

/* result record, payload follows at GW_PAYLOAD_OFFSET */
#define GW_REC_STATUS_WORD            0u
#define GW_REC_STATUS_SHIFT           0u
#define GW_REC_STATUS_WIDTH           4u
#define GW_REC_JOB_TYPE_WORD          0u
#define GW_REC_JOB_TYPE_SHIFT         4u
#define GW_REC_JOB_TYPE_WIDTH         4u
#define GW_REC_CORE_WORD              0u
#define GW_REC_CORE_SHIFT             8u
#define GW_REC_CORE_WIDTH             1u
#define GW_REC_CORE_NUM_WORD          0u
#define GW_REC_CORE_NUM_SHIFT         14u
#define GW_REC_CORE_NUM_WIDTH         2u
#define GW_REC_RNTI_IDX_WORD          0u
#define GW_REC_RNTI_IDX_SHIFT         9u
#define GW_REC_RNTI_IDX_WIDTH         2u
#define GW_REC_SEGMENTED_WORD         0u
#define GW_REC_SEGMENTED_SHIFT        11u
#define GW_REC_SEGMENTED_WIDTH        1u
#define GW_REC_RING_WORD              0u
#define GW_REC_RING_SHIFT             12u
#define GW_REC_RING_WIDTH             2u
#define GW_REC_JOB_ID_WORD            0u
#define GW_REC_JOB_ID_SHIFT           16u
#define GW_REC_JOB_ID_WIDTH           16u
#define GW_REC_PREDICTED_FINISH_WORD  1u
#define GW_REC_PREDICTED_FINISH_SHIFT 0u
#define GW_REC_PREDICTED_FINISH_WIDTH 32u
#define GW_REC_ACTUAL_FINISH_WORD     2u
#define GW_REC_ACTUAL_FINISH_SHIFT    0u
#define GW_REC_ACTUAL_FINISH_WIDTH    32u
#define GW_REC_METRIC_WORD            3u
#define GW_REC_METRIC_SHIFT           0u
#define GW_REC_METRIC_WIDTH           20u
#define GW_REC_LIST_USED_WORD         3u
#define GW_REC_LIST_USED_SHIFT        20u
#define GW_REC_LIST_USED_WIDTH        5u
/* known bits at which the chosen path's decision differed, per segment */
#define GW_REC_MISMATCHES_WORD        3u
#define GW_REC_MISMATCHES_SHIFT       25u
#define GW_REC_MISMATCHES_WIDTH       6u
#define GW_REC_GAP_WORD               4u
#define GW_REC_GAP_SHIFT              0u
#define GW_REC_GAP_WIDTH              16u
#define GW_REC_A_LEN_WORD             5u
#define GW_REC_A_LEN_SHIFT            0u
#define GW_REC_A_LEN_WIDTH            11u
#define GW_REC_CYCLES_WORD            5u
#define GW_REC_CYCLES_SHIFT           16u
#define GW_REC_CYCLES_WIDTH           16u
#define GW_REC_METRIC2_WORD           6u
#define GW_REC_METRIC2_SHIFT          0u
#define GW_REC_METRIC2_WIDTH          20u
#define GW_REC_LIST_USED2_WORD        6u
#define GW_REC_LIST_USED2_SHIFT       20u
#define GW_REC_LIST_USED2_WIDTH       5u
#define GW_REC_MISMATCHES2_WORD       6u
#define GW_REC_MISMATCHES2_SHIFT      25u
#define GW_REC_MISMATCHES2_WIDTH      6u
#define GW_REC_GAP2_WORD              7u
#define GW_REC_GAP2_SHIFT             0u
#define GW_REC_GAP2_WIDTH             16u
#define GW_REC_CYCLES2_WORD           7u
#define GW_REC_CYCLES2_SHIFT          16u
#define GW_REC_CYCLES2_WIDTH          16u

/* completion entry */
#define GW_CPL_JOB_ID_WORD            0u
#define GW_CPL_JOB_ID_SHIFT           0u
#define GW_CPL_JOB_ID_WIDTH           16u
#define GW_CPL_STATUS_WORD            0u
#define GW_CPL_STATUS_SHIFT           16u
#define GW_CPL_STATUS_WIDTH           4u
#define GW_CPL_JOB_TYPE_WORD          0u
#define GW_CPL_JOB_TYPE_SHIFT         20u
#define GW_CPL_JOB_TYPE_WIDTH         4u
#define GW_CPL_RING_WORD              0u
#define GW_CPL_RING_SHIFT             24u
#define GW_CPL_RING_WIDTH             2u
#define GW_CPL_DESC_INDEX_WORD        1u
#define GW_CPL_DESC_INDEX_SHIFT       0u
#define GW_CPL_DESC_INDEX_WIDTH       16u
#define GW_CPL_RESULT_ADDR_WORD       2u
#define GW_CPL_RESULT_ADDR_SHIFT      0u
#define GW_CPL_RESULT_ADDR_WIDTH      32u
#define GW_CPL_ACTUAL_FINISH_WORD     3u
#define GW_CPL_ACTUAL_FINISH_SHIFT    0u
#define GW_CPL_ACTUAL_FINISH_WIDTH    32u

#endif /* GW_REGS_H */
