/* ============================================================================
 * cfy_regs.h : Comfrey-SCL registers and memory formats
 * ============================================================================ */

#ifndef CFY_REGS_H
#define CFY_REGS_H

/* ==========================================================================
 * Identifier
 * ========================================================================== */

#define CFY_ID_VALUE                             0x43465912u

/* ==========================================================================
 * Register offsets
 * ========================================================================== */

#define CFY_REG_ID                               0x000u
#define CFY_REG_CTRL                             0x004u
#define CFY_REG_STATUS                           0x008u
#define CFY_REG_ABORT                            0x00Cu
#define CFY_REG_IRQ_ENABLE                       0x010u
#define CFY_REG_IRQ_STATUS                       0x014u
#define CFY_REG_ERR_CAPTURE                      0x018u
#define CFY_REG_DEC_BASE_LO                      0x020u
#define CFY_REG_DEC_BASE_HI                      0x024u
#define CFY_REG_DEC_SIZE                         0x028u
#define CFY_REG_DEC_HEAD                         0x02Cu
#define CFY_REG_DEC_TAIL                         0x030u
#define CFY_REG_DEC_FETCH                        0x034u
#define CFY_REG_DEC_SEQ                          0x038u
#define CFY_REG_ENC_BASE_LO                      0x040u
#define CFY_REG_ENC_BASE_HI                      0x044u
#define CFY_REG_ENC_SIZE                         0x048u
#define CFY_REG_ENC_HEAD                         0x04Cu
#define CFY_REG_ENC_TAIL                         0x050u
#define CFY_REG_ENC_FETCH                        0x054u
#define CFY_REG_ENC_SEQ                          0x058u
#define CFY_REG_DEF_LIST                         0x060u
#define CFY_REG_DEF_CRC_POLY                     0x064u
#define CFY_REG_DEF_CRC_INIT                     0x068u
#define CFY_REG_DEF_CRC_LEN                      0x06Cu
#define CFY_REG_DEF_ET                           0x070u
#define CFY_REG_DEF_FAST                         0x074u
#define CFY_REG_CNT_DECODED                      0x080u
#define CFY_REG_CNT_CRC_PASS                     0x084u
#define CFY_REG_CNT_CRC_FAIL                     0x088u
#define CFY_REG_CNT_EARLY_TERM                   0x08Cu
#define CFY_REG_CNT_ABORTED                      0x090u
#define CFY_REG_CNT_ERRORS                       0x094u

/* ==========================================================================
 * Register fields
 * ========================================================================== */

/* CTRL */
#define CFY_CTRL_DEC_ENABLE_LSB                  0u
#define CFY_CTRL_DEC_ENABLE_WIDTH                1u
#define CFY_CTRL_DEC_ENABLE_MASK                 0x00000001u
#define CFY_CTRL_ENC_ENABLE_LSB                  1u
#define CFY_CTRL_ENC_ENABLE_WIDTH                1u
#define CFY_CTRL_ENC_ENABLE_MASK                 0x00000002u

/* STATUS */
#define CFY_STATUS_DEC_BUSY_LSB                  0u
#define CFY_STATUS_DEC_BUSY_WIDTH                1u
#define CFY_STATUS_DEC_BUSY_MASK                 0x00000001u
#define CFY_STATUS_ENC_BUSY_LSB                  1u
#define CFY_STATUS_ENC_BUSY_WIDTH                1u
#define CFY_STATUS_ENC_BUSY_MASK                 0x00000002u

/* ABORT */
#define CFY_ABORT_INDEX_LSB                      0u
#define CFY_ABORT_INDEX_WIDTH                    6u
#define CFY_ABORT_INDEX_MASK                     0x0000003Fu

