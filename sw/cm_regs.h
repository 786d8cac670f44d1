#ifndef CM_REGS_H
#define CM_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define CM_ID               0x000u
#define CM_BUILD            0x004u
#define CM_CTRL             0x008u
#define CM_STATIC0          0x00Cu
#define CM_STATIC1          0x010u
#define CM_SHADOW0          0x014u
#define CM_SHADOW1          0x018u
#define CM_COMMIT           0x01Cu
#define CM_STATUS           0x020u
#define CM_IRQ_ENABLE       0x024u
#define CM_IRQ_STATUS       0x028u
#define CM_SHADOW2          0x02Cu
#define CM_POSITION         0x030u
#define CM_ABS_SLOT         0x034u
/* Alarms 0 to 15 count at 0x040, later alarms from 0x0A0 */
#define CM_ALARM_COUNT(i)   ((uint32_t)(i) < 16u ? 0x040u + 4u * (uint32_t)(i) \
                                                 : 0x0A0u + 4u * ((uint32_t)(i) - 16u))
#define CM_CAL_INDEX        0x080u
#define CM_CAL_DATA         0x084u
#define CM_RING_BASE        0x090u
#define CM_RING_SIZE        0x094u
#define CM_RING_WR_PTR      0x098u
#define CM_RING_RD_PTR      0x09Cu
#define CM_SUPERSEDED       0x0A4u
#define CM_SYMTAB(slot)     (0x100u + 4u * (uint32_t)(slot))

#define CM_ID_VALUE         0x434D0102u

/* BUILD */
#define CM_BUILD_N_ANT_MASK     0x000000FFu
#define CM_BUILD_N_ANT_SHIFT    0
#define CM_BUILD_N_BEAM_MASK    0x00001F00u
#define CM_BUILD_N_BEAM_SHIFT   8
#define CM_BUILD_TRX_EN         0x00010000u

/* CTRL */
#define CM_CTRL_ENABLE          0x00000001u
#define CM_CTRL_SOFT_RESET      0x00000002u

/* STATIC0, written only while CTRL_ENABLE is clear */
#define CM_STATIC0_N_PRB_MASK       0x000001FFu
#define CM_STATIC0_N_PRB_SHIFT      0
#define CM_STATIC0_ANT64            0x00001000u
#define CM_STATIC0_SCS30            0x00010000u
#define CM_STATIC0_DL_ADVANCE_MASK  0x0F000000u
#define CM_STATIC0_DL_ADVANCE_SHIFT 24

/* STATIC1, written only while CTRL_ENABLE is clear */
#define CM_STATIC1_PULSE_OFFSET_MASK  0x0000FFFFu
#define CM_STATIC1_PULSE_OFFSET_SHIFT 0
#define CM_STATIC1_PULSE_WINDOW_MASK  0x0FFF0000u
#define CM_STATIC1_PULSE_WINDOW_SHIFT 16

/* SHADOW0 */
#define CM_SHADOW0_N_BEAM_MASK      0x0000001Fu
#define CM_SHADOW0_N_BEAM_SHIFT     0
#define CM_SHADOW0_N_SUBBAND_MASK   0x00000700u
#define CM_SHADOW0_N_SUBBAND_SHIFT  8
#define CM_SHADOW0_SWEEPS_MASK      0x000F0000u
#define CM_SHADOW0_SWEEPS_SHIFT     16
#define CM_SHADOW0_K_FORGET_MASK    0x0F000000u
#define CM_SHADOW0_K_FORGET_SHIFT   24

/* SHADOW1 */
#define CM_SHADOW1_D_DELAY_MASK     0x00000007u
#define CM_SHADOW1_D_DELAY_SHIFT    0
#define CM_SHADOW1_OUT_SHIFT_MASK   0x00000700u
#define CM_SHADOW1_OUT_SHIFT_SHIFT  8
#define CM_SHADOW1_DL_SHIFT_MASK    0x00070000u
#define CM_SHADOW1_DL_SHIFT_SHIFT   16

/* SHADOW2 */
#define CM_SHADOW2_TRACK_EN           0x00000001u
#define CM_SHADOW2_RESTART            0x00000002u  /* cleared by the commit that carries it */
#define CM_SHADOW2_WARM_SWEEPS_MASK   0x00000030u
#define CM_SHADOW2_WARM_SWEEPS_SHIFT  4
#define CM_SHADOW2_REFRESH_MASK       0x0001FF00u
#define CM_SHADOW2_REFRESH_SHIFT      8
#define CM_SHADOW2_CAPTURE_THR_MASK   0xFF000000u  /* loss below CAPTURE_THR / 256 of the best energy */
#define CM_SHADOW2_CAPTURE_THR_SHIFT  24
#define CM_SHADOW2_RESET              0xDA010010u

