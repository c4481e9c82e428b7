#ifndef CSW_HDR_REGS_H
#define CSW_HDR_REGS_H

#include <stdint.h>

/* Register offsets */
#define CSW_HDR_ID_OFFSET              0x000u
#define CSW_HDR_VERSION_OFFSET         0x004u
#define CSW_HDR_CAPS0_OFFSET           0x008u
#define CSW_HDR_CAPS1_OFFSET           0x00Cu
#define CSW_HDR_IRQ_ENABLE_OFFSET      0x010u
#define CSW_HDR_STATUS_OFFSET          0x014u
#define CSW_HDR_ERROR_OFFSET           0x018u
#define CSW_HDR_DESC_CTRL_OFFSET       0x100u
#define CSW_HDR_DESC_SIZE_OFFSET       0x104u
#define CSW_HDR_DESC_RAW_STRIDE_OFFSET 0x108u
#define CSW_HDR_DESC_OUT_STRIDE_OFFSET 0x10Cu
#define CSW_HDR_DESC_EXP_LO_OFFSET(i)  (0x110u + 8u * (uint32_t)(i))
#define CSW_HDR_DESC_EXP_HI_OFFSET(i)  (0x114u + 8u * (uint32_t)(i))
#define CSW_HDR_DESC_PREV_LO_OFFSET    0x130u
#define CSW_HDR_DESC_PREV_HI_OFFSET    0x134u
#define CSW_HDR_DESC_OUT_LO_OFFSET     0x138u
#define CSW_HDR_DESC_OUT_HI_OFFSET     0x13Cu
#define CSW_HDR_DESC_PUSH_OFFSET       0x180u
#define CSW_HDR_DONE_HEAD_OFFSET       0x200u
#define CSW_HDR_DONE_POP_OFFSET        0x204u
#define CSW_HDR_DONE_GHOST_OFFSET      0x208u
#define CSW_HDR_DONE_CLIPPED_OFFSET    0x20Cu
#define CSW_HDR_DONE_MOTION_OFFSET     0x210u

/* Fixed values */
#define CSW_HDR_ID_VALUE      0x43534844u
#define CSW_HDR_VERSION_VALUE 0x00000001u

/* VERSION, 0.1 until release */
#define CSW_HDR_VERSION_MAJOR_SHIFT 16u
#define CSW_HDR_VERSION_MAJOR_MASK  0xFFFF0000u
#define CSW_HDR_VERSION_MINOR_SHIFT 0u
#define CSW_HDR_VERSION_MINOR_MASK  0x0000FFFFu
#define CSW_HDR_VERSION_MAJOR_VALUE 0u
#define CSW_HDR_VERSION_MINOR_VALUE 1u

/* Queue depths and limits */
#define CSW_HDR_DESC_QUEUE_DEPTH 8u
#define CSW_HDR_DONE_QUEUE_DEPTH 8u
#define CSW_HDR_MAX_EXPOSURES    4u
#define CSW_HDR_PARAM_SETS       4u
#define CSW_HDR_ADDR_ALIGN       256u
#define CSW_HDR_WIDTH_ALIGN      16u

/* CAPS0 */
#define CSW_HDR_CAPS0_LANES_SHIFT      0u
#define CSW_HDR_CAPS0_LANES_MASK       0x000000FFu
#define CSW_HDR_CAPS0_EXPOSURES_SHIFT  8u
#define CSW_HDR_CAPS0_EXPOSURES_MASK   0x00000F00u
#define CSW_HDR_CAPS0_PARAM_SETS_SHIFT 12u
#define CSW_HDR_CAPS0_PARAM_SETS_MASK  0x0000F000u

/* CAPS1 */
#define CSW_HDR_CAPS1_MAX_WIDTH_SHIFT  0u
#define CSW_HDR_CAPS1_MAX_WIDTH_MASK   0x0000FFFFu
#define CSW_HDR_CAPS1_MAX_HEIGHT_SHIFT 16u
#define CSW_HDR_CAPS1_MAX_HEIGHT_MASK  0xFFFF0000u

/* IRQ_ENABLE */
#define CSW_HDR_IRQ_ENABLE_DONE  0x00000001u
#define CSW_HDR_IRQ_ENABLE_ERROR 0x00000002u