/* IRQ_ENABLE and IRQ_STATUS */
#define CFY_IRQ_DEC_DONE_LSB                     0u
#define CFY_IRQ_DEC_DONE_WIDTH                   1u
#define CFY_IRQ_DEC_DONE_MASK                    0x00000001u
#define CFY_IRQ_ENC_DONE_LSB                     1u
#define CFY_IRQ_ENC_DONE_WIDTH                   1u
#define CFY_IRQ_ENC_DONE_MASK                    0x00000002u
#define CFY_IRQ_JOB_ERROR_LSB                    2u
#define CFY_IRQ_JOB_ERROR_WIDTH                  1u
#define CFY_IRQ_JOB_ERROR_MASK                   0x00000004u
#define CFY_IRQ_RESULT_ERROR_LSB                 3u
#define CFY_IRQ_RESULT_ERROR_WIDTH               1u
#define CFY_IRQ_RESULT_ERROR_MASK                0x00000008u
#define CFY_IRQ_STATUS_ERROR_LSB                 4u
#define CFY_IRQ_STATUS_ERROR_WIDTH               1u
#define CFY_IRQ_STATUS_ERROR_MASK                0x00000010u
#define CFY_IRQ_ABORT_MISSED_LSB                 5u
#define CFY_IRQ_ABORT_MISSED_WIDTH               1u
#define CFY_IRQ_ABORT_MISSED_MASK                0x00000020u
#define CFY_IRQ_COUNT                            6u
#define CFY_IRQ_ALL_MASK                         0x0000003Fu

/* ERR_CAPTURE */
#define CFY_ERR_CAPTURE_VALID_LSB                0u
#define CFY_ERR_CAPTURE_VALID_WIDTH              1u
#define CFY_ERR_CAPTURE_VALID_MASK               0x00000001u
#define CFY_ERR_CAPTURE_RING_LSB                 1u
#define CFY_ERR_CAPTURE_RING_WIDTH               1u
#define CFY_ERR_CAPTURE_RING_MASK                0x00000002u
#define CFY_ERR_CAPTURE_INDEX_LSB                8u
#define CFY_ERR_CAPTURE_INDEX_WIDTH              6u
#define CFY_ERR_CAPTURE_INDEX_MASK               0x00003F00u

/* DEC_BASE_LO, DEC_BASE_HI, DEC_SIZE, DEC_HEAD, DEC_TAIL, DEC_FETCH, DEC_SEQ */
#define CFY_DEC_BASE_LO_ADDR_LSB                 6u
#define CFY_DEC_BASE_LO_ADDR_WIDTH               26u
#define CFY_DEC_BASE_LO_ADDR_MASK                0xFFFFFFC0u
#define CFY_DEC_BASE_HI_ADDR_LSB                 0u
#define CFY_DEC_BASE_HI_ADDR_WIDTH               8u
#define CFY_DEC_BASE_HI_ADDR_MASK                0x000000FFu
#define CFY_DEC_SIZE_LOG2_LSB                    0u
#define CFY_DEC_SIZE_LOG2_WIDTH                  3u
#define CFY_DEC_SIZE_LOG2_MASK                   0x00000007u
#define CFY_DEC_HEAD_INDEX_LSB                   0u
#define CFY_DEC_HEAD_INDEX_WIDTH                 6u
#define CFY_DEC_HEAD_INDEX_MASK                  0x0000003Fu
#define CFY_DEC_TAIL_INDEX_LSB                   0u
#define CFY_DEC_TAIL_INDEX_WIDTH                 6u
#define CFY_DEC_TAIL_INDEX_MASK                  0x0000003Fu
#define CFY_DEC_FETCH_INDEX_LSB                  0u
#define CFY_DEC_FETCH_INDEX_WIDTH                6u
#define CFY_DEC_FETCH_INDEX_MASK                 0x0000003Fu
#define CFY_DEC_SEQ_TAG_LSB                      0u
#define CFY_DEC_SEQ_TAG_WIDTH                    8u
#define CFY_DEC_SEQ_TAG_MASK                     0x000000FFu

