#ifndef WRC_REGS_H
#define WRC_REGS_H

/* byte addresses on the APB port; field masks are already shifted */

/* global control and settings */
#define WRC_ID                              0x000u
#define WRC_ID_RESET                        0x57524303u
#define WRC_ID_DEVICE_SHIFT                 8
#define WRC_ID_DEVICE_MASK                  0xffffff00u
#define WRC_ID_VERSION_SHIFT                0
#define WRC_ID_VERSION_MASK                 0x000000ffu

#define WRC_SCRATCH                         0x004u
#define WRC_SCRATCH_RESET                   0x00000000u
#define WRC_SCRATCH_VALUE_SHIFT             0
#define WRC_SCRATCH_VALUE_MASK              0xffffffffu

#define WRC_CTRL                            0x008u
#define WRC_CTRL_RESET                      0x00000000u
#define WRC_CTRL_WB_FE_SHIFT                0
#define WRC_CTRL_WB_FE_MASK                 0x00000001u
#define WRC_CTRL_WB_TR_SHIFT                1
#define WRC_CTRL_WB_TR_MASK                 0x00000002u
#define WRC_CTRL_WB_EQ_SHIFT                2
#define WRC_CTRL_WB_EQ_MASK                 0x00000004u
#define WRC_CTRL_WB_NS_SHIFT                3
#define WRC_CTRL_WB_NS_MASK                 0x00000008u

#define WRC_ZONE_UPDATE                     0x00cu
#define WRC_ZONE_UPDATE_RESET               0x00000000u
#define WRC_ZONE_UPDATE_PENDING_SHIFT       0
#define WRC_ZONE_UPDATE_PENDING_MASK        0x0000000fu

#define WRC_ZONE_GEN                        0x010u
#define WRC_ZONE_GEN_RESET                  0x00000000u
#define WRC_ZONE_GEN_GEN_SHIFT(z)           (8 * (z))
#define WRC_ZONE_GEN_GEN_MASK(z)            (0xffu << (8 * (z)))

#define WRC_FE_CTRL                         0x020u
#define WRC_FE_CTRL_RESET                   0x00000014u
#define WRC_FE_CTRL_PRE_WORDS_SHIFT         0
#define WRC_FE_CTRL_PRE_WORDS_MASK          0x000000ffu
#define WRC_FE_CTRL_DC_FREEZE_SHIFT         8
#define WRC_FE_CTRL_DC_FREEZE_MASK          0x00000100u
#define WRC_FE_CTRL_AGC_FREEZE_SHIFT        9
#define WRC_FE_CTRL_AGC_FREEZE_MASK         0x00000200u

#define WRC_AL_SKIP                         0x024u
#define WRC_AL_SKIP_RESET                   0x00000040u
#define WRC_AL_SKIP_SKIP_SHIFT              0
#define WRC_AL_SKIP_SKIP_MASK               0x000000ffu

#define WRC_FR_PRIMARY_MARK                 0x040u
#define WRC_FR_PRIMARY_MARK_RESET           0xa3c59e0fu
#define WRC_FR_PRIMARY_MARK_MARK_SHIFT      0
#define WRC_FR_PRIMARY_MARK_MARK_MASK       0xffffffffu

#define WRC_FR_ALTERNATE_MARK               0x044u
#define WRC_FR_ALTERNATE_MARK_RESET         0x4d2bf1c6u
#define WRC_FR_ALTERNATE_MARK_MARK_SHIFT    0
#define WRC_FR_ALTERNATE_MARK_MARK_MASK     0xffffffffu

#define WRC_FR_THRESHOLD                    0x048u
#define WRC_FR_THRESHOLD_RESET              0x00000303u
#define WRC_FR_THRESHOLD_PRIMARY_SHIFT      0
#define WRC_FR_THRESHOLD_PRIMARY_MASK       0x0000003fu
#define WRC_FR_THRESHOLD_ALTERNATE_SHIFT    8
#define WRC_FR_THRESHOLD_ALTERNATE_MASK     0x00003f00u

