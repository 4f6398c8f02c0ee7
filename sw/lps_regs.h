/* ==========================================================================
 * lps_regs.h : Lipsia-SCH register offsets, fields and accessors
 * ========================================================================== */
#ifndef LPS_REGS_H
#define LPS_REGS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* --------------------------------------------------------------------------
 * Global registers
 * -------------------------------------------------------------------------- */

#define LPS_BUILD_ID              0x0000u
#define LPS_CTRL                  0x0004u
#define LPS_LINK_CFG              0x0008u
#define LPS_CREDIT_CFG            0x000Cu
#define LPS_IRQ_STATUS            0x0010u
#define LPS_IRQ_ENABLE            0x0014u
#define LPS_IMG_SEL               0x0018u
#define LPS_IMG_DATA              0x001Cu
#define LPS_SLOT                  0x0020u

/* --------------------------------------------------------------------------
 * Port registers
 * -------------------------------------------------------------------------- */

#define LPS_PORT_BASE             0x1000u
#define LPS_PORT_STRIDE           0x0040u
#define LPS_PORTS_MAX             64u

#define LPS_PORT_CTRL             0x00u
#define LPS_PORT_STATUS           0x04u
#define LPS_QUANTUM               0x08u
#define LPS_CREDIT                0x0Cu
#define LPS_CNT_CRC               0x10u
#define LPS_CNT_RANGE             0x14u
#define LPS_CNT_SEQ               0x18u
#define LPS_CNT_LINKDOWN          0x1Cu
#define LPS_CNT_MISSED            0x20u
#define LPS_CNT_AMBIG             0x24u
#define LPS_CNT_FORCED            0x28u
#define LPS_CNT_RTTERR            0x2Cu
#define LPS_CNT_CREDIT            0x30u

#define LPS_PORT_REG(port, reg)   (LPS_PORT_BASE + LPS_PORT_STRIDE * (uint32_t)(port) + (reg))

/* --------------------------------------------------------------------------
 * Fields, as shift and mask in place
 * -------------------------------------------------------------------------- */

#define LPS_BUILD_ID_TAG_SHIFT          24u
#define LPS_BUILD_ID_TAG_MASK           0xFF000000u
#define LPS_BUILD_ID_MAJOR_SHIFT        20u
#define LPS_BUILD_ID_MAJOR_MASK         0x00F00000u
#define LPS_BUILD_ID_MINOR_SHIFT        16u
#define LPS_BUILD_ID_MINOR_MASK         0x000F0000u
#define LPS_BUILD_ID_ENGINES_SHIFT      8u
#define LPS_BUILD_ID_ENGINES_MASK       0x0000FF00u
#define LPS_BUILD_ID_PORTS_SHIFT        0u
#define LPS_BUILD_ID_PORTS_MASK         0x000000FFu

/* release 1.0, ports in two decimal digits */
#define LPS_BUILD_TAG                   0x4Cu
#define LPS_VERSION_MAJOR               1u
#define LPS_VERSION_MINOR               0u

#define LPS_CTRL_ENABLE_SHIFT           0u
#define LPS_CTRL_ENABLE_MASK            0x00000001u
#define LPS_CTRL_R_SHIFT                8u
#define LPS_CTRL_R_MASK                 0x00007F00u
#define LPS_CTRL_R_MIN                  1u
#define LPS_CTRL_R_MAX                  64u
#define LPS_CTRL_R_PENDING_SHIFT        16u
#define LPS_CTRL_R_PENDING_MASK         0x00010000u

#define LPS_LINK_CFG_UP_SHIFT           0u
#define LPS_LINK_CFG_UP_MASK            0x000000FFu
#define LPS_LINK_CFG_DOWN_SHIFT         8u
#define LPS_LINK_CFG_DOWN_MASK          0x0000FF00u
#define LPS_LINK_CFG_WINDOW_SHIFT       16u
#define LPS_LINK_CFG_WINDOW_MASK        0x00FF0000u

#define LPS_CREDIT_CFG_CAP_SHIFT        0u
#define LPS_CREDIT_CFG_CAP_MASK         0x000000FFu

#define LPS_IRQ_LINK_DOWN_SHIFT         0u
#define LPS_IRQ_LINK_DOWN_MASK          0x00000001u
#define LPS_IRQ_FORCED_DOWN_SHIFT       1u
#define LPS_IRQ_FORCED_DOWN_MASK        0x00000002u
#define LPS_IRQ_RTT_ERR_SHIFT           2u
#define LPS_IRQ_RTT_ERR_MASK            0x00000004u

#define LPS_IMG_SEL_INPUT_SHIFT         0u
#define LPS_IMG_SEL_INPUT_MASK          0x0000003Fu
#define LPS_IMG_SEL_VOQ_SHIFT           8u
#define LPS_IMG_SEL_VOQ_MASK            0x0000FF00u
#define LPS_IMG_SEL_CLASS_SHIFT         8u
#define LPS_IMG_SEL_CLASS_MASK          0x00000300u
#define LPS_IMG_SEL_OUTPUT_SHIFT        10u
#define LPS_IMG_SEL_OUTPUT_MASK         0x0000FC00u