/* ENC_BASE_LO, ENC_BASE_HI, ENC_SIZE, ENC_HEAD, ENC_TAIL, ENC_FETCH, ENC_SEQ */
#define CFY_ENC_BASE_LO_ADDR_LSB                 6u
#define CFY_ENC_BASE_LO_ADDR_WIDTH               26u
#define CFY_ENC_BASE_LO_ADDR_MASK                0xFFFFFFC0u
#define CFY_ENC_BASE_HI_ADDR_LSB                 0u
#define CFY_ENC_BASE_HI_ADDR_WIDTH               8u
#define CFY_ENC_BASE_HI_ADDR_MASK                0x000000FFu
#define CFY_ENC_SIZE_LOG2_LSB                    0u
#define CFY_ENC_SIZE_LOG2_WIDTH                  3u
#define CFY_ENC_SIZE_LOG2_MASK                   0x00000007u
#define CFY_ENC_HEAD_INDEX_LSB                   0u
#define CFY_ENC_HEAD_INDEX_WIDTH                 6u
#define CFY_ENC_HEAD_INDEX_MASK                  0x0000003Fu
#define CFY_ENC_TAIL_INDEX_LSB                   0u
#define CFY_ENC_TAIL_INDEX_WIDTH                 6u
#define CFY_ENC_TAIL_INDEX_MASK                  0x0000003Fu
#define CFY_ENC_FETCH_INDEX_LSB                  0u
#define CFY_ENC_FETCH_INDEX_WIDTH                6u
#define CFY_ENC_FETCH_INDEX_MASK                 0x0000003Fu
#define CFY_ENC_SEQ_TAG_LSB                      0u
#define CFY_ENC_SEQ_TAG_WIDTH                    8u
#define CFY_ENC_SEQ_TAG_MASK                     0x000000FFu

#define CFY_RING_SIZE_LOG2_MIN                   1u
#define CFY_RING_SIZE_LOG2_MAX                   6u

/* DEF_LIST, DEF_CRC_LEN, DEF_ET, DEF_FAST */
#define CFY_DEF_LIST_L_LOG2_LSB                  0u
#define CFY_DEF_LIST_L_LOG2_WIDTH                2u
#define CFY_DEF_LIST_L_LOG2_MASK                 0x00000003u
#define CFY_DEF_LIST_M_LOG2_LSB                  2u
#define CFY_DEF_LIST_M_LOG2_WIDTH                2u
#define CFY_DEF_LIST_M_LOG2_MASK                 0x0000000Cu
#define CFY_DEF_LIST_Q_LSB                       4u
#define CFY_DEF_LIST_Q_WIDTH                     5u
#define CFY_DEF_LIST_Q_MASK                      0x000001F0u
#define CFY_DEF_LIST_RESET                       0x00000010u
#define CFY_DEF_CRC_LEN_LEN_LSB                  0u
#define CFY_DEF_CRC_LEN_LEN_WIDTH                6u
#define CFY_DEF_CRC_LEN_LEN_MASK                 0x0000003Fu
#define CFY_DEF_ET_THRESHOLD_LSB                 0u
#define CFY_DEF_ET_THRESHOLD_WIDTH               20u
#define CFY_DEF_ET_THRESHOLD_MASK                0x000FFFFFu
#define CFY_DEF_FAST_RATE0                       0x00000001u
#define CFY_DEF_FAST_RATE1                       0x00000002u
#define CFY_DEF_FAST_REP                         0x00000004u
#define CFY_DEF_FAST_SPC                         0x00000008u
#define CFY_DEF_FAST_MASK                        0x0000000Fu

/* ==========================================================================
 * Status codes
 * ========================================================================== */

enum cfy_cand_status {
  CFY_CST_CRC_PASS     = 0,
  CFY_CST_CRC_FAIL     = 1,
  CFY_CST_EARLY_TERM   = 2,
  CFY_CST_MALFORMED    = 3,
  CFY_CST_BUS_ERROR    = 4,
  CFY_CST_LENGTH       = 5,
  CFY_CST_FRAMING      = 6,
  CFY_CST_ABORTED      = 7
};

enum cfy_job_status {
  CFY_JST_OK           = 0,
  CFY_JST_DESC_FORMAT  = 1,
  CFY_JST_DESC_BUS     = 2,
  CFY_JST_LIST_BUS     = 3,
  CFY_JST_RESULT_BUS   = 4,
  CFY_JST_ABORTED      = 5,
  CFY_JST_ENC_LENGTH   = 6,
  CFY_JST_ENC_TABLE    = 7
};

