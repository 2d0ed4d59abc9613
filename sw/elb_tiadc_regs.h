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
#define ELB_OVR_CAPTURE             0x200u
#define ELB_FRAME_STATUS            0x204u
#define ELB_DROP_COUNT              0x208u

#define ELB_SUBADCS                 4u

/* ID and VERSION */
#define ELB_ID_VALUE_GOS            0x454C4201u
#define ELB_ID_VALUE_GO             0x454C4200u
#define ELB_ID_SKEW                 (1u << 0)
#define ELB_VERSION_VALUE           0x00010000u

/* ALARM (write one to clear) and ALARM_MASK */
#define ELB_ALARM_OVERFLOW          (1u << 0)
#define ELB_ALARM_UNDERFLOW         (1u << 1)
#define ELB_ALARM_FRAME             (1u << 2)
#define ELB_ALARM_OVER_RANGE        (1u << 3)
#define ELB_ALARM_ALL               0x0000000Fu
#define ELB_ALARM_RESET             0x00000000u
#define ELB_ALARM_MASK_RESET        0x0000000Fu

/* STATUS, the same value as the status port */
#define ELB_STATUS_LEVEL_SHIFT      0u
#define ELB_STATUS_LEVEL_MASK       0x0000007Fu
#define ELB_STATUS_OVERFLOW         (1u << 7)
#define ELB_STATUS_UNDERFLOW        (1u << 8)
#define ELB_STATUS_FRAME_LOCK       (1u << 9)
#define ELB_STATUS_CONV_READY       (1u << 10)
#define ELB_STATUS_STREAM_ACTIVE    (1u << 11)
#define ELB_STATUS_OVER_RANGE_SHIFT 16u
#define ELB_STATUS_OVER_RANGE_MASK  0x000F0000u

/* CONV_STATUS and FRAME_STATUS */
#define ELB_FRAME_SEARCH            0u
#define ELB_FRAME_CONFIRM           1u
#define ELB_FRAME_LOCKED            2u
#define ELB_CONV_STATUS_FRAME_MASK  0x00000003u
#define ELB_CONV_STATUS_OVR_SHIFT   2u
#define ELB_CONV_STATUS_OVR_MASK    0x0000003Cu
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

#endif /* ELB_TIADC_REGS_H */