#define WRC_FR_SEARCH_WINDOW                0x04cu
#define WRC_FR_SEARCH_WINDOW_RESET          0x000000a0u
#define WRC_FR_SEARCH_WINDOW_WINDOW_SHIFT   0
#define WRC_FR_SEARCH_WINDOW_WINDOW_MASK    0x00000fffu

#define WRC_FR_CODEWORD_LENGTH              0x050u
#define WRC_FR_CODEWORD_LENGTH_RESET        0x00009000u
#define WRC_FR_CODEWORD_LENGTH_LENGTH_SHIFT 0
#define WRC_FR_CODEWORD_LENGTH_LENGTH_MASK  0x0000ffffu

#define WRC_TR_CTRL                         0x030u
#define WRC_TR_CTRL_RESET                   0x00000051u
#define WRC_TR_CTRL_ZPS_SKIP_SHIFT          0
#define WRC_TR_CTRL_ZPS_SKIP_MASK           0x00000003u
#define WRC_TR_CTRL_FIT_EN_SHIFT            4
#define WRC_TR_CTRL_FIT_EN_MASK             0x00000010u
#define WRC_TR_CTRL_TRK_EN_SHIFT            6
#define WRC_TR_CTRL_TRK_EN_MASK             0x00000040u

#define WRC_TR_ACQ                          0x034u
#define WRC_TR_ACQ_RESET                    0x0000045eu
#define WRC_TR_ACQ_BITS_SHIFT               0
#define WRC_TR_ACQ_BITS_MASK                0x000000ffu
#define WRC_TR_ACQ_GEAR_SHIFT               8
#define WRC_TR_ACQ_GEAR_MASK                0x00001f00u
#define WRC_TR_ACQ_COMP_SHIFT               16
#define WRC_TR_ACQ_COMP_MASK                0x00070000u

#define WRC_TR_TRK_GEAR                     0x038u
#define WRC_TR_TRK_GEAR_RESET               0x00000200u
#define WRC_TR_TRK_GEAR_GEAR_SHIFT          0
#define WRC_TR_TRK_GEAR_GEAR_MASK           0x00000fffu

#define WRC_TR_FREQ_CLAMP                   0x060u
#define WRC_TR_FREQ_CLAMP_RESET             0x00000c4au
#define WRC_TR_FREQ_CLAMP_CLAMP_SHIFT       0
#define WRC_TR_FREQ_CLAMP_CLAMP_MASK        0x0000ffffu

#define WRC_EQ_CTRL                         0x070u
#define WRC_EQ_CTRL_RESET                   0x00000000u
#define WRC_EQ_CTRL_ADAPT_TAPS_SHIFT        0
#define WRC_EQ_CTRL_ADAPT_TAPS_MASK         0x00000001u
#define WRC_EQ_CTRL_ADAPT_TARGET_SHIFT      1
#define WRC_EQ_CTRL_ADAPT_TARGET_MASK       0x00000002u
#define WRC_EQ_CTRL_FREEZE_SHIFT            2
#define WRC_EQ_CTRL_FREEZE_MASK             0x00000004u

#define WRC_NS_CTRL                         0x080u
#define WRC_NS_CTRL_RESET                   0x04080000u
#define WRC_NS_CTRL_FREEZE_SHIFT            0
#define WRC_NS_CTRL_FREEZE_MASK             0x00000001u
#define WRC_NS_CTRL_VAR_SHIFT_SHIFT         16
#define WRC_NS_CTRL_VAR_SHIFT_MASK          0x000f0000u
#define WRC_NS_CTRL_SNR_MARGIN_SHIFT        24
#define WRC_NS_CTRL_SNR_MARGIN_MASK         0x0f000000u