/* COMMIT */
#define CM_COMMIT_REQUEST           0x00000001u

/* STATUS, IRQ_ENABLE, IRQ_STATUS bits and ALARM_COUNT indices */
#define CM_ALARM_TAG_ERROR      0
#define CM_ALARM_UNDERRUN       1
#define CM_ALARM_OVERRUN        2
#define CM_ALARM_SCHED_DROP     3
#define CM_ALARM_EGRESS_DROP    4
#define CM_ALARM_NO_BANK        5
#define CM_ALARM_DEADLINE       6
#define CM_ALARM_PULSE_EARLY    7
#define CM_ALARM_PULSE_LATE     8
#define CM_ALARM_PULSE_MISSING  9
#define CM_ALARM_REPORT_DROP    10
#define CM_ALARM_AXI_ERROR      11
#define CM_ALARM_DL_TAG_ERROR   12
#define CM_ALARM_DL_UNDERRUN    13
#define CM_ALARM_DL_SCHED_DROP  14
#define CM_ALARM_DL_EGRESS_DROP 15
#define CM_ALARM_TRACK_LOSS     16
#define CM_ALARM_COUNT_N        17
#define CM_ALARM_BIT(alarm)     (1u << (alarm))
#define CM_ALARM_ALL            0x0001FFFFu
#define CM_ALARM_COUNT_MASK     0x0000FFFFu
#define CM_SUPERSEDED_MASK      0x0000FFFFu

/* POSITION */
#define CM_POSITION_SLOT_MASK       0x0000001Fu
#define CM_POSITION_SLOT_SHIFT      0
#define CM_POSITION_SYMBOL_MASK     0x00000F00u
#define CM_POSITION_SYMBOL_SHIFT    8
#define CM_POSITION_FRAME_MASK      0x03FF0000u
#define CM_POSITION_FRAME_SHIFT     16
#define CM_POSITION_RUNNING         0x80000000u

/* ABS_SLOT */
#define CM_ABS_SLOT_UL_MASK         0x0000FFFFu
#define CM_ABS_SLOT_UL_SHIFT        0
#define CM_ABS_SLOT_DL_MASK         0xFFFF0000u
#define CM_ABS_SLOT_DL_SHIFT        16

/* CAL_INDEX and CAL_DATA */
#define CM_CAL_INDEX_ANTENNA_MASK   0x0000003Fu
#define CM_CAL_INDEX_ANTENNA_SHIFT  0
#define CM_CAL_INDEX_SUBBAND_MASK   0x00000300u
#define CM_CAL_INDEX_SUBBAND_SHIFT  8
#define CM_CAL_DATA_I_MASK          0x0000FFFFu
#define CM_CAL_DATA_I_SHIFT         0
#define CM_CAL_DATA_Q_MASK          0xFFFF0000u
#define CM_CAL_DATA_Q_SHIFT         16
#define CM_CAL_ONE                  0x00004000u  /* 1.0 in Q2.14, the reset value of every entry */

/* Report ring */
#define CM_RING_BASE_MASK           0xFFFFFE00u
#define CM_RING_PTR_MASK            0x0000FFFFu
#define CM_RING_SLOT_BYTES          512u

/* SYMTAB: two bits per symbol */
#define CM_SYMTAB_SHIFT(symbol)     (2u * (uint32_t)(symbol))
#define CM_SYMTAB_MASK(symbol)      (0x3u << CM_SYMTAB_SHIFT(symbol))
#define CM_SYM_IDLE                 0u
#define CM_SYM_UL_DATA              1u
#define CM_SYM_UL_SOUND             2u
#define CM_SYM_DL                   3u

/* Report header, first 64-bit word of a report slot */
#define CM_REPORT_ABS_SLOT(header)  ((uint32_t)((header) & 0xFFFFu))
#define CM_REPORT_SLOT(header)      ((uint32_t)(((header) >> 16) & 0x1Fu))
#define CM_REPORT_FRAME(header)     ((uint32_t)(((header) >> 22) & 0x3FFu))
#define CM_REPORT_SUBBAND(header)   ((uint32_t)(((header) >> 32) & 0x3u))
#define CM_REPORT_SWEEPS(header)    ((uint32_t)(((header) >> 36) & 0xFu))
#define CM_REPORT_EXPONENT(header)  ((int8_t)(((header) >> 40) & 0xFFu))
#define CM_REPORT_FLAGS(header)     ((uint32_t)(((header) >> 48) & 0xFFu))
#define CM_REPORT_FLAG_NO_ENERGY        0x01u
#define CM_REPORT_FLAG_AVG_REPLACED     0x02u
#define CM_REPORT_FLAG_POSITION_UNKNOWN 0x04u
#define CM_REPORT_FLAG_WARM             0x08u
#define CM_REPORT_FLAG_TRACK_LOSS       0x10u

#endif
