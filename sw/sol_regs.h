/* Solingen-TDMR register map */

#ifndef SOL_REGS_H
#define SOL_REGS_H

#include <stdint.h>

/* Status and control */
#define SOL_ID                  0x000u
#define SOL_CONFIG              0x004u
#define SOL_SECTOR_MAX          0x008u
#define SOL_ARM                 0x010u
#define SOL_IRQ_STATUS          0x020u
#define SOL_IRQ_ENABLE          0x024u
#define SOL_SECTORS             0x030u
#define SOL_OVERRUNS            0x034u
#define SOL_VERDICTS            0x038u
#define SOL_STAT_DROPS          0x03Cu
#define SOL_STAT_LEVEL          0x040u
#define SOL_STAT_INFO           0x044u
#define SOL_STAT_ERASURES       0x048u
#define SOL_STAT_SKEW           0x04Cu
#define SOL_STAT_ERR            0x050u
#define SOL_STAT_SIG            0x054u

/* Shadow set, shared part */
#define SOL_FE_GAIN             0x100u
#define SOL_FE_BASELINE         0x104u
#define SOL_FE_ASYM             0x108u
#define SOL_FE_TA               0x10Cu
#define SOL_ITR_STEP            0x120u
#define SOL_ITR_NOMINAL         0x124u
#define SOL_ITR_LOOP            0x128u
#define SOL_ITR_PREAMBLE        0x12Cu
#define SOL_ITR_SOURCE          0x130u
#define SOL_SYNC_PATTERN        0x140u
#define SOL_SYNC_THRESHOLD      0x144u
#define SOL_SYNC_WINDOW         0x148u
#define SOL_SYNC_SKEW_CLEAR     0x14Cu
#define SOL_SYNC_SKEW           0x150u
#define SOL_SYNC_SKEW_VALID     0x154u
#define SOL_DET_SECTOR          0x160u
#define SOL_DET_LLR             0x164u
#define SOL_DET_PASSES          0x168u

/* Shadow set, per track */
#define SOL_TRACK(t)            (0x400u + 0x200u * (uint32_t)(t))
#define SOL_EQ_TAP(t, r, k)     (SOL_TRACK(t) + 0x40u * (uint32_t)(r) + 4u * (uint32_t)(k))
#define SOL_EQ_TARGET(t, m)     (SOL_TRACK(t) + 0x100u + 4u * (uint32_t)(m))
#define SOL_EQ_CTRL(t)          (SOL_TRACK(t) + 0x120u)
#define SOL_EQ_READERS(t)       (SOL_TRACK(t) + 0x124u)
#define SOL_EQ_TARGET_LAST(t, m) (SOL_TRACK(t) + 0x110u + 4u * (uint32_t)(m))
#define SOL_ITI_TAP(t, n, k)    (SOL_TRACK(t) + 0x140u + 0x20u * (uint32_t)(n) + 4u * (uint32_t)(k))
#define SOL_ITI_CTRL(t)         (SOL_TRACK(t) + 0x180u)

/* Read back a field and place a value in one */
#define SOL_GET(reg, field)     (((reg) & field##_MASK) >> field##_SHIFT)
#define SOL_PUT(field, value)   (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

/* ID */
#define SOL_ID_VALUE                    0x534F0100u
#define SOL_ID_MINOR_SHIFT              0
#define SOL_ID_MINOR_MASK               0x000000FFu
#define SOL_ID_MAJOR_SHIFT              8
#define SOL_ID_MAJOR_MASK               0x0000FF00u
#define SOL_ID_CODE_SHIFT               16
#define SOL_ID_CODE_MASK                0xFFFF0000u

/* CONFIG */
#define SOL_CONFIG_READERS_SHIFT        0
#define SOL_CONFIG_READERS_MASK         0x0000000Fu
#define SOL_CONFIG_TRACKS_SHIFT         4
#define SOL_CONFIG_TRACKS_MASK          0x000000F0u
#define SOL_CONFIG_ISI_MEM_SHIFT        8
#define SOL_CONFIG_ISI_MEM_MASK         0x00000F00u
#define SOL_CONFIG_WINDOWS_SHIFT        12
#define SOL_CONFIG_WINDOWS_MASK         0x0000F000u
#define SOL_CONFIG_LLR_W_SHIFT          16
#define SOL_CONFIG_LLR_W_MASK           0x000F0000u

/* ARM */
#define SOL_ARM_ARM_SHIFT               0
#define SOL_ARM_ARM_MASK                0x00000001u
#define SOL_ARM_BANK_SHIFT              8
#define SOL_ARM_BANK_MASK               0x00000100u

/* IRQ_STATUS and IRQ_ENABLE */
#define SOL_IRQ_DONE                    0x00000001u
#define SOL_IRQ_STAT                    0x00000002u
#define SOL_IRQ_OVERRUN                 0x00000004u
#define SOL_IRQ_SYNC_FAIL               0x00000008u
#define SOL_IRQ_ABORT                   0x00000010u
#define SOL_IRQ_CUT                     0x00000020u
#define SOL_IRQ_MISMATCH                0x00000040u
#define SOL_IRQ_ALL                     0x0000007Fu