#define WRC_TA_CTRL                         0x084u
#define WRC_TA_CTRL_RESET                   0x00401c00u
#define WRC_TA_CTRL_EN_SHIFT                0
#define WRC_TA_CTRL_EN_MASK                 0x00000001u
#define WRC_TA_CTRL_THRESHOLD_SHIFT         4
#define WRC_TA_CTRL_THRESHOLD_MASK          0x00001ff0u
#define WRC_TA_CTRL_HANGOVER_SHIFT          16
#define WRC_TA_CTRL_HANGOVER_MASK           0x03ff0000u

/* status, interrupts and counters */
#define WRC_IRQ_RAW                         0x100u
#define WRC_IRQ_RAW_RESET                   0x00000000u
#define WRC_IRQ_MASK                        0x104u
#define WRC_IRQ_MASK_RESET                  0x00000000u
#define WRC_IRQ_STATUS                      0x108u
#define WRC_IRQ_STATUS_RESET                0x00000000u

/* interrupt sources, the same bit in IRQ_RAW, IRQ_MASK and IRQ_STATUS */
#define WRC_IRQ_SECTOR                      0x00000001u
#define WRC_IRQ_SYNC_MISS                   0x00000002u
#define WRC_IRQ_ABORT                       0x00000004u
#define WRC_IRQ_ABORT_EARLY                 0x00000008u
#define WRC_IRQ_ALTERNATE                   0x00000010u
#define WRC_IRQ_AL_OVERFLOW                 0x00000020u
#define WRC_IRQ_LLR_OVERFLOW                0x00000040u
#define WRC_IRQ_LLR_DROP                    0x00000080u
#define WRC_IRQ_POOL_EXHAUSTED              0x00000100u
#define WRC_IRQ_ADC_GAP                     0x00000200u
#define WRC_IRQ_EQ_SATURATION               0x00000400u
#define WRC_IRQ_EXT_DROP                    0x00000800u
#define WRC_IRQ_EXT_LENGTH                  0x00001000u
#define WRC_IRQ_WB_OVERRUN                  0x00002000u
#define WRC_IRQ_SEQ_OVERRUN                 0x00004000u
#define WRC_IRQ_FREQ_SAT                    0x00008000u
#define WRC_IRQ_PHASE_SAT                   0x00010000u
#define WRC_IRQ_REPLAY_DONE                 0x00020000u
#define WRC_IRQ_SLOT_LOST                   0x00040000u
#define WRC_IRQ_NOT_REPLAYABLE              0x00080000u
#define WRC_IRQ_TA                          0x00100000u
#define WRC_IRQ_NS_DONE                     0x00200000u
#define WRC_IRQ_NS_DISCARD                  0x00400000u
#define WRC_IRQ_TR_FIT_CLAMP                0x00800000u
#define WRC_IRQ_TR_WB_CLAMP                 0x01000000u
#define WRC_IRQ_EQ_ADAPT_LIMIT              0x02000000u
#define WRC_IRQ_NS_WITHHELD                 0x04000000u
#define WRC_IRQ_ALL                         0x07ffffffu

#define WRC_LAST_RESULT                     0x10cu
#define WRC_LAST_RESULT_RESET               0x00000000u
#define WRC_LAST_RESULT_SEQ_SHIFT           0
#define WRC_LAST_RESULT_SEQ_MASK            0x00000007u
#define WRC_LAST_RESULT_CODE_SHIFT          4
#define WRC_LAST_RESULT_CODE_MASK           0x00000030u
#define WRC_LAST_RESULT_VALID_SHIFT         8
#define WRC_LAST_RESULT_VALID_MASK          0x00000100u

#define WRC_DROP_TAGS                       0x110u
#define WRC_DROP_TAGS_RESET                 0x00000000u
#define WRC_DROP_TAGS_LLR_TAG_SHIFT         0
#define WRC_DROP_TAGS_LLR_TAG_MASK          0x000000ffu
#define WRC_DROP_TAGS_POOL_TAG_SHIFT        8
#define WRC_DROP_TAGS_POOL_TAG_MASK         0x0000ff00u

