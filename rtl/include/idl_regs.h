#ifndef IDL_REGS_H
#define IDL_REGS_H

/* register offsets from the APB base */
#define IDL_REG_ID             0x000u
#define IDL_REG_VERSION        0x004u
#define IDL_REG_IRQ_STATUS     0x008u
#define IDL_REG_IRQ_ENABLE     0x00Cu
#define IDL_REG_ERR_ADDR_LO    0x010u
#define IDL_REG_ERR_ADDR_HI    0x014u
#define IDL_REG_ERR_INFO       0x018u
#define IDL_REG_SLICE_STATUS   0x020u
#define IDL_REG_MEMPORT_CTRL   0x024u
#define IDL_REG_PART_MASK(p)   (0x040u + 0x4u * (unsigned)(p))
#define IDL_REG_EVENT(s, e)    (0x100u + 0x20u * (unsigned)(s) + 0x4u * (unsigned)(e))

#define IDL_NUM_PARTITIONS     16u
#define IDL_NUM_SLICES         16u
#define IDL_NUM_EVENTS         8u

/* reset values */
#define IDL_ID_VALUE           0x49444C4Cu
#define IDL_VERSION_VALUE      0x00010000u
#define IDL_IRQ_STATUS_RESET   0x00000000u
#define IDL_IRQ_ENABLE_RESET   0x00000000u
#define IDL_ERR_INFO_RESET     0x00000000u
#define IDL_MEMPORT_CTRL_RESET 0x00000041u
#define IDL_PART_MASK_RESET    0x00000FFFu
#define IDL_EVENT_RESET        0x00000000u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define IDL_IRQ_MEM_WRITE_ERR  (1u << 0)
#define IDL_IRQ_MEM_READ_ERR   (1u << 1)
#define IDL_IRQ_ECC_UNCORR     (1u << 2)
#define IDL_IRQ_ECC_CORR       (1u << 3)
#define IDL_IRQ_WALK_DONE      (1u << 4)
#define IDL_IRQ_RECONFIG_DONE  (1u << 5)
#define IDL_IRQ_MOVE_REJECTED  (1u << 6)
#define IDL_IRQ_ALL            0x7Fu

/* ERR_ADDR_HI */
#define IDL_ERR_ADDR_HI_MASK   0x0000FFFFu

/* ERR_INFO, VALID is write 1 to clear */
#define IDL_ERR_INFO_VALID         (1u << 0)
#define IDL_ERR_INFO_TYPE_SHIFT    1u
#define IDL_ERR_INFO_TYPE_MASK     (0x7u << 1)
#define IDL_ERR_INFO_SLICE_SHIFT   8u
#define IDL_ERR_INFO_SLICE_MASK    (0xFu << 8)
#define IDL_ERR_INFO_PORT_SHIFT    12u
#define IDL_ERR_INFO_PORT_MASK     (0x3u << 12)
#define IDL_ERR_TYPE_MEM_WRITE     0u
#define IDL_ERR_TYPE_MEM_READ      1u
#define IDL_ERR_TYPE_ECC_UNCORR    2u

/* SLICE_STATUS */
#define IDL_SLICE_STATUS_POWERED_SHIFT     0u
#define IDL_SLICE_STATUS_POWERED_MASK      0x0000FFFFu
#define IDL_SLICE_STATUS_TAGS_READY_SHIFT  16u
#define IDL_SLICE_STATUS_TAGS_READY_MASK   0xFFFF0000u

/* MEMPORT_CTRL */
#define IDL_MEMPORT_CTRL_DRAIN_SHARE_EN     (1u << 0)
#define IDL_MEMPORT_CTRL_DRAIN_SHARE_SHIFT  4u
#define IDL_MEMPORT_CTRL_DRAIN_SHARE_MASK   (0xFu << 4)

/* PART_MASK */
#define IDL_PART_MASK_WAYS_MASK  0x00000FFFu

/* event counters of each slice */
#define IDL_EVENT_ACCESS        0u
#define IDL_EVENT_DIRECT_HIT    1u
#define IDL_EVENT_INDIRECT_HIT  2u
#define IDL_EVENT_MISS          3u
#define IDL_EVENT_EVICT         4u
#define IDL_EVENT_WRITEBACK     5u
#define IDL_EVENT_ECC_CORR      6u
#define IDL_EVENT_ECC_UNCORR    7u

#endif
