// Write tracker checker

`include "tcb_defines.vh"

module tcb_wr_tracker_chk #(
    parameter NUM_WT = 128,
    parameter NUM_STREAMS = 64
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [                 NUM_WT-1:0] valid_vec,
    input logic [                 NUM_WT-1:0] report_req_vec,
    input logic [                 NUM_WT-1:0] latency_vec,
    input logic                               report_found,
    input logic [         $clog2(NUM_WT)-1:0] report_idx,
    input logic [                 NUM_WT-1:0] holds_vec,
    input logic [                 NUM_WT-1:0] head_vec,
    input logic [NUM_WT*`TCB_LINE_ADDR_W-1:0] addr_bus,
    input logic                               s_alloc_valid,
    input logic                               s_alloc_ready,
    input logic [         $clog2(NUM_WT)-1:0] s_alloc_idx,
    input logic [                 NUM_WT-1:0] stay_vec,
    input logic [                 NUM_WT-1:0] ack_due_vec,
    input logic                               m_acq_valid,
    input logic                               m_acq_ready,
    input logic [         $clog2(NUM_WT)-1:0] m_acq_idx,
    input logic                               m_rel_valid,
    input logic [         $clog2(NUM_WT)-1:0] m_rel_idx,
    input logic                               s_wdone_valid,
    input logic [         $clog2(NUM_WT)-1:0] s_wdone_idx,
    input logic                               s_dat_valid,
    input logic [         $clog2(NUM_WT)-1:0] s_dat_idx,
    input logic                               s_fill_done_valid,
    input logic [         $clog2(NUM_WT)-1:0] s_fill_done_idx,
    input logic                               m_copy_valid,
    input logic [         $clog2(NUM_WT)-1:0] m_copy_src,
    input logic [         $clog2(NUM_WT)-1:0] m_copy_dst,
    input logic                               s_copy_done_valid,
    input logic [         $clog2(NUM_WT)-1:0] s_copy_done_dst,
    input logic                               landing,
    input logic [         $clog2(NUM_WT)-1:0] copy2_dst_reg,
    input logic                               m_leave_valid,
    input logic [         $clog2(NUM_WT)-1:0] m_leave_idx,
    input logic                               s_snp_valid,
    input logic [         $clog2(NUM_WT)-1:0] s_snp_idx,
    input logic                               s_snp_data,
    input logic [         $clog2(NUM_WT)-1:0] s_snp_slot,
    input logic [                 NUM_WT-1:0] oldest_vec,
    input logic [                 NUM_WT-1:0] pass_vec,
    input logic [                 NUM_WT-1:0] fence_vec,
    input logic [                 NUM_WT-1:0] issue_vec,
    input logic [                 NUM_WT-1:0] issue_adv_vec,
    input logic [                 NUM_WT-1:0] commit_vec,
    input logic [                 NUM_WT-1:0] aexe_force_vec,
    input logic [                 NUM_WT-1:0] land_dst_dec,
    input logic [                 NUM_WT-1:0] relaxed_vec,
    input logic [                 NUM_WT-1:0] atomic_vec,
    input logic [   NUM_WT*`TCB_STREAM_W-1:0] stream_bus,
    input logic [            NUM_STREAMS-1:0] stream_err,
    input logic                               m_err_set_valid,
    input logic [          `TCB_STREAM_W-1:0] m_err_set_stream,
    input logic                               m_retire_valid,
    input logic                               m_retire_err,
    input logic [                        3:0] class_allow,
    input logic [           `TCB_CLASS_W-1:0] s_alloc_class,
    input logic [                 NUM_WT-1:0] acq_req_vec,
    input logic                               acq_pick_valid,
    input logic                               acq_pick_ready,
    input logic [         $clog2(NUM_WT)-1:0] acq_pick_idx,
    input logic                               m_copy_ready,
    input logic                               m_aexe_valid,
    input logic [         $clog2(NUM_WT)-1:0] m_aexe_idx,
    input logic                               m_aexe_armed,
    input logic [                 NUM_WT-1:0] succ_link_dec,
    input logic [                 NUM_WT-1:0] rlink_dec,
    input logic                               s_poison_valid,
    input logic [         $clog2(NUM_WT)-1:0] s_poison_idx,
    input logic [                 NUM_WT-1:0] insert_match_vec,
    input logic                               poison_found
);

  localparam ADDR_W = `TCB_LINE_ADDR_W;
  localparam STREAM_W = `TCB_STREAM_W;

  // Build the stream error state from the register and from a failed write retiring in this
  // cycle, whose error set reaches the register at the next clock edge
  logic [NUM_STREAMS-1:0] retire_set;
  logic [NUM_STREAMS-1:0] err_state;
  logic [NUM_STREAMS-1:0] err_state_q[1:5];

  always_comb begin
    retire_set = '0;
    if (m_retire_valid && m_retire_err && m_err_set_valid && int'(m_err_set_stream) < NUM_STREAMS)
      retire_set[m_err_set_stream] = 1'b1;
    err_state = stream_err | retire_set;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 1; d <= 5; d++) err_state_q[d] <= '0;
    end else begin
      err_state_q[1] <= err_state;
      for (int d = 2; d <= 5; d++) err_state_q[d] <= err_state_q[d-1];
    end
  end

  // No write of a stream in the error state commits. A relaxed write may commit in the
  // retirement cycle and the two after it. An inherited write is judged at its copy read,
  // two cycles before its landing.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int j = 0; j < NUM_WT; j++) begin
        automatic int s = int'(stream_bus[j*STREAM_W+:STREAM_W]);
        if (commit_vec[j] && s < NUM_STREAMS) begin
          a_err_commit :
          assert (relaxed_vec[j] ? !(err_state[s] && err_state_q[1][s] && err_state_q[2][s] &&
                                     err_state_q[3][s]) : !err_state[s])
          else $error("tracker %0d commits in stream %0d, which is in the error state", j, s);
        end
        if (land_dst_dec[j] && s < NUM_STREAMS) begin
          a_err_land :
          assert (relaxed_vec[j] ? !(err_state_q[2][s] && err_state_q[3][s] && err_state_q[4][s] &&
                                     err_state_q[5][s]) : !err_state_q[2][s])
          else $error("tracker %0d inherits in stream %0d, which is in the error state", j, s);
        end
      end
    end
  end

  // Check that an error set without a failed retirement comes from a WriteBack timeout. The
  // late timeout of an op that has already failed and retired is only logged.
  logic [NUM_WT-1:0] committed_vec;
  logic report_committed_q;

  for (genvar i = 0; i < NUM_WT; i++) begin : g_committed
    assign committed_vec[i] = g_entry[i].u_entry.committed_reg;
  end

  always_ff @(posedge clk) report_committed_q <= committed_vec[report_idx];

  a_err_set_writeback :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_err_set_valid && !(m_retire_valid && m_retire_err) |-> report_committed_q);

  // A write has one successor, so a write and a read never link behind it in one cycle
  a_one_successor :
  assert property (@(posedge clk) disable iff (!rst_n) (succ_link_dec & rlink_dec) == '0);

  // Poison from the read side names a write that waits behind the read
  a_poison_in_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_poison_valid |-> valid_vec[s_poison_idx] && !head_vec[s_poison_idx]);

  // Allocation only for an allowed class
  a_alloc_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_alloc_valid && s_alloc_ready |-> class_allow[s_alloc_class]);

  // Drop a pick whose tracker stopped requesting, because the arbiter offers
  // its pick from registers a cycle or two after the request
  a_pick_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_pick_valid && acq_pick_ready && !acq_req_vec[acq_pick_idx] |=> !m_acq_valid);

  // Atomic execution from a committing atomic, alone on a free copy slot
  a_aexe_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_aexe_valid && commit_vec[m_aexe_idx] && !aexe_force_vec[m_aexe_idx] |-> m_copy_ready &&
      !m_copy_valid && valid_vec[m_aexe_idx] && atomic_vec[m_aexe_idx] && $onehot(
      commit_vec & atomic_vec & ~aexe_force_vec
  ));

  // Any other execution is that of an atomic a snoop committed in the cycle before
  logic [NUM_WT-1:0] aexe_force_q;
  logic [$clog2(NUM_WT)-1:0] snp_idx_q;

  always_ff @(posedge clk) begin
    aexe_force_q <= aexe_force_vec;
    snp_idx_q <= s_snp_idx;
  end

  a_aexe_snooped :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_aexe_valid && !(commit_vec[m_aexe_idx] && !aexe_force_vec[m_aexe_idx]) |->
      aexe_force_q[m_aexe_idx] && m_aexe_idx == snp_idx_q && !m_copy_valid &&
      valid_vec[m_aexe_idx] && atomic_vec[m_aexe_idx]);

  // Every execution goes out while armed
  a_aexe_armed :
  assert property (@(posedge clk) disable iff (!rst_n) m_aexe_valid |-> m_aexe_armed);

  // Allocation takes a free tracker
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_alloc_valid && s_alloc_ready |-> !valid_vec[s_alloc_idx]);

  // Allocation passes over trackers that owe a CompAck while another is free.
  // The pick is registered, so it is judged against the free trackers and
  // owed CompAcks of the cycle before, less the tracker allocated then.
  logic [NUM_WT-1:0] pick_free_q;
  logic [NUM_WT-1:0] pick_clear_q;

  always_ff @(posedge clk) begin
    automatic logic [NUM_WT-1:0] taken = (s_alloc_valid && s_alloc_ready) ?
        (NUM_WT'(1) << s_alloc_idx) : '0;
    pick_free_q  <= ~stay_vec & ~taken;
    pick_clear_q <= ~stay_vec & ~taken & ~ack_due_vec;
  end

  a_alloc_owes_no_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_alloc_valid && s_alloc_ready |-> pick_free_q[s_alloc_idx] &&
      (pick_clear_q[s_alloc_idx] || pick_clear_q == '0));

  // Requests come from valid heads
  a_acq_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_acq_valid |-> valid_vec[m_acq_idx] && head_vec[m_acq_idx]);

  a_rel_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_rel_valid |-> valid_vec[m_rel_idx]);

  a_leave_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_leave_valid |-> valid_vec[m_leave_idx] && head_vec[m_leave_idx]);

  // No write to a free slot
  a_wdone_valid :
  assert property (@(posedge clk) disable iff (!rst_n) s_wdone_valid |-> valid_vec[s_wdone_idx]);

  a_dat_valid :
  assert property (@(posedge clk) disable iff (!rst_n) s_dat_valid |-> valid_vec[s_dat_idx]);

  a_fill_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fill_done_valid |-> valid_vec[s_fill_done_idx]);

  a_copy_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_copy_valid |-> valid_vec[m_copy_src] && valid_vec[m_copy_dst] &&
      addr_bus[m_copy_src*ADDR_W+:ADDR_W] == addr_bus[m_copy_dst*ADDR_W+:ADDR_W]);

  a_copy_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_copy_done_valid |-> valid_vec[s_copy_done_dst]);

  // The landing is timed with the line buffer
  a_landing_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      landing |-> s_copy_done_valid && s_copy_done_dst == copy2_dst_reg);

  // Snoops target valid trackers; data comes from a valid slot
  a_snoop_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_snp_valid && s_snp_data |-> valid_vec[s_snp_idx] && valid_vec[s_snp_slot]);

  // Issue advance only at the issue head; pass only at a valid tracker
  a_issue_adv :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_adv_vec & ~issue_vec) == '0);

  a_pass_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (oldest_vec & pass_vec & ~valid_vec) == '0);

  // Fence event at the oldest tracker of a stream in the cycle it passes
  a_fence_vec :
  assert property (@(posedge clk) disable iff (!rst_n) fence_vec == (oldest_vec & pass_vec));

  // Reports: latency class first, and a bulk report passed over by at most
  // REPORT_LAT_RUN latency reports in a row
  localparam REPORT_LAT_RUN = 4;
  int report_lat_run;
  logic report_lat_waiting;
  logic report_bulk_waiting;
  logic report_picked_lat;

  assign report_lat_waiting = |(report_req_vec & latency_vec);
  assign report_bulk_waiting = |(report_req_vec & ~latency_vec);
  assign report_picked_lat = latency_vec[report_idx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_lat_run <= 0;
    end else if (report_found) begin
      if (report_picked_lat && report_bulk_waiting) begin
        report_lat_run <= report_lat_run + 1;
      end else if (!report_picked_lat) begin
        report_lat_run <= 0;
      end
    end
  end

  a_report_any :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_found == |report_req_vec && (!report_found || report_req_vec[report_idx]));
  a_report_latency_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_lat_waiting && (report_lat_run < REPORT_LAT_RUN || !report_bulk_waiting)
      |-> report_picked_lat);
  a_report_bulk_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_bulk_waiting && report_lat_run == REPORT_LAT_RUN |-> !report_picked_lat);

  // Leave bound of the chain-failed trackers
  // Count from the edge that ends the quarantine (2 cycles), from letting go of a line that
  // the late answer granted (1 cycle) or from becoming head (1 cycle). Give back one cycle for
  // every leave of another tracker, every failure sent while this tracker's own is still due
  // and every cycle of a pending insert to its line while it has no successor, and two for a
  // landing.
  localparam logic [1:0] OWN_NONE = 2'd0;
  localparam logic [1:0] OWN_HELD = 2'd2;
  localparam int LEAVE_AFTER_ANSWER = 2;
  localparam int LEAVE_AFTER_RELEASE = 1;
  localparam int LEAVE_AFTER_HEAD = 1;

  for (genvar i = 0; i < NUM_WT; i++) begin : g_leave_bound
    logic chain_failed;
    logic leaving;
    logic start_answer;
    logic start_release;
    logic start_head;
    logic quarantined_q;
    logic held_q;
    logic head_q;
    logic armed;
    int   excused;
    int   slack;
    int   slack_q;

    always_comb begin
      chain_failed = g_entry[i].u_entry.valid_reg && !g_entry[i].u_entry.left_reg &&
          (g_entry[i].u_entry.timed_out_reg || g_entry[i].u_entry.poisoned_reg);
      leaving = m_leave_valid && m_leave_idx == i;
      start_answer = chain_failed && quarantined_q && !g_entry[i].u_entry.quarantined_reg &&
          g_entry[i].u_entry.own_reg == OWN_NONE;
      start_release = chain_failed && held_q && !quarantined_q &&
          g_entry[i].u_entry.own_reg == OWN_NONE;
      start_head = chain_failed && g_entry[i].u_entry.poisoned_reg && head_vec[i] && !head_q;
      excused = int'(m_leave_valid && !leaving) + int'(landing) +
          int'(insert_match_vec[i] && !g_entry[i].u_entry.succ_valid_reg) +
          int'(poison_found && g_entry[i].u_entry.succ_valid_reg &&
               !g_entry[i].u_entry.poison_sent_reg);
      if (armed) slack = slack_q + excused;
      else if (start_answer) slack = LEAVE_AFTER_ANSWER + excused;
      else if (start_release) slack = LEAVE_AFTER_RELEASE + excused;
      else slack = LEAVE_AFTER_HEAD + excused;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        quarantined_q <= 1'b0;
        held_q <= 1'b0;
        head_q <= 1'b0;
        armed <= 1'b0;
        slack_q <= 0;
      end else begin
        quarantined_q <= g_entry[i].u_entry.quarantined_reg;
        held_q <= g_entry[i].u_entry.own_reg == OWN_HELD;
        head_q <= head_vec[i];
        armed <= chain_failed && !leaving && (armed || start_answer || start_release || start_head);
        slack_q <= slack - 1;
      end
    end

    always @(posedge clk) begin
      if (rst_n && (armed || start_answer || start_release || start_head) && !leaving) begin
        a_leave_bound :
        assert (slack > 0)
        else $error("chain-failed write tracker %0d has not left its chain in its bound", i);
      end
    end
  end

  // Never two trackers acquiring or holding one line
  always @(posedge clk) begin
    if (rst_n && m_acq_valid && m_acq_ready) begin
      for (int j = 0; j < NUM_WT; j++) begin
        a_acq_single :
        assert (!(j != int'(m_acq_idx) && holds_vec[j] &&
                  addr_bus[j*ADDR_W+:ADDR_W] == addr_bus[m_acq_idx*ADDR_W+:ADDR_W]))
        else $error("acquire of tracker %0d while tracker %0d holds its line", m_acq_idx, j);
      end
    end
  end

endmodule

bind tcb_wr_tracker tcb_wr_tracker_chk #(
    .NUM_WT(NUM_WT),
    .NUM_STREAMS(NUM_STREAMS)
) u_tcb_wr_tracker_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid_vec(valid_vec),
    .report_req_vec(report_req_vec),
    .latency_vec(latency_vec),
    .report_found(report_found),
    .report_idx(report_idx),
    .holds_vec(holds_vec),
    .head_vec(head_vec),
    .addr_bus(addr_bus),
    .s_alloc_valid(s_alloc_valid),
    .s_alloc_ready(s_alloc_ready),
    .s_alloc_idx(s_alloc_idx),
    .stay_vec(stay_vec),
    .ack_due_vec(ack_due_vec),
    .m_acq_valid(m_acq_valid),
    .m_acq_ready(m_acq_ready),
    .m_acq_idx(m_acq_idx),
    .m_rel_valid(m_rel_valid),
    .m_rel_idx(m_rel_idx),
    .s_wdone_valid(s_wdone_valid),
    .s_wdone_idx(s_wdone_idx),
    .s_dat_valid(s_dat_valid),
    .s_dat_idx(s_dat_idx),
    .s_fill_done_valid(s_fill_done_valid),
    .s_fill_done_idx(s_fill_done_idx),
    .m_copy_valid(m_copy_valid),
    .m_copy_src(m_copy_src),
    .m_copy_dst(m_copy_dst),
    .s_copy_done_valid(s_copy_done_valid),
    .s_copy_done_dst(s_copy_done_dst),
    .landing(landing),
    .copy2_dst_reg(copy2_dst_reg),
    .m_leave_valid(m_leave_valid),
    .m_leave_idx(m_leave_idx),
    .s_snp_valid(s_snp_valid),
    .s_snp_idx(s_snp_idx),
    .s_snp_data(s_snp_data),
    .s_snp_slot(s_snp_slot),
    .oldest_vec(oldest_vec),
    .pass_vec(pass_vec),
    .fence_vec(fence_vec),
    .issue_vec(issue_vec),
    .issue_adv_vec(issue_adv_vec),
    .commit_vec(commit_vec),
    .aexe_force_vec(aexe_force_vec),
    .land_dst_dec(land_dst_dec),
    .relaxed_vec(relaxed_vec),
    .atomic_vec(atomic_vec),
    .stream_bus(stream_bus),
    .stream_err(stream_err),
    .m_err_set_valid(m_err_set_valid),
    .m_err_set_stream(m_err_set_stream),
    .m_retire_valid(m_retire_valid),
    .m_retire_err(m_retire_err),
    .class_allow(class_allow),
    .s_alloc_class(s_alloc_class),
    .acq_req_vec(acq_req_vec),
    .acq_pick_valid(acq_pick_valid),
    .acq_pick_ready(acq_pick_ready),
    .acq_pick_idx(acq_pick_idx),
    .m_copy_ready(m_copy_ready),
    .m_aexe_valid(m_aexe_valid),
    .m_aexe_idx(m_aexe_idx),
    .m_aexe_armed(m_aexe_armed),
    .succ_link_dec(succ_link_dec),
    .rlink_dec(rlink_dec),
    .s_poison_valid(s_poison_valid),
    .s_poison_idx(s_poison_idx),
    .insert_match_vec(insert_match_vec),
    .poison_found(poison_found)
);
