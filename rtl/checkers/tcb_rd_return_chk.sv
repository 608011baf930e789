// R return checker

`include "tcb_defines.vh"

module tcb_rd_return_chk #(
    parameter NUM_RT = 128,
    parameter RTAG_ENTRIES = 128
) (
    input logic clk,
    input logic rst_n,

    input logic                            ord_room,
    input logic [$clog2(RTAG_ENTRIES)-1:0] ord_tag,
    input logic                            s_ord_valid,
    input logic [       `TCB_AXI_ID_W-1:0] s_ord_id,
    input logic [$clog2(RTAG_ENTRIES)-1:0] aord_tag,
    input logic                            s_aord_valid,
    input logic [       `TCB_AXI_ID_W-1:0] s_aord_id,
    input logic                            s_ralloc_valid,
    input logic [$clog2(RTAG_ENTRIES)-1:0] s_ralloc_rtag,
    input logic                            s_ralloc_first,
    input logic                            m_rcur_valid,
    input logic [$clog2(RTAG_ENTRIES)-1:0] m_rcur_rtag,
    input logic [    $clog2(NUM_RT+1)-1:0] rt_free_count,
    input logic                            rt_quarantined,
    input logic [              NUM_RT-1:0] ret_ready_vec,
    input logic                            m_ret_done_valid,
    input logic [      $clog2(NUM_RT)-1:0] m_ret_done_idx,
    input logic                            m_rbeat_valid,
    input logic [      $clog2(NUM_RT)-1:0] m_rbeat_slot,
    input logic                            m_aret_done_valid,

    input logic [  `TCB_AXI_ID_W-1:0] s_axi_rid,
    input logic [`TCB_AXI_DATA_W-1:0] s_axi_rdata,
    input logic [`TCB_AXI_RESP_W-1:0] s_axi_rresp,
    input logic                       s_axi_rlast,
    input logic                       s_axi_rvalid,
    input logic                       s_axi_rready,
    input logic                       idle,

    // Internal
    input logic                            op_valid_reg,
    input logic                            op_wait_reg,
    input logic [$clog2(RTAG_ENTRIES)-1:0] op_rtag_reg,
    input logic [       `TCB_AXI_ID_W-1:0] op_id_reg,
    input logic                            op_go,
    input logic                            op_more,
    input logic                            op_free,
    input logic                            start_take,
    input logic [$clog2(RTAG_ENTRIES)-1:0] start_rtag,
    input logic [       `TCB_AXI_ID_W-1:0] start_id,
    input logic                            park,
    input logic                            resume,
    input logic                            park_valid_reg,
    input logic                            park_wait_reg,
    input logic [$clog2(RTAG_ENTRIES)-1:0] park_rtag_reg,
    input logic [       `TCB_AXI_ID_W-1:0] park_id_reg,
    input logic [      $clog2(NUM_RT)-1:0] park_idx_reg,
    input logic [      $clog2(NUM_RT)-1:0] op_idx_reg,
    input logic                            beat_valid_reg,
    input logic [        `TCB_RKIND_W-1:0] beat_kind_reg,
    input logic [      $clog2(NUM_RT)-1:0] beat_idx_reg,
    input logic                            beat_err_reg,
    input logic                            issue,
    input logic                            leave_valid,
    input logic [$clog2(RTAG_ENTRIES)-1:0] leave_rtag,
    input logic                            fly_valid_reg,
    input logic [                     2:0] queue_valid_reg,
    input logic [                     2:0] push_at
);

  localparam int ENTRIES = RTAG_ENTRIES;
  localparam int TAG_W = $clog2(RTAG_ENTRIES);
  localparam int ID_W = `TCB_AXI_ID_W;

  logic past_valid = 1'b0;
  always @(posedge clk) past_valid <= 1'b1;

  // Check R in reset and under backpressure
  a_reset_valid :
  assert property (@(posedge clk) past_valid && !rst_n && $past(
      !rst_n
  ) |-> !s_axi_rvalid && !m_rbeat_valid && !m_ret_done_valid && !m_aret_done_valid);
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));
  a_r_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> s_axi_rresp == `TCB_RESP_OKAY || s_axi_rresp == `TCB_RESP_SLVERR);
  a_r_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && s_axi_rresp == `TCB_RESP_SLVERR |-> s_axi_rdata == '0);

  // Check the output queue
  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!queue_valid_reg[2] || queue_valid_reg[1]) && (!queue_valid_reg[1] || queue_valid_reg[0]));
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) fly_valid_reg |-> $onehot(push_at));

  // Read only ready line ops, and keep them ready until their done
  a_rbeat_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rbeat_valid |-> ret_ready_vec[m_rbeat_slot] && beat_kind_reg == `TCB_RKIND_READ &&
      !beat_err_reg);
  a_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_reg && beat_kind_reg == `TCB_RKIND_READ |-> ret_ready_vec[beat_idx_reg]);
  a_done_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_ret_done_valid |-> $past(issue));

  // Wait for an allocation only with a begun read burst in the line op stage or parked
  a_rcur_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rcur_valid |-> op_valid_reg && op_wait_reg && !op_go && !park_valid_reg &&
      m_rcur_rtag == op_rtag_reg || park_valid_reg && park_wait_reg && m_rcur_rtag == park_rtag_reg);
  a_rcur_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid_reg && op_wait_reg || park_valid_reg && park_wait_reg |-> m_rcur_valid);

  // Park only a burst that waits for an allocation with every read tracker busy and
  // one quarantined. One park register is enough. The read split allocates one AR at
  // a time, so a burst that begins before the parked burst's next line op is allocated
  // is fully allocated, and after that allocation no burst begins before the resume.
  a_park_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !park_valid_reg ##1 park_valid_reg |-> $past(
      op_valid_reg && op_wait_reg && rt_quarantined && rt_free_count == '0
  ) && park_rtag_reg == $past(
      op_rtag_reg
  ) && park_id_reg == $past(
      op_id_reg
  ));
  a_park_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_valid_reg |-> !(op_valid_reg && op_wait_reg));
  a_park_stage_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      park |=> !op_valid_reg || op_rtag_reg != park_rtag_reg);

  // Return only other IDs meanwhile, and never offer the parked burst again
  a_park_other_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_take && (park || park_valid_reg) |->
      start_id != (park ? op_id_reg : park_id_reg) &&
      start_rtag != (park ? op_rtag_reg : park_rtag_reg));
  a_park_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_valid_reg |-> u_table.live_reg[park_rtag_reg] && !u_table.has_pred_reg[park_rtag_reg]);

  // Resume ahead of any new burst once the next line op is allocated and the stage frees
  a_resume_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_valid_reg && !park_wait_reg && op_free |-> !start_take ##1 op_valid_reg &&
      !op_wait_reg && op_rtag_reg == $past(
      park_rtag_reg
  ) && op_idx_reg == $past(
      park_idx_reg
  ) && !park_valid_reg);

  // Follow bursts into the beat stage. A begun burst gives way only while parked,
  // and a burst that begins meanwhile goes whole.
  logic             open_valid_reg;
  logic [TAG_W-1:0] open_rtag_reg;
  logic             inner_valid_reg;
  logic [TAG_W-1:0] inner_rtag_reg;
  logic             open_go;
  assign open_go = !open_valid_reg || op_rtag_reg == open_rtag_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      open_valid_reg  <= 1'b0;
      inner_valid_reg <= 1'b0;
    end else if (op_go && open_go) begin
      open_valid_reg <= op_more;
      open_rtag_reg  <= op_rtag_reg;
    end else if (op_go) begin
      inner_valid_reg <= op_more;
      inner_rtag_reg  <= op_rtag_reg;
    end
  end

  a_burst_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_go && !open_go |-> park_valid_reg && park_rtag_reg == open_rtag_reg &&
      (!inner_valid_reg || inner_rtag_reg == op_rtag_reg));
  a_burst_back_whole :
  assert property (@(posedge clk) disable iff (!rst_n) op_go && open_go |-> !inner_valid_reg);
  a_park_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      park |-> open_valid_reg && open_rtag_reg == op_rtag_reg && !inner_valid_reg);

  // Check the order table
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) ord_room == (ENTRIES - $countones(
      u_table.live_reg
  ) >= 2));
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ord_valid |-> ord_room && !u_table.live_reg[ord_tag]);
  a_aalloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_aord_valid |-> ord_room && !u_table.live_reg[aord_tag] && aord_tag != ord_tag);
  a_leave_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      leave_valid |-> u_table.live_reg[leave_rtag] && !u_table.has_pred_reg[leave_rtag]);
  a_first_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ralloc_valid && s_ralloc_first |-> u_table.live_reg[s_ralloc_rtag] &&
      !u_table.first_valid_reg[s_ralloc_rtag] &&
      u_table.kind_reg[s_ralloc_rtag*`TCB_RKIND_W+:`TCB_RKIND_W] == `TCB_RKIND_READ);
  a_succ_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(u_table.succ_hit));
  a_succ_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_take && !u_table.pick_found |-> leave_valid && start_id == op_id_reg &&
      u_table.live_reg[start_rtag] && u_table.has_pred_reg[start_rtag] &&
      u_table.pred_reg[start_rtag*TAG_W+:TAG_W] == leave_rtag);
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) u_table.pick_found |-> $onehot(
      u_table.pick
  ));
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> !s_axi_rvalid && u_table.live_reg == '0);

  // Wait only on a live entry of the same ID that is no longer the youngest
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    logic [TAG_W-1:0] pred;
    assign pred = u_table.pred_reg[entry*TAG_W+:TAG_W];
    a_pred :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_table.live_reg[entry] && u_table.has_pred_reg[entry] |->
        u_table.live_reg[pred] && pred != entry &&
        u_table.id_reg[pred*ID_W+:ID_W] == u_table.id_reg[entry*ID_W+:ID_W]);
    a_pred_not_young :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_table.live_reg[entry] && u_table.has_pred_reg[entry] |-> !u_table.young_reg[pred]);
  end

  // Find the live youngest entries of the AR and atomic AW IDs. The encoders of the
  // table OR the matching tags together, which is right only with one match at most.
  logic [ENTRIES-1:0] ar_youngest;
  logic [ENTRIES-1:0] aw_youngest;
  logic [  TAG_W-1:0] ar_youngest_tag;
  logic [  TAG_W-1:0] aw_youngest_tag;
  always_comb begin
    ar_youngest = '0;
    aw_youngest = '0;
    ar_youngest_tag = '0;
    aw_youngest_tag = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (u_table.live_reg[entry] && u_table.young_reg[entry]) begin
        ar_youngest[entry] = u_table.id_reg[entry*ID_W+:ID_W] == s_ord_id;
        aw_youngest[entry] = u_table.id_reg[entry*ID_W+:ID_W] == s_aord_id;
      end
      if (ar_youngest[entry]) ar_youngest_tag = TAG_W'(entry);
      if (aw_youngest[entry]) aw_youngest_tag = TAG_W'(entry);
    end
  end

  a_ar_one_youngest :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ar_youngest));
  a_aw_one_youngest :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(aw_youngest));

  // Expect a new entry to link behind the live youngest entry of its ID, unless that
  // entry leaves in the same cycle. An AR links behind an atomic AW of its ID taken in
  // the same cycle.
  logic ar_behind_aw;
  logic ar_link;
  logic aw_link;
  logic [TAG_W-1:0] ar_pred;
  assign ar_behind_aw = s_aord_valid && s_aord_id == s_ord_id;
  assign ar_link = ar_behind_aw || (|ar_youngest && !(leave_valid && ar_youngest[leave_rtag]));
  assign aw_link = |aw_youngest && !(leave_valid && aw_youngest[leave_rtag]);
  assign ar_pred = ar_behind_aw ? aord_tag : ar_youngest_tag;

  logic ar_new_reg = 1'b0;
  logic aw_new_reg = 1'b0;
  logic ar_link_reg;
  logic aw_link_reg;
  logic [TAG_W-1:0] ar_tag_reg;
  logic [TAG_W-1:0] aw_tag_reg;
  logic [TAG_W-1:0] ar_pred_reg;
  logic [TAG_W-1:0] aw_pred_reg;
  always @(posedge clk) begin
    ar_new_reg  <= rst_n && s_ord_valid;
    aw_new_reg  <= rst_n && s_aord_valid;
    ar_link_reg <= ar_link;
    aw_link_reg <= aw_link;
    ar_tag_reg  <= ord_tag;
    aw_tag_reg  <= aord_tag;
    ar_pred_reg <= ar_pred;
    aw_pred_reg <= aw_youngest_tag;
  end

  a_ar_link :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_new_reg |-> u_table.has_pred_reg[ar_tag_reg] == ar_link_reg &&
      (!ar_link_reg || u_table.pred_reg[ar_tag_reg*TAG_W+:TAG_W] == ar_pred_reg));
  a_aw_link :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_new_reg |-> u_table.has_pred_reg[aw_tag_reg] == aw_link_reg &&
      (!aw_link_reg || u_table.pred_reg[aw_tag_reg*TAG_W+:TAG_W] == aw_pred_reg));

  // Cover corner cases
  c_rcur :
  cover property (@(posedge clk) disable iff (!rst_n) m_rcur_valid);
  c_park :
  cover property (@(posedge clk) disable iff (!rst_n) park);
  c_resume :
  cover property (@(posedge clk) disable iff (!rst_n) resume);
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_valid_reg == 3'b111);
  c_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) !ord_room);
  c_two_entries :
  cover property (@(posedge clk) disable iff (!rst_n) s_ord_valid && s_aord_valid);
  c_succ_take :
  cover property (@(posedge clk) disable iff (!rst_n) start_take && !u_table.pick_found);

endmodule

bind tcb_rd_return tcb_rd_return_chk #(
    .NUM_RT(NUM_RT),
    .RTAG_ENTRIES(RTAG_ENTRIES)
) u_chk (.*);
