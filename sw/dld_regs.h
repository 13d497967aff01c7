/* ========================================================================== */
/* dld_regs.h : dillard-demod register offsets and fields                      */
/* ========================================================================== */

#ifndef DLD_REGS_H
#define DLD_REGS_H

/* ========================================================================== */
/* Address space                                                              */
/* ========================================================================== */
#define DLD_REGION_SHIFT                     12u
#define DLD_TBL_ADDR(region, word)           (((unsigned)(region) << 12) | ((unsigned)(word) << 2))
#define DLD_TBL_HDR                          1u
#define DLD_TBL_RRC                          2u
#define DLD_TBL_SI                           3u
#define DLD_TBL_PERM0                        4u
#define DLD_TBL_PERM1                        5u
#define DLD_TBL_PERM2                        6u
#define DLD_TBL_PERM3                        7u
#define DLD_TBL_NR                           8u
#define DLD_TBL_LDPC0                        9u
#define DLD_TBL_LDPC1                        10u
#define DLD_TBL_OUTER                        11u

/* ========================================================================== */
/* Register offsets                                                           */
/* ========================================================================== */
#define DLD_REG_ID                           0x000u
#define DLD_REG_BUILD                        0x004u
#define DLD_REG_CTRL                         0x008u
#define DLD_REG_MODE                         0x00Cu
#define DLD_REG_MODE_ACTIVE                  0x010u
#define DLD_REG_STATUS                       0x014u
#define DLD_REG_IRQ_STATUS                   0x018u
#define DLD_REG_IRQ_ENABLE                   0x01Cu
#define DLD_REG_RX_MODE                      0x020u
#define DLD_REG_FE_AGC                       0x024u
#define DLD_REG_FE_RRC                       0x028u
#define DLD_REG_ACQ_SEARCH                   0x02Cu
#define DLD_REG_ACQ_CARRIER                  0x030u
#define DLD_REG_ACQ_TIMING                   0x034u
#define DLD_REG_CHEST                        0x038u
#define DLD_REG_EQ                           0x03Cu
#define DLD_REG_TDI_BASE                     0x040u
#define DLD_REG_TDI_ERR                      0x044u
#define DLD_REG_DEMAP                        0x048u
#define DLD_REG_LDPC                         0x04Cu
#define DLD_REG_OUTER                        0x050u
#define DLD_REG_SNR                          0x054u
#define DLD_REG_NOISE                        0x058u
#define DLD_REG_MER                          0x05Cu
#define DLD_REG_AGC_GAIN                     0x060u
#define DLD_REG_CARRIER_FREQ                 0x064u
#define DLD_REG_LDPC_ITER                    0x068u
#define DLD_REG_LDPC_ITER_ACC                0x06Cu

/* ========================================================================== */
/* Counters                                                                   */
/* ========================================================================== */
#define DLD_REG_CNT_CW                       0x080u
#define DLD_REG_CNT_CW_FAIL                  0x084u
#define DLD_REG_CNT_PKT                      0x088u
#define DLD_REG_CNT_PKT_ERR                  0x08Cu
#define DLD_REG_CNT_FIFO_OVF                 0x090u
#define DLD_REG_CNT_RING_OVR                 0x094u
#define DLD_REG_CNT_FRAME_LOST               0x098u
#define DLD_REG_CNT_SYNC_LOST                0x09Cu
#define DLD_REG_CNT_SI_FAIL                  0x0A0u
#define DLD_REG_CNT_AXI_WR_ERR               0x0A4u
#define DLD_REG_CNT_AXI_RD_ERR               0x0A8u
#define DLD_REG_CNT_AXI_TIMEOUT              0x0ACu
#define DLD_REG_CNT_TDI_RESTART              0x0B0u
#define DLD_REG_CNT_CW_DROP                  0x0B4u
#define DLD_REG_CNT_RT_ABORT                 0x0B8u
#define DLD_REG_CNT_BCH_FAIL                 0x0BCu
#define DLD_REG_CNT_PKT_DISCARD              0x0C0u
#define DLD_REG_CNT_TS_DROP                  0x0C4u
#define DLD_REG_CNT_APB_ERR                  0x0C8u
#define DLD_REG_CNT_RELOCK                   0x0CCu
#define DLD_CNT_NUM                          20u

