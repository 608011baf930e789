// Turnings-IOCB shared definitions

`ifndef TCB_DEFINES_VH
`define TCB_DEFINES_VH

// AXI4 slave port
`define TCB_AXI_ADDR_W 48
`define TCB_AXI_ID_W 8
`define TCB_AXI_LEN_W 8
`define TCB_AXI_SIZE_W 3
`define TCB_AXI_BURST_W 2
`define TCB_AXI_CACHE_W 4
`define TCB_AXI_PROT_W 3
`define TCB_AXI_QOS_W 4
`define TCB_AXI_USER_W 8
`define TCB_AXI_DATA_W 512
`define TCB_AXI_STRB_W 64
`define TCB_AXI_RESP_W 2

// AXI burst types
`define TCB_BURST_FIXED 2'b00
`define TCB_BURST_INCR 2'b01
`define TCB_BURST_WRAP 2'b10

// AXI responses
`define TCB_RESP_OKAY 2'b00
`define TCB_RESP_EXOKAY 2'b01
`define TCB_RESP_SLVERR 2'b10
`define TCB_RESP_DECERR 2'b11

// AxUSER fields
`define TCB_USER_RELAXED 0
`define TCB_USER_NOSNOOP 1
`define TCB_USER_CLASS_LSB 2
`define TCB_USER_CLASS_MSB 3
`define TCB_USER_ATOP_LSB 4
`define TCB_USER_ATOP_MSB 6

// QoS classes
`define TCB_CLASS_W 2
`define TCB_NUM_CLASSES 4
`define TCB_CLASS_LATENCY 2'd3

// Atomic opcodes (AWUSER[6:4])
`define TCB_ATOP_W 3
`define TCB_ATOP_NONE 3'd0
`define TCB_ATOP_FETCH_ADD 3'd1
`define TCB_ATOP_SWAP 3'd2
`define TCB_ATOP_CAS 3'd3

// Lines
`define TCB_LINE_BYTES 64
`define TCB_LINE_OFFSET_W 6
`define TCB_LINE_ADDR_W 42
`define TCB_LINE_W 512
`define TCB_MASK_W 64

// Streams and ring pool
`define TCB_STREAM_W 6
`define TCB_RING_PTR_W 9
`define TCB_RING_SIZE_LOG2_W 4
`define TCB_RING_DEFAULT_SIZE_LOG2 4'd3

// Fabric transaction IDs: write trackers use 0 to 127 and read trackers
// 128 to 255, so bit 7 selects the side
`define TCB_TXN_W 8
`define TCB_TXN_READ_BIT 7
`define TCB_SNP_ID_W 8

// Acquire opcodes
`define TCB_ACQ_OP_W 2
`define TCB_ACQ_READ_SHARED 2'd0
`define TCB_ACQ_READ_UNIQUE 2'd1
`define TCB_ACQ_CLAIM_UNIQUE 2'd2
`define TCB_ACQ_READ_NO_SNOOP 2'd3

// Release opcodes
`define TCB_REL_OP_W 2
`define TCB_REL_WRITE_BACK 2'd0
`define TCB_REL_CLEAN_EVICT 2'd1
`define TCB_REL_WRITE_NO_SNOOP 2'd2

// Response-in opcodes
`define TCB_RSP_OP_W 3
`define TCB_RSP_GRANT 3'd0
`define TCB_RSP_WB_ACK 3'd1
`define TCB_RSP_NS_COMP 3'd2
`define TCB_RSP_RETRY 3'd3
`define TCB_RSP_ERROR 3'd4

// Snoop opcodes
`define TCB_SNP_OP_W 1
`define TCB_SNP_INV 1'b0