/* STATUS */
#define CSW_HDR_STATUS_BUSY             0x00000002u
#define CSW_HDR_STATUS_DESC_FULL        0x00000004u
#define CSW_HDR_STATUS_SET_LOCKED_SHIFT 4u
#define CSW_HDR_STATUS_SET_LOCKED_MASK  0x000000F0u
#define CSW_HDR_STATUS_SET_LOCKED(s)    (0x00000010u << (uint32_t)(s))
#define CSW_HDR_STATUS_DESC_COUNT_SHIFT 8u
#define CSW_HDR_STATUS_DESC_COUNT_MASK  0x00000F00u
#define CSW_HDR_STATUS_DONE_COUNT_SHIFT 16u
#define CSW_HDR_STATUS_DONE_COUNT_MASK  0x000F0000u
#define CSW_HDR_STATUS_IRQ              0x01000000u

/* ERROR, write 1 to clear */
#define CSW_HDR_ERROR_QUEUE_OVERFLOW 0x00000001u
#define CSW_HDR_ERROR_CONFIG         0x00000002u
#define CSW_HDR_ERROR_READ           0x00000004u
#define CSW_HDR_ERROR_WRITE          0x00000008u
#define CSW_HDR_ERROR_LOCKED         0x00000010u
#define CSW_HDR_ERROR_ALL            0x0000001Fu

/* DESC_CTRL */
#define CSW_HDR_DESC_CTRL_EXPOSURES_SHIFT 0u
#define CSW_HDR_DESC_CTRL_EXPOSURES_MASK  0x00000007u
#define CSW_HDR_DESC_CTRL_FORMAT_SHIFT    4u
#define CSW_HDR_DESC_CTRL_FORMAT_MASK     0x00000070u
#define CSW_HDR_DESC_CTRL_TEMPORAL        0x00000100u
#define CSW_HDR_DESC_CTRL_GHOST_POLICY    0x00000200u
#define CSW_HDR_DESC_CTRL_BARRIER         0x00000400u
#define CSW_HDR_DESC_CTRL_SET_SHIFT       12u
#define CSW_HDR_DESC_CTRL_SET_MASK        0x00003000u
#define CSW_HDR_DESC_CTRL_TAG_SHIFT       16u
#define CSW_HDR_DESC_CTRL_TAG_MASK        0x00FF0000u

#define CSW_HDR_FORMAT_10 0u
#define CSW_HDR_FORMAT_12 1u
#define CSW_HDR_FORMAT_14 2u
#define CSW_HDR_FORMAT_16 3u

#define CSW_HDR_GHOST_POLICY_KEEP  0u
#define CSW_HDR_GHOST_POLICY_SHORT 1u

/* DESC_SIZE */
#define CSW_HDR_DESC_SIZE_WIDTH_SHIFT  0u
#define CSW_HDR_DESC_SIZE_WIDTH_MASK   0x0000FFFFu
#define CSW_HDR_DESC_SIZE_HEIGHT_SHIFT 16u
#define CSW_HDR_DESC_SIZE_HEIGHT_MASK  0xFFFF0000u

/* DESC_RAW_STRIDE and DESC_OUT_STRIDE, in bytes */
#define CSW_HDR_DESC_STRIDE_MASK 0x00FFFFFFu

/* The HI words of DESC_EXP, DESC_PREV and DESC_OUT hold address bits 39:32 */
#define CSW_HDR_DESC_ADDR_HI_MASK 0x000000FFu

/* DONE_HEAD completion record */
#define CSW_HDR_DONE_VALID        0x00000001u
#define CSW_HDR_DONE_CONFIG_ERROR 0x00000004u
#define CSW_HDR_DONE_READ_ERROR   0x00000008u
#define CSW_HDR_DONE_WRITE_ERROR  0x00000010u
#define CSW_HDR_DONE_TAG_SHIFT    8u
#define CSW_HDR_DONE_TAG_MASK     0x0000FF00u

/* DONE_GHOST, DONE_CLIPPED and DONE_MOTION */
#define CSW_HDR_DONE_COUNT_MASK 0x01FFFFFFu

