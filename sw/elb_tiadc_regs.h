/* Elbeuf-TIADC register map: byte offsets from the block base, reset values and fields */
#ifndef ELB_TIADC_REGS_H
#define ELB_TIADC_REGS_H

#include <stdint.h>

/* Every register has its offset (ELB_<register>, or ELB_<register>(k) for an indexed one) and
   reset value (ELB_<register>_RESET), and every field its shift and in-place mask
   (ELB_<register>_<field>_SHIFT and _MASK). A reset value that depends on the variant or on the
   kind of coefficient carries that name as a suffix. */

/* ID */
#define ELB_ID                                  0x000u
#define ELB_ID_RESET_GOS                        0x454C4201u
#define ELB_ID_RESET_GO                         0x454C4200u
#define ELB_ID_NAME_SHIFT                       8u
#define ELB_ID_NAME_MASK                        0xFFFFFF00u
#define ELB_ID_SKEW_SHIFT                       0u
#define ELB_ID_SKEW_MASK                        0x00000001u

/* VERSION */
#define ELB_VERSION                             0x004u
#define ELB_VERSION_RESET                       0x00010000u
#define ELB_VERSION_MAJOR_SHIFT                 16u
#define ELB_VERSION_MAJOR_MASK                  0xFFFF0000u
#define ELB_VERSION_MINOR_SHIFT                 0u
#define ELB_VERSION_MINOR_MASK                  0x0000FFFFu

/* ALARM */
#define ELB_ALARM                               0x010u
#define ELB_ALARM_RESET                         0x00000000u
#define ELB_ALARM_OVERFLOW_SHIFT                0u
#define ELB_ALARM_OVERFLOW_MASK                 0x00000001u
#define ELB_ALARM_UNDERFLOW_SHIFT               1u
#define ELB_ALARM_UNDERFLOW_MASK                0x00000002u
#define ELB_ALARM_FRAME_SHIFT                   2u
#define ELB_ALARM_FRAME_MASK                    0x00000004u
#define ELB_ALARM_OVER_RANGE_SHIFT              3u
#define ELB_ALARM_OVER_RANGE_MASK               0x00000008u
#define ELB_ALARM_DEAD_SHIFT                    4u
#define ELB_ALARM_DEAD_MASK                     0x00000010u
#define ELB_ALARM_OVR_RATE_SHIFT                5u
#define ELB_ALARM_OVR_RATE_MASK                 0x00000020u
#define ELB_ALARM_FS4_SHIFT                     6u
#define ELB_ALARM_FS4_MASK                      0x00000040u
#define ELB_ALARM_STUCK_SHIFT                   7u
#define ELB_ALARM_STUCK_MASK                    0x00000080u
#define ELB_ALARM_MISSING_SHIFT                 8u
#define ELB_ALARM_MISSING_MASK                  0x00000100u
#define ELB_ALARM_RUNAWAY_SHIFT                 9u
#define ELB_ALARM_RUNAWAY_MASK                  0x00000200u
#define ELB_ALARM_TMR_SHIFT                     10u
#define ELB_ALARM_TMR_MASK                      0x00000400u
#define ELB_ALARM_DROP_SHIFT                    11u
#define ELB_ALARM_DROP_MASK                     0x00000800u

/* ALARM_MASK */
#define ELB_ALARM_MASK                          0x014u
#define ELB_ALARM_MASK_RESET                    0x00000FFFu
#define ELB_ALARM_MASK_ENABLE_SHIFT             0u
#define ELB_ALARM_MASK_ENABLE_MASK              0x00000FFFu