enum cfy_rr_mode {
  CFY_MODE_REPEAT      = 0,
  CFY_MODE_PUNCTURE    = 1,
  CFY_MODE_SHORTEN     = 2
};

/* ==========================================================================
 * Memory layout sizes
 * ========================================================================== */

#define CFY_RING_SLOT_BYTES                      64u
#define CFY_BEAT_BYTES                           16u
#define CFY_ADDR_BITS                            40u
#define CFY_ADDR_ALIGN                           16u
#define CFY_CAND_MAX                             64u
#define CFY_CAND_ENTRY_BYTES                     64u
#define CFY_MAP_BYTES                            32u
#define CFY_MAP_ENTRY_MASK                       0x1Fu
#define CFY_RESULT_RECORD_BYTES                  16u
#define CFY_RESULT_PAYLOAD_OFS                   16u
#define CFY_JOB_STATUS_OFS                       48u
#define CFY_JOB_STATUS_BYTES                     16u
#define CFY_E_MAX                                8192u

/* ==========================================================================
 * Decode descriptor, word index and bits
 * ========================================================================== */

#define CFY_DDESC_COUNT_WORD                     0u
#define CFY_DDESC_COUNT_LSB                      0u
#define CFY_DDESC_COUNT_WIDTH                    7u
#define CFY_DDESC_COUNT_MASK                     0x0000007Fu

#define CFY_DDESC_L_LOG2_WORD                    0u
#define CFY_DDESC_L_LOG2_LSB                     8u
#define CFY_DDESC_L_LOG2_WIDTH                   2u
#define CFY_DDESC_L_LOG2_MASK                    0x00000300u

#define CFY_DDESC_M_LOG2_WORD                    0u
#define CFY_DDESC_M_LOG2_LSB                     10u
#define CFY_DDESC_M_LOG2_WIDTH                   2u
#define CFY_DDESC_M_LOG2_MASK                    0x00000C00u

#define CFY_DDESC_Q_WORD                         0u
#define CFY_DDESC_Q_LSB                          12u
#define CFY_DDESC_Q_WIDTH                        5u
#define CFY_DDESC_Q_MASK                         0x0001F000u

#define CFY_DDESC_CRC_LEN_WORD                   0u
#define CFY_DDESC_CRC_LEN_LSB                    17u
#define CFY_DDESC_CRC_LEN_WIDTH                  6u
#define CFY_DDESC_CRC_LEN_MASK                   0x007E0000u

#define CFY_DDESC_USE_DEF_LIST_WORD              0u
#define CFY_DDESC_USE_DEF_LIST_LSB               24u
#define CFY_DDESC_USE_DEF_LIST_WIDTH             1u
#define CFY_DDESC_USE_DEF_LIST_MASK              0x01000000u

#define CFY_DDESC_USE_DEF_CRC_WORD               0u
#define CFY_DDESC_USE_DEF_CRC_LSB                25u
#define CFY_DDESC_USE_DEF_CRC_WIDTH              1u
#define CFY_DDESC_USE_DEF_CRC_MASK               0x02000000u

#define CFY_DDESC_USE_DEF_ET_WORD                0u
#define CFY_DDESC_USE_DEF_ET_LSB                 26u
#define CFY_DDESC_USE_DEF_ET_WIDTH               1u
#define CFY_DDESC_USE_DEF_ET_MASK                0x04000000u

#define CFY_DDESC_FAST_WORD                      0u
#define CFY_DDESC_FAST_LSB                       27u
#define CFY_DDESC_FAST_WIDTH                     4u
#define CFY_DDESC_FAST_MASK                      0x78000000u
#define CFY_DDESC_FAST_RATE0                     0x08000000u
#define CFY_DDESC_FAST_RATE1                     0x10000000u
#define CFY_DDESC_FAST_REP                       0x20000000u
#define CFY_DDESC_FAST_SPC                       0x40000000u

