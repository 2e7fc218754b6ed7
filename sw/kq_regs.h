// =============================================================================
// kq_regs.h : Kembs-QCU registers, memory map and instruction encoding
// =============================================================================

#ifndef KQ_REGS_H
#define KQ_REGS_H

#include <stdint.h>

// =============================================================================
// Field access
// =============================================================================

#define KQ_FIELD_GET(field, value)   (((uint64_t)(value) & (field##_MASK)) >> (field##_SHIFT))
#define KQ_FIELD_PREP(field, value)  (((uint64_t)(value) << (field##_SHIFT)) & (field##_MASK))

// =============================================================================
// Sizes
// =============================================================================

#define KQ_NUM_CHANNELS     8u
#define KQ_NUM_FRAMES       4u
#define KQ_NUM_INPUTS       2u
#define KQ_NUM_TRIGGERS     4u
#define KQ_NUM_RESULT_BITS  32u
#define KQ_NUM_DISC_SETS    4u
#define KQ_NUM_CORRELATORS  8u
#define KQ_NUM_ERR_SOURCES  17u
#define KQ_NUM_IIR_COEFS    4u
#define KQ_NUM_FIR_TAPS     16u
#define KQ_LOG_DEPTH        16u

#define KQ_PROG_DEPTH       1024u
#define KQ_ENV_DEPTH        16384u
#define KQ_NUM_ENV_IDS      64u
#define KQ_WEIGHT_DEPTH     4096u

#define KQ_TIME_BITS        48u
#define KQ_TIME_MASK        UINT64_C(0x0000ffffffffffff)

// =============================================================================
// Timing constants, in clock cycles
// =============================================================================

#define KQ_L_OUT         19u
#define KQ_L_RESULT      10u
#define KQ_L_DELIVER     2u
#define KQ_L_ANN         3u
#define KQ_L_START       15u
#define KQ_L_SYNC        5u
#define KQ_L_BAR         7u
#define KQ_L_SWAP        9u
#define KQ_L_REG         3u
#define KQ_L_RESET       2u
#define KQ_L_DRAIN       84u
#define KQ_MIN_RO_DELAY  4u

// chip link
#define KQ_L_LINK_TX       5u
#define KQ_L_LINK_FWD      12u
#define KQ_L_LINK_ECHO     10u
#define KQ_L_LINK_CHECK    8u
#define KQ_L_LINK_DELIVER  12u
#define KQ_L_LINK_LOAD     10u
#define KQ_L_LINK_VALID    2u
#define KQ_L_LINK_PUSH     2u
#define KQ_L_LINK_EDGE     2u
#define KQ_L_LINK_STOP     3u
#define KQ_L_LINK_BREAK    3u
#define KQ_L_LINK_WAIT     23u
#define KQ_L_LINK_MIN      16u
#define KQ_L_LINK_PORT_TX  2u

// =============================================================================
// Register blocks (AXI4-Lite byte addresses)
// =============================================================================

#define KQ_GLOBAL_BASE    0x0000u
#define KQ_TIMEBASE_BASE  0x0100u
#define KQ_TRIG_BASE      0x0200u
#define KQ_LOG_BASE       0x0300u
#define KQ_ENV_BASE       0x0400u
#define KQ_LINK_BASE      0x0500u
#define KQ_CH_BASE0       0x1000u
#define KQ_CH_SPAN        0x0100u
#define KQ_RO_BASE0       0x2000u
#define KQ_RO_SPAN        0x0100u
#define KQ_MEAS_BASE      0x3000u
#define KQ_STATS_BASE     0x3100u
#define KQ_CAP_BASE       0x4000u

#define KQ_CH_BASE(c)     (KQ_CH_BASE0 + KQ_CH_SPAN * (c))
#define KQ_RO_BASE(i)     (KQ_RO_BASE0 + KQ_RO_SPAN * (i))

// =============================================================================
// Global block
// =============================================================================

#define KQ_GLOBAL_ID             0x00u
#define KQ_GLOBAL_VERSION        0x04u
#define KQ_GLOBAL_SCRATCH        0x08u

#define KQ_GLOBAL_ID_RESET       0x4b514355u
#define KQ_GLOBAL_VERSION_RESET  0x00010000u

// =============================================================================
// Time base and run control
// =============================================================================

// Read TIME_LO first, because the read latches the upper bits into TIME_HI.
#define KQ_TIME_LO                0x00u
#define KQ_TIME_HI                0x04u
#define KQ_START_TIME_LO          0x08u
#define KQ_START_TIME_HI          0x0cu
#define KQ_START                  0x10u
#define KQ_SUMMARY                0x18u

// upper time words
#define KQ_TIME_HI_BITS_SHIFT     0u
#define KQ_TIME_HI_BITS_MASK      0x0000ffffu

// START command
#define KQ_START_CHANNELS_SHIFT   0u
#define KQ_START_CHANNELS_MASK    0x000000ffu
#define KQ_START_ABSOLUTE_SHIFT   8u
#define KQ_START_ABSOLUTE_MASK    0x00000100u
#define KQ_START_CLEAR_SHIFT      9u
#define KQ_START_CLEAR_MASK       0x00000200u
#define KQ_START_RO_CLEAR_SHIFT   12u
#define KQ_START_RO_CLEAR_MASK    0x00003000u

// SUMMARY, one bit per channel
#define KQ_SUMMARY_BUSY_SHIFT     0u
#define KQ_SUMMARY_BUSY_MASK      0x000000ffu
#define KQ_SUMMARY_HALTED_SHIFT   8u
#define KQ_SUMMARY_HALTED_MASK    0x0000ff00u
#define KQ_SUMMARY_DONE_SHIFT     16u
#define KQ_SUMMARY_DONE_MASK      0x00ff0000u
#define KQ_SUMMARY_STOPPED_SHIFT  24u
#define KQ_SUMMARY_STOPPED_MASK   0xff000000u

