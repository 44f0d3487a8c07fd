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
#define IDL_REG_SLICE_SERVICE  0x028u
#define IDL_REG_RSV_ENABLE     0x02Cu
#define IDL_REG_POLICY_CTRL    0x030u
#define IDL_REG_REMAP_PERIOD   0x034u
#define IDL_REG_SEQ_CTRL       0x038u
#define IDL_REG_SEQ_STATUS     0x03Cu
#define IDL_REG_PART_MASK(p)   (0x040u + 0x4u * (unsigned)(p))
#define IDL_REG_CMD            0x080u
#define IDL_REG_WALK_CTRL      0x084u
#define IDL_REG_WALK_BASE_LO   0x088u
#define IDL_REG_WALK_BASE_HI   0x08Cu
#define IDL_REG_WALK_LIMIT_LO  0x090u
#define IDL_REG_WALK_LIMIT_HI  0x094u
#define IDL_REG_WALK_STATUS    0x098u
#define IDL_REG_WALK_BUCKETS(i) (0x0A0u + 0x4u * (unsigned)(i))
#define IDL_REG_EVENT(s, e)    (0x100u + 0x40u * (unsigned)(s) + 0x4u * (unsigned)(e))
#define IDL_REG_USAGE_CUR(s)   (0x500u + 0x4u * (unsigned)(s))
#define IDL_REG_USAGE_LAST(s)  (0x540u + 0x4u * (unsigned)(s))
#define IDL_REG_USAGE_TOTAL    0x580u
#define IDL_REG_BUCKET_TABLE(i) (0x600u + 0x4u * (unsigned)(i))

#define IDL_NUM_PARTITIONS     16u
#define IDL_NUM_SLICES         16u
#define IDL_NUM_EVENTS         10u
#define IDL_NUM_BUCKETS        256u
#define IDL_NUM_WALK_BUCKET_REGS 8u
#define IDL_NUM_BUCKET_TABLE_REGS 64u

/* reset values */
#define IDL_ID_VALUE           0x49444C4Cu
#define IDL_VERSION_VALUE      0x00020000u
#define IDL_IRQ_STATUS_RESET   0x00000000u
#define IDL_IRQ_ENABLE_RESET   0x00000000u
#define IDL_ERR_INFO_RESET     0x00000000u
#define IDL_MEMPORT_CTRL_RESET 0x00006031u
#define IDL_PART_MASK_RESET    0x00000FFFu
#define IDL_EVENT_RESET        0x00000000u
#define IDL_RSV_ENABLE_RESET   0x0000FFFFu
#define IDL_POLICY_CTRL_RESET  0x0C020840u
#define IDL_REMAP_PERIOD_RESET 0x000186A0u
#define IDL_SEQ_CTRL_RESET     0x00000001u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define IDL_IRQ_MEM_WRITE_ERR  (1u << 0)
#define IDL_IRQ_MEM_READ_ERR   (1u << 1)
#define IDL_IRQ_ECC_UNCORR     (1u << 2)
#define IDL_IRQ_ECC_CORR       (1u << 3)
#define IDL_IRQ_WALK_DONE      (1u << 4)
#define IDL_IRQ_RECONFIG_DONE  (1u << 5)
#define IDL_IRQ_MOVE_REJECTED  (1u << 6)
#define IDL_IRQ_CMD_REFUSED    (1u << 7)
#define IDL_IRQ_ALL            0xFFu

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
#define IDL_ERR_INFO_OVERFLOW      (1u << 16)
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
#define IDL_MEMPORT_CTRL_DRAIN_RESERVE_SHIFT  8u
#define IDL_MEMPORT_CTRL_DRAIN_RESERVE_MASK   (0xFFu << 8)
#define IDL_MEMPORT_CTRL_DRAIN_RESERVE_MAX    192u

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
#define IDL_EVENT_SWAP          8u
#define IDL_EVENT_MOVE          9u

/* SLICE_SERVICE */
#define IDL_SLICE_SERVICE_IN_SERVICE_MASK  0x0000FFFFu
#define IDL_SLICE_SERVICE_WALK_BUSY_SHIFT  16u
#define IDL_SLICE_SERVICE_WALK_BUSY_MASK   0xFFFF0000u