/* Parameter set s: window offset, then register offsets inside the window */
#define CSW_HDR_SET_OFFSET(s)          (0x400u + 0x80u * (uint32_t)(s))
#define CSW_HDR_SET_GAIN_OFFSET(i)     (0x00u + 4u * (uint32_t)(i))
#define CSW_HDR_SET_BLACK_A_OFFSET(i)  (0x10u + 8u * (uint32_t)(i))
#define CSW_HDR_SET_BLACK_B_OFFSET(i)  (0x14u + 8u * (uint32_t)(i))
#define CSW_HDR_SET_KNEE_OFFSET(j)     (0x30u + 4u * (uint32_t)(j))
#define CSW_HDR_SET_GHOST_OFFSET(j)    (0x3Cu + 4u * (uint32_t)(j))
#define CSW_HDR_SET_SATURATION_OFFSET  0x48u
#define CSW_HDR_SET_TEMPORAL_OFFSET    0x4Cu
#define CSW_HDR_SET_MOTION_SHIFT_OFFSET(m) (0x50u + 4u * (uint32_t)(m))
#define CSW_HDR_SET_BLEND_OFFSET(m)    (0x60u + 4u * (uint32_t)(m))
#define CSW_HDR_SET_REG(s, offset)     (CSW_HDR_SET_OFFSET(s) + (uint32_t)(offset))

#define CSW_HDR_SET_PAIRS               3u
#define CSW_HDR_SET_MOTION_SHIFT_ENTRIES 24u
#define CSW_HDR_SET_BLEND_ENTRIES       16u

/* GAIN, unsigned Q12.8 */
#define CSW_HDR_GAIN_MASK 0x000FFFFFu
#define CSW_HDR_GAIN_ONE  256u

/* BLACK_A holds quad positions 0 and 1, BLACK_B positions 2 and 3 */
#define CSW_HDR_BLACK_LOW_SHIFT  0u
#define CSW_HDR_BLACK_LOW_MASK   0x0000FFFFu
#define CSW_HDR_BLACK_HIGH_SHIFT 16u
#define CSW_HDR_BLACK_HIGH_MASK  0xFFFF0000u

/* KNEE, with SLOPE in unsigned Q8.8 */
#define CSW_HDR_KNEE_KNEE_SHIFT  0u
#define CSW_HDR_KNEE_KNEE_MASK   0x0000FFFFu
#define CSW_HDR_KNEE_SLOPE_SHIFT 16u
#define CSW_HDR_KNEE_SLOPE_MASK  0xFFFF0000u

/* GHOST */
#define CSW_HDR_GHOST_BASE_SHIFT  0u
#define CSW_HDR_GHOST_BASE_MASK   0x00FFFFFFu
#define CSW_HDR_GHOST_SHIFT_SHIFT 24u
#define CSW_HDR_GHOST_SHIFT_MASK  0x1F000000u

/* SATURATION and TEMPORAL */
#define CSW_HDR_SATURATION_MASK          0x0000FFFFu
#define CSW_HDR_TEMPORAL_DIFF_SHIFT_MASK 0x0000001Fu

/* MOTION_SHIFT word m holds entries 8m to 8m + 7, four bits each */
#define CSW_HDR_MOTION_SHIFT_WORD(n)      ((uint32_t)(n) / 8u)
#define CSW_HDR_MOTION_SHIFT_SHIFT(n)     (4u * ((uint32_t)(n) % 8u))
#define CSW_HDR_MOTION_SHIFT_ENTRY_MASK   0xFu

/* BLEND word m holds entries 2m and 2m + 1; a value above 256 is stored as 256 */
#define CSW_HDR_BLEND_WORD(n)      ((uint32_t)(n) / 2u)
#define CSW_HDR_BLEND_SHIFT(n)     (16u * ((uint32_t)(n) % 2u))
#define CSW_HDR_BLEND_ENTRY_MASK   0x1FFu
#define CSW_HDR_BLEND_ONE          256u

/* Field helpers */
#define CSW_HDR_FIELD_GET(value, name) (((uint32_t)(value) & name##_MASK) >> name##_SHIFT)
#define CSW_HDR_FIELD_SET(name, field) (((uint32_t)(field) << name##_SHIFT) & name##_MASK)

#endif /* CSW_HDR_REGS_H */
