/* Turnings-IOCB register map */

#ifndef TCB_REGS_H
#define TCB_REGS_H

/* Register offsets from the APB base, with their access types */
#define TCB_VERSION            0x000u /* RO */
#define TCB_CTRL               0x004u /* RW */
#define TCB_STATUS             0x008u /* RO */
#define TCB_STREAM_ERR_LO      0x010u /* W1C */
#define TCB_STREAM_ERR_HI      0x014u /* W1C */
#define TCB_ORDERED_LO         0x018u /* RO */
#define TCB_ORDERED_HI         0x01Cu /* RO */
#define TCB_WINDOW             0x020u /* RW */
#define TCB_TIMEOUT            0x024u /* RW */
#define TCB_BACKOFF            0x028u /* RW */
#define TCB_LOSS_THRESHOLD     0x02Cu /* RW */
#define TCB_CREDIT_RESERVE     0x030u /* RW */
#define TCB_ERR_TYPE           0x040u /* RO, bit 31 W1C */
#define TCB_ERR_STREAM         0x044u /* RO */
#define TCB_ERR_ID             0x048u /* RO */
#define TCB_ERR_ADDR_LO        0x04Cu /* RO */
#define TCB_ERR_ADDR_HI        0x050u /* RO */
#define TCB_RESV_WR            0x060u /* RW */
#define TCB_RESV_RD            0x064u /* RW */
#define TCB_SLOT_TABLE_LO      0x070u /* RW */
#define TCB_SLOT_TABLE_HI      0x074u /* RW */
#define TCB_CNT_COMMITS        0x100u /* RO */
#define TCB_CNT_WRITEBACKS     0x104u /* RO */
#define TCB_CNT_SNOOPS         0x108u /* RO */
#define TCB_CNT_LOSSES         0x10Cu /* RO */
#define TCB_CNT_REPLAYS        0x110u /* RO */
#define TCB_CNT_RETRIES        0x114u /* RO */
#define TCB_CNT_TIMEOUTS       0x118u /* RO */
#define TCB_CNT_ERRORS         0x11Cu /* RO */
#define TCB_CNT_ORDERED        0x120u /* RO */

/* Stream map: four AXI IDs per word, one byte each, stream in bits 5:0 (RW) */
#define TCB_STREAM_MAP(id)     (0x400u + ((id) & 0xFCu))
#define TCB_STREAM_MAP_SHIFT(id) (((id) & 3u) * 8u)
#define TCB_STREAM_MAP_MASK    0x3Fu

/* Ring context of a stream (RW) */
#define TCB_RING_CTX(stream)   (0x600u + 4u * (stream))
#define TCB_RING_CTX_BASE_MASK 0x000001FFu
#define TCB_RING_CTX_SIZE_SHIFT 16
#define TCB_RING_CTX_SIZE_MASK 0x000F0000u

/* CTRL */
#define TCB_CTRL_DRAIN         (1u << 0)
#define TCB_CTRL_IRQ_EN        (1u << 1)

/* STATUS */
#define TCB_STATUS_IDLE        (1u << 0)

/* Field widths of the plain registers */
#define TCB_WINDOW_MASK        0x0000FFFFu
#define TCB_TIMEOUT_MASK       0x0000FFFFu
#define TCB_BACKOFF_MASK       0x000000FFu
#define TCB_LOSS_THRESHOLD_MASK 0x000000FFu
#define TCB_CREDIT_RESERVE_MASK 0x0000000Fu

/* QoS classes; class 3 is the latency class */
#define TCB_NUM_CLASSES        4u
#define TCB_CLASS_LATENCY      3u

/* RESV_WR, RESV_RD: trackers reserved for each class, one byte per class */
#define TCB_RESV_SHIFT(cls)    (((cls) & 3u) * 8u)
#define TCB_RESV_MASK          0xFFu

/* SLOT_TABLE_LO holds slots 0 to 3, SLOT_TABLE_HI slots 4 to 7 */
#define TCB_SLOTS              8u
#define TCB_SLOT_TABLE(n)      (TCB_SLOT_TABLE_LO + (((n) >> 2) & 1u) * 4u)
#define TCB_SLOT_SHIFT(n)      (((n) & 3u) * 8u)
#define TCB_SLOT_VALID         0x80u
#define TCB_SLOT_STREAM_MASK   0x3Fu

/* ERR_TYPE */
#define TCB_ERR_TYPE_MASK      0x0000000Fu
#define TCB_ERR_VALID          (1u << 31)
#define TCB_ERR_NONE           0u
#define TCB_ERR_FABRIC         1u
#define TCB_ERR_DATA           2u
#define TCB_ERR_TIMEOUT        3u
#define TCB_ERR_REFUSED        4u
#define TCB_ERR_CTX_IGNORED    5u
#define TCB_ERR_STREAM_MASK    0x0000003Fu
#define TCB_ERR_ID_MASK        0x000000FFu
#define TCB_ERR_ADDR_HI_MASK   0x0000FFFFu

/* Reset values; registers not listed reset to zero */
#define TCB_VERSION_VALUE      0x00010000u
#define TCB_STATUS_RESET       0x00000001u
#define TCB_WINDOW_RESET       16u
#define TCB_TIMEOUT_RESET      4096u
#define TCB_BACKOFF_RESET      16u
#define TCB_LOSS_THRESHOLD_RESET 8u
#define TCB_CREDIT_RESERVE_RESET 2u
#define TCB_RESV_RESET         0x04000000u
#define TCB_STREAM_MAP_RESET(id) ((id) & 0x3Fu)
#define TCB_RING_CTX_RESET(stream) (0x00030000u + 8u * (stream))

#endif
