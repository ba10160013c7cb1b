/* Gustavia-ROC register map */

#ifndef GR_REGS_H
#define GR_REGS_H

/* Register addresses */
#define GR_REG_CHIP_ID          0x00u
#define GR_REG_BUILD_INFO       0x01u
#define GR_REG_CTRL             0x02u
#define GR_REG_SOFT_RESET       0x03u
#define GR_REG_LATENCY          0x04u
#define GR_REG_WINDOW           0x05u
#define GR_REG_DEPTH            0x06u
#define GR_REG_TRIG_CTRL        0x07u
#define GR_REG_BC0_OFFSET       0x08u
#define GR_REG_RATE_WINDOW      0x0Au
#define GR_REG_RATE_LIMIT       0x0Cu
#define GR_REG_AQ_HIGH_WATER    0x0Eu
#define GR_REG_UPLINK_GAP       0x0Fu
#define GR_REG_CH_MASK          0x10u
#define GR_REG_AUTOMASK         0x18u
#define GR_REG_RESOLUTION       0x20u
#define GR_REG_RAMP_RESET       0x21u
#define GR_REG_RAMP_SETTLE      0x22u
#define GR_REG_PED_CTRL         0x23u
#define GR_REG_TRUNC_LIMIT      0x24u
#define GR_REG_DERAND_HW        0x26u
#define GR_REG_FE_SETTLE        0x28u
#define GR_REG_ADC_SETTLE       0x2Au
#define GR_REG_HOLD_LIMIT       0x2Cu
#define GR_REG_TP_CTRL          0x2Eu
#define GR_REG_IND_ADDR         0x30u
#define GR_REG_IND_DATA         0x32u
#define GR_REG_IND_CMD          0x3Au
#define GR_REG_IND_STATUS       0x3Bu
#define GR_REG_FINE_CTRL        0x3Cu
#define GR_REG_GAIN_CTRL        0x3Eu
#define GR_REG_BCID             0x40u
#define GR_REG_EVENT_COUNT      0x42u
#define GR_REG_ORBIT            0x45u
#define GR_REG_STATUS           0x47u
#define GR_REG_FREE_COLUMNS     0x48u
#define GR_REG_AQ_LEVEL         0x49u
#define GR_REG_TRAIN_PHASE      0x4Au
#define GR_REG_CNT_FCMD_SEC     0x50u
#define GR_REG_CNT_FCMD_DED     0x52u
#define GR_REG_CNT_BLIND        0x54u
#define GR_REG_CNT_OVERFLOW     0x56u
#define GR_REG_CNT_VETO         0x58u
#define GR_REG_CNT_AUTOMASK     0x5Au
#define GR_REG_CNT_CONV_TIMEOUT 0x5Cu
#define GR_REG_CNT_CONV_STUCK   0x5Eu
#define GR_REG_CNT_TRUNCATED    0x60u
#define GR_REG_CNT_WRONG_PHASE  0x62u
#define GR_REG_CNT_SRESET_LOST  0x64u
#define GR_REG_CNT_FRAMES       0x66u
#define GR_REG_CNT_PED_STALE    0x6Au
#define GR_REG_CNT_DROPPED_HITS 0x6Cu
#define GR_REG_CNT_TP_LOST      0x6Eu
#define GR_REG_CNT_TP_MISSING   0x70u
#define GR_REG_CNT_FINE_BAD_TAPS  0x72u
#define GR_REG_CNT_FINE_NO_STAMP  0x74u
#define GR_REG_CNT_FINE_NO_BUNCH  0x76u
#define GR_REG_CNT_FINE_LOCK_LOSS 0x78u
#define GR_REG_CNT_GAIN_LOW     0x7Au
#define GR_REG_CNT_SEU_REG      0x7Cu
#define GR_REG_CNT_SEU_SHADOW   0x7Eu
#define GR_REG_CNT_SHADOW_ERR   0x80u
#define GR_REG_CNT_REG_CRC_ERR  0x82u
#define GR_REG_CNT_TAB_CRC_ERR  0x84u
#define GR_REG_CRC_CTRL         0x86u
#define GR_REG_CRC_STATUS       0x87u
#define GR_REG_REG_CRC          0x88u
#define GR_REG_REG_CRC_REF      0x8Cu
#define GR_REG_REG_CRC_PASSES   0x90u
#define GR_REG_TAB_CRC_PASSES   0x91u
#define GR_REG_TAB_CRC          0x94u
#define GR_REG_TAB_CRC_REF      0x98u

