// Write tracker entry checker

module tcb_wr_entry_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       valid_reg,
    input logic       alloc,
    input logic       oldest,
    input logic       head,
    input logic       pass,
    input logic       commit_now,
    input logic       fail_now,
    input logic       committed_reg,
    input logic       failed_reg,
    input logic       retired_reg,
    input logic       fenced_reg,
    input logic       left_reg,
    input logic [1:0] own_reg,
    input logic       wb_pending_reg,
    input logic       ns_pending_reg,
    input logic       quarantined_reg,
    input logic       fill_pending_reg,
    input logic       free_now,
    input logic       report_fire,
    input logic       retire_req,
    input logic       acq_fire,
    input logic       rel_fire,
    input logic       leave_fire,
    input logic       grant,
    input logic       dat,
    input logic       wb_ack,
    input logic       ns_comp,
    input logic       error,
    input logic       tmo,
    input logic       land_dst,
    input logic       land_src,
    input logic       aexe,
    input logic       aexe_done,
    input logic       aexe_pending_reg,
    input logic       atomic_reg,
    input logic       copy_src_ok,
    input logic       poison,
    input logic       poison_req,
    input logic       leave_req,
    input logic       timed_out_reg,
    input logic       poisoned_reg,
    input logic       succ_valid_reg,
    input logic       poison_sent_reg,
    input logic       succ_link
);

  localparam logic [1:0] OWN_NONE = 2'd0;
  localparam logic [1:0] OWN_REQ = 2'd1;
  localparam logic [1:0] OWN_HELD = 2'd2;

  // A committed tracker is never oldest-blocked
  a_commit_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_reg && oldest && (committed_reg || commit_now) |-> pass);

  // Pass stays low for a new allocation
  a_alloc_no_pass :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |=> !pass);

  // Commit and failure exclude each other
  a_commit_or_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((committed_reg || commit_now || land_dst) && (failed_reg || fail_now)));

  // Retire exactly once, before the free
  a_retire_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_fire && retire_req |-> valid_reg && !retired_reg);

  // Free only when released, retired, fenced and out of the chain
  a_free_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_now |-> retired_reg && fenced_reg && left_reg && own_reg == OWN_NONE &&
      !wb_pending_reg && !ns_pending_reg && !quarantined_reg && !fill_pending_reg);

  // One request of its own at a time
  a_acq_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_fire |-> valid_reg && head && own_reg == OWN_NONE && !wb_pending_reg &&
      !ns_pending_reg && !quarantined_reg);

  a_rel_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_fire |-> valid_reg && own_reg != OWN_REQ && !wb_pending_reg && !ns_pending_reg);

  // Responses name an outstanding request
  a_grant_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant || dat |-> valid_reg && own_reg == OWN_REQ);

  a_wb_ack_expected :
  assert property (@(posedge clk) disable iff (!rst_n) wb_ack |-> valid_reg && wb_pending_reg);

  a_ns_comp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ns_comp |-> valid_reg && ns_pending_reg);

  a_error_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      error |-> valid_reg && (own_reg == OWN_REQ || ns_pending_reg || wb_pending_reg));

  // A timeout names an outstanding request
  a_tmo_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      tmo |-> valid_reg && (own_reg == OWN_REQ || ns_pending_reg || wb_pending_reg));

  // Leave only as head; a landing source holds a committed line
  a_leave_head :
  assert property (@(posedge clk) disable iff (!rst_n) leave_fire |-> valid_reg && head && !left_reg);

  a_land_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_src |-> committed_reg && own_reg == OWN_HELD && !wb_pending_reg);

  // Nothing reads the slot of an atomic before its result lands, and the slot stays allocated
  a_aexe_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) aexe_done |-> valid_reg && aexe_pending_reg);

  a_aexe_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      aexe |-> atomic_reg && !aexe_pending_reg && !committed_reg);

  a_aexe_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      aexe_pending_reg |-> !rel_fire && !copy_src_ok && !land_src && !free_now);

  // Chain failure reaches only a write waiting behind the chain, and the failed head
  // tells its successor before it leaves
  a_poison_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      poison |-> valid_reg && own_reg == OWN_NONE && !committed_reg && !left_reg);

  a_poison_before_leave :
  assert property (@(posedge clk) disable iff (!rst_n) !(poison_req && leave_req));

  // A chain-failed head leaves only after its successor was sent the failure, and no
  // successor links behind it in its leave cycle
  a_leave_after_failure :
  assert property (@(posedge clk) disable iff (!rst_n)
      leave_fire && (timed_out_reg || poisoned_reg) |-> !succ_link &&
      (!succ_valid_reg || poison_sent_reg));

endmodule

bind tcb_wr_entry tcb_wr_entry_chk u_tcb_wr_entry_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid_reg(valid_reg),
    .alloc(alloc),
    .oldest(oldest),
    .head(head),
    .pass(pass),
    .commit_now(commit_now),
    .fail_now(fail_now),
    .committed_reg(committed_reg),
    .failed_reg(failed_reg),
    .retired_reg(retired_reg),
    .fenced_reg(fenced_reg),
    .left_reg(left_reg),
    .own_reg(own_reg),
    .wb_pending_reg(wb_pending_reg),
    .ns_pending_reg(ns_pending_reg),
    .quarantined_reg(quarantined_reg),
    .fill_pending_reg(fill_pending_reg),
    .free_now(free_now),
    .report_fire(report_fire),
    .retire_req(retire_req),
    .acq_fire(acq_fire),
    .rel_fire(rel_fire),
    .leave_fire(leave_fire),
    .grant(grant),
    .dat(dat),
    .wb_ack(wb_ack),
    .ns_comp(ns_comp),
    .error(error),
    .tmo(tmo),
    .land_dst(land_dst),
    .land_src(land_src),
    .aexe(aexe),
    .aexe_done(aexe_done),
    .aexe_pending_reg(aexe_pending_reg),
    .atomic_reg(atomic_reg),
    .copy_src_ok(copy_src_ok),
    .poison(poison),
    .poison_req(poison_req),
    .leave_req(leave_req),
    .timed_out_reg(timed_out_reg),
    .poisoned_reg(poisoned_reg),
    .succ_valid_reg(succ_valid_reg),
    .poison_sent_reg(poison_sent_reg),
    .succ_link(succ_link)
);