// =============================================================================
// Triggers
// =============================================================================

#define KQ_TRIG_WIDTH(n)           (0x00u + 4u * (n))
#define KQ_TRIG_GLITCH(n)          (0x10u + 4u * (n))
#define KQ_TRIG_LEVEL              0x20u
#define KQ_TRIG_SOURCE             0x24u
#define KQ_TRIG_BROKEN             0x28u

#define KQ_TRIG_WIDTH_RESET        1u

#define KQ_TRIG_WIDTH_W_SHIFT       0u
#define KQ_TRIG_WIDTH_W_MASK        0x000000ffu
#define KQ_TRIG_LEVEL_LINES_SHIFT   0u
#define KQ_TRIG_LEVEL_LINES_MASK    0x0000000fu
#define KQ_TRIG_SOURCE_LINK_SHIFT   0u
#define KQ_TRIG_SOURCE_LINK_MASK    0x0000000fu
#define KQ_TRIG_BROKEN_LINES_SHIFT  0u
#define KQ_TRIG_BROKEN_LINES_MASK   0x0000000fu

// =============================================================================
// Error log and interrupt
// =============================================================================

#define KQ_LOG_STATUS               0x00u
#define KQ_LOG_TIME_LO              0x04u
#define KQ_LOG_TIME_HI              0x08u
#define KQ_LOG_INFO                 0x0cu
#define KQ_LOG_DROPS                0x10u
#define KQ_LOG_STICKY               0x14u
#define KQ_IRQ_STATUS               0x18u
#define KQ_IRQ_ENABLE               0x1cu

#define KQ_LOG_STATUS_COUNT_SHIFT   0u
#define KQ_LOG_STATUS_COUNT_MASK    0x0000001fu
#define KQ_LOG_TIME_HI_BITS_SHIFT   0u
#define KQ_LOG_TIME_HI_BITS_MASK    0x0000ffffu
#define KQ_LOG_STICKY_FLAGS_SHIFT   0u
#define KQ_LOG_STICKY_FLAGS_MASK    0x0001ffffu

// Reading LOG_INFO removes the oldest record, so read both time words first.
#define KQ_LOG_INFO_DETAIL_SHIFT    0u
#define KQ_LOG_INFO_DETAIL_MASK     0x0000ffffu
#define KQ_LOG_INFO_CODE_SHIFT      16u
#define KQ_LOG_INFO_CODE_MASK       0x00ff0000u
#define KQ_LOG_INFO_SOURCE_SHIFT    24u
#define KQ_LOG_INFO_SOURCE_MASK     0x1f000000u
#define KQ_LOG_INFO_VALID_SHIFT     31u
#define KQ_LOG_INFO_VALID_MASK      0x80000000u

// detail of COND_LATE and COND_INVALID
#define KQ_LOG_DETAIL_BIT_SHIFT     0u
#define KQ_LOG_DETAIL_BIT_MASK      0x0000001fu
#define KQ_LOG_DETAIL_ADDR_SHIFT    5u
#define KQ_LOG_DETAIL_ADDR_MASK     0x00007fe0u

// Memory port errors log bits 19:4 of the byte address as the detail.
#define KQ_LOG_MEM_ADDR_SHIFT       4u
#define KQ_LOG_MEM_ADDR_MASK        0x000ffff0u

// interrupt causes
#define KQ_IRQ_LOG_SHIFT            0u
#define KQ_IRQ_LOG_MASK             0x00000001u
#define KQ_IRQ_HALTED_SHIFT         1u
#define KQ_IRQ_HALTED_MASK          0x00000002u
#define KQ_IRQ_DONE_SHIFT           2u
#define KQ_IRQ_DONE_MASK            0x00000004u
#define KQ_IRQ_CAP_THRESHOLD_SHIFT  3u
#define KQ_IRQ_CAP_THRESHOLD_MASK   0x00000008u
#define KQ_IRQ_CAP_OVERFLOW_SHIFT   4u
#define KQ_IRQ_CAP_OVERFLOW_MASK    0x00000010u
#define KQ_IRQ_CAP_ERROR_SHIFT      5u
#define KQ_IRQ_CAP_ERROR_MASK       0x00000020u

// =============================================================================
// Envelope
// =============================================================================

#define KQ_ENV_COUNT           0x00u

#define KQ_ENV_COUNT_ID_SHIFT  0u
#define KQ_ENV_COUNT_ID_MASK   0x0000003fu

// =============================================================================
// Chip link
// =============================================================================

#define KQ_LINK_CTRL                      0x00u
#define KQ_LINK_CMD                       0x04u
#define KQ_LINK_TRIGGER                   0x08u
#define KQ_LINK_STATUS                    0x0cu
#define KQ_LINK_DELAY                     0x10u
#define KQ_LINK_RX_LATENCY                0x14u
#define KQ_LINK_TRIM                      0x18u
#define KQ_LINK_TRIG_LATENCY              0x1cu
#define KQ_LINK_BEACON_INTERVAL           0x20u
#define KQ_LINK_BEACON_TIMEOUT            0x24u
#define KQ_LINK_ECHO_INTERVAL             0x28u
#define KQ_LINK_ECHO_COUNT                0x2cu
#define KQ_LINK_CRC_ERRORS                0x30u
#define KQ_LINK_DROPS                     0x34u

#define KQ_LINK_TRIG_LATENCY_RESET        256u
#define KQ_LINK_BEACON_INTERVAL_RESET     0u
#define KQ_LINK_BEACON_TIMEOUT_RESET      4096u
#define KQ_LINK_ECHO_INTERVAL_RESET       1024u
#define KQ_LINK_ECHO_COUNT_RESET          4u

// A BEACON_INTERVAL of zero sends no BEACON.
#define KQ_LINK_INTERVAL_MIN              256u