#define WRC_COUNT_CLEAR                     0x114u
#define WRC_COUNT_CLEAR_RESET               0x00000000u
#define WRC_COUNT_CLEAR_SECTOR              0x00000001u
#define WRC_COUNT_CLEAR_SYNC_MISS           0x00000002u
#define WRC_COUNT_CLEAR_ABORT               0x00000004u
#define WRC_COUNT_CLEAR_LLR_OVERFLOW        0x00000008u
#define WRC_COUNT_CLEAR_AL_OVERFLOW         0x00000010u
#define WRC_COUNT_CLEAR_NS_WITHHELD         0x00000020u
#define WRC_COUNT_CLEAR_ALL                 0x0000003fu

#define WRC_SECTOR_COUNT                    0x120u
#define WRC_SECTOR_COUNT_RESET              0x00000000u
#define WRC_SYNC_MISS_COUNT                 0x124u
#define WRC_SYNC_MISS_COUNT_RESET           0x00000000u
#define WRC_ABORT_COUNT                     0x128u
#define WRC_ABORT_COUNT_RESET               0x00000000u
#define WRC_LLR_OVERFLOW_COUNT              0x12cu
#define WRC_LLR_OVERFLOW_COUNT_RESET        0x00000000u
#define WRC_AL_OVERFLOW_COUNT               0x130u
#define WRC_AL_OVERFLOW_COUNT_RESET         0x00000000u

/* replay: slot table, extrinsic tags and counters */
#define WRC_RP_SLOTS                        0x140u
#define WRC_RP_SLOTS_RESET                  0x00000000u
#define WRC_RP_SLOTS_STATE_SHIFT(s)         (8 * (s))
#define WRC_RP_SLOTS_STATE_MASK(s)          (0x3u << (8 * (s)))
#define WRC_RP_SLOTS_LOCKED_MASK(s)         (0x4u << (8 * (s)))
#define WRC_RP_SLOTS_RESERVED_MASK(s)       (0x8u << (8 * (s)))
#define WRC_RP_SLOTS_AGE_SHIFT(s)           (8 * (s) + 4)
#define WRC_RP_SLOTS_AGE_MASK(s)            (0x30u << (8 * (s)))
#define WRC_RP_STATE_FREE                   0u
#define WRC_RP_STATE_WRITING                1u
#define WRC_RP_STATE_READY                  2u
#define WRC_RP_STATE_NOT_REPLAYABLE         3u
#define WRC_RP_SLOTS_COUNT                  3

#define WRC_RP_SLOT_TAGS                    0x144u
#define WRC_RP_SLOT_TAGS_RESET              0x00000000u
#define WRC_RP_SLOT_TAGS_TAG_SHIFT(s)       (8 * (s))
#define WRC_RP_SLOT_TAGS_TAG_MASK(s)        (0xffu << (8 * (s)))

#define WRC_RP_EXT_TAGS                     0x148u
#define WRC_RP_EXT_TAGS_RESET               0x00000000u
#define WRC_RP_EXT_TAGS_DROP_TAG_SHIFT      0
#define WRC_RP_EXT_TAGS_DROP_TAG_MASK       0x000000ffu
#define WRC_RP_EXT_TAGS_LENGTH_TAG_SHIFT    8
#define WRC_RP_EXT_TAGS_LENGTH_TAG_MASK     0x0000ff00u
#define WRC_RP_EXT_TAGS_REPLAY_TAG_SHIFT    16
#define WRC_RP_EXT_TAGS_REPLAY_TAG_MASK     0x00ff0000u