/* STATUS */
#define ELB_STATUS                              0x018u
#define ELB_STATUS_RESET                        0x00000000u
#define ELB_STATUS_LEVEL_SHIFT                  0u
#define ELB_STATUS_LEVEL_MASK                   0x0000007Fu
#define ELB_STATUS_OVERFLOW_SHIFT               7u
#define ELB_STATUS_OVERFLOW_MASK                0x00000080u
#define ELB_STATUS_UNDERFLOW_SHIFT              8u
#define ELB_STATUS_UNDERFLOW_MASK               0x00000100u
#define ELB_STATUS_FRAME_LOCK_SHIFT             9u
#define ELB_STATUS_FRAME_LOCK_MASK              0x00000200u
#define ELB_STATUS_CONV_READY_SHIFT             10u
#define ELB_STATUS_CONV_READY_MASK              0x00000400u
#define ELB_STATUS_STREAM_ACTIVE_SHIFT          11u
#define ELB_STATUS_STREAM_ACTIVE_MASK           0x00000800u
#define ELB_STATUS_LOOP_LOCK_SHIFT              12u
#define ELB_STATUS_LOOP_LOCK_MASK               0x00007000u
#define ELB_STATUS_GATE_SHIFT                   15u
#define ELB_STATUS_GATE_MASK                    0x00008000u
#define ELB_STATUS_OVER_RANGE_SHIFT             16u
#define ELB_STATUS_OVER_RANGE_MASK              0x000F0000u
#define ELB_STATUS_DEAD_SHIFT                   20u
#define ELB_STATUS_DEAD_MASK                    0x00100000u
#define ELB_STATUS_OVR_RATE_SHIFT               21u
#define ELB_STATUS_OVR_RATE_MASK                0x00200000u
#define ELB_STATUS_FS4_SHIFT                    22u
#define ELB_STATUS_FS4_MASK                     0x00400000u
#define ELB_STATUS_STUCK_SHIFT                  23u
#define ELB_STATUS_STUCK_MASK                   0x00800000u
#define ELB_STATUS_MISSING_SHIFT                24u
#define ELB_STATUS_MISSING_MASK                 0x01000000u

/* CONV_STATUS */
#define ELB_CONV_STATUS                         0x01Cu
#define ELB_CONV_STATUS_RESET                   0x00000000u
#define ELB_CONV_STATUS_FRAME_SHIFT             0u
#define ELB_CONV_STATUS_FRAME_MASK              0x00000003u
#define ELB_CONV_STATUS_OVER_RANGE_SHIFT        2u
#define ELB_CONV_STATUS_OVER_RANGE_MASK         0x0000003Cu
#define ELB_CONV_STATUS_LOOP_LOCK_SHIFT         6u
#define ELB_CONV_STATUS_LOOP_LOCK_MASK          0x000001C0u
#define ELB_CONV_STATUS_GATE_SHIFT              9u
#define ELB_CONV_STATUS_GATE_MASK               0x00000200u
#define ELB_CONV_STATUS_DEAD_SHIFT              10u
#define ELB_CONV_STATUS_DEAD_MASK               0x00000400u
#define ELB_CONV_STATUS_OVR_RATE_SHIFT          11u
#define ELB_CONV_STATUS_OVR_RATE_MASK           0x00000800u
#define ELB_CONV_STATUS_FS4_SHIFT               12u
#define ELB_CONV_STATUS_FS4_MASK                0x00001000u
#define ELB_CONV_STATUS_STUCK_SHIFT             13u
#define ELB_CONV_STATUS_STUCK_MASK              0x00002000u
#define ELB_CONV_STATUS_MISSING_SHIFT           14u
#define ELB_CONV_STATUS_MISSING_MASK            0x00004000u

/* GAIN */
#define ELB_GAIN(k)                             (0x100u + 4u * (uint32_t)(k))
#define ELB_GAIN_RESET                          0x00100000u
#define ELB_GAIN_VALUE_SHIFT                    0u
#define ELB_GAIN_VALUE_MASK                     0x001FFFFFu

/* OFFSET */
#define ELB_OFFSET(k)                           (0x110u + 4u * (uint32_t)(k))
#define ELB_OFFSET_RESET                        0x00000000u
#define ELB_OFFSET_VALUE_SHIFT                  0u
#define ELB_OFFSET_VALUE_MASK                   0xFFFFFFFFu

/* SKEW */
#define ELB_SKEW(k)                             (0x120u + 4u * (uint32_t)(k))
#define ELB_SKEW_RESET                          0x00000000u
#define ELB_SKEW_VALUE_SHIFT                    0u
#define ELB_SKEW_VALUE_MASK                     0xFFFFFFFFu

/* SNAP_GAIN */
#define ELB_SNAP_GAIN(k)                        (0x130u + 4u * (uint32_t)(k))
#define ELB_SNAP_GAIN_RESET                     0x00100000u
#define ELB_SNAP_GAIN_VALUE_SHIFT               0u
#define ELB_SNAP_GAIN_VALUE_MASK                0x001FFFFFu

/* SNAP_OFFSET */
#define ELB_SNAP_OFFSET(k)                      (0x140u + 4u * (uint32_t)(k))
#define ELB_SNAP_OFFSET_RESET                   0x00000000u
#define ELB_SNAP_OFFSET_VALUE_SHIFT             0u
#define ELB_SNAP_OFFSET_VALUE_MASK              0xFFFFFFFFu

