// Read trackers

`include "tcb_defines.vh"

module tcb_rd_tracker #(
    parameter NUM_RT = 128,
    parameter NUM_WT = 128,
    parameter RTAG_ENTRIES = NUM_RT
) (
    input wire clk,
    input wire rst_n,

    // Allocation from ingress
    input  wire                                         s_alloc_valid,
    output wire                                         s_alloc_ready,
    output wire [                   $clog2(NUM_RT)-1:0] s_alloc_idx,
    input  wire [                    `TCB_STREAM_W-1:0] s_alloc_stream,
    input  wire [                     `TCB_CLASS_W-1:0] s_alloc_class,
    input  wire                                         s_alloc_nosnoop,
    input  wire [                    `TCB_AXI_ID_W-1:0] s_alloc_id,
    // verilator lint_off UNUSEDSIGNAL
    // The R return unit records the order tag from the same handshake
    input  wire [             $clog2(RTAG_ENTRIES)-1:0] s_alloc_rtag,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                                         s_alloc_first,
    input  wire                                         s_alloc_last,
    input  wire [                   `TCB_AXI_LEN_W-1:0] s_alloc_beats,
    input  wire [                 `TCB_LINE_ADDR_W-1:0] s_alloc_addr,
    input  wire                                         s_alloc_rcur,
    input  wire                                         s_alloc_fence_valid,
    input  wire [                   $clog2(NUM_WT)-1:0] s_alloc_fence_idx,
    output wire [                 $clog2(NUM_RT+1)-1:0] free_count,
    output wire                                         quarantined,
    output wire [`TCB_NUM_CLASSES*$clog2(NUM_RT+1)-1:0] class_held,
    input  wire [                 `TCB_NUM_CLASSES-1:0] class_allow,

    // Commit events from the ordering engine
    input wire [NUM_WT-1:0] fence_vec,

    // Chain links from the CAM, {read, index} predecessor
    input wire                        s_rlink_valid,
    input wire [  $clog2(NUM_RT)-1:0] s_rlink_idx,
    input wire                        s_rlink_head,
    input wire [$clog2(NUM_WT)+1-1:0] s_rlink_pred,
    input wire                        s_wlink_valid,
    input wire [  $clog2(NUM_WT)-1:0] s_wlink_idx,
    input wire                        s_wlink_head,
    input wire [$clog2(NUM_WT)+1-1:0] s_wlink_pred,

    // Entries of the line of a CAM insert two or three cycles ago, whose link is still due
    input wire [NUM_RT-1:0] insert_match_vec,

    // Chain heads and removal
    input  wire [        NUM_RT-1:0] head_vec,
    output wire                      m_leave_valid,
    output wire [$clog2(NUM_RT)-1:0] m_leave_idx,

    // Chain failure behind a quarantined head, across the two tracker arrays
    output wire                      m_poison_valid,
    output wire [$clog2(NUM_WT)-1:0] m_poison_idx,
    input  wire                      s_poison_valid,
    input  wire [$clog2(NUM_RT)-1:0] s_poison_idx,

    // Acquire requests to the arbiter and its pick
    output wire [              NUM_RT-1:0] acq_req_vec,
    output wire [              NUM_RT-1:0] acq_lat_vec,
    output wire [NUM_RT*`TCB_STREAM_W-1:0] acq_stream_bus,
    input  wire                            acq_pick_valid,
    input  wire [      $clog2(NUM_RT)-1:0] acq_pick_idx,
    output wire                            acq_pick_ready,

    // Acquire to the fabric interface
    output wire                        m_acq_valid,
    input  wire                        m_acq_ready,
    output wire [   `TCB_ACQ_OP_W-1:0] m_acq_op,
    output wire [  $clog2(NUM_RT)-1:0] m_acq_idx,
    output wire [`TCB_LINE_ADDR_W-1:0] m_acq_addr,
    output wire                        m_acq_latency,

    // Release to the fabric interface
    output wire                        m_rel_valid,
    input  wire                        m_rel_ready,
    output wire [   `TCB_REL_OP_W-1:0] m_rel_op,
    output wire [  $clog2(NUM_RT)-1:0] m_rel_idx,
    output wire [`TCB_LINE_ADDR_W-1:0] m_rel_addr,

    // Responses from the fabric interface, Error only on this side
    input wire                      s_rsp0_valid,
    input wire [ `TCB_RSP_OP_W-1:0] s_rsp0_op,
    input wire [$clog2(NUM_RT)-1:0] s_rsp0_idx,
    input wire                      s_rsp1_valid,
    input wire [ `TCB_RSP_OP_W-1:0] s_rsp1_op,
    input wire [$clog2(NUM_RT)-1:0] s_rsp1_idx,

    // Data arrival, request timeout, data landed in the slot
    input wire                      s_dat_valid,
    input wire [$clog2(NUM_RT)-1:0] s_dat_idx,
    input wire                      s_dat_err,
    input wire                      s_tmo_valid,
    input wire [$clog2(NUM_RT)-1:0] s_tmo_idx,
    input wire                      s_fill_done_valid,
    input wire [$clog2(NUM_RT)-1:0] s_fill_done_idx,

    // Snoop decision on a read head
    input wire                      s_snp_valid,
    input wire [$clog2(NUM_RT)-1:0] s_snp_idx,

    // R return lookup
    output wire [        NUM_RT-1:0] ret_ready_vec,
    input  wire [$clog2(NUM_RT)-1:0] ret_idx,
    output wire [`TCB_AXI_LEN_W-1:0] ret_beats,
    output wire                      ret_err,
    output wire                      ret_last,
    output wire                      ret_next_valid,
    output wire [$clog2(NUM_RT)-1:0] ret_next_idx,
    input  wire                      s_ret_done_valid,
    input  wire [$clog2(NUM_RT)-1:0] s_ret_done_idx,

    // Error log
    output wire                        m_err_valid,
    output wire [ `TCB_ERR_TYPE_W-1:0] m_err_type,
    output wire [   `TCB_STREAM_W-1:0] m_err_stream,
    output wire [   `TCB_AXI_ID_W-1:0] m_err_id,
    output wire [`TCB_LINE_ADDR_W-1:0] m_err_addr,

    // Event counts
    output wire ev_replay,

    output wire idle
);

  localparam RT_IDX_W = $clog2(NUM_RT);
  localparam WT_IDX_W = $clog2(NUM_WT);
  localparam ENTRY_W = WT_IDX_W + 1;
  localparam ADDR_W = `TCB_LINE_ADDR_W;
  localparam STREAM_W = `TCB_STREAM_W;
  localparam CLASS_W = `TCB_CLASS_W;
  localparam ID_W = `TCB_AXI_ID_W;
  localparam LEN_W = `TCB_AXI_LEN_W;
  localparam ERR_W = `TCB_ERR_TYPE_W;
  localparam NUM_CLASSES = `TCB_NUM_CLASSES;
  localparam CNT_W = $clog2(NUM_RT + 1);

  // One-hot of an index, gated by its hit. The hit is ANDed in after the shift, because
  // an index without reset would otherwise give an unknown vector in simulation while the
  // hit is low.
  function [NUM_RT-1:0] decode;
    input hit;
    input [RT_IDX_W-1:0] index;
    begin
      decode = {NUM_RT{hit}} & ({{(NUM_RT - 1) {1'b0}}, 1'b1} << index);
    end
  endfunction

  // Entry state
  wire [NUM_RT-1:0] valid_vec;
  wire [NUM_RT-1:0] busy_next_vec;
  wire [NUM_RT-1:0] quarantine_next_vec;
  wire [NUM_RT-1:0] nosnoop_vec;
  wire [NUM_RT-1:0] last_vec;
  wire [NUM_RT-1:0] next_valid_vec;
  wire [NUM_RT*STREAM_W-1:0] stream_bus;
  wire [NUM_RT*CLASS_W-1:0] class_bus;
  wire [NUM_RT*ID_W-1:0] id_bus;
  wire [NUM_RT*ADDR_W-1:0] addr_bus;
  wire [NUM_RT*LEN_W-1:0] beats_bus;
  wire [NUM_RT*RT_IDX_W-1:0] next_idx_bus;
  wire [NUM_RT*ERR_W-1:0] err_type_bus;
  wire [NUM_RT*ENTRY_W-1:0] succ_bus;
  // verilator lint_off UNUSEDSIGNAL
  // Line holders are observed by the bound checker only
  wire [NUM_RT-1:0] holds_vec;
  // verilator lint_on UNUSEDSIGNAL

  // Entry requests
  wire [NUM_RT-1:0] acq_want_vec;
  wire [NUM_RT-1:0] rel_req_vec;
  wire [NUM_RT-1:0] leave_req_vec;
  wire [NUM_RT-1:0] log_req_vec;
  wire [NUM_RT-1:0] poison_req_vec;
  wire [NUM_RT-1:0] ret_err_vec;
  wire [NUM_RT-1:0] replay_vec;

  // Free list and allocation
  reg alloc_ready_reg;
  reg [RT_IDX_W-1:0] alloc_idx_reg;
  reg [CNT_W-1:0] free_count_reg;
  reg [CNT_W-1:0] free_count_next;
  reg [NUM_CLASSES*CNT_W-1:0] class_held_reg;
  reg [NUM_CLASSES*CNT_W-1:0] class_held_next;
  reg [RT_IDX_W-1:0] prev_idx_reg;
  wire free_found;
  wire [RT_IDX_W-1:0] free_idx;

  assign s_alloc_ready = alloc_ready_reg & (class_allow[s_alloc_class] | s_alloc_rcur);
  assign s_alloc_idx = alloc_idx_reg;
  assign free_count = free_count_reg;
  assign class_held = class_held_reg;

  wire alloc_fire = s_alloc_valid & s_alloc_ready;
  wire [NUM_RT-1:0] alloc_dec = decode(alloc_fire, alloc_idx_reg);

  tcb_find_first #(
      .N(NUM_RT)
  ) u_free (
      .req  (~busy_next_vec),
      .found(free_found),
      .idx  (free_idx)
  );

  // Count free and held trackers as they will be in the next cycle, so a
  // tracker freed now counts as free in the registered count and the class
  // allows follow one cycle later. The allocation of this cycle carries its
  // class from the request, because the entry's class loads at the edge.
  reg [CLASS_W-1:0] held_class;
  integer k;
  integer c;
  always @(*) begin
    free_count_next = {CNT_W{1'b0}};
    class_held_next = {(NUM_CLASSES * CNT_W) {1'b0}};
    for (k = 0; k < NUM_RT; k = k + 1) begin
      held_class = alloc_dec[k] ? s_alloc_class : class_bus[k*CLASS_W+:CLASS_W];
      free_count_next = free_count_next + {{(CNT_W - 1) {1'b0}}, ~busy_next_vec[k]};
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        class_held_next[c*CNT_W+:CNT_W] = class_held_next[c*CNT_W+:CNT_W] +
            {{(CNT_W - 1) {1'b0}}, busy_next_vec[k] & (held_class == c[CLASS_W-1:0])};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ready_reg <= 1'b0;
      alloc_idx_reg   <= {RT_IDX_W{1'b0}};
      free_count_reg  <= NUM_RT[CNT_W-1:0];
      class_held_reg  <= {(NUM_CLASSES * CNT_W) {1'b0}};
    end else begin
      alloc_ready_reg <= free_found;
      alloc_idx_reg   <= free_idx;
      free_count_reg  <= free_count_next;
      class_held_reg  <= class_held_next;
    end
  end

  // Link the previous read allocation to a non-first line op
  always @(posedge clk) begin
    if (alloc_fire) begin
      prev_idx_reg <= alloc_idx_reg;
    end
  end

  wire [NUM_RT-1:0] next_set_dec = decode(alloc_fire & ~s_alloc_first, prev_idx_reg);

  // Fence of a new read, none if its event falls in the allocation cycle
  wire alloc_fenced = s_alloc_fence_valid & ~fence_vec[s_alloc_fence_idx];

  // Link results, with reads or writes as successors of a read
  wire [NUM_RT-1:0] link_dec = decode(s_rlink_valid, s_rlink_idx);
  wire [NUM_RT-1:0] succ_r_dec = decode(
      s_rlink_valid & ~s_rlink_head & s_rlink_pred[WT_IDX_W], s_rlink_pred[RT_IDX_W-1:0]
  );
  wire [NUM_RT-1:0] succ_w_dec = decode(
      s_wlink_valid & ~s_wlink_head & s_wlink_pred[WT_IDX_W], s_wlink_pred[RT_IDX_W-1:0]
  );
  wire [ENTRY_W-1:0] succ_r_entry = {1'b1, {(WT_IDX_W - RT_IDX_W) {1'b0}}, s_rlink_idx};
  wire [ENTRY_W-1:0] succ_w_entry = {1'b0, s_wlink_idx};

  // Acquire picked outside and kept in a hold register
  localparam ACQ_W = `TCB_ACQ_OP_W + ADDR_W;
  wire [`TCB_ACQ_OP_W-1:0] acq_pick_op = nosnoop_vec[acq_pick_idx] ? `TCB_ACQ_READ_NO_SNOOP :
      `TCB_ACQ_READ_SHARED;
  wire acq_pick_lat = class_bus[acq_pick_idx*CLASS_W+:CLASS_W] == `TCB_CLASS_LATENCY;

  tcb_acq_hold #(
      .NUM(NUM_RT),
      .PAYLOAD_W(ACQ_W)
  ) u_acq_hold (
      .clk(clk),
      .rst_n(rst_n),
      .want_vec(acq_want_vec),
      .req_vec(acq_req_vec),
      .pick_valid(acq_pick_valid),
      .pick_idx(acq_pick_idx),
      .pick_payload({acq_pick_op, addr_bus[acq_pick_idx*ADDR_W+:ADDR_W]}),
      .pick_latency(acq_pick_lat),
      .pick_ready(acq_pick_ready),
      .m_valid(m_acq_valid),
      .m_ready(m_acq_ready),
      .m_idx(m_acq_idx),
      .m_payload({m_acq_op, m_acq_addr}),
      .m_latency(m_acq_latency)
  );

  wire acq_fire = m_acq_valid & m_acq_ready;
  wire [NUM_RT-1:0] acq_fire_dec = decode(acq_fire, m_acq_idx);

  // Export the requests by class and stream
  genvar i;
  generate
    for (i = 0; i < NUM_RT; i = i + 1) begin : g_acq_attr
      assign acq_lat_vec[i] = class_bus[i*CLASS_W+:CLASS_W] == `TCB_CLASS_LATENCY;
    end
  endgenerate

  assign acq_stream_bus = stream_bus;

  // CleanEvict picked round robin into a hold register
  wire [RT_IDX_W-1:0] rel_pick;
  wire rel_fire = m_rel_valid & m_rel_ready;
  wire [NUM_RT-1:0] rel_fire_dec = decode(rel_fire, m_rel_idx);

  tcb_wr_hold_pick #(
      .N(NUM_RT),
      .PAYLOAD_W(ADDR_W)
  ) u_rel_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(rel_req_vec),
      .pick_idx(rel_pick),
      .pick_payload(addr_bus[rel_pick*ADDR_W+:ADDR_W]),
      .live(rel_req_vec[m_rel_idx]),
      .fire(rel_fire),
      .valid(m_rel_valid),
      .hold_idx(m_rel_idx),
      .hold_payload(m_rel_addr)
  );

  assign m_rel_op = `TCB_REL_CLEAN_EVICT;

  // Fabric events, where only Error answers a read on the response channel
  wire [NUM_RT-1:0] error_dec = decode(
      s_rsp0_valid & (s_rsp0_op == `TCB_RSP_ERROR), s_rsp0_idx
  ) | decode(
      s_rsp1_valid & (s_rsp1_op == `TCB_RSP_ERROR), s_rsp1_idx
  );
  wire [NUM_RT-1:0] dat_dec = decode(s_dat_valid, s_dat_idx);
  wire [NUM_RT-1:0] tmo_dec = decode(s_tmo_valid, s_tmo_idx);
  wire [NUM_RT-1:0] fill_done_dec = decode(s_fill_done_valid, s_fill_done_idx);
  wire [NUM_RT-1:0] snp_dec = decode(s_snp_valid, s_snp_idx);
  wire [NUM_RT-1:0] ret_done_dec = decode(s_ret_done_valid, s_ret_done_idx);

  // Chain removal, picked into a register that leaves in the next cycle
  reg leave_hold_valid_reg;
  reg [RT_IDX_W-1:0] leave_hold_idx_reg;
  wire leave_found;
  wire [RT_IDX_W-1:0] leave_idx;

  tcb_wr_pick #(
      .N(NUM_RT)
  ) u_leave_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (leave_req_vec & ~decode(leave_hold_valid_reg, leave_hold_idx_reg)),
      .advance(1'b1),
      .found  (leave_found),
      .idx    (leave_idx)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      leave_hold_valid_reg <= 1'b0;
    end else begin
      leave_hold_valid_reg <= leave_found;
    end
  end

  always @(posedge clk) begin
    leave_hold_idx_reg <= leave_idx;
  end

  assign m_leave_valid = leave_hold_valid_reg;
  assign m_leave_idx   = leave_hold_idx_reg;
  wire [NUM_RT-1:0] leave_fire_dec = decode(m_leave_valid, m_leave_idx);

  // Error reports
  wire report_found;
  wire [RT_IDX_W-1:0] report_idx;
  wire [NUM_RT-1:0] report_fire_dec = decode(report_found, report_idx);
  reg err_valid_reg;
  reg [ERR_W-1:0] err_type_reg;
  reg [STREAM_W-1:0] err_stream_reg;
  reg [ID_W-1:0] err_id_reg;
  reg [ADDR_W-1:0] err_addr_reg;

  tcb_wr_pick #(
      .N(NUM_RT)
  ) u_report_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (log_req_vec),
      .advance(report_found),
      .found  (report_found),
      .idx    (report_idx)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= report_found;
    end
  end

  always @(posedge clk) begin
    err_type_reg   <= err_type_bus[report_idx*ERR_W+:ERR_W];
    err_stream_reg <= stream_bus[report_idx*STREAM_W+:STREAM_W];
    err_id_reg     <= id_bus[report_idx*ID_W+:ID_W];
    err_addr_reg   <= addr_bus[report_idx*ADDR_W+:ADDR_W];
  end

  assign m_err_valid  = err_valid_reg;
  assign m_err_type   = err_type_reg;
  assign m_err_stream = err_stream_reg;
  assign m_err_id     = err_id_reg;
  assign m_err_addr   = err_addr_reg;

  // Chain failure walker, one successor per cycle, to either array
  wire poison_found;
  wire [RT_IDX_W-1:0] poison_idx;
  reg poison_valid_reg;
  reg [ENTRY_W-1:0] poison_target_reg;

  tcb_wr_pick #(
      .N(NUM_RT)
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

  wire poison_read = poison_target_reg[WT_IDX_W];
  wire [NUM_RT-1:0] poison_fire_dec = decode(poison_found, poison_idx);
  wire [NUM_RT-1:0] poison_dec = decode(
      poison_valid_reg & poison_read, poison_target_reg[RT_IDX_W-1:0]
  ) | decode(
      s_poison_valid, s_poison_idx
  );

  assign m_poison_valid = poison_valid_reg & ~poison_read;
  assign m_poison_idx = poison_target_reg[WT_IDX_W-1:0];

  // R return lookup
  assign ret_beats = beats_bus[ret_idx*LEN_W+:LEN_W];
  assign ret_err = ret_err_vec[ret_idx];
  assign ret_last = last_vec[ret_idx];
  assign ret_next_valid = next_valid_vec[ret_idx];
  assign ret_next_idx = next_idx_bus[ret_idx*RT_IDX_W+:RT_IDX_W];

  // Replay count
  reg replay_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      replay_reg <= 1'b0;
    end else begin
      replay_reg <= |replay_vec;
    end
  end

  assign ev_replay = replay_reg;
  assign idle = ~(|valid_vec);

  // Flag a tracker held by a quarantine, from next-cycle state so that the
  // register matches the entries of its own cycle
  reg quarantined_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      quarantined_reg <= 1'b0;
    end else begin
      quarantined_reg <= |quarantine_next_vec;
    end
  end

  assign quarantined = quarantined_reg;

  // Entries
  generate
    for (i = 0; i < NUM_RT; i = i + 1) begin : g_entry
      tcb_rd_entry #(
          .NUM_RT(NUM_RT),
          .NUM_WT(NUM_WT)
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .alloc(alloc_dec[i]),
          .alloc_stream(s_alloc_stream),
          .alloc_class(s_alloc_class),
          .alloc_nosnoop(s_alloc_nosnoop),
          .alloc_id(s_alloc_id),
          .alloc_last(s_alloc_last),
          .alloc_beats(s_alloc_beats),
          .alloc_addr(s_alloc_addr),
          .alloc_fenced(alloc_fenced),
          .alloc_fence_idx(s_alloc_fence_idx),
          .next_set(next_set_dec[i]),
          .next_set_idx(alloc_idx_reg),
          .link(link_dec[i]),
          .succ_link(succ_r_dec[i] | succ_w_dec[i]),
          .succ_link_entry(succ_r_dec[i] ? succ_r_entry : succ_w_entry),
          .head(head_vec[i]),
          .fence_vec(fence_vec),
          .insert_match(insert_match_vec[i]),
          .acq_fire(acq_fire_dec[i]),
          .rel_fire(rel_fire_dec[i]),
          .leave_fire(leave_fire_dec[i]),
          .report_fire(report_fire_dec[i]),
          .poison_fire(poison_fire_dec[i]),
          .error(error_dec[i]),
          .dat(dat_dec[i]),
          .dat_err(s_dat_err),
          .tmo(tmo_dec[i]),
          .fill_done(fill_done_dec[i]),
          .snp_hit(snp_dec[i]),
          .poison(poison_dec[i]),
          .ret_done(ret_done_dec[i]),
          .valid(valid_vec[i]),
          .busy_next(busy_next_vec[i]),
          .quarantine_next(quarantine_next_vec[i]),
          .stream(stream_bus[i*STREAM_W+:STREAM_W]),
          .class_out(class_bus[i*CLASS_W+:CLASS_W]),
          .nosnoop(nosnoop_vec[i]),
          .id(id_bus[i*ID_W+:ID_W]),
          .addr(addr_bus[i*ADDR_W+:ADDR_W]),
          .beats(beats_bus[i*LEN_W+:LEN_W]),
          .last(last_vec[i]),
          .next_valid(next_valid_vec[i]),
          .next_idx(next_idx_bus[i*RT_IDX_W+:RT_IDX_W]),
          .err_type(err_type_bus[i*ERR_W+:ERR_W]),
          .succ_entry(succ_bus[i*ENTRY_W+:ENTRY_W]),
          .holds(holds_vec[i]),
          .acq_req(acq_want_vec[i]),
          .rel_req(rel_req_vec[i]),
          .leave_req(leave_req_vec[i]),
          .log_req(log_req_vec[i]),
          .poison_req(poison_req_vec[i]),
          .ret_ready(ret_ready_vec[i]),
          .ret_err(ret_err_vec[i]),
          .replay(replay_vec[i])
      );
    end
  endgenerate

endmodule