/* Field bit positions */
#define GR_BIT_PED_W                16u
#define GR_BIT_CTRL_RUN             0u
#define GR_BIT_CTRL_CAL_EN          1u
#define GR_BIT_CTRL_PWR_FORCE       2u
#define GR_BIT_SOFT_RESET_BX        0u
#define GR_BIT_SOFT_RESET_CORE      1u
#define GR_BIT_TRIG_EXT_EN          0u
#define GR_BIT_TRIG_VALID_EN        1u
#define GR_BIT_TRIG_AUTOMASK_EN     2u
#define GR_BIT_PED_SUB_LOW          0u
#define GR_BIT_PED_SUB_HIGH         1u
#define GR_BIT_PED_SUP_LOW          2u
#define GR_BIT_PED_SUP_HIGH         3u
#define GR_BIT_IND_CMD_READ         0u
#define GR_BIT_IND_CMD_WRITE        1u
#define GR_BIT_IND_STATUS_BUSY      0u
#define GR_BIT_IND_STATUS_NOT_READY 1u
#define GR_BIT_IND_STATUS_ERROR     2u
#define GR_BIT_STATUS_RUNNING       0u
#define GR_BIT_STATUS_BUSY          1u
#define GR_BIT_STATUS_SRESET        2u
#define GR_BIT_STATUS_CORE_RESET    3u
#define GR_BIT_STATUS_TRAIN_PHASE   4u
#define GR_BIT_STATUS_FINE_LOCK     5u
#define GR_BIT_TP_CTRL_ENABLE       0u
#define GR_BIT_TP_CTRL_LATENCY      8u
#define GR_BIT_FINE_CTRL_TIME_SRC   0u

/* Trigger-primitive latency in bunches, bits 13:8 of TP_CTRL, clamped to 38 to 63 */
#define GR_TP_CTRL_LATENCY_MASK 0x3F00u
#define GR_TP_LATENCY_MIN       38u
#define GR_TP_LATENCY_MAX       63u

/* I2C target address: base bits above chip-ID straps 3:0 */
#define GR_I2C_ADDR(chip_id) (0x50u | ((chip_id) & 0x0Fu))

/* Indirect targets */
#define GR_IND_PED_TABLE     0u
#define GR_IND_CORE_COUNTERS 1u
#define GR_IND_STATISTICS    2u
#define GR_IND_TP_SETTINGS   3u

/* Indirect target 3, continuous build only */
#define GR_TP_IND_CHANNEL(ch)   ((ch) & 0x3Fu)
#define GR_TP_IND_THR(cell)     (64u + ((cell) & 0x3u))
#define GR_TP_OFFSET_MASK       0x00FFu
#define GR_TP_CELL_SHIFT        8u
#define GR_TP_CELL_MASK         0x0300u
#define GR_BIT_TP_EN            10u
#define GR_TP_THR_MASK          0x3FFFu

/* Trigger-primitive link word */
#define GR_TP_IDLE_WORD         0x8FFFFFFFu
#define GR_BIT_TP_WORD_ERROR    31u
#define GR_TP_WORD_BCID_SHIFT   28u
#define GR_TP_WORD_BCID_MASK    0x70000000u
#define GR_TP_WORD_SUM_W        7u

/* Fine time stamps, continuous build only: FINE_CTRL.TIME_SRC 0 Wilkinson, 1 interpolator */
#define GR_TIME_SRC_WILK        0u
#define GR_TIME_SRC_FINE        1u
#define GR_FINE_STAMP_MIN       (-32)
#define GR_FINE_STAMP_MAX       339
#define GR_FINE_NO_STAMP        0x800u

/* Frame fields of the fine time stamps */
#define GR_BIT_HEADER0_TIME_SRC 27u
#define GR_HEADER0_RES_MASK     0x07000000u
#define GR_BIT_FLAG_NO_STAMP    19u

/* Gain selection: GAIN_CTRL bits 1:0 mode, bits 15:4 switch level at 12-bit weight */
#define GR_GAIN_MODE_EXTERNAL   0u
#define GR_GAIN_MODE_AUTO       1u
#define GR_GAIN_MODE_HIGH       2u
#define GR_GAIN_MODE_LOW        3u
#define GR_GAIN_CTRL_MODE_MASK  0x0003u
#define GR_GAIN_CTRL_SWITCH_SHIFT 4u
#define GR_GAIN_CTRL_SWITCH_MASK 0xFFF0u
#define GR_GAIN_CTRL_RESET      0xF000u
#define GR_GAIN_CTRL(mode, level) \
  ((((level) & 0xFFFu) << GR_GAIN_CTRL_SWITCH_SHIFT) | ((mode) & GR_GAIN_CTRL_MODE_MASK))

/* Gain mode in the column word of the frame and in the chain's time and charge words */
#define GR_COLUMN_WORD_MODE_SHIFT 26u
#define GR_COLUMN_WORD_MODE_MASK  0x0C000000u
#define GR_CHAIN_DATA_MODE_SHIFT  14u
#define GR_CHAIN_DATA_MODE_MASK   0xC000u

/* Statistics status: aborted by a gain-mode change */
#define GR_BIT_STAT_ABORT_MODE  9u

/* Readback signatures: zlib CRC-32 of the register and table images */
#define GR_BIT_CRC_CTRL_REG_CHECK   0u
#define GR_BIT_CRC_CTRL_TAB_CHECK   1u
#define GR_BIT_CRC_STATUS_REG_ERR   0u
#define GR_BIT_CRC_STATUS_TAB_ERR   1u
#define GR_BIT_CRC_STATUS_SHADOW_ERR 2u
#define GR_SIG_REG_IMAGE_BYTES  40u
#define GR_SIG_TAB_IMAGE_BYTES_CONT 1160u
#define GR_SIG_TAB_IMAGE_BYTES_TRAIN 576u

#endif