/* SNAP_SKEW */
#define ELB_SNAP_SKEW(k)                        (0x150u + 4u * (uint32_t)(k))
#define ELB_SNAP_SKEW_RESET                     0x00000000u
#define ELB_SNAP_SKEW_VALUE_SHIFT               0u
#define ELB_SNAP_SKEW_VALUE_MASK                0xFFFFFFFFu

/* FRAME_CFG */
#define ELB_FRAME_CFG                           0x160u
#define ELB_FRAME_CFG_RESET                     0x00010010u
#define ELB_FRAME_CFG_LENGTH_SHIFT              0u
#define ELB_FRAME_CFG_LENGTH_MASK               0x0000003Fu
#define ELB_FRAME_CFG_BLOCKS_SHIFT              16u
#define ELB_FRAME_CFG_BLOCKS_MASK               0xFFFF0000u

/* LOOP_CTRL */
#define ELB_LOOP_CTRL                           0x164u
#define ELB_LOOP_CTRL_RESET                     0x00000000u
#define ELB_LOOP_CTRL_ENABLE_SHIFT              0u
#define ELB_LOOP_CTRL_ENABLE_MASK               0x00000007u
#define ELB_LOOP_CTRL_HOLD_SHIFT                8u
#define ELB_LOOP_CTRL_HOLD_MASK                 0x00000700u

/* LOOP_ACQ */
#define ELB_LOOP_ACQ                            0x168u
#define ELB_LOOP_ACQ_RESET                      0x000D0C0Cu
#define ELB_LOOP_ACQ_OFFSET_SHIFT               0u
#define ELB_LOOP_ACQ_OFFSET_MASK                0x0000001Fu
#define ELB_LOOP_ACQ_GAIN_SHIFT                 8u
#define ELB_LOOP_ACQ_GAIN_MASK                  0x00001F00u
#define ELB_LOOP_ACQ_SKEW_SHIFT                 16u
#define ELB_LOOP_ACQ_SKEW_MASK                  0x001F0000u

/* LOOP_TRACK */
#define ELB_LOOP_TRACK                          0x16Cu
#define ELB_LOOP_TRACK_RESET                    0x00141414u
#define ELB_LOOP_TRACK_OFFSET_SHIFT             0u
#define ELB_LOOP_TRACK_OFFSET_MASK              0x0000001Fu
#define ELB_LOOP_TRACK_GAIN_SHIFT               8u
#define ELB_LOOP_TRACK_GAIN_MASK                0x00001F00u
#define ELB_LOOP_TRACK_SKEW_SHIFT               16u
#define ELB_LOOP_TRACK_SKEW_MASK                0x001F0000u

/* LOCK_CFG */
#define ELB_LOCK_CFG                            0x170u
#define ELB_LOCK_CFG_RESET                      0x10000410u
#define ELB_LOCK_CFG_STEPS_SHIFT                0u
#define ELB_LOCK_CFG_STEPS_MASK                 0x000000FFu
#define ELB_LOCK_CFG_BALANCE_SHIFT              8u
#define ELB_LOCK_CFG_BALANCE_MASK               0x0000FF00u
#define ELB_LOCK_CFG_ALTERNATION_SHIFT          24u
#define ELB_LOCK_CFG_ALTERNATION_MASK           0xFF000000u

/* RUNAWAY_CFG */
#define ELB_RUNAWAY_CFG                         0x174u
#define ELB_RUNAWAY_CFG_RESET                   0x00000008u
#define ELB_RUNAWAY_CFG_STEPS_SHIFT             0u
#define ELB_RUNAWAY_CFG_STEPS_MASK              0x000000FFu

/* MON_CFG */
#define ELB_MON_CFG                             0x178u
#define ELB_MON_CFG_RESET                       0x00080C06u
#define ELB_MON_CFG_SHORT_SHIFT                 0u
#define ELB_MON_CFG_SHORT_MASK                  0x0000000Fu
#define ELB_MON_CFG_LONG_SHIFT                  8u
#define ELB_MON_CFG_LONG_MASK                   0x00000F00u
#define ELB_MON_CFG_HOLDOFF_SHIFT               16u
#define ELB_MON_CFG_HOLDOFF_MASK                0x00FF0000u