#define WRC_RP_COUNT_CLEAR                  0x14cu
#define WRC_RP_COUNT_CLEAR_RESET            0x00000000u
#define WRC_RP_COUNT_CLEAR_REPLAY_SHIFT     0
#define WRC_RP_COUNT_CLEAR_REPLAY_MASK      0x00000001u
#define WRC_RP_COUNT_CLEAR_EXT_DROP_SHIFT   1
#define WRC_RP_COUNT_CLEAR_EXT_DROP_MASK    0x00000002u
#define WRC_RP_COUNT_CLEAR_EXT_LENGTH_SHIFT 2
#define WRC_RP_COUNT_CLEAR_EXT_LENGTH_MASK  0x00000004u
#define WRC_RP_COUNT_CLEAR_NOT_REPLAYABLE_SHIFT 3
#define WRC_RP_COUNT_CLEAR_NOT_REPLAYABLE_MASK 0x00000008u
#define WRC_RP_COUNT_CLEAR_ALL              0x0000000fu

#define WRC_RP_REPLAY_COUNT                 0x150u
#define WRC_RP_REPLAY_COUNT_RESET           0x00000000u
#define WRC_RP_EXT_DROP_COUNT               0x154u
#define WRC_RP_EXT_DROP_COUNT_RESET         0x00000000u
#define WRC_RP_EXT_LENGTH_COUNT             0x158u
#define WRC_RP_EXT_LENGTH_COUNT_RESET       0x00000000u
#define WRC_RP_NOT_REPLAYABLE_COUNT         0x15cu
#define WRC_RP_NOT_REPLAYABLE_COUNT_RESET   0x00000000u

#define WRC_NS_SNR                          0x160u
#define WRC_NS_SNR_RESET                    0x00000000u
#define WRC_NS_SNR_SNR_SHIFT                0
#define WRC_NS_SNR_SNR_MASK                 0x0000ffffu
#define WRC_NS_SNR_SEQ_SHIFT                16
#define WRC_NS_SNR_SEQ_MASK                 0x00070000u
#define WRC_NS_SNR_ZONE_SHIFT               20
#define WRC_NS_SNR_ZONE_MASK                0x00300000u
#define WRC_NS_SNR_VALID_SHIFT              24
#define WRC_NS_SNR_VALID_MASK               0x01000000u
#define WRC_NS_SNR_WITHHELD_SHIFT           25
#define WRC_NS_SNR_WITHHELD_MASK            0x02000000u

#define WRC_NS_BITS                         0x164u
#define WRC_NS_BITS_RESET                   0x00000000u
#define WRC_NS_BITS_BITS_SHIFT              0
#define WRC_NS_BITS_BITS_MASK               0x0001ffffu

#define WRC_TA_COUNT                        0x168u
#define WRC_TA_COUNT_RESET                  0x00000000u

/* one sticky bit a zone, write 1 to clear */
#define WRC_NS_WITHHELD                     0x16cu
#define WRC_NS_WITHHELD_RESET               0x00000000u
#define WRC_NS_WITHHELD_ZONE_SHIFT          0
#define WRC_NS_WITHHELD_ZONE_MASK           0x0000000fu

#define WRC_NS_WITHHELD_COUNT0              0x170u
#define WRC_NS_WITHHELD_COUNT0_RESET        0x00000000u
#define WRC_NS_WITHHELD_COUNT1              0x174u
#define WRC_NS_WITHHELD_COUNT1_RESET        0x00000000u
#define WRC_NS_WITHHELD_COUNT2              0x178u
#define WRC_NS_WITHHELD_COUNT2_RESET        0x00000000u
#define WRC_NS_WITHHELD_COUNT3              0x17cu
#define WRC_NS_WITHHELD_COUNT3_RESET        0x00000000u
#define WRC_NS_WITHHELD_COUNT(z)            (0x170u + 4u * (z))

#define WRC_NS_MSE0                        0x180u
#define WRC_NS_MSE0_RESET                  0x00000000u
#define WRC_NS_MSE0_MSE_SHIFT              0
#define WRC_NS_MSE0_MSE_MASK               0x00ffffffu