/* ========================================================================== */
/* Fields: mask is in place, shift gives the lowest bit                       */
/* ========================================================================== */
#define DLD_BUILD_VERSION_MASK               0xFFFF0000u
#define DLD_BUILD_VERSION_SHIFT              16u
#define DLD_BUILD_SMALL_MASK                 0x00000001u
#define DLD_BUILD_SMALL_SHIFT                0u

#define DLD_CTRL_RX_ENABLE_MASK              0x00000001u
#define DLD_CTRL_RX_ENABLE_SHIFT             0u
#define DLD_CTRL_AUTO_MODE_MASK              0x00000002u
#define DLD_CTRL_AUTO_MODE_SHIFT             1u
#define DLD_CTRL_CNT_CLEAR_MASK              0x00000100u
#define DLD_CTRL_CNT_CLEAR_SHIFT             8u

#define DLD_MODE_CARRIER_MASK                0x00000001u
#define DLD_MODE_CARRIER_SHIFT               0u
#define DLD_MODE_HDR_AUTO_MASK               0x00000002u
#define DLD_MODE_HDR_AUTO_SHIFT              1u
#define DLD_MODE_HDR_FORCED_MASK             0x0000000Cu
#define DLD_MODE_HDR_FORCED_SHIFT            2u
#define DLD_MODE_QAM_MASK                    0x00000070u
#define DLD_MODE_QAM_SHIFT                   4u
#define DLD_MODE_RATE_MASK                   0x00000300u
#define DLD_MODE_RATE_SHIFT                  8u
#define DLD_MODE_TWO_ITER_MASK               0x00001000u
#define DLD_MODE_TWO_ITER_SHIFT              12u
#define DLD_MODE_TDI_M_MASK                  0x03FF0000u
#define DLD_MODE_TDI_M_SHIFT                 16u

#define DLD_STATUS_IDLE_MASK                 0x00000001u
#define DLD_STATUS_IDLE_SHIFT                0u
#define DLD_STATUS_TBL_OPEN_MASK             0x00000002u
#define DLD_STATUS_TBL_OPEN_SHIFT            1u
#define DLD_STATUS_LOCK_MASK                 0x00000004u
#define DLD_STATUS_LOCK_SHIFT                2u
#define DLD_STATUS_SIGNAL_LOCK_MASK          0x00000008u
#define DLD_STATUS_SIGNAL_LOCK_SHIFT         3u
#define DLD_STATUS_FRAME_SYNC_MASK           0x00000010u
#define DLD_STATUS_FRAME_SYNC_SHIFT          4u
#define DLD_STATUS_CARRIER_LOCK_MASK         0x00000020u
#define DLD_STATUS_CARRIER_LOCK_SHIFT        5u
#define DLD_STATUS_TIMING_LOCK_MASK          0x00000040u
#define DLD_STATUS_TIMING_LOCK_SHIFT         6u
#define DLD_STATUS_SI_LOCK_MASK              0x00000080u
#define DLD_STATUS_SI_LOCK_SHIFT             7u
#define DLD_STATUS_TDI_FILLED_MASK           0x00000100u
#define DLD_STATUS_TDI_FILLED_SHIFT          8u
#define DLD_STATUS_TDI_HUNG_MASK             0x00000200u
#define DLD_STATUS_TDI_HUNG_SHIFT            9u
#define DLD_STATUS_LDPC_TBL_BAD_MASK         0x00001C00u
#define DLD_STATUS_LDPC_TBL_BAD_SHIFT        10u
#define DLD_STATUS_UNIT_IDLE_MASK            0x03FF0000u
#define DLD_STATUS_UNIT_IDLE_SHIFT           16u