#define KQ_LINK_CTRL_FOLLOWER_SHIFT       0u
#define KQ_LINK_CTRL_FOLLOWER_MASK        0x00000001u
#define KQ_LINK_CTRL_STOP_SHIFT           1u
#define KQ_LINK_CTRL_STOP_MASK            0x00000002u
#define KQ_LINK_CMD_RESTART_SHIFT         0u
#define KQ_LINK_CMD_RESTART_MASK          0x00000001u
#define KQ_LINK_TRIGGER_LINES_SHIFT       0u
#define KQ_LINK_TRIGGER_LINES_MASK        0x0000000fu
#define KQ_LINK_STATUS_STATE_SHIFT        0u
#define KQ_LINK_STATUS_STATE_MASK         0x00000003u
#define KQ_LINK_STATUS_ODD_SHIFT          2u
#define KQ_LINK_STATUS_ODD_MASK           0x00000004u
#define KQ_LINK_STATUS_UP_VALID_SHIFT     3u
#define KQ_LINK_STATUS_UP_VALID_MASK      0x00000008u
#define KQ_LINK_STATUS_DOWN_VALID_SHIFT   4u
#define KQ_LINK_STATUS_DOWN_VALID_MASK    0x00000010u
#define KQ_LINK_STATUS_EVENTS_SHIFT       8u
#define KQ_LINK_STATUS_EVENTS_MASK        0x00000700u
#define KQ_LINK_STATUS_SEQ_SHIFT          16u
#define KQ_LINK_STATUS_SEQ_MASK           0x00ff0000u
#define KQ_LINK_DELAY_VALUE_SHIFT         0u
#define KQ_LINK_DELAY_VALUE_MASK          0x0000ffffu
#define KQ_LINK_DELAY_RTT_SHIFT           16u
#define KQ_LINK_DELAY_RTT_MASK            0xffff0000u
#define KQ_LINK_RX_LATENCY_UP_SHIFT       0u
#define KQ_LINK_RX_LATENCY_UP_MASK        0x000000ffu
#define KQ_LINK_RX_LATENCY_DOWN_SHIFT     8u
#define KQ_LINK_RX_LATENCY_DOWN_MASK      0x0000ff00u
#define KQ_LINK_TRIM_VALUE_SHIFT          0u
#define KQ_LINK_TRIM_VALUE_MASK           0x000000ffu
#define KQ_LINK_TRIG_LATENCY_VALUE_SHIFT  0u
#define KQ_LINK_TRIG_LATENCY_VALUE_MASK   0x0000ffffu
#define KQ_LINK_INTERVAL_VALUE_SHIFT      0u
#define KQ_LINK_INTERVAL_VALUE_MASK       0x0000ffffu
#define KQ_LINK_ECHO_COUNT_VALUE_SHIFT    0u
#define KQ_LINK_ECHO_COUNT_VALUE_MASK     0x0000000fu
#define KQ_LINK_CRC_ERRORS_UP_SHIFT       0u
#define KQ_LINK_CRC_ERRORS_UP_MASK        0x0000ffffu
#define KQ_LINK_CRC_ERRORS_DOWN_SHIFT     16u
#define KQ_LINK_CRC_ERRORS_DOWN_MASK      0xffff0000u

// STATUS state of a follower, a master reads LOCKED
#define KQ_LINK_STATE_DOWN                0u
#define KQ_LINK_STATE_MEASURING           1u
#define KQ_LINK_STATE_ALIGNING            2u
#define KQ_LINK_STATE_LOCKED              3u

// =============================================================================
// Channels
// =============================================================================

#define KQ_CH_CTRL                     0x00u
#define KQ_CH_CMD                      0x04u
#define KQ_CH_STATUS                   0x08u
#define KQ_CH_SKEW                     0x0cu
#define KQ_CH_SLEW                     0x10u
#define KQ_CH_TIMEOUT                  0x14u
#define KQ_CH_VIOLATION                0x18u
#define KQ_CH_CLIP_I                   0x1cu
#define KQ_CH_CLIP_Q                   0x20u
#define KQ_CH_PC                       0x24u

// feedback rules and conditioning
#define KQ_CH_RULE(f)                  (0x40u + 4u * (f))
#define KQ_CH_IIR_D1(p)                (0x50u + 4u * (p))
#define KQ_CH_IIR_B1(m)                (0x60u + 4u * (m))
#define KQ_CH_IIR_D2(p)                (0x70u + 4u * (p))
#define KQ_CH_IIR_B2(m)                (0x80u + 4u * (m))
#define KQ_CH_QMC_I                    0x90u
#define KQ_CH_QMC_Q                    0x94u
#define KQ_CH_OFFSET                   0x98u
#define KQ_CH_FIR_I(j)                 (0xa0u + 4u * (j))
#define KQ_CH_FIR_Q(j)                 (0xc0u + 4u * (j))

// reset values other than zero
#define KQ_CH_TIMEOUT_RESET            0x01000000u
#define KQ_CH_QMC_I_RESET              0x00004000u
#define KQ_CH_QMC_Q_RESET              0x40000000u
#define KQ_CH_FIR_0_RESET              0x00004000u

// CTRL
#define KQ_CH_CTRL_MODE_SHIFT          0u
#define KQ_CH_CTRL_MODE_MASK           0x00000001u
#define KQ_CH_CTRL_BANK_SHIFT          1u
#define KQ_CH_CTRL_BANK_MASK           0x00000002u

#define KQ_CH_MODE_RF                  0u
#define KQ_CH_MODE_DC                  1u

// CMD
#define KQ_CH_CMD_STOP_SHIFT           0u
#define KQ_CH_CMD_STOP_MASK            0x00000001u
#define KQ_CH_CMD_ARM_SHIFT            1u
#define KQ_CH_CMD_ARM_MASK             0x00000002u
#define KQ_CH_CMD_DISARM_SHIFT         2u
#define KQ_CH_CMD_DISARM_MASK          0x00000004u

