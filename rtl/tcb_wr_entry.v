// Write tracker entry

`include "tcb_defines.vh"

module tcb_wr_entry #(
    parameter NUM_WT = 128,
    parameter NUM_STREAMS = 64,
    parameter BURST_ENTRIES = NUM_WT
) (
    input wire clk,
    input wire rst_n,

    // Allocation
    input wire                             alloc,
    input wire [        `TCB_STREAM_W-1:0] alloc_stream,
    input wire [         `TCB_CLASS_W-1:0] alloc_class,
    input wire                             alloc_relaxed,
    input wire                             alloc_nosnoop,
    input wire                             alloc_atomic,
    input wire [          `TCB_OPND_W-1:0] alloc_opnd,
    input wire [        `TCB_AXI_ID_W-1:0] alloc_id,
    input wire [$clog2(BURST_ENTRIES)-1:0] alloc_tag,
    input wire [     `TCB_LINE_ADDR_W-1:0] alloc_addr,

    // Line data complete
    input wire                   wdone,
    input wire [`TCB_MASK_W-1:0] wdone_mask,

    // Own link result
    input wire                      link,
    input wire                      link_head,
    input wire                      link_pred_read,
    input wire [$clog2(NUM_WT)-1:0] link_pred_idx,

    // Successor link results, {read, index} of the successor
    input wire                        succ_link,
    input wire [$clog2(NUM_WT)+1-1:0] succ_link_entry,
    input wire                        succ_wait_link,

    // Chain removal of any entry
    input wire                      leave_valid,
    input wire [$clog2(NUM_WT)-1:0] leave_idx,

    // Chain and ring position, and an insert to this line whose link may still name this entry
    input wire head,
    input wire insert_match,
    input wire oldest,
    input wire issue,
    input wire fence,

    // Control
    input wire [  NUM_STREAMS-1:0] stream_err,
    input wire [  NUM_STREAMS-1:0] ordered_mode,
    input wire [`TCB_WINDOW_W-1:0] tick,
    input wire [`TCB_WINDOW_W-1:0] window_deadline,
    input wire                     window_cut,

    // Port grants
    input wire acq_fire,
    input wire rel_fire,
    input wire leave_fire,
    input wire report_fire,
    input wire poison_fire,

    // Fabric events
    input wire grant,
    input wire wb_ack,
    input wire ns_comp,
    input wire error,
    input wire dat,
    input wire dat_err,
    input wire tmo,
    input wire fill_done,

    // Inheritance copy
    input wire copy_src_busy,
    input wire copy_dst_busy,
    input wire land_src,
    input wire land_dst,
    input wire land_snooped,

    // Atomic execution
    input wire aexe_grant,
    input wire aexe_slot_free,
    input wire aexe_hold_off,
    input wire aexe_done,

    // Snoop decide and chain failure
    input wire snp_hit,
    input wire poison,

    // State
    output wire                             valid,
    output wire                             stays,
    output wire [        `TCB_STREAM_W-1:0] stream,
    output wire [         `TCB_CLASS_W-1:0] qos_class,
    output wire                             latency,
    output wire                             relaxed,
    output wire                             atomic,
    output wire [          `TCB_OPND_W-1:0] opnd,
    output wire                             inherit_never,
    output wire [        `TCB_AXI_ID_W-1:0] id,
    output wire [$clog2(BURST_ENTRIES)-1:0] tag,
    output wire [     `TCB_LINE_ADDR_W-1:0] addr,
    output wire [          `TCB_MASK_W-1:0] mask,
    output wire [      `TCB_ERR_TYPE_W-1:0] err_type,
    output wire [       $clog2(NUM_WT)-1:0] pred_idx,
    output wire [     $clog2(NUM_WT)+1-1:0] succ_entry,
    output wire                             chain_failed,

    // Requests
    output wire                     commit,
    output wire                     aexe,
    output wire                     aexe_force,
    output wire                     aexe_want,
    output wire                     pass,
    output wire                     acq_req,
    output wire                     acq_claim,
    output wire                     issue_pass,
    output wire                     rel_req,
    output wire [`TCB_REL_OP_W-1:0] rel_op,
    output wire                     retire_req,
    output wire                     retire_err,
    output wire                     log_req,
    output wire                     err_set_req,
    output wire                     report_req,
    output wire                     leave_req,
    output wire                     copy_want,
    output wire                     copy_src_ok,
    output wire                     poison_req,
    output wire                     snp_data,
    output wire                     loss,
    output wire                     holds
);

  localparam IDX_W = $clog2(NUM_WT);
  localparam ENTRY_W = IDX_W + 1;
  localparam TAG_W = $clog2(BURST_ENTRIES);
  localparam MASK_W = `TCB_MASK_W;
  localparam WINDOW_W = `TCB_WINDOW_W;
  localparam ERR_W = `TCB_ERR_TYPE_W;
  localparam SEL_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam COL_W = SEL_W / 2;
  localparam ROW_W = SEL_W - COL_W;
  localparam COLS = 1 << COL_W;
  localparam ROWS = 1 << ROW_W;

  // Line ownership
  localparam [1:0] OWN_NONE = 2'd0;
  localparam [1:0] OWN_REQ = 2'd1;
  localparam [1:0] OWN_HELD = 2'd2;

  // Attributes, written at allocation
  reg [`TCB_STREAM_W-1:0] stream_reg;
  reg [`TCB_STREAM_W-1:0] stream_next;
  reg [`TCB_CLASS_W-1:0] class_reg;
  reg [`TCB_CLASS_W-1:0] class_next;
  reg [`TCB_OPND_W-1:0] opnd_reg;
  reg [`TCB_OPND_W-1:0] opnd_next;
  reg relaxed_reg;
  reg relaxed_next;
  reg nosnoop_reg;
  reg nosnoop_next;
  reg atomic_reg;
  reg atomic_next;
  reg [`TCB_AXI_ID_W-1:0] id_reg;
  reg [`TCB_AXI_ID_W-1:0] id_next;
  reg [TAG_W-1:0] tag_reg;
  reg [TAG_W-1:0] tag_next;
  reg [`TCB_LINE_ADDR_W-1:0] addr_reg;
  reg [`TCB_LINE_ADDR_W-1:0] addr_next;
  reg [MASK_W-1:0] mask_reg;
  reg [MASK_W-1:0] mask_next;
  reg [IDX_W-1:0] pred_idx_reg;
  reg [IDX_W-1:0] pred_idx_next;
  reg [ENTRY_W-1:0] succ_entry_reg;
  reg [ENTRY_W-1:0] succ_entry_next;
  reg [ERR_W-1:0] err_type_reg;
  reg [ERR_W-1:0] err_type_next;

  // Control state
  reg valid_reg;
  reg valid_next;
  reg data_done_reg;
  reg data_done_next;
  reg linked_reg;
  reg linked_next;
  reg pred_write_reg;
  reg pred_write_next;
  reg [1:0] own_reg;
  reg [1:0] own_next;
  reg landed_reg;
  reg landed_next;
  reg fill_pending_reg;
  reg fill_pending_next;
  reg committed_reg;
  reg committed_next;
  reg failed_reg;
  reg failed_next;
  reg err_own_reg;
  reg err_own_next;
  reg poisoned_reg;
  reg poisoned_next;
  reg retired_reg;
  reg retired_next;
  reg report_reg;
  reg report_next;
  reg fenced_reg;
  reg fenced_next;
  reg left_reg;
  reg left_next;
  reg wb_pending_reg;
  reg wb_pending_next;
  reg ns_pending_reg;
  reg ns_pending_next;
  reg quarantined_reg;
  reg quarantined_next;
  reg timed_out_reg;
  reg timed_out_next;
  reg reacquire_reg;
  reg reacquire_next;
  reg succ_valid_reg;
  reg succ_valid_next;
  reg succ_wait_reg;
  reg succ_wait_next;
  reg poison_sent_reg;
  reg poison_sent_next;
  reg aexe_pending_reg;
  reg aexe_pending_next;
  reg [WINDOW_W-1:0] deadline_reg;
  reg [WINDOW_W-1:0] deadline_next;
  reg expired_reg;
  reg expired_next;
  reg stream_err_reg;
  reg ordered_reg;
  reg head_q_reg;
  reg oldest_q_reg;

  // Select the stream's error and ordered bits. Both vectors share one row and one column
  // decode of the stream, which costs about half as much as two 64:1 multiplexers.
  wire [SEL_W-1:0] stream_sel = stream_reg[SEL_W-1:0];
  wire [ROWS-1:0] row_dec = {{(ROWS - 1) {1'b0}}, 1'b1} << stream_sel[SEL_W-1:COL_W];
  wire [COLS-1:0] col_dec = {{(COLS - 1) {1'b0}}, 1'b1} << stream_sel[COL_W-1:0];
  wire [ROWS*COLS-1:0] stream_err_full = stream_err;
  wire [ROWS*COLS-1:0] ordered_full = ordered_mode;
  reg [ROWS-1:0] err_row_hit;
  reg [ROWS-1:0] ordered_row_hit;
  integer r;
  always @(*) begin
    for (r = 0; r < ROWS; r = r + 1) begin
      err_row_hit[r] = row_dec[r] & |(col_dec & stream_err_full[r*COLS+:COLS]);
      ordered_row_hit[r] = row_dec[r] & |(col_dec & ordered_full[r*COLS+:COLS]);
    end
  end
  wire stream_err_bit = |err_row_hit;
  wire ordered_bit = |ordered_row_hit;

  // Common terms
  wire held = own_reg == OWN_HELD;
  wire relaxed_eff = relaxed_reg & ~atomic_reg;
  wire open_op = valid_reg & ~committed_reg & ~failed_reg;
  wire at_commit_point = data_done_reg & (relaxed_eff | oldest);
  wire line_idle = (own_reg == OWN_NONE) & ~wb_pending_reg & ~ns_pending_reg & ~quarantined_reg;
  // The window ends when the shared cycle count reaches the deadline set at the commit
  wire window_hit = tick == deadline_reg;
  wire window_done = expired_reg | window_hit | window_cut | succ_wait_reg;

  // Commit, or fail at the commit point of a stream in error. An atomic commits only with
  // the execution grant and a free copy slot, because its execution read goes out in this cycle.
  wire commit_hold = open_op & ~nosnoop_reg & held & landed_reg & ~stream_err_reg;
  wire commit_base = commit_hold & at_commit_point;
  wire aexe_ok = ~atomic_reg | (aexe_grant & aexe_slot_free & ~aexe_hold_off);

  // A granted atomic takes the oldest flag of the cycle before. Its grant was asked for with
  // the flag up, and the flag stays up until the entry passes, so the commit is the same and
  // the ordering engine stays off the path from the commit to the line buffer's read.
  wire commit_base_atomic = commit_hold & data_done_reg & oldest_q_reg;
  wire commit_now = atomic_reg ? commit_base_atomic & aexe_ok : commit_base;
  wire fail_now = open_op & ~ns_pending_reg & ~copy_dst_busy & data_done_reg & oldest &
      stream_err_reg;

  // An atomic at its commit point without the grant counts as committed for a snoop, so the
  // oldest write never gives its line up. A snoop that decides on it commits it, and its
  // execution goes out in the next cycle with the snoop's read of the slot.
  wire aexe_snooped = atomic_reg & commit_base & ~aexe_ok;
  wire aexe_force_now = snp_hit & aexe_snooped;
  wire committed_eff = committed_reg | commit_now | aexe_snooped;

  assign commit = commit_now | aexe_force_now;
  assign aexe = commit_now & atomic_reg;
  assign aexe_force = aexe_force_now;
  assign pass = valid_reg & (committed_reg | commit_now | (failed_reg & retired_reg));

  // Requests to the pickers use the chain and ring flags of the previous cycle, so every
  // picker starts from flops. The flags only rise late, and the state they drop with is
  // current, so a stale flag delays a request by a cycle and never makes a wrong one.
  wire at_commit_point_q = data_done_reg & (relaxed_eff | oldest_q_reg);

  // The issue head admits a linked entry into the acquire set once its data is complete,
  // so the issue pointer moves one entry per cycle without waiting for the acquire picker
  assign issue_pass = issue & valid_reg & linked_reg & (failed_reg | data_done_reg);

  // Acquire from the acquire set, as head
  wire acq_ready = open_op & linked_reg & data_done_reg & head_q_reg & ~nosnoop_reg &
      (own_reg == OWN_NONE) & ~fill_pending_reg & ~copy_dst_busy & (~ordered_reg | oldest_q_reg);
  assign acq_req = acq_ready & reacquire_reg;
  assign acq_claim = (&mask_reg) & ~atomic_reg;

  // Ask for the execution grant from flops
  assign aexe_want = open_op & atomic_reg & held & landed_reg & data_done_reg & oldest_q_reg &
      ~stream_err_reg;

  // Inheritance: destination side and source side
  assign copy_want = open_op & linked_reg & pred_write_reg & ~head_q_reg & ~nosnoop_reg &
      ~atomic_reg & (own_reg == OWN_NONE) & ~stream_err_reg & at_commit_point_q &
      ~copy_dst_busy & ~fill_pending_reg;
  assign copy_src_ok = valid_reg & committed_reg & held & ~wb_pending_reg & ~copy_src_busy &
      ~quarantined_reg & ~aexe_pending_reg;

  // Releases: WriteBack, CleanEvict, WriteNoSnoop
  wire wb_want = valid_reg & committed_reg & held & ~wb_pending_reg & ~copy_src_busy &
      ~aexe_pending_reg & window_done;
  wire ce_want = valid_reg & failed_reg & held & ~quarantined_reg;
  wire wns_want = open_op & linked_reg & head_q_reg & nosnoop_reg & ~ns_pending_reg &
      ~stream_err_reg & at_commit_point_q;
  assign rel_req = wb_want | ce_want | wns_want;
  assign rel_op = wns_want ? `TCB_REL_WRITE_NO_SNOOP :
      (ce_want ? `TCB_REL_CLEAN_EVICT : `TCB_REL_WRITE_BACK);

  // Retirement and error reports
  assign retire_req = valid_reg & ~retired_reg &
      (committed_reg | (failed_reg & data_done_reg & oldest));
  assign retire_err = failed_reg;
  assign log_req = (retire_req & failed_reg & err_own_reg) | report_reg;
  // A late report sets the stream error only for a WriteBack timeout. A failed op whose request
  // times out after its retirement has already answered SLVERR, and software may have cleared
  // the error state since, so its report is only logged.
  assign err_set_req = (retire_req & failed_reg & (err_own_reg | poisoned_reg)) |
      (report_reg & ~failed_reg);
  assign report_req = retire_req | report_reg;

  // Chain failure behind a quarantined head, to a write or a read successor. An op that
  // links behind it after the late answer but before it leaves fails as well.
  wire chain_fail = timed_out_reg | poisoned_reg;
  wire poison_due = chain_fail & succ_valid_reg & ~poison_sent_reg;
  assign poison_req = valid_reg & poison_due & ~left_reg;

  // A chain-failed tail waits for the links of recent inserts to its line, because a link
  // that names it in its pick or leave cycle would come too late for the failure to be sent
  wire link_wait = chain_fail & ~succ_valid_reg & insert_match;

  // Leave the chain only after the successor has been told of the failure, so it never
  // becomes head and acquires before the poison reaches it
  assign leave_req = valid_reg & linked_reg & head & ~left_reg & (committed_reg | failed_reg) &
      line_idle & ~copy_src_busy & ~copy_dst_busy & ~poison_due & ~link_wait;

  // Snoop answer, after a commit of this cycle
  wire snp_take = snp_hit & held & committed_eff & ~wb_pending_reg;
  wire snp_give_up = snp_hit & held & ~committed_eff & ~wb_pending_reg;
  assign snp_data = valid_reg & ((held & committed_eff) | wb_pending_reg);
  assign loss = snp_give_up & ~failed_reg;

  // Free once the line is let go and the ring entry is passed
  wire free_now = valid_reg & left_reg & retired_reg & fenced_reg & line_idle & data_done_reg &
      ~fill_pending_reg & ~copy_src_busy & ~copy_dst_busy & ~report_reg & ~aexe_pending_reg;

  // Next state
  always @(*) begin
    stream_next = stream_reg;
    class_next = class_reg;
    opnd_next = opnd_reg;
    relaxed_next = relaxed_reg;
    nosnoop_next = nosnoop_reg;
    atomic_next = atomic_reg;
    id_next = id_reg;
    tag_next = tag_reg;
    addr_next = addr_reg;
    mask_next = mask_reg;
    pred_idx_next = pred_idx_reg;
    succ_entry_next = succ_entry_reg;
    err_type_next = err_type_reg;
    valid_next = valid_reg;
    data_done_next = data_done_reg;
    linked_next = linked_reg;
    pred_write_next = pred_write_reg;
    own_next = own_reg;
    landed_next = landed_reg;
    fill_pending_next = fill_pending_reg;
    committed_next = committed_reg;
    failed_next = failed_reg;
    err_own_next = err_own_reg;
    poisoned_next = poisoned_reg;
    retired_next = retired_reg;
    report_next = report_reg;
    fenced_next = fenced_reg;
    left_next = left_reg;
    wb_pending_next = wb_pending_reg;
    ns_pending_next = ns_pending_reg;
    quarantined_next = quarantined_reg;
    timed_out_next = timed_out_reg;
    reacquire_next = reacquire_reg;
    succ_valid_next = succ_valid_reg;
    succ_wait_next = succ_wait_reg;
    poison_sent_next = poison_sent_reg;
    aexe_pending_next = aexe_pending_reg;
    deadline_next = deadline_reg;
    expired_next = expired_reg | (committed_reg & window_hit);

    if (alloc) begin
      stream_next = alloc_stream;
      class_next = alloc_class;
      opnd_next = alloc_opnd;
      relaxed_next = alloc_relaxed;
      nosnoop_next = alloc_nosnoop;
      atomic_next = alloc_atomic;
      id_next = alloc_id;
      tag_next = alloc_tag;
      addr_next = alloc_addr;
      err_type_next = `TCB_ERR_NONE;
      valid_next = 1'b1;
      data_done_next = 1'b0;
      linked_next = 1'b0;
      pred_write_next = 1'b0;
      own_next = OWN_NONE;
      landed_next = 1'b0;
      fill_pending_next = 1'b0;
      committed_next = 1'b0;
      failed_next = 1'b0;
      err_own_next = 1'b0;
      poisoned_next = 1'b0;
      retired_next = 1'b0;
      report_next = 1'b0;
      fenced_next = 1'b0;
      left_next = 1'b0;
      wb_pending_next = 1'b0;
      ns_pending_next = 1'b0;
      quarantined_next = 1'b0;
      timed_out_next = 1'b0;
      reacquire_next = 1'b0;
      succ_valid_next = 1'b0;
      succ_wait_next = 1'b0;
      poison_sent_next = 1'b0;
      aexe_pending_next = 1'b0;
      expired_next = 1'b0;
    end else if (valid_reg) begin
      // Record data and links
      if (wdone) begin
        data_done_next = 1'b1;
        mask_next = wdone_mask;
      end
      if (link) begin
        linked_next = 1'b1;
        pred_write_next = ~link_head & ~link_pred_read;
        pred_idx_next = link_pred_idx;
      end
      // Match a leave against the predecessor that this cycle's link writes. The field is
      // stale until the link, with its start value or 0 from the last occupant's head link.
      if (leave_valid & (leave_idx == pred_idx_next)) begin
        pred_write_next = 1'b0;
      end
      if (succ_link & ~left_reg) begin
        succ_valid_next = 1'b1;
        succ_entry_next = succ_link_entry;
      end
      if (succ_wait_link) begin
        succ_wait_next = 1'b1;
      end

      // Ring events
      if (fence) begin
        fenced_next = 1'b1;
      end
      if (issue_pass & ~failed_reg & ~nosnoop_reg & ~committed_reg) begin
        reacquire_next = 1'b1;
      end

      // Commit, or fail at the commit point
      if (commit_now | aexe_force_now) begin
        committed_next = 1'b1;
        deadline_next  = window_deadline;
        expired_next   = 1'b0;
      end
      if (fail_now) begin
        failed_next = 1'b1;
      end

      // Track the atomic result until it lands
      if (aexe | aexe_force_now) begin
        aexe_pending_next = 1'b1;
      end
      if (aexe_done) begin
        aexe_pending_next = 1'b0;
      end

      // Acquire accepted
      if (acq_fire) begin
        own_next = OWN_REQ;
        reacquire_next = 1'b0;
      end

      // Snoop, after the commit
      if (snp_take & ~(rel_fire & wb_want)) begin
        own_next = OWN_NONE;
      end
      if (snp_give_up) begin
        own_next = OWN_NONE;
        landed_next = 1'b0;
        if (~failed_reg) begin
          reacquire_next = 1'b1;
        end
      end

      // Responses and data, after the snoop
      if (grant & (own_reg == OWN_REQ)) begin
        own_next = OWN_HELD;
        landed_next = 1'b1;
        quarantined_next = 1'b0;
      end
      if (dat) begin
        fill_pending_next = 1'b1;
        if (own_reg == OWN_REQ) begin
          own_next = dat_err ? OWN_NONE : OWN_HELD;
          landed_next = 1'b0;
          quarantined_next = 1'b0;
        end
        if (dat_err & ~failed_reg & ~committed_reg) begin
          failed_next   = 1'b1;
          err_own_next  = 1'b1;
          err_type_next = `TCB_ERR_DATA;
        end
      end
      if (fill_done) begin
        fill_pending_next = 1'b0;
        if (held & ~snp_give_up) begin
          landed_next = 1'b1;
        end
      end
      if (error) begin
        quarantined_next = 1'b0;
        if (own_reg == OWN_REQ) begin
          own_next = OWN_NONE;
        end
        ns_pending_next = 1'b0;
        if (wb_pending_reg) begin
          wb_pending_next = 1'b0;
          own_next = OWN_NONE;
        end
        if (~failed_reg & ~committed_reg) begin
          failed_next   = 1'b1;
          err_own_next  = 1'b1;
          err_type_next = `TCB_ERR_FABRIC;
        end
      end
      if (wb_ack) begin
        wb_pending_next = 1'b0;
        own_next = OWN_NONE;
        quarantined_next = 1'b0;
      end
      if (ns_comp) begin
        ns_pending_next  = 1'b0;
        quarantined_next = 1'b0;
        if (~failed_reg) begin
          committed_next = 1'b1;
        end
      end

      // Retirement and report taken
      if (report_fire) begin
        if (retire_req) begin
          retired_next = 1'b1;
        end
        report_next = 1'b0;
      end

      // Timeout: quarantine until the late answer
      if (tmo) begin
        quarantined_next = 1'b1;
        timed_out_next   = 1'b1;
        if (wb_pending_reg | retired_reg | (report_fire & retire_req)) begin
          report_next   = 1'b1;
          err_type_next = `TCB_ERR_TIMEOUT;
        end else begin
          failed_next   = 1'b1;
          err_own_next  = 1'b1;
          err_type_next = `TCB_ERR_TIMEOUT;
        end
      end

      // Release accepted
      if (rel_fire) begin
        if (wns_want) begin
          ns_pending_next = 1'b1;
        end else if (ce_want) begin
          own_next = OWN_NONE;
        end else begin
          wb_pending_next = 1'b1;
        end
      end

      // Inheritance landing
      if (land_src) begin
        own_next = OWN_NONE;
      end
      if (land_dst) begin
        own_next = land_snooped ? OWN_NONE : OWN_HELD;
        landed_next = 1'b1;
        committed_next = 1'b1;
        deadline_next = window_deadline;
        expired_next = 1'b0;
        reacquire_next = 1'b0;
      end

      // Chain failure
      if (poison & ~committed_reg & ~committed_next) begin
        poisoned_next = 1'b1;
        failed_next   = 1'b1;
      end
      if (poison_fire) begin
        poison_sent_next = 1'b1;
      end

      // Ports
      if (leave_fire) begin
        left_next = 1'b1;
      end
      if (free_now) begin
        valid_next = 1'b0;
      end
    end
  end

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      data_done_reg <= 1'b0;
      linked_reg <= 1'b0;
      pred_write_reg <= 1'b0;
      own_reg <= OWN_NONE;
      landed_reg <= 1'b0;
      fill_pending_reg <= 1'b0;
      committed_reg <= 1'b0;
      failed_reg <= 1'b0;
      err_own_reg <= 1'b0;
      poisoned_reg <= 1'b0;
      retired_reg <= 1'b0;
      report_reg <= 1'b0;
      fenced_reg <= 1'b0;
      left_reg <= 1'b0;
      wb_pending_reg <= 1'b0;
      ns_pending_reg <= 1'b0;
      quarantined_reg <= 1'b0;
      timed_out_reg <= 1'b0;
      reacquire_reg <= 1'b0;
      succ_valid_reg <= 1'b0;
      succ_wait_reg <= 1'b0;
      poison_sent_reg <= 1'b0;
      aexe_pending_reg <= 1'b0;
      expired_reg <= 1'b0;
      stream_err_reg <= 1'b0;
      ordered_reg <= 1'b0;
      head_q_reg <= 1'b0;
      oldest_q_reg <= 1'b0;
    end else begin
      valid_reg <= valid_next;
      data_done_reg <= data_done_next;
      linked_reg <= linked_next;
      pred_write_reg <= pred_write_next;
      own_reg <= own_next;
      landed_reg <= landed_next;
      fill_pending_reg <= fill_pending_next;
      committed_reg <= committed_next;
      failed_reg <= failed_next;
      err_own_reg <= err_own_next;
      poisoned_reg <= poisoned_next;
      retired_reg <= retired_next;
      report_reg <= report_next;
      fenced_reg <= fenced_next;
      left_reg <= left_next;
      wb_pending_reg <= wb_pending_next;
      ns_pending_reg <= ns_pending_next;
      quarantined_reg <= quarantined_next;
      timed_out_reg <= timed_out_next;
      reacquire_reg <= reacquire_next;
      succ_valid_reg <= succ_valid_next;
      succ_wait_reg <= succ_wait_next;
      poison_sent_reg <= poison_sent_next;
      aexe_pending_reg <= aexe_pending_next;
      expired_reg <= expired_next;
      stream_err_reg <= stream_err_bit;
      ordered_reg <= ordered_bit;
      head_q_reg <= head;
      oldest_q_reg <= oldest;
    end
  end

  // Attribute registers
  always @(posedge clk) begin
    stream_reg <= stream_next;
    class_reg <= class_next;
    opnd_reg <= opnd_next;
    relaxed_reg <= relaxed_next;
    nosnoop_reg <= nosnoop_next;
    atomic_reg <= atomic_next;
    id_reg <= id_next;
    tag_reg <= tag_next;
    addr_reg <= addr_next;
    mask_reg <= mask_next;
    pred_idx_reg <= pred_idx_next;
    succ_entry_reg <= succ_entry_next;
    err_type_reg <= err_type_next;
    deadline_reg <= deadline_next;
  end

  assign valid = valid_reg;
  assign stays = valid_reg & ~free_now;
  assign stream = stream_reg;
  assign qos_class = class_reg;
  assign latency = class_reg == `TCB_CLASS_LATENCY;
  assign relaxed = relaxed_eff;
  assign atomic = atomic_reg;
  assign opnd = opnd_reg;
  assign inherit_never = nosnoop_reg | atomic_reg;
  assign id = id_reg;
  assign tag = tag_reg;
  assign addr = addr_reg;
  assign mask = mask_reg;
  assign err_type = err_type_reg;
  assign pred_idx = pred_idx_reg;
  assign succ_entry = succ_entry_reg;
  assign chain_failed = chain_fail;
  assign holds = valid_reg & ((own_reg != OWN_NONE) | wb_pending_reg | ns_pending_reg);

endmodule