#define WRC_NS_MSE1                        0x184u
#define WRC_NS_MSE1_RESET                  0x00000000u
#define WRC_NS_MSE1_MSE_SHIFT              0
#define WRC_NS_MSE1_MSE_MASK               0x00ffffffu

#define WRC_NS_MSE2                        0x188u
#define WRC_NS_MSE2_RESET                  0x00000000u
#define WRC_NS_MSE2_MSE_SHIFT              0
#define WRC_NS_MSE2_MSE_MASK               0x00ffffffu

#define WRC_NS_MSE3                        0x18cu
#define WRC_NS_MSE3_RESET                  0x00000000u
#define WRC_NS_MSE3_MSE_SHIFT              0
#define WRC_NS_MSE3_MSE_MASK               0x00ffffffu

#define WRC_NS_MSE4                        0x190u
#define WRC_NS_MSE4_RESET                  0x00000000u
#define WRC_NS_MSE4_MSE_SHIFT              0
#define WRC_NS_MSE4_MSE_MASK               0x00ffffffu

#define WRC_NS_MSE5                        0x194u
#define WRC_NS_MSE5_RESET                  0x00000000u
#define WRC_NS_MSE5_MSE_SHIFT              0
#define WRC_NS_MSE5_MSE_MASK               0x00ffffffu

#define WRC_NS_MSE6                        0x198u
#define WRC_NS_MSE6_RESET                  0x00000000u
#define WRC_NS_MSE6_MSE_SHIFT              0
#define WRC_NS_MSE6_MSE_MASK               0x00ffffffu

#define WRC_NS_MSE7                        0x19cu
#define WRC_NS_MSE7_RESET                  0x00000000u
#define WRC_NS_MSE7_MSE_SHIFT              0
#define WRC_NS_MSE7_MSE_MASK               0x00ffffffu
#define WRC_NS_MSE(c)                       (0x180u + 4u * (c))

#define WRC_TR_LAST_FIT                     0x1c0u
#define WRC_TR_LAST_FIT_RESET               0x00000000u
#define WRC_TR_LAST_FIT_FREQ_SHIFT          0
#define WRC_TR_LAST_FIT_FREQ_MASK           0x0000ffffu
#define WRC_TR_LAST_FIT_VALID_SHIFT         31
#define WRC_TR_LAST_FIT_VALID_MASK          0x80000000u

#define WRC_NS_RECORDS                      0x1c4u
#define WRC_NS_RECORDS_RESET                0x00000000u
#define WRC_NS_RECORDS_ZONE0_SHIFT          0
#define WRC_NS_RECORDS_ZONE0_MASK           0x000000ffu
#define WRC_NS_RECORDS_ZONE1_SHIFT          8
#define WRC_NS_RECORDS_ZONE1_MASK           0x0000ff00u
#define WRC_NS_RECORDS_ZONE2_SHIFT          16
#define WRC_NS_RECORDS_ZONE2_MASK           0x00ff0000u
#define WRC_NS_RECORDS_ZONE3_SHIFT          24
#define WRC_NS_RECORDS_ZONE3_MASK           0xff000000u

/* zone banks: staging is read/write, live is read-only */
#define WRC_ZONES                           4
#define WRC_STAGING(z)                      (0x400u + 0x100u * (z))
#define WRC_LIVE(z)                         (0x800u + 0x100u * (z))

/* register offsets inside a zone bank */
#define WRC_ZONE_VGA_INIT                   0x00u
#define WRC_ZONE_VGA_INIT_RESET             0x00000040u
#define WRC_ZONE_VGA_INIT_VGA_SHIFT         0
#define WRC_ZONE_VGA_INIT_VGA_MASK          0x0000007fu

