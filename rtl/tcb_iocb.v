// Turnings-IOCB top level

`include "tcb_defines.vh"

module tcb_iocb #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128,
    parameter NUM_STREAMS = 64,
    parameter RING_ENTRIES = 512
) (
    input wire clk,
    input wire rst_n,

    // AXI4 slave: write address
    input  wire [   `TCB_AXI_ID_W-1:0] s_axi_awid,
    input  wire [ `TCB_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [  `TCB_AXI_LEN_W-1:0] s_axi_awlen,
    input  wire [ `TCB_AXI_SIZE_W-1:0] s_axi_awsize,
    input  wire [`TCB_AXI_BURST_W-1:0] s_axi_awburst,
    input  wire                        s_axi_awlock,
    input  wire [`TCB_AXI_CACHE_W-1:0] s_axi_awcache,
    input  wire [ `TCB_AXI_PROT_W-1:0] s_axi_awprot,
    input  wire [  `TCB_AXI_QOS_W-1:0] s_axi_awqos,
    input  wire [ `TCB_AXI_USER_W-1:0] s_axi_awuser,
    input  wire                        s_axi_awvalid,
    output wire                        s_axi_awready,

    // AXI4 slave: write data
    input  wire [`TCB_AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [`TCB_AXI_STRB_W-1:0] s_axi_wstrb,
    input  wire                       s_axi_wlast,
    input  wire                       s_axi_wvalid,
    output wire                       s_axi_wready,

    // AXI4 slave: write response
    output wire [  `TCB_AXI_ID_W-1:0] s_axi_bid,
    output wire [`TCB_AXI_RESP_W-1:0] s_axi_bresp,
    output wire                       s_axi_bvalid,
    input  wire                       s_axi_bready,

    // AXI4 slave: read address
    input  wire [   `TCB_AXI_ID_W-1:0] s_axi_arid,
    input  wire [ `TCB_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [  `TCB_AXI_LEN_W-1:0] s_axi_arlen,
    input  wire [ `TCB_AXI_SIZE_W-1:0] s_axi_arsize,
    input  wire [`TCB_AXI_BURST_W-1:0] s_axi_arburst,
    input  wire                        s_axi_arlock,
    input  wire [`TCB_AXI_CACHE_W-1:0] s_axi_arcache,
    input  wire [ `TCB_AXI_PROT_W-1:0] s_axi_arprot,
    input  wire [  `TCB_AXI_QOS_W-1:0] s_axi_arqos,
    input  wire [ `TCB_AXI_USER_W-1:0] s_axi_aruser,
    input  wire                        s_axi_arvalid,
    output wire                        s_axi_arready,

    // AXI4 slave: read data
    output wire [  `TCB_AXI_ID_W-1:0] s_axi_rid,
    output wire [`TCB_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [`TCB_AXI_RESP_W-1:0] s_axi_rresp,
    output wire                       s_axi_rlast,
    output wire                       s_axi_rvalid,
    input  wire                       s_axi_rready,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`TCB_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`TCB_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire [`TCB_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    // Fabric request out
    output wire                        m_req_wacq_valid,
    output wire [   `TCB_ACQ_OP_W-1:0] m_req_wacq_op,
    output wire [      `TCB_TXN_W-1:0] m_req_wacq_txn,
    output wire [`TCB_LINE_ADDR_W-1:0] m_req_wacq_addr,
    output wire                        m_req_racq_valid,
    output wire [   `TCB_ACQ_OP_W-1:0] m_req_racq_op,
    output wire [      `TCB_TXN_W-1:0] m_req_racq_txn,
    output wire [`TCB_LINE_ADDR_W-1:0] m_req_racq_addr,
    output wire                        m_req_wrel_valid,
    output wire [   `TCB_REL_OP_W-1:0] m_req_wrel_op,
    output wire [      `TCB_TXN_W-1:0] m_req_wrel_txn,
    output wire [`TCB_LINE_ADDR_W-1:0] m_req_wrel_addr,
    output wire                        m_req_rrel_valid,
    output wire [   `TCB_REL_OP_W-1:0] m_req_rrel_op,
    output wire [      `TCB_TXN_W-1:0] m_req_rrel_txn,
    output wire [`TCB_LINE_ADDR_W-1:0] m_req_rrel_addr,
    input  wire [  `TCB_CRD_ACQ_W-1:0] m_req_acq_credit,
    input  wire [  `TCB_CRD_REL_W-1:0] m_req_rel_credit,

    // Fabric response out
    output wire                         m_rsp_ack0_valid,
    output wire [       `TCB_TXN_W-1:0] m_rsp_ack0_txn,
    output wire                         m_rsp_ack1_valid,
    output wire [       `TCB_TXN_W-1:0] m_rsp_ack1_txn,
    output wire                         m_rsp_snp_valid,
    output wire [ `TCB_SNPRSP_OP_W-1:0] m_rsp_snp_op,
    output wire [    `TCB_SNP_ID_W-1:0] m_rsp_snp_id,
    input  wire [   `TCB_CRD_ACK_W-1:0] m_rsp_ack_credit,
    input  wire [`TCB_CRD_SNPRSP_W-1:0] m_rsp_snp_credit,

    // Fabric data out
    output wire                       m_dat_valid,
    output wire [`TCB_DAT_KIND_W-1:0] m_dat_kind,
    output wire [     `TCB_TXN_W-1:0] m_dat_id,
    output wire [    `TCB_LINE_W-1:0] m_dat_data,
    output wire [    `TCB_MASK_W-1:0] m_dat_be,
    input  wire [ `TCB_CRD_DAT_W-1:0] m_dat_credit,

    // Fabric snoop in
    input  wire                        s_snp_valid,
    input  wire [   `TCB_SNP_OP_W-1:0] s_snp_op,
    input  wire [   `TCB_SNP_ID_W-1:0] s_snp_id,
    input  wire [`TCB_LINE_ADDR_W-1:0] s_snp_addr,
    output wire [  `TCB_CRD_SNP_W-1:0] s_snp_credit,

    // Fabric response in
    input  wire                      s_rsp0_valid,
    input  wire [ `TCB_RSP_OP_W-1:0] s_rsp0_op,
    input  wire [    `TCB_TXN_W-1:0] s_rsp0_txn,
    input  wire                      s_rsp1_valid,
    input  wire [ `TCB_RSP_OP_W-1:0] s_rsp1_op,
    input  wire [    `TCB_TXN_W-1:0] s_rsp1_txn,
    output wire [`TCB_CRD_RSP_W-1:0] s_rsp_credit,

    // Fabric data in
    input  wire                        s_dat_valid,
    input  wire [      `TCB_TXN_W-1:0] s_dat_txn,
    input  wire                        s_dat_status,
    input  wire [     `TCB_LINE_W-1:0] s_dat_data,
    output wire [`TCB_CRD_DATIN_W-1:0] s_dat_credit,

    // Interrupt
    output wire irq
);

  localparam WT_IDX_W = $clog2(NUM_WT);
  localparam RT_IDX_W = $clog2(NUM_RT);
  localparam ENTRY_W = WT_IDX_W + 1;
  localparam BURST_ENTRIES = NUM_WT;
  localparam TAG_W = $clog2(BURST_ENTRIES);
  localparam RTAG_ENTRIES = NUM_RT;
  localparam RTAG_W = $clog2(RTAG_ENTRIES);
  localparam RING_IDX_W = $clog2(RING_ENTRIES);
  localparam RT_CNT_W = $clog2(NUM_RT + 1);

  // Stream map register access
  wire                                         map_wr_valid;
  wire [                                  5:0] map_wr_word;
  wire [                  `TCB_APB_DATA_W-1:0] map_wr_data;
  wire [                                  3:0] map_wr_strb;
  wire [                                  5:0] map_rd_word;
  wire [                  `TCB_APB_DATA_W-1:0] map_rd_data;

  // Read allocation and R order
  wire                                         ord_room;
  wire [                           RTAG_W-1:0] ord_tag;
  wire                                         ord_valid;
  wire [                    `TCB_AXI_ID_W-1:0] ord_id;
  wire                                         ord_refused;
  wire [                   `TCB_AXI_LEN_W-1:0] ord_len;
  wire [                           RTAG_W-1:0] aord_tag;
  wire                                         ralloc_valid;
  wire                                         ralloc_ready;
  wire [                         RT_IDX_W-1:0] ralloc_idx;
  wire [                    `TCB_STREAM_W-1:0] ralloc_stream;
  wire [                     `TCB_CLASS_W-1:0] ralloc_class;
  wire                                         ralloc_nosnoop;
  wire [                    `TCB_AXI_ID_W-1:0] ralloc_id;
  wire [                           RTAG_W-1:0] ralloc_rtag;
  wire                                         ralloc_first;
  wire                                         ralloc_last;
  wire [                   `TCB_AXI_LEN_W-1:0] ralloc_beats;
  wire [                 `TCB_LINE_ADDR_W-1:0] ralloc_addr;
  wire                                         ralloc_rcur;
  wire                                         ralloc_fence_valid;
  wire [                         WT_IDX_W-1:0] ralloc_fence_idx;
  wire                                         ralloc_fire;
  wire                                         rcur_valid;
  wire [                           RTAG_W-1:0] rcur_rtag;
  wire [                         RT_CNT_W-1:0] rt_free_count;
  wire                                         rt_quarantined;

  // Read trackers held per class
  wire [        `TCB_NUM_CLASSES*RT_CNT_W-1:0] rt_class_held;

  // Read acquire pick and R return lookup
  wire [                           NUM_RT-1:0] racq_req_vec;
  wire [                           NUM_RT-1:0] racq_lat_vec;
  wire [             NUM_RT*`TCB_STREAM_W-1:0] racq_stream_bus;
  wire                                         racq_pick_valid;
  wire [                         RT_IDX_W-1:0] racq_pick_idx;
  wire                                         racq_valid;
  wire [                    `TCB_ACQ_OP_W-1:0] racq_op;
  wire [                         RT_IDX_W-1:0] racq_idx;
  wire [                 `TCB_LINE_ADDR_W-1:0] racq_addr;
  wire                                         racq_latency;
  wire                                         rrel_valid;
  wire [                    `TCB_REL_OP_W-1:0] rrel_op;
  wire [                         RT_IDX_W-1:0] rrel_idx;
  wire [                 `TCB_LINE_ADDR_W-1:0] rrel_addr;
  wire                                         rleave_valid;
  wire [                         RT_IDX_W-1:0] rleave_idx;
  wire [                           NUM_RT-1:0] ret_ready_vec;
  wire [                         RT_IDX_W-1:0] ret_idx;
  wire [                   `TCB_AXI_LEN_W-1:0] ret_beats;
  wire                                         ret_err;
  wire                                         ret_last;
  wire                                         ret_next_valid;
  wire [                         RT_IDX_W-1:0] ret_next_idx;
  wire                                         ret_done_valid;
  wire [                         RT_IDX_W-1:0] ret_done_idx;
  wire                                         rbeat_req_valid;
  wire [                         RT_IDX_W-1:0] rbeat_req_slot;
  wire                                         ev_replay;
  wire                                         rt_idle;
  wire                                         ret_idle;

  // Atomic source port of the R return unit
  wire [                      `TCB_OPND_W-1:0] aret_idx;
  wire                                         aret_done_valid;
  wire [                      `TCB_OPND_W-1:0] aret_done_idx;

  // Allocation
  wire                                         alloc_valid;
  wire                                         alloc_ready;
  wire [                         WT_IDX_W-1:0] alloc_idx;
  wire [                    `TCB_STREAM_W-1:0] alloc_stream;
  wire [                     `TCB_CLASS_W-1:0] alloc_class;
  wire                                         alloc_relaxed;
  wire                                         alloc_nosnoop;
  wire [                      `TCB_ATOP_W-1:0] alloc_atop;
  wire [                    `TCB_AXI_ID_W-1:0] alloc_id;
  wire [                            TAG_W-1:0] alloc_tag;
  wire [                 `TCB_LINE_ADDR_W-1:0] alloc_addr;
  wire [                 $clog2(NUM_WT+1)-1:0] wt_free_count;
  wire [                           NUM_WT-1:0] wt_ack_due;
  wire                                         alloc_fire;
  wire [                      NUM_STREAMS-1:0] ring_space;

  // Write data
  wire                                         wdone_valid;
  wire [                         WT_IDX_W-1:0] wdone_idx;
  wire [                      `TCB_MASK_W-1:0] wdone_mask;
  wire                                         lbw_valid;
  wire                                         lbw_ready;
  wire [                         WT_IDX_W-1:0] lbw_slot;
  wire [                  `TCB_AXI_DATA_W-1:0] lbw_data;
  wire [                  `TCB_AXI_STRB_W-1:0] lbw_strb;

  // Retirement
  wire                                         retire_valid;
  wire [                            TAG_W-1:0] retire_tag;
  wire                                         retire_err;

  // Ingress status
  wire                                         ing_err_valid;
  wire [                    `TCB_STREAM_W-1:0] ing_err_stream;
  wire [                    `TCB_AXI_ID_W-1:0] ing_err_id;
  wire [                  `TCB_AXI_ADDR_W-1:0] ing_err_addr;
  wire                                         ingress_idle;

  // Chains
  wire                                         wlink_valid;
  wire [                         WT_IDX_W-1:0] wlink_idx;
  wire                                         wlink_head;
  wire [                          ENTRY_W-1:0] wlink_pred;
  wire                                         rlink_valid;
  wire [                         RT_IDX_W-1:0] rlink_idx;
  wire                                         rlink_head;
  wire [                          ENTRY_W-1:0] rlink_pred;
  wire [                           NUM_WT-1:0] head_w;
  wire [                           NUM_RT-1:0] head_r;
  wire [                           NUM_WT-1:0] insert_match_w;
  wire [                           NUM_RT-1:0] insert_match_r;
  wire                                         wleave_valid;
  wire [                         WT_IDX_W-1:0] wleave_idx;

  // Ordering engine
  wire [                           NUM_WT-1:0] oldest_vec;
  wire [                           NUM_WT-1:0] pass_vec;
  wire [                           NUM_WT-1:0] fence_vec;
  wire [                           NUM_WT-1:0] order_fence_vec;
  wire [                           NUM_WT-1:0] issue_vec;
  wire [                           NUM_WT-1:0] issue_adv_vec;
  wire [                      NUM_STREAMS-1:0] stream_busy;
  wire [                      NUM_STREAMS-1:0] ordered_mode;

  // Ring contexts
  wire                                         ctx_wr_valid;
  wire [                    `TCB_STREAM_W-1:0] ctx_wr_stream;
  wire [                       RING_IDX_W-1:0] ctx_wr_base;
  wire [            `TCB_RING_SIZE_LOG2_W-1:0] ctx_wr_size_log2;
  wire                                         ctx_wr_ignored;
  wire [                    `TCB_STREAM_W-1:0] ctx_rd_stream;
  wire [                       RING_IDX_W-1:0] ctx_rd_base;
  wire [            `TCB_RING_SIZE_LOG2_W-1:0] ctx_rd_size_log2;

  // Acquire and release
  wire                                         wacq_valid;
  wire                                         wacq_ready;
  wire [                    `TCB_ACQ_OP_W-1:0] wacq_op;
  wire [                         WT_IDX_W-1:0] wacq_idx;
  wire [                 `TCB_LINE_ADDR_W-1:0] wacq_addr;
  wire                                         wacq_latency;
  wire                                         wrel_valid;
  wire                                         wrel_ready;
  wire [                    `TCB_REL_OP_W-1:0] wrel_op;
  wire [                         WT_IDX_W-1:0] wrel_idx;
  wire [                 `TCB_LINE_ADDR_W-1:0] wrel_addr;
  wire [                      `TCB_MASK_W-1:0] wrel_be;

  // Responses to the write trackers
  wire                                         wrsp0_valid;
  wire [                    `TCB_RSP_OP_W-1:0] wrsp0_op;
  wire [                         WT_IDX_W-1:0] wrsp0_idx;
  wire                                         wrsp1_valid;
  wire [                    `TCB_RSP_OP_W-1:0] wrsp1_op;
  wire [                         WT_IDX_W-1:0] wrsp1_idx;
  wire                                         wdat_valid;
  wire [                         WT_IDX_W-1:0] wdat_idx;
  wire                                         wdat_err;
  wire                                         wtmo_valid;
  wire [                         WT_IDX_W-1:0] wtmo_idx;

  // Responses to the read trackers, unused until the read path lands
  wire                                         rrsp0_valid;
  wire [                    `TCB_RSP_OP_W-1:0] rrsp0_op;
  wire [                         RT_IDX_W-1:0] rrsp0_idx;
  wire                                         rrsp1_valid;
  wire [                    `TCB_RSP_OP_W-1:0] rrsp1_op;
  wire [                         RT_IDX_W-1:0] rrsp1_idx;
  wire                                         rdat_evt_valid;
  wire [                         RT_IDX_W-1:0] rdat_evt_idx;
  wire                                         rdat_evt_err;
  wire                                         rtmo_valid;
  wire [                         RT_IDX_W-1:0] rtmo_idx;

  // Line buffer traffic
  wire                                         fill_valid;
  wire [                       `TCB_TXN_W-1:0] fill_txn;
  wire [                      `TCB_LINE_W-1:0] fill_data;
  wire                                         fill_free;
  wire [                         WT_IDX_W-1:0] fill_mask_idx;
  wire [                      `TCB_MASK_W-1:0] fill_mask;
  wire                                         fill_done_valid;
  wire [                         WT_IDX_W-1:0] fill_done_idx;
  wire                                         rfill_done_valid;
  wire [                         RT_IDX_W-1:0] rfill_done_idx;
  wire                                         copy_valid;
  wire                                         copy_ready;
  wire                                         copy_slot_free;
  wire [                         WT_IDX_W-1:0] copy_src;
  wire [                         WT_IDX_W-1:0] copy_dst;
  wire [                      `TCB_MASK_W-1:0] copy_mask;
  wire                                         copy_done_valid;
  wire [                         WT_IDX_W-1:0] copy_done_dst;
  wire                                         relrd_valid;
  wire                                         relrd_ready;
  wire [                         WT_IDX_W-1:0] relrd_slot;
  wire [                  `TCB_DAT_KIND_W-1:0] relrd_kind;
  wire [                       `TCB_TXN_W-1:0] relrd_txn;
  wire [                      `TCB_MASK_W-1:0] relrd_be;
  wire                                         rdat_valid;
  wire [                  `TCB_DAT_KIND_W-1:0] rdat_kind;
  wire [                       `TCB_TXN_W-1:0] rdat_id;
  wire [                      `TCB_LINE_W-1:0] rdat_data;
  wire [                      `TCB_MASK_W-1:0] rdat_be;
  wire                                         rbeat_valid;
  wire [                      `TCB_LINE_W-1:0] rbeat_data;

  // Read-side request slots
  wire                                         racq_ready;
  wire                                         rrel_ready;

  // Snoop
  wire                                         snp_cam_valid;
  wire [                 `TCB_LINE_ADDR_W-1:0] snp_cam_addr;
  wire [                           NUM_WT-1:0] snp_match_w;
  wire [                           NUM_RT-1:0] snp_match_r;
  wire                                         snp_wtrk_valid;
  wire [                         WT_IDX_W-1:0] snp_wtrk_idx;
  wire                                         snp_wtrk_data;
  wire [                         WT_IDX_W-1:0] snp_wtrk_slot;
  wire                                         snp_rtrk_valid;
  wire [                         RT_IDX_W-1:0] snp_rtrk_idx;
  wire                                         snprd_valid;
  wire [                         WT_IDX_W-1:0] snprd_slot;
  wire [                    `TCB_SNP_ID_W-1:0] snprd_id;
  wire                                         snprsp_valid;
  wire [                 `TCB_SNPRSP_OP_W-1:0] snprsp_op;
  wire [                    `TCB_SNP_ID_W-1:0] snprsp_id;

  // Tracker status and errors
  wire                                         loss_valid;
  wire [                    `TCB_STREAM_W-1:0] loss_stream;
  wire                                         err_set_valid;
  wire [                    `TCB_STREAM_W-1:0] err_set_stream;
  wire                                         wt_err_valid;
  wire [                  `TCB_ERR_TYPE_W-1:0] wt_err_type;
  wire [                    `TCB_STREAM_W-1:0] wt_err_stream;
  wire [                    `TCB_AXI_ID_W-1:0] wt_err_id;
  wire [                 `TCB_LINE_ADDR_W-1:0] wt_err_addr;
  wire                                         rt_err_valid;
  wire [                  `TCB_ERR_TYPE_W-1:0] rt_err_type;
  wire [                    `TCB_STREAM_W-1:0] rt_err_stream;
  wire [                    `TCB_AXI_ID_W-1:0] rt_err_id;
  wire [                 `TCB_LINE_ADDR_W-1:0] rt_err_addr;
  wire                                         rt_poison_valid;
  wire [                         WT_IDX_W-1:0] rt_poison_idx;
  wire                                         wt_poison_valid;
  wire [                         RT_IDX_W-1:0] wt_poison_idx;
  wire                                         wt_idle;

  // Control
  wire                                         drain;
  wire [                    `TCB_WINDOW_W-1:0] window;
  wire [                   `TCB_TIMEOUT_W-1:0] timeout;
  wire [                   `TCB_BACKOFF_W-1:0] backoff;
  wire [                                  3:0] credit_reserve;
  wire [                      NUM_STREAMS-1:0] stream_err;

  // Events
  wire                                         ev_writeback;
  wire                                         ev_snoop;
  wire [                                  1:0] ev_retry;
  wire                                         ev_timeout;

  // QoS arbiter
  wire [`TCB_NUM_CLASSES*$clog2(NUM_WT+1)-1:0] wt_class_held;
  wire [                 `TCB_NUM_CLASSES-1:0] wt_class_allow;
  wire [                 `TCB_NUM_CLASSES-1:0] rt_class_allow;
  wire [                           NUM_WT-1:0] wacq_req_vec;
  wire [                           NUM_WT-1:0] wacq_lat_vec;
  wire [             NUM_WT*`TCB_STREAM_W-1:0] wacq_stream_bus;
  wire                                         wacq_pick_valid;
  wire [                         WT_IDX_W-1:0] wacq_pick_idx;
  wire                                         wacq_pick_take;
  wire                                         racq_pick_take;
  wire [     `TCB_NUM_CLASSES*`TCB_RESV_W-1:0] resv_wr;
  wire [     `TCB_NUM_CLASSES*`TCB_RESV_W-1:0] resv_rd;
  wire [                     `TCB_SLOTS*8-1:0] slot_table;

  // Progress monitor
  wire [      NUM_STREAMS*`TCB_RING_PTR_W-1:0] alloc_ptr_bus;
  wire [      NUM_STREAMS*`TCB_RING_PTR_W-1:0] commit_ptr_bus;
  wire [            `TCB_LOSS_THRESHOLD_W-1:0] loss_threshold;
  wire                                         ev_ordered;

  // Atomic unit
  wire                                         aexe_valid;
  wire [                         WT_IDX_W-1:0] aexe_idx;
  wire [                      `TCB_OPND_W-1:0] aexe_opnd;
  wire                                         aexe_armed;
  wire                                         afail_valid;
  wire [                      `TCB_OPND_W-1:0] afail_opnd;
  wire                                         aexe_done_valid;
  wire [                         WT_IDX_W-1:0] aexe_done_idx;
  wire                                         arw_valid;
  wire                                         arw_ready;
  wire [                         WT_IDX_W-1:0] arw_slot;
  wire                                         arw_armed;
  wire [                      `TCB_LINE_W-1:0] ard_data;
  wire [                      `TCB_LINE_W-1:0] awr_data;
  wire [                      `TCB_MASK_W-1:0] awr_mask;
  wire [                `TCB_OPND_ENTRIES-1:0] aret_ready_vec;
  wire [                      `TCB_LINE_W-1:0] aret_data;
  wire                                         aret_err;
  wire                                         atomic_idle;
  wire                                         aop_ready;
  wire                                         aexe_ready;
  wire [                      `TCB_OPND_W-1:0] aop_idx;

  // Atomic operand entries and R order entries from ingress
  wire                                         aop_valid;
  wire [                      `TCB_ATOP_W-1:0] aop_atop;
  wire [                  `TCB_AXI_SIZE_W-1:0] aop_size;
  wire [               `TCB_LINE_OFFSET_W-1:0] aop_offset;
  wire                                         aopw_valid;
  wire [                      `TCB_OPND_W-1:0] aopw_idx;
  wire [                 `TCB_OPND_DATA_W-1:0] aopw_data;
  wire                                         aord_valid;
  wire [                    `TCB_AXI_ID_W-1:0] aord_id;
  wire                                         aord_refused;
  wire [                      `TCB_OPND_W-1:0] aord_opnd;
  wire [                      `TCB_OPND_W-1:0] alloc_opnd;

  assign alloc_fire  = alloc_valid & alloc_ready;
  assign ralloc_fire = ralloc_valid & ralloc_ready;

  // Hold every valid, ready and credit return and the interrupt low while in
  // reset, including the first reset cycle, before the synchronous reset has
  // cleared the registers behind them
  wire unit_m_req_wacq_valid;
  wire unit_m_req_racq_valid;
  wire unit_m_req_wrel_valid;
  wire unit_m_req_rrel_valid;
  wire unit_m_rsp_ack0_valid;
  wire unit_m_rsp_ack1_valid;
  wire unit_m_rsp_snp_valid;
  wire unit_m_dat_valid;
  wire [`TCB_CRD_SNP_W-1:0] unit_s_snp_credit;
  wire [`TCB_CRD_RSP_W-1:0] unit_s_rsp_credit;
  wire [`TCB_CRD_DATIN_W-1:0] unit_s_dat_credit;
  wire unit_s_axi_awready;
  wire unit_s_axi_wready;
  wire unit_s_axi_bvalid;
  wire unit_s_axi_arready;
  wire unit_s_axi_rvalid;
  wire unit_irq;

  assign m_req_wacq_valid = unit_m_req_wacq_valid & rst_n;
  assign m_req_racq_valid = unit_m_req_racq_valid & rst_n;
  assign m_req_wrel_valid = unit_m_req_wrel_valid & rst_n;
  assign m_req_rrel_valid = unit_m_req_rrel_valid & rst_n;
  assign m_rsp_ack0_valid = unit_m_rsp_ack0_valid & rst_n;
  assign m_rsp_ack1_valid = unit_m_rsp_ack1_valid & rst_n;
  assign m_rsp_snp_valid = unit_m_rsp_snp_valid & rst_n;
  assign m_dat_valid = unit_m_dat_valid & rst_n;
  assign s_snp_credit = unit_s_snp_credit & {`TCB_CRD_SNP_W{rst_n}};
  assign s_rsp_credit = unit_s_rsp_credit & {`TCB_CRD_RSP_W{rst_n}};
  assign s_dat_credit = unit_s_dat_credit & {`TCB_CRD_DATIN_W{rst_n}};
  assign s_axi_awready = unit_s_axi_awready & rst_n;
  assign s_axi_wready = unit_s_axi_wready & rst_n;
  assign s_axi_bvalid = unit_s_axi_bvalid & rst_n;
  assign s_axi_arready = unit_s_axi_arready & rst_n;
  assign s_axi_rvalid = unit_s_axi_rvalid & rst_n;
  assign irq = unit_irq & rst_n;

  // Collect the AXI attributes the bridge ignores and the unit outputs that no
  // other unit takes. The R return unit takes the read array's data one cycle
  // after its read without a valid, the atomic unit takes an execution in every
  // cycle, and the R order tag of an atomic stays inside the R return unit.
  // The ordering engine's fence is left unused, because the write tracker forms
  // the same vector and drives ingress and the read trackers from its own copy.
  // Their checkers and the gate-level X rules still use these outputs.
  // verilator lint_off UNUSEDSIGNAL
  wire unused_inputs_and_outputs = &{
    1'b0,
    s_axi_awcache,
    s_axi_awprot,
    s_axi_awqos,
    s_axi_arlock,
    s_axi_arcache,
    s_axi_arprot,
    s_axi_arqos,
    rbeat_valid,
    aord_tag,
    aexe_ready,
    order_fence_vec
  };
  // verilator lint_on UNUSEDSIGNAL

  tcb_ingress #(
      .NUM_WT(NUM_WT),
      .NUM_RT(NUM_RT),
      .NUM_STREAMS(NUM_STREAMS),
      .BURST_ENTRIES(BURST_ENTRIES),
      .RTAG_ENTRIES(RTAG_ENTRIES)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awuser(s_axi_awuser),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(unit_s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(unit_s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(unit_s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_aruser(s_axi_aruser),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(unit_s_axi_arready),
      .s_map_wr_valid(map_wr_valid),
      .s_map_wr_word(map_wr_word),
      .s_map_wr_data(map_wr_data),
      .s_map_wr_strb(map_wr_strb),
      .map_rd_word(map_rd_word),
      .map_rd_data(map_rd_data),
      .ord_room(ord_room),
      .ord_tag(ord_tag),
      .m_ord_valid(ord_valid),
      .m_ord_id(ord_id),
      .m_ord_refused(ord_refused),
      .m_ord_len(ord_len),
      .m_aord_valid(aord_valid),
      .m_aord_id(aord_id),
      .m_aord_refused(aord_refused),
      .m_aord_opnd(aord_opnd),
      .m_aop_valid(aop_valid),
      .m_aop_ready(aop_ready),
      .m_aop_idx(aop_idx),
      .m_aop_atop(aop_atop),
      .m_aop_size(aop_size),
      .m_aop_offset(aop_offset),
      .m_aopw_valid(aopw_valid),
      .m_aopw_idx(aopw_idx),
      .m_aopw_data(aopw_data),
      .m_ralloc_valid(ralloc_valid),
      .m_ralloc_ready(ralloc_ready),
      .m_ralloc_stream(ralloc_stream),
      .m_ralloc_class(ralloc_class),
      .m_ralloc_nosnoop(ralloc_nosnoop),
      .m_ralloc_id(ralloc_id),
      .m_ralloc_rtag(ralloc_rtag),
      .m_ralloc_first(ralloc_first),
      .m_ralloc_last(ralloc_last),
      .m_ralloc_beats(ralloc_beats),
      .m_ralloc_addr(ralloc_addr),
      .m_ralloc_rcur(ralloc_rcur),
      .m_ralloc_fence_valid(ralloc_fence_valid),
      .m_ralloc_fence_idx(ralloc_fence_idx),
      .s_rcur_valid(rcur_valid),
      .s_rcur_rtag(rcur_rtag),
      .m_alloc_valid(alloc_valid),
      .m_alloc_ready(alloc_ready),
      .m_alloc_idx(alloc_idx),
      .m_alloc_stream(alloc_stream),
      .m_alloc_class(alloc_class),
      .m_alloc_relaxed(alloc_relaxed),
      .m_alloc_nosnoop(alloc_nosnoop),
      .m_alloc_atop(alloc_atop),
      .m_alloc_opnd(alloc_opnd),
      .m_alloc_id(alloc_id),
      .m_alloc_tag(alloc_tag),
      .m_alloc_addr(alloc_addr),
      .ring_space(ring_space),
      .stream_busy(stream_busy),
      .fence_vec(fence_vec),
      .m_wdone_valid(wdone_valid),
      .m_wdone_idx(wdone_idx),
      .m_wdone_mask(wdone_mask),
      .m_lbw_valid(lbw_valid),
      .m_lbw_ready(lbw_ready),
      .m_lbw_slot(lbw_slot),
      .m_lbw_data(lbw_data),
      .m_lbw_strb(lbw_strb),
      .s_retire_valid(retire_valid),
      .s_retire_tag(retire_tag),
      .s_retire_err(retire_err),
      .m_err_valid(ing_err_valid),
      .m_err_stream(ing_err_stream),
      .m_err_id(ing_err_id),
      .m_err_addr(ing_err_addr),
      .idle(ingress_idle)
  );

  tcb_wr_tracker #(
      .NUM_WT(NUM_WT),
      .NUM_RT(NUM_RT),
      .NUM_STREAMS(NUM_STREAMS),
      .BURST_ENTRIES(BURST_ENTRIES)
  ) u_wr_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .s_alloc_valid(alloc_valid),
      .s_alloc_ready(alloc_ready),
      .s_alloc_idx(alloc_idx),
      .s_alloc_stream(alloc_stream),
      .s_alloc_class(alloc_class),
      .s_alloc_relaxed(alloc_relaxed),
      .s_alloc_nosnoop(alloc_nosnoop),
      .s_alloc_atop(alloc_atop),
      .s_alloc_id(alloc_id),
      .s_alloc_tag(alloc_tag),
      .s_alloc_addr(alloc_addr),
      .s_alloc_opnd(alloc_opnd),
      .free_count(wt_free_count),
      .ack_due_vec(wt_ack_due),
      .class_held(wt_class_held),
      .class_allow(wt_class_allow),
      .s_wdone_valid(wdone_valid),
      .s_wdone_idx(wdone_idx),
      .s_wdone_mask(wdone_mask),
      .m_retire_valid(retire_valid),
      .m_retire_tag(retire_tag),
      .m_retire_err(retire_err),
      .s_wlink_valid(wlink_valid),
      .s_wlink_idx(wlink_idx),
      .s_wlink_head(wlink_head),
      .s_wlink_pred(wlink_pred),
      .s_rlink_valid(rlink_valid),
      .s_rlink_idx(rlink_idx),
      .s_rlink_head(rlink_head),
      .s_rlink_pred(rlink_pred),
      .insert_match_vec(insert_match_w),
      .head_vec(head_w),
      .m_leave_valid(wleave_valid),
      .m_leave_idx(wleave_idx),
      .m_poison_valid(wt_poison_valid),
      .m_poison_idx(wt_poison_idx),
      .s_poison_valid(rt_poison_valid),
      .s_poison_idx(rt_poison_idx),
      .oldest_vec(oldest_vec),
      .pass_vec(pass_vec),
      .fence_vec(fence_vec),
      .issue_vec(issue_vec),
      .issue_adv_vec(issue_adv_vec),
      .m_acq_valid(wacq_valid),
      .m_acq_ready(wacq_ready),
      .m_acq_op(wacq_op),
      .m_acq_idx(wacq_idx),
      .m_acq_addr(wacq_addr),
      .m_acq_latency(wacq_latency),
      .acq_req_vec(wacq_req_vec),
      .acq_lat_vec(wacq_lat_vec),
      .acq_stream_bus(wacq_stream_bus),
      .acq_pick_valid(wacq_pick_valid),
      .acq_pick_idx(wacq_pick_idx),
      .acq_pick_ready(wacq_pick_take),
      .m_rel_valid(wrel_valid),
      .m_rel_ready(wrel_ready),
      .m_rel_op(wrel_op),
      .m_rel_idx(wrel_idx),
      .m_rel_addr(wrel_addr),
      .m_rel_be(wrel_be),
      .s_rsp0_valid(wrsp0_valid),
      .s_rsp0_op(wrsp0_op),
      .s_rsp0_idx(wrsp0_idx),
      .s_rsp1_valid(wrsp1_valid),
      .s_rsp1_op(wrsp1_op),
      .s_rsp1_idx(wrsp1_idx),
      .s_dat_valid(wdat_valid),
      .s_dat_idx(wdat_idx),
      .s_dat_err(wdat_err),
      .s_tmo_valid(wtmo_valid),
      .s_tmo_idx(wtmo_idx),
      .s_fill_done_valid(fill_done_valid),
      .s_fill_done_idx(fill_done_idx),
      .fill_mask_idx(fill_mask_idx),
      .fill_mask(fill_mask),
      .m_copy_valid(copy_valid),
      .m_copy_ready(copy_ready),
      .m_copy_slot_free(copy_slot_free),
      .m_copy_src(copy_src),
      .m_copy_dst(copy_dst),
      .m_copy_mask(copy_mask),
      .s_copy_done_valid(copy_done_valid),
      .s_copy_done_dst(copy_done_dst),
      .m_aexe_valid(aexe_valid),
      .m_aexe_idx(aexe_idx),
      .m_aexe_opnd(aexe_opnd),
      .m_aexe_armed(aexe_armed),
      .m_afail_valid(afail_valid),
      .m_afail_opnd(afail_opnd),
      .s_aexe_done_valid(aexe_done_valid),
      .s_aexe_done_idx(aexe_done_idx),
      .s_snp_valid(snp_wtrk_valid),
      .s_snp_idx(snp_wtrk_idx),
      .s_snp_data(snp_wtrk_data),
      .s_snp_slot(snp_wtrk_slot),
      .m_loss_valid(loss_valid),
      .m_loss_stream(loss_stream),
      .window(window),
      .drain(drain),
      .stream_err(stream_err),
      .ordered_mode(ordered_mode),
      .m_err_set_valid(err_set_valid),
      .m_err_set_stream(err_set_stream),
      .m_err_valid(wt_err_valid),
      .m_err_type(wt_err_type),
      .m_err_stream(wt_err_stream),
      .m_err_id(wt_err_id),
      .m_err_addr(wt_err_addr),
      .ev_writeback(ev_writeback),
      .idle(wt_idle)
  );

  tcb_qos_arb #(
      .NUM_WT(NUM_WT),
      .NUM_RT(NUM_RT),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_qos_arb (
      .clk(clk),
      .rst_n(rst_n),
      .resv_wr(resv_wr),
      .resv_rd(resv_rd),
      .slot_table(slot_table),
      .wt_free_count(wt_free_count),
      .wt_class_held(wt_class_held),
      .wt_alloc_valid(alloc_fire),
      .wt_alloc_class(alloc_class),
      .wt_class_allow(wt_class_allow),
      .wt_acq_req_vec(wacq_req_vec),
      .wt_acq_lat_vec(wacq_lat_vec),
      .wt_acq_stream_bus(wacq_stream_bus),
      .wt_acq_pick_valid(wacq_pick_valid),
      .wt_acq_pick_idx(wacq_pick_idx),
      .wt_acq_pick_take(wacq_pick_take),
      .rt_free_count(rt_free_count),
      .rt_class_held(rt_class_held),
      .rt_alloc_valid(ralloc_fire),
      .rt_alloc_class(ralloc_class),
      .rt_class_allow(rt_class_allow),
      .rt_acq_req_vec(racq_req_vec),
      .rt_acq_lat_vec(racq_lat_vec),
      .rt_acq_stream_bus(racq_stream_bus),
      .rt_acq_pick_valid(racq_pick_valid),
      .rt_acq_pick_idx(racq_pick_idx),
      .rt_acq_pick_take(racq_pick_take)
  );

  tcb_progress #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_progress (
      .clk(clk),
      .rst_n(rst_n),
      .s_loss_valid(loss_valid),
      .s_loss_stream(loss_stream),
      .alloc_ptr_bus(alloc_ptr_bus),
      .commit_ptr_bus(commit_ptr_bus),
      .threshold(loss_threshold),
      .ordered_mode(ordered_mode),
      .ev_ordered(ev_ordered)
  );

  // Atomic execution and old values
  tcb_atomic #(
      .NUM_WT(NUM_WT)
  ) u_atomic (
      .clk(clk),
      .rst_n(rst_n),
      .s_aop_valid(aop_valid),
      .s_aop_ready(aop_ready),
      .s_aop_idx(aop_idx),
      .s_aop_atop(aop_atop),
      .s_aop_size(aop_size),
      .s_aop_offset(aop_offset),
      .s_aopw_valid(aopw_valid),
      .s_aopw_idx(aopw_idx),
      .s_aopw_data(aopw_data),
      .s_aexe_valid(aexe_valid),
      .s_aexe_ready(aexe_ready),
      .s_aexe_idx(aexe_idx),
      .s_aexe_opnd(aexe_opnd),
      .s_aexe_armed(aexe_armed),
      .m_aexe_done_valid(aexe_done_valid),
      .m_aexe_done_idx(aexe_done_idx),
      .s_afail_valid(afail_valid),
      .s_afail_opnd(afail_opnd),
      .m_arw_valid(arw_valid),
      .m_arw_ready(arw_ready),
      .m_arw_slot(arw_slot),
      .m_arw_armed(arw_armed),
      .ard_data(ard_data),
      .m_awr_data(awr_data),
      .m_awr_mask(awr_mask),
      .aret_ready_vec(aret_ready_vec),
      .aret_idx(aret_idx),
      .aret_data(aret_data),
      .aret_err(aret_err),
      .s_aret_done_valid(aret_done_valid),
      .s_aret_done_idx(aret_done_idx),
      .idle(atomic_idle)
  );

  tcb_rd_tracker #(
      .NUM_RT(NUM_RT),
      .NUM_WT(NUM_WT),
      .RTAG_ENTRIES(RTAG_ENTRIES)
  ) u_rd_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .s_alloc_valid(ralloc_valid),
      .s_alloc_ready(ralloc_ready),
      .s_alloc_idx(ralloc_idx),
      .s_alloc_stream(ralloc_stream),
      .s_alloc_class(ralloc_class),
      .s_alloc_nosnoop(ralloc_nosnoop),
      .s_alloc_id(ralloc_id),
      .s_alloc_rtag(ralloc_rtag),
      .s_alloc_first(ralloc_first),
      .s_alloc_last(ralloc_last),
      .s_alloc_beats(ralloc_beats),
      .s_alloc_addr(ralloc_addr),
      .s_alloc_rcur(ralloc_rcur),
      .s_alloc_fence_valid(ralloc_fence_valid),
      .s_alloc_fence_idx(ralloc_fence_idx),
      .free_count(rt_free_count),
      .quarantined(rt_quarantined),
      .class_held(rt_class_held),
      .class_allow(rt_class_allow),
      .fence_vec(fence_vec),
      .s_rlink_valid(rlink_valid),
      .s_rlink_idx(rlink_idx),
      .s_rlink_head(rlink_head),
      .s_rlink_pred(rlink_pred),
      .s_wlink_valid(wlink_valid),
      .s_wlink_idx(wlink_idx),
      .s_wlink_head(wlink_head),
      .s_wlink_pred(wlink_pred),
      .insert_match_vec(insert_match_r),
      .head_vec(head_r),
      .m_leave_valid(rleave_valid),
      .m_leave_idx(rleave_idx),
      .m_poison_valid(rt_poison_valid),
      .m_poison_idx(rt_poison_idx),
      .s_poison_valid(wt_poison_valid),
      .s_poison_idx(wt_poison_idx),
      .acq_req_vec(racq_req_vec),
      .acq_lat_vec(racq_lat_vec),
      .acq_stream_bus(racq_stream_bus),
      .acq_pick_valid(racq_pick_valid),
      .acq_pick_idx(racq_pick_idx),
      .acq_pick_ready(racq_pick_take),
      .m_acq_valid(racq_valid),
      .m_acq_ready(racq_ready),
      .m_acq_op(racq_op),
      .m_acq_idx(racq_idx),
      .m_acq_addr(racq_addr),
      .m_acq_latency(racq_latency),
      .m_rel_valid(rrel_valid),
      .m_rel_ready(rrel_ready),
      .m_rel_op(rrel_op),
      .m_rel_idx(rrel_idx),
      .m_rel_addr(rrel_addr),
      .s_rsp0_valid(rrsp0_valid),
      .s_rsp0_op(rrsp0_op),
      .s_rsp0_idx(rrsp0_idx),
      .s_rsp1_valid(rrsp1_valid),
      .s_rsp1_op(rrsp1_op),
      .s_rsp1_idx(rrsp1_idx),
      .s_dat_valid(rdat_evt_valid),
      .s_dat_idx(rdat_evt_idx),
      .s_dat_err(rdat_evt_err),
      .s_tmo_valid(rtmo_valid),
      .s_tmo_idx(rtmo_idx),
      .s_fill_done_valid(rfill_done_valid),
      .s_fill_done_idx(rfill_done_idx),
      .s_snp_valid(snp_rtrk_valid),
      .s_snp_idx(snp_rtrk_idx),
      .ret_ready_vec(ret_ready_vec),
      .ret_idx(ret_idx),
      .ret_beats(ret_beats),
      .ret_err(ret_err),
      .ret_last(ret_last),
      .ret_next_valid(ret_next_valid),
      .ret_next_idx(ret_next_idx),
      .s_ret_done_valid(ret_done_valid),
      .s_ret_done_idx(ret_done_idx),
      .m_err_valid(rt_err_valid),
      .m_err_type(rt_err_type),
      .m_err_stream(rt_err_stream),
      .m_err_id(rt_err_id),
      .m_err_addr(rt_err_addr),
      .ev_replay(ev_replay),
      .idle(rt_idle)
  );

  tcb_rd_return #(
      .NUM_RT(NUM_RT),
      .RTAG_ENTRIES(RTAG_ENTRIES)
  ) u_rd_return (
      .clk(clk),
      .rst_n(rst_n),
      .ord_room(ord_room),
      .ord_tag(ord_tag),
      .s_ord_valid(ord_valid),
      .s_ord_id(ord_id),
      .s_ord_refused(ord_refused),
      .s_ord_len(ord_len),
      .aord_tag(aord_tag),
      // Atomic order entries from ingress
      .s_aord_valid(aord_valid),
      .s_aord_id(aord_id),
      .s_aord_refused(aord_refused),
      .s_aord_opnd(aord_opnd),
      .s_ralloc_valid(ralloc_fire),
      .s_ralloc_idx(ralloc_idx),
      .s_ralloc_rtag(ralloc_rtag),
      .s_ralloc_first(ralloc_first),
      .m_rcur_valid(rcur_valid),
      .m_rcur_rtag(rcur_rtag),
      .rt_free_count(rt_free_count),
      .rt_quarantined(rt_quarantined),
      .ret_ready_vec(ret_ready_vec),
      .ret_idx(ret_idx),
      .ret_beats(ret_beats),
      .ret_err(ret_err),
      .ret_last(ret_last),
      .ret_next_valid(ret_next_valid),
      .ret_next_idx(ret_next_idx),
      .m_ret_done_valid(ret_done_valid),
      .m_ret_done_idx(ret_done_idx),
      .m_rbeat_valid(rbeat_req_valid),
      .m_rbeat_slot(rbeat_req_slot),
      .rbeat_data(rbeat_data),
      // Atomic old values
      .s_aret_ready_vec(aret_ready_vec),
      .aret_idx(aret_idx),
      .aret_data(aret_data),
      .aret_err(aret_err),
      .m_aret_done_valid(aret_done_valid),
      .m_aret_done_idx(aret_done_idx),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(unit_s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .idle(ret_idle)
  );

  tcb_order #(
      .NUM_WT(NUM_WT),
      .NUM_STREAMS(NUM_STREAMS),
      .RING_ENTRIES(RING_ENTRIES)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .s_app_valid(alloc_fire),
      .s_app_stream(alloc_stream),
      .s_app_idx(alloc_idx),
      .s_app_class(alloc_class),
      .ring_space(ring_space),
      .oldest_vec(oldest_vec),
      .pass_vec(pass_vec),
      .fence_vec(order_fence_vec),
      .issue_vec(issue_vec),
      .issue_adv_vec(issue_adv_vec),
      .ordered_mode(ordered_mode),
      .s_ctx_wr_valid(ctx_wr_valid),
      .s_ctx_wr_stream(ctx_wr_stream),
      .s_ctx_wr_base(ctx_wr_base),
      .s_ctx_wr_size_log2(ctx_wr_size_log2),
      .s_ctx_wr_ignored(ctx_wr_ignored),
      .ctx_rd_stream(ctx_rd_stream),
      .ctx_rd_base(ctx_rd_base),
      .ctx_rd_size_log2(ctx_rd_size_log2),
      .stream_busy(stream_busy),
      .alloc_ptr_bus(alloc_ptr_bus),
      .commit_ptr_bus(commit_ptr_bus)
  );

  tcb_conflict_cam #(
      .NUM_WT(NUM_WT),
      .NUM_RT(NUM_RT)
  ) u_conflict_cam (
      .clk(clk),
      .rst_n(rst_n),
      .s_wins_valid(alloc_fire),
      .s_wins_idx(alloc_idx),
      .s_wins_addr(alloc_addr),
      .s_rins_valid(ralloc_fire),
      .s_rins_idx(ralloc_idx),
      .s_rins_addr(ralloc_addr),
      .m_wlink_valid(wlink_valid),
      .m_wlink_idx(wlink_idx),
      .m_wlink_head(wlink_head),
      .m_wlink_pred(wlink_pred),
      .m_rlink_valid(rlink_valid),
      .m_rlink_idx(rlink_idx),
      .m_rlink_head(rlink_head),
      .m_rlink_pred(rlink_pred),
      .head_w(head_w),
      .head_r(head_r),
      .insert_match_w(insert_match_w),
      .insert_match_r(insert_match_r),
      .s_wleave_valid(wleave_valid),
      .s_wleave_idx(wleave_idx),
      .s_rleave_valid(rleave_valid),
      .s_rleave_idx(rleave_idx),
      .s_snp_valid(snp_cam_valid),
      .s_snp_addr(snp_cam_addr),
      .snp_match_w(snp_match_w),
      .snp_match_r(snp_match_r)
  );

  tcb_snoop #(
      .NUM_WT(NUM_WT),
      .NUM_RT(NUM_RT)
  ) u_snoop (
      .clk(clk),
      .rst_n(rst_n),
      .s_snp_valid(s_snp_valid),
      .s_snp_op(s_snp_op),
      .s_snp_id(s_snp_id),
      .s_snp_addr(s_snp_addr),
      .m_cam_valid(snp_cam_valid),
      .m_cam_addr(snp_cam_addr),
      .cam_match_w(snp_match_w),
      .cam_match_r(snp_match_r),
      .head_w(head_w),
      .head_r(head_r),
      .m_wtrk_valid(snp_wtrk_valid),
      .m_wtrk_idx(snp_wtrk_idx),
      .m_wtrk_data(snp_wtrk_data),
      .m_wtrk_slot(snp_wtrk_slot),
      .m_rtrk_valid(snp_rtrk_valid),
      .m_rtrk_idx(snp_rtrk_idx),
      .m_lbrd_valid(snprd_valid),
      .m_lbrd_slot(snprd_slot),
      .m_lbrd_id(snprd_id),
      .m_snprsp_valid(snprsp_valid),
      .m_snprsp_op(snprsp_op),
      .m_snprsp_id(snprsp_id),
      .ev_snoop(ev_snoop)
  );

  tcb_line_buffer #(
      .NUM_WT(NUM_WT),
      .NUM_RT(NUM_RT)
  ) u_line_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .s_w_valid(lbw_valid),
      .s_w_ready(lbw_ready),
      .s_w_slot(lbw_slot),
      .s_w_data(lbw_data),
      .s_w_strb(lbw_strb),
      .s_fill_valid(fill_valid),
      .s_fill_txn(fill_txn),
      .s_fill_data(fill_data),
      .fill_mask_idx(fill_mask_idx),
      .fill_mask(fill_mask),
      .m_fill_done_valid(fill_done_valid),
      .m_fill_done_idx(fill_done_idx),
      .m_rfill_done_valid(rfill_done_valid),
      .m_rfill_done_idx(rfill_done_idx),
      .fill_free(fill_free),
      .s_copy_valid(copy_valid),
      .s_copy_ready(copy_ready),
      .s_copy_slot_free(copy_slot_free),
      .s_copy_src(copy_src),
      .s_copy_dst(copy_dst),
      .s_copy_mask(copy_mask),
      .m_copy_done_valid(copy_done_valid),
      .m_copy_done_dst(copy_done_dst),
      .s_arw_valid(arw_valid),
      .s_arw_ready(arw_ready),
      .s_arw_slot(arw_slot),
      .s_arw_armed(arw_armed),
      .m_ard_data(ard_data),
      .s_awr_data(awr_data),
      .s_awr_mask(awr_mask),
      .s_snprd_valid(snprd_valid),
      .s_snprd_slot(snprd_slot),
      .s_snprd_id(snprd_id),
      .s_relrd_valid(relrd_valid),
      .s_relrd_ready(relrd_ready),
      .s_relrd_slot(relrd_slot),
      .s_relrd_kind(relrd_kind),
      .s_relrd_txn(relrd_txn),
      .s_relrd_be(relrd_be),
      .m_rdat_valid(rdat_valid),
      .m_rdat_kind(rdat_kind),
      .m_rdat_id(rdat_id),
      .m_rdat_data(rdat_data),
      .m_rdat_be(rdat_be),
      .s_rbeat_valid(rbeat_req_valid),
      .s_rbeat_slot(rbeat_req_slot),
      .m_rbeat_valid(rbeat_valid),
      .m_rbeat_data(rbeat_data)
  );

  tcb_fabric_if #(
      .NUM_WT(NUM_WT),
      .NUM_RT(NUM_RT)
  ) u_fabric_if (
      .clk(clk),
      .rst_n(rst_n),
      .m_req_wacq_valid(unit_m_req_wacq_valid),
      .m_req_wacq_op(m_req_wacq_op),
      .m_req_wacq_txn(m_req_wacq_txn),
      .m_req_wacq_addr(m_req_wacq_addr),
      .m_req_racq_valid(unit_m_req_racq_valid),
      .m_req_racq_op(m_req_racq_op),
      .m_req_racq_txn(m_req_racq_txn),
      .m_req_racq_addr(m_req_racq_addr),
      .m_req_wrel_valid(unit_m_req_wrel_valid),
      .m_req_wrel_op(m_req_wrel_op),
      .m_req_wrel_txn(m_req_wrel_txn),
      .m_req_wrel_addr(m_req_wrel_addr),
      .m_req_rrel_valid(unit_m_req_rrel_valid),
      .m_req_rrel_op(m_req_rrel_op),
      .m_req_rrel_txn(m_req_rrel_txn),
      .m_req_rrel_addr(m_req_rrel_addr),
      .m_req_acq_credit(m_req_acq_credit),
      .m_req_rel_credit(m_req_rel_credit),
      .m_rsp_ack0_valid(unit_m_rsp_ack0_valid),
      .m_rsp_ack0_txn(m_rsp_ack0_txn),
      .m_rsp_ack1_valid(unit_m_rsp_ack1_valid),
      .m_rsp_ack1_txn(m_rsp_ack1_txn),
      .m_rsp_snp_valid(unit_m_rsp_snp_valid),
      .m_rsp_snp_op(m_rsp_snp_op),
      .m_rsp_snp_id(m_rsp_snp_id),
      .m_rsp_ack_credit(m_rsp_ack_credit),
      .m_rsp_snp_credit(m_rsp_snp_credit),
      .m_dat_valid(unit_m_dat_valid),
      .m_dat_kind(m_dat_kind),
      .m_dat_id(m_dat_id),
      .m_dat_data(m_dat_data),
      .m_dat_be(m_dat_be),
      .m_dat_credit(m_dat_credit),
      .s_snp_valid(s_snp_valid),
      .s_snp_credit(unit_s_snp_credit),
      .s_rsp0_valid(s_rsp0_valid),
      .s_rsp0_op(s_rsp0_op),
      .s_rsp0_txn(s_rsp0_txn),
      .s_rsp1_valid(s_rsp1_valid),
      .s_rsp1_op(s_rsp1_op),
      .s_rsp1_txn(s_rsp1_txn),
      .s_rsp_credit(unit_s_rsp_credit),
      .s_dat_valid(s_dat_valid),
      .s_dat_txn(s_dat_txn),
      .s_dat_status(s_dat_status),
      .s_dat_data(s_dat_data),
      .s_dat_credit(unit_s_dat_credit),
      .s_wacq_valid(wacq_valid),
      .s_wacq_ready(wacq_ready),
      .s_wacq_op(wacq_op),
      .s_wacq_idx(wacq_idx),
      .s_wacq_addr(wacq_addr),
      .s_wacq_latency(wacq_latency),
      .s_racq_valid(racq_valid),
      .s_racq_ready(racq_ready),
      .s_racq_op(racq_op),
      .s_racq_idx(racq_idx),
      .s_racq_addr(racq_addr),
      .s_racq_latency(racq_latency),
      .s_wrel_valid(wrel_valid),
      .s_wrel_ready(wrel_ready),
      .s_wrel_op(wrel_op),
      .s_wrel_idx(wrel_idx),
      .s_wrel_addr(wrel_addr),
      .s_wrel_be(wrel_be),
      .s_rrel_valid(rrel_valid),
      .s_rrel_ready(rrel_ready),
      .s_rrel_op(rrel_op),
      .s_rrel_idx(rrel_idx),
      .s_rrel_addr(rrel_addr),
      .m_relrd_valid(relrd_valid),
      .m_relrd_ready(relrd_ready),
      .m_relrd_slot(relrd_slot),
      .m_relrd_kind(relrd_kind),
      .m_relrd_txn(relrd_txn),
      .m_relrd_be(relrd_be),
      .s_rdat_valid(rdat_valid),
      .s_rdat_kind(rdat_kind),
      .s_rdat_id(rdat_id),
      .s_rdat_data(rdat_data),
      .s_rdat_be(rdat_be),
      .s_snprsp_valid(snprsp_valid),
      .s_snprsp_op(snprsp_op),
      .s_snprsp_id(snprsp_id),
      .m_fill_valid(fill_valid),
      .m_fill_txn(fill_txn),
      .m_fill_data(fill_data),
      .fill_free(fill_free),
      .m_wrsp0_valid(wrsp0_valid),
      .m_wrsp0_op(wrsp0_op),
      .m_wrsp0_idx(wrsp0_idx),
      .m_wrsp1_valid(wrsp1_valid),
      .m_wrsp1_op(wrsp1_op),
      .m_wrsp1_idx(wrsp1_idx),
      .m_wdat_valid(wdat_valid),
      .m_wdat_idx(wdat_idx),
      .m_wdat_err(wdat_err),
      .m_wtmo_valid(wtmo_valid),
      .m_wtmo_idx(wtmo_idx),
      .m_rrsp0_valid(rrsp0_valid),
      .m_rrsp0_op(rrsp0_op),
      .m_rrsp0_idx(rrsp0_idx),
      .m_rrsp1_valid(rrsp1_valid),
      .m_rrsp1_op(rrsp1_op),
      .m_rrsp1_idx(rrsp1_idx),
      .m_rdat_evt_valid(rdat_evt_valid),
      .m_rdat_evt_idx(rdat_evt_idx),
      .m_rdat_evt_err(rdat_evt_err),
      .m_rtmo_valid(rtmo_valid),
      .m_rtmo_idx(rtmo_idx),
      .timeout(timeout),
      .backoff(backoff),
      .credit_reserve(credit_reserve),
      .ack_due_w(wt_ack_due),
      .ev_retry(ev_retry),
      .ev_timeout(ev_timeout)
  );

  tcb_csr #(
      .NUM_STREAMS (NUM_STREAMS),
      .RING_ENTRIES(RING_ENTRIES)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .m_map_wr_valid(map_wr_valid),
      .m_map_wr_word(map_wr_word),
      .m_map_wr_data(map_wr_data),
      .m_map_wr_strb(map_wr_strb),
      .map_rd_word(map_rd_word),
      .map_rd_data(map_rd_data),
      .m_ctx_wr_valid(ctx_wr_valid),
      .m_ctx_wr_stream(ctx_wr_stream),
      .m_ctx_wr_base(ctx_wr_base),
      .m_ctx_wr_size_log2(ctx_wr_size_log2),
      .m_ctx_wr_ignored(ctx_wr_ignored),
      .ctx_rd_stream(ctx_rd_stream),
      .ctx_rd_base(ctx_rd_base),
      .ctx_rd_size_log2(ctx_rd_size_log2),
      .drain(drain),
      .window(window),
      .timeout(timeout),
      .backoff(backoff),
      .credit_reserve(credit_reserve),
      .loss_threshold(loss_threshold),
      .resv_wr(resv_wr),
      .resv_rd(resv_rd),
      .slot_table(slot_table),
      .stream_err(stream_err),
      .irq(unit_irq),
      .s_err_set_valid(err_set_valid),
      .s_err_set_stream(err_set_stream),
      .s_wtrk_err_valid(wt_err_valid),
      .s_wtrk_err_type(wt_err_type),
      .s_wtrk_err_stream(wt_err_stream),
      .s_wtrk_err_id(wt_err_id),
      .s_wtrk_err_addr({wt_err_addr, {`TCB_LINE_OFFSET_W{1'b0}}}),
      .s_rtrk_err_valid(rt_err_valid),
      .s_rtrk_err_type(rt_err_type),
      .s_rtrk_err_stream(rt_err_stream),
      .s_rtrk_err_id(rt_err_id),
      .s_rtrk_err_addr({rt_err_addr, {`TCB_LINE_OFFSET_W{1'b0}}}),
      .s_ing_err_valid(ing_err_valid),
      .s_ing_err_stream(ing_err_stream),
      .s_ing_err_id(ing_err_id),
      .s_ing_err_addr(ing_err_addr),
      .bridge_idle(ingress_idle & wt_idle & rt_idle & ret_idle & atomic_idle),
      .ordered_mode(ordered_mode),
      .ev_commit(retire_valid & ~retire_err),
      .ev_writeback(ev_writeback),
      .ev_snoop(ev_snoop),
      .ev_loss(loss_valid),
      .ev_replay(ev_replay),
      .ev_retry(ev_retry),
      .ev_timeout(ev_timeout),
      .ev_ordered(ev_ordered)
  );

endmodule
