// Write tracker commit order and freeing rule proof

`include "tcb_defines.vh"

module tcb_wr_order_fv #(
    parameter NUM_WT = 4,
    parameter NUM_RT = 4,
    parameter NUM_STREAMS = 4,
    parameter RING_ENTRIES = 32
) (
    input logic clk,
    input logic rst_n,

    // Allocation from ingress
    input logic                        s_alloc_valid,
    input logic [   `TCB_STREAM_W-1:0] s_alloc_stream,
    input logic [    `TCB_CLASS_W-1:0] s_alloc_class,
    input logic                        s_alloc_relaxed,
    input logic                        s_alloc_nosnoop,
    input logic [     `TCB_ATOP_W-1:0] s_alloc_atop,
    input logic [     `TCB_OPND_W-1:0] s_alloc_opnd,
    input logic [   `TCB_AXI_ID_W-1:0] s_alloc_id,
    input logic [                 6:0] s_alloc_tag,
    input logic [`TCB_LINE_ADDR_W-1:0] s_alloc_addr,
    input logic [                 3:0] class_allow,
    input logic [          NUM_WT-1:0] ack_due_vec,

    // W completion
    input logic                      s_wdone_valid,
    input logic [$clog2(NUM_WT)-1:0] s_wdone_idx,
    input logic [   `TCB_MASK_W-1:0] s_wdone_mask,

    // Line chains
    input logic                        s_wlink_valid,
    input logic [  $clog2(NUM_WT)-1:0] s_wlink_idx,
    input logic                        s_wlink_head,
    input logic [$clog2(NUM_WT)+1-1:0] s_wlink_pred,
    input logic                        s_rlink_valid,
    input logic [  $clog2(NUM_RT)-1:0] s_rlink_idx,
    input logic                        s_rlink_head,
    input logic [$clog2(NUM_WT)+1-1:0] s_rlink_pred,
    input logic [          NUM_WT-1:0] insert_match_vec,
    input logic [          NUM_WT-1:0] head_vec,
    input logic                        s_poison_valid,
    input logic [  $clog2(NUM_WT)-1:0] s_poison_idx,

    // Acquire pick and the fabric interface's readies
    input logic                      acq_pick_valid,
    input logic [$clog2(NUM_WT)-1:0] acq_pick_idx,
    input logic                      m_acq_ready,
    input logic                      m_rel_ready,

    // Fabric responses, data and timeouts
    input logic                      s_rsp0_valid,
    input logic [ `TCB_RSP_OP_W-1:0] s_rsp0_op,
    input logic [$clog2(NUM_WT)-1:0] s_rsp0_idx,
    input logic                      s_rsp1_valid,
    input logic [ `TCB_RSP_OP_W-1:0] s_rsp1_op,
    input logic [$clog2(NUM_WT)-1:0] s_rsp1_idx,
    input logic                      s_dat_valid,
    input logic [$clog2(NUM_WT)-1:0] s_dat_idx,
    input logic                      s_dat_err,
    input logic                      s_tmo_valid,
    input logic [$clog2(NUM_WT)-1:0] s_tmo_idx,
    input logic                      s_fill_done_valid,
    input logic [$clog2(NUM_WT)-1:0] s_fill_done_idx,
    input logic [$clog2(NUM_WT)-1:0] fill_mask_idx,

    // Line buffer and atomic unit
    input logic                      m_copy_ready,
    input logic                      s_copy_done_valid,
    input logic [$clog2(NUM_WT)-1:0] s_copy_done_dst,
    input logic                      s_aexe_done_valid,
    input logic [$clog2(NUM_WT)-1:0] s_aexe_done_idx,

    // Snoop decisions
    input logic                      s_snp_valid,
    input logic [$clog2(NUM_WT)-1:0] s_snp_idx,

    // Control and registers
    input logic [        `TCB_WINDOW_W-1:0] window,
    input logic                             drain,
    input logic [          NUM_STREAMS-1:0] stream_err,
    input logic [          NUM_STREAMS-1:0] ordered_mode,
    input logic                             s_ctx_wr_valid,
    input logic [        `TCB_STREAM_W-1:0] s_ctx_wr_stream,
    input logic [ $clog2(RING_ENTRIES)-1:0] s_ctx_wr_base,
    input logic [`TCB_RING_SIZE_LOG2_W-1:0] s_ctx_wr_size_log2,
    input logic [        `TCB_STREAM_W-1:0] ctx_rd_stream
);

  localparam IDX_W = $clog2(NUM_WT);
  localparam PTR_W = `TCB_RING_PTR_W;

  // Between the two units
  logic                         s_alloc_ready;
  logic [            IDX_W-1:0] s_alloc_idx;
  logic [      NUM_STREAMS-1:0] ring_space;
  logic [           NUM_WT-1:0] oldest_vec;
  logic [           NUM_WT-1:0] pass_vec;
  logic [           NUM_WT-1:0] issue_vec;
  logic [           NUM_WT-1:0] issue_adv_vec;
  logic [      NUM_STREAMS-1:0] stream_busy;
  logic [NUM_STREAMS*PTR_W-1:0] alloc_ptr_bus;
  logic [NUM_STREAMS*PTR_W-1:0] commit_ptr_bus;
  logic                         alloc_fire;

  assign alloc_fire = s_alloc_valid && s_alloc_ready;

  // Outputs of the tracker array that the proof does not look at
  logic [NUM_WT-1:0] fence_vec;
  logic [$clog2(NUM_WT+1)-1:0] free_count;
  logic [4*$clog2(NUM_WT+1)-1:0] class_held;
  logic m_retire_valid;
  logic [6:0] m_retire_tag;
  logic m_retire_err;
  logic m_leave_valid;
  logic [IDX_W-1:0] m_leave_idx;
  logic m_poison_valid;
  logic [$clog2(NUM_RT)-1:0] m_poison_idx;
  logic [NUM_WT-1:0] acq_req_vec;
  logic [NUM_WT-1:0] acq_lat_vec;
  logic [NUM_WT*`TCB_STREAM_W-1:0] acq_stream_bus;
  logic acq_pick_ready;
  logic m_acq_valid;
  logic [`TCB_ACQ_OP_W-1:0] m_acq_op;
  logic [IDX_W-1:0] m_acq_idx;
  logic [`TCB_LINE_ADDR_W-1:0] m_acq_addr;
  logic m_acq_latency;
  logic m_rel_valid;
  logic [`TCB_REL_OP_W-1:0] m_rel_op;
  logic [IDX_W-1:0] m_rel_idx;
  logic [`TCB_LINE_ADDR_W-1:0] m_rel_addr;
  logic [`TCB_MASK_W-1:0] m_rel_be;
  logic [`TCB_MASK_W-1:0] fill_mask;
  logic m_copy_valid;
  logic [IDX_W-1:0] m_copy_src;
  logic [IDX_W-1:0] m_copy_dst;
  logic [`TCB_MASK_W-1:0] m_copy_mask;
  logic m_aexe_valid;
  logic [IDX_W-1:0] m_aexe_idx;
  logic [`TCB_OPND_W-1:0] m_aexe_opnd;
  logic m_aexe_armed;
  logic m_afail_valid;
  logic [`TCB_OPND_W-1:0] m_afail_opnd;
  logic s_snp_data;
  logic [IDX_W-1:0] s_snp_slot;
  logic m_loss_valid;
  logic [`TCB_STREAM_W-1:0] m_loss_stream;
  logic m_err_set_valid;
  logic [`TCB_STREAM_W-1:0] m_err_set_stream;
  logic m_err_valid;
  logic [`TCB_ERR_TYPE_W-1:0] m_err_type;
  logic [`TCB_STREAM_W-1:0] m_err_stream;
  logic [`TCB_AXI_ID_W-1:0] m_err_id;
  logic [`TCB_LINE_ADDR_W-1:0] m_err_addr;
  logic ev_writeback;
  logic idle;
  logic s_ctx_wr_ignored;
  logic [$clog2(RING_ENTRIES)-1:0] ctx_rd_base;
  logic [`TCB_RING_SIZE_LOG2_W-1:0] ctx_rd_size_log2;

  tcb_wr_tracker #(
      .NUM_WT(NUM_WT),
      .NUM_RT(NUM_RT),
      .NUM_STREAMS(NUM_STREAMS),
      .BURST_ENTRIES(128)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .s_alloc_valid(s_alloc_valid),
      .s_alloc_ready(s_alloc_ready),
      .s_alloc_idx(s_alloc_idx),
      .s_alloc_stream(s_alloc_stream),
      .s_alloc_class(s_alloc_class),
      .s_alloc_relaxed(s_alloc_relaxed),
      .s_alloc_nosnoop(s_alloc_nosnoop),
      .s_alloc_atop(s_alloc_atop),
      .s_alloc_opnd(s_alloc_opnd),
      .s_alloc_id(s_alloc_id),
      .s_alloc_tag(s_alloc_tag),
      .s_alloc_addr(s_alloc_addr),
      .free_count(free_count),
      .ack_due_vec(ack_due_vec),
      .class_held(class_held),
      .class_allow(class_allow),
      .s_wdone_valid(s_wdone_valid),
      .s_wdone_idx(s_wdone_idx),
      .s_wdone_mask(s_wdone_mask),
      .m_retire_valid(m_retire_valid),
      .m_retire_tag(m_retire_tag),
      .m_retire_err(m_retire_err),
      .s_wlink_valid(s_wlink_valid),
      .s_wlink_idx(s_wlink_idx),
      .s_wlink_head(s_wlink_head),
      .s_wlink_pred(s_wlink_pred),
      .s_rlink_valid(s_rlink_valid),
      .s_rlink_idx(s_rlink_idx),
      .s_rlink_head(s_rlink_head),
      .s_rlink_pred(s_rlink_pred),
      .insert_match_vec(insert_match_vec),
      .head_vec(head_vec),
      .m_leave_valid(m_leave_valid),
      .m_leave_idx(m_leave_idx),
      .m_poison_valid(m_poison_valid),
      .m_poison_idx(m_poison_idx),
      .s_poison_valid(s_poison_valid),
      .s_poison_idx(s_poison_idx),
      .oldest_vec(oldest_vec),
      .pass_vec(pass_vec),
      .fence_vec(fence_vec),
      .issue_vec(issue_vec),
      .issue_adv_vec(issue_adv_vec),
      .acq_req_vec(acq_req_vec),
      .acq_lat_vec(acq_lat_vec),
      .acq_stream_bus(acq_stream_bus),
      .acq_pick_valid(acq_pick_valid),
      .acq_pick_idx(acq_pick_idx),
      .acq_pick_ready(acq_pick_ready),
      .m_acq_valid(m_acq_valid),
      .m_acq_ready(m_acq_ready),
      .m_acq_op(m_acq_op),
      .m_acq_idx(m_acq_idx),
      .m_acq_addr(m_acq_addr),
      .m_acq_latency(m_acq_latency),
      .m_rel_valid(m_rel_valid),
      .m_rel_ready(m_rel_ready),
      .m_rel_op(m_rel_op),
      .m_rel_idx(m_rel_idx),
      .m_rel_addr(m_rel_addr),
      .m_rel_be(m_rel_be),
      .s_rsp0_valid(s_rsp0_valid),
      .s_rsp0_op(s_rsp0_op),
      .s_rsp0_idx(s_rsp0_idx),
      .s_rsp1_valid(s_rsp1_valid),
      .s_rsp1_op(s_rsp1_op),
      .s_rsp1_idx(s_rsp1_idx),
      .s_dat_valid(s_dat_valid),
      .s_dat_idx(s_dat_idx),
      .s_dat_err(s_dat_err),
      .s_tmo_valid(s_tmo_valid),
      .s_tmo_idx(s_tmo_idx),
      .s_fill_done_valid(s_fill_done_valid),
      .s_fill_done_idx(s_fill_done_idx),
      .fill_mask_idx(fill_mask_idx),
      .fill_mask(fill_mask),
      .m_copy_valid(m_copy_valid),
      .m_copy_ready(m_copy_ready),
      .m_copy_src(m_copy_src),
      .m_copy_dst(m_copy_dst),
      .m_copy_mask(m_copy_mask),
      .s_copy_done_valid(s_copy_done_valid),
      .s_copy_done_dst(s_copy_done_dst),
      .m_aexe_valid(m_aexe_valid),
      .m_aexe_idx(m_aexe_idx),
      .m_aexe_opnd(m_aexe_opnd),
      .m_aexe_armed(m_aexe_armed),
      .m_afail_valid(m_afail_valid),
      .m_afail_opnd(m_afail_opnd),
      .s_aexe_done_valid(s_aexe_done_valid),
      .s_aexe_done_idx(s_aexe_done_idx),
      .s_snp_valid(s_snp_valid),
      .s_snp_idx(s_snp_idx),
      .s_snp_data(s_snp_data),
      .s_snp_slot(s_snp_slot),
      .m_loss_valid(m_loss_valid),
      .m_loss_stream(m_loss_stream),
      .window(window),
      .drain(drain),
      .stream_err(stream_err),
      .ordered_mode(ordered_mode),
      .m_err_set_valid(m_err_set_valid),
      .m_err_set_stream(m_err_set_stream),
      .m_err_valid(m_err_valid),
      .m_err_type(m_err_type),
      .m_err_stream(m_err_stream),
      .m_err_id(m_err_id),
      .m_err_addr(m_err_addr),
      .ev_writeback(ev_writeback),
      .idle(idle)
  );

  // Ports added to the engine later are left free. Its fence output is left open, because the
  // tracker array forms its own.
  tcb_order #(
      .NUM_WT(NUM_WT),
      .NUM_STREAMS(NUM_STREAMS),
      .RING_ENTRIES(RING_ENTRIES)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .s_app_valid(alloc_fire),
      .s_app_stream(s_alloc_stream),
      .s_app_idx(s_alloc_idx),
      .ring_space(ring_space),
      .oldest_vec(oldest_vec),
      .pass_vec(pass_vec),
      .issue_vec(issue_vec),
      .issue_adv_vec(issue_adv_vec),
      .ordered_mode(ordered_mode),
      .s_ctx_wr_valid(s_ctx_wr_valid),
      .s_ctx_wr_stream(s_ctx_wr_stream),
      .s_ctx_wr_base(s_ctx_wr_base),
      .s_ctx_wr_size_log2(s_ctx_wr_size_log2),
      .s_ctx_wr_ignored(s_ctx_wr_ignored),
      .ctx_rd_stream(ctx_rd_stream),
      .ctx_rd_base(ctx_rd_base),
      .ctx_rd_size_log2(ctx_rd_size_log2),
      .stream_busy(stream_busy),
      .alloc_ptr_bus(alloc_ptr_bus),
      .commit_ptr_bus(commit_ptr_bus)
  );

  // Invariants across the two units, as the top-level checker binds them
  tcb_wr_order_inv_chk #(
      .NUM_WT(NUM_WT),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_cross (
      .clk(clk),
      .rst_n(rst_n),
      .s_app_valid(alloc_fire),
      .s_app_idx(s_alloc_idx),
      .commit_ptr_bus(commit_ptr_bus),
      .ring_live(u_order.u_tcb_order_inv_chk.watch_live),
      .ring_stream(u_order.u_tcb_order_inv_chk.watch_stream),
      .ring_pos(u_order.u_tcb_order_inv_chk.watch_pos),
      .tracker_live(u_wr.u_tcb_wr_inv_chk.live),
      .older(u_wr.u_tcb_wr_inv_chk.older),
      .valid_vec(u_wr.valid_vec),
      .stream_bus(u_wr.stream_bus),
      .stay_vec(u_wr.stay_vec)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb if (!started) assume (!rst_n);

  // Entry state that the fabric rules refer to
  localparam logic [1:0] OWN_REQ = 2'd1;
  logic [NUM_WT-1:0] acq_out;
  logic [NUM_WT-1:0] wb_out;
  logic [NUM_WT-1:0] ns_out;
  logic [NUM_WT-1:0] fill_out;
  logic [NUM_WT-1:0] aexe_out;
  logic [NUM_WT-1:0] poison_ok;

  for (genvar t = 0; t < NUM_WT; t++) begin : gen_entry_state
    assign acq_out[t] = u_wr.g_entry[t].u_entry.valid_reg &&
        u_wr.g_entry[t].u_entry.own_reg == OWN_REQ;
    assign wb_out[t] = u_wr.g_entry[t].u_entry.valid_reg && u_wr.g_entry[t].u_entry.wb_pending_reg;
    assign ns_out[t] = u_wr.g_entry[t].u_entry.valid_reg && u_wr.g_entry[t].u_entry.ns_pending_reg;
    assign fill_out[t] = u_wr.g_entry[t].u_entry.valid_reg &&
        u_wr.g_entry[t].u_entry.fill_pending_reg;
    assign aexe_out[t] = u_wr.g_entry[t].u_entry.valid_reg &&
        u_wr.g_entry[t].u_entry.aexe_pending_reg;
    assign poison_ok[t] = u_wr.g_entry[t].u_entry.valid_reg &&
        u_wr.g_entry[t].u_entry.own_reg == 2'd0 && !u_wr.g_entry[t].u_entry.committed_reg &&
        !u_wr.g_entry[t].u_entry.left_reg && !u_wr.g_entry[t].u_entry.pred_write_reg;
  end

  // Environment. Ingress offers a line op only to a ring with space, the
  // home answers only outstanding requests and never two of them for one ID
  // in a cycle, the fabric interface drops a timeout in the cycle of its
  // request's answer, software gives each ring a region of its own, and the read
  // side fails only a write that waits behind a read.
  always_comb begin
    if (started && rst_n) begin
      if (s_alloc_valid) begin
        assume (s_alloc_stream < NUM_STREAMS);
        assume (ring_space[s_alloc_stream]);
      end
      if (alloc_fire) assume (!u_order.u_tcb_order_inv_chk.app_clash);
      if (s_rsp0_valid) begin
        assume (s_rsp0_op == `TCB_RSP_GRANT || s_rsp0_op == `TCB_RSP_WB_ACK ||
                s_rsp0_op == `TCB_RSP_NS_COMP || s_rsp0_op == `TCB_RSP_ERROR);
        if (s_rsp0_op == `TCB_RSP_GRANT) assume (acq_out[s_rsp0_idx]);
        if (s_rsp0_op == `TCB_RSP_WB_ACK) assume (wb_out[s_rsp0_idx]);
        if (s_rsp0_op == `TCB_RSP_NS_COMP) assume (ns_out[s_rsp0_idx]);
        if (s_rsp0_op == `TCB_RSP_ERROR) assume (acq_out[s_rsp0_idx] || ns_out[s_rsp0_idx]);
      end
      if (s_rsp1_valid) begin
        assume (s_rsp1_op == `TCB_RSP_GRANT || s_rsp1_op == `TCB_RSP_WB_ACK ||
                s_rsp1_op == `TCB_RSP_NS_COMP || s_rsp1_op == `TCB_RSP_ERROR);
        if (s_rsp1_op == `TCB_RSP_GRANT) assume (acq_out[s_rsp1_idx]);
        if (s_rsp1_op == `TCB_RSP_WB_ACK) assume (wb_out[s_rsp1_idx]);
        if (s_rsp1_op == `TCB_RSP_NS_COMP) assume (ns_out[s_rsp1_idx]);
        if (s_rsp1_op == `TCB_RSP_ERROR) assume (acq_out[s_rsp1_idx] || ns_out[s_rsp1_idx]);
      end
      if (s_rsp0_valid && s_rsp1_valid) assume (s_rsp0_idx != s_rsp1_idx);
      if (s_dat_valid) begin
        assume (acq_out[s_dat_idx]);
        assume (!(s_rsp0_valid && s_rsp0_idx == s_dat_idx));
        assume (!(s_rsp1_valid && s_rsp1_idx == s_dat_idx));
      end
      if (s_tmo_valid) begin
        assume (acq_out[s_tmo_idx] || wb_out[s_tmo_idx] || ns_out[s_tmo_idx]);
        assume (!(s_rsp0_valid && s_rsp0_idx == s_tmo_idx));
        assume (!(s_rsp1_valid && s_rsp1_idx == s_tmo_idx));
        assume (!(s_dat_valid && s_dat_idx == s_tmo_idx));
      end
      if (s_fill_done_valid) assume (fill_out[s_fill_done_idx]);
      if (s_aexe_done_valid) assume (aexe_out[s_aexe_done_idx]);
      if (s_poison_valid) assume (poison_ok[s_poison_idx]);
    end
  end

endmodule
