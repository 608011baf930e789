// Ingress checker

`include "tcb_defines.vh"

module tcb_ingress_chk #(
    parameter NUM_WT = 128,
    parameter NUM_STREAMS = 64,
    parameter BURST_ENTRIES = 128,
    parameter RTAG_ENTRIES = 128,
    parameter SLOT_QUEUE_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [   `TCB_AXI_ID_W-1:0] s_axi_awid,
    input logic [ `TCB_AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic [  `TCB_AXI_LEN_W-1:0] s_axi_awlen,
    input logic [ `TCB_AXI_SIZE_W-1:0] s_axi_awsize,
    input logic [`TCB_AXI_BURST_W-1:0] s_axi_awburst,
    input logic                        s_axi_awlock,
    input logic [ `TCB_AXI_USER_W-1:0] s_axi_awuser,
    input logic                        s_axi_awvalid,
    input logic                        s_axi_awready,

    input logic [`TCB_AXI_DATA_W-1:0] s_axi_wdata,
    input logic [`TCB_AXI_STRB_W-1:0] s_axi_wstrb,
    input logic                       s_axi_wlast,
    input logic                       s_axi_wvalid,
    input logic                       s_axi_wready,

    input logic [  `TCB_AXI_ID_W-1:0] s_axi_bid,
    input logic [`TCB_AXI_RESP_W-1:0] s_axi_bresp,
    input logic                       s_axi_bvalid,
    input logic                       s_axi_bready,

    input logic                             m_alloc_valid,
    input logic                             m_alloc_ready,
    input logic [       $clog2(NUM_WT)-1:0] m_alloc_idx,
    input logic [        `TCB_STREAM_W-1:0] m_alloc_stream,
    input logic [         `TCB_CLASS_W-1:0] m_alloc_class,
    input logic                             m_alloc_relaxed,
    input logic                             m_alloc_nosnoop,
    input logic [          `TCB_ATOP_W-1:0] m_alloc_atop,
    input logic [          `TCB_OPND_W-1:0] m_alloc_opnd,
    input logic [        `TCB_AXI_ID_W-1:0] m_alloc_id,
    input logic [$clog2(BURST_ENTRIES)-1:0] m_alloc_tag,
    input logic [     `TCB_LINE_ADDR_W-1:0] m_alloc_addr,
    input logic [          NUM_STREAMS-1:0] ring_space,
    input logic [          NUM_STREAMS-1:0] stream_busy,
    input logic [               NUM_WT-1:0] fence_vec,

    input logic                      m_wdone_valid,
    input logic [$clog2(NUM_WT)-1:0] m_wdone_idx,
    input logic [   `TCB_MASK_W-1:0] m_wdone_mask,

    input logic                       m_lbw_valid,
    input logic                       m_lbw_ready,
    input logic [ $clog2(NUM_WT)-1:0] m_lbw_slot,
    input logic [`TCB_AXI_DATA_W-1:0] m_lbw_data,
    input logic [`TCB_AXI_STRB_W-1:0] m_lbw_strb,

    input logic                          m_aop_valid,
    input logic                          m_aop_ready,
    input logic [       `TCB_OPND_W-1:0] m_aop_idx,
    input logic [       `TCB_ATOP_W-1:0] m_aop_atop,
    input logic [   `TCB_AXI_SIZE_W-1:0] m_aop_size,
    input logic [`TCB_LINE_OFFSET_W-1:0] m_aop_offset,
    input logic                          m_aopw_valid,
    input logic [       `TCB_OPND_W-1:0] m_aopw_idx,
    input logic                          m_aord_valid,
    input logic [     `TCB_AXI_ID_W-1:0] m_aord_id,
    input logic                          m_aord_refused,
    input logic [       `TCB_OPND_W-1:0] m_aord_opnd,

    input logic                             s_retire_valid,
    input logic [$clog2(BURST_ENTRIES)-1:0] s_retire_tag,
    input logic                             s_retire_err,

    input logic                       m_err_valid,
    input logic [  `TCB_STREAM_W-1:0] m_err_stream,
    input logic [  `TCB_AXI_ID_W-1:0] m_err_id,
    input logic [`TCB_AXI_ADDR_W-1:0] m_err_addr,

    input logic idle,

    input logic [       `TCB_AXI_ID_W-1:0] s_axi_arid,
    input logic [     `TCB_AXI_ADDR_W-1:0] s_axi_araddr,
    input logic [      `TCB_AXI_LEN_W-1:0] s_axi_arlen,
    input logic [     `TCB_AXI_SIZE_W-1:0] s_axi_arsize,
    input logic [    `TCB_AXI_BURST_W-1:0] s_axi_arburst,
    input logic [     `TCB_AXI_USER_W-1:0] s_axi_aruser,
    input logic                            s_axi_arvalid,
    input logic                            s_axi_arready,
    input logic                            s_map_wr_valid,
    input logic                            ord_room,
    input logic                            m_ord_valid,
    input logic [       `TCB_AXI_ID_W-1:0] m_ord_id,
    input logic                            m_ord_refused,
    input logic [      `TCB_AXI_LEN_W-1:0] m_ord_len,
    input logic                            m_ralloc_valid,
    input logic                            m_ralloc_ready,
    input logic [       `TCB_STREAM_W-1:0] m_ralloc_stream,
    input logic [        `TCB_CLASS_W-1:0] m_ralloc_class,
    input logic                            m_ralloc_nosnoop,
    input logic [       `TCB_AXI_ID_W-1:0] m_ralloc_id,
    input logic [$clog2(RTAG_ENTRIES)-1:0] m_ralloc_rtag,
    input logic                            m_ralloc_first,
    input logic                            m_ralloc_last,
    input logic [      `TCB_AXI_LEN_W-1:0] m_ralloc_beats,
    input logic [    `TCB_LINE_ADDR_W-1:0] m_ralloc_addr,
    input logic                            m_ralloc_rcur,
    input logic                            m_ralloc_fence_valid,
    input logic [      $clog2(NUM_WT)-1:0] m_ralloc_fence_idx,
    input logic                            s_rcur_valid,
    input logic [$clog2(RTAG_ENTRIES)-1:0] s_rcur_rtag,

    // Internal
    input logic                             aw_in_atomic,
    input logic                             aw_in_refused,
    input logic [        `TCB_STREAM_W-1:0] aw_in_stream,
    input logic [        `TCB_STREAM_W-1:0] ar_in_stream,
    input logic                             aw_valid,
    input logic                             aw_refused,
    input logic                             aw_atomic,
    input logic                             aw_admit,
    input logic                             aw_admitted_reg,
    input logic                             aw_take,
    input logic                             aw_admit_wait,
    input logic [        `TCB_AXI_ID_W-1:0] aw_id,
    input logic                             aw_hold_valid,
    input logic                             op_valid,
    input logic                             op_done,
    input logic                             alloc_fire,
    input logic                             walk_valid,
    input logic                             wlast_valid,
    input logic [$clog2(BURST_ENTRIES)-1:0] wlast_tag,
    input logic                             bt_alloc_valid,
    input logic                             bt_free_valid,
    input logic [$clog2(BURST_ENTRIES)-1:0] bt_free_tag,
    input logic                             bt_empty,
    input logic                             ar_valid,
    input logic                             ar_hold_valid,
    input logic                             ar_clear,
    input logic                             ar_refused,
    input logic                             ar_ready,
    input logic                             ar_ordered,
    input logic                             ar_order_first,
    input logic                             rd_op_valid,
    input logic                             aw_err_valid,
    input logic                             ar_err_valid_reg
);

  localparam int TAG_W = $clog2(BURST_ENTRIES);
  localparam int OPS_W = `TCB_AXI_LEN_W + 1;
  localparam int ID_W = `TCB_AXI_ID_W;
  localparam int MAP_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;

  // Mark the first clock edge passed. Before it, $past returns the random
  // initial state of its sampling register, not a sampled value.
  logic past_valid = 1'b0;

  always @(posedge clk) past_valid <= 1'b1;

  // Check readies in reset and valids after a reset edge
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready);
  a_reset_rvalid :
  assert property (@(posedge clk) past_valid && !rst_n && $past(!rst_n) |-> !m_ralloc_valid);
  a_reset_valid :
  assert property (@(posedge clk) past_valid && !rst_n && $past(
      !rst_n
  ) |-> !s_axi_bvalid && !m_alloc_valid && !m_lbw_valid && !m_wdone_valid && !m_err_valid);

  // Check AW from the master
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid);
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_awvalid && !s_axi_awready |=> $stable(
      {
        s_axi_awid,
        s_axi_awaddr,
        s_axi_awlen,
        s_axi_awsize,
        s_axi_awburst,
        s_axi_awlock,
        s_axi_awuser
      }
  ));

  // Check W from the master
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid);
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_wvalid && !s_axi_wready |=> $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ));

  // Compare WLAST with AWLEN
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && s_axi_wready |-> s_axi_wlast == wlast_valid);

  // Check the write response
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid);
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid && !s_axi_bready |=> $stable(
      {s_axi_bid, s_axi_bresp}
  ));
  a_b_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid |-> s_axi_bresp == `TCB_RESP_OKAY || s_axi_bresp == `TCB_RESP_SLVERR);

  // Hold the allocation request until it fires
  a_alloc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_alloc_valid && !m_alloc_ready |=> op_valid && $stable(
      {m_alloc_addr, m_alloc_stream, m_alloc_class, m_alloc_relaxed, m_alloc_nosnoop, m_alloc_id,
       m_alloc_tag, m_alloc_atop, m_alloc_opnd}
  ));
  a_alloc_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_alloc_valid |-> ring_space[m_alloc_stream]);
  a_alloc_atop :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_alloc_valid |-> m_alloc_atop == `TCB_ATOP_NONE || m_alloc_atop == `TCB_ATOP_FETCH_ADD ||
      m_alloc_atop == `TCB_ATOP_SWAP || m_alloc_atop == `TCB_ATOP_CAS);
  a_alloc_atomic :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_alloc_valid && m_alloc_atop != `TCB_ATOP_NONE |-> !m_alloc_relaxed && !m_alloc_nosnoop);

  // Admit every atomic once at the skid output, with an operand entry unless refused
  a_aop_fire :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_aop_valid && m_aop_ready) == (aw_admit && !aw_refused));
  a_aop_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_aop_valid |-> m_aop_atop != `TCB_ATOP_NONE && aw_valid && !aw_admitted_reg);
  a_aord_entry :
  assert property (@(posedge clk) disable iff (!rst_n) m_aord_valid == aw_admit);
  a_aord_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_aord_valid |-> aw_valid && aw_atomic && !aw_admitted_reg && m_aord_id == aw_id &&
      m_aord_refused == aw_refused);
  a_aord_operand :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_aord_valid && !m_aord_refused |-> m_aop_valid && m_aop_ready && m_aord_opnd == m_aop_idx);
  a_atomic_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_aord_valid |-> ord_room && !ar_order_first);
  a_atomic_admitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_take && aw_atomic |-> aw_admitted_reg || aw_admit);
  a_atomic_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_admitted_reg |-> aw_valid && aw_atomic && !aw_admit);

  // Take every AW on skid buffer room alone
  a_aw_ready :
  assert property (@(posedge clk) s_axi_awready == (rst_n && !aw_hold_valid));

  // Send an atomic beat to the atomic unit, never to the line buffer
  a_aopw_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_aopw_valid |-> s_axi_wvalid && s_axi_wready && !m_lbw_valid && u_wdata.sq_pop);
  a_aopw_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_aopw_valid |=> m_wdone_valid && m_wdone_mask == '0);

  // Check the line buffer W port
  a_lbw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_lbw_valid && !m_lbw_ready |=> m_lbw_valid && $stable(
      {m_lbw_slot, m_lbw_data, m_lbw_strb}
  ));
  a_lbw_strb :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_lbw_valid |-> (m_lbw_strb & ~s_axi_wstrb) == '0);
  a_lbw_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_lbw_valid && m_lbw_ready |-> s_axi_wvalid && s_axi_wready);

  // Complete one cycle after the last beat of a line op
  a_wdone_after :
  assert property (@(posedge clk) disable iff (!rst_n) u_wdata.sq_pop |=> m_wdone_valid);
  a_wdone_cause :
  assert property (@(posedge clk) disable iff (!rst_n) m_wdone_valid |-> $past(u_wdata.sq_pop));

  // Take the stream of AWID from the map at the port, and change the map only by a write
  a_aw_map :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_in_stream == `TCB_STREAM_W'(u_stream_map.map_reg[s_axi_awid*MAP_W+:MAP_W]));
  a_map_write :
  assert property (@(posedge clk) disable iff (!rst_n) !s_map_wr_valid |=> $stable(
      u_stream_map.map_reg
  ));

  // Check the skid buffer
  a_skid_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid && s_axi_awready |-> !aw_hold_valid);
  a_skid_order :
  assert property (@(posedge clk) disable iff (!rst_n) aw_hold_valid |-> aw_valid);

  // Check the walk queue
  a_walk_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid |-> u_wdata.wq_count_reg != BURST_ENTRIES);
  a_walk_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_wdata.wq_pop |-> u_wdata.wq_count_reg != 0);
  a_walk_bound :
  assert property (@(posedge clk) disable iff (!rst_n) u_wdata.wq_count_reg <= BURST_ENTRIES);

  // Check the slot queue
  a_slot_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire |-> u_wdata.sq_count_reg != SLOT_QUEUE_DEPTH);
  a_slot_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_wdata.sq_pop |-> u_wdata.sq_count_reg != 0);
  a_slot_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_lbw_valid |-> u_wdata.sq_count_reg != 0);

  // Check the burst table
  a_bt_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      bt_alloc_valid |-> bt_free_valid && !u_burst_table.live_reg[bt_free_tag]);
  a_bt_retire_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_retire_valid |-> u_burst_table.live_reg[s_retire_tag] &&
      u_burst_table.ops_reg[s_retire_tag*OPS_W+:OPS_W] != '0);
  a_bt_wlast_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      wlast_valid |-> u_burst_table.live_reg[wlast_tag] && !u_burst_table.wdone_reg[wlast_tag]);
  a_bt_pick_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_burst_table.pick_fire |-> u_burst_table.ready_vec[u_burst_table.pick_tag]);
  a_bt_empty :
  assert property (@(posedge clk) disable iff (!rst_n) bt_empty == (u_burst_table.live_reg == '0));
  a_bt_pick_fields :
  assert property (@(posedge clk) disable iff (!rst_n) u_burst_table.pick_fire |->
      u_burst_table.pick_id == u_burst_table.id_reg[u_burst_table.pick_tag*ID_W+:ID_W] &&
      u_burst_table.pick_err == u_burst_table.err_reg[u_burst_table.pick_tag]);

  // Count bursts accepted and not yet answered on B. The table, the two AW
  // skid entries and the B register hold them all.
  int unanswered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unanswered <= 0;
    end else begin
      unanswered <= unanswered + int'(s_axi_awvalid && s_axi_awready) -
          int'(s_axi_bvalid && s_axi_bready);
    end
  end

  a_unanswered :
  assert property (@(posedge clk) disable iff (!rst_n) unanswered <= BURST_ENTRIES + 3);

  // Track the last ID picked for B since reset
  logic            turn_valid;
  logic [ID_W-1:0] turn_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_valid <= 1'b0;
    end else if (u_burst_table.pick_fire) begin
      turn_valid <= 1'b1;
      turn_id    <= u_burst_table.pick_id;
    end
  end

  // Wait only on a live entry of the same ID
  for (genvar entry = 0; entry < BURST_ENTRIES; entry++) begin : g_entry
    logic [TAG_W-1:0] pred;
    logic [ID_W-1:0] id;
    assign pred = u_burst_table.pred_reg[entry*TAG_W+:TAG_W];
    assign id = u_burst_table.id_reg[entry*ID_W+:ID_W];
    a_bt_pred :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_burst_table.live_reg[entry] && u_burst_table.has_pred_reg[entry] |->
        u_burst_table.live_reg[pred] && pred != entry &&
        u_burst_table.id_reg[pred*ID_W+:ID_W] == id);

    // Serve IDs round robin. Counted upward from the last ID picked and
    // wrapping at the top ID, no ready burst comes before the pick, so the
    // last ID goes again only when no other ID is ready.
    a_bt_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_burst_table.pick_fire && turn_valid && u_burst_table.ready_vec[entry] |->
        ID_W'(id - turn_id - 1'b1) >= ID_W'(u_burst_table.pick_id - turn_id - 1'b1));
  end

  // Check idle
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> !s_axi_bvalid && !m_alloc_valid && !m_lbw_valid);

  // Check AR from the master and the R order entry taken with it
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid);
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_arvalid && !s_axi_arready |=> $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_aruser}
  ));
  a_ar_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_arready |-> ord_room);
  a_ord_room :
  assert property (@(posedge clk) disable iff (!rst_n) m_ord_valid |-> ord_room);
  a_ord_map :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_in_stream == `TCB_STREAM_W'(u_stream_map.map_reg[s_axi_arid*MAP_W+:MAP_W]));
  a_ar_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && ar_ready |-> ar_ordered);

  // Hold the read allocation request until it fires
  a_ralloc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ralloc_valid && !m_ralloc_ready |=> m_ralloc_valid && $stable(
      {m_ralloc_addr, m_ralloc_stream, m_ralloc_class, m_ralloc_nosnoop, m_ralloc_id,
       m_ralloc_rtag, m_ralloc_first, m_ralloc_last, m_ralloc_beats}
  ));
  a_ralloc_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ralloc_valid && m_ralloc_ready && !m_ralloc_last |=> !m_ralloc_valid || !m_ralloc_first);
  a_rcur :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ralloc_rcur |-> m_ralloc_valid && s_rcur_valid && m_ralloc_rtag == s_rcur_rtag);

  // Leave the AR buffer in order, after the older AWs of the stream
  a_ar_skid :
  assert property (@(posedge clk) disable iff (!rst_n) ar_hold_valid |-> ar_valid);
  a_ar_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_arvalid && s_axi_arready |-> !ar_hold_valid);
  a_ar_wait :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && ar_ready |-> ar_clear);
  a_err_merge :
  assert property (@(posedge clk) disable iff (!rst_n) !(aw_err_valid && ar_err_valid_reg));
  a_idle_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> !ar_valid && !rd_op_valid && !m_ralloc_valid);

  // Follow every write from its AW's acceptance until its commit event, and every AR
  // from its acceptance into the read split
  longint unsigned now;
  longint unsigned aw_accept_q[$];
  longint unsigned ar_accept_q[$];
  longint unsigned split_accept;
  longint unsigned write_serial;
  logic [NUM_WT-1:0] write_open;
  logic [`TCB_STREAM_W-1:0] write_stream[NUM_WT];
  longint unsigned write_accept[NUM_WT];
  longint unsigned write_order[NUM_WT];

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_accept_q.delete();
      ar_accept_q.delete();
      write_open <= '0;
      write_serial <= 0;
      now <= 0;
    end else begin
      if (s_axi_awvalid && s_axi_awready && !aw_in_refused) aw_accept_q.push_back(now);
      if (s_axi_arvalid && s_axi_arready) ar_accept_q.push_back(now);
      if (alloc_fire && aw_accept_q.size() > 0) begin
        write_stream[m_alloc_idx] <= m_alloc_stream;
        write_accept[m_alloc_idx] <= aw_accept_q[0];
        write_order[m_alloc_idx] <= write_serial;
        write_serial <= write_serial + 1;
      end
      if (op_done && aw_accept_q.size() > 0) void'(aw_accept_q.pop_front());
      if (ar_valid && ar_ready && ar_accept_q.size() > 0) begin
        if (!ar_refused) split_accept <= ar_accept_q[0];
        void'(ar_accept_q.pop_front());
      end
      write_open <= (write_open & ~fence_vec) |
          ({{(NUM_WT - 1) {1'b0}}, alloc_fire} << m_alloc_idx);
      now <= now + 1;
    end
  end

  // Streams with an open write, and the youngest open write of the read split's stream
  // whose AW was accepted no later than the split's AR
  logic [NUM_STREAMS-1:0] busy_expect;
  logic fence_expect_valid;
  logic [$clog2(NUM_WT)-1:0] fence_expect_idx;

  always_comb begin
    busy_expect = '0;
    fence_expect_valid = 1'b0;
    fence_expect_idx = '0;
    for (int w = 0; w < NUM_WT; w++) begin
      if (write_open[w]) begin
        busy_expect[int'(write_stream[w])%NUM_STREAMS] = 1'b1;
        if (write_stream[w] == m_ralloc_stream && write_accept[w] <= split_accept &&
            (!fence_expect_valid || write_order[w] > write_order[fence_expect_idx])) begin
          fence_expect_valid = 1'b1;
          fence_expect_idx   = w[$clog2(NUM_WT)-1:0];
        end
      end
    end
  end

  // Commit events come only for open writes, and a stream is busy exactly while it has one
  a_fence_open :
  assert property (@(posedge clk) disable iff (!rst_n) (fence_vec & ~write_open) == '0);
  a_stream_busy :
  assert property (@(posedge clk) disable iff (!rst_n) stream_busy == busy_expect);

  // A read line op fences on the youngest uncommitted write older than its AR by
  // acceptance, and never on one accepted after it
  a_ralloc_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ralloc_valid |-> m_ralloc_fence_valid == fence_expect_valid &&
      (!fence_expect_valid || m_ralloc_fence_idx == fence_expect_idx));

  // Cover corner cases
  c_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) !bt_free_valid && s_axi_awvalid);
  c_ar_wait :
  cover property (@(posedge clk) disable iff (!rst_n) ar_valid && !ar_clear);
  c_ar_room :
  cover property (@(posedge clk) disable iff (!rst_n) s_axi_arvalid && !ord_room);
  c_slot_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) u_wdata.sq_count_reg == SLOT_QUEUE_DEPTH);
  c_atomic_stall :
  cover property (@(posedge clk) disable iff (!rst_n)
      aw_valid && aw_atomic && !aw_admitted_reg && !aw_refused && !m_aop_ready);
  c_plain_past_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid && s_axi_awready && !aw_in_atomic && !m_aop_ready);
  c_plain_behind_atomic :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid && !s_axi_awready && aw_admit_wait && !aw_admit);
  c_refused_atomic_ar :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_aord_valid && m_aord_refused && m_ord_valid);
  c_atomic_behind_ar :
  cover property (@(posedge clk) disable iff (!rst_n) aw_admit_wait && ar_order_first);
  c_ar_behind_atomic :
  cover property (@(posedge clk) disable iff (!rst_n)
      ar_valid && !ar_ordered && !ar_order_first);
  c_back_to_back_b :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && s_axi_bready ##1 s_axi_bvalid && s_axi_bready && $stable(
      s_axi_bid
  ));

endmodule

bind tcb_ingress tcb_ingress_chk #(
    .NUM_WT(NUM_WT),
    .NUM_STREAMS(NUM_STREAMS),
    .BURST_ENTRIES(BURST_ENTRIES),
    .RTAG_ENTRIES(RTAG_ENTRIES),
    .SLOT_QUEUE_DEPTH(SLOT_QUEUE_DEPTH)
) u_chk (.*);
