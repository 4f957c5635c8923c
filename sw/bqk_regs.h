#ifndef BQK_REGS_H
#define BQK_REGS_H

#include <stdint.h>

/* Register offsets */
#define BQK_ID                   0x000u
#define BQK_BUILD                0x004u
#define BQK_CTRL                 0x008u
#define BQK_CMD                  0x00Cu
#define BQK_STATUS               0x010u
#define BQK_IRQ_STATUS           0x014u
#define BQK_IRQ_ENABLE           0x018u
#define BQK_AGC_CTRL             0x100u
#define BQK_AGC_GAIN_SET         0x104u
#define BQK_DARK_LEVEL           0x108u
#define BQK_LOG_FLOOR            0x10Cu
#define BQK_CARRIER_CTRL         0x110u
#define BQK_CARRIER_SET          0x114u
#define BQK_NCO_FREQ             0x118u
#define BQK_FFE_CTRL             0x120u
#define BQK_LMS_CTRL             0x130u
#define BQK_LMS_MSE_ENTER        0x134u
#define BQK_LMS_MSE_EXIT         0x138u
#define BQK_GUARD_CTRL           0x13Cu
#define BQK_CPR_CTRL             0x140u
#define BQK_DEMAP_CTRL           0x144u
#define BQK_MSE_CTRL             0x148u
#define BQK_LMS_POWER_WINDOW     0x14Cu
#define BQK_LMS_K16              0x150u
#define BQK_LMS_K64              0x154u
#define BQK_LMS_CM64             0x158u
#define BQK_LMS_MSE64            0x15Cu
#define BQK_CDC_CTRL             0x160u  /* CDC builds only */
#define BQK_KERNEL_CTRL          0x170u  /* VOLTERRA builds only */
#define BQK_TAP_INDEX            0x200u
#define BQK_TAP_WDATA            0x204u
#define BQK_SNAP_INDEX           0x210u
#define BQK_SNAP_DATA            0x214u
#define BQK_CDC_INDEX            0x230u  /* CDC builds only */
#define BQK_CDC_DATA             0x234u  /* CDC builds only */
#define BQK_KERNEL_INDEX         0x240u  /* VOLTERRA builds only */
#define BQK_KERNEL_DATA          0x244u  /* VOLTERRA builds only */
#define BQK_CLIP_COUNT           0x300u
#define BQK_FLOOR_COUNT          0x304u
#define BQK_LOST_VALID_COUNT     0x308u
#define BQK_DROP_COUNT           0x30Cu
#define BQK_SLIP_COUNT           0x310u
#define BQK_MODE_CHANGE_COUNT    0x314u
#define BQK_AGC_GAIN             0x380u
#define BQK_CARRIER_EST          0x384u
#define BQK_MSE                  0x388u
#define BQK_SNR_DB               0x38Cu
#define BQK_CPR_PHASE            0x390u
#define BQK_LMS_Z2               0x394u
#define BQK_LMS_Z4               0x398u

/* Reset values */
#define BQK_ID_VALUE             0x42514B10u
#define BQK_AGC_CTRL_RESET       0x00000090u
#define BQK_AGC_GAIN_SET_RESET   0x00000100u
#define BQK_LOG_FLOOR_RESET      0x00000001u
#define BQK_CARRIER_CTRL_RESET   0x00000070u
#define BQK_LMS_CTRL_RESET       0x0000000Au
#define BQK_LMS_MSE_ENTER_RESET  0x00001456u
#define BQK_LMS_MSE_EXIT_RESET   0x00002000u
#define BQK_GUARD_CTRL_RESET     0x00200040u
#define BQK_CPR_CTRL_RESET       0x00000A04u
#define BQK_MSE_CTRL_RESET       0x00000006u
#define BQK_LMS_POWER_WINDOW_RESET 0x00008028u
#define BQK_LMS_K16_RESET        0x01920188u
#define BQK_LMS_K64_RESET        0x017A016Bu
#define BQK_LMS_CM64_RESET       0x0000016Cu
#define BQK_LMS_MSE64_RESET      0x20001456u
#define BQK_CDC_CTRL_RESET       0x00000000u
#define BQK_KERNEL_CTRL_RESET    0x00010008u
#define BQK_AGC_GAIN_RESET       0x00000100u
#define BQK_MSE_RESET            0x0000FFFFu