// Snoop response opcodes
`define TCB_SNPRSP_OP_W 1
`define TCB_SNPRSP_I 1'b0
`define TCB_SNPRSP_DATA 1'b1

// Data-out kinds
`define TCB_DAT_KIND_W 2
`define TCB_DAT_WRITE_BACK 2'd0
`define TCB_DAT_WRITE_NO_SNOOP 2'd1
`define TCB_DAT_SNOOP 2'd2

// Data-in status
`define TCB_DAT_STATUS_OK 1'b0
`define TCB_DAT_STATUS_ERROR 1'b1

// Credit return counts, sized for the most messages of a class per cycle
`define TCB_CRD_ACQ_W 2
`define TCB_CRD_REL_W 2
`define TCB_CRD_ACK_W 2
`define TCB_CRD_SNPRSP_W 1
`define TCB_CRD_DAT_W 1
`define TCB_CRD_SNP_W 1
`define TCB_CRD_RSP_W 2
`define TCB_CRD_DATIN_W 1

// Credits the bridge hands out as a receiver
`define TCB_SNP_CREDITS 8
`define TCB_RSP_CREDITS 16
`define TCB_FILL_DEPTH 8

// Atomic operand buffer
`define TCB_OPND_ENTRIES 8
`define TCB_OPND_W 3
`define TCB_OPND_DATA_W 256

// R order entry kinds
`define TCB_RKIND_W 2
`define TCB_RKIND_READ 2'd0
`define TCB_RKIND_REFUSED 2'd1
`define TCB_RKIND_ATOMIC 2'd2

// Per-class CSR fields: one byte per class or per slot
`define TCB_RESV_W 8
`define TCB_SLOTS 8
`define TCB_SLOT_VALID_BIT 7
`define TCB_LOSS_THRESHOLD_W 8

// Error log types
`define TCB_ERR_TYPE_W 4
`define TCB_ERR_NONE 4'd0
`define TCB_ERR_FABRIC 4'd1
`define TCB_ERR_DATA 4'd2
`define TCB_ERR_TIMEOUT 4'd3
`define TCB_ERR_REFUSED 4'd4
`define TCB_ERR_CTX_IGNORED 4'd5

// APB
`define TCB_APB_ADDR_W 12
`define TCB_APB_DATA_W 32

// CSR fields
`define TCB_WINDOW_W 16
`define TCB_TIMEOUT_W 16
`define TCB_BACKOFF_W 8
`define TCB_VERSION 32'h0001_0000

// CSR word addresses (byte offsets)
`define TCB_CSR_VERSION 12'h000
`define TCB_CSR_CTRL 12'h004
`define TCB_CSR_STATUS 12'h008
`define TCB_CSR_STREAM_ERR_LO 12'h010
`define TCB_CSR_STREAM_ERR_HI 12'h014
`define TCB_CSR_ORDERED_LO 12'h018
`define TCB_CSR_ORDERED_HI 12'h01C
`define TCB_CSR_WINDOW 12'h020
`define TCB_CSR_TIMEOUT 12'h024
`define TCB_CSR_BACKOFF 12'h028
`define TCB_CSR_LOSS_THRESHOLD 12'h02C
`define TCB_CSR_CREDIT_RESERVE 12'h030
`define TCB_CSR_ERR_TYPE 12'h040
`define TCB_CSR_ERR_STREAM 12'h044
`define TCB_CSR_ERR_ID 12'h048
`define TCB_CSR_ERR_ADDR_LO 12'h04C
`define TCB_CSR_ERR_ADDR_HI 12'h050
`define TCB_CSR_RESV_WR 12'h060
`define TCB_CSR_RESV_RD 12'h064
`define TCB_CSR_SLOT_TABLE_LO 12'h070
`define TCB_CSR_SLOT_TABLE_HI 12'h074
`define TCB_CSR_CNT_COMMITS 12'h100
`define TCB_CSR_CNT_WRITEBACKS 12'h104
`define TCB_CSR_CNT_SNOOPS 12'h108
`define TCB_CSR_CNT_LOSSES 12'h10C
`define TCB_CSR_CNT_REPLAYS 12'h110
`define TCB_CSR_CNT_RETRIES 12'h114
`define TCB_CSR_CNT_TIMEOUTS 12'h118
`define TCB_CSR_CNT_ERRORS 12'h11C
`define TCB_CSR_CNT_ORDERED 12'h120
`define TCB_CSR_STREAM_MAP_BASE 12'h400
`define TCB_CSR_RING_CTX_BASE 12'h600

`endif