/* MON_LEVEL */
#define ELB_MON_LEVEL                           0x17Cu
#define ELB_MON_LEVEL_RESET                     0x00800010u
#define ELB_MON_LEVEL_DEAD_SHIFT                0u
#define ELB_MON_LEVEL_DEAD_MASK                 0x000007FFu
#define ELB_MON_LEVEL_FS4_SHIFT                 16u
#define ELB_MON_LEVEL_FS4_MASK                  0x00FF0000u

/* MON_OVR */
#define ELB_MON_OVR                             0x180u
#define ELB_MON_OVR_RESET                       0xFFFF0003u
#define ELB_MON_OVR_COUNT_SHIFT                 0u
#define ELB_MON_OVR_COUNT_MASK                  0x000000FFu
#define ELB_MON_OVR_LIMIT_SHIFT                 16u
#define ELB_MON_OVR_LIMIT_MASK                  0xFFFF0000u

/* DWELL_CFG */
#define ELB_DWELL_CFG                           0x184u
#define ELB_DWELL_CFG_RESET                     0x20040010u
#define ELB_DWELL_CFG_OFFSET_SHIFT              0u
#define ELB_DWELL_CFG_OFFSET_MASK               0x000003FFu
#define ELB_DWELL_CFG_GAIN_SHIFT                10u
#define ELB_DWELL_CFG_GAIN_MASK                 0x000FFC00u
#define ELB_DWELL_CFG_SKEW_SHIFT                20u
#define ELB_DWELL_CFG_SKEW_MASK                 0x3FF00000u

/* CHANGE_CFG */
#define ELB_CHANGE_CFG                          0x188u
#define ELB_CHANGE_CFG_RESET                    0x00B00400u
#define ELB_CHANGE_CFG_LENGTH_SHIFT             0u
#define ELB_CHANGE_CFG_LENGTH_MASK              0x00000FFFu
#define ELB_CHANGE_CFG_BOUND_SHIFT              16u
#define ELB_CHANGE_CFG_BOUND_MASK               0x0FFF0000u

/* CENTRE_CFG */
#define ELB_CENTRE_CFG                          0x18Cu
#define ELB_CENTRE_CFG_RESET                    0x08000800u
#define ELB_CENTRE_CFG_GAIN_SHIFT               0u
#define ELB_CENTRE_CFG_GAIN_MASK                0x0000FFFFu
#define ELB_CENTRE_CFG_SKEW_SHIFT               16u
#define ELB_CENTRE_CFG_SKEW_MASK                0xFFFF0000u

/* ALPHA_CFG */
#define ELB_ALPHA_CFG                           0x190u
#define ELB_ALPHA_CFG_RESET                     0x00000000u
#define ELB_ALPHA_CFG_SHIFT0_SHIFT              0u
#define ELB_ALPHA_CFG_SHIFT0_MASK               0x0000000Fu
#define ELB_ALPHA_CFG_NEG0_SHIFT                6u
#define ELB_ALPHA_CFG_NEG0_MASK                 0x00000040u
#define ELB_ALPHA_CFG_ON0_SHIFT                 7u
#define ELB_ALPHA_CFG_ON0_MASK                  0x00000080u
#define ELB_ALPHA_CFG_SHIFT1_SHIFT              8u
#define ELB_ALPHA_CFG_SHIFT1_MASK               0x00000F00u
#define ELB_ALPHA_CFG_NEG1_SHIFT                14u
#define ELB_ALPHA_CFG_NEG1_MASK                 0x00004000u
#define ELB_ALPHA_CFG_ON1_SHIFT                 15u
#define ELB_ALPHA_CFG_ON1_MASK                  0x00008000u
#define ELB_ALPHA_CFG_SHIFT2_SHIFT              16u
#define ELB_ALPHA_CFG_SHIFT2_MASK               0x000F0000u
#define ELB_ALPHA_CFG_NEG2_SHIFT                22u
#define ELB_ALPHA_CFG_NEG2_MASK                 0x00400000u
#define ELB_ALPHA_CFG_ON2_SHIFT                 23u
#define ELB_ALPHA_CFG_ON2_MASK                  0x00800000u

/* OVR_CAPTURE */
#define ELB_OVR_CAPTURE                         0x200u
#define ELB_OVR_CAPTURE_RESET                   0x00000000u
#define ELB_OVR_CAPTURE_OVER_RANGE_SHIFT        0u
#define ELB_OVR_CAPTURE_OVER_RANGE_MASK         0x0000000Fu

