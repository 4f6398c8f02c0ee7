/* ==========================================================================
 * lps_itm_regs.h : Lipsia-ITM register offsets, fields and accessors
 * ========================================================================== */
#ifndef LPS_ITM_REGS_H
#define LPS_ITM_REGS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* --------------------------------------------------------------------------
 * Registers
 * -------------------------------------------------------------------------- */

#define LPS_ITM_BUILD_ID              0x000u
#define LPS_ITM_CTRL                  0x004u
#define LPS_ITM_STATUS                0x008u
#define LPS_ITM_GRANT_DELAY           0x00Cu
#define LPS_ITM_FLUSH_TIMEOUT         0x010u
#define LPS_ITM_BUCKET                0x014u
#define LPS_ITM_DRAM_BASE_LO          0x018u
#define LPS_ITM_DRAM_BASE_HI          0x01Cu
#define LPS_ITM_DRAM_PAGES            0x020u
#define LPS_ITM_ADM_RESERVE           0x024u
#define LPS_ITM_LOCK_LOSS             0x028u
#define LPS_ITM_IRQ_STATUS            0x02Cu
#define LPS_ITM_IRQ_ENABLE            0x030u
#define LPS_ITM_VOQ_SEL               0x034u
#define LPS_ITM_VOQ_OCC               0x038u
#define LPS_ITM_VOQ_CELLS             0x03Cu
#define LPS_ITM_VOQ_PAGES             0x040u
#define LPS_ITM_ADM_CLASS0            0x050u
#define LPS_ITM_ADM_CLASS1            0x054u
#define LPS_ITM_ADM_CLASS2            0x058u
#define LPS_ITM_ADM_CLASS3            0x05Cu

#define LPS_ITM_ADM_CLASS(c)          (LPS_ITM_ADM_CLASS0 + 4u * (uint32_t)(c))

/* --------------------------------------------------------------------------
 * Counters, 32 bits, read only and wrapping
 * -------------------------------------------------------------------------- */

#define LPS_ITM_CNT_PKT_ACCEPTED      0x100u
#define LPS_ITM_CNT_DROP_META         0x104u
#define LPS_ITM_CNT_DROP_NOT_READY    0x108u
#define LPS_ITM_CNT_DROP_ADMISSION    0x10Cu
#define LPS_ITM_CNT_ABORT             0x110u
#define LPS_ITM_CNT_CELL_CLOSED       0x114u
#define LPS_ITM_CNT_EARLY_CLOSE       0x118u
#define LPS_ITM_CNT_CELL_ANNOUNCED    0x11Cu
#define LPS_ITM_CNT_CELL_DEPARTED     0x120u
#define LPS_ITM_CNT_NULL_LATE         0x124u
#define LPS_ITM_CNT_NULL_PHANTOM      0x128u
#define LPS_ITM_CNT_NULL_READ_ERR     0x12Cu
#define LPS_ITM_CNT_GRANT_CRC         0x130u
#define LPS_ITM_CNT_GRANT_SEQ         0x134u
#define LPS_ITM_CNT_GRANT_MISSING     0x138u
#define LPS_ITM_CNT_LOCK_LOST         0x13Cu
#define LPS_ITM_CNT_DRAM_WRITE_ERR    0x140u
#define LPS_ITM_CNT_DRAM_READ_ERR     0x144u
#define LPS_ITM_CNT_CELL_WRITTEN      0x148u

#define LPS_ITM_COUNTERS              19u

/* --------------------------------------------------------------------------
 * Class counters, 32 bits, read only and wrapping
 * -------------------------------------------------------------------------- */

#define LPS_ITM_CNT_C0_PKT_ACCEPTED   0x180u
#define LPS_ITM_CNT_C0_BYTE_ACCEPTED  0x184u
#define LPS_ITM_CNT_C0_PKT_DROPPED    0x188u
#define LPS_ITM_CNT_C0_BYTE_DROPPED   0x18Cu
#define LPS_ITM_CNT_C1_PKT_ACCEPTED   0x190u
#define LPS_ITM_CNT_C1_BYTE_ACCEPTED  0x194u
#define LPS_ITM_CNT_C1_PKT_DROPPED    0x198u
#define LPS_ITM_CNT_C1_BYTE_DROPPED   0x19Cu
#define LPS_ITM_CNT_C2_PKT_ACCEPTED   0x1A0u
#define LPS_ITM_CNT_C2_BYTE_ACCEPTED  0x1A4u
#define LPS_ITM_CNT_C2_PKT_DROPPED    0x1A8u
#define LPS_ITM_CNT_C2_BYTE_DROPPED   0x1ACu
#define LPS_ITM_CNT_C3_PKT_ACCEPTED   0x1B0u
#define LPS_ITM_CNT_C3_BYTE_ACCEPTED  0x1B4u
#define LPS_ITM_CNT_C3_PKT_DROPPED    0x1B8u
#define LPS_ITM_CNT_C3_BYTE_DROPPED   0x1BCu

