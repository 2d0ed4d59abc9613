/* Elbeuf-TIADC register map: byte offsets from the block base, fields and reset values */
#ifndef ELB_TIADC_REGS_H
#define ELB_TIADC_REGS_H

#include <stdint.h>

/* System registers, answered without wait states */
#define ELB_ID                      0x000u
#define ELB_VERSION                 0x004u
#define ELB_ALARM                   0x010u
#define ELB_ALARM_MASK              0x014u
#define ELB_STATUS                  0x018u
#define ELB_CONV_STATUS             0x01Cu

/* Converter registers, carried by the register bridge */
#define ELB_GAIN(k)                 (0x100u + 4u * (uint32_t)(k))
#define ELB_OFFSET(k)               (0x110u + 4u * (uint32_t)(k))
#define ELB_SKEW(k)                 (0x120u + 4u * (uint32_t)(k))
#define ELB_SNAP_GAIN(k)            (0x130u + 4u * (uint32_t)(k))
#define ELB_SNAP_OFFSET(k)          (0x140u + 4u * (uint32_t)(k))
#define ELB_SNAP_SKEW(k)            (0x150u + 4u * (uint32_t)(k))
#define ELB_FRAME_CFG               0x160u
#define ELB_LOOP_CTRL               0x164u
#define ELB_LOOP_ACQ                0x168u
#define ELB_LOOP_TRACK              0x16Cu
#define ELB_LOCK_CFG                0x170u
#define ELB_RUNAWAY_CFG             0x174u
#define ELB_MON_CFG                 0x178u
#define ELB_MON_LEVEL               0x17Cu
#define ELB_MON_OVR                 0x180u
#define ELB_DWELL_CFG               0x184u
#define ELB_CHANGE_CFG              0x188u
#define ELB_CENTRE_CFG              0x18Cu
#define ELB_OVR_CAPTURE             0x200u
#define ELB_FRAME_STATUS            0x204u
#define ELB_DROP_COUNT              0x208u
#define ELB_SCRUB_COUNT             0x20Cu
#define ELB_LOOP_SUMMARY            0x210u
#define ELB_MON_STATUS              0x214u
#define ELB_MON_STUCK01             0x218u
#define ELB_MON_STUCK23             0x21Cu
#define ELB_MON_MISSING             0x220u
#define ELB_LOOP_STATE(c)           (0x240u + 4u * (uint32_t)(c))
#define ELB_LOOP_GEAR(c)            (0x280u + 4u * (uint32_t)(c))

#define ELB_SUBADCS                 4u

/* ID and VERSION */
#define ELB_ID_VALUE_GOS            0x454C4201u
#define ELB_ID_VALUE_GO             0x454C4200u
#define ELB_ID_SKEW                 (1u << 0)
#define ELB_VERSION_VALUE           0x00020000u

/* ALARM (write one to clear) and ALARM_MASK */
#define ELB_ALARM_OVERFLOW          (1u << 0)
#define ELB_ALARM_UNDERFLOW         (1u << 1)
#define ELB_ALARM_FRAME             (1u << 2)
#define ELB_ALARM_OVER_RANGE        (1u << 3)
#define ELB_ALARM_DEAD              (1u << 4)
#define ELB_ALARM_OVR_RATE          (1u << 5)
#define ELB_ALARM_FS4               (1u << 6)
#define ELB_ALARM_STUCK             (1u << 7)
#define ELB_ALARM_MISSING           (1u << 8)
#define ELB_ALARM_RUNAWAY           (1u << 9)
#define ELB_ALARM_TMR               (1u << 10)
#define ELB_ALARM_DROP              (1u << 11)
#define ELB_ALARM_ALL               0x00000FFFu
#define ELB_ALARM_RESET             0x00000000u
#define ELB_ALARM_MASK_RESET        0x00000FFFu

/* STATUS, the same value as the status port */
#define ELB_STATUS_LEVEL_SHIFT      0u
#define ELB_STATUS_LEVEL_MASK       0x0000007Fu
#define ELB_STATUS_OVERFLOW         (1u << 7)
#define ELB_STATUS_UNDERFLOW        (1u << 8)
#define ELB_STATUS_FRAME_LOCK       (1u << 9)
#define ELB_STATUS_CONV_READY       (1u << 10)
#define ELB_STATUS_STREAM_ACTIVE    (1u << 11)
#define ELB_STATUS_LOOP_LOCK_SHIFT  12u
#define ELB_STATUS_LOOP_LOCK_MASK   0x00007000u
#define ELB_STATUS_GATE             (1u << 15)
#define ELB_STATUS_OVER_RANGE_SHIFT 16u
#define ELB_STATUS_OVER_RANGE_MASK  0x000F0000u
#define ELB_STATUS_DEAD             (1u << 20)
#define ELB_STATUS_OVR_RATE         (1u << 21)
#define ELB_STATUS_FS4              (1u << 22)
#define ELB_STATUS_STUCK            (1u << 23)
#define ELB_STATUS_MISSING          (1u << 24)