// STATUS
#define KQ_CH_STATUS_STATE_SHIFT       0u
#define KQ_CH_STATUS_STATE_MASK        0x00000007u
#define KQ_CH_STATUS_BANK_SHIFT        3u
#define KQ_CH_STATUS_BANK_MASK         0x00000008u
#define KQ_CH_STATUS_ARMED_SHIFT       4u
#define KQ_CH_STATUS_ARMED_MASK        0x00000010u
#define KQ_CH_STATUS_READY_SHIFT       5u
#define KQ_CH_STATUS_READY_MASK        0x00000020u
#define KQ_CH_STATUS_HALT_CODE_SHIFT   8u
#define KQ_CH_STATUS_HALT_CODE_MASK    0x0000ff00u
#define KQ_CH_STATUS_HALT_ADDR_SHIFT   16u
#define KQ_CH_STATUS_HALT_ADDR_MASK    0x03ff0000u

// SKEW, SLEW, PC
#define KQ_CH_SKEW_SAMPLES_SHIFT       0u
#define KQ_CH_SKEW_SAMPLES_MASK        0x000000ffu
#define KQ_CH_SLEW_RATE_SHIFT          0u
#define KQ_CH_SLEW_RATE_MASK           0x0000ffffu
#define KQ_CH_PC_ADDR_SHIFT            0u
#define KQ_CH_PC_ADDR_MASK             0x000003ffu

// VIOLATION
#define KQ_CH_VIOLATION_LATE_SHIFT     0u
#define KQ_CH_VIOLATION_LATE_MASK      0x00000001u
#define KQ_CH_VIOLATION_INVALID_SHIFT  1u
#define KQ_CH_VIOLATION_INVALID_MASK   0x00000002u

// RULE
#define KQ_RULE_ENABLE_SHIFT           0u
#define KQ_RULE_ENABLE_MASK            0x00000001u
#define KQ_RULE_POLARITY_SHIFT         1u
#define KQ_RULE_POLARITY_MASK          0x00000002u
#define KQ_RULE_BIT_SHIFT              2u
#define KQ_RULE_BIT_MASK               0x0000007cu
#define KQ_RULE_STEP_SHIFT             16u
#define KQ_RULE_STEP_MASK              0xffff0000u

// IIR decay, unsigned, scale 2^-26
#define KQ_IIR_DECAY_SHIFT             0u
#define KQ_IIR_DECAY_MASK              0x003fffffu
#define KQ_IIR_DECAY_FRAC_BITS         26u

// IIR gain, signed, scale 2^-32
#define KQ_IIR_GAIN_SHIFT              0u
#define KQ_IIR_GAIN_MASK               0x3fffffffu
#define KQ_IIR_GAIN_FRAC_BITS          32u

// QMC, OFFSET and FIR words, signed 16-bit pairs
#define KQ_COEF_FIRST_SHIFT            0u
#define KQ_COEF_FIRST_MASK             0x0000ffffu
#define KQ_COEF_SECOND_SHIFT           16u
#define KQ_COEF_SECOND_MASK            0xffff0000u

#define KQ_Q2_14_ONE                   0x4000u

// =============================================================================
// Readout inputs
// =============================================================================

#define KQ_RO_MODE                   0x00u
#define KQ_RO_DELAY                  0x04u
#define KQ_RO_NCO_FREQ               0x08u
#define KQ_RO_STATUS                 0x0cu
#define KQ_RO_CMD                    0x10u

// discrimination sets
#define KQ_RO_SET_BASE               0x40u
#define KQ_RO_SET_SPAN               0x20u
#define KQ_RO_ROTATION(s)            (KQ_RO_SET_BASE + KQ_RO_SET_SPAN * (s) + 0x00u)
#define KQ_RO_THRESHOLD(s)           (KQ_RO_SET_BASE + KQ_RO_SET_SPAN * (s) + 0x04u)
#define KQ_RO_SHIFT(s)               (KQ_RO_SET_BASE + KQ_RO_SET_SPAN * (s) + 0x08u)
#define KQ_RO_WEIGHT(s)              (KQ_RO_SET_BASE + KQ_RO_SET_SPAN * (s) + 0x0cu)
#define KQ_RO_CHARGE(s)              (KQ_RO_SET_BASE + KQ_RO_SET_SPAN * (s) + 0x10u)

// reset values other than zero
#define KQ_RO_DELAY_RESET            4u
#define KQ_RO_ROTATION_RESET         0x00007fffu

// MODE
#define KQ_RO_MODE_SENSE_SHIFT       0u
#define KQ_RO_MODE_SENSE_MASK        0x00000001u
#define KQ_RO_MODE_UPDATE_SHIFT      1u
#define KQ_RO_MODE_UPDATE_MASK       0x00000002u

#define KQ_RO_SENSE_REFLECT          0u
#define KQ_RO_SENSE_CHARGE           1u

// DELAY, STATUS, CMD
#define KQ_RO_DELAY_CYCLES_SHIFT     0u
#define KQ_RO_DELAY_CYCLES_MASK      0x0000ffffu
#define KQ_RO_STATUS_BUSY_SHIFT      0u
#define KQ_RO_STATUS_BUSY_MASK       0x00000001u
#define KQ_RO_STATUS_UPDATE_SHIFT    1u
#define KQ_RO_STATUS_UPDATE_MASK     0x00000002u
#define KQ_RO_STATUS_RESET_SHIFT     2u
#define KQ_RO_STATUS_RESET_MASK      0x00000004u
#define KQ_RO_CMD_RESET_SHIFT        0u
#define KQ_RO_CMD_RESET_MASK         0x00000001u