/* FRAME_STATUS */
#define ELB_FRAME_STATUS                        0x204u
#define ELB_FRAME_STATUS_RESET                  0x00011000u
#define ELB_FRAME_STATUS_STATE_SHIFT            0u
#define ELB_FRAME_STATUS_STATE_MASK             0x00000003u
#define ELB_FRAME_STATUS_COUNT_SHIFT            2u
#define ELB_FRAME_STATUS_COUNT_MASK             0x0000001Cu
#define ELB_FRAME_STATUS_LENGTH_SHIFT           8u
#define ELB_FRAME_STATUS_LENGTH_MASK            0x00003F00u
#define ELB_FRAME_STATUS_BLOCKS_SHIFT           16u
#define ELB_FRAME_STATUS_BLOCKS_MASK            0xFFFF0000u

/* DROP_COUNT */
#define ELB_DROP_COUNT                          0x208u
#define ELB_DROP_COUNT_RESET                    0x00000000u
#define ELB_DROP_COUNT_COUNT_SHIFT              0u
#define ELB_DROP_COUNT_COUNT_MASK               0x0000FFFFu

/* SCRUB_COUNT */
#define ELB_SCRUB_COUNT                         0x20Cu
#define ELB_SCRUB_COUNT_RESET                   0x00000000u
#define ELB_SCRUB_COUNT_CORRECTIONS_SHIFT       0u
#define ELB_SCRUB_COUNT_CORRECTIONS_MASK        0x0000FFFFu
#define ELB_SCRUB_COUNT_RECOVERIES_SHIFT        16u
#define ELB_SCRUB_COUNT_RECOVERIES_MASK         0xFFFF0000u

/* LOOP_SUMMARY */
#define ELB_LOOP_SUMMARY                        0x210u
#define ELB_LOOP_SUMMARY_RESET                  0x00000008u
#define ELB_LOOP_SUMMARY_LOCK_SHIFT             0u
#define ELB_LOOP_SUMMARY_LOCK_MASK              0x00000007u
#define ELB_LOOP_SUMMARY_GATE_SHIFT             3u
#define ELB_LOOP_SUMMARY_GATE_MASK              0x00000008u

/* MON_STATUS */
#define ELB_MON_STATUS                          0x214u
#define ELB_MON_STATUS_RESET                    0x00000008u
#define ELB_MON_STATUS_DEAD_SHIFT               0u
#define ELB_MON_STATUS_DEAD_MASK                0x00000001u
#define ELB_MON_STATUS_OVR_RATE_SHIFT           1u
#define ELB_MON_STATUS_OVR_RATE_MASK            0x00000002u
#define ELB_MON_STATUS_FS4_SHIFT                2u
#define ELB_MON_STATUS_FS4_MASK                 0x00000004u
#define ELB_MON_STATUS_GATE_SHIFT               3u
#define ELB_MON_STATUS_GATE_MASK                0x00000008u
#define ELB_MON_STATUS_STUCK_SHIFT              4u
#define ELB_MON_STATUS_STUCK_MASK               0x000000F0u
#define ELB_MON_STATUS_MISSING_SHIFT            8u
#define ELB_MON_STATUS_MISSING_MASK             0x00000F00u
#define ELB_MON_STATUS_LEAKY_SHIFT              16u
#define ELB_MON_STATUS_LEAKY_MASK               0xFFFF0000u

/* MON_STUCK01 */
#define ELB_MON_STUCK01                         0x218u
#define ELB_MON_STUCK01_RESET                   0x00000000u
#define ELB_MON_STUCK01_SUB0_SHIFT              0u
#define ELB_MON_STUCK01_SUB0_MASK               0x00000FFFu
#define ELB_MON_STUCK01_SUB1_SHIFT              16u
#define ELB_MON_STUCK01_SUB1_MASK               0x0FFF0000u

/* MON_STUCK23 */
#define ELB_MON_STUCK23                         0x21Cu
#define ELB_MON_STUCK23_RESET                   0x00000000u
#define ELB_MON_STUCK23_SUB2_SHIFT              0u
#define ELB_MON_STUCK23_SUB2_MASK               0x00000FFFu
#define ELB_MON_STUCK23_SUB3_SHIFT              16u
#define ELB_MON_STUCK23_SUB3_MASK               0x0FFF0000u

