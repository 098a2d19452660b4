/* Caen-IME register map */

#ifndef CIE_REGS_H
#define CIE_REGS_H

#include <stdint.h>

/* Register offsets */
#define CIE_REG_CAP0                 0x000u
#define CIE_REG_CAP1                 0x004u
#define CIE_REG_VERSION              0x008u
#define CIE_REG_DEFAULT_POLICY       0x010u
#define CIE_REG_STATUS               0x014u
#define CIE_REG_IRQ_STATUS           0x018u
#define CIE_REG_IRQ_ENABLE           0x01Cu
#define CIE_REG_CTR_BASE_LO          0x020u
#define CIE_REG_CTR_BASE_HI          0x024u
#define CIE_REG_TAG_BASE_LO          0x028u
#define CIE_REG_TAG_BASE_HI          0x02Cu
#define CIE_REG_TREE_BASE_LO         0x030u
#define CIE_REG_TREE_BASE_HI         0x034u
#define CIE_REG_PROT_BASE_LO         0x038u
#define CIE_REG_PROT_BASE_HI         0x03Cu
#define CIE_REG_KEY_WAIT_LIMIT       0x040u
#define CIE_REG_TREE_CMD             0x044u
#define CIE_REG_KEY_CMD              0x050u
#define CIE_REG_KEY_STATUS           0x054u
#define CIE_REG_LOCKDOWN_EN_LO       0x058u
#define CIE_REG_LOCKDOWN_EN_HI       0x05Cu
#define CIE_REG_KEY_SHARE0(i)        (0x060u + 4u * (uint32_t)(i))
#define CIE_REG_KEY_SHARE1(i)        (0x080u + 4u * (uint32_t)(i))
#define CIE_REG_KEY_VALID_LO         0x0A0u
#define CIE_REG_KEY_VALID_HI         0x0A4u
#define CIE_REG_KEY_LOCKED_LO        0x0A8u
#define CIE_REG_KEY_LOCKED_HI        0x0ACu
#define CIE_REG_KEY_BUSY_LO          0x0B0u
#define CIE_REG_KEY_BUSY_HI          0x0B4u
#define CIE_REG_KEY_CTR_VALID_LO     0x0B8u
#define CIE_REG_KEY_CTR_VALID_HI     0x0BCu
#define CIE_REG_ENTROPY_CFG          0x0C0u
#define CIE_REG_RCT_CUTOFF           0x0C4u
#define CIE_REG_APT_CUTOFF           0x0C8u
#define CIE_REG_RESEED_INTERVAL      0x0CCu
#define CIE_REG_HEALTH_STATUS        0x0D0u
#define CIE_REG_HEALTH_CTRL          0x0D4u
#define CIE_REG_FAULT_COUNT          0x0E0u
#define CIE_REG_FAULT_DATA0          0x0E4u
#define CIE_REG_FAULT_DATA1          0x0E8u
#define CIE_REG_FAULT_POP            0x0ECu

/* Traffic and miss counters */
#define CIE_REG_CNT_READ_LINES       0x100u
#define CIE_REG_CNT_WRITE_LINES      0x104u
#define CIE_REG_CNT_ERROR_LINES      0x108u
#define CIE_REG_CNT_BYPASS_LINES     0x10Cu
#define CIE_REG_CNT_XTS_LINES        0x110u
#define CIE_REG_CNT_CTR_LINES        0x114u
#define CIE_REG_CNT_CTR_HITS         0x118u
#define CIE_REG_CNT_CTR_MISSES       0x11Cu
#define CIE_REG_CNT_META_FETCHES     0x120u
#define CIE_REG_CNT_TAG_FETCHES      0x124u
#define CIE_REG_CNT_META_WRITES      0x128u
#define CIE_REG_CNT_KEY_MISSES       0x12Cu
#define CIE_REG_CNT_OVERFLOWS        0x130u
#define CIE_REG_CNT(i)               (0x100u + 4u * (uint32_t)(i))
#define CIE_COUNTERS                 13u

/* Region table, n below CAP0.REGIONS */
#define CIE_REG_REGION_BASE(n)       (0x400u + 16u * (uint32_t)(n))
#define CIE_REG_REGION_LIMIT(n)      (0x404u + 16u * (uint32_t)(n))
#define CIE_REG_REGION_CFG(n)        (0x408u + 16u * (uint32_t)(n))

#define CIE_KEY_SHARE_WORDS          8u
#define CIE_VERSION_VALUE            0x00010000u

