// Atomic commit checker

`include "tcb_defines.vh"

module tcb_atomic_commit_chk (
    input wire clk,
    input wire rst_n,

    // Write tracker entry state
    input wire atomic_reg,
    input wire open_op,
    input wire held,
    input wire landed_reg,
    input wire data_done_reg,
    input wire oldest,
    input wire oldest_q_reg,
    input wire commit_base,
    input wire commit_base_atomic,
    input wire aexe_grant,
    input wire aexe_ok,
    input wire stream_err_reg,
    input wire snp_hit,
    input wire snp_give_up
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Oldest atomic of its stream with its line and its data
  wire commit_ready = atomic_reg && open_op && held && landed_reg && data_done_reg && oldest &&
      !stream_err_reg;

  // A snoop never takes such an atomic's line. It finds the atomic committed
  // in its decide cycle, like any oldest write, and takes the line with data.
  a_oldest_atomic_kept :
  assert property (commit_ready && snp_hit |-> !snp_give_up);

  // A granted atomic commits on the registered oldest flag exactly when it
  // would on the current one
  a_atomic_commit_registered :
  assert property (atomic_reg && aexe_ok |-> commit_base_atomic == commit_base);

  c_oldest_atomic_snooped :
  cover property (commit_ready && snp_hit);

  // Grant to an open atomic that cannot commit. Only a stream error set in the cycle of the
  // grant request leads here, and the atomic then fails at its commit point.
  c_granted_atomic_blocked :
  cover property (atomic_reg && open_op && aexe_grant && !commit_base_atomic);

endmodule

bind tcb_wr_entry tcb_atomic_commit_chk u_tcb_atomic_commit_chk (.*);
