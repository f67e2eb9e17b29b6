/* =============================================================================
 * slv_regs.h : Silvester-LCE register map for software
 * ============================================================================= */

#ifndef SLV_REGS_H
#define SLV_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Global registers (byte offsets)
 * -------------------------------------------------------------------------- */
#define SLV_REG_ID                   0x000u
#define SLV_REG_CTRL                 0x004u
#define SLV_REG_COMMIT               0x008u
#define SLV_REG_STATUS               0x00Cu
#define SLV_REG_IRQ_STATUS           0x010u
#define SLV_REG_IRQ_ENABLE           0x014u
#define SLV_REG_DISPLAY_SIZE         0x020u
#define SLV_REG_V_TOTAL              0x024u
#define SLV_REG_LEAD_LINES           0x028u
#define SLV_REG_LEAD_CYCLES          0x02Cu
#define SLV_REG_POSE_WINDOW          0x030u
#define SLV_REG_BACKGROUND           0x034u
#define SLV_REG_GRID_BASE_LEFT_LO    0x040u
#define SLV_REG_GRID_BASE_LEFT_HI    0x044u
#define SLV_REG_GRID_BASE_RIGHT_LO   0x048u
#define SLV_REG_GRID_BASE_RIGHT_HI   0x04Cu
#define SLV_REG_EYE_POSITION_LEFT    0x070u
#define SLV_REG_EYE_POSITION_RIGHT   0x090u
#define SLV_REG_COUNTER_BASE         0x100u
#define SLV_REG_LAYER_BASE           0x1000u

#define SLV_ID_VALUE                 0x534C5601u

/* -----------------------------------------------------------------------------
 * CTRL, COMMIT and STATUS
 * -------------------------------------------------------------------------- */
#define SLV_CTRL_ENABLE              (1u << 0)
#define SLV_COMMIT_GO                (1u << 0)
#define SLV_STATUS_CORE_READY        (1u << 0)
#define SLV_STATUS_RUNNING           (1u << 1)
#define SLV_STATUS_TAKE_BUSY         (1u << 2)

/* -----------------------------------------------------------------------------
 * Interrupt bits of IRQ_STATUS and IRQ_ENABLE
 * -------------------------------------------------------------------------- */
#define SLV_IRQ_FRAME                (1u << 0)
#define SLV_IRQ_LATE_POSE            (1u << 1)
#define SLV_IRQ_LATE_SLICE           (1u << 2)
#define SLV_IRQ_DROP_LEFT            (1u << 3)
#define SLV_IRQ_DROP_RIGHT           (1u << 4)
#define SLV_IRQ_UNDERFLOW_LEFT       (1u << 5)
#define SLV_IRQ_UNDERFLOW_RIGHT      (1u << 6)
#define SLV_IRQ_AXI_ERROR            (1u << 7)
#define SLV_IRQ_TIMING_ERROR         (1u << 8)
#define SLV_IRQ_PROTOCOL_ERROR       (1u << 9)
#define SLV_IRQ_TAKE_DISCARDED       (1u << 10)
#define SLV_IRQ_ALL                  0x7FFu

/* -----------------------------------------------------------------------------
 * Display timing and background fields
 * -------------------------------------------------------------------------- */
#define SLV_DISPLAY_SIZE_W_SHIFT     0u
#define SLV_DISPLAY_SIZE_W_MASK      0x00000FFFu
#define SLV_DISPLAY_SIZE_H_SHIFT     16u
#define SLV_DISPLAY_SIZE_H_MASK      0x0FFF0000u
#define SLV_V_TOTAL_MASK             0x00000FFFu
#define SLV_LEAD_LINES_MASK          0x000000FFu
#define SLV_LEAD_CYCLES_MASK         0x0000FFFFu
#define SLV_POSE_WINDOW_MASK         0x0000FFFFu

#define SLV_COLOR_R_SHIFT            0u
#define SLV_COLOR_G_SHIFT            10u
#define SLV_COLOR_B_SHIFT            20u
#define SLV_COLOR_CHANNEL_MASK       0x3FFu
#define SLV_BACKGROUND_MASK          0x3FFFFFFFu

/* Address bits 31:7 in the low word, bits 39:32 in the high word */
#define SLV_BASE_LO_MASK             0xFFFFFF80u
#define SLV_BASE_HI_MASK             0x000000FFu
#define SLV_BASE_ALIGN               128u