#define LPS_ITM_CLASSES               4u
#define LPS_ITM_CNT_CLASS_BASE        0x180u
#define LPS_ITM_CNT_CLASS_STRIDE      0x010u

/* offsets inside the block of one class */
#define LPS_ITM_CNT_PKT_ACCEPTED_OFS  0x0u
#define LPS_ITM_CNT_BYTE_ACCEPTED_OFS 0x4u
#define LPS_ITM_CNT_PKT_DROPPED_OFS   0x8u
#define LPS_ITM_CNT_BYTE_DROPPED_OFS  0xCu

#define LPS_ITM_CNT_CLASS(c, offset) \
  (LPS_ITM_CNT_CLASS_BASE + LPS_ITM_CNT_CLASS_STRIDE * (uint32_t)(c) + (uint32_t)(offset))

/* --------------------------------------------------------------------------
 * Fields, as shift and mask in place
 * -------------------------------------------------------------------------- */

#define LPS_ITM_BUILD_ID_TAG_SHIFT          24u
#define LPS_ITM_BUILD_ID_TAG_MASK           0xFF000000u
#define LPS_ITM_BUILD_ID_MAJOR_SHIFT        20u
#define LPS_ITM_BUILD_ID_MAJOR_MASK         0x00F00000u
#define LPS_ITM_BUILD_ID_MINOR_SHIFT        16u
#define LPS_ITM_BUILD_ID_MINOR_MASK         0x000F0000u
#define LPS_ITM_BUILD_ID_KIND_SHIFT         8u
#define LPS_ITM_BUILD_ID_KIND_MASK          0x0000FF00u
#define LPS_ITM_BUILD_ID_OUTPUTS_SHIFT      0u
#define LPS_ITM_BUILD_ID_OUTPUTS_MASK       0x000000FFu

/* the kind byte is 0x40 plus the grants per word */
#define LPS_ITM_BUILD_KIND_BASE             0x40u

#define LPS_ITM_CTRL_ENABLE_SHIFT           0u
#define LPS_ITM_CTRL_ENABLE_MASK            0x00000001u

#define LPS_ITM_STATUS_READY_SHIFT          0u
#define LPS_ITM_STATUS_READY_MASK           0x00000001u
#define LPS_ITM_STATUS_BUILDING_SHIFT       1u
#define LPS_ITM_STATUS_BUILDING_MASK        0x00000002u
#define LPS_ITM_STATUS_LOCKED_SHIFT         2u
#define LPS_ITM_STATUS_LOCKED_MASK          0x00000004u
#define LPS_ITM_STATUS_WITHHOLDING_SHIFT    3u
#define LPS_ITM_STATUS_WITHHOLDING_MASK     0x00000008u
#define LPS_ITM_STATUS_FREE_PAGES_SHIFT     16u
#define LPS_ITM_STATUS_FREE_PAGES_MASK      0x7FFF0000u

#define LPS_ITM_GRANT_DELAY_D_SHIFT         0u
#define LPS_ITM_GRANT_DELAY_D_MASK          0x0000003Fu
#define LPS_ITM_GRANT_DELAY_MIN             4u
#define LPS_ITM_GRANT_DELAY_MAX             48u
#define LPS_ITM_GRANT_DELAY_RESET           24u

#define LPS_ITM_FLUSH_TIMEOUT_SLOTS_SHIFT   0u
#define LPS_ITM_FLUSH_TIMEOUT_SLOTS_MASK    0x0000FFFFu
#define LPS_ITM_FLUSH_TIMEOUT_RESET         32u

#define LPS_ITM_BUCKET_RATE_SHIFT           0u
#define LPS_ITM_BUCKET_RATE_MASK            0x000000FFu
#define LPS_ITM_BUCKET_DEPTH_SHIFT          8u
#define LPS_ITM_BUCKET_DEPTH_MASK           0x0000FF00u
#define LPS_ITM_BUCKET_RATE_RESET           4u
#define LPS_ITM_BUCKET_DEPTH_RESET          8u

#define LPS_ITM_DRAM_BASE_LO_ADDR_SHIFT     12u
#define LPS_ITM_DRAM_BASE_LO_ADDR_MASK      0xFFFFF000u
#define LPS_ITM_DRAM_BASE_HI_ADDR_SHIFT     0u
#define LPS_ITM_DRAM_BASE_HI_ADDR_MASK      0x000000FFu

#define LPS_ITM_DRAM_PAGES_SHIFT            0u
#define LPS_ITM_DRAM_PAGES_MASK             0x00007FFFu
#define LPS_ITM_PAGE_BYTES                  4096u