// set words
#define KQ_RO_ROTATION_COS_SHIFT     0u
#define KQ_RO_ROTATION_COS_MASK      0x0000ffffu
#define KQ_RO_ROTATION_SIN_SHIFT     16u
#define KQ_RO_ROTATION_SIN_MASK      0xffff0000u
#define KQ_RO_SHIFT_IN_SHIFT         0u
#define KQ_RO_SHIFT_IN_MASK          0x0000001fu
#define KQ_RO_SHIFT_OUT_SHIFT        8u
#define KQ_RO_SHIFT_OUT_MASK         0x00001f00u
#define KQ_RO_WEIGHT_BASE_SHIFT      0u
#define KQ_RO_WEIGHT_BASE_MASK       0x00000fffu
#define KQ_RO_CHARGE_LENGTH_SHIFT    0u
#define KQ_RO_CHARGE_LENGTH_MASK     0x0000000fu
#define KQ_RO_CHARGE_POLARITY_SHIFT  8u
#define KQ_RO_CHARGE_POLARITY_MASK   0x00000100u
#define KQ_RO_CHARGE_DWELL_SHIFT     16u
#define KQ_RO_CHARGE_DWELL_MASK      0xffff0000u

// largest accepted values
#define KQ_RO_SHIFT_IN_MAX           16u
#define KQ_RO_CHARGE_LENGTH_MAX      8u

// =============================================================================
// Measurement
// =============================================================================

#define KQ_MEAS_DEFAULT   0x00u
#define KQ_MEAS_VALID     0x04u
#define KQ_MEAS_VALUE     0x08u
#define KQ_MEAS_INVALID   0x0cu
#define KQ_MEAS_PENDING   0x10u
#define KQ_MEAS_STALE     0x14u
#define KQ_MEAS_REJECTED  0x18u

// =============================================================================
// Statistics
// =============================================================================

#define KQ_STATS_CLEAR              0x00u
#define KQ_STATS_SELECT             0x04u
#define KQ_STATS_SHOTS              0x08u
#define KQ_STATS_ONES               0x0cu
#define KQ_STATS_INVALIDS           0x10u
#define KQ_STATS_SUM_I_LO           0x14u
#define KQ_STATS_SUM_I_HI           0x18u
#define KQ_STATS_SUM_Q_LO           0x1cu
#define KQ_STATS_SUM_Q_HI           0x20u
#define KQ_STATS_PAIR(c)            (0x40u + 4u * (c))
#define KQ_STATS_JOINT(c, a, b)     (0x80u + 16u * (c) + 8u * (a) + 4u * (b))

#define KQ_STATS_CLEAR_ALL_SHIFT    0u
#define KQ_STATS_CLEAR_ALL_MASK     0x00000001u
#define KQ_STATS_SELECT_BIT_SHIFT   0u
#define KQ_STATS_SELECT_BIT_MASK    0x0000001fu

// PAIR
#define KQ_STATS_PAIR_A_SHIFT       0u
#define KQ_STATS_PAIR_A_MASK        0x0000001fu
#define KQ_STATS_PAIR_B_SHIFT       8u
#define KQ_STATS_PAIR_B_MASK        0x00001f00u
#define KQ_STATS_PAIR_ENABLE_SHIFT  16u
#define KQ_STATS_PAIR_ENABLE_MASK   0x00010000u

// =============================================================================
// Capture
// =============================================================================

#define KQ_CAP_CTRL                   0x00u
#define KQ_CAP_CMD                    0x04u
#define KQ_CAP_STATUS                 0x08u
#define KQ_CAP_BASE_LO                0x0cu
#define KQ_CAP_BASE_HI                0x10u
#define KQ_CAP_SIZE                   0x14u
#define KQ_CAP_WPTR                   0x18u
#define KQ_CAP_RPTR                   0x1cu
#define KQ_CAP_THRESHOLD              0x20u
#define KQ_CAP_DROPS                  0x24u

// reset values other than zero
#define KQ_CAP_STATUS_RESET           0x00000001u
#define KQ_CAP_SIZE_RESET             12u

// CTRL
#define KQ_CAP_CTRL_RAW0_SHIFT        0u
#define KQ_CAP_CTRL_RAW0_MASK         0x00000001u
#define KQ_CAP_CTRL_RAW1_SHIFT        1u
#define KQ_CAP_CTRL_RAW1_MASK         0x00000002u
#define KQ_CAP_CTRL_RESULTS_SHIFT     2u
#define KQ_CAP_CTRL_RESULTS_MASK      0x00000004u

// CMD and STATUS
#define KQ_CAP_CMD_RESET_SHIFT        0u
#define KQ_CAP_CMD_RESET_MASK         0x00000001u
#define KQ_CAP_CMD_CLEAR_STOP_SHIFT   1u
#define KQ_CAP_CMD_CLEAR_STOP_MASK    0x00000002u
#define KQ_CAP_STATUS_IDLE_SHIFT      0u
#define KQ_CAP_STATUS_IDLE_MASK       0x00000001u
#define KQ_CAP_STATUS_STOPPED_SHIFT   1u
#define KQ_CAP_STATUS_STOPPED_MASK    0x00000002u
#define KQ_CAP_STATUS_OVERFLOW_SHIFT  2u
#define KQ_CAP_STATUS_OVERFLOW_MASK   0x00000004u

// ring
#define KQ_CAP_BASE_HI_BITS_SHIFT     0u
#define KQ_CAP_BASE_HI_BITS_MASK      0x000000ffu
#define KQ_CAP_SIZE_LOG2_SHIFT        0u
#define KQ_CAP_SIZE_LOG2_MASK         0x0000003fu
#define KQ_CAP_SIZE_MIN               12u
#define KQ_CAP_SIZE_MAX               32u

// =============================================================================
// Memory map (AXI4 slave byte addresses)
// =============================================================================