/* CAP0 */
#define CIE_CAP0_TRACKERS_SHIFT      0u
#define CIE_CAP0_TRACKERS_MASK       0x000000FFu
#define CIE_CAP0_KEY_IDS_SHIFT       8u
#define CIE_CAP0_KEY_IDS_MASK        0x0000FF00u
#define CIE_CAP0_REGIONS_SHIFT       16u
#define CIE_CAP0_REGIONS_MASK        0x00FF0000u
#define CIE_CAP0_MASK_ORDER_SHIFT    24u
#define CIE_CAP0_MASK_ORDER_MASK     0x0F000000u
#define CIE_CAP0_TREE_LEVELS_SHIFT   28u
#define CIE_CAP0_TREE_LEVELS_MASK    0xF0000000u

/* CAP1 */
#define CIE_CAP1_DATA_W_SHIFT        0u
#define CIE_CAP1_DATA_W_MASK         0x000003FFu
#define CIE_CAP1_PAGES_LOG2_SHIFT    10u
#define CIE_CAP1_PAGES_LOG2_MASK     0x0000FC00u
#define CIE_CAP1_AES_LANES_SHIFT     16u
#define CIE_CAP1_AES_LANES_MASK      0x000F0000u
#define CIE_CAP1_WALK_SLOTS_SHIFT    20u
#define CIE_CAP1_WALK_SLOTS_MASK     0x00F00000u
#define CIE_CAP1_AXI_ID_W_SHIFT      24u
#define CIE_CAP1_AXI_ID_W_MASK       0xFF000000u

/* Policies in DEFAULT_POLICY and REGION_CFG */
#define CIE_POLICY_BYPASS            0u
#define CIE_POLICY_XTS               1u
#define CIE_POLICY_CTR               2u
#define CIE_POLICY_RESERVED          3u

/* DEFAULT_POLICY */
#define CIE_DEFAULT_POLICY_POLICY_SHIFT  0u
#define CIE_DEFAULT_POLICY_POLICY_MASK   0x00000003u
#define CIE_DEFAULT_POLICY_KEY_ID_SHIFT  8u
#define CIE_DEFAULT_POLICY_KEY_ID_MASK   0x0000FF00u

/* STATUS */
#define CIE_STATUS_TREE_READY        (1u << 0)
#define CIE_STATUS_TREE_FAILED       (1u << 1)
#define CIE_STATUS_HEALTH_ALARM      (1u << 2)
#define CIE_STATUS_STARTUP_DONE      (1u << 3)
#define CIE_STATUS_KEY_BUSY          (1u << 4)
#define CIE_STATUS_TREE_INIT_BUSY    (1u << 5)

/* IRQ_STATUS and IRQ_ENABLE */
#define CIE_IRQ_HEALTH_ALARM         (1u << 0)
#define CIE_IRQ_FAULT_LOGGED         (1u << 1)
#define CIE_IRQ_FAULT_OVERFLOW       (1u << 2)
#define CIE_IRQ_KEY_DONE             (1u << 3)
#define CIE_IRQ_LOCKDOWN             (1u << 4)
#define CIE_IRQ_TREE_FAILED          (1u << 5)
#define CIE_IRQ_REENC_DONE           (1u << 6)
#define CIE_IRQ_ALL                  0x0000007Fu

/* CTR, TAG, TREE and PROT base pairs */
#define CIE_BASE_LO_ENABLE           (1u << 0)
#define CIE_BASE_LO_ADDR_MASK        0xFFFFFFFEu
#define CIE_BASE_HI_ADDR_SHIFT       0u
#define CIE_BASE_HI_ADDR_MASK        0x000000FFu

/* TREE_CMD */
#define CIE_TREE_CMD_INIT            (1u << 0)

/*
 * KEY_CMD, slot CAP0.KEY_IDS selects the tree key. A LOAD into the tree key
 * slot while KEY_STATUS.TREE_VALID is set is refused with PSLVERR and starts
 * no activation. Zeroize the tree key slot first, which initializes the tree.
 */
#define CIE_KEY_CMD_SLOT_SHIFT       0u
#define CIE_KEY_CMD_SLOT_MASK        0x000000FFu
#define CIE_KEY_CMD_OP_SHIFT         8u
#define CIE_KEY_CMD_OP_MASK          0x00000300u
#define CIE_KEY_OP_LOAD              1u
#define CIE_KEY_OP_ZEROIZE           2u

/* KEY_STATUS */
#define CIE_KEY_STATUS_TREE_VALID    (1u << 0)
#define CIE_KEY_STATUS_TREE_BUSY     (1u << 1)
#define CIE_KEY_STATUS_ABORTED       (1u << 2)
#define CIE_KEY_STATUS_SLOT_SHIFT    8u
#define CIE_KEY_STATUS_SLOT_MASK     0x0000FF00u

