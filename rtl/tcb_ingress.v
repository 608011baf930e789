// AXI ingress

`include "tcb_defines.vh"

module tcb_ingress #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128,
    parameter NUM_STREAMS = 64,
    parameter BURST_ENTRIES = NUM_WT,
    parameter RTAG_ENTRIES = NUM_RT
) (
    input wire clk,
    input wire rst_n,

    // AXI write address
    input  wire [   `TCB_AXI_ID_W-1:0] s_axi_awid,
    input  wire [ `TCB_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [  `TCB_AXI_LEN_W-1:0] s_axi_awlen,
    input  wire [ `TCB_AXI_SIZE_W-1:0] s_axi_awsize,
    input  wire [`TCB_AXI_BURST_W-1:0] s_axi_awburst,
    // verilator lint_off UNUSEDSIGNAL
    // Exclusive writes are handled as normal writes, and AWUSER bit 7 is reserved
    input  wire                        s_axi_awlock,
    input  wire [ `TCB_AXI_USER_W-1:0] s_axi_awuser,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                        s_axi_awvalid,
    output wire                        s_axi_awready,

    // AXI write data
    input  wire [`TCB_AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [`TCB_AXI_STRB_W-1:0] s_axi_wstrb,
    // verilator lint_off UNUSEDSIGNAL
    // Burst length comes from AWLEN; the bound checker compares WLAST with it
    input  wire                       s_axi_wlast,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                       s_axi_wvalid,
    output wire                       s_axi_wready,

    // AXI write response
    output wire [  `TCB_AXI_ID_W-1:0] s_axi_bid,
    output wire [`TCB_AXI_RESP_W-1:0] s_axi_bresp,
    output wire                       s_axi_bvalid,
    input  wire                       s_axi_bready,

    // AXI read address
    input  wire [   `TCB_AXI_ID_W-1:0] s_axi_arid,
    input  wire [ `TCB_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [  `TCB_AXI_LEN_W-1:0] s_axi_arlen,
    input  wire [ `TCB_AXI_SIZE_W-1:0] s_axi_arsize,
    input  wire [`TCB_AXI_BURST_W-1:0] s_axi_arburst,
    // verilator lint_off UNUSEDSIGNAL
    // ARUSER carries only class and no-snoop
    input  wire [ `TCB_AXI_USER_W-1:0] s_axi_aruser,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                        s_axi_arvalid,
    output wire                        s_axi_arready,

    // Stream map register access from the CSR block, four IDs per word
    input  wire                       s_map_wr_valid,
    input  wire [                5:0] s_map_wr_word,
    input  wire [`TCB_APB_DATA_W-1:0] s_map_wr_data,
    input  wire [                3:0] s_map_wr_strb,
    input  wire [                5:0] map_rd_word,
    output wire [`TCB_APB_DATA_W-1:0] map_rd_data,

    // R order entries of ARs and atomic AWs, taken in acceptance order
    input  wire                            ord_room,
    input  wire [$clog2(RTAG_ENTRIES)-1:0] ord_tag,
    output wire                            m_ord_valid,
    output wire [       `TCB_AXI_ID_W-1:0] m_ord_id,
    output wire                            m_ord_refused,
    output wire [      `TCB_AXI_LEN_W-1:0] m_ord_len,
    output wire                            m_aord_valid,
    output wire [       `TCB_AXI_ID_W-1:0] m_aord_id,
    output wire                            m_aord_refused,
    output wire [         `TCB_OPND_W-1:0] m_aord_opnd,

    // Atomic operand entry, taken at the AW skid buffer's output
    output wire                          m_aop_valid,
    input  wire                          m_aop_ready,
    input  wire [       `TCB_OPND_W-1:0] m_aop_idx,
    output wire [       `TCB_ATOP_W-1:0] m_aop_atop,
    output wire [   `TCB_AXI_SIZE_W-1:0] m_aop_size,
    output wire [`TCB_LINE_OFFSET_W-1:0] m_aop_offset,

    // Atomic operand half line from the W beat
    output wire                        m_aopw_valid,
    output wire [     `TCB_OPND_W-1:0] m_aopw_idx,
    output wire [`TCB_OPND_DATA_W-1:0] m_aopw_data,

    // Read tracker allocation
    output wire                            m_ralloc_valid,
    input  wire                            m_ralloc_ready,
    output wire [       `TCB_STREAM_W-1:0] m_ralloc_stream,
    output wire [        `TCB_CLASS_W-1:0] m_ralloc_class,
    output wire                            m_ralloc_nosnoop,
    output wire [       `TCB_AXI_ID_W-1:0] m_ralloc_id,
    output wire [$clog2(RTAG_ENTRIES)-1:0] m_ralloc_rtag,
    output wire                            m_ralloc_first,
    output wire                            m_ralloc_last,
    output wire [      `TCB_AXI_LEN_W-1:0] m_ralloc_beats,
    output wire [    `TCB_LINE_ADDR_W-1:0] m_ralloc_addr,
    output wire                            m_ralloc_rcur,
    output wire                            m_ralloc_fence_valid,
    output wire [      $clog2(NUM_WT)-1:0] m_ralloc_fence_idx,

    // Burst holding the R channel while its next line op waits for a tracker
    input wire                            s_rcur_valid,
    input wire [$clog2(RTAG_ENTRIES)-1:0] s_rcur_rtag,

    // Write tracker allocation
    output wire                             m_alloc_valid,
    input  wire                             m_alloc_ready,
    input  wire [       $clog2(NUM_WT)-1:0] m_alloc_idx,
    output wire [        `TCB_STREAM_W-1:0] m_alloc_stream,
    output wire [         `TCB_CLASS_W-1:0] m_alloc_class,
    output wire                             m_alloc_relaxed,
    output wire                             m_alloc_nosnoop,
    output wire [          `TCB_ATOP_W-1:0] m_alloc_atop,
    output wire [          `TCB_OPND_W-1:0] m_alloc_opnd,
    output wire [        `TCB_AXI_ID_W-1:0] m_alloc_id,
    output wire [$clog2(BURST_ENTRIES)-1:0] m_alloc_tag,
    output wire [     `TCB_LINE_ADDR_W-1:0] m_alloc_addr,

    // Ring space and uncommitted writes per stream, and commit events, from the ordering engine
    input wire [NUM_STREAMS-1:0] ring_space,
    input wire [NUM_STREAMS-1:0] stream_busy,
    input wire [     NUM_WT-1:0] fence_vec,

    // Line data complete, one cycle after the last beat was written
    output wire                      m_wdone_valid,
    output wire [$clog2(NUM_WT)-1:0] m_wdone_idx,
    output wire [   `TCB_MASK_W-1:0] m_wdone_mask,

    // W beats into the write-side line buffer
    output wire                       m_lbw_valid,
    input  wire                       m_lbw_ready,
    output wire [ $clog2(NUM_WT)-1:0] m_lbw_slot,
    output wire [`TCB_AXI_DATA_W-1:0] m_lbw_data,
    output wire [`TCB_AXI_STRB_W-1:0] m_lbw_strb,

    // Line op retirement from the write trackers
    input wire                             s_retire_valid,
    input wire [$clog2(BURST_ENTRIES)-1:0] s_retire_tag,
    input wire                             s_retire_err,

    // Refused bursts for the error log
    output wire                       m_err_valid,
    output wire [  `TCB_STREAM_W-1:0] m_err_stream,
    output wire [  `TCB_AXI_ID_W-1:0] m_err_id,
    output wire [`TCB_AXI_ADDR_W-1:0] m_err_addr,

    output wire idle
);

  localparam TAG_W = $clog2(BURST_ENTRIES);
  localparam RTAG_W = $clog2(RTAG_ENTRIES);
  localparam OPS_W = `TCB_AXI_LEN_W + 1;
  localparam WALK_ADDR_W = `TCB_LINE_OFFSET_W + 4;
  localparam SLOT_QUEUE_DEPTH = 16;
  localparam [`TCB_AXI_SIZE_W-1:0] MAX_SIZE = 3'd6;
  localparam [`TCB_AXI_BURST_W-1:0] BURST_RESERVED = 2'b11;
  localparam [`TCB_AXI_LEN_W-1:0] WRAP_MAX_LEN = 8'd15;
  localparam [`TCB_AXI_SIZE_W-1:0] SIZE_4 = 3'd2;
  localparam [`TCB_AXI_SIZE_W-1:0] SIZE_8 = 3'd3;
  localparam [`TCB_AXI_SIZE_W-1:0] SIZE_16 = 3'd4;
  localparam [`TCB_AXI_SIZE_W-1:0] SIZE_32 = 3'd5;
  // Refused, stream, class, relaxed, no-snoop and opcode
  localparam AW_ATTR_W = 1 + `TCB_STREAM_W + `TCB_CLASS_W + 1 + 1 + `TCB_ATOP_W;
  localparam AW_W = AW_ATTR_W + `TCB_AXI_BURST_W + `TCB_AXI_SIZE_W +
      `TCB_AXI_LEN_W + `TCB_AXI_ADDR_W + `TCB_AXI_ID_W;
  // Refused, stream, class and no-snoop
  localparam AR_ATTR_W = 1 + `TCB_STREAM_W + `TCB_CLASS_W + 1;
  localparam AR_W = AR_ATTR_W + `TCB_AXI_BURST_W + `TCB_AXI_SIZE_W +
      `TCB_AXI_LEN_W + `TCB_AXI_ADDR_W + `TCB_AXI_ID_W;
  localparam AR_WAIT_W = 3;
  localparam AR_ORDER_W = 2;
  localparam AR_STREAM_LSB = AR_W - 1 - `TCB_STREAM_W;

  // AW skid buffer, carrying the stream and refusal decided at the port
  wire                          wrap_len_ok;
  wire [       `TCB_ATOP_W-1:0] aw_in_atop;
  wire                          aw_in_atomic;
  reg                           aw_in_size_ok;
  wire [`TCB_LINE_OFFSET_W-1:0] aw_in_size_low;
  wire                          aw_in_malformed;
  wire                          aw_in_refused;
  wire                          aw_in_relaxed;
  wire [     `TCB_STREAM_W-1:0] aw_in_stream;
  wire                          aw_skid_ready;
  wire [              AW_W-1:0] aw_in_data;
  wire                          aw_valid;
  wire [              AW_W-1:0] aw_data;
  wire                          aw_hold_valid;
  wire [              AW_W-1:0] aw_hold_data;

  wire [     `TCB_AXI_ID_W-1:0] aw_id;
  wire [   `TCB_AXI_ADDR_W-1:0] aw_addr;
  wire [    `TCB_AXI_LEN_W-1:0] aw_len;
  wire [   `TCB_AXI_SIZE_W-1:0] aw_size;
  wire [  `TCB_AXI_BURST_W-1:0] aw_burst;
  wire [      `TCB_CLASS_W-1:0] aw_class;
  wire                          aw_relaxed;
  wire                          aw_nosnoop;
  wire [       `TCB_ATOP_W-1:0] aw_atop;
  wire [       `TCB_OPND_W-1:0] aw_opnd;
  wire [     `TCB_STREAM_W-1:0] aw_stream;
  wire                          aw_refused;
  wire [     `TCB_STREAM_W-1:0] aw_hold_stream;
  wire                          aw_hold_refused;
  wire [       `TCB_ATOP_W-1:0] aw_hold_atop;

  // Atomic admission at the skid buffer's output
  wire                          aw_atomic;
  wire                          aw_admit_wait;
  wire                          aw_admit;
  wire                          aw_go;
  wire                          aw_split_ready;
  wire                          aw_take;
  reg                           aw_admitted_reg;
  reg                           aw_admitted_next;
  reg  [       `TCB_OPND_W-1:0] aw_opnd_reg;
  reg  [       `TCB_OPND_W-1:0] aw_opnd_next;
  wire [        AR_ORDER_W-1:0] aw_atomics_ahead;
  wire [        AR_ORDER_W-1:0] ar_in_order;

  // Burst table
  wire                          bt_free_valid;
  wire [             TAG_W-1:0] bt_free_tag;
  wire                          bt_alloc_valid;
  wire [     `TCB_AXI_ID_W-1:0] bt_alloc_id;
  wire [             OPS_W-1:0] bt_alloc_ops;
  wire                          bt_alloc_err;
  wire                          bt_empty;

  // Beat walk
  wire                          walk_valid;
  wire [       WALK_ADDR_W-1:0] walk_addr;
  wire [    `TCB_AXI_LEN_W-1:0] walk_len;
  wire [   `TCB_AXI_SIZE_W-1:0] walk_size;
  wire [  `TCB_AXI_BURST_W-1:0] walk_burst;
  wire                          walk_refused;
  wire                          walk_atomic;
  wire [       `TCB_OPND_W-1:0] walk_opnd;
  wire [             TAG_W-1:0] walk_tag;
  wire                          wlast_valid;
  wire [             TAG_W-1:0] wlast_tag;
  wire                          slot_queue_space;
  wire                          wdata_busy;

  wire                          alloc_fire;
  wire                          op_valid;
  wire [     `TCB_STREAM_W-1:0] op_stream;
  wire                          op_done;
  wire                          aw_err_valid;
  wire [     `TCB_STREAM_W-1:0] aw_err_stream;
  wire [     `TCB_AXI_ID_W-1:0] aw_err_id;
  wire [   `TCB_AXI_ADDR_W-1:0] aw_err_addr;

  // AR buffer
  wire                          ar_in_wrap_ok;
  wire                          ar_in_refused;
  wire [     `TCB_STREAM_W-1:0] ar_in_stream;
  wire [              AR_W-1:0] ar_in_data;
  wire                          aw_in_fire;
  wire                          aw_in_same;
  wire                          aw_hold_same;
  wire                          aw_out_same;
  wire                          aw_split_same;
  wire [         AR_WAIT_W-1:0] aw_out_ahead;
  wire [         AR_WAIT_W-1:0] aw_ahead;
  wire [         AR_WAIT_W-1:0] ar_in_wait;
  wire                          ar_valid;
  wire                          ar_ready;
  wire [              AR_W-1:0] ar_data;
  wire                          ar_clear;
  wire                          ar_s_ready;
  wire                          ar_hold_valid;
  wire                          ar_order_valid;
  wire [              AR_W-1:0] ar_order_data;
  wire                          ar_order_first;
  wire                          ar_ordered;
  wire                          ar_fence_valid;
  wire [    $clog2(NUM_WT)-1:0] ar_fence_idx;

  wire [     `TCB_AXI_ID_W-1:0] ar_id;
  wire [   `TCB_AXI_ADDR_W-1:0] ar_addr;
  wire [    `TCB_AXI_LEN_W-1:0] ar_len;
  wire [   `TCB_AXI_SIZE_W-1:0] ar_size;
  wire [  `TCB_AXI_BURST_W-1:0] ar_burst;
  wire [      `TCB_CLASS_W-1:0] ar_class;
  wire                          ar_nosnoop;
  wire [     `TCB_STREAM_W-1:0] ar_stream;
  wire                          ar_refused;
  wire [            RTAG_W-1:0] ar_rtag;
  wire                          ar_split_ready;
  wire                          ar_refuse_ok;
  wire                          rd_op_valid;

  // Refused AR report
  reg                           ar_err_valid_reg;
  reg                           ar_err_valid_next;
  reg  [     `TCB_STREAM_W-1:0] ar_err_stream_reg;
  reg  [     `TCB_STREAM_W-1:0] ar_err_stream_next;
  reg  [     `TCB_AXI_ID_W-1:0] ar_err_id_reg;
  reg  [     `TCB_AXI_ID_W-1:0] ar_err_id_next;
  reg  [   `TCB_AXI_ADDR_W-1:0] ar_err_addr_reg;
  reg  [   `TCB_AXI_ADDR_W-1:0] ar_err_addr_next;

  // Look the streams of AWID and ARID up at the ports
  tcb_ingress_stream_map #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_stream_map (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(s_map_wr_valid),
      .wr_word(s_map_wr_word),
      .wr_data(s_map_wr_data),
      .wr_strb(s_map_wr_strb),
      .rd_word(map_rd_word),
      .rd_data(map_rd_data),
      .wmap_id(s_axi_awid),
      .wmap_stream(aw_in_stream),
      .rmap_id(s_axi_arid),
      .rmap_stream(ar_in_stream)
  );

  // Check the sizes each atomic opcode allows
  assign aw_in_atop   = s_axi_awuser[`TCB_USER_ATOP_MSB:`TCB_USER_ATOP_LSB];
  assign aw_in_atomic = (aw_in_atop != `TCB_ATOP_NONE);

  always @(*) begin
    case (aw_in_atop)
      `TCB_ATOP_FETCH_ADD, `TCB_ATOP_SWAP:
      aw_in_size_ok = (s_axi_awsize == SIZE_4) | (s_axi_awsize == SIZE_8);
      `TCB_ATOP_CAS:
      aw_in_size_ok = (s_axi_awsize == SIZE_8) | (s_axi_awsize == SIZE_16) |
          (s_axi_awsize == SIZE_32);
      default: aw_in_size_ok = 1'b0;
    endcase
  end

  // Refuse malformed atomics and bursts whose beat sequence is undefined
  assign aw_in_size_low = ~({`TCB_LINE_OFFSET_W{1'b1}} << s_axi_awsize);
  assign aw_in_malformed = ~aw_in_size_ok | s_axi_awuser[`TCB_USER_NOSNOOP] |
      (s_axi_awlen != {`TCB_AXI_LEN_W{1'b0}}) |
      ((s_axi_awaddr[`TCB_LINE_OFFSET_W-1:0] & aw_in_size_low) != {`TCB_LINE_OFFSET_W{1'b0}});
  assign wrap_len_ok = (s_axi_awlen <= WRAP_MAX_LEN) & (s_axi_awlen != {`TCB_AXI_LEN_W{1'b0}}) &
      ((s_axi_awlen & (s_axi_awlen + 1'b1)) == {`TCB_AXI_LEN_W{1'b0}});
  assign aw_in_refused = (aw_in_atomic & aw_in_malformed) | (s_axi_awburst == BURST_RESERVED) |
      (s_axi_awsize > MAX_SIZE) | ((s_axi_awburst == `TCB_BURST_WRAP) & ~wrap_len_ok);
  assign aw_in_relaxed = s_axi_awuser[`TCB_USER_RELAXED] & ~aw_in_atomic;

  // Take every AW on skid buffer room alone, so AWREADY is registered
  assign s_axi_awready = aw_skid_ready;

  assign aw_in_data = {
    aw_in_refused,
    aw_in_stream,
    s_axi_awuser[`TCB_USER_CLASS_MSB:`TCB_USER_CLASS_LSB],
    aw_in_relaxed,
    s_axi_awuser[`TCB_USER_NOSNOOP],
    aw_in_atop,
    s_axi_awburst,
    s_axi_awsize,
    s_axi_awlen,
    s_axi_awaddr,
    s_axi_awid
  };

  tcb_skid #(
      .WIDTH(AW_W)
  ) u_aw_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_axi_awvalid),
      .s_ready(aw_skid_ready),
      .s_data(aw_in_data),
      .m_valid(aw_valid),
      .m_ready(aw_take),
      .m_data(aw_data),
      .hold_valid(aw_hold_valid),
      .hold_data(aw_hold_data)
  );

  assign {aw_refused, aw_stream, aw_class, aw_relaxed, aw_nosnoop, aw_atop} =
      aw_data[AW_W-1-:AW_ATTR_W];
  assign {aw_burst, aw_size, aw_len, aw_addr, aw_id} = aw_data[AW_W-AW_ATTR_W-1:0];
  assign aw_hold_refused = aw_hold_data[AW_W-1];
  assign aw_hold_stream = aw_hold_data[AW_W-2-:`TCB_STREAM_W];
  assign aw_hold_atop = aw_hold_data[AW_W-AW_ATTR_W+`TCB_ATOP_W-1-:`TCB_ATOP_W];

  // Admit an atomic at the skid output. It takes an R order entry, and an
  // operand entry unless refused, once an AR accepted ahead of it has taken
  // its own entry. The output and every AW behind it wait until then.
  assign aw_atomic = (aw_atop != `TCB_ATOP_NONE);
  assign aw_admit_wait = aw_valid & aw_atomic & ~aw_admitted_reg;
  assign aw_admit = aw_admit_wait & ord_room & ~ar_order_first & (aw_refused | m_aop_ready);
  assign aw_go = ~aw_atomic | aw_admitted_reg | aw_admit;
  assign aw_take = aw_valid & aw_go & aw_split_ready;
  assign aw_opnd = aw_admitted_reg ? aw_opnd_reg : m_aop_idx;

  assign m_aop_valid = aw_admit & ~aw_refused;
  assign m_aop_atop = aw_atop;
  assign m_aop_size = aw_size;
  assign m_aop_offset = aw_addr[`TCB_LINE_OFFSET_W-1:0];
  assign m_aord_valid = aw_admit;
  assign m_aord_id = aw_id;
  assign m_aord_refused = aw_refused;
  assign m_aord_opnd = m_aop_idx;

  // Keep the admission while the split register is busy
  always @(*) begin
    aw_admitted_next = aw_admitted_reg;
    aw_opnd_next = aw_opnd_reg;
    if (aw_take) begin
      aw_admitted_next = 1'b0;
    end else if (aw_admit) begin
      aw_admitted_next = 1'b1;
      aw_opnd_next = m_aop_idx;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_admitted_reg <= 1'b0;
    end else begin
      aw_admitted_reg <= aw_admitted_next;
    end
  end

  always @(posedge clk) begin
    aw_opnd_reg <= aw_opnd_next;
  end

  tcb_ingress_split #(
      .NUM_STREAMS  (NUM_STREAMS),
      .BURST_ENTRIES(BURST_ENTRIES)
  ) u_split (
      .clk(clk),
      .rst_n(rst_n),
      .s_aw_valid(aw_valid & aw_go),
      .s_aw_ready(aw_split_ready),
      .s_aw_id(aw_id),
      .s_aw_addr(aw_addr),
      .s_aw_len(aw_len),
      .s_aw_size(aw_size),
      .s_aw_burst(aw_burst),
      .s_aw_class(aw_class),
      .s_aw_relaxed(aw_relaxed),
      .s_aw_nosnoop(aw_nosnoop),
      .s_aw_stream(aw_stream),
      .s_aw_refused(aw_refused),
      .s_aw_atop(aw_atop),
      .s_aw_opnd(aw_opnd),
      .bt_free_valid(bt_free_valid),
      .bt_free_tag(bt_free_tag),
      .m_bt_valid(bt_alloc_valid),
      .m_bt_id(bt_alloc_id),
      .m_bt_ops(bt_alloc_ops),
      .m_bt_err(bt_alloc_err),
      .m_walk_valid(walk_valid),
      .m_walk_addr(walk_addr),
      .m_walk_len(walk_len),
      .m_walk_size(walk_size),
      .m_walk_burst(walk_burst),
      .m_walk_refused(walk_refused),
      .m_walk_atomic(walk_atomic),
      .m_walk_opnd(walk_opnd),
      .m_walk_tag(walk_tag),
      .m_alloc_valid(m_alloc_valid),
      .m_alloc_ready(m_alloc_ready),
      .m_alloc_stream(m_alloc_stream),
      .m_alloc_class(m_alloc_class),
      .m_alloc_relaxed(m_alloc_relaxed),
      .m_alloc_nosnoop(m_alloc_nosnoop),
      .m_alloc_atop(m_alloc_atop),
      .m_alloc_opnd(m_alloc_opnd),
      .m_alloc_id(m_alloc_id),
      .m_alloc_tag(m_alloc_tag),
      .m_alloc_addr(m_alloc_addr),
      .ring_space(ring_space),
      .slot_queue_space(slot_queue_space),
      .op_valid(op_valid),
      .op_stream(op_stream),
      .op_done(op_done),
      .m_err_valid(aw_err_valid),
      .m_err_stream(aw_err_stream),
      .m_err_id(aw_err_id),
      .m_err_addr(aw_err_addr)
  );

  assign alloc_fire = m_alloc_valid & m_alloc_ready;

  tcb_ingress_wdata #(
      .NUM_WT(NUM_WT),
      .BURST_ENTRIES(BURST_ENTRIES),
      .SLOT_QUEUE_DEPTH(SLOT_QUEUE_DEPTH)
  ) u_wdata (
      .clk(clk),
      .rst_n(rst_n),
      .s_walk_valid(walk_valid),
      .s_walk_addr(walk_addr),
      .s_walk_len(walk_len),
      .s_walk_size(walk_size),
      .s_walk_burst(walk_burst),
      .s_walk_refused(walk_refused),
      .s_walk_atomic(walk_atomic),
      .s_walk_opnd(walk_opnd),
      .s_walk_tag(walk_tag),
      .s_slot_valid(alloc_fire),
      .s_slot_idx(m_alloc_idx),
      .slot_queue_space(slot_queue_space),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .m_lbw_valid(m_lbw_valid),
      .m_lbw_ready(m_lbw_ready),
      .m_lbw_slot(m_lbw_slot),
      .m_lbw_data(m_lbw_data),
      .m_lbw_strb(m_lbw_strb),
      .m_aopw_valid(m_aopw_valid),
      .m_aopw_idx(m_aopw_idx),
      .m_aopw_data(m_aopw_data),
      .m_wdone_valid(m_wdone_valid),
      .m_wdone_idx(m_wdone_idx),
      .m_wdone_mask(m_wdone_mask),
      .m_wlast_valid(wlast_valid),
      .m_wlast_tag(wlast_tag),
      .busy(wdata_busy)
  );

  tcb_burst_table #(
      .ENTRIES(BURST_ENTRIES)
  ) u_burst_table (
      .clk(clk),
      .rst_n(rst_n),
      .free_valid(bt_free_valid),
      .free_tag(bt_free_tag),
      .s_alloc_valid(bt_alloc_valid),
      .s_alloc_id(bt_alloc_id),
      .s_alloc_ops(bt_alloc_ops),
      .s_alloc_err(bt_alloc_err),
      .s_retire_valid(s_retire_valid),
      .s_retire_tag(s_retire_tag),
      .s_retire_err(s_retire_err),
      .s_wlast_valid(wlast_valid),
      .s_wlast_tag(wlast_tag),
      .m_b_id(s_axi_bid),
      .m_b_resp(s_axi_bresp),
      .m_b_valid(s_axi_bvalid),
      .m_b_ready(s_axi_bready),
      .empty(bt_empty)
  );

  // Refuse ARs whose beat sequence is undefined
  assign ar_in_wrap_ok = (s_axi_arlen <= WRAP_MAX_LEN) & (s_axi_arlen != {`TCB_AXI_LEN_W{1'b0}}) &
      ((s_axi_arlen & (s_axi_arlen + 1'b1)) == {`TCB_AXI_LEN_W{1'b0}});
  assign ar_in_refused = (s_axi_arburst == BURST_RESERVED) | (s_axi_arsize > MAX_SIZE) |
      ((s_axi_arburst == `TCB_BURST_WRAP) & ~ar_in_wrap_ok);

  // Place the AR behind the youngest older AW of its stream. The AWs with
  // line ops are, oldest first, in the split register, the skid output, the
  // skid hold entry and the port, where an AW taken in the same cycle is older
  // than the AR. They leave in that order as their last line op allocates.
  // Refused AWs are left out because they can leave ahead of the split register.
  assign aw_in_fire = s_axi_awvalid & s_axi_awready;
  assign aw_in_same = aw_in_fire & ~aw_in_refused & (aw_in_stream == ar_in_stream);
  assign aw_hold_same = aw_hold_valid & ~aw_hold_refused & (aw_hold_stream == ar_in_stream);
  assign aw_out_same = aw_valid & ~aw_refused & (aw_stream == ar_in_stream);
  assign aw_split_same = op_valid & (op_stream == ar_in_stream);
  assign aw_out_ahead = {2'b00, op_valid} + {2'b00, aw_valid & ~aw_refused};
  assign aw_ahead = aw_out_ahead + {2'b00, aw_hold_valid & ~aw_hold_refused};
  assign ar_in_wait = ar_in_refused ? {AR_WAIT_W{1'b0}} :
      aw_in_same ? aw_ahead + 1'b1 :
      aw_hold_same ? aw_ahead :
      aw_out_same ? aw_out_ahead :
      aw_split_same ? {{(AR_WAIT_W - 1) {1'b0}}, 1'b1} : {AR_WAIT_W{1'b0}};

  // Count the atomics accepted ahead of the AR that have no R order entry yet
  assign aw_atomics_ahead = {1'b0, aw_admit_wait} +
      {1'b0, aw_hold_valid & (aw_hold_atop != `TCB_ATOP_NONE)};
  assign ar_in_order = aw_atomics_ahead + {1'b0, aw_in_fire & aw_in_atomic};

  // Take the R order entry of the oldest AR without one
  assign m_ord_valid = ar_order_valid;
  assign m_ord_id = ar_order_data[`TCB_AXI_ID_W-1:0];
  assign m_ord_refused = ar_order_data[AR_W-1];
  assign m_ord_len = ar_order_data[`TCB_AXI_ID_W+`TCB_AXI_ADDR_W+:`TCB_AXI_LEN_W];

  assign ar_in_data = {
    ar_in_refused,
    ar_in_stream,
    s_axi_aruser[`TCB_USER_CLASS_MSB:`TCB_USER_CLASS_LSB],
    s_axi_aruser[`TCB_USER_NOSNOOP],
    s_axi_arburst,
    s_axi_arsize,
    s_axi_arlen,
    s_axi_araddr,
    s_axi_arid
  };

  tcb_ingress_ar #(
      .WIDTH      (AR_W),
      .WAIT_W     (AR_WAIT_W),
      .ORDER_W    (AR_ORDER_W),
      .TAG_W      (RTAG_W),
      .NUM_WT     (NUM_WT),
      .NUM_STREAMS(NUM_STREAMS),
      .STREAM_W   (`TCB_STREAM_W),
      .STREAM_LSB (AR_STREAM_LSB)
  ) u_ar_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_axi_arvalid & ord_room),
      .s_ready(ar_s_ready),
      .s_data(ar_in_data),
      .s_wait(ar_in_wait),
      .s_order(ar_in_order),
      .write_valid(alloc_fire),
      .write_stream(m_alloc_stream),
      .write_idx(m_alloc_idx),
      .write_done(op_done),
      .stream_busy(stream_busy),
      .fence_vec(fence_vec),
      .order_done(aw_admit),
      .order_room(ord_room),
      .order_tag(ord_tag),
      .m_order_valid(ar_order_valid),
      .m_order_data(ar_order_data),
      .order_first(ar_order_first),
      .m_valid(ar_valid),
      .m_ready(ar_ready),
      .m_data(ar_data),
      .m_tag(ar_rtag),
      .m_clear(ar_clear),
      .m_ordered(ar_ordered),
      .m_fence_valid(ar_fence_valid),
      .m_fence_idx(ar_fence_idx),
      .hold_valid(ar_hold_valid)
  );

  assign s_axi_arready = ar_s_ready & ord_room;

  assign {ar_refused, ar_stream, ar_class, ar_nosnoop} = ar_data[AR_W-1-:AR_ATTR_W];
  assign {ar_burst, ar_size, ar_len, ar_addr, ar_id} = ar_data[AR_W-AR_ATTR_W-1:0];

  // Let a refused AR go when its report cannot meet a refused AW's
  assign ar_refuse_ok = ~(aw_take & aw_refused);
  assign ar_ready = ar_clear & ar_ordered & (ar_refused ? ar_refuse_ok : ar_split_ready);

  tcb_ingress_rsplit #(
      .NUM_WT      (NUM_WT),
      .RTAG_ENTRIES(RTAG_ENTRIES)
  ) u_rsplit (
      .clk(clk),
      .rst_n(rst_n),
      .s_ar_valid(ar_valid & ar_clear & ar_ordered & ~ar_refused),
      .s_ar_ready(ar_split_ready),
      .s_ar_id(ar_id),
      .s_ar_addr(ar_addr),
      .s_ar_len(ar_len),
      .s_ar_size(ar_size),
      .s_ar_burst(ar_burst),
      .s_ar_class(ar_class),
      .s_ar_nosnoop(ar_nosnoop),
      .s_ar_stream(ar_stream),
      .s_ar_rtag(ar_rtag),
      .s_ar_fence_valid(ar_fence_valid),
      .s_ar_fence_idx(ar_fence_idx),
      .fence_vec(fence_vec),
      .m_ralloc_valid(m_ralloc_valid),
      .m_ralloc_ready(m_ralloc_ready),
      .m_ralloc_stream(m_ralloc_stream),
      .m_ralloc_class(m_ralloc_class),
      .m_ralloc_nosnoop(m_ralloc_nosnoop),
      .m_ralloc_id(m_ralloc_id),
      .m_ralloc_rtag(m_ralloc_rtag),
      .m_ralloc_first(m_ralloc_first),
      .m_ralloc_last(m_ralloc_last),
      .m_ralloc_beats(m_ralloc_beats),
      .m_ralloc_addr(m_ralloc_addr),
      .m_ralloc_fence_valid(m_ralloc_fence_valid),
      .m_ralloc_fence_idx(m_ralloc_fence_idx),
      .op_valid(rd_op_valid)
  );

  // Let the line op the R channel waits for pass the class reservations
  assign m_ralloc_rcur = m_ralloc_valid & s_rcur_valid & (m_ralloc_rtag == s_rcur_rtag);

  // Report refused ARs
  always @(*) begin
    ar_err_valid_next  = ar_valid & ar_ready & ar_refused;
    ar_err_stream_next = ar_err_stream_reg;
    ar_err_id_next     = ar_err_id_reg;
    ar_err_addr_next   = ar_err_addr_reg;
    if (ar_err_valid_next) begin
      ar_err_stream_next = ar_stream;
      ar_err_id_next     = ar_id;
      ar_err_addr_next   = ar_addr;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_err_valid_reg <= 1'b0;
    end else begin
      ar_err_valid_reg <= ar_err_valid_next;
    end
  end

  always @(posedge clk) begin
    ar_err_stream_reg <= ar_err_stream_next;
    ar_err_id_reg     <= ar_err_id_next;
    ar_err_addr_reg   <= ar_err_addr_next;
  end

  // Merge the refusal reports, which never fall in one cycle
  assign m_err_valid = aw_err_valid | ar_err_valid_reg;
  assign m_err_stream = aw_err_valid ? aw_err_stream : ar_err_stream_reg;
  assign m_err_id = aw_err_valid ? aw_err_id : ar_err_id_reg;
  assign m_err_addr = aw_err_valid ? aw_err_addr : ar_err_addr_reg;

  assign idle = ~aw_valid & ~aw_hold_valid & ~op_valid & ~wdata_busy & bt_empty & ~s_axi_bvalid &
      ~ar_valid & ~ar_hold_valid & ~rd_op_valid & ~ar_err_valid_reg;

endmodule
