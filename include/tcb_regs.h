/* Turnings-IOCB register map */

#ifndef TCB_REGS_H
#define TCB_REGS_H

/* Register offsets from the APB base */
#define TCB_VERSION            0x000u
#define TCB_CTRL               0x004u
#define TCB_STATUS             0x008u
#define TCB_STREAM_ERR_LO      0x010u
#define TCB_STREAM_ERR_HI      0x014u
#define TCB_ORDERED_LO         0x018u
#define TCB_ORDERED_HI         0x01Cu
#define TCB_WINDOW             0x020u
#define TCB_TIMEOUT            0x024u
#define TCB_BACKOFF            0x028u
#define TCB_LOSS_THRESHOLD     0x02Cu
#define TCB_CREDIT_RESERVE     0x030u
#define TCB_ERR_TYPE           0x040u
#define TCB_ERR_STREAM         0x044u
#define TCB_ERR_ID             0x048u
#define TCB_ERR_ADDR_LO        0x04Cu
#define TCB_ERR_ADDR_HI        0x050u
#define TCB_RESV_WR            0x060u
#define TCB_RESV_RD            0x064u
#define TCB_SLOT_TABLE_LO      0x070u
#define TCB_SLOT_TABLE_HI      0x074u
#define TCB_CNT_COMMITS        0x100u
#define TCB_CNT_WRITEBACKS     0x104u
#define TCB_CNT_SNOOPS         0x108u
#define TCB_CNT_LOSSES         0x10Cu
#define TCB_CNT_REPLAYS        0x110u
#define TCB_CNT_RETRIES        0x114u
#define TCB_CNT_TIMEOUTS       0x118u
#define TCB_CNT_ERRORS         0x11Cu

/* Stream map: four AXI IDs per word, one byte each, stream in bits 5:0 */
#define TCB_STREAM_MAP(id)     (0x400u + ((id) & 0xFCu))
#define TCB_STREAM_MAP_SHIFT(id) (((id) & 3u) * 8u)

/* Ring context of a stream */
#define TCB_RING_CTX(stream)   (0x600u + 4u * (stream))
#define TCB_RING_CTX_BASE_MASK 0x000001FFu
#define TCB_RING_CTX_SIZE_SHIFT 16
#define TCB_RING_CTX_SIZE_MASK 0x000F0000u

/* CTRL */
#define TCB_CTRL_DRAIN         (1u << 0)
#define TCB_CTRL_IRQ_EN        (1u << 1)

/* STATUS */
#define TCB_STATUS_IDLE        (1u << 0)

/* RESV_WR, RESV_RD: one byte per QoS class */
#define TCB_RESV_SHIFT(cls)    (((cls) & 3u) * 8u)

/* SLOT_TABLE_LO holds entries 0 to 3, SLOT_TABLE_HI entries 4 to 7 */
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

/* Reset values */
#define TCB_VERSION_VALUE      0x00010000u
#define TCB_WINDOW_RESET       16u
#define TCB_TIMEOUT_RESET      4096u
#define TCB_BACKOFF_RESET      16u
#define TCB_LOSS_THRESHOLD_RESET 8u
#define TCB_CREDIT_RESERVE_RESET 2u
#define TCB_RESV_RESET         0x04000000u

#endif