/* MON_MISSING */
#define ELB_MON_MISSING                         0x220u
#define ELB_MON_MISSING_RESET                   0x00000000u
#define ELB_MON_MISSING_SUB0_SHIFT              0u
#define ELB_MON_MISSING_SUB0_MASK               0x000000FFu
#define ELB_MON_MISSING_SUB1_SHIFT              8u
#define ELB_MON_MISSING_SUB1_MASK               0x0000FF00u
#define ELB_MON_MISSING_SUB2_SHIFT              16u
#define ELB_MON_MISSING_SUB2_MASK               0x00FF0000u
#define ELB_MON_MISSING_SUB3_SHIFT              24u
#define ELB_MON_MISSING_SUB3_MASK               0xFF000000u

/* LOOP_STATE */
#define ELB_LOOP_STATE(k)                       (0x240u + 4u * (uint32_t)(k))
#define ELB_LOOP_STATE_RESET_OFFSET             0x00000C00u
#define ELB_LOOP_STATE_RESET_GAIN               0x00000C00u
#define ELB_LOOP_STATE_RESET_SKEW               0x00000D00u
#define ELB_LOOP_STATE_RESET_REFERENCE          0x00000000u
#define ELB_LOOP_STATE_LOCKED_SHIFT             0u
#define ELB_LOOP_STATE_LOCKED_MASK              0x00000001u
#define ELB_LOOP_STATE_EXPONENT_SHIFT           8u
#define ELB_LOOP_STATE_EXPONENT_MASK            0x00001F00u
#define ELB_LOOP_STATE_ALTERNATION_SHIFT        16u
#define ELB_LOOP_STATE_ALTERNATION_MASK         0x00FF0000u
#define ELB_LOOP_STATE_CLAMP_SHIFT              24u
#define ELB_LOOP_STATE_CLAMP_MASK               0xFF000000u

/* LOOP_GEAR */
#define ELB_LOOP_GEAR(k)                        (0x280u + 4u * (uint32_t)(k))
#define ELB_LOOP_GEAR_RESET                     0x00000000u
#define ELB_LOOP_GEAR_GEAR_SHIFT                0u
#define ELB_LOOP_GEAR_GEAR_MASK                 0x0000000Fu
#define ELB_LOOP_GEAR_DROPS_SHIFT               4u
#define ELB_LOOP_GEAR_DROPS_MASK                0x000000F0u
#define ELB_LOOP_GEAR_DWELL_SHIFT               12u
#define ELB_LOOP_GEAR_DWELL_MASK                0x3FFFF000u

/* Sub-converters, loop types and coefficient indices */
#define ELB_SUBADCS                             4u
#define ELB_LOOP_OFFSET                         0u
#define ELB_LOOP_GAIN                           1u
#define ELB_LOOP_SKEW                           2u
#define ELB_COEF(t, k)                          (4u * (uint32_t)(t) + (uint32_t)(k))

/* Gain: unsigned Q1.20 */
#define ELB_GAIN_FRAC                           20u
#define ELB_GAIN_ONE                            1048576u
#define ELB_GAIN_MIN                            985662u
#define ELB_GAIN_MAX                            1111490u

/* Offset: signed, output LSB with 9 fraction bits */
#define ELB_OFFSET_FRAC                         9u
#define ELB_OFFSET_MIN                          (-32768)
#define ELB_OFFSET_MAX                          32768

/* Skew: signed, aggregate sample period with 20 fraction bits, GOS only */
#define ELB_SKEW_FRAC                           20u
#define ELB_SKEW_MIN                            (-20971)
#define ELB_SKEW_MAX                            20971

/* Legal ranges of the configuration fields */
#define ELB_FRAME_CFG_LENGTH_MIN                1u
#define ELB_FRAME_CFG_LENGTH_MAX                32u
#define ELB_FRAME_CFG_BLOCKS_MIN                1u
#define ELB_LOOP_EXPONENT_MIN                   12u
#define ELB_LOOP_EXPONENT_MAX                   20u
#define ELB_DWELL_MIN                           1u
#define ELB_DWELL_MAX                           1023u
#define ELB_CHANGE_CFG_LENGTH_MIN               16u
#define ELB_CHANGE_CFG_LENGTH_MAX               4095u
#define ELB_COUNT_MAX                           65535u

/* Place a value in a field */
#define ELB_FIELD(reg_field, value) \
  (((uint32_t)(value) << reg_field##_SHIFT) & reg_field##_MASK)
#define ELB_FRAME_CFG_VALUE(length, blocks) \
  (ELB_FIELD(ELB_FRAME_CFG_LENGTH, length) | ELB_FIELD(ELB_FRAME_CFG_BLOCKS, blocks))

#endif /* ELB_TIADC_REGS_H */