/* ENTROPY_CFG */
#define CIE_ENTROPY_CFG_DIVIDER_SHIFT  0u
#define CIE_ENTROPY_CFG_DIVIDER_MASK   0x000000FFu
#define CIE_ENTROPY_CFG_MIN_SHIFT      8u
#define CIE_ENTROPY_CFG_MIN_MASK       0x0000FF00u

/* Health test cutoffs */
#define CIE_RCT_CUTOFF_MASK          0x0000FFFFu
#define CIE_APT_CUTOFF_MASK          0x000007FFu

/* HEALTH_STATUS and HEALTH_CTRL */
#define CIE_HEALTH_STATUS_RCT_FAIL   (1u << 0)
#define CIE_HEALTH_STATUS_APT_FAIL   (1u << 1)
#define CIE_HEALTH_STATUS_STARTUP    (1u << 2)
#define CIE_HEALTH_STATUS_SEEDED     (1u << 3)
#define CIE_HEALTH_CTRL_CLEAR_ALARM  (1u << 0)

/* Fault log, the same in both builds */
#define CIE_FAULT_LOG_DEPTH          16u
#define CIE_FAULT_LOST_MAX           0xFFFFu

/* FAULT_COUNT */
#define CIE_FAULT_COUNT_ENTRIES_SHIFT  0u
#define CIE_FAULT_COUNT_ENTRIES_MASK   0x0000001Fu
#define CIE_FAULT_COUNT_LOST_SHIFT     16u
#define CIE_FAULT_COUNT_LOST_MASK      0xFFFF0000u

/* FAULT_DATA0 holds line address bits 31:6 in place */
#define CIE_FAULT_DATA0_ADDR_MASK    0xFFFFFFC0u

/* FAULT_DATA1 */
#define CIE_FAULT_DATA1_ADDR_HI_SHIFT  0u
#define CIE_FAULT_DATA1_ADDR_HI_MASK   0x000000FFu
#define CIE_FAULT_DATA1_AXI_ID_SHIFT   8u
#define CIE_FAULT_DATA1_AXI_ID_MASK    0x0000FF00u
#define CIE_FAULT_DATA1_SLOT_SHIFT     16u
#define CIE_FAULT_DATA1_SLOT_MASK      0x007F0000u
#define CIE_FAULT_DATA1_WRITE          (1u << 23)
#define CIE_FAULT_DATA1_TYPE_SHIFT     24u
#define CIE_FAULT_DATA1_TYPE_MASK      0x0F000000u
#define CIE_FAULT_DATA1_INTERNAL       (1u << 30)
#define CIE_FAULT_DATA1_VALID          (1u << 31)

/* Fault types */
#define CIE_FAULT_DATA_TAG           1u
#define CIE_FAULT_COUNTER_VERIFY     2u
#define CIE_FAULT_NODE_VERIFY        3u
#define CIE_FAULT_META_FETCH         4u
#define CIE_FAULT_WRITE_BACK         5u
#define CIE_FAULT_DATA_MEMORY        6u
#define CIE_FAULT_CHAIN_DISCARDED    7u
#define CIE_FAULT_KEY_WAIT           8u

/* FAULT_POP */
#define CIE_FAULT_POP_ENTRY          (1u << 0)
#define CIE_FAULT_POP_CLEAR_LOST     (1u << 1)

/* REGION_BASE and REGION_LIMIT hold page numbers, address bits 39:12 */
#define CIE_REGION_PAGE_MASK         0x0FFFFFFFu
#define CIE_REGION_PAGE_SHIFT        12u

/* REGION_CFG */
#define CIE_REGION_CFG_ENABLE        (1u << 0)
#define CIE_REGION_CFG_POLICY_SHIFT  4u
#define CIE_REGION_CFG_POLICY_MASK   0x00000030u
#define CIE_REGION_CFG_KEY_ID_SHIFT  8u
#define CIE_REGION_CFG_KEY_ID_MASK   0x0000FF00u

/* Field access */
#define CIE_FIELD_GET(value, field) \
  (((uint32_t)(value) & CIE_##field##_MASK) >> CIE_##field##_SHIFT)
#define CIE_FIELD_PREP(value, field) \
  (((uint32_t)(value) << CIE_##field##_SHIFT) & CIE_##field##_MASK)

static inline uint32_t cie_read32(volatile void *base, uint32_t offset)
{
  return *(volatile uint32_t *)((volatile uint8_t *)base + offset);
}

static inline void cie_write32(volatile void *base, uint32_t offset, uint32_t value)
{
  *(volatile uint32_t *)((volatile uint8_t *)base + offset) = value;
}

#endif /* CIE_REGS_H */