/* RSV_ENABLE */
#define IDL_RSV_ENABLE_MASK  0x0000FFFFu

/* POLICY_CTRL */
#define IDL_POLICY_ENABLE            (1u << 0)
#define IDL_POLICY_HYSTERESIS_SHIFT  4u
#define IDL_POLICY_HYSTERESIS_MASK   (0xFu << 4)
#define IDL_POLICY_MIN_LIVE_SHIFT    8u
#define IDL_POLICY_MIN_LIVE_MASK     (0x1Fu << 8)
#define IDL_POLICY_LOW_PCT_SHIFT     16u
#define IDL_POLICY_LOW_PCT_MASK      (0xFFu << 16)
#define IDL_POLICY_HIGH_PCT_SHIFT    24u
#define IDL_POLICY_HIGH_PCT_MASK     (0xFFu << 24)

/* REMAP_PERIOD */
#define IDL_REMAP_PERIOD_MIN  1024u

/* SEQ_CTRL */
#define IDL_SEQ_CTRL_STEAL_MASK  0x0000000Fu

/* SEQ_STATUS */
#define IDL_SEQ_STATUS_BUSY          (1u << 0)
#define IDL_SEQ_STATUS_KIND_SHIFT    1u
#define IDL_SEQ_STATUS_KIND_MASK     (0x3u << 1)
#define IDL_SEQ_STATUS_SLICE_SHIFT   4u
#define IDL_SEQ_STATUS_SLICE_MASK    (0xFu << 4)
#define IDL_SEQ_STATUS_BUCKET_SHIFT  8u
#define IDL_SEQ_STATUS_BUCKET_MASK   (0xFFu << 8)
#define IDL_SEQ_STATUS_DENIED        (1u << 16)
#define IDL_SEQ_KIND_NONE            0u
#define IDL_SEQ_KIND_POWER_DOWN      1u
#define IDL_SEQ_KIND_POWER_UP        2u
#define IDL_SEQ_KIND_MOVE            3u

/* CMD */
#define IDL_CMD_OP_SHIFT       0u
#define IDL_CMD_OP_MASK        (0x3u << 0)
#define IDL_CMD_SLICE_SHIFT    4u
#define IDL_CMD_SLICE_MASK     (0xFu << 4)
#define IDL_CMD_BUCKET_SHIFT   8u
#define IDL_CMD_BUCKET_MASK    (0xFFu << 8)
#define IDL_CMD_POWER_DOWN     0u
#define IDL_CMD_POWER_UP       1u
#define IDL_CMD_MOVE           2u

/* WALK_CTRL */
#define IDL_WALK_OP_SHIFT       0u
#define IDL_WALK_OP_MASK        (0x3u << 0)
#define IDL_WALK_FILTER_SHIFT   2u
#define IDL_WALK_FILTER_MASK    (0x3u << 2)
#define IDL_WALK_SLICE_SHIFT    4u
#define IDL_WALK_SLICE_MASK     (0xFu << 4)
#define IDL_WALK_STEAL_SHIFT    8u
#define IDL_WALK_STEAL_MASK     (0xFu << 8)
#define IDL_WALK_OP_CLEAN       1u
#define IDL_WALK_OP_CLEAN_INV   2u
#define IDL_WALK_OP_RSV_DISABLE 3u
#define IDL_WALK_FILTER_ALL     0u
#define IDL_WALK_FILTER_RANGE   1u
#define IDL_WALK_FILTER_BUCKET  2u

/* WALK_STATUS, write 1 to clear */
#define IDL_WALK_STATUS_DONE_MASK      0x0000FFFFu
#define IDL_WALK_STATUS_REFUSED_SHIFT  16u
#define IDL_WALK_STATUS_REFUSED_MASK   0xFFFF0000u

/* BUCKET_TABLE, one byte per bucket */
#define IDL_BUCKET_TABLE_SLICE_MASK   0x0Fu
#define IDL_BUCKET_TABLE_STATE_SHIFT  4u
#define IDL_BUCKET_TABLE_STATE_MASK   (0x3u << 4)
#define IDL_BUCKET_STATE_NORMAL       0u
#define IDL_BUCKET_STATE_DRAINING     1u
#define IDL_BUCKET_STATE_HELD         2u

#endif