#define CFY_DDESC_USE_DEF_FAST_WORD              0u
#define CFY_DDESC_USE_DEF_FAST_LSB               31u
#define CFY_DDESC_USE_DEF_FAST_WIDTH             1u
#define CFY_DDESC_USE_DEF_FAST_MASK              0x80000000u

#define CFY_DDESC_CRC_POLY_WORD                  1u
#define CFY_DDESC_CRC_POLY_LSB                   0u
#define CFY_DDESC_CRC_POLY_WIDTH                 32u
#define CFY_DDESC_CRC_POLY_MASK                  0xFFFFFFFFu

#define CFY_DDESC_CRC_INIT_WORD                  2u
#define CFY_DDESC_CRC_INIT_LSB                   0u
#define CFY_DDESC_CRC_INIT_WIDTH                 32u
#define CFY_DDESC_CRC_INIT_MASK                  0xFFFFFFFFu

#define CFY_DDESC_ET_WORD                        3u
#define CFY_DDESC_ET_LSB                         0u
#define CFY_DDESC_ET_WIDTH                       20u
#define CFY_DDESC_ET_MASK                        0x000FFFFFu

#define CFY_DDESC_LIST_LO_WORD                   4u
#define CFY_DDESC_LIST_LO_LSB                    0u
#define CFY_DDESC_LIST_LO_WIDTH                  32u
#define CFY_DDESC_LIST_LO_MASK                   0xFFFFFFFFu

#define CFY_DDESC_LIST_HI_WORD                   5u
#define CFY_DDESC_LIST_HI_LSB                    0u
#define CFY_DDESC_LIST_HI_WIDTH                  8u
#define CFY_DDESC_LIST_HI_MASK                   0x000000FFu

/* ==========================================================================
 * Candidate entry, byte offset of the 32-bit word and bits
 * ========================================================================== */

#define CFY_CAND_N_LOG2_BYTE                     0u
#define CFY_CAND_N_LOG2_LSB                      0u
#define CFY_CAND_N_LOG2_WIDTH                    4u
#define CFY_CAND_N_LOG2_MASK                     0x0000000Fu

#define CFY_CAND_K_BYTE                          0u
#define CFY_CAND_K_LSB                           8u
#define CFY_CAND_K_WIDTH                         11u
#define CFY_CAND_K_MASK                          0x0007FF00u

#define CFY_CAND_MODE_BYTE                       0u
#define CFY_CAND_MODE_LSB                        20u
#define CFY_CAND_MODE_WIDTH                      2u
#define CFY_CAND_MODE_MASK                       0x00300000u

#define CFY_CAND_SHIFT_BYTE                      0u
#define CFY_CAND_SHIFT_LSB                       22u
#define CFY_CAND_SHIFT_WIDTH                     2u
#define CFY_CAND_SHIFT_MASK                      0x00C00000u

#define CFY_CAND_COMB_READ_BYTE                  0u
#define CFY_CAND_COMB_READ_LSB                   24u
#define CFY_CAND_COMB_READ_WIDTH                 1u
#define CFY_CAND_COMB_READ_MASK                  0x01000000u

#define CFY_CAND_COMB_WRITE_BYTE                 0u
#define CFY_CAND_COMB_WRITE_LSB                  25u
#define CFY_CAND_COMB_WRITE_WIDTH                1u
#define CFY_CAND_COMB_WRITE_MASK                 0x02000000u

#define CFY_CAND_E_BYTE                          4u
#define CFY_CAND_E_LSB                           0u
#define CFY_CAND_E_WIDTH                         14u
#define CFY_CAND_E_MASK                          0x00003FFFu

#define CFY_CAND_ID_BYTE                         4u
#define CFY_CAND_ID_LSB                          16u
#define CFY_CAND_ID_WIDTH                        16u
#define CFY_CAND_ID_MASK                         0xFFFF0000u

/* 64-bit address fields, bits above CFY_ADDR_BITS must be zero */
#define CFY_CAND_FROZEN_ADDR_BYTE                8u
#define CFY_CAND_MAP_ADDR_BYTE                   16u
#define CFY_CAND_COMB_ADDR_BYTE                  24u
#define CFY_CAND_RESULT_ADDR_BYTE                32u

