// Write ingress

`include "tcb_defines.vh"

module tcb_ingress #(
    parameter NUM_WT = 128,
    parameter NUM_STREAMS = 64,
    parameter BURST_ENTRIES = 128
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

    // Stream map lookup
    output wire [`TCB_AXI_ID_W-1:0] m_map_id,
    input  wire [`TCB_STREAM_W-1:0] m_map_stream,

    // Write tracker allocation
    output wire                             m_alloc_valid,
    input  wire                             m_alloc_ready,
    input  wire [       $clog2(NUM_WT)-1:0] m_alloc_idx,
    output wire [        `TCB_STREAM_W-1:0] m_alloc_stream,
    output wire [         `TCB_CLASS_W-1:0] m_alloc_class,
    output wire                             m_alloc_relaxed,
    output wire                             m_alloc_nosnoop,
    output wire [          `TCB_ATOP_W-1:0] m_alloc_atop,
    output wire [        `TCB_AXI_ID_W-1:0] m_alloc_id,
    output wire [$clog2(BURST_ENTRIES)-1:0] m_alloc_tag,
    output wire [     `TCB_LINE_ADDR_W-1:0] m_alloc_addr,

    // Ring space per stream, from the ordering engine
    input wire [NUM_STREAMS-1:0] ring_space,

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

    // Streams with an accepted AW that still has line ops to allocate
    output wire [NUM_STREAMS-1:0] aw_pending,

    output wire idle
);

  localparam TAG_W = $clog2(BURST_ENTRIES);
  localparam OPS_W = `TCB_AXI_LEN_W + 1;
  localparam WALK_ADDR_W = `TCB_LINE_OFFSET_W + 4;
  localparam SLOT_QUEUE_DEPTH = 16;
  localparam [`TCB_AXI_SIZE_W-1:0] MAX_SIZE = 3'd6;
  localparam [`TCB_AXI_BURST_W-1:0] BURST_RESERVED = 2'b11;
  localparam [`TCB_AXI_LEN_W-1:0] WRAP_MAX_LEN = 8'd15;
  // Refused, stream, class, relaxed and no-snoop
  localparam AW_ATTR_W = 1 + `TCB_STREAM_W + `TCB_CLASS_W + 1 + 1;
  localparam AW_W = AW_ATTR_W + `TCB_AXI_BURST_W + `TCB_AXI_SIZE_W +
      `TCB_AXI_LEN_W + `TCB_AXI_ADDR_W + `TCB_AXI_ID_W;

  // AW skid buffer, carrying the stream and refusal decided at the port
  wire                        wrap_len_ok;
  wire                        aw_in_refused;
  wire [            AW_W-1:0] aw_in_data;
  wire                        aw_valid;
  wire                        aw_ready;
  wire [            AW_W-1:0] aw_data;
  wire                        aw_hold_valid;
  wire [            AW_W-1:0] aw_hold_data;

  wire [   `TCB_AXI_ID_W-1:0] aw_id;
  wire [ `TCB_AXI_ADDR_W-1:0] aw_addr;
  wire [  `TCB_AXI_LEN_W-1:0] aw_len;
  wire [ `TCB_AXI_SIZE_W-1:0] aw_size;
  wire [`TCB_AXI_BURST_W-1:0] aw_burst;
  wire [    `TCB_CLASS_W-1:0] aw_class;
  wire                        aw_relaxed;
  wire                        aw_nosnoop;
  wire [   `TCB_STREAM_W-1:0] aw_stream;
  wire                        aw_refused;
  wire [   `TCB_STREAM_W-1:0] aw_hold_stream;
  wire                        aw_hold_refused;

  // Burst table
  wire                        bt_free_valid;
  wire [           TAG_W-1:0] bt_free_tag;
  wire                        bt_alloc_valid;
  wire [   `TCB_AXI_ID_W-1:0] bt_alloc_id;
  wire [           OPS_W-1:0] bt_alloc_ops;
  wire                        bt_alloc_err;
  wire                        bt_empty;

  // Beat walk
  wire                        walk_valid;
  wire [     WALK_ADDR_W-1:0] walk_addr;
  wire [  `TCB_AXI_LEN_W-1:0] walk_len;
  wire [ `TCB_AXI_SIZE_W-1:0] walk_size;
  wire [`TCB_AXI_BURST_W-1:0] walk_burst;
  wire                        walk_refused;
  wire [           TAG_W-1:0] walk_tag;
  wire                        wlast_valid;
  wire [           TAG_W-1:0] wlast_tag;
  wire                        slot_queue_space;
  wire                        wdata_busy;

  wire                        alloc_fire;
  wire                        op_valid;
  wire [   `TCB_STREAM_W-1:0] op_stream;

  // Look the stream up at the port
  assign m_map_id = s_axi_awid;

  // Refuse atomics and bursts whose beat sequence is undefined
  assign wrap_len_ok = (s_axi_awlen <= WRAP_MAX_LEN) & (s_axi_awlen != {`TCB_AXI_LEN_W{1'b0}}) &
      ((s_axi_awlen & (s_axi_awlen + 1'b1)) == {`TCB_AXI_LEN_W{1'b0}});
  assign aw_in_refused = (s_axi_awuser[`TCB_USER_ATOP_MSB:`TCB_USER_ATOP_LSB] != `TCB_ATOP_NONE) |
      (s_axi_awburst == BURST_RESERVED) | (s_axi_awsize > MAX_SIZE) |
      ((s_axi_awburst == `TCB_BURST_WRAP) & ~wrap_len_ok);

  assign aw_in_data = {
    aw_in_refused,
    m_map_stream,
    s_axi_awuser[`TCB_USER_CLASS_MSB:`TCB_USER_CLASS_LSB],
    s_axi_awuser[`TCB_USER_RELAXED],
    s_axi_awuser[`TCB_USER_NOSNOOP],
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
      .s_ready(s_axi_awready),
      .s_data(aw_in_data),
      .m_valid(aw_valid),
      .m_ready(aw_ready),
      .m_data(aw_data),
      .hold_valid(aw_hold_valid),
      .hold_data(aw_hold_data)
  );

  assign {aw_refused, aw_stream, aw_class, aw_relaxed, aw_nosnoop} = aw_data[AW_W-1-:AW_ATTR_W];
  assign {aw_burst, aw_size, aw_len, aw_addr, aw_id} = aw_data[AW_W-AW_ATTR_W-1:0];
  assign aw_hold_refused = aw_hold_data[AW_W-1];
  assign aw_hold_stream = aw_hold_data[AW_W-2-:`TCB_STREAM_W];

  tcb_ingress_split #(
      .NUM_STREAMS  (NUM_STREAMS),
      .BURST_ENTRIES(BURST_ENTRIES)
  ) u_split (
      .clk(clk),
      .rst_n(rst_n),
      .s_aw_valid(aw_valid),
      .s_aw_ready(aw_ready),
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
      .m_walk_tag(walk_tag),
      .m_alloc_valid(m_alloc_valid),
      .m_alloc_ready(m_alloc_ready),
      .m_alloc_stream(m_alloc_stream),
      .m_alloc_class(m_alloc_class),
      .m_alloc_relaxed(m_alloc_relaxed),
      .m_alloc_nosnoop(m_alloc_nosnoop),
      .m_alloc_id(m_alloc_id),
      .m_alloc_tag(m_alloc_tag),
      .m_alloc_addr(m_alloc_addr),
      .ring_space(ring_space),
      .slot_queue_space(slot_queue_space),
      .op_valid(op_valid),
      .op_stream(op_stream),
      .m_err_valid(m_err_valid),
      .m_err_stream(m_err_stream),
      .m_err_id(m_err_id),
      .m_err_addr(m_err_addr)
  );

  // Atomics are refused, so an allocated line op never carries an opcode
  assign m_alloc_atop = `TCB_ATOP_NONE;
  assign alloc_fire   = m_alloc_valid & m_alloc_ready;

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

  // Flag streams with line ops still to allocate, in the skid buffer or the split register
  genvar stream;
  generate
    for (stream = 0; stream < NUM_STREAMS; stream = stream + 1) begin : g_pending
      assign aw_pending[stream] =
          (aw_valid & ~aw_refused & (aw_stream == stream)) |
          (aw_hold_valid & ~aw_hold_refused & (aw_hold_stream == stream)) |
          (op_valid & (op_stream == stream));
    end
  endgenerate

  assign idle = ~aw_valid & ~aw_hold_valid & ~op_valid & ~wdata_busy & bt_empty & ~s_axi_bvalid;

endmodule