#define KQ_MEM_PROG_BASE       0x00000u
#define KQ_MEM_PROG_CH_SPAN    0x04000u
#define KQ_MEM_PROG_BANK_SPAN  0x02000u
#define KQ_MEM_ENV_BASE        0x20000u
#define KQ_MEM_ENV_SPAN        0x08000u
#define KQ_MEM_DESC_BASE       0x28000u
#define KQ_MEM_DESC_SPAN       0x00200u
#define KQ_MEM_WEIGHT_BASE     0x30000u
#define KQ_MEM_WEIGHT_SPAN     0x02000u

#define KQ_MEM_PROG(c, b)      (KQ_MEM_PROG_BASE + KQ_MEM_PROG_CH_SPAN * (c) + \
                                KQ_MEM_PROG_BANK_SPAN * (b))
#define KQ_MEM_INSTR(c, b, a)  (KQ_MEM_PROG(c, b) + 8u * (a))
#define KQ_MEM_ENV_SAMPLE(x)   (KQ_MEM_ENV_BASE + 2u * (x))
#define KQ_MEM_DESC(i)         (KQ_MEM_DESC_BASE + 8u * (i))
#define KQ_MEM_WEIGHTS(i)      (KQ_MEM_WEIGHT_BASE + KQ_MEM_WEIGHT_SPAN * (i))
#define KQ_MEM_WEIGHT(i, x)    (KQ_MEM_WEIGHTS(i) + 2u * (x))

// =============================================================================
// Envelope descriptor (64-bit entry)
// =============================================================================

#define KQ_DESC_START_SHIFT    0u
#define KQ_DESC_START_MASK     UINT64_C(0x0000000000003fff)
#define KQ_DESC_LENGTH_SHIFT   16u
#define KQ_DESC_LENGTH_MASK    UINT64_C(0x000000007fff0000)
#define KQ_DESC_STRETCH_SHIFT  32u
#define KQ_DESC_STRETCH_MASK   UINT64_C(0x0000000f00000000)

#define KQ_DESC_LENGTH_MAX     16384u
#define KQ_DESC_STRETCH_MAX    16u

// =============================================================================
// Capture record (32 bytes, four little-endian 64-bit words)
// =============================================================================

#define KQ_CAP_RECORD_BYTES       32u
#define KQ_CAP_REC_STAMP_WORD     0u
#define KQ_CAP_REC_INDEX_WORD     1u
#define KQ_CAP_REC_SUM_I_WORD     2u
#define KQ_CAP_REC_SUM_Q_WORD     3u

// word 0
#define KQ_CAP_REC_STAMP_SHIFT    0u
#define KQ_CAP_REC_STAMP_MASK     UINT64_C(0x0000ffffffffffff)
#define KQ_CAP_REC_KIND_SHIFT     48u
#define KQ_CAP_REC_KIND_MASK      UINT64_C(0x0003000000000000)
#define KQ_CAP_REC_INPUT_SHIFT    50u
#define KQ_CAP_REC_INPUT_MASK     UINT64_C(0x0004000000000000)
#define KQ_CAP_REC_BIT_SHIFT      51u
#define KQ_CAP_REC_BIT_MASK       UINT64_C(0x00f8000000000000)
#define KQ_CAP_REC_TAG_SHIFT      56u
#define KQ_CAP_REC_TAG_MASK       UINT64_C(0x0f00000000000000)
#define KQ_CAP_REC_COUNT_SHIFT    60u
#define KQ_CAP_REC_COUNT_MASK     UINT64_C(0xf000000000000000)

// word 1
#define KQ_CAP_REC_INDEX_SHIFT    0u
#define KQ_CAP_REC_INDEX_MASK     UINT64_C(0x00000001ffffffff)
#define KQ_CAP_REC_VALUE_SHIFT    33u
#define KQ_CAP_REC_VALUE_MASK     UINT64_C(0x0000000200000000)
#define KQ_CAP_REC_INVALID_SHIFT  34u
#define KQ_CAP_REC_INVALID_MASK   UINT64_C(0x0000000400000000)

#define KQ_CAP_KIND_RAW           1u
#define KQ_CAP_KIND_INTEGRATED    2u

// A raw record holds COUNT samples from byte 16 on, the earliest first, and
// the unused ones read zero. Its STAMP is the ADC cycle of the first sample and
// INDEX that sample's number in the window. An integrated record holds SI and
// SQ sign-extended to 64 bits in words 2 and 3, and its STAMP is the last ADC
// cycle of the window.
#define KQ_CAP_REC_SAMPLE(k)      (16u + 2u * (k))
#define KQ_CAP_REC_MAX_SAMPLES    8u

// =============================================================================
// Instruction encoding
// =============================================================================

#define KQ_OP_STA                0x1u
#define KQ_OP_STF                0x2u
#define KQ_OP_STP                0x3u
#define KQ_OP_STAP               0x4u
#define KQ_OP_RDO                0x5u
#define KQ_OP_WAIT               0x6u
#define KQ_OP_SYNC               0x7u
#define KQ_OP_BAR                0x8u
#define KQ_OP_END                0x9u

#define KQ_COND_ALWAYS           0u
#define KQ_COND_IF_SET           1u
#define KQ_COND_IF_CLEAR         2u

// common fields
#define KQ_INSTR_OPCODE_SHIFT    60u
#define KQ_INSTR_OPCODE_MASK     UINT64_C(0xf000000000000000)
#define KQ_INSTR_SILENT_SHIFT    59u
#define KQ_INSTR_SILENT_MASK     UINT64_C(0x0800000000000000)
#define KQ_INSTR_FRAME_SHIFT     57u
#define KQ_INSTR_FRAME_MASK      UINT64_C(0x0600000000000000)
#define KQ_INSTR_COND_SHIFT      55u
#define KQ_INSTR_COND_MASK       UINT64_C(0x0180000000000000)
#define KQ_INSTR_BIT_SHIFT       50u
#define KQ_INSTR_BIT_MASK        UINT64_C(0x007c000000000000)
#define KQ_INSTR_ENV_SHIFT       44u
#define KQ_INSTR_ENV_MASK        UINT64_C(0x0003f00000000000)
#define KQ_INSTR_DURATION_SHIFT  28u
#define KQ_INSTR_DURATION_MASK   UINT64_C(0x00000ffff0000000)