#define DLD_RX_MODE_CARRIER_MASK             0x00000001u
#define DLD_RX_MODE_CARRIER_SHIFT            0u
#define DLD_RX_MODE_HDR_MODE_MASK            0x0000000Cu
#define DLD_RX_MODE_HDR_MODE_SHIFT           2u
#define DLD_RX_MODE_QAM_MASK                 0x00000070u
#define DLD_RX_MODE_QAM_SHIFT                4u
#define DLD_RX_MODE_RATE_MASK                0x00000300u
#define DLD_RX_MODE_RATE_SHIFT               8u
#define DLD_RX_MODE_TDI_M_MASK               0x03FF0000u
#define DLD_RX_MODE_TDI_M_SHIFT              16u

#define DLD_FE_AGC_AGC_TARGET_MASK           0x00000FFFu
#define DLD_FE_AGC_AGC_TARGET_SHIFT          0u
#define DLD_FE_AGC_AGC_SHIFT_MASK            0x0000F000u
#define DLD_FE_AGC_AGC_SHIFT_SHIFT           12u

#define DLD_FE_RRC_RRC_TAPS_MASK             0x000000FFu
#define DLD_FE_RRC_RRC_TAPS_SHIFT            0u

#define DLD_ACQ_SEARCH_SEARCH_THRESH_MASK    0x0000FFFFu
#define DLD_ACQ_SEARCH_SEARCH_THRESH_SHIFT   0u
#define DLD_ACQ_SEARCH_CONFIRM_FRAMES_MASK   0x000F0000u
#define DLD_ACQ_SEARCH_CONFIRM_FRAMES_SHIFT  16u
#define DLD_ACQ_SEARCH_LOSS_FRAMES_MASK      0x00F00000u
#define DLD_ACQ_SEARCH_LOSS_FRAMES_SHIFT     20u
#define DLD_ACQ_SEARCH_MEDIUM_AVG_FRAMES_MASK 0x0F000000u
#define DLD_ACQ_SEARCH_MEDIUM_AVG_FRAMES_SHIFT 24u
#define DLD_ACQ_SEARCH_RELOCK_FRAMES_MASK    0xF0000000u
#define DLD_ACQ_SEARCH_RELOCK_FRAMES_SHIFT   28u

#define DLD_ACQ_CARRIER_KP_SHIFT_MASK        0x0000000Fu
#define DLD_ACQ_CARRIER_KP_SHIFT_SHIFT       0u
#define DLD_ACQ_CARRIER_KI_SHIFT_MASK        0x000000F0u
#define DLD_ACQ_CARRIER_KI_SHIFT_SHIFT       4u

#define DLD_ACQ_TIMING_KP_SHIFT_MASK         0x0000000Fu
#define DLD_ACQ_TIMING_KP_SHIFT_SHIFT        0u
#define DLD_ACQ_TIMING_KI_SHIFT_MASK         0x000000F0u
#define DLD_ACQ_TIMING_KI_SHIFT_SHIFT        4u

#define DLD_CHEST_THRESH_FACTOR_MASK         0x000000FFu
#define DLD_CHEST_THRESH_FACTOR_SHIFT        0u
#define DLD_CHEST_IIR_SHIFT_MASK             0x00000F00u
#define DLD_CHEST_IIR_SHIFT_SHIFT            8u
#define DLD_CHEST_TRACK_ENABLE_MASK          0x00001000u
#define DLD_CHEST_TRACK_ENABLE_SHIFT         12u

#define DLD_EQ_SI_THRESH_MASK                0x0000FFFFu
#define DLD_EQ_SI_THRESH_SHIFT               0u
#define DLD_EQ_SI_M_CONFIRM_MASK             0x00030000u
#define DLD_EQ_SI_M_CONFIRM_SHIFT            16u

#define DLD_TDI_BASE_DRAM_BASE_MASK          0xFFFFF000u
#define DLD_TDI_BASE_DRAM_BASE_SHIFT         12u

#define DLD_TDI_ERR_TIMEOUT_MASK             0x0000FFFFu
#define DLD_TDI_ERR_TIMEOUT_SHIFT            0u
#define DLD_TDI_ERR_WR_RETRIES_MASK          0x000F0000u
#define DLD_TDI_ERR_WR_RETRIES_SHIFT         16u
#define DLD_TDI_ERR_RD_RETRIES_MASK          0x00F00000u
#define DLD_TDI_ERR_RD_RETRIES_SHIFT         20u