#define WRC_ZONE_OFFSET_INIT                0x04u
#define WRC_ZONE_OFFSET_INIT_RESET          0x00000000u
#define WRC_ZONE_OFFSET_INIT_OFFSET_SHIFT   0
#define WRC_ZONE_OFFSET_INIT_OFFSET_MASK    0x0000007fu

#define WRC_ZONE_DC_FINE                    0x08u
#define WRC_ZONE_DC_FINE_RESET              0x00000000u
#define WRC_ZONE_DC_FINE_DC_SHIFT           0
#define WRC_ZONE_DC_FINE_DC_MASK            0x0000ffffu

#define WRC_ZONE_ASYM                       0x0cu
#define WRC_ZONE_ASYM_RESET                 0x00000000u
#define WRC_ZONE_ASYM_ASYM_SHIFT            0
#define WRC_ZONE_ASYM_ASYM_MASK             0x000000ffu

#define WRC_ZONE_AGC_REF                    0x10u
#define WRC_ZONE_AGC_REF_RESET              0x00004000u
#define WRC_ZONE_AGC_REF_REF_SHIFT          0
#define WRC_ZONE_AGC_REF_REF_MASK           0x0000ffffu

#define WRC_ZONE_LOOP_SHIFT                 0x14u
#define WRC_ZONE_LOOP_SHIFT_RESET           0x0a0e0906u
#define WRC_ZONE_LOOP_SHIFT_DC_PRE_SHIFT    0
#define WRC_ZONE_LOOP_SHIFT_DC_PRE_MASK     0x0000001fu
#define WRC_ZONE_LOOP_SHIFT_DC_DD_SHIFT     8
#define WRC_ZONE_LOOP_SHIFT_DC_DD_MASK      0x00001f00u
#define WRC_ZONE_LOOP_SHIFT_AGC_PRE_SHIFT   16
#define WRC_ZONE_LOOP_SHIFT_AGC_PRE_MASK    0x001f0000u
#define WRC_ZONE_LOOP_SHIFT_AGC_DD_SHIFT    24
#define WRC_ZONE_LOOP_SHIFT_AGC_DD_MASK     0x1f000000u

#define WRC_ZONE_FREQ_INIT                  0x20u
#define WRC_ZONE_FREQ_INIT_RESET            0x00000000u
#define WRC_ZONE_FREQ_INIT_FREQ_SHIFT       0
#define WRC_ZONE_FREQ_INIT_FREQ_MASK        0x0000ffffu
#define WRC_ZONE_FREQ_INIT_LEARNED_SHIFT    16
#define WRC_ZONE_FREQ_INIT_LEARNED_MASK     0x00010000u

#define WRC_ZONE_ACQ_SHIFT                  0x24u
#define WRC_ZONE_ACQ_SHIFT_RESET            0x00000706u
#define WRC_ZONE_ACQ_SHIFT_KP1_SHIFT        0
#define WRC_ZONE_ACQ_SHIFT_KP1_MASK         0x0000001fu
#define WRC_ZONE_ACQ_SHIFT_KP2_SHIFT        8
#define WRC_ZONE_ACQ_SHIFT_KP2_MASK         0x00001f00u
#define WRC_ZONE_ACQ_SHIFT_KI1_SHIFT        16
#define WRC_ZONE_ACQ_SHIFT_KI1_MASK         0x001f0000u
#define WRC_ZONE_ACQ_SHIFT_KI2_SHIFT        24
#define WRC_ZONE_ACQ_SHIFT_KI2_MASK         0x1f000000u

/* tracking gains {m, s}: m in bits 8:5 and s in bits 4:0 of each field */
#define WRC_ZONE_TRK_KP                     0x28u
#define WRC_ZONE_TRK_KP_RESET               0x014d01edu
#define WRC_ZONE_TRK_KP_KP1_SHIFT           0
#define WRC_ZONE_TRK_KP_KP1_MASK            0x000001ffu
#define WRC_ZONE_TRK_KP_KP2_SHIFT           16
#define WRC_ZONE_TRK_KP_KP2_MASK            0x01ff0000u