// pulse payloads
#define KQ_STA_AMP_SHIFT         0u
#define KQ_STA_AMP_MASK          UINT64_C(0x000000000000ffff)
#define KQ_STF_FREQ_SHIFT        0u
#define KQ_STF_FREQ_MASK         UINT64_C(0x000000000fffffff)
#define KQ_STP_ADD_SHIFT         16u
#define KQ_STP_ADD_MASK          UINT64_C(0x0000000000010000)
#define KQ_STP_PHASE_SHIFT       0u
#define KQ_STP_PHASE_MASK        UINT64_C(0x000000000000ffff)
#define KQ_STAP_AMP_SHIFT        14u
#define KQ_STAP_AMP_MASK         UINT64_C(0x000000000fffc000)
#define KQ_STAP_PHASE_SHIFT      0u
#define KQ_STAP_PHASE_MASK       UINT64_C(0x0000000000003fff)

// RDO
#define KQ_RDO_INPUT_SHIFT       43u
#define KQ_RDO_INPUT_MASK        UINT64_C(0x0000080000000000)
#define KQ_RDO_SET_SHIFT         41u
#define KQ_RDO_SET_MASK          UINT64_C(0x0000060000000000)
#define KQ_RDO_RESERVED_SHIFT    32u
#define KQ_RDO_RESERVED_MASK     UINT64_C(0x000001ff00000000)
#define KQ_RDO_WINDOW_SHIFT      0u
#define KQ_RDO_WINDOW_MASK       UINT64_C(0x00000000ffffffff)

// control instructions
#define KQ_WAIT_DURATION_SHIFT   0u
#define KQ_WAIT_DURATION_MASK    UINT64_C(0x00000fffffffffff)
#define KQ_SYNC_TRIGGER_SHIFT    32u
#define KQ_SYNC_TRIGGER_MASK     UINT64_C(0x0000000300000000)
#define KQ_SYNC_TIMEOUT_SHIFT    0u
#define KQ_SYNC_TIMEOUT_MASK     UINT64_C(0x00000000ffffffff)
#define KQ_BAR_MASK_SHIFT        32u
#define KQ_BAR_MASK_MASK         UINT64_C(0x000000ff00000000)
#define KQ_BAR_TIMEOUT_SHIFT     0u
#define KQ_BAR_TIMEOUT_MASK      UINT64_C(0x00000000ffffffff)
#define KQ_END_DURATION_SHIFT    28u
#define KQ_END_DURATION_MASK     UINT64_C(0x00000ffff0000000)

#define KQ_DURATION_MAX          65535u
#define KQ_WAIT_DURATION_MAX     UINT64_C(0x00000fffffffffff)

// =============================================================================
// Encoders
// =============================================================================

static inline uint64_t kq_pulse(uint32_t opcode, uint32_t silent, uint32_t frame, uint32_t cond,
                                uint32_t bit, uint32_t env, uint32_t duration)
{
  return KQ_FIELD_PREP(KQ_INSTR_OPCODE, opcode) | KQ_FIELD_PREP(KQ_INSTR_SILENT, silent) |
         KQ_FIELD_PREP(KQ_INSTR_FRAME, frame) | KQ_FIELD_PREP(KQ_INSTR_COND, cond) |
         KQ_FIELD_PREP(KQ_INSTR_BIT, bit) | KQ_FIELD_PREP(KQ_INSTR_ENV, env) |
         KQ_FIELD_PREP(KQ_INSTR_DURATION, duration);
}

static inline uint64_t kq_sta(uint32_t silent, uint32_t frame, uint32_t cond, uint32_t bit,
                              uint32_t env, uint32_t duration, int32_t amplitude)
{
  return kq_pulse(KQ_OP_STA, silent, frame, cond, bit, env, duration) |
         KQ_FIELD_PREP(KQ_STA_AMP, (uint16_t)amplitude);
}

static inline uint64_t kq_stf(uint32_t silent, uint32_t frame, uint32_t cond, uint32_t bit,
                              uint32_t env, uint32_t duration, uint32_t frequency)
{
  return kq_pulse(KQ_OP_STF, silent, frame, cond, bit, env, duration) |
         KQ_FIELD_PREP(KQ_STF_FREQ, frequency);
}

static inline uint64_t kq_stp(uint32_t silent, uint32_t frame, uint32_t cond, uint32_t bit,
                              uint32_t env, uint32_t duration, uint32_t add, uint32_t phase)
{
  return kq_pulse(KQ_OP_STP, silent, frame, cond, bit, env, duration) |
         KQ_FIELD_PREP(KQ_STP_ADD, add) | KQ_FIELD_PREP(KQ_STP_PHASE, phase);
}

// STAP keeps amplitude bits 15:2 and takes phase as offset bits 31:18.
static inline uint64_t kq_stap(uint32_t silent, uint32_t frame, uint32_t cond, uint32_t bit,
                               uint32_t env, uint32_t duration, int32_t amplitude,
                               uint32_t phase)
{
  return kq_pulse(KQ_OP_STAP, silent, frame, cond, bit, env, duration) |
         KQ_FIELD_PREP(KQ_STAP_AMP, (uint16_t)amplitude >> 2) |
         KQ_FIELD_PREP(KQ_STAP_PHASE, phase);
}