/* ==========================================================================
 * Result record, word index and bits
 * ========================================================================== */

#define CFY_REC_STATUS_WORD                      0u
#define CFY_REC_STATUS_LSB                       0u
#define CFY_REC_STATUS_WIDTH                     4u
#define CFY_REC_STATUS_MASK                      0x0000000Fu

#define CFY_REC_CRC_PASS_WORD                    0u
#define CFY_REC_CRC_PASS_LSB                     4u
#define CFY_REC_CRC_PASS_WIDTH                   1u
#define CFY_REC_CRC_PASS_MASK                    0x00000010u

#define CFY_REC_EARLY_TERM_WORD                  0u
#define CFY_REC_EARLY_TERM_LSB                   5u
#define CFY_REC_EARLY_TERM_WIDTH                 1u
#define CFY_REC_EARLY_TERM_MASK                  0x00000020u

#define CFY_REC_COMB_UPDATED_WORD                0u
#define CFY_REC_COMB_UPDATED_LSB                 6u
#define CFY_REC_COMB_UPDATED_WIDTH               1u
#define CFY_REC_COMB_UPDATED_MASK                0x00000040u

#define CFY_REC_POSITION_WORD                    0u
#define CFY_REC_POSITION_LSB                     8u
#define CFY_REC_POSITION_WIDTH                   3u
#define CFY_REC_POSITION_MASK                    0x00000700u

#define CFY_REC_PAYLOAD_BITS_WORD                0u
#define CFY_REC_PAYLOAD_BITS_LSB                 11u
#define CFY_REC_PAYLOAD_BITS_WIDTH               11u
#define CFY_REC_PAYLOAD_BITS_MASK                0x003FF800u

#define CFY_REC_INDEX_WORD                       0u
#define CFY_REC_INDEX_LSB                        24u
#define CFY_REC_INDEX_WIDTH                      6u
#define CFY_REC_INDEX_MASK                       0x3F000000u

#define CFY_REC_TAG_WORD                         1u
#define CFY_REC_TAG_LSB                          0u
#define CFY_REC_TAG_WIDTH                        8u
#define CFY_REC_TAG_MASK                         0x000000FFu

#define CFY_REC_PM_WORD                          1u
#define CFY_REC_PM_LSB                           16u
#define CFY_REC_PM_WIDTH                         12u
#define CFY_REC_PM_MASK                          0x0FFF0000u

#define CFY_REC_OFFSET_WORD                      2u
#define CFY_REC_OFFSET_LSB                       0u
#define CFY_REC_OFFSET_WIDTH                     20u
#define CFY_REC_OFFSET_MASK                      0x000FFFFFu

/* ==========================================================================
 * Job status word at CFY_JOB_STATUS_OFS of the slot, word index and bits
 * ========================================================================== */

#define CFY_JSW_STATUS_WORD                      0u
#define CFY_JSW_STATUS_LSB                       0u
#define CFY_JSW_STATUS_WIDTH                     4u
#define CFY_JSW_STATUS_MASK                      0x0000000Fu

#define CFY_JSW_DONE_WORD                        0u
#define CFY_JSW_DONE_LSB                         4u
#define CFY_JSW_DONE_WIDTH                       1u
#define CFY_JSW_DONE_MASK                        0x00000010u

#define CFY_JSW_FIRST_FAIL_WORD                  0u
#define CFY_JSW_FIRST_FAIL_LSB                   8u
#define CFY_JSW_FIRST_FAIL_WIDTH                 6u
#define CFY_JSW_FIRST_FAIL_MASK                  0x00003F00u

#define CFY_JSW_TAG_WORD                         0u
#define CFY_JSW_TAG_LSB                          16u
#define CFY_JSW_TAG_WIDTH                        8u
#define CFY_JSW_TAG_MASK                         0x00FF0000u