/* Eye position words: eye in head space, FP32 */
#define SLV_EYE_POSITION_X           0x00u
#define SLV_EYE_POSITION_Y           0x04u
#define SLV_EYE_POSITION_Z           0x08u

/* -----------------------------------------------------------------------------
 * Reset values
 * -------------------------------------------------------------------------- */
#define SLV_DISPLAY_SIZE_RESET       0x01000100u
#define SLV_V_TOTAL_RESET            300u
#define SLV_LEAD_LINES_RESET         2u
#define SLV_POSE_WINDOW_RESET        400u

/* -----------------------------------------------------------------------------
 * Counters, read-only, 32 bits, wrapping
 * -------------------------------------------------------------------------- */
#define SLV_COUNTER_FRAMES           0u
#define SLV_COUNTER_LATE_POSES       1u
#define SLV_COUNTER_LATE_SLICES      2u
#define SLV_COUNTER_DROPS_LEFT       3u
#define SLV_COUNTER_DROPS_RIGHT      4u
#define SLV_COUNTER_UNDERFLOW_LEFT   5u
#define SLV_COUNTER_UNDERFLOW_RIGHT  6u
#define SLV_COUNTER_AXI_ERRORS       7u
#define SLV_COUNTER_TIMING_ERRORS    8u
#define SLV_COUNTER_PROTOCOL_ERRORS  9u
#define SLV_COUNTERS                 10u

#define SLV_REG_COUNTER(index)       (SLV_REG_COUNTER_BASE + 4u * (uint32_t)(index))

/* -----------------------------------------------------------------------------
 * Layer table
 * -------------------------------------------------------------------------- */
#define SLV_LAYER_STRIDE             64u
#define SLV_LAYER_LIMIT              16u

#define SLV_LAYER_CTRL               0x00u
#define SLV_LAYER_QX                 0x04u
#define SLV_LAYER_QY                 0x08u
#define SLV_LAYER_QZ                 0x0Cu
#define SLV_LAYER_QW                 0x10u
#define SLV_LAYER_PX                 0x14u
#define SLV_LAYER_PY                 0x18u
#define SLV_LAYER_PZ                 0x1Cu
#define SLV_LAYER_SIZE_A             0x20u
#define SLV_LAYER_SIZE_B             0x24u
#define SLV_LAYER_SIZE_C             0x28u
#define SLV_LAYER_TEX_BASE_LO        0x2Cu
#define SLV_LAYER_TEX_BASE_HI        0x30u
#define SLV_LAYER_TEX_SIZE           0x34u

#define SLV_REG_LAYER(layer, word)   (SLV_REG_LAYER_BASE + SLV_LAYER_STRIDE * (uint32_t)(layer) + (word))

/* Layer CTRL fields */
#define SLV_LAYER_ENABLE             (1u << 0)
#define SLV_LAYER_CYLINDER           (1u << 1)
#define SLV_LAYER_HEAD_LOCKED        (1u << 2)
#define SLV_LAYER_EYE_LEFT           (1u << 3)
#define SLV_LAYER_EYE_RIGHT          (1u << 4)
#define SLV_LAYER_STRAIGHT_ALPHA     (1u << 5)
#define SLV_LAYER_USE_ALPHA          (1u << 6)
#define SLV_LAYER_FORMAT_SHIFT       8u
#define SLV_LAYER_FORMAT_MASK        0x00000300u
#define SLV_LAYER_LEVELS_SHIFT       16u
#define SLV_LAYER_LEVELS_MASK        0x000F0000u
#define SLV_LAYER_LOD_BIAS_SHIFT     24u
#define SLV_LAYER_LOD_BIAS_MASK      0xFF000000u

/* FORMAT values; 3 is reserved and treated as RGBA8 */
#define SLV_FORMAT_RGBA8             0u
#define SLV_FORMAT_RGBA8_SRGB        1u
#define SLV_FORMAT_RGB10A2           2u

/* LOD_BIAS is two's complement with 4 fraction bits */
#define SLV_LOD_BIAS_FRACTION_BITS   4u

/* TEX_SIZE fields, level 0 size in texels, 1 to 4096 each */
#define SLV_TEX_SIZE_W_SHIFT         0u
#define SLV_TEX_SIZE_W_MASK          0x00001FFFu
#define SLV_TEX_SIZE_H_SHIFT         16u
#define SLV_TEX_SIZE_H_MASK          0x1FFF0000u
#define SLV_TEX_DIM_LIMIT            4096u
#define SLV_LEVEL_LIMIT              13u

#endif /* SLV_REGS_H */
