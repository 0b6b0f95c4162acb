/* Gooding-TLB cluster registers on the APB4 port */
#ifndef GDT_REGS_H
#define GDT_REGS_H

/* Offsets from the block's base address */
#define GDT_REG_ID            0x000u
#define GDT_REG_CONFIG        0x004u
#define GDT_REG_CTRL          0x008u
#define GDT_REG_CLUSTER_MASK  0x00Cu
#define GDT_REG_ERR_STATUS    0x010u
#define GDT_REG_FENCE_COUNT   0x014u
#define GDT_REG_FABRIC_STATUS 0x018u
#define GDT_REG_LOAD(s)       (0x040u + 4u * (unsigned)(s))
#define GDT_REG_EVENT(c, e)   (0x100u + 0x20u * (unsigned)(c) + 4u * (unsigned)(e))

/* ID */
#define GDT_ID_VALUE          0x47540101u
#define GDT_ID_PART_SHIFT     16
#define GDT_ID_PART_MASK      0xFFFF0000u
#define GDT_ID_MAJOR_SHIFT    8
#define GDT_ID_MAJOR_MASK     0x0000FF00u
#define GDT_ID_MINOR_SHIFT    0
#define GDT_ID_MINOR_MASK     0x000000FFu

/* CONFIG, read only */
#define GDT_CONFIG_CLUSTER_SHIFT   0
#define GDT_CONFIG_CLUSTER_MASK    0x0000000Fu
#define GDT_CONFIG_CORES_SHIFT     8
#define GDT_CONFIG_CORES_MASK      0x00000F00u
#define GDT_CONFIG_SLICES_SHIFT    12
#define GDT_CONFIG_SLICES_MASK     0x0000F000u
#define GDT_CONFIG_SWITCHES_SHIFT  16
#define GDT_CONFIG_SWITCHES_MASK   0x000F0000u

/* CTRL */
#define GDT_CTRL_SHARED_IDS    (1u << 0)
#define GDT_CTRL_AD_HARDWARE   (1u << 1)
#define GDT_CTRL_BROADCAST     (1u << 2)
#define GDT_CTRL_CLEAR_EVENTS  (1u << 8)   /* write only, reads 0 */
#define GDT_CTRL_RESET         0x00000000u

/* CLUSTER_MASK: bit n set when cluster n is present */
#define GDT_CLUSTER_MASK_MASK   0x0000FFFFu
#define GDT_CLUSTER_MASK_RESET  0x00000000u

/* FABRIC_STATUS, read only */
#define GDT_FABRIC_SYNCED_SHIFT       0
#define GDT_FABRIC_SYNCED_MASK        0x0000FFFFu
#define GDT_FABRIC_OUTSTANDING_SHIFT  16
#define GDT_FABRIC_OUTSTANDING_MASK   0x001F0000u
#define GDT_FABRIC_STATUS_RESET       0x00000000u
#define GDT_FABRIC_ENTRIES            8

/* ERR_STATUS, write 1 to clear */
#define GDT_ERR_AXI_UNEXPECTED_ID  (1u << 0)
#define GDT_ERR_AXI_RESPONSE       (1u << 1)
#define GDT_ERR_FABRIC_MALFORMED   (1u << 2)
#define GDT_ERR_STATUS_RESET       0x00000000u

/* LOAD_s: one 4-bit load per switch output, clamped to 1 .. twice the reset value */
#define GDT_LOAD_PARENT_SHIFT  0
#define GDT_LOAD_PARENT_MASK   0x0000000Fu
#define GDT_LOAD_LEFT_SHIFT    8
#define GDT_LOAD_LEFT_MASK     0x00000F00u
#define GDT_LOAD_RIGHT_SHIFT   16
#define GDT_LOAD_RIGHT_MASK    0x000F0000u
#define GDT_NUM_SWITCHES       9

/* Reset values of the release build */
#define GDT_LOAD0_RESET  0x00030202u
#define GDT_LOAD1_RESET  0x00030202u
#define GDT_LOAD2_RESET  0x00030202u
#define GDT_LOAD3_RESET  0x00020201u
#define GDT_LOAD4_RESET  0x00030202u
#define GDT_LOAD5_RESET  0x00020201u
#define GDT_LOAD6_RESET  0x00020201u
#define GDT_LOAD7_RESET  0x00020201u
#define GDT_LOAD8_RESET  0x00020201u

/* Event counters per core: 32-bit, wrapping, cleared by GDT_CTRL_CLEAR_EVENTS */
#define GDT_NUM_CORES          4
#define GDT_EVENT_L1_HITS         0
#define GDT_EVENT_SHADOW_HITS     1
#define GDT_EVENT_L2_HITS         2
#define GDT_EVENT_BANK_CONFLICTS  3
#define GDT_EVENT_WALKS           4
#define GDT_EVENT_FENCES          5
#define GDT_NUM_EVENTS            6

#endif /* GDT_REGS_H */