/* STAT_LEVEL */
#define SOL_STAT_LEVEL_LEVEL_SHIFT      0
#define SOL_STAT_LEVEL_LEVEL_MASK       0x00000007u
#define SOL_STAT_DEPTH                  4u

/* STAT_INFO */
#define SOL_STAT_INFO_TAG_SHIFT         0
#define SOL_STAT_INFO_TAG_MASK          0x000000FFu
#define SOL_STAT_INFO_FLAGS_SHIFT       8
#define SOL_STAT_INFO_FLAGS_MASK        0x0000FF00u
#define SOL_STAT_INFO_PASSES_SHIFT      16
#define SOL_STAT_INFO_PASSES_MASK       0x000F0000u

/* Flags in STAT_INFO */
#define SOL_STAT_FLAG_CUT               0x01u
#define SOL_STAT_FLAG_ABORTED           0x02u
#define SOL_STAT_FLAG_SYNC_FAIL         0x04u
#define SOL_STAT_FLAG_OVERRUN           0x08u
#define SOL_STAT_FLAG_MISSING           0x10u
#define SOL_STAT_FLAG_SKEW_FIX          0x20u
#define SOL_STAT_FLAG_NO_ESTIMATE       0x40u

/* STAT_ERASURES */
#define SOL_STAT_ERASURES_COUNT_SHIFT   0
#define SOL_STAT_ERASURES_COUNT_MASK    0x0000FFFFu

/* STAT_SKEW, signed byte per reader */
#define SOL_STAT_SKEW_SHIFT(r)          (8u * (uint32_t)(r))
#define SOL_STAT_SKEW_OF(reg, r)        ((int8_t)(((reg) >> SOL_STAT_SKEW_SHIFT(r)) & 0xFFu))

/* FE_GAIN */
#define SOL_FE_GAIN_GAIN_SHIFT          0
#define SOL_FE_GAIN_GAIN_MASK           0x00000FFFu
#define SOL_FE_GAIN_SHIFT_SHIFT         16
#define SOL_FE_GAIN_SHIFT_MASK          0x000F0000u
#define SOL_FE_GAIN_FREEZE_SHIFT        24
#define SOL_FE_GAIN_FREEZE_MASK         0x01000000u

/* FE_BASELINE */
#define SOL_FE_BASELINE_BASELINE_SHIFT  0
#define SOL_FE_BASELINE_BASELINE_MASK   0x000000FFu
#define SOL_FE_BASELINE_SHIFT_SHIFT     16
#define SOL_FE_BASELINE_SHIFT_MASK      0x000F0000u
#define SOL_FE_BASELINE_FREEZE_SHIFT    24
#define SOL_FE_BASELINE_FREEZE_MASK     0x01000000u

/* FE_ASYM */
#define SOL_FE_ASYM_ASYM_SHIFT          0
#define SOL_FE_ASYM_ASYM_MASK           0x000000FFu
#define SOL_FE_ASYM_PREAMBLE_LEVEL_SHIFT 16
#define SOL_FE_ASYM_PREAMBLE_LEVEL_MASK 0x00FF0000u

/* FE_TA */
#define SOL_FE_TA_THRESHOLD_SHIFT       0
#define SOL_FE_TA_THRESHOLD_MASK        0x000003FFu
#define SOL_FE_TA_HANGOVER_SHIFT        16
#define SOL_FE_TA_HANGOVER_MASK         0x03FF0000u
#define SOL_FE_TA_ENABLE_SHIFT          31
#define SOL_FE_TA_ENABLE_MASK           0x80000000u

/* ITR_STEP */
#define SOL_ITR_STEP_STEP_SHIFT         0
#define SOL_ITR_STEP_STEP_MASK          0x0003FFFFu

/* ITR_NOMINAL */
#define SOL_ITR_NOMINAL_H_SHIFT(i)      (8u * (uint32_t)(i))
#define SOL_ITR_NOMINAL_H_MASK(i)       (0xFFu << SOL_ITR_NOMINAL_H_SHIFT(i))

/* ITR_LOOP */
#define SOL_ITR_LOOP_KP_SHIFT_SHIFT     0
#define SOL_ITR_LOOP_KP_SHIFT_MASK      0x0000000Fu
#define SOL_ITR_LOOP_KI_SHIFT_SHIFT     8
#define SOL_ITR_LOOP_KI_SHIFT_MASK      0x00000F00u
#define SOL_ITR_LOOP_FREEZE_SHIFT       16
#define SOL_ITR_LOOP_FREEZE_MASK        0x00010000u
#define SOL_ITR_LOOP_ACQ_ENABLE_SHIFT   24
#define SOL_ITR_LOOP_ACQ_ENABLE_MASK    0x01000000u

