// Read tracker entry checker

module tcb_rd_entry_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       valid_reg,
    input logic       alloc,
    input logic       head,
    input logic       nosnoop_reg,
    input logic       linked_reg,
    input logic       fence_wait_reg,
    input logic       fence_wait_next,
    input logic       fence_hit,
    input logic       data_valid_reg,
    input logic       lin_reg,
    input logic       lin_next,
    input logic       failed_reg,
    input logic       left_reg,
    input logic       done_reg,
    input logic       quarantined_reg,
    input logic       timed_out_reg,
    input logic       poisoned_reg,
    input logic       succ_valid_reg,
    input logic       poison_sent_reg,
    input logic       succ_link,
    input logic       replay,
    input logic       fill_pending_reg,
    input logic [1:0] own_reg,
    input logic       free_now,
    input logic       ret_ready,
    input logic       ret_err,
    input logic       acq_fire,
    input logic       rel_fire,
    input logic       leave_fire,
    input logic       dat,
    input logic       error,
    input logic       tmo,
    input logic       fill_done,
    input logic       poison,
    input logic       ret_done
);

  localparam logic [1:0] OWN_NONE = 2'd0;
  localparam logic [1:0] OWN_REQ = 2'd1;
  localparam logic [1:0] OWN_HELD = 2'd2;

  // A fence opens only at its event
  a_fence_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_reg && !alloc && fence_wait_reg && !fence_wait_next |-> fence_hit);

  // Linearized only with valid data and an open fence, and never undone
  a_lin_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_reg && !alloc && !lin_reg && lin_next |-> data_valid_reg && !failed_reg &&
      (!fence_wait_reg || fence_hit));

  // Good data counts as in the slot from the first cycle the line is held
  a_held_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_reg && own_reg == OWN_HELD && !failed_reg |-> data_valid_reg);

  // A snoop drops the data only while the fence is closed
  a_drop_fence_closed :
  assert property (@(posedge clk) disable iff (!rst_n) replay |-> fence_wait_reg && !fence_hit);

  a_lin_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_reg && lin_reg && !alloc |=> lin_reg || !valid_reg);

  // One acquire, as linked head with nothing outstanding and after the fence if non-snooped
  a_acq_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_fire |-> valid_reg && linked_reg && head && own_reg == OWN_NONE && !failed_reg &&
      !lin_reg && !fill_pending_reg && (!nosnoop_reg || !fence_wait_reg));

  a_rel_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_fire |-> valid_reg && own_reg == OWN_HELD && !nosnoop_reg && (lin_reg || failed_reg));

  // Answers name an outstanding acquire
  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat || error || tmo |-> valid_reg && own_reg == OWN_REQ);

  a_fill_expected :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> valid_reg && fill_pending_reg);

  // Chain failure reaches only entries that are waiting behind the chain
  a_poison_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      poison |-> valid_reg && own_reg == OWN_NONE && !lin_reg && !left_reg);

  // R sees a line op once, and its verdict does not change
  a_ret_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_ready && !ret_done |=> ret_ready && $stable(
      ret_err
  ));

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) ret_done |-> ret_ready && !done_reg);

  // Leave once, as head with no line held
  a_leave_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      leave_fire |-> valid_reg && head && !left_reg && own_reg == OWN_NONE && !quarantined_reg);

  // A chain-failed head leaves only after its successor was sent the failure, and no
  // successor links behind it in its leave cycle
  a_leave_after_failure :
  assert property (@(posedge clk) disable iff (!rst_n)
      leave_fire && (timed_out_reg || poisoned_reg) |-> !succ_link &&
      (!succ_valid_reg || poison_sent_reg));

  // Free only after the chain exit and the last R beat
  a_free_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_now |-> left_reg && (done_reg || ret_done) && own_reg == OWN_NONE && !fill_pending_reg &&
      !quarantined_reg);

  // Leave reset with no line state, until the first allocation
  logic unused_since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) unused_since_reset <= 1'b1;
    else if (alloc) unused_since_reset <= 1'b0;
  end

  a_reset_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      unused_since_reset && !alloc |-> !valid_reg && !data_valid_reg && !lin_reg &&
      !fill_pending_reg && own_reg == OWN_NONE);

endmodule

bind tcb_rd_entry tcb_rd_entry_chk u_tcb_rd_entry_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid_reg(valid_reg),
    .alloc(alloc),
    .head(head),
    .nosnoop_reg(nosnoop_reg),
    .linked_reg(linked_reg),
    .fence_wait_reg(fence_wait_reg),
    .fence_wait_next(fence_wait_next),
    .fence_hit(fence_hit),
    .data_valid_reg(data_valid_reg),
    .lin_reg(lin_reg),
    .lin_next(lin_next),
    .failed_reg(failed_reg),
    .left_reg(left_reg),
    .done_reg(done_reg),
    .quarantined_reg(quarantined_reg),
    .timed_out_reg(timed_out_reg),
    .poisoned_reg(poisoned_reg),
    .succ_valid_reg(succ_valid_reg),
    .poison_sent_reg(poison_sent_reg),
    .succ_link(succ_link),
    .replay(replay),
    .fill_pending_reg(fill_pending_reg),
    .own_reg(own_reg),
    .free_now(free_now),
    .ret_ready(ret_ready),
    .ret_err(ret_err),
    .acq_fire(acq_fire),
    .rel_fire(rel_fire),
    .leave_fire(leave_fire),
    .dat(dat),
    .error(error),
    .tmo(tmo),
    .fill_done(fill_done),
    .poison(poison),
    .ret_done(ret_done)
);