/* CONV_STATUS and FRAME_STATUS */
#define ELB_FRAME_SEARCH            0u
#define ELB_FRAME_CONFIRM           1u
#define ELB_FRAME_LOCKED            2u
#define ELB_CONV_STATUS_FRAME_MASK  0x00000003u
#define ELB_CONV_STATUS_OVR_SHIFT   2u
#define ELB_CONV_STATUS_OVR_MASK    0x0000003Cu
#define ELB_CONV_STATUS_LOCK_SHIFT  6u
#define ELB_CONV_STATUS_LOCK_MASK   0x000001C0u
#define ELB_CONV_STATUS_GATE        (1u << 9)
#define ELB_CONV_STATUS_DEAD        (1u << 10)
#define ELB_CONV_STATUS_OVR_RATE    (1u << 11)
#define ELB_CONV_STATUS_FS4         (1u << 12)
#define ELB_CONV_STATUS_STUCK       (1u << 13)
#define ELB_CONV_STATUS_MISSING     (1u << 14)
#define ELB_CONV_STATUS_RESET       0x00000000u

#define ELB_FRAME_STATUS_STATE_MASK 0x00000003u
#define ELB_FRAME_STATUS_COUNT_SHIFT 2u
#define ELB_FRAME_STATUS_COUNT_MASK 0x0000001Cu
#define ELB_FRAME_STATUS_LEN_SHIFT  8u
#define ELB_FRAME_STATUS_LEN_MASK   0x00003F00u
#define ELB_FRAME_STATUS_BLOCKS_SHIFT 16u
#define ELB_FRAME_STATUS_BLOCKS_MASK 0xFFFF0000u
#define ELB_FRAME_STATUS_RESET      0x00011000u

/* DROP_COUNT saturates */
#define ELB_DROP_COUNT_MAX          65535u

/* OVR_CAPTURE (write one to clear), bit k for sub-converter k */
#define ELB_OVR_CAPTURE_MASK        0x0000000Fu

/* Gain: unsigned Q1.20 */
#define ELB_GAIN_FRAC               20u
#define ELB_GAIN_ONE                1048576u
#define ELB_GAIN_MIN                985662u
#define ELB_GAIN_MAX                1111490u
#define ELB_GAIN_RESET              ELB_GAIN_ONE

/* Offset: signed, output LSB with 9 fraction bits, sign-extended to 32 bits */
#define ELB_OFFSET_FRAC             9u
#define ELB_OFFSET_MIN              (-32768)
#define ELB_OFFSET_MAX              32768
#define ELB_OFFSET_RESET            0

/* Skew: signed, aggregate sample period with 20 fraction bits, GOS only */
#define ELB_SKEW_FRAC               20u
#define ELB_SKEW_MIN                (-20971)
#define ELB_SKEW_MAX                20971
#define ELB_SKEW_RESET              0

/* FRAME_CFG: block length L in bits 5:0, blocks per frame M in bits 31:16 */
#define ELB_FRAME_CFG_LEN_SHIFT     0u
#define ELB_FRAME_CFG_LEN_MASK      0x0000003Fu
#define ELB_FRAME_CFG_BLOCKS_SHIFT  16u
#define ELB_FRAME_CFG_BLOCKS_MASK   0xFFFF0000u
#define ELB_FRAME_CFG_LEN_MIN       1u
#define ELB_FRAME_CFG_LEN_MAX       32u
#define ELB_FRAME_CFG_BLOCKS_MIN    1u
#define ELB_FRAME_CFG_RESET         0x00010010u
#define ELB_FRAME_CFG_VALUE(len, blocks) \
  ((((uint32_t)(blocks) << ELB_FRAME_CFG_BLOCKS_SHIFT) & ELB_FRAME_CFG_BLOCKS_MASK) | \
   (((uint32_t)(len) << ELB_FRAME_CFG_LEN_SHIFT) & ELB_FRAME_CFG_LEN_MASK))

/* Loops: offset, gain and skew, in LOOP_CTRL, LOOP_ACQ, LOOP_TRACK, LOOP_SUMMARY and status */
#define ELB_LOOP_OFFSET             0u
#define ELB_LOOP_GAIN               1u
#define ELB_LOOP_SKEW               2u
#define ELB_LOOP_CTRL_ENABLE(t)     (1u << (t))
#define ELB_LOOP_CTRL_HOLD(t)       (1u << (8u + (t)))
#define ELB_LOOP_CTRL_RESET         0x00000000u
#define ELB_LOOP_EXP_SHIFT(t)       (8u * (t))
#define ELB_LOOP_EXP_MASK(t)        (0x1Fu << (8u * (t)))
#define ELB_LOOP_EXP_MIN            12u
#define ELB_LOOP_EXP_MAX            20u
#define ELB_LOOP_ACQ_RESET          0x000D0C0Cu
#define ELB_LOOP_TRACK_RESET        0x00141414u