/* Field access */
#define BQK_FIELD_GET(value, name) \
  (((uint32_t)(value) & name##_MASK) >> name##_SHIFT)
#define BQK_FIELD_SET(name, field) \
  (((uint32_t)(field) << name##_SHIFT) & name##_MASK)

/* BUILD */
#define BQK_BUILD_LANES_SHIFT    0u
#define BQK_BUILD_LANES_MASK     0x0000FFFFu
#define BQK_BUILD_LOW_CSPR_SHIFT 16u
#define BQK_BUILD_LOW_CSPR_MASK  0x00010000u
#define BQK_BUILD_CDC_SHIFT      17u
#define BQK_BUILD_CDC_MASK       0x00020000u
#define BQK_BUILD_VOLTERRA_SHIFT 18u
#define BQK_BUILD_VOLTERRA_MASK  0x00040000u

/* CTRL */
#define BQK_CTRL_SOFT_RST_SHIFT  0u
#define BQK_CTRL_SOFT_RST_MASK   0x00000001u

/* CMD */
#define BQK_CMD_APPLY_SHIFT           0u
#define BQK_CMD_APPLY_MASK            0x00000001u
#define BQK_CMD_SNAPSHOT_SHIFT        1u
#define BQK_CMD_SNAPSHOT_MASK         0x00000002u
#define BQK_CMD_CLEAR_COUNTERS_SHIFT  2u
#define BQK_CMD_CLEAR_COUNTERS_MASK   0x00000004u

/* STATUS */
#define BQK_STATUS_APPLY_BUSY_SHIFT   0u
#define BQK_STATUS_APPLY_BUSY_MASK    0x00000001u
#define BQK_STATUS_SNAP_BUSY_SHIFT    1u
#define BQK_STATUS_SNAP_BUSY_MASK     0x00000002u
#define BQK_STATUS_DD_MODE_SHIFT      2u
#define BQK_STATUS_DD_MODE_MASK       0x00000004u
#define BQK_STATUS_SOFT_RST_SHIFT     3u
#define BQK_STATUS_SOFT_RST_MASK      0x00000008u
#define BQK_STATUS_ACTIVE_BANK_SHIFT  4u
#define BQK_STATUS_ACTIVE_BANK_MASK   0x00000010u
#define BQK_STATUS_CDC_BANK_SHIFT     5u
#define BQK_STATUS_CDC_BANK_MASK      0x00000020u
#define BQK_STATUS_MODE_HOLD_SHIFT    6u
#define BQK_STATUS_MODE_HOLD_MASK     0x00000040u
#define BQK_STATUS_CM_STAGE_SHIFT     7u
#define BQK_STATUS_CM_STAGE_MASK      0x00000080u
#define BQK_STATUS_KERNEL_SAT_SHIFT   8u  /* VOLTERRA builds only, sticky */
#define BQK_STATUS_KERNEL_SAT_MASK    0x00000100u

/* IRQ_STATUS and IRQ_ENABLE */
#define BQK_IRQ_LOST_VALID_SHIFT      0u
#define BQK_IRQ_LOST_VALID_MASK       0x00000001u
#define BQK_IRQ_DROP_SHIFT            1u
#define BQK_IRQ_DROP_MASK             0x00000002u
#define BQK_IRQ_SLIP_SHIFT            2u
#define BQK_IRQ_SLIP_MASK             0x00000004u
#define BQK_IRQ_SNAP_DONE_SHIFT       3u
#define BQK_IRQ_SNAP_DONE_MASK        0x00000008u
#define BQK_IRQ_TAP_SAT_SHIFT         4u
#define BQK_IRQ_TAP_SAT_MASK          0x00000010u
#define BQK_IRQ_MODE_CHANGE_SHIFT     5u
#define BQK_IRQ_MODE_CHANGE_MASK      0x00000020u
#define BQK_IRQ_APPLY_IGNORED_SHIFT   6u
#define BQK_IRQ_APPLY_IGNORED_MASK    0x00000040u
#define BQK_IRQ_CDC_SAT_SHIFT         7u  /* CDC builds only */
#define BQK_IRQ_CDC_SAT_MASK          0x00000080u
#define BQK_IRQ_KERNEL_SAT_SHIFT      8u  /* VOLTERRA builds only */
#define BQK_IRQ_KERNEL_SAT_MASK       0x00000100u
#define BQK_IRQ_ALL_MASK              0x000001FFu  /* bit 7 reads 0 without CDC, bit 8 without VOLTERRA */

/* AGC_CTRL and CARRIER_CTRL share one layout */
#define BQK_LOOP_FREEZE_SHIFT         0u
#define BQK_LOOP_FREEZE_MASK          0x00000001u
#define BQK_LOOP_OVERRIDE_SHIFT       1u
#define BQK_LOOP_OVERRIDE_MASK        0x00000002u
#define BQK_LOOP_SHIFT_SHIFT          4u
#define BQK_LOOP_SHIFT_MASK           0x000000F0u
#define BQK_AGC_LOOP_SHIFT_MIN        3u  /* smaller writes are stored as 3 */
#define BQK_CARRIER_LOOP_SHIFT_MIN    2u  /* smaller writes are stored as 2 */

/* NCO_FREQ, signed, turns per ADC sample times 2^32 in both builds */
#define BQK_NCO_FREQ_SHIFT            0u
#define BQK_NCO_FREQ_MASK             0xFFFFFFFFu

/* AGC_GAIN_SET and AGC_GAIN, unsigned 4.8 */
#define BQK_AGC_GAIN_SHIFT            0u
#define BQK_AGC_GAIN_MASK             0x00000FFFu

/* DARK_LEVEL */
#define BQK_DARK_LEVEL_SHIFT          0u
#define BQK_DARK_LEVEL_MASK           0x000000FFu

/* LOG_FLOOR, 1 to 2047 */
#define BQK_LOG_FLOOR_SHIFT           0u
#define BQK_LOG_FLOOR_MASK            0x00000FFFu
#define BQK_LOG_FLOOR_MIN             1u
#define BQK_LOG_FLOOR_MAX             2047u

/* CARRIER_SET and CARRIER_EST, signed 3.7 */
#define BQK_CARRIER_LEVEL_SHIFT       0u
#define BQK_CARRIER_LEVEL_MASK        0x000003FFu

/* FFE_CTRL */
#define BQK_FFE_CTRL_BANK_SEL_SHIFT   0u
#define BQK_FFE_CTRL_BANK_SEL_MASK    0x00000001u

/* LMS_CTRL */
#define BQK_LMS_CTRL_STEP_K_SHIFT     0u
#define BQK_LMS_CTRL_STEP_K_MASK      0x0000001Fu
#define BQK_LMS_CTRL_FREEZE_SHIFT     8u
#define BQK_LMS_CTRL_FREEZE_MASK      0x00000100u
#define BQK_LMS_CTRL_FORCE_MODE_SHIFT 9u
#define BQK_LMS_CTRL_FORCE_MODE_MASK  0x00000600u
#define BQK_LMS_CTRL_GUARD_EN_SHIFT   12u
#define BQK_LMS_CTRL_GUARD_EN_MASK    0x00001000u
#define BQK_LMS_CTRL_LEAK_SHIFT_SHIFT 16u
#define BQK_LMS_CTRL_LEAK_SHIFT_MASK  0x001F0000u
#define BQK_LMS_STEP_K_MIN            6u
#define BQK_LMS_STEP_K_MAX            16u
#define BQK_LMS_FORCE_AUTO            0u
#define BQK_LMS_FORCE_RD              1u
#define BQK_LMS_FORCE_DD              2u

/* LMS_MSE_ENTER, LMS_MSE_EXIT and MSE */
#define BQK_MSE_VALUE_SHIFT           0u
#define BQK_MSE_VALUE_MASK            0x0000FFFFu

/* LMS_POWER_WINDOW, unsigned 2.6 multiples of the mean symbol power */
#define BQK_LMS_POWER_WINDOW_LOW_SHIFT  0u
#define BQK_LMS_POWER_WINDOW_LOW_MASK   0x000000FFu
#define BQK_LMS_POWER_WINDOW_HIGH_SHIFT 8u
#define BQK_LMS_POWER_WINDOW_HIGH_MASK  0x0000FF00u

/* LMS_K16 and LMS_K64, thresholds of K, unsigned 2.8 (0x100 is 1.0) */
#define BQK_LMS_K_ENTER_SHIFT         0u
#define BQK_LMS_K_ENTER_MASK          0x000003FFu
#define BQK_LMS_K_EXIT_SHIFT          16u
#define BQK_LMS_K_EXIT_MASK           0x03FF0000u

/* LMS_CM64, K threshold between the 64-QAM RD stages, unsigned 2.8 */
#define BQK_LMS_CM64_STAGE_SHIFT      0u
#define BQK_LMS_CM64_STAGE_MASK       0x000003FFu

/* LMS_MSE64, MSE thresholds of 64-QAM blocks */
#define BQK_LMS_MSE64_ENTER_SHIFT     0u
#define BQK_LMS_MSE64_ENTER_MASK      0x0000FFFFu
#define BQK_LMS_MSE64_EXIT_SHIFT      16u
#define BQK_LMS_MSE64_EXIT_MASK       0xFFFF0000u

/* LMS_Z2 and LMS_Z4, running means, formats in the LMS notes */
#define BQK_LMS_Z2_SHIFT              0u
#define BQK_LMS_Z2_MASK               0x00FFFFFFu
#define BQK_LMS_Z4_SHIFT              0u
#define BQK_LMS_Z4_MASK               0xFFFFFFFFu

/* GUARD_CTRL */
#define BQK_GUARD_CTRL_THRESH_SHIFT   0u
#define BQK_GUARD_CTRL_THRESH_MASK    0x000000FFu
#define BQK_GUARD_CTRL_HOLDOFF_SHIFT  16u
#define BQK_GUARD_CTRL_HOLDOFF_MASK   0x00FF0000u
#define BQK_GUARD_THRESH_MIN          48u

/* CPR_CTRL */
#define BQK_CPR_CTRL_KP_SHIFT_SHIFT   0u
#define BQK_CPR_CTRL_KP_SHIFT_MASK    0x0000000Fu
#define BQK_CPR_CTRL_KI_SHIFT_SHIFT   8u
#define BQK_CPR_CTRL_KI_SHIFT_MASK    0x00001F00u
#define BQK_CPR_KP_SHIFT_MIN          3u  /* smaller writes are stored as 3 */
#define BQK_CPR_KI_SHIFT_MIN          8u  /* KI_SHIFT is raised to the larger */
#define BQK_CPR_KI_ABOVE_KP           4u  /* of 8 and KP_SHIFT + 4 */

/* DEMAP_CTRL */
#define BQK_DEMAP_CTRL_QAM64_SHIFT    0u
#define BQK_DEMAP_CTRL_QAM64_MASK     0x00000001u
#define BQK_DEMAP_CTRL_ROTATION_SHIFT 8u
#define BQK_DEMAP_CTRL_ROTATION_MASK  0x00000300u

/* MSE_CTRL */
#define BQK_MSE_CTRL_AVG_SHIFT_SHIFT  0u
#define BQK_MSE_CTRL_AVG_SHIFT_MASK   0x0000000Fu

/* TAP_INDEX, and INDEX of SNAP_INDEX */
#define BQK_TAP_INDEX_INDEX_SHIFT     0u
#define BQK_TAP_INDEX_INDEX_MASK      0x0000001Fu
#define BQK_TAP_INDEX_BANK_SHIFT      8u
#define BQK_TAP_INDEX_BANK_MASK       0x00000100u
#define BQK_FFE_TAPS                  25u
#define BQK_TAP_INDEX_P               25u

/* TAP_WDATA and SNAP_DATA, signed 6.10 (0x0400 is 1.0) */
#define BQK_TAP_I_SHIFT               0u
#define BQK_TAP_I_MASK                0x0000FFFFu
#define BQK_TAP_Q_SHIFT               16u
#define BQK_TAP_Q_MASK                0xFFFF0000u
#define BQK_TAP_P_SHIFT               0u
#define BQK_TAP_P_MASK                0x00000001u

/* CDC_CTRL */
#define BQK_CDC_CTRL_BANK_SEL_SHIFT   0u
#define BQK_CDC_CTRL_BANK_SEL_MASK    0x00000001u

/* CDC_INDEX, INDEX from 0 to CDC_N - 1 */
#define BQK_CDC_INDEX_INDEX_SHIFT     0u
#define BQK_CDC_INDEX_INDEX_MASK      0x000000FFu
#define BQK_CDC_INDEX_BANK_SHIFT      8u
#define BQK_CDC_INDEX_BANK_MASK       0x00000100u

/* CDC_DATA, signed 2.10 (0x400 is 1.0) */
#define BQK_CDC_DATA_I_SHIFT          0u
#define BQK_CDC_DATA_I_MASK           0x00000FFFu
#define BQK_CDC_DATA_Q_SHIFT          16u
#define BQK_CDC_DATA_Q_MASK           0x0FFF0000u
#define BQK_CDC_COEF_ONE              0x400u
#define BQK_CDC_OVERLAP               48u  /* CDC_N is the power of two at or above LANES + 48 */

/* KERNEL_CTRL */
#define BQK_KERNEL_CTRL_STEP_SHIFT    0u
#define BQK_KERNEL_CTRL_STEP_MASK     0x0000001Fu
#define BQK_KERNEL_CTRL_FREEZE_SHIFT  8u
#define BQK_KERNEL_CTRL_FREEZE_MASK   0x00000100u
#define BQK_KERNEL_CTRL_ENABLE_SHIFT  16u
#define BQK_KERNEL_CTRL_ENABLE_MASK   0x00010000u

/* KERNEL_INDEX, INDEX 0 to 14 a coefficient in term order, 15 the kernel phase */
#define BQK_KERNEL_INDEX_INDEX_SHIFT  0u
#define BQK_KERNEL_INDEX_INDEX_MASK   0x0000000Fu
#define BQK_KERNEL_INDEX_BANK_SHIFT   8u
#define BQK_KERNEL_INDEX_BANK_MASK    0x00000100u
#define BQK_KERNEL_TERMS              15u
#define BQK_KERNEL_INDEX_PSI          15u

/* KERNEL_DATA, coefficient signed 6.10 (0x0400 is 1.0), or the kernel phase in 2^-32 turn */
#define BQK_KERNEL_DATA_I_SHIFT       0u
#define BQK_KERNEL_DATA_I_MASK        0x0000FFFFu
#define BQK_KERNEL_DATA_Q_SHIFT       16u
#define BQK_KERNEL_DATA_Q_MASK        0xFFFF0000u

/* SNAP_INDEX of the kernel snapshot, coefficient n at 32 + n, the kernel phase at 47 */
#define BQK_SNAP_INDEX_KERNEL         32u
#define BQK_SNAP_INDEX_PSI            47u

/* SNR_DB, signed 8.8 */
#define BQK_SNR_DB_SHIFT              0u
#define BQK_SNR_DB_MASK               0x0000FFFFu

/* CPR_PHASE, fraction of a turn */
#define BQK_CPR_PHASE_SHIFT           0u
#define BQK_CPR_PHASE_MASK            0x00000FFFu

#endif
