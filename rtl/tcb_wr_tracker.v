// Write trackers

`include "tcb_defines.vh"

module tcb_wr_tracker #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128,
    parameter NUM_STREAMS = 64,
    parameter BURST_ENTRIES = NUM_WT
) (
    input wire clk,
    input wire rst_n,

    // Allocation from ingress
    input  wire                             s_alloc_valid,
    output wire                             s_alloc_ready,
    output wire [       $clog2(NUM_WT)-1:0] s_alloc_idx,
    input  wire [        `TCB_STREAM_W-1:0] s_alloc_stream,
    input  wire [         `TCB_CLASS_W-1:0] s_alloc_class,
    input  wire                             s_alloc_relaxed,
    input  wire                             s_alloc_nosnoop,
    input  wire [          `TCB_ATOP_W-1:0] s_alloc_atop,
    input  wire [          `TCB_OPND_W-1:0] s_alloc_opnd,
    input  wire [        `TCB_AXI_ID_W-1:0] s_alloc_id,
    input  wire [$clog2(BURST_ENTRIES)-1:0] s_alloc_tag,
    input  wire [     `TCB_LINE_ADDR_W-1:0] s_alloc_addr,
    output wire [     $clog2(NUM_WT+1)-1:0] free_count,

    // Trackers whose transaction owes a CompAck, from the fabric interface
    input wire [NUM_WT-1:0] ack_due_vec,

    // Reservations
    output wire [4*$clog2(NUM_WT+1)-1:0] class_held,
    input  wire [                   3:0] class_allow,

    // Line data complete from ingress
    input wire                      s_wdone_valid,
    input wire [$clog2(NUM_WT)-1:0] s_wdone_idx,
    input wire [   `TCB_MASK_W-1:0] s_wdone_mask,

    // Retirement to the burst table
    output wire                             m_retire_valid,
    output wire [$clog2(BURST_ENTRIES)-1:0] m_retire_tag,
    output wire                             m_retire_err,

    // Chain links from the CAM: a new write entry, and a new read entry
    // whose predecessor may be a write tracker
    input wire                        s_wlink_valid,
    input wire [  $clog2(NUM_WT)-1:0] s_wlink_idx,
    input wire                        s_wlink_head,
    input wire [$clog2(NUM_WT)+1-1:0] s_wlink_pred,
    input wire                        s_rlink_valid,
    input wire [  $clog2(NUM_RT)-1:0] s_rlink_idx,
    input wire                        s_rlink_head,
    input wire [$clog2(NUM_WT)+1-1:0] s_rlink_pred,

    // Entries of the line of a CAM insert two or three cycles ago, whose link is still due
    input wire [NUM_WT-1:0] insert_match_vec,

    // Chain heads and removal
    input  wire [        NUM_WT-1:0] head_vec,
    output wire                      m_leave_valid,
    output wire [$clog2(NUM_WT)-1:0] m_leave_idx,

    // Chain failure across the two tracker arrays: to a read successor, and from a read
    // whose successor is a write
    output wire                      m_poison_valid,
    output wire [$clog2(NUM_RT)-1:0] m_poison_idx,
    input  wire                      s_poison_valid,
    input  wire [$clog2(NUM_WT)-1:0] s_poison_idx,

    // Ordering engine
    input  wire [NUM_WT-1:0] oldest_vec,
    output wire [NUM_WT-1:0] pass_vec,
    output wire [NUM_WT-1:0] fence_vec,
    input  wire [NUM_WT-1:0] issue_vec,
    output wire [NUM_WT-1:0] issue_adv_vec,

    // Acquire arbitration
    output wire [              NUM_WT-1:0] acq_req_vec,
    output wire [              NUM_WT-1:0] acq_lat_vec,
    output wire [NUM_WT*`TCB_STREAM_W-1:0] acq_stream_bus,
    input  wire                            acq_pick_valid,
    input  wire [      $clog2(NUM_WT)-1:0] acq_pick_idx,
    output wire                            acq_pick_ready,

    // Acquire to the fabric interface
    output wire                        m_acq_valid,
    input  wire                        m_acq_ready,
    output wire [   `TCB_ACQ_OP_W-1:0] m_acq_op,
    output wire [  $clog2(NUM_WT)-1:0] m_acq_idx,
    output wire [`TCB_LINE_ADDR_W-1:0] m_acq_addr,
    output wire                        m_acq_latency,

    // Release to the fabric interface
    output wire                        m_rel_valid,
    input  wire                        m_rel_ready,
    output wire [   `TCB_REL_OP_W-1:0] m_rel_op,
    output wire [  $clog2(NUM_WT)-1:0] m_rel_idx,
    output wire [`TCB_LINE_ADDR_W-1:0] m_rel_addr,
    output wire [     `TCB_MASK_W-1:0] m_rel_be,

    // Responses from the fabric interface (Retry never reaches here)
    input wire                      s_rsp0_valid,
    input wire [ `TCB_RSP_OP_W-1:0] s_rsp0_op,
    input wire [$clog2(NUM_WT)-1:0] s_rsp0_idx,
    input wire                      s_rsp1_valid,
    input wire [ `TCB_RSP_OP_W-1:0] s_rsp1_op,
    input wire [$clog2(NUM_WT)-1:0] s_rsp1_idx,

    // Coherent data arrival, before it lands in the slot
    input wire                      s_dat_valid,
    input wire [$clog2(NUM_WT)-1:0] s_dat_idx,
    input wire                      s_dat_err,

    // Request timeout
    input wire                      s_tmo_valid,
    input wire [$clog2(NUM_WT)-1:0] s_tmo_idx,

    // Fill landed in the slot
    input wire                      s_fill_done_valid,
    input wire [$clog2(NUM_WT)-1:0] s_fill_done_idx,

    // Byte mask lookup for the fill write
    input  wire [$clog2(NUM_WT)-1:0] fill_mask_idx,
    output wire [   `TCB_MASK_W-1:0] fill_mask,

    // Inheritance copy through the line buffer
    output wire                      m_copy_valid,
    input  wire                      m_copy_ready,
    input  wire                      m_copy_slot_free,
    output wire [$clog2(NUM_WT)-1:0] m_copy_src,
    output wire [$clog2(NUM_WT)-1:0] m_copy_dst,
    output wire [   `TCB_MASK_W-1:0] m_copy_mask,
    // verilator lint_off UNUSEDSIGNAL
    // The landing is timed by the copy pipeline, and the bound checker compares it with these
    input  wire                      s_copy_done_valid,
    input  wire [$clog2(NUM_WT)-1:0] s_copy_done_dst,
    // verilator lint_on UNUSEDSIGNAL

    // Atomic execution and failure to the atomic unit
    output wire                      m_aexe_valid,
    output wire [$clog2(NUM_WT)-1:0] m_aexe_idx,
    output wire [   `TCB_OPND_W-1:0] m_aexe_opnd,
    output wire                      m_aexe_armed,
    output wire                      m_afail_valid,
    output wire [   `TCB_OPND_W-1:0] m_afail_opnd,
    input  wire                      s_aexe_done_valid,
    input  wire [$clog2(NUM_WT)-1:0] s_aexe_done_idx,

    // Snoop decision, same cycle
    input  wire                      s_snp_valid,
    input  wire [$clog2(NUM_WT)-1:0] s_snp_idx,
    output wire                      s_snp_data,
    output wire [$clog2(NUM_WT)-1:0] s_snp_slot,

    // Ownership loss of an uncommitted write
    output wire                     m_loss_valid,
    output wire [`TCB_STREAM_W-1:0] m_loss_stream,

    // Control
    input wire [`TCB_WINDOW_W-1:0] window,
    input wire                     drain,
    input wire [  NUM_STREAMS-1:0] stream_err,
    input wire [  NUM_STREAMS-1:0] ordered_mode,

    // Stream error set, when a failed write retires
    output wire                     m_err_set_valid,
    output wire [`TCB_STREAM_W-1:0] m_err_set_stream,

    // Error log
    output wire                        m_err_valid,
    output wire [ `TCB_ERR_TYPE_W-1:0] m_err_type,
    output wire [   `TCB_STREAM_W-1:0] m_err_stream,
    output wire [   `TCB_AXI_ID_W-1:0] m_err_id,
    output wire [`TCB_LINE_ADDR_W-1:0] m_err_addr,

    // Event counts
    output wire ev_writeback,

    output wire idle
);


  localparam IDX_W = $clog2(NUM_WT);
  localparam RT_IDX_W = $clog2(NUM_RT);
  localparam ENTRY_W = IDX_W + 1;
  localparam TAG_W = $clog2(BURST_ENTRIES);
  localparam MASK_W = `TCB_MASK_W;
  localparam ADDR_W = `TCB_LINE_ADDR_W;
  localparam STREAM_W = `TCB_STREAM_W;
  localparam ID_W = `TCB_AXI_ID_W;
  localparam ERR_W = `TCB_ERR_TYPE_W;
  localparam OP_W = `TCB_REL_OP_W;
  localparam CNT_W = $clog2(NUM_WT + 1);
  localparam [CNT_W-1:0] FEW_FREE = NUM_WT[CNT_W-1:0] >> 2;
  localparam CLASS_W = `TCB_CLASS_W;
  localparam OPND_W = `TCB_OPND_W;

  // One-hot of an index, gated by its hit. The hit is ANDed in after the
  // shift, because an index without reset (the copy pipeline's) would
  // otherwise give an unknown vector in simulation while the hit is low.
  function [NUM_WT-1:0] decode;
    input hit;
    input [IDX_W-1:0] index;
    begin
      decode = {NUM_WT{hit}} & ({{(NUM_WT - 1) {1'b0}}, 1'b1} << index);
    end
  endfunction

  // Entry state
  wire [NUM_WT-1:0] valid_vec;
  wire [NUM_WT-1:0] stay_vec;
  wire [NUM_WT-1:0] latency_vec;
  wire [NUM_WT*CLASS_W-1:0] class_bus;
  wire [NUM_WT-1:0] atomic_vec;
  wire [NUM_WT*OPND_W-1:0] opnd_bus;
  wire [NUM_WT-1:0] inherit_never_vec;
  wire [NUM_WT*STREAM_W-1:0] stream_bus;
  wire [NUM_WT*ID_W-1:0] id_bus;
  wire [NUM_WT*TAG_W-1:0] tag_bus;
  wire [NUM_WT*ADDR_W-1:0] addr_bus;
  wire [NUM_WT*MASK_W-1:0] mask_bus;
  wire [NUM_WT*ERR_W-1:0] err_type_bus;
  wire [NUM_WT*IDX_W-1:0] pred_bus;
  wire [NUM_WT*ENTRY_W-1:0] succ_bus;
  wire [NUM_WT-1:0] chain_failed_vec;

  // Entry requests
  // verilator lint_off UNUSEDSIGNAL
  // Commit pulses and line holders are observed by the bound checker only
  wire [NUM_WT-1:0] commit_vec;
  wire [NUM_WT-1:0] holds_vec;
  wire [NUM_WT-1:0] relaxed_vec;
  // verilator lint_on UNUSEDSIGNAL
  wire [NUM_WT-1:0] acq_want_vec;
  wire [NUM_WT-1:0] aexe_vec;
  wire [NUM_WT-1:0] aexe_want_vec;
  wire [NUM_WT-1:0] acq_claim_vec;
  wire [NUM_WT-1:0] issue_pass_vec;
  wire [NUM_WT-1:0] rel_req_vec;
  wire [NUM_WT*OP_W-1:0] rel_op_bus;
  wire [NUM_WT-1:0] retire_req_vec;
  wire [NUM_WT-1:0] retire_err_vec;
  wire [NUM_WT-1:0] log_req_vec;
  wire [NUM_WT-1:0] err_set_req_vec;
  wire [NUM_WT-1:0] report_req_vec;
  wire [NUM_WT-1:0] leave_req_vec;
  wire [NUM_WT-1:0] copy_want_vec;
  wire [NUM_WT-1:0] copy_src_ok_vec;
  wire [NUM_WT-1:0] poison_req_vec;
  wire [NUM_WT-1:0] snp_data_vec;
  wire [NUM_WT-1:0] loss_vec;

  // Free list
  reg alloc_ready_reg;
  reg alloc_ready_next;
  reg [IDX_W-1:0] alloc_idx_reg;
  reg [IDX_W-1:0] alloc_idx_next;
  reg [CNT_W-1:0] free_count_reg;
  reg [CNT_W-1:0] free_count_next;
  reg [4*CNT_W-1:0] class_held_reg;
  reg [4*CNT_W-1:0] class_held_next;
  reg alloc_wait_reg;
  reg few_free_reg;
  reg drain_reg;

  wire alloc_allowed = class_allow[s_alloc_class];
  wire alloc_fire = s_alloc_valid & alloc_ready_reg & alloc_allowed;
  wire [NUM_WT-1:0] alloc_dec = decode(alloc_fire, alloc_idx_reg);

  // Find the next free tracker with and without the one allocated now. The
  // allocation arrives late through ingress from the ordering engine's ring
  // space, so it only selects between results taken from the staying trackers.
  // A free tracker that still owes a CompAck is taken only when no other is
  // free, because the fabric interface holds its next acquire until that
  // CompAck leaves, which can take hundreds of cycles with few CompAck credits.
  wire [NUM_WT-1:0] free_stay_vec = ~stay_vec;
  wire [NUM_WT-1:0] free_clear_vec = free_stay_vec & ~ack_due_vec;
  wire [NUM_WT-1:0] alloc_now_dec = decode(1'b1, alloc_idx_reg);
  wire free_found_all;
  wire [IDX_W-1:0] free_idx_all;
  wire free_found_other;
  wire [IDX_W-1:0] free_idx_other;
  wire clear_found_all;
  wire [IDX_W-1:0] clear_idx_all;
  wire clear_found_other;
  wire [IDX_W-1:0] clear_idx_other;

  tcb_find_first #(
      .N(NUM_WT)
  ) u_free (
      .req  (free_stay_vec),
      .found(free_found_all),
      .idx  (free_idx_all)
  );

  tcb_find_first #(
      .N(NUM_WT)
  ) u_free_other (
      .req  (free_stay_vec & ~alloc_now_dec),
      .found(free_found_other),
      .idx  (free_idx_other)
  );

  tcb_find_first #(
      .N(NUM_WT)
  ) u_clear (
      .req  (free_clear_vec),
      .found(clear_found_all),
      .idx  (clear_idx_all)
  );

  tcb_find_first #(
      .N(NUM_WT)
  ) u_clear_other (
      .req  (free_clear_vec & ~alloc_now_dec),
      .found(clear_found_other),
      .idx  (clear_idx_other)
  );

  // Prefer a tracker that owes no CompAck
  wire [IDX_W-1:0] pick_idx_all = clear_found_all ? clear_idx_all : free_idx_all;
  wire [IDX_W-1:0] pick_idx_other = clear_found_other ? clear_idx_other : free_idx_other;

  // Count held trackers per class as they will be in the next cycle, from the
  // trackers that stay and the allocation of this cycle, which carries its
  // class from the request because the entry's class loads at the edge. A
  // tracker freed now is counted free in the registered count, so the class
  // allows follow one cycle later. The free trackers are counted on their own,
  // not subtracted from the class counts, to keep four adders off the path
  // from the copy landing.
  reg [4*CNT_W-1:0] class_stay;
  reg [CNT_W-1:0] free_stay;
  integer k;
  integer c;
  integer class_id;
  always @(*) begin
    class_stay = {(4 * CNT_W) {1'b0}};
    for (c = 0; c < 4; c = c + 1) begin
      for (k = 0; k < NUM_WT; k = k + 1) begin
        class_stay[c*CNT_W+:CNT_W] = class_stay[c*CNT_W+:CNT_W] + {{(CNT_W - 1) {1'b0}},
            stay_vec[k] & (class_bus[k*CLASS_W+:CLASS_W] == c[CLASS_W-1:0])};
      end
    end
    free_stay = {CNT_W{1'b0}};
    for (k = 0; k < NUM_WT; k = k + 1) begin
      free_stay = free_stay + {{(CNT_W - 1) {1'b0}}, free_stay_vec[k]};
    end
  end

  // Add the allocation last
  always @(*) begin
    alloc_ready_next = alloc_fire ? free_found_other : free_found_all;
    alloc_idx_next   = alloc_fire ? pick_idx_other : pick_idx_all;
    for (class_id = 0; class_id < 4; class_id = class_id + 1) begin
      class_held_next[class_id*CNT_W+:CNT_W] =
          (alloc_fire && s_alloc_class == class_id[CLASS_W-1:0]) ?
          class_stay[class_id*CNT_W+:CNT_W] + 1'b1 : class_stay[class_id*CNT_W+:CNT_W];
    end
    free_count_next = alloc_fire ? free_stay - 1'b1 : free_stay;
  end

  wire few_free_next = alloc_fire ? (free_stay < FEW_FREE + 1'b1) : (free_stay < FEW_FREE);

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ready_reg <= 1'b0;
      alloc_idx_reg <= {IDX_W{1'b0}};
      free_count_reg <= NUM_WT[CNT_W-1:0];
      class_held_reg <= {(4 * CNT_W) {1'b0}};
      alloc_wait_reg <= 1'b0;
      few_free_reg <= 1'b0;
      drain_reg <= 1'b0;
    end else begin
      alloc_ready_reg <= alloc_ready_next;
      alloc_idx_reg <= alloc_idx_next;
      free_count_reg <= free_count_next;
      class_held_reg <= class_held_next;
      alloc_wait_reg <= s_alloc_valid & ~(alloc_ready_reg & alloc_allowed);
      few_free_reg <= few_free_next;
      drain_reg <= drain;
    end
  end

  assign s_alloc_ready = alloc_ready_reg & alloc_allowed;
  assign s_alloc_idx = alloc_idx_reg;
  assign free_count = free_count_reg;
  assign class_held = class_held_reg;

  // End the windows while an allocation waits, and also while fewer than a quarter of the
  // trackers are free. A WriteBack frees its tracker only after its WbAck, about 25 cycles
  // later, so ending the windows when the allocation already waits leaves the stream short.
  wire window_cut = alloc_wait_reg | few_free_reg | drain_reg;

  // Count cycles for the window deadlines. A window of w cycles that starts in cycle t ends in
  // cycle t + w + 1, when the count reaches the deadline.
  reg [`TCB_WINDOW_W-1:0] tick_reg;
  wire [`TCB_WINDOW_W-1:0] window_deadline = tick_reg + window + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_reg <= {`TCB_WINDOW_W{1'b0}};
    end else begin
      tick_reg <= tick_reg + 1'b1;
    end
  end

  // Link results, with writes or reads as successors of a write
  wire link_pred_read = s_wlink_pred[IDX_W];
  wire [IDX_W-1:0] link_pred_idx = s_wlink_pred[IDX_W-1:0];
  wire [NUM_WT-1:0] link_dec = decode(s_wlink_valid, s_wlink_idx);
  wire [NUM_WT-1:0] succ_link_dec = decode(
      s_wlink_valid & ~s_wlink_head & ~link_pred_read, link_pred_idx
  );
  wire [NUM_WT-1:0] rlink_dec = decode(
      s_rlink_valid & ~s_rlink_head & ~s_rlink_pred[IDX_W], s_rlink_pred[IDX_W-1:0]
  );
  wire [NUM_WT-1:0] succ_wait_dec = (succ_link_dec & {NUM_WT{inherit_never_vec[s_wlink_idx]}}) |
      rlink_dec;
  wire [ENTRY_W-1:0] succ_w_entry = {1'b0, s_wlink_idx};
  wire [ENTRY_W-1:0] succ_r_entry = {1'b1, {(IDX_W - RT_IDX_W) {1'b0}}, s_rlink_idx};

  // Inheritance copy: pick a destination into a hold register, check its source there
  wire [IDX_W-1:0] copy_pick;
  wire [IDX_W-1:0] copy_hold_dst;
  wire [IDX_W-1:0] copy_hold_src;
  wire [MASK_W-1:0] copy_hold_mask;
  wire copy_rel_clash = m_rel_valid & (m_rel_idx == copy_hold_src);
  wire copy_offer;
  wire copy_fire = m_copy_valid & m_copy_ready;

  // Both sides must still agree in the cycle the copy is offered
  tcb_wr_hold_pick #(
      .N(NUM_WT),
      .PAYLOAD_W(IDX_W + MASK_W)
  ) u_copy_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(copy_want_vec),
      .pick_idx(copy_pick),
      .pick_payload({pred_bus[copy_pick*IDX_W+:IDX_W], mask_bus[copy_pick*MASK_W+:MASK_W]}),
      .live(copy_want_vec[copy_hold_dst] & copy_src_ok_vec[copy_hold_src] & ~copy_rel_clash),
      .fire(copy_fire),
      .valid(copy_offer),
      .hold_idx(copy_hold_dst),
      .hold_payload({copy_hold_src, copy_hold_mask})
  );

  // Grant one atomic execution per cycle. No copy is offered while the grant is up, because
  // a copy and an execution cannot share the copy slot.
  wire aexe_found;
  wire [IDX_W-1:0] aexe_pick;
  reg aexe_grant_valid_reg;
  reg [IDX_W-1:0] aexe_grant_idx_reg;
  reg [OPND_W-1:0] aexe_grant_opnd_reg;

  tcb_find_first #(
      .N(NUM_WT)
  ) u_aexe_pick (
      .req  (aexe_want_vec),
      .found(aexe_found),
      .idx  (aexe_pick)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      aexe_grant_valid_reg <= 1'b0;
    end else begin
      aexe_grant_valid_reg <= aexe_found & ~(|aexe_vec);
    end
  end

  always @(posedge clk) begin
    aexe_grant_idx_reg  <= aexe_pick;
    aexe_grant_opnd_reg <= opnd_bus[aexe_pick*OPND_W+:OPND_W];
  end

  wire [NUM_WT-1:0] aexe_grant_dec = decode(aexe_grant_valid_reg, aexe_grant_idx_reg);
  wire [NUM_WT-1:0] aexe_done_dec = decode(s_aexe_done_valid, s_aexe_done_idx);

  // Send the execution of an atomic that a snoop committed in the cycle after, with the
  // snoop's read of its slot, and hold off other executions and copies for that cycle
  wire [NUM_WT-1:0] aexe_force_vec;
  reg aexe_force_valid_reg;
  reg [IDX_W-1:0] aexe_force_idx_reg;
  reg [OPND_W-1:0] aexe_force_opnd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aexe_force_valid_reg <= 1'b0;
    end else begin
      aexe_force_valid_reg <= |aexe_force_vec;
    end
  end

  always @(posedge clk) begin
    aexe_force_idx_reg  <= s_snp_idx;
    aexe_force_opnd_reg <= opnd_bus[s_snp_idx*OPND_W+:OPND_W];
  end

  assign m_copy_valid = copy_offer & ~aexe_grant_valid_reg & ~aexe_force_valid_reg;
  assign m_aexe_valid = aexe_force_valid_reg | (|aexe_vec);
  assign m_aexe_idx   = aexe_force_valid_reg ? aexe_force_idx_reg : aexe_grant_idx_reg;
  assign m_aexe_opnd  = aexe_force_valid_reg ? aexe_force_opnd_reg : aexe_grant_opnd_reg;

  // An execution goes out only in a cycle with a grant or a snooped commit, so
  // the line buffer can keep release reads off the atomic's read from flops
  // instead of waiting for the commit
  assign m_aexe_armed = aexe_grant_valid_reg | aexe_force_valid_reg;

  assign m_copy_src   = copy_hold_src;
  assign m_copy_dst   = copy_hold_dst;
  assign m_copy_mask  = copy_hold_mask;

  // Copy pipeline: read, in flight, landing
  reg copy1_valid_reg;
  reg copy1_cancel_reg;
  reg [IDX_W-1:0] copy1_src_reg;
  reg [IDX_W-1:0] copy1_dst_reg;
  reg copy2_valid_reg;
  reg copy2_cancel_reg;
  reg [IDX_W-1:0] copy2_src_reg;
  reg [IDX_W-1:0] copy2_dst_reg;

  // A snoop on the source before the landing cancels the copy
  wire copy0_cancel = s_snp_valid & (s_snp_idx == copy_hold_src);
  wire copy1_cancel = copy1_cancel_reg | (s_snp_valid & (s_snp_idx == copy1_src_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      copy1_valid_reg  <= 1'b0;
      copy1_cancel_reg <= 1'b0;
      copy2_valid_reg  <= 1'b0;
      copy2_cancel_reg <= 1'b0;
    end else begin
      copy1_valid_reg  <= copy_fire;
      copy1_cancel_reg <= copy0_cancel;
      copy2_valid_reg  <= copy1_valid_reg;
      copy2_cancel_reg <= copy1_cancel;
    end
  end

  always @(posedge clk) begin
    copy1_src_reg <= copy_hold_src;
    copy1_dst_reg <= copy_hold_dst;
    copy2_src_reg <= copy1_src_reg;
    copy2_dst_reg <= copy1_dst_reg;
  end

  wire landing = copy2_valid_reg & ~copy2_cancel_reg;
  wire [NUM_WT-1:0] copy_src_busy_vec = decode(
      copy1_valid_reg, copy1_src_reg
  ) | decode(
      copy2_valid_reg, copy2_src_reg
  );
  wire [NUM_WT-1:0] copy_dst_busy_vec = decode(
      copy1_valid_reg, copy1_dst_reg
  ) | decode(
      copy2_valid_reg, copy2_dst_reg
  );
  wire [NUM_WT-1:0] land_src_dec = decode(landing, copy2_src_reg);
  wire [NUM_WT-1:0] land_dst_dec = decode(landing, copy2_dst_reg);

  // Snoop decide; in the landing cycle the destination answers
  wire snp_redirect = landing & s_snp_valid & (s_snp_idx == copy2_src_reg);
  wire [NUM_WT-1:0] snp_dec = decode(s_snp_valid, s_snp_idx);

  assign s_snp_data = snp_data_vec[s_snp_idx] | snp_redirect;
  assign s_snp_slot = snp_redirect ? copy2_dst_reg : s_snp_idx;

  // Hold the arbiter's pick
  localparam ACQ_W = `TCB_ACQ_OP_W + ADDR_W;
  wire [`TCB_ACQ_OP_W-1:0] acq_pick_op = acq_claim_vec[acq_pick_idx] ? `TCB_ACQ_CLAIM_UNIQUE :
      `TCB_ACQ_READ_UNIQUE;

  tcb_acq_hold #(
      .NUM(NUM_WT),
      .PAYLOAD_W(ACQ_W)
  ) u_acq_hold (
      .clk(clk),
      .rst_n(rst_n),
      .want_vec(acq_want_vec),
      .req_vec(acq_req_vec),
      .pick_valid(acq_pick_valid),
      .pick_idx(acq_pick_idx),
      .pick_payload({acq_pick_op, addr_bus[acq_pick_idx*ADDR_W+:ADDR_W]}),
      .pick_latency(latency_vec[acq_pick_idx]),
      .pick_ready(acq_pick_ready),
      .m_valid(m_acq_valid),
      .m_ready(m_acq_ready),
      .m_idx(m_acq_idx),
      .m_payload({m_acq_op, m_acq_addr}),
      .m_latency(m_acq_latency)
  );

  wire acq_fire = m_acq_valid & m_acq_ready;
  wire [NUM_WT-1:0] acq_fire_dec = decode(acq_fire, m_acq_idx);

  assign acq_lat_vec = latency_vec;
  assign acq_stream_bus = stream_bus;

  assign issue_adv_vec = issue_vec & issue_pass_vec;

  // Fence events for the entries, ingress and the read trackers. The fence is formed here
  // and not in the ordering engine, so that the path from the oldest vector through the
  // pass logic does not go back through the engine on its way to the read trackers.
  assign fence_vec = oldest_vec & pass_vec;

  // Release: the same hold register scheme; the op must also be unchanged
  localparam REL_W = OP_W + ADDR_W + MASK_W;
  wire [IDX_W-1:0] rel_pick;
  wire [OP_W-1:0] rel_pick_op = rel_op_bus[rel_pick*OP_W+:OP_W];
  wire [MASK_W-1:0] rel_pick_be = (rel_pick_op == `TCB_REL_WRITE_NO_SNOOP) ?
      mask_bus[rel_pick*MASK_W+:MASK_W] : {MASK_W{1'b1}};
  wire rel_fire = m_rel_valid & m_rel_ready;
  wire [NUM_WT-1:0] rel_fire_dec = decode(rel_fire, m_rel_idx);

  tcb_wr_hold_pick #(
      .N(NUM_WT),
      .PAYLOAD_W(REL_W)
  ) u_rel_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(rel_req_vec),
      .pick_idx(rel_pick),
      .pick_payload({rel_pick_op, addr_bus[rel_pick*ADDR_W+:ADDR_W], rel_pick_be}),
      .live(rel_req_vec[m_rel_idx] & (rel_op_bus[m_rel_idx*OP_W+:OP_W] == m_rel_op)),
      .fire(rel_fire),
      .valid(m_rel_valid),
      .hold_idx(m_rel_idx),
      .hold_payload({m_rel_op, m_rel_addr, m_rel_be})
  );

  // Fabric events
  wire [NUM_WT-1:0] grant_dec = decode(
      s_rsp0_valid & (s_rsp0_op == `TCB_RSP_GRANT), s_rsp0_idx
  ) | decode(
      s_rsp1_valid & (s_rsp1_op == `TCB_RSP_GRANT), s_rsp1_idx
  );
  wire [NUM_WT-1:0] wb_ack_dec = decode(
      s_rsp0_valid & (s_rsp0_op == `TCB_RSP_WB_ACK), s_rsp0_idx
  ) | decode(
      s_rsp1_valid & (s_rsp1_op == `TCB_RSP_WB_ACK), s_rsp1_idx
  );
  wire [NUM_WT-1:0] ns_comp_dec = decode(
      s_rsp0_valid & (s_rsp0_op == `TCB_RSP_NS_COMP), s_rsp0_idx
  ) | decode(
      s_rsp1_valid & (s_rsp1_op == `TCB_RSP_NS_COMP), s_rsp1_idx
  );
  wire [NUM_WT-1:0] error_dec = decode(
      s_rsp0_valid & (s_rsp0_op == `TCB_RSP_ERROR), s_rsp0_idx
  ) | decode(
      s_rsp1_valid & (s_rsp1_op == `TCB_RSP_ERROR), s_rsp1_idx
  );
  wire [NUM_WT-1:0] dat_dec = decode(s_dat_valid, s_dat_idx);
  wire [NUM_WT-1:0] tmo_dec = decode(s_tmo_valid, s_tmo_idx);
  wire [NUM_WT-1:0] fill_done_dec = decode(s_fill_done_valid, s_fill_done_idx);
  wire [NUM_WT-1:0] wdone_dec = decode(s_wdone_valid, s_wdone_idx);

  assign fill_mask = mask_bus[fill_mask_idx*MASK_W+:MASK_W];

  // Chain removal; a landing source leaves at once
  reg leave_hold_valid_reg;
  reg leave_hold_valid_next;
  reg [IDX_W-1:0] leave_hold_idx_reg;
  reg [IDX_W-1:0] leave_hold_idx_next;
  wire leave_found;
  wire [IDX_W-1:0] leave_idx;
  wire leave_hold_fire = leave_hold_valid_reg & ~landing;

  // Drop a held leave of a chain-failed entry that a landing delays. The insert window
  // checked at its pick covers only a leave in the next cycle, so it is picked again.
  wire leave_hold_drop = leave_hold_valid_reg & landing & chain_failed_vec[leave_hold_idx_reg];
  wire leave_load = ~leave_hold_valid_reg | leave_hold_fire | leave_hold_drop;

  tcb_wr_pick #(
      .N(NUM_WT)
  ) u_leave_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (leave_req_vec & ~decode(leave_hold_valid_reg, leave_hold_idx_reg)),
      .advance(leave_load),
      .found  (leave_found),
      .idx    (leave_idx)
  );

  always @(*) begin
    leave_hold_valid_next = leave_hold_valid_reg & ~leave_hold_fire & ~leave_hold_drop;
    leave_hold_idx_next   = leave_hold_idx_reg;
    if (leave_load) begin
      leave_hold_valid_next = leave_found;
      leave_hold_idx_next   = leave_idx;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      leave_hold_valid_reg <= 1'b0;
      leave_hold_idx_reg   <= {IDX_W{1'b0}};
    end else begin
      leave_hold_valid_reg <= leave_hold_valid_next;
      leave_hold_idx_reg   <= leave_hold_idx_next;
    end
  end

  assign m_leave_valid = landing | leave_hold_valid_reg;
  assign m_leave_idx   = landing ? copy2_src_reg : leave_hold_idx_reg;
  wire [NUM_WT-1:0] leave_fire_dec = decode(m_leave_valid, m_leave_idx);

  // Retirement and error reports
  wire report_found;
  wire [IDX_W-1:0] report_idx;
  wire [NUM_WT-1:0] report_fire_dec = decode(report_found, report_idx);

  // Pick latency-class reports first, round robin within each level
  wire report_lat_found;
  wire [IDX_W-1:0] report_lat_idx;
  wire report_bulk_found;
  wire [IDX_W-1:0] report_bulk_idx;
  wire report_use_lat;

  tcb_wr_pick #(
      .N(NUM_WT)
  ) u_report_pick_lat (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (report_req_vec & latency_vec),
      .advance(report_use_lat),
      .found  (report_lat_found),
      .idx    (report_lat_idx)
  );

  tcb_wr_pick #(
      .N(NUM_WT)
  ) u_report_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (report_req_vec & ~latency_vec),
      .advance(~report_use_lat),
      .found  (report_bulk_found),
      .idx    (report_bulk_idx)
  );

  // Give a waiting bulk report the next pick after REPORT_LAT_RUN latency
  // picks passed it over, so its wait is bounded whatever the latency load
  localparam REPORT_LAT_RUN = 4;

  tcb_turn_count #(
      .RUN(REPORT_LAT_RUN)
  ) u_report_turn (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat_found (report_lat_found),
      .bulk_found(report_bulk_found),
      .taken     (1'b1),
      .use_lat   (report_use_lat)
  );

  assign report_found = report_lat_found | report_bulk_found;
  assign report_idx   = report_use_lat ? report_lat_idx : report_bulk_idx;

  reg retire_valid_reg;
  reg [TAG_W-1:0] retire_tag_reg;
  reg retire_err_reg;
  reg err_set_valid_reg;
  reg afail_valid_reg;
  reg [OPND_W-1:0] afail_opnd_reg;
  reg err_valid_reg;
  reg [ERR_W-1:0] err_type_reg;
  reg [STREAM_W-1:0] err_stream_reg;
  reg [ID_W-1:0] err_id_reg;
  reg [ADDR_W-1:0] err_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      retire_valid_reg  <= 1'b0;
      err_set_valid_reg <= 1'b0;
      afail_valid_reg   <= 1'b0;
      err_valid_reg     <= 1'b0;
    end else begin
      retire_valid_reg <= report_found & retire_req_vec[report_idx];
      err_set_valid_reg <= report_found & err_set_req_vec[report_idx];
      afail_valid_reg   <= report_found & retire_req_vec[report_idx] & retire_err_vec[report_idx] &
          atomic_vec[report_idx];
      err_valid_reg <= report_found & log_req_vec[report_idx];
    end
  end

  always @(posedge clk) begin
    retire_tag_reg <= tag_bus[report_idx*TAG_W+:TAG_W];
    retire_err_reg <= retire_err_vec[report_idx];
    afail_opnd_reg <= opnd_bus[report_idx*OPND_W+:OPND_W];
    err_type_reg   <= err_type_bus[report_idx*ERR_W+:ERR_W];
    err_stream_reg <= stream_bus[report_idx*STREAM_W+:STREAM_W];
    err_id_reg     <= id_bus[report_idx*ID_W+:ID_W];
    err_addr_reg   <= addr_bus[report_idx*ADDR_W+:ADDR_W];
  end

  // Stream errors as the entries see them. Add the set of this cycle at once, because the
  // error register shows it a cycle after the commit pointer reaches the next write. The
  // valid is ANDed in after the shift, because the stream register has no reset.
  wire [NUM_STREAMS-1:0] err_set_dec = {NUM_STREAMS{err_set_valid_reg}} &
      ({{(NUM_STREAMS - 1) {1'b0}}, 1'b1} << err_stream_reg);
  wire [NUM_STREAMS-1:0] stream_err_seen = stream_err | err_set_dec;

  assign m_retire_valid = retire_valid_reg;
  assign m_retire_tag = retire_tag_reg;
  assign m_retire_err = retire_err_reg;
  assign m_err_set_valid = err_set_valid_reg;
  assign m_afail_valid = afail_valid_reg;
  assign m_afail_opnd = afail_opnd_reg;
  assign m_err_set_stream = err_stream_reg;
  assign m_err_valid = err_valid_reg;
  assign m_err_type = err_type_reg;
  assign m_err_stream = err_stream_reg;
  assign m_err_id = err_id_reg;
  assign m_err_addr = err_addr_reg;

  // Chain failure walker, one successor per cycle, to either array
  wire poison_found;
  wire [IDX_W-1:0] poison_idx;
  reg poison_valid_reg;
  reg [ENTRY_W-1:0] poison_target_reg;

  tcb_wr_pick #(
      .N(NUM_WT)
  ) u_poison_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (poison_req_vec),
      .advance(poison_found),
      .found  (poison_found),
      .idx    (poison_idx)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      poison_valid_reg <= 1'b0;
    end else begin
      poison_valid_reg <= poison_found;
    end
  end

  always @(posedge clk) begin
    poison_target_reg <= succ_bus[poison_idx*ENTRY_W+:ENTRY_W];
  end

  // Fail a write the same way whether the poison comes from this array or the read side
  wire poison_read = poison_target_reg[IDX_W];
  wire [NUM_WT-1:0] poison_fire_dec = decode(poison_found, poison_idx);
  wire [NUM_WT-1:0] poison_dec = decode(
      poison_valid_reg & ~poison_read, poison_target_reg[IDX_W-1:0]
  ) | decode(
      s_poison_valid, s_poison_idx
  );

  assign m_poison_valid = poison_valid_reg & poison_read;
  assign m_poison_idx   = poison_target_reg[RT_IDX_W-1:0];

  // Loss and WriteBack events
  reg loss_valid_reg;
  reg [STREAM_W-1:0] loss_stream_reg;
  reg writeback_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      loss_valid_reg <= 1'b0;
      writeback_reg  <= 1'b0;
    end else begin
      loss_valid_reg <= |loss_vec;
      writeback_reg  <= rel_fire & (m_rel_op == `TCB_REL_WRITE_BACK);
    end
  end

  always @(posedge clk) begin
    loss_stream_reg <= stream_bus[s_snp_idx*STREAM_W+:STREAM_W];
  end

  assign m_loss_valid = loss_valid_reg;
  assign m_loss_stream = loss_stream_reg;
  assign ev_writeback = writeback_reg;
  assign idle = ~(|valid_vec);

  // Entries
  genvar i;
  generate
    for (i = 0; i < NUM_WT; i = i + 1) begin : g_entry
      tcb_wr_entry #(
          .NUM_WT(NUM_WT),
          .NUM_STREAMS(NUM_STREAMS),
          .BURST_ENTRIES(BURST_ENTRIES)
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .alloc(alloc_dec[i]),
          .alloc_stream(s_alloc_stream),
          .alloc_class(s_alloc_class),
          .alloc_relaxed(s_alloc_relaxed),
          .alloc_nosnoop(s_alloc_nosnoop),
          .alloc_atomic(s_alloc_atop != `TCB_ATOP_NONE),
          .alloc_opnd(s_alloc_opnd),
          .alloc_id(s_alloc_id),
          .alloc_tag(s_alloc_tag),
          .alloc_addr(s_alloc_addr),
          .wdone(wdone_dec[i]),
          .wdone_mask(s_wdone_mask),
          .link(link_dec[i]),
          .link_head(s_wlink_head),
          .link_pred_read(link_pred_read),
          .link_pred_idx(link_pred_idx),
          .succ_link(succ_link_dec[i] | rlink_dec[i]),
          .succ_link_entry(rlink_dec[i] ? succ_r_entry : succ_w_entry),
          .succ_wait_link(succ_wait_dec[i]),
          .leave_valid(m_leave_valid),
          .leave_idx(m_leave_idx),
          .head(head_vec[i]),
          .insert_match(insert_match_vec[i]),
          .oldest(oldest_vec[i]),
          .issue(issue_vec[i]),
          .fence(fence_vec[i]),
          .stream_err(stream_err_seen),
          .ordered_mode(ordered_mode),
          .tick(tick_reg),
          .window_deadline(window_deadline),
          .window_cut(window_cut),
          .acq_fire(acq_fire_dec[i]),
          .rel_fire(rel_fire_dec[i]),
          .leave_fire(leave_fire_dec[i]),
          .report_fire(report_fire_dec[i]),
          .poison_fire(poison_fire_dec[i]),
          .grant(grant_dec[i]),
          .wb_ack(wb_ack_dec[i]),
          .ns_comp(ns_comp_dec[i]),
          .error(error_dec[i]),
          .dat(dat_dec[i]),
          .dat_err(s_dat_err),
          .tmo(tmo_dec[i]),
          .fill_done(fill_done_dec[i]),
          .copy_src_busy(copy_src_busy_vec[i]),
          .copy_dst_busy(copy_dst_busy_vec[i]),
          .land_src(land_src_dec[i]),
          .land_dst(land_dst_dec[i]),
          .land_snooped(snp_redirect),
          .aexe_grant(aexe_grant_dec[i]),
          .aexe_slot_free(m_copy_slot_free),
          .aexe_hold_off(aexe_force_valid_reg),
          .aexe_done(aexe_done_dec[i]),
          .snp_hit(snp_dec[i]),
          .poison(poison_dec[i]),
          .valid(valid_vec[i]),
          .stays(stay_vec[i]),
          .stream(stream_bus[i*STREAM_W+:STREAM_W]),
          .qos_class(class_bus[i*CLASS_W+:CLASS_W]),
          .latency(latency_vec[i]),
          .relaxed(relaxed_vec[i]),
          .atomic(atomic_vec[i]),
          .opnd(opnd_bus[i*OPND_W+:OPND_W]),
          .inherit_never(inherit_never_vec[i]),
          .id(id_bus[i*ID_W+:ID_W]),
          .tag(tag_bus[i*TAG_W+:TAG_W]),
          .addr(addr_bus[i*ADDR_W+:ADDR_W]),
          .mask(mask_bus[i*MASK_W+:MASK_W]),
          .err_type(err_type_bus[i*ERR_W+:ERR_W]),
          .pred_idx(pred_bus[i*IDX_W+:IDX_W]),
          .succ_entry(succ_bus[i*ENTRY_W+:ENTRY_W]),
          .chain_failed(chain_failed_vec[i]),
          .commit(commit_vec[i]),
          .aexe(aexe_vec[i]),
          .aexe_force(aexe_force_vec[i]),
          .aexe_want(aexe_want_vec[i]),
          .pass(pass_vec[i]),
          .acq_req(acq_want_vec[i]),
          .acq_claim(acq_claim_vec[i]),
          .issue_pass(issue_pass_vec[i]),
          .rel_req(rel_req_vec[i]),
          .rel_op(rel_op_bus[i*OP_W+:OP_W]),
          .retire_req(retire_req_vec[i]),
          .retire_err(retire_err_vec[i]),
          .log_req(log_req_vec[i]),
          .err_set_req(err_set_req_vec[i]),
          .report_req(report_req_vec[i]),
          .leave_req(leave_req_vec[i]),
          .copy_want(copy_want_vec[i]),
          .copy_src_ok(copy_src_ok_vec[i]),
          .poison_req(poison_req_vec[i]),
          .snp_data(snp_data_vec[i]),
          .loss(loss_vec[i]),
          .holds(holds_vec[i])
      );
    end
  endgenerate

endmodule