/* LOCK_CFG: lock block N_lock, balance bound B (at most N_lock), alternation count */
#define ELB_LOCK_CFG_STEPS_SHIFT    0u
#define ELB_LOCK_CFG_STEPS_MASK     0x000000FFu
#define ELB_LOCK_CFG_BALANCE_SHIFT  8u
#define ELB_LOCK_CFG_BALANCE_MASK   0x0000FF00u
#define ELB_LOCK_CFG_ALT_SHIFT      24u
#define ELB_LOCK_CFG_ALT_MASK       0xFF000000u
#define ELB_LOCK_CFG_STEPS_MIN      2u
#define ELB_LOCK_CFG_ALT_MIN        2u
#define ELB_LOCK_CFG_RESET          0x10000410u

/* DWELL_CFG: dwell D of loop t in steps, gear g held for D << g steps */
#define ELB_DWELL_SHIFT(t)          (10u * (t))
#define ELB_DWELL_MASK(t)           (0x3FFu << (10u * (t)))
#define ELB_DWELL_MIN               1u
#define ELB_DWELL_MAX               1023u
#define ELB_DWELL_CFG_RESET         0x20040010u

/* CHANGE_CFG: change block length C and bound E, 1 <= E < C */
#define ELB_CHANGE_CFG_LENGTH_SHIFT 0u
#define ELB_CHANGE_CFG_LENGTH_MASK  0x00000FFFu
#define ELB_CHANGE_CFG_BOUND_SHIFT  16u
#define ELB_CHANGE_CFG_BOUND_MASK   0x0FFF0000u
#define ELB_CHANGE_CFG_LENGTH_MIN   16u
#define ELB_CHANGE_CFG_LENGTH_MAX   4095u
#define ELB_CHANGE_CFG_RESET        0x00B00400u

/* CENTRE_CFG: dead bands of the gain and skew sets in raw coefficient units */
#define ELB_CENTRE_CFG_GAIN_SHIFT   0u
#define ELB_CENTRE_CFG_GAIN_MASK    0x0000FFFFu
#define ELB_CENTRE_CFG_SKEW_SHIFT   16u
#define ELB_CENTRE_CFG_SKEW_MASK    0xFFFF0000u
#define ELB_CENTRE_CFG_RESET        0x08000800u
#define ELB_RUNAWAY_CFG_RESET       0x00000008u

/* Monitor configuration */
#define ELB_MON_CFG_SHORT_SHIFT     0u
#define ELB_MON_CFG_LONG_SHIFT      8u
#define ELB_MON_CFG_HOLDOFF_SHIFT   16u
#define ELB_MON_CFG_RESET           0x00080C06u
#define ELB_MON_LEVEL_DEAD_MASK     0x000007FFu
#define ELB_MON_LEVEL_FS4_SHIFT     16u
#define ELB_MON_LEVEL_RESET         0x00800010u
#define ELB_MON_OVR_COUNT_MASK      0x000000FFu
#define ELB_MON_OVR_LIMIT_SHIFT     16u
#define ELB_MON_OVR_RESET           0xFFFF0003u

/* SCRUB_COUNT: corrections in bits 15:0, recoveries in bits 31:16, cleared by writing bit 0 or 16 */
#define ELB_SCRUB_CLEAR_CORRECTIONS (1u << 0)
#define ELB_SCRUB_CLEAR_RECOVERIES  (1u << 16)

/* LOOP_SUMMARY and MON_STATUS */
#define ELB_LOOP_SUMMARY_GATE       (1u << 3)
#define ELB_MON_STATUS_DEAD         (1u << 0)
#define ELB_MON_STATUS_OVR_RATE     (1u << 1)
#define ELB_MON_STATUS_FS4          (1u << 2)
#define ELB_MON_STATUS_GATE         (1u << 3)
#define ELB_MON_STATUS_STUCK_SHIFT  4u
#define ELB_MON_STATUS_MISSING_SHIFT 8u
#define ELB_MON_STATUS_LEAKY_SHIFT  16u

/* LOOP_STATE(c) and LOOP_GEAR(c): c = 0..3 offsets, 4..7 gains, 8..11 skews. g_0 and s_0
   (c = 4 and 8) have no loop state and read 0 */
#define ELB_LOOP_STATE_LOCKED       (1u << 0)
#define ELB_LOOP_STATE_EXP_SHIFT    8u
#define ELB_LOOP_STATE_EXP_MASK     0x00001F00u
#define ELB_LOOP_STATE_ALT_SHIFT    16u
#define ELB_LOOP_STATE_ALT_MASK     0x00FF0000u
#define ELB_LOOP_STATE_CLAMP_SHIFT  24u
#define ELB_LOOP_STATE_CLAMP_MASK   0xFF000000u
#define ELB_LOOP_GEAR_GEAR_SHIFT    0u
#define ELB_LOOP_GEAR_GEAR_MASK     0x0000000Fu
#define ELB_LOOP_GEAR_DROPS_SHIFT   4u
#define ELB_LOOP_GEAR_DROPS_MASK    0x000000F0u
#define ELB_LOOP_GEAR_DWELL_SHIFT   12u
#define ELB_LOOP_GEAR_DWELL_MASK    0x3FFFF000u

#endif /* ELB_TIADC_REGS_H */