#define WRC_ZONE_TRK_KI                     0x2cu
#define WRC_ZONE_TRK_KI_RESET               0x01540152u
#define WRC_ZONE_TRK_KI_KI1_SHIFT           0
#define WRC_ZONE_TRK_KI_KI1_MASK            0x000001ffu
#define WRC_ZONE_TRK_KI_KI2_SHIFT           16
#define WRC_ZONE_TRK_KI_KI2_MASK            0x01ff0000u

#define WRC_ZONE_FREQ_PROG                  0x30u
#define WRC_ZONE_FREQ_PROG_RESET            0x00000000u
#define WRC_ZONE_FREQ_PROG_PROG_SHIFT       0
#define WRC_ZONE_FREQ_PROG_PROG_MASK        0x0000ffffu

#define WRC_ZONE_TAPS                       16
#define WRC_ZONE_TAP(j)                     (0x40u + 4u * (j))
#define WRC_ZONE_TAP_RESET(j)               ((j) == 8 ? 0x00000400u : 0x00000000u)
#define WRC_ZONE_TAP_TAP_SHIFT              0
#define WRC_ZONE_TAP_TAP_MASK               0x00000fffu

#define WRC_ZONE_TARGET                     0x80u
#define WRC_ZONE_TARGET_RESET               0x00000040u
#define WRC_ZONE_TARGET_G1_SHIFT            0
#define WRC_ZONE_TARGET_G1_MASK             0x000000ffu
#define WRC_ZONE_TARGET_G2_SHIFT            8
#define WRC_ZONE_TARGET_G2_MASK             0x0000ff00u

#define WRC_ZONE_EQ_STEP                    0x84u
#define WRC_ZONE_EQ_STEP_RESET              0x00000d0eu
#define WRC_ZONE_EQ_STEP_TAP_SHIFT          0
#define WRC_ZONE_EQ_STEP_TAP_MASK           0x0000001fu
#define WRC_ZONE_EQ_STEP_TARGET_SHIFT       8
#define WRC_ZONE_EQ_STEP_TARGET_MASK        0x00001f00u

#define WRC_ZONE_PATTERNS                   8
#define WRC_ZONE_NP_PRED(c)                 (0xa0u + 4u * (c))
#define WRC_ZONE_NP_PRED_RESET              0x00000000u
#define WRC_ZONE_NP_PRED_P1_SHIFT           0
#define WRC_ZONE_NP_PRED_P1_MASK            0x000003ffu
#define WRC_ZONE_NP_PRED_P2_SHIFT           16
#define WRC_ZONE_NP_PRED_P2_MASK            0x03ff0000u

/* four variances a word: pattern c in word c / 4, byte c % 4 */
#define WRC_ZONE_NP_VAR(k)                  (0xc0u + 4u * (k))
#define WRC_ZONE_NP_VAR_RESET               0x38383838u
#define WRC_ZONE_NP_VAR_VAR_SHIFT(c)        (8 * ((c) % 4))
#define WRC_ZONE_NP_VAR_VAR_MASK(c)         (0x7fu << (8 * ((c) % 4)))

#define WRC_ZONE_NS_GEAR                    0xc8u
#define WRC_ZONE_NS_GEAR_RESET              0x000b0402u
#define WRC_ZONE_NS_GEAR_FINE_SHIFT         0
#define WRC_ZONE_NS_GEAR_FINE_MASK          0x00000007u
#define WRC_ZONE_NS_GEAR_COARSE_SHIFT       8
#define WRC_ZONE_NS_GEAR_COARSE_MASK        0x00000700u
#define WRC_ZONE_NS_GEAR_RECORDS_SHIFT      16
#define WRC_ZONE_NS_GEAR_RECORDS_MASK       0x00ff0000u

#endif