#define CFY_JSW_COMPLETED_WORD                   1u
#define CFY_JSW_COMPLETED_LSB                    0u
#define CFY_JSW_COMPLETED_WIDTH                  7u
#define CFY_JSW_COMPLETED_MASK                   0x0000007Fu

/* ==========================================================================
 * Encode descriptor, word index and bits
 * ========================================================================== */

#define CFY_EDESC_N_LOG2_WORD                    0u
#define CFY_EDESC_N_LOG2_LSB                     0u
#define CFY_EDESC_N_LOG2_WIDTH                   4u
#define CFY_EDESC_N_LOG2_MASK                    0x0000000Fu

#define CFY_EDESC_K_WORD                         0u
#define CFY_EDESC_K_LSB                          8u
#define CFY_EDESC_K_WIDTH                        11u
#define CFY_EDESC_K_MASK                         0x0007FF00u

#define CFY_EDESC_MODE_WORD                      0u
#define CFY_EDESC_MODE_LSB                       20u
#define CFY_EDESC_MODE_WIDTH                     2u
#define CFY_EDESC_MODE_MASK                      0x00300000u

#define CFY_EDESC_CRC_LEN_WORD                   0u
#define CFY_EDESC_CRC_LEN_LSB                    24u
#define CFY_EDESC_CRC_LEN_WIDTH                  6u
#define CFY_EDESC_CRC_LEN_MASK                   0x3F000000u

#define CFY_EDESC_E_WORD                         1u
#define CFY_EDESC_E_LSB                          0u
#define CFY_EDESC_E_WIDTH                        14u
#define CFY_EDESC_E_MASK                         0x00003FFFu

#define CFY_EDESC_ID_WORD                        1u
#define CFY_EDESC_ID_LSB                         16u
#define CFY_EDESC_ID_WIDTH                       16u
#define CFY_EDESC_ID_MASK                        0xFFFF0000u

#define CFY_EDESC_CRC_POLY_WORD                  2u
#define CFY_EDESC_CRC_POLY_LSB                   0u
#define CFY_EDESC_CRC_POLY_WIDTH                 32u
#define CFY_EDESC_CRC_POLY_MASK                  0xFFFFFFFFu

#define CFY_EDESC_CRC_INIT_WORD                  3u
#define CFY_EDESC_CRC_INIT_LSB                   0u
#define CFY_EDESC_CRC_INIT_WIDTH                 32u
#define CFY_EDESC_CRC_INIT_MASK                  0xFFFFFFFFu

#define CFY_EDESC_FROZEN_LO_WORD                 4u
#define CFY_EDESC_FROZEN_LO_LSB                  0u
#define CFY_EDESC_FROZEN_LO_WIDTH                32u
#define CFY_EDESC_FROZEN_LO_MASK                 0xFFFFFFFFu

#define CFY_EDESC_FROZEN_HI_WORD                 5u
#define CFY_EDESC_FROZEN_HI_LSB                  0u
#define CFY_EDESC_FROZEN_HI_WIDTH                8u
#define CFY_EDESC_FROZEN_HI_MASK                 0x000000FFu

#define CFY_EDESC_MAP_LO_WORD                    6u
#define CFY_EDESC_MAP_LO_LSB                     0u
#define CFY_EDESC_MAP_LO_WIDTH                   32u
#define CFY_EDESC_MAP_LO_MASK                    0xFFFFFFFFu

#define CFY_EDESC_MAP_HI_WORD                    7u
#define CFY_EDESC_MAP_HI_LSB                     0u
#define CFY_EDESC_MAP_HI_WIDTH                   8u
#define CFY_EDESC_MAP_HI_MASK                    0x000000FFu

/* ==========================================================================
 * LLR stream user bits
 * ========================================================================== */

#define CFY_TUSER_START_LSB                      0u
#define CFY_TUSER_START_WIDTH                    1u
#define CFY_TUSER_START_MASK                     0x00000001u
#define CFY_TUSER_TAG_LSB                        1u
#define CFY_TUSER_TAG_WIDTH                      8u
#define CFY_TUSER_TAG_MASK                       0x000001FEu

#endif /* CFY_REGS_H */
