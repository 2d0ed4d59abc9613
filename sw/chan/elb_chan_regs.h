/* Elbeuf channelizer register map: byte offsets from the block base, reset values and fields */
#ifndef ELB_CHAN_REGS_H
#define ELB_CHAN_REGS_H

#include <stdint.h>

/* Every register has its offset (ELB_CHAN_<register>, or ELB_CHAN_GAIN(c) for the gains) and
   reset value (ELB_CHAN_<register>_RESET), and every field its shift and in-place mask
   (ELB_CHAN_<register>_<field>_SHIFT and _MASK), under the names of the specification. */

#define ELB_CHAN_CHANNELS                       32u
#define ELB_CHAN_PORT_CHANNELS                  16u

/* ID */
#define ELB_CHAN_ID                             0x000u
#define ELB_CHAN_ID_RESET                       0x454C4243u

/* VERSION */
#define ELB_CHAN_VERSION                        0x004u
#define ELB_CHAN_VERSION_RESET                  0x00010000u

/* CONTROL: REALIGN requests a new alignment when written as 1 and reads 0 */
#define ELB_CHAN_CONTROL                        0x008u
#define ELB_CHAN_CONTROL_RESET                  0x00000001u
#define ELB_CHAN_CONTROL_ENABLE_SHIFT           0u
#define ELB_CHAN_CONTROL_ENABLE_MASK            0x00000001u
#define ELB_CHAN_CONTROL_REALIGN_SHIFT          1u
#define ELB_CHAN_CONTROL_REALIGN_MASK           0x00000002u

/* BLOCK_LEN: expected beats per input block, 0 turns the block checks off */
#define ELB_CHAN_BLOCK_LEN                      0x00Cu
#define ELB_CHAN_BLOCK_LEN_RESET                0x00000010u
#define ELB_CHAN_BLOCK_LEN_LENGTH_SHIFT         0u
#define ELB_CHAN_BLOCK_LEN_LENGTH_MASK          0x000003FFu

/* CHAN_MASK: bit c enables channel c */
#define ELB_CHAN_CHAN_MASK                      0x010u
#define ELB_CHAN_CHAN_MASK_RESET                0xFFFFFFFFu
#define ELB_CHAN_CHAN_MASK_ENABLE_SHIFT         0u
#define ELB_CHAN_CHAN_MASK_ENABLE_MASK          0xFFFFFFFFu

/* STATUS, also driven on the status port */
#define ELB_CHAN_STATUS                         0x014u
#define ELB_CHAN_STATUS_RESET                   0x00000000u
#define ELB_CHAN_STATUS_ENABLED_SHIFT           0u
#define ELB_CHAN_STATUS_ENABLED_MASK            0x00000001u
#define ELB_CHAN_STATUS_ALIGNED_SHIFT           1u
#define ELB_CHAN_STATUS_ALIGNED_MASK            0x00000002u
#define ELB_CHAN_STATUS_HISTORY_FULL_SHIFT      2u
#define ELB_CHAN_STATUS_HISTORY_FULL_MASK       0x00000004u
#define ELB_CHAN_STATUS_SLOTS0_SHIFT            4u
#define ELB_CHAN_STATUS_SLOTS0_MASK             0x00000070u
#define ELB_CHAN_STATUS_SLOTS1_SHIFT            8u
#define ELB_CHAN_STATUS_SLOTS1_MASK             0x00000700u
#define ELB_CHAN_STATUS_ALARM_SHIFT             12u
#define ELB_CHAN_STATUS_ALARM_MASK              0x0000F000u

/* ALARM, write 1 to clear */
#define ELB_CHAN_ALARM                          0x018u
#define ELB_CHAN_ALARM_RESET                    0x00000000u
#define ELB_CHAN_ALARM_ALIGN_SHIFT              0u
#define ELB_CHAN_ALARM_ALIGN_MASK               0x00000001u
#define ELB_CHAN_ALARM_OVERFLOW0_SHIFT          1u
#define ELB_CHAN_ALARM_OVERFLOW0_MASK           0x00000002u
#define ELB_CHAN_ALARM_OVERFLOW1_SHIFT          2u
#define ELB_CHAN_ALARM_OVERFLOW1_MASK           0x00000004u
#define ELB_CHAN_ALARM_SATURATION_SHIFT         3u
#define ELB_CHAN_ALARM_SATURATION_MASK          0x00000008u

/* ALARM_MASK: bit i enables ALARM bit i onto alarm_irq */
#define ELB_CHAN_ALARM_MASK                     0x01Cu
#define ELB_CHAN_ALARM_MASK_RESET               0x0000000Fu
#define ELB_CHAN_ALARM_MASK_ENABLE_SHIFT        0u
#define ELB_CHAN_ALARM_MASK_ENABLE_MASK         0x0000000Fu

/* Counters: stop at all ones, any write clears */
#define ELB_CHAN_ALIGN_ERRORS                    0x020u
#define ELB_CHAN_ALIGN_ERRORS_RESET              0x00000000u
#define ELB_CHAN_ALIGN_ERRORS_COUNT_SHIFT        0u
#define ELB_CHAN_ALIGN_ERRORS_COUNT_MASK         0xFFFFFFFFu

#define ELB_CHAN_BREAKS                          0x024u
#define ELB_CHAN_BREAKS_RESET                    0x00000000u
#define ELB_CHAN_BREAKS_COUNT_SHIFT              0u
#define ELB_CHAN_BREAKS_COUNT_MASK               0xFFFFFFFFu

#define ELB_CHAN_DROPS0                          0x028u
#define ELB_CHAN_DROPS0_RESET                    0x00000000u
#define ELB_CHAN_DROPS0_COUNT_SHIFT              0u
#define ELB_CHAN_DROPS0_COUNT_MASK               0xFFFFFFFFu

#define ELB_CHAN_DROPS1                          0x02Cu
#define ELB_CHAN_DROPS1_RESET                    0x00000000u
#define ELB_CHAN_DROPS1_COUNT_SHIFT              0u
#define ELB_CHAN_DROPS1_COUNT_MASK               0xFFFFFFFFu

#define ELB_CHAN_SATURATIONS                     0x030u
#define ELB_CHAN_SATURATIONS_RESET               0x00000000u
#define ELB_CHAN_SATURATIONS_COUNT_SHIFT         0u
#define ELB_CHAN_SATURATIONS_COUNT_MASK          0xFFFFFFFFu

#define ELB_CHAN_UPSETS                          0x034u
#define ELB_CHAN_UPSETS_RESET                    0x00000000u
#define ELB_CHAN_UPSETS_COUNT_SHIFT              0u
#define ELB_CHAN_UPSETS_COUNT_MASK               0xFFFFFFFFu

/* GAIN(c): channel gain, unsigned 4.12 */
#define ELB_CHAN_GAIN(c)                        (0x100u + 4u * (uint32_t)(c))
#define ELB_CHAN_GAIN_RESET                     0x00001000u
#define ELB_CHAN_GAIN_GAIN_SHIFT                0u
#define ELB_CHAN_GAIN_GAIN_MASK                 0x0000FFFFu
#define ELB_CHAN_GAIN_ONE                       0x1000u

/* Place a value in a field */
#define ELB_CHAN_FIELD(reg_field, value) \
  (((uint32_t)(value) << reg_field##_SHIFT) & reg_field##_MASK)

#endif /* ELB_CHAN_REGS_H */