#define DLD_DEMAP_PHASE_FAIL_COUNT_MASK      0x0000000Fu
#define DLD_DEMAP_PHASE_FAIL_COUNT_SHIFT     0u

#define DLD_LDPC_MAX_ITERS_MASK              0x0000003Fu
#define DLD_LDPC_MAX_ITERS_SHIFT             0u
#define DLD_LDPC_OFFSET_MASK                 0x00000300u
#define DLD_LDPC_OFFSET_SHIFT                8u
#define DLD_LDPC_RT_ABORT_MASK               0x00001000u
#define DLD_LDPC_RT_ABORT_SHIFT              12u
#define DLD_LDPC_RT_BUDGET_MASK              0x00FF0000u
#define DLD_LDPC_RT_BUDGET_SHIFT             16u

#define DLD_OUTER_BCH_T_MASK                 0x00000003u
#define DLD_OUTER_BCH_T_SHIFT                0u
#define DLD_OUTER_SYNC_FLYWHEEL_MASK         0x00000070u
#define DLD_OUTER_SYNC_FLYWHEEL_SHIFT        4u
#define DLD_OUTER_TS_CONFIRM_MASK            0x00000700u
#define DLD_OUTER_TS_CONFIRM_SHIFT           8u

#define DLD_SNR_SNR_DB_MASK                  0x0000FFFFu
#define DLD_SNR_SNR_DB_SHIFT                 0u
#define DLD_SNR_TAPS_MASK                    0x00FF0000u
#define DLD_SNR_TAPS_SHIFT                   16u

#define DLD_NOISE_NOISE_VAR_MASK             0x0000FFFFu
#define DLD_NOISE_NOISE_VAR_SHIFT            0u

#define DLD_MER_MER_DB_MASK                  0x0000FFFFu
#define DLD_MER_MER_DB_SHIFT                 0u

#define DLD_AGC_GAIN_GAIN_MASK               0x00000FFFu
#define DLD_AGC_GAIN_GAIN_SHIFT              0u

#define DLD_LDPC_ITER_ITERS_MASK             0x0000003Fu
#define DLD_LDPC_ITER_ITERS_SHIFT            0u

/* ========================================================================== */
/* Interrupt causes, bit positions in IRQ_STATUS and IRQ_ENABLE               */
/* ========================================================================== */
#define DLD_IRQ_FIFO_OVF                     0u
#define DLD_IRQ_SAMPLE_GAP                   1u
#define DLD_IRQ_RING_OVR                     2u
#define DLD_IRQ_FRAME_LOST                   3u
#define DLD_IRQ_SYNC_LOST                    4u
#define DLD_IRQ_SYNC_FOUND                   5u
#define DLD_IRQ_TAP_OVF                      6u
#define DLD_IRQ_SI_FAIL                      7u
#define DLD_IRQ_AXI_WR_ERR                   8u
#define DLD_IRQ_AXI_RD_ERR                   9u
#define DLD_IRQ_AXI_TIMEOUT                  10u
#define DLD_IRQ_TDI_RESTART                  11u
#define DLD_IRQ_MODEQ_OVF                    12u
#define DLD_IRQ_CW_DROP                      13u
#define DLD_IRQ_PHASE_SWITCH                 14u
#define DLD_IRQ_CW_FAIL                      15u
#define DLD_IRQ_RT_ABORT                     16u
#define DLD_IRQ_BCH_FAIL                     17u
#define DLD_IRQ_PKT_ERR                      18u
#define DLD_IRQ_PKT_DISCARD                  19u
#define DLD_IRQ_TS_DROP                      20u
#define DLD_IRQ_TS_SYNC_LOST                 21u
#define DLD_IRQ_LOCK_CHANGE                  22u
#define DLD_IRQ_TDI_HUNG                     23u
#define DLD_IRQ_LDPC_TBL                     24u
#define DLD_IRQ_ALL_MASK                     0x01FFFFFFu

/* ========================================================================== */
/* Fixed values                                                               */
/* ========================================================================== */
#define DLD_ID_VALUE                         0x444C4430u
#define DLD_VERSION                          0x0100u

#endif