static inline uint64_t kq_rdo(uint32_t silent, uint32_t frame, uint32_t bit, uint32_t env,
                              uint32_t input, uint32_t set, uint32_t window)
{
  return kq_pulse(KQ_OP_RDO, silent, frame, KQ_COND_ALWAYS, bit, env, 0u) |
         KQ_FIELD_PREP(KQ_RDO_INPUT, input) | KQ_FIELD_PREP(KQ_RDO_SET, set) |
         KQ_FIELD_PREP(KQ_RDO_WINDOW, window);
}

static inline uint64_t kq_wait(uint64_t duration)
{
  return KQ_FIELD_PREP(KQ_INSTR_OPCODE, KQ_OP_WAIT) | KQ_FIELD_PREP(KQ_WAIT_DURATION, duration);
}

static inline uint64_t kq_sync(uint32_t trigger, uint32_t timeout)
{
  return KQ_FIELD_PREP(KQ_INSTR_OPCODE, KQ_OP_SYNC) | KQ_FIELD_PREP(KQ_SYNC_TRIGGER, trigger) |
         KQ_FIELD_PREP(KQ_SYNC_TIMEOUT, timeout);
}

static inline uint64_t kq_bar(uint32_t mask, uint32_t timeout)
{
  return KQ_FIELD_PREP(KQ_INSTR_OPCODE, KQ_OP_BAR) | KQ_FIELD_PREP(KQ_BAR_MASK, mask) |
         KQ_FIELD_PREP(KQ_BAR_TIMEOUT, timeout);
}

static inline uint64_t kq_end(uint32_t duration)
{
  return KQ_FIELD_PREP(KQ_INSTR_OPCODE, KQ_OP_END) | KQ_FIELD_PREP(KQ_END_DURATION, duration);
}

// The stretch field holds the stretch minus one.
static inline uint64_t kq_desc(uint32_t start, uint32_t length, uint32_t stretch)
{
  return KQ_FIELD_PREP(KQ_DESC_START, start) | KQ_FIELD_PREP(KQ_DESC_LENGTH, length) |
         KQ_FIELD_PREP(KQ_DESC_STRETCH, stretch - 1u);
}

// =============================================================================
// Error codes, also the halt codes
// =============================================================================

#define KQ_ERR_NONE                0x00u
#define KQ_ERR_ILLEGAL_OPCODE      0x01u
#define KQ_ERR_ILLEGAL_FIELD       0x02u
#define KQ_ERR_ZERO_DURATION       0x03u
#define KQ_ERR_ENV_RANGE           0x04u
#define KQ_ERR_SHORT_END           0x05u
#define KQ_ERR_FETCH_PAST_END      0x06u
#define KQ_ERR_QUEUE_UNDERRUN      0x07u
#define KQ_ERR_SYNC_TIMEOUT        0x08u
#define KQ_ERR_BAR_TIMEOUT         0x09u
#define KQ_ERR_BAR_MEMBER_HALTED   0x0au
#define KQ_ERR_SYNC_BROKEN         0x0bu
#define KQ_ERR_COND_LATE           0x10u
#define KQ_ERR_COND_INVALID        0x11u
#define KQ_ERR_STALE_RESULT        0x12u
#define KQ_ERR_RDO_BUSY            0x13u
#define KQ_ERR_RDO_COLLISION       0x14u
#define KQ_ERR_RDO_UPDATE_MODE     0x15u
#define KQ_ERR_RO_CLEAR_IN_WINDOW  0x16u
#define KQ_ERR_RDO_CUT             0x17u
#define KQ_ERR_TRIGGER_GLITCH      0x18u
#define KQ_ERR_START_TIME          0x20u
#define KQ_ERR_START_BUSY          0x21u
#define KQ_ERR_START_RO_CLEAR      0x22u
#define KQ_ERR_START_ALIGN         0x23u
#define KQ_ERR_REG_LOCKED          0x28u
#define KQ_ERR_REG_VALUE           0x29u
#define KQ_ERR_MEM_LOCKED          0x2au
#define KQ_ERR_MEM_BURST           0x2bu
#define KQ_ERR_SOFT_RESET          0x2cu
#define KQ_ERR_CAPTURE_OVERFLOW    0x30u
#define KQ_ERR_CAPTURE_WRITE       0x31u
#define KQ_ERR_LINK_CRC            0x38u
#define KQ_ERR_LINK_FRAME          0x39u
#define KQ_ERR_LINK_ECHO           0x3au
#define KQ_ERR_LINK_RX_LOST        0x3bu
#define KQ_ERR_LINK_BEACON         0x3cu
#define KQ_ERR_LINK_TIMEOUT        0x3du
#define KQ_ERR_LINK_RTT            0x3eu
#define KQ_ERR_LINK_LATE           0x3fu
#define KQ_ERR_LINK_UNLOCKED       0x40u
#define KQ_ERR_LINK_EVENT_FULL     0x41u
#define KQ_ERR_LINK_TX_FULL        0x42u
#define KQ_ERR_LINK_GAP            0x43u
#define KQ_ERR_LINK_STOP           0x44u

// =============================================================================
// Error sources
// =============================================================================

#define KQ_SRC_CH(c)     (c)
#define KQ_SRC_TIMEBASE  8u
#define KQ_SRC_TRIGGER   9u
#define KQ_SRC_REG_PORT  10u
#define KQ_SRC_MEM_PORT  11u
#define KQ_SRC_RO(i)     (12u + (i))
#define KQ_SRC_MEAS      14u
#define KQ_SRC_CAPTURE   15u
#define KQ_SRC_LINK      16u

// =============================================================================
// Channel states
// =============================================================================

#define KQ_STATE_IDLE      0u
#define KQ_STATE_PRIMED    1u
#define KQ_STATE_RUNNING   2u
#define KQ_STATE_DRAINING  3u
#define KQ_STATE_DONE      4u
#define KQ_STATE_HALTED    5u
#define KQ_STATE_STOPPED   6u

#endif