#define LPS_ITM_ADM_RESERVE_SHIFT           0u
#define LPS_ITM_ADM_RESERVE_MASK            0x00007FFFu

#define LPS_ITM_LOCK_LOSS_SHIFT             0u
#define LPS_ITM_LOCK_LOSS_MASK              0x000000FFu
#define LPS_ITM_LOCK_LOSS_RESET             4u

#define LPS_ITM_IRQ_WRITE_ERR_SHIFT         0u
#define LPS_ITM_IRQ_WRITE_ERR_MASK          0x00000001u
#define LPS_ITM_IRQ_READ_ERR_SHIFT          1u
#define LPS_ITM_IRQ_READ_ERR_MASK           0x00000002u
#define LPS_ITM_IRQ_LOCK_LOST_SHIFT         2u
#define LPS_ITM_IRQ_LOCK_LOST_MASK          0x00000004u

#define LPS_ITM_VOQ_SEL_CLASS_SHIFT         0u
#define LPS_ITM_VOQ_SEL_CLASS_MASK          0x00000003u
#define LPS_ITM_VOQ_SEL_OUTPUT_SHIFT        2u
#define LPS_ITM_VOQ_SEL_OUTPUT_MASK         0x000000FCu

#define LPS_ITM_VOQ_OCC_SHIFT               0u
#define LPS_ITM_VOQ_OCC_MASK                0x0007FFFFu
#define LPS_ITM_VOQ_CELLS_SHIFT             0u
#define LPS_ITM_VOQ_CELLS_MASK              0x0007FFFFu
#define LPS_ITM_VOQ_PAGES_SHIFT             0u
#define LPS_ITM_VOQ_PAGES_MASK              0x00007FFFu

#define LPS_ITM_ADM_CLASS_CAP_SHIFT         0u
#define LPS_ITM_ADM_CLASS_CAP_MASK          0x0007FFFFu
#define LPS_ITM_ADM_CLASS_ALPHA_SHIFT       24u
#define LPS_ITM_ADM_CLASS_ALPHA_MASK        0x0F000000u
#define LPS_ITM_ADM_CLASS_ALPHA_MAX         8u
#define LPS_ITM_ADM_CLASS_ALPHA_RESET       4u

/* --------------------------------------------------------------------------
 * Accessors
 * -------------------------------------------------------------------------- */

static inline uint32_t lps_itm_field_get(uint32_t value, uint32_t mask, uint32_t shift)
{
  return (value & mask) >> shift;
}

static inline uint32_t lps_itm_field_set(uint32_t value, uint32_t mask, uint32_t shift,
                                         uint32_t field)
{
  return (value & ~mask) | ((field << shift) & mask);
}

static inline uint32_t lps_itm_read(volatile uint32_t *base, uint32_t offset)
{
  return base[offset / 4u];
}

static inline void lps_itm_write(volatile uint32_t *base, uint32_t offset, uint32_t value)
{
  base[offset / 4u] = value;
}

/* Write one to clear, so only the given bits are cleared. */
static inline void lps_itm_irq_clear(volatile uint32_t *base, uint32_t bits)
{
  lps_itm_write(base, LPS_ITM_IRQ_STATUS, bits);
}

/* GRANT_DELAY, DRAM_BASE_LO, DRAM_BASE_HI and DRAM_PAGES must be written
 * before the card is enabled, because the block refuses them afterwards. */
static inline void lps_itm_dram_region(volatile uint32_t *base, uint64_t address,
                                       uint32_t pages)
{
  lps_itm_write(base, LPS_ITM_DRAM_BASE_LO, (uint32_t)address & LPS_ITM_DRAM_BASE_LO_ADDR_MASK);
  lps_itm_write(base, LPS_ITM_DRAM_BASE_HI,
                (uint32_t)(address >> 32) & LPS_ITM_DRAM_BASE_HI_ADDR_MASK);
  lps_itm_write(base, LPS_ITM_DRAM_PAGES, pages & LPS_ITM_DRAM_PAGES_MASK);
}

static inline void lps_itm_enable(volatile uint32_t *base)
{
  lps_itm_write(base, LPS_ITM_CTRL, LPS_ITM_CTRL_ENABLE_MASK);
}

static inline void lps_itm_voq_select(volatile uint32_t *base, uint32_t output, uint32_t tclass)
{
  lps_itm_write(base, LPS_ITM_VOQ_SEL,
                ((output << LPS_ITM_VOQ_SEL_OUTPUT_SHIFT) & LPS_ITM_VOQ_SEL_OUTPUT_MASK)
                    | ((tclass << LPS_ITM_VOQ_SEL_CLASS_SHIFT) & LPS_ITM_VOQ_SEL_CLASS_MASK));
}

#ifdef __cplusplus
}
#endif

#endif /* LPS_ITM_REGS_H */