#define LPS_IMG_DATA_I_SHIFT            0u
#define LPS_IMG_DATA_I_MASK             0x000001FFu
#define LPS_IMG_DATA_N_SHIFT            16u
#define LPS_IMG_DATA_N_MASK             0x01FF0000u
#define LPS_IMG_DATA_VALID_SHIFT        31u
#define LPS_IMG_DATA_VALID_MASK         0x80000000u

#define LPS_SLOT_NUMBER_SHIFT           0u
#define LPS_SLOT_NUMBER_MASK            0x0000FFFFu

#define LPS_PORT_CTRL_ENABLE_SHIFT      0u
#define LPS_PORT_CTRL_ENABLE_MASK       0x00000001u
#define LPS_PORT_CTRL_FORCE_DOWN_SHIFT  1u
#define LPS_PORT_CTRL_FORCE_DOWN_MASK   0x00000002u

#define LPS_PORT_STATUS_STATE_SHIFT     0u
#define LPS_PORT_STATUS_STATE_MASK      0x00000007u
#define LPS_PORT_STATUS_SUSPECT_SHIFT   3u
#define LPS_PORT_STATUS_SUSPECT_MASK    0x00000008u
#define LPS_PORT_STATUS_XOFF_SHIFT      4u
#define LPS_PORT_STATUS_XOFF_MASK       0x00000010u
#define LPS_PORT_STATUS_AUDIT_SHIFT     8u
#define LPS_PORT_STATUS_AUDIT_MASK      0x00000F00u
#define LPS_PORT_STATUS_RTT_SHIFT       16u
#define LPS_PORT_STATUS_RTT_MASK        0x007F0000u
#define LPS_PORT_STATUS_DELAY_SHIFT     24u
#define LPS_PORT_STATUS_DELAY_MASK      0x3F000000u

#define LPS_QUANTUM_CLASS_SHIFT(c)      (4u * ((uint32_t)(c) - 1u))
#define LPS_QUANTUM_CLASS_MASK(c)       (0xFu << LPS_QUANTUM_CLASS_SHIFT(c))

#define LPS_CREDIT_CLASS_SHIFT(c)       (8u * (uint32_t)(c))
#define LPS_CREDIT_CLASS_MASK(c)        (0xFFu << LPS_CREDIT_CLASS_SHIFT(c))

#define LPS_CNT_COUNT_SHIFT             0u
#define LPS_CNT_COUNT_MASK              0x0000FFFFu

/* link states of PORT_STATUS */
#define LPS_LINK_DOWN                   0u
#define LPS_LINK_TRAIN                  1u
#define LPS_LINK_MARKER                 2u
#define LPS_LINK_UP                     3u
#define LPS_LINK_RTT_ERR                4u

/* --------------------------------------------------------------------------
 * Accessors
 * -------------------------------------------------------------------------- */

static inline uint32_t lps_field_get(uint32_t value, uint32_t mask, uint32_t shift)
{
  return (value & mask) >> shift;
}

static inline uint32_t lps_field_set(uint32_t value, uint32_t mask, uint32_t shift,
                                     uint32_t field)
{
  return (value & ~mask) | ((field << shift) & mask);
}

static inline uint32_t lps_read(volatile uint32_t *base, uint32_t offset)
{
  return base[offset / 4u];
}

static inline void lps_write(volatile uint32_t *base, uint32_t offset, uint32_t value)
{
  base[offset / 4u] = value;
}

static inline uint32_t lps_port_read(volatile uint32_t *base, uint32_t port, uint32_t reg)
{
  return lps_read(base, LPS_PORT_REG(port, reg));
}

static inline void lps_port_write(volatile uint32_t *base, uint32_t port, uint32_t reg,
                                  uint32_t value)
{
  lps_write(base, LPS_PORT_REG(port, reg), value);
}

/* Writing any value clears the counter. */
static inline void lps_counter_clear(volatile uint32_t *base, uint32_t port, uint32_t reg)
{
  lps_port_write(base, port, reg, 0u);
}

/* Write one to clear, so only the given bits are cleared. */
static inline void lps_irq_clear(volatile uint32_t *base, uint32_t bits)
{
  lps_write(base, LPS_IRQ_STATUS, bits);
}

/* The read starts on the write of IMG_SEL and IMG_DATA is polled for valid.
 * A selection outside the build reads as valid with zero counts. */
static inline void lps_image_select(volatile uint32_t *base, uint32_t input, uint32_t voq)
{
  lps_write(base, LPS_IMG_SEL,
            ((input << LPS_IMG_SEL_INPUT_SHIFT) & LPS_IMG_SEL_INPUT_MASK)
                | ((voq << LPS_IMG_SEL_VOQ_SHIFT) & LPS_IMG_SEL_VOQ_MASK));
}

#ifdef __cplusplus
}
#endif

#endif /* LPS_REGS_H */
