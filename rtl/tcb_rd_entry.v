// Read tracker entry

`include "tcb_defines.vh"

module tcb_rd_entry #(
    parameter NUM_RT = 128,
    parameter NUM_WT = 128
) (
    input wire clk,
    input wire rst_n,

    // Allocation
    input wire                        alloc,
    input wire [   `TCB_STREAM_W-1:0] alloc_stream,
    input wire [    `TCB_CLASS_W-1:0] alloc_class,
    input wire                        alloc_nosnoop,
    input wire [   `TCB_AXI_ID_W-1:0] alloc_id,
    input wire                        alloc_last,
    input wire [  `TCB_AXI_LEN_W-1:0] alloc_beats,
    input wire [`TCB_LINE_ADDR_W-1:0] alloc_addr,
    input wire                        alloc_fenced,
    input wire [  $clog2(NUM_WT)-1:0] alloc_fence_idx,

    // Next line op of the burst
    input wire                      next_set,
    input wire [$clog2(NUM_RT)-1:0] next_set_idx,

    // Own link result, and a successor linking behind this entry
    input wire                        link,
    input wire                        succ_link,
    input wire [$clog2(NUM_WT)+1-1:0] succ_link_entry,

    // Chain and ring position, and an insert to this line whose link may still name this entry
    input wire              head,
    input wire [NUM_WT-1:0] fence_vec,
    input wire              insert_match,

    // Port grants
    input wire acq_fire,
    input wire rel_fire,
    input wire leave_fire,
    input wire report_fire,
    input wire poison_fire,

    // Fabric events
    input wire error,
    input wire dat,
    input wire dat_err,
    input wire tmo,
    input wire fill_done,

    // Snoop decide, chain failure, last R beat
    input wire snp_hit,
    input wire poison,
    input wire ret_done,

    // State
    output wire                        valid,
    output wire                        busy_next,
    output wire                        quarantine_next,
    output wire [   `TCB_STREAM_W-1:0] stream,
    output wire [    `TCB_CLASS_W-1:0] class_out,
    output wire                        nosnoop,
    output wire [   `TCB_AXI_ID_W-1:0] id,
    output wire [`TCB_LINE_ADDR_W-1:0] addr,
    output wire [  `TCB_AXI_LEN_W-1:0] beats,
    output wire                        last,
    output wire                        next_valid,
    output wire [  $clog2(NUM_RT)-1:0] next_idx,
    output wire [ `TCB_ERR_TYPE_W-1:0] err_type,
    output wire [$clog2(NUM_WT)+1-1:0] succ_entry,
    output wire                        holds,

    // Requests
    output wire acq_req,
    output wire rel_req,
    output wire leave_req,
    output wire log_req,
    output wire poison_req,
    output wire ret_ready,
    output wire ret_err,
    output wire replay
);

  localparam RT_IDX_W = $clog2(NUM_RT);
  localparam WT_IDX_W = $clog2(NUM_WT);
  localparam ENTRY_W = WT_IDX_W + 1;
  localparam ERR_W = `TCB_ERR_TYPE_W;

  // Line state toward the fabric
  localparam [1:0] OWN_NONE = 2'd0;
  localparam [1:0] OWN_REQ = 2'd1;
  localparam [1:0] OWN_HELD = 2'd2;

  // Attributes, written at allocation
  reg [`TCB_STREAM_W-1:0] stream_reg;
  reg [`TCB_STREAM_W-1:0] stream_next;
  reg [`TCB_CLASS_W-1:0] class_reg;
  reg [`TCB_CLASS_W-1:0] class_next;
  reg nosnoop_reg;
  reg nosnoop_next;
  reg [`TCB_AXI_ID_W-1:0] id_reg;
  reg [`TCB_AXI_ID_W-1:0] id_next;
  reg [`TCB_LINE_ADDR_W-1:0] addr_reg;
  reg [`TCB_LINE_ADDR_W-1:0] addr_next;
  reg [`TCB_AXI_LEN_W-1:0] beats_reg;
  reg [`TCB_AXI_LEN_W-1:0] beats_next;
  reg last_reg;
  reg last_next;
  reg [WT_IDX_W-1:0] fence_idx_reg;
  reg [WT_IDX_W-1:0] fence_idx_next;
  reg [RT_IDX_W-1:0] next_idx_reg;
  reg [RT_IDX_W-1:0] next_idx_next;
  reg [ENTRY_W-1:0] succ_entry_reg;
  reg [ENTRY_W-1:0] succ_entry_next;
  reg [ERR_W-1:0] err_type_reg;
  reg [ERR_W-1:0] err_type_next;

  // Control state
  reg valid_reg;
  reg valid_next;
  reg linked_reg;
  reg linked_next;
  reg fence_wait_reg;
  reg fence_wait_next;
  reg [1:0] own_reg;
  reg [1:0] own_next;
  reg fill_pending_reg;
  reg fill_pending_next;
  reg data_valid_reg;
  reg data_valid_next;
  reg lin_reg;
  reg lin_next;
  reg failed_reg;
  reg failed_next;
  reg log_pending_reg;
  reg log_pending_next;
  reg quarantined_reg;
  reg quarantined_next;
  reg timed_out_reg;
  reg timed_out_next;
  reg poisoned_reg;
  reg poisoned_next;
  reg left_reg;
  reg left_next;
  reg done_reg;
  reg done_next;
  reg next_valid_reg;
  reg next_valid_next;
  reg succ_valid_reg;
  reg succ_valid_next;
  reg poison_sent_reg;
  reg poison_sent_next;
  reg head_q_reg;

  // Fence opens at its event, also in the snoop decide of that cycle
  wire fence_hit = fence_wait_reg & fence_vec[fence_idx_reg];
  wire fence_open_now = ~fence_wait_reg | fence_hit;
  wire lin_now = lin_reg | (data_valid_reg & fence_open_now & ~failed_reg);

  // Drop and replay before the fence opens, else exit without CleanEvict
  wire held = own_reg == OWN_HELD;
  wire snp_drop = snp_hit & held & ~lin_now & ~failed_reg;
  wire snp_exit = snp_hit & held & (lin_now | failed_reg);

  // Outstanding answers
  wire line_idle = (own_reg == OWN_NONE) & ~fill_pending_reg & ~quarantined_reg;
  wire answer = error | dat;
  wire chain_fail = timed_out_reg | poisoned_reg;
  wire poison_due = chain_fail & succ_valid_reg & ~poison_sent_reg;

  // A chain-failed tail waits for the links of recent inserts to its line, because a link
  // that names it in its pick or leave cycle would come too late for the failure to be sent
  wire link_wait = chain_fail & ~succ_valid_reg & insert_match;

  // Acquire as head, after the fence for a non-snooped read
  assign acq_req = valid_reg & linked_reg & head_q_reg & ~failed_reg & ~left_reg &
      (own_reg == OWN_NONE) & ~fill_pending_reg & ~data_valid_reg & (~nosnoop_reg | ~fence_wait_reg);

  // CleanEvict once linearized, or for a line that arrived after a timeout
  assign rel_req = valid_reg & held & ~fill_pending_reg & ~quarantined_reg & (lin_reg | failed_reg);

  // Leave the chain with no line held and the successors told of a failure
  assign leave_req = valid_reg & linked_reg & head & ~left_reg & line_idle &
      (lin_reg | failed_reg) & ~poison_due & ~link_wait;

  assign log_req = valid_reg & log_pending_reg;
  assign poison_req = valid_reg & poison_due & ~left_reg;

  // Offer to R once linearized, or at once when failed
  assign ret_ready = valid_reg & (lin_reg | failed_reg) & ~done_reg;
  assign ret_err = failed_reg;
  assign replay = snp_drop;

  // Free after the chain exit and the last R beat. The done of the last beat
  // frees at once, because that beat has already left the slot and the next
  // op writes the slot only when its data comes back.
  wire free_now = valid_reg & left_reg & (done_reg | ret_done) & line_idle & ~log_pending_reg;

  // Next state
  always @(*) begin
    stream_next = stream_reg;
    class_next = class_reg;
    nosnoop_next = nosnoop_reg;
    id_next = id_reg;
    addr_next = addr_reg;
    beats_next = beats_reg;
    last_next = last_reg;
    fence_idx_next = fence_idx_reg;
    next_idx_next = next_idx_reg;
    succ_entry_next = succ_entry_reg;
    err_type_next = err_type_reg;
    valid_next = valid_reg;
    linked_next = linked_reg;
    fence_wait_next = fence_wait_reg;
    own_next = own_reg;
    fill_pending_next = fill_pending_reg;
    data_valid_next = data_valid_reg;
    lin_next = lin_reg;
    failed_next = failed_reg;
    log_pending_next = log_pending_reg;
    quarantined_next = quarantined_reg;
    timed_out_next = timed_out_reg;
    poisoned_next = poisoned_reg;
    left_next = left_reg;
    done_next = done_reg;
    next_valid_next = next_valid_reg;
    succ_valid_next = succ_valid_reg;
    poison_sent_next = poison_sent_reg;

    if (alloc) begin
      stream_next = alloc_stream;
      class_next = alloc_class;
      nosnoop_next = alloc_nosnoop;
      id_next = alloc_id;
      addr_next = alloc_addr;
      beats_next = alloc_beats;
      last_next = alloc_last;
      fence_idx_next = alloc_fence_idx;
      err_type_next = `TCB_ERR_NONE;
      valid_next = 1'b1;
      linked_next = 1'b0;
      fence_wait_next = alloc_fenced;
      own_next = OWN_NONE;
      fill_pending_next = 1'b0;
      data_valid_next = 1'b0;
      lin_next = 1'b0;
      failed_next = 1'b0;
      log_pending_next = 1'b0;
      quarantined_next = 1'b0;
      timed_out_next = 1'b0;
      poisoned_next = 1'b0;
      left_next = 1'b0;
      done_next = 1'b0;
      next_valid_next = 1'b0;
      succ_valid_next = 1'b0;
      poison_sent_next = 1'b0;
    end else if (valid_reg) begin
      // Record links
      if (link) begin
        linked_next = 1'b1;
      end
      if (succ_link & ~left_reg) begin
        succ_valid_next = 1'b1;
        succ_entry_next = succ_link_entry;
      end
      if (next_set) begin
        next_valid_next = 1'b1;
        next_idx_next   = next_set_idx;
      end

      // Fence and linearization
      if (fence_hit) begin
        fence_wait_next = 1'b0;
      end
      if (lin_now) begin
        lin_next = 1'b1;
      end

      // Acquire accepted
      if (acq_fire) begin
        own_next = OWN_REQ;
      end

      // Snoop, ahead of data of the same cycle
      if (snp_drop) begin
        own_next = OWN_NONE;
        data_valid_next = 1'b0;
      end
      if (snp_exit) begin
        own_next = OWN_NONE;
      end

      // Data and responses. The slot is written in the arrival cycle, so good data
      // counts from the next cycle, the one with fill done.
      if (dat & (own_reg == OWN_REQ)) begin
        fill_pending_next = 1'b1;
        quarantined_next = 1'b0;
        own_next = (dat_err | nosnoop_reg) ? OWN_NONE : OWN_HELD;
        data_valid_next = ~dat_err & ~failed_reg;
        if (dat_err & ~failed_reg) begin
          failed_next = 1'b1;
          log_pending_next = 1'b1;
          err_type_next = `TCB_ERR_DATA;
        end
      end
      if (fill_done) begin
        fill_pending_next = 1'b0;
      end
      if (error & (own_reg == OWN_REQ)) begin
        own_next = OWN_NONE;
        quarantined_next = 1'b0;
        if (~failed_reg) begin
          failed_next = 1'b1;
          log_pending_next = 1'b1;
          err_type_next = `TCB_ERR_FABRIC;
        end
      end

      // Fail at a timeout and keep the transaction until its late answer
      if (tmo & (own_reg == OWN_REQ) & ~answer & ~timed_out_reg) begin
        quarantined_next = 1'b1;
        timed_out_next   = 1'b1;
        if (~failed_reg) begin
          failed_next = 1'b1;
          log_pending_next = 1'b1;
          err_type_next = `TCB_ERR_TIMEOUT;
        end
      end

      // Chain failure behind a quarantined head
      if (poison & ~lin_reg) begin
        poisoned_next = 1'b1;
        failed_next   = 1'b1;
      end
      if (poison_fire) begin
        poison_sent_next = 1'b1;
      end

      // Ports
      if (rel_fire) begin
        own_next = OWN_NONE;
      end
      if (report_fire) begin
        log_pending_next = 1'b0;
      end
      if (leave_fire) begin
        left_next = 1'b1;
      end
      if (ret_done) begin
        done_next = 1'b1;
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
      linked_reg <= 1'b0;
      fence_wait_reg <= 1'b0;
      own_reg <= OWN_NONE;
      fill_pending_reg <= 1'b0;
      data_valid_reg <= 1'b0;
      lin_reg <= 1'b0;
      failed_reg <= 1'b0;
      log_pending_reg <= 1'b0;
      quarantined_reg <= 1'b0;
      timed_out_reg <= 1'b0;
      poisoned_reg <= 1'b0;
      left_reg <= 1'b0;
      done_reg <= 1'b0;
      next_valid_reg <= 1'b0;
      succ_valid_reg <= 1'b0;
      poison_sent_reg <= 1'b0;
      head_q_reg <= 1'b0;
    end else begin
      valid_reg <= valid_next;
      linked_reg <= linked_next;
      fence_wait_reg <= fence_wait_next;
      own_reg <= own_next;
      fill_pending_reg <= fill_pending_next;
      data_valid_reg <= data_valid_next;
      lin_reg <= lin_next;
      failed_reg <= failed_next;
      log_pending_reg <= log_pending_next;
      quarantined_reg <= quarantined_next;
      timed_out_reg <= timed_out_next;
      poisoned_reg <= poisoned_next;
      left_reg <= left_next;
      done_reg <= done_next;
      next_valid_reg <= next_valid_next;
      succ_valid_reg <= succ_valid_next;
      poison_sent_reg <= poison_sent_next;
      head_q_reg <= head & linked_reg;
    end
  end

  // Attribute registers
  always @(posedge clk) begin
    stream_reg <= stream_next;
    class_reg <= class_next;
    nosnoop_reg <= nosnoop_next;
    id_reg <= id_next;
    addr_reg <= addr_next;
    beats_reg <= beats_next;
    last_reg <= last_next;
    fence_idx_reg <= fence_idx_next;
    next_idx_reg <= next_idx_next;
    succ_entry_reg <= succ_entry_next;
    err_type_reg <= err_type_next;
  end

  assign valid = valid_reg;
  assign busy_next = valid_next;
  assign stream = stream_reg;
  assign class_out = class_reg;
  assign nosnoop = nosnoop_reg;
  assign id = id_reg;
  assign addr = addr_reg;
  assign beats = beats_reg;
  assign last = last_reg;
  assign next_valid = next_valid_reg;
  assign next_idx = next_idx_reg;
  assign err_type = err_type_reg;
  assign succ_entry = succ_entry_reg;
  assign holds = valid_reg & (own_reg != OWN_NONE);

  // Quarantined, or failed behind a quarantined head and still in its chain
  assign quarantine_next = valid_next & (quarantined_next | (poisoned_next & ~left_next));

endmodule