/* ITR_PREAMBLE and ITR_SOURCE */
#define SOL_ITR_PREAMBLE_KP_SHIFT_SHIFT 0
#define SOL_ITR_PREAMBLE_KP_SHIFT_MASK  0x0000000Fu
#define SOL_ITR_PREAMBLE_KI_SHIFT_SHIFT 8
#define SOL_ITR_PREAMBLE_KI_SHIFT_MASK  0x00000F00u
#define SOL_ITR_SOURCE_SHIFT(r)         (2u * (uint32_t)(r))
#define SOL_ITR_SOURCE_MASK(r)          (0x3u << SOL_ITR_SOURCE_SHIFT(r))

/* SYNC_PATTERN, SYNC_THRESHOLD and SYNC_WINDOW */
#define SOL_SYNC_PATTERN_PATTERN_SHIFT  0
#define SOL_SYNC_PATTERN_PATTERN_MASK   0x0000FFFFu
#define SOL_SYNC_THRESHOLD_VALUE_SHIFT  0
#define SOL_SYNC_THRESHOLD_VALUE_MASK   0x00000003u
#define SOL_SYNC_WINDOW_OPEN_SHIFT      0
#define SOL_SYNC_WINDOW_OPEN_MASK       0x000003FFu
#define SOL_SYNC_WINDOW_WINDOW_SHIFT    16
#define SOL_SYNC_WINDOW_WINDOW_MASK     0x03FF0000u
#define SOL_SYNC_SKEW_CLEAR_CLEAR_MASK  0x00000001u

/* SYNC_SKEW, signed byte per reader, and SYNC_SKEW_VALID, one bit per reader */
#define SOL_SYNC_SKEW_SHIFT(r)          (8u * (uint32_t)(r))
#define SOL_SYNC_SKEW_MASK(r)           (0xFFu << SOL_SYNC_SKEW_SHIFT(r))
#define SOL_SYNC_SKEW_OF(reg, r)        ((int8_t)(((reg) >> SOL_SYNC_SKEW_SHIFT(r)) & 0xFFu))
#define SOL_SYNC_SKEW_VALID_MASK(r)     (1u << (uint32_t)(r))

/* DET_SECTOR, DET_LLR and DET_PASSES */
#define SOL_DET_SECTOR_BITS_SHIFT       0
#define SOL_DET_SECTOR_BITS_MASK        0x0000FFFFu
#define SOL_DET_LLR_SCALE_SHIFT         0
#define SOL_DET_LLR_SCALE_MASK          0x000000FFu
#define SOL_DET_PASSES_OTF_SHIFT        0
#define SOL_DET_PASSES_OTF_MASK         0x0000000Fu
#define SOL_DET_PASSES_RETRY_SHIFT      8
#define SOL_DET_PASSES_RETRY_MASK       0x00000F00u
#define SOL_DET_PASSES_ROUND_SHIFT      16
#define SOL_DET_PASSES_ROUND_MASK       0x000F0000u
#define SOL_DET_PASSES_RETRY_EN_SHIFT   24
#define SOL_DET_PASSES_RETRY_EN_MASK    0x01000000u

/* EQ_TAP, EQ_TARGET and EQ_CTRL */
#define SOL_EQ_TAP_VALUE_SHIFT          0
#define SOL_EQ_TAP_VALUE_MASK           0x000003FFu
#define SOL_EQ_TARGET_VALUE_SHIFT       0
#define SOL_EQ_TARGET_VALUE_MASK        0x000000FFu
#define SOL_EQ_CTRL_TAP_SHIFT_SHIFT     0
#define SOL_EQ_CTRL_TAP_SHIFT_MASK      0x0000000Fu
#define SOL_EQ_CTRL_TARGET_SHIFT_SHIFT  8
#define SOL_EQ_CTRL_TARGET_SHIFT_MASK   0x00000F00u
#define SOL_EQ_CTRL_TAP_FREEZE_SHIFT    16
#define SOL_EQ_CTRL_TAP_FREEZE_MASK     0x00010000u
#define SOL_EQ_CTRL_TARGET_FREEZE_SHIFT 17
#define SOL_EQ_CTRL_TARGET_FREEZE_MASK  0x00020000u

/* ITI_TAP and ITI_CTRL */
#define SOL_ITI_TAP_VALUE_SHIFT         0
#define SOL_ITI_TAP_VALUE_MASK          0x000000FFu
#define SOL_ITI_CTRL_SHIFT_SHIFT        0
#define SOL_ITI_CTRL_SHIFT_MASK         0x0000000Fu
#define SOL_ITI_CTRL_FREEZE_SHIFT       16
#define SOL_ITI_CTRL_FREEZE_MASK        0x00010000u
#define SOL_ITI_CTRL_LOAD_SHIFT         24
#define SOL_ITI_CTRL_LOAD_MASK          0x01000000u

#endif
