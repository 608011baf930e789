// Ordering engine stream context

`include "tcb_defines.vh"

module tcb_order_stream #(
    parameter NUM_WT = 128,
    parameter RING_ENTRIES = 512,
    parameter RESET_SIZE_LOG2 = 3
) (
    input wire clk,
    input wire rst_n,

    // Append
    input  wire                            app_valid,
    input  wire [      $clog2(NUM_WT)-1:0] app_idx,
    input  wire                            app_latency,
    output wire [$clog2(RING_ENTRIES)-1:0] app_addr,
    output wire                            space,
    output wire                            busy,
    output wire [     `TCB_RING_PTR_W-1:0] alloc_ptr,
    output wire [     `TCB_RING_PTR_W-1:0] commit_ptr,

    // Commit head and refill
    input  wire [              NUM_WT-1:0] pass_vec,
    output wire                            cmt_head_valid,
    output wire [      $clog2(NUM_WT)-1:0] cmt_head_idx,
    output wire                            cmt_req,
    output wire [$clog2(RING_ENTRIES)-1:0] cmt_fetch_addr,
    input  wire                            cmt_grant,
    input  wire [        $clog2(NUM_WT):0] cmt_fetch_entry,

    // Uncommitted latency-class write held
    output wire urgent,

    // Issue head and refill
    input  wire [              NUM_WT-1:0] issue_adv_vec,
    input  wire                            ordered,
    output wire                            iss_offer,
    output wire [      $clog2(NUM_WT)-1:0] iss_head_idx,
    output wire                            iss_req,
    output wire [$clog2(RING_ENTRIES)-1:0] iss_fetch_addr,
    input  wire                            iss_grant,
    input  wire [      $clog2(NUM_WT)-1:0] iss_fetch_idx,

    // Context
    input  wire [ $clog2(RING_ENTRIES)-1:0] reset_base,
    input  wire                             ctx_wr,
    input  wire [ $clog2(RING_ENTRIES)-1:0] ctx_wr_base,
    input  wire [`TCB_RING_SIZE_LOG2_W-1:0] ctx_wr_size_log2,
    output wire [ $clog2(RING_ENTRIES)-1:0] base,
    output wire [`TCB_RING_SIZE_LOG2_W-1:0] size_log2
);

  localparam IDX_W = $clog2(NUM_WT);
  localparam POOL_W = $clog2(RING_ENTRIES);
  localparam PTR_W = `TCB_RING_PTR_W;
  localparam SIZE_W = `TCB_RING_SIZE_LOG2_W;
  localparam COUNT_W = 2;
  localparam [COUNT_W-1:0] COUNT_EMPTY = 2'd0;
  localparam [COUNT_W-1:0] COUNT_ONE = 2'd1;
  localparam [COUNT_W-1:0] COUNT_TWO = 2'd2;
  localparam [COUNT_W-1:0] COUNT_FULL = 2'd3;
  localparam [PTR_W-1:0] PTR_ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};
  localparam [PTR_W-1:0] RESET_SIZE = PTR_ONE << RESET_SIZE_LOG2[SIZE_W-1:0];
  localparam [SIZE_W-1:0] SIZE_LOG2_LIMIT = PTR_W;
  localparam ENTRY_W = IDX_W + 1;
  localparam LAT_W = $clog2(NUM_WT + 1);
  localparam [LAT_W-1:0] LAT_ONE = {{(LAT_W - 1) {1'b0}}, 1'b1};

  // Context and pointers
  reg  [ POOL_W-1:0] base_reg;
  reg  [ POOL_W-1:0] base_next;
  reg  [ SIZE_W-1:0] size_log2_reg;
  reg  [ SIZE_W-1:0] size_log2_next;
  reg  [  PTR_W-1:0] alloc_reg;
  reg  [  PTR_W-1:0] alloc_next;
  reg  [  PTR_W-1:0] issue_reg;
  reg  [  PTR_W-1:0] issue_next;
  reg  [  PTR_W-1:0] commit_reg;
  reg  [  PTR_W-1:0] commit_next;
  reg                space_reg;
  reg                space_next;

  // Commit head buffer from the commit pointer on, a ring read landing and
  // the pointer of the next entry to read. A refill takes two cycles from
  // the registered request, so three entries keep one pass per cycle. An
  // entry is the tracker index with the latency-class bit above it.
  reg  [COUNT_W-1:0] cmt_count_reg;
  reg  [COUNT_W-1:0] cmt_count_next;
  reg  [ENTRY_W-1:0] cmt_head_reg;
  reg  [ENTRY_W-1:0] cmt_head_next;
  reg  [ENTRY_W-1:0] cmt_second_reg;
  reg  [ENTRY_W-1:0] cmt_second_next;
  reg  [ENTRY_W-1:0] cmt_third_reg;
  reg  [ENTRY_W-1:0] cmt_third_next;
  reg                cmt_land_reg;
  reg                cmt_land_next;
  reg  [  PTR_W-1:0] cmt_fetch_reg;
  reg  [  PTR_W-1:0] cmt_fetch_next;
  reg                cmt_req_reg;
  reg                cmt_req_next;

  // Latency-class entries between the commit and allocate pointers
  reg  [  LAT_W-1:0] lat_count_reg;
  reg  [  LAT_W-1:0] lat_count_next;
  reg                urgent_reg;

  // Issue head buffer, the same way from the issue pointer on
  reg  [COUNT_W-1:0] iss_count_reg;
  reg  [COUNT_W-1:0] iss_count_next;
  reg  [  IDX_W-1:0] iss_head_reg;
  reg  [  IDX_W-1:0] iss_head_next;
  reg  [  IDX_W-1:0] iss_second_reg;
  reg  [  IDX_W-1:0] iss_second_next;
  reg  [  IDX_W-1:0] iss_third_reg;
  reg  [  IDX_W-1:0] iss_third_next;
  reg                iss_land_reg;
  reg                iss_land_next;
  reg  [  PTR_W-1:0] iss_fetch_reg;
  reg  [  PTR_W-1:0] iss_fetch_next;
  reg                iss_req_reg;
  reg                iss_req_next;

  // Measure the ring, and the occupancies that one append or one pass leaves
  wire [  PTR_W-1:0] size = PTR_ONE << size_log2_reg;
  wire [  PTR_W-1:0] occupancy = alloc_reg - commit_reg;
  wire [  PTR_W-1:0] occupancy_up = occupancy + PTR_ONE;
  wire [  PTR_W-1:0] occupancy_down = occupancy - PTR_ONE;
  wire               space_hold = occupancy < size;
  wire               space_up = occupancy_up < size;
  wire               space_down = occupancy_down < size;
  wire               space_restart = ctx_wr_size_log2 < SIZE_LOG2_LIMIT;

  // Pool addresses wrap modulo the ring size
  wire [ POOL_W-1:0] offset_mask = ~({POOL_W{1'b1}} << size_log2_reg);
  wire [ POOL_W-1:0] app_offset = alloc_reg[POOL_W-1:0] & offset_mask;
  wire [ POOL_W-1:0] cmt_offset = cmt_fetch_reg[POOL_W-1:0] & offset_mask;
  wire [ POOL_W-1:0] iss_offset = iss_fetch_reg[POOL_W-1:0] & offset_mask;
  wire [ POOL_W-1:0] app_sum = base_reg + app_offset;
  wire [ POOL_W-1:0] cmt_sum = base_reg + cmt_offset;
  wire [ POOL_W-1:0] iss_sum = base_reg + iss_offset;

  assign app_addr = app_sum;
  assign cmt_fetch_addr = cmt_sum;
  assign iss_fetch_addr = iss_sum;
  assign space = space_reg;
  assign busy = alloc_reg != commit_reg;
  assign alloc_ptr = alloc_reg;
  assign commit_ptr = commit_reg;
  assign base = base_reg;
  assign size_log2 = size_log2_reg;

  // Commit side
  assign cmt_head_valid = cmt_count_reg != COUNT_EMPTY;
  assign cmt_head_idx = cmt_head_reg[IDX_W-1:0];
  assign cmt_req = cmt_req_reg;
  wire cmt_pass = cmt_head_valid & pass_vec[cmt_head_reg[IDX_W-1:0]];
  wire [ENTRY_W-1:0] app_entry = {app_latency, app_idx};

  // Streams holding an uncommitted latency-class write refill first
  assign urgent = urgent_reg;

  // Issue side
  wire iss_head_valid = iss_count_reg != COUNT_EMPTY;
  wire iss_at_commit = issue_reg == commit_reg;
  wire iss_taken = iss_offer & issue_adv_vec[iss_head_reg];

  // The commit pointer pushes the issue pointer along when it passes the
  // entry at the issue head, so issue never falls behind commit.
  wire iss_skip = cmt_pass & iss_at_commit;
  wire iss_adv = iss_taken | iss_skip;

  assign iss_offer = iss_head_valid & (~ordered | iss_at_commit);
  assign iss_head_idx = iss_head_reg;
  assign iss_req = iss_req_reg;

  // A skip past an entry that is not buffered yet drops its ring read if
  // it lands now. If it was never read, the fetch pointer moves past it and
  // a read granted now is dropped.
  wire iss_skip_empty = iss_adv & ~iss_head_valid;
  wire iss_write = iss_land_reg & ~iss_skip_empty;
  wire iss_cancel = iss_skip_empty & ~iss_land_reg;

  // Compare the fetch pointers with the allocation pointer of the next
  // cycle. A fetch pointer never passes the allocation pointer, so it
  // meets it after a step only from one entry behind.
  wire cmt_fetch_at_alloc = cmt_fetch_reg == alloc_reg;
  wire cmt_fetch_last = cmt_fetch_reg + PTR_ONE == alloc_reg;
  wire iss_fetch_at_alloc = iss_fetch_reg == alloc_reg;
  wire iss_fetch_last = iss_fetch_reg + PTR_ONE == alloc_reg;

  // Take an append straight into a buffer that holds or is landing every
  // older entry and has room, so a new entry can be at the head next cycle
  wire cmt_room = ~(cmt_count_reg == COUNT_FULL) & ~(cmt_count_reg == COUNT_TWO & cmt_land_reg);
  wire iss_room = ~(iss_count_reg == COUNT_FULL) & ~(iss_count_reg == COUNT_TWO & iss_land_reg);
  wire cmt_bypass = app_valid & cmt_fetch_at_alloc & cmt_room;
  wire iss_bypass = app_valid & iss_fetch_at_alloc & iss_room;

  wire cmt_fetch_step = cmt_grant | cmt_bypass;
  wire iss_fetch_step = iss_grant | iss_cancel | iss_bypass;
  wire cmt_fetch_done = (cmt_fetch_step == app_valid) ? cmt_fetch_at_alloc :
      cmt_fetch_step & cmt_fetch_last;
  wire iss_fetch_done = (iss_fetch_step == app_valid) ? iss_fetch_at_alloc :
      iss_fetch_step & iss_fetch_last;

  // Advance the pointers; a context write restarts them at the base
  always @(*) begin
    base_next = base_reg;
    size_log2_next = size_log2_reg;
    alloc_next = alloc_reg + {{(PTR_W - 1) {1'b0}}, app_valid};
    issue_next = issue_reg + {{(PTR_W - 1) {1'b0}}, iss_adv};
    commit_next = commit_reg + {{(PTR_W - 1) {1'b0}}, cmt_pass};
    if (ctx_wr) begin
      base_next = ctx_wr_base;
      size_log2_next = ctx_wr_size_log2;
      alloc_next = {PTR_W{1'b0}};
      issue_next = {PTR_W{1'b0}};
      commit_next = {PTR_W{1'b0}};
    end
  end

  // Register the space of the next cycle. The append and the context write
  // arrive late, so they only select among spaces compared from registers.
  // An emptied ring has space unless its size overflows the pointer, which
  // is tested without a shifter so that synthesis cannot share the one that
  // forms the size and put the context write ahead of the compares.
  always @(*) begin
    if (app_valid) begin
      space_next = cmt_pass ? space_hold : space_up;
    end else begin
      space_next = cmt_pass ? space_down : space_hold;
    end
    if (ctx_wr) begin
      space_next = space_restart;
    end
  end

  // Shift and refill the commit head buffer
  always @(*) begin
    cmt_count_next  = cmt_count_reg;
    cmt_head_next   = cmt_head_reg;
    cmt_second_next = cmt_second_reg;
    cmt_third_next  = cmt_third_reg;
    if (cmt_pass) begin
      cmt_head_next   = cmt_second_reg;
      cmt_second_next = cmt_third_reg;
      cmt_count_next  = cmt_count_reg - COUNT_ONE;
    end
    if (cmt_land_reg) begin
      case (cmt_count_next)
        COUNT_EMPTY: cmt_head_next = cmt_fetch_entry;
        COUNT_ONE: cmt_second_next = cmt_fetch_entry;
        default: cmt_third_next = cmt_fetch_entry;
      endcase
      cmt_count_next = cmt_count_next + COUNT_ONE;
    end
    if (cmt_bypass) begin
      case (cmt_count_next)
        COUNT_EMPTY: cmt_head_next = app_entry;
        COUNT_ONE: cmt_second_next = app_entry;
        default: cmt_third_next = app_entry;
      endcase
      cmt_count_next = cmt_count_next + COUNT_ONE;
    end
    if (ctx_wr) begin
      cmt_count_next = COUNT_EMPTY;
    end
  end

  // Count latency entries in at the append and out at the pass
  always @(*) begin
    lat_count_next = lat_count_reg;
    if (app_valid & app_latency) begin
      lat_count_next = lat_count_next + LAT_ONE;
    end
    if (cmt_pass & cmt_head_reg[IDX_W]) begin
      lat_count_next = lat_count_next - LAT_ONE;
    end
    if (ctx_wr) begin
      lat_count_next = {LAT_W{1'b0}};
    end
  end

  // Request a refill while the buffer has room for one more read
  always @(*) begin
    cmt_land_next = cmt_grant;
    cmt_fetch_next = cmt_fetch_reg + {{(PTR_W - 1) {1'b0}}, cmt_fetch_step};
    cmt_req_next   = ~cmt_fetch_done & ~(cmt_count_next == COUNT_FULL) &
        ~(cmt_count_next == COUNT_TWO & cmt_land_next);
    if (ctx_wr) begin
      cmt_land_next  = 1'b0;
      cmt_fetch_next = {PTR_W{1'b0}};
      cmt_req_next   = 1'b0;
    end
  end

  // Shift and refill the issue head buffer
  always @(*) begin
    iss_count_next  = iss_count_reg;
    iss_head_next   = iss_head_reg;
    iss_second_next = iss_second_reg;
    iss_third_next  = iss_third_reg;
    if (iss_adv & iss_head_valid) begin
      iss_head_next   = iss_second_reg;
      iss_second_next = iss_third_reg;
      iss_count_next  = iss_count_reg - COUNT_ONE;
    end
    if (iss_write) begin
      case (iss_count_next)
        COUNT_EMPTY: iss_head_next = iss_fetch_idx;
        COUNT_ONE: iss_second_next = iss_fetch_idx;
        default: iss_third_next = iss_fetch_idx;
      endcase
      iss_count_next = iss_count_next + COUNT_ONE;
    end
    if (iss_bypass) begin
      case (iss_count_next)
        COUNT_EMPTY: iss_head_next = app_idx;
        COUNT_ONE: iss_second_next = app_idx;
        default: iss_third_next = app_idx;
      endcase
      iss_count_next = iss_count_next + COUNT_ONE;
    end
    if (ctx_wr) begin
      iss_count_next = COUNT_EMPTY;
    end
  end

  // Request an issue refill the same way
  always @(*) begin
    iss_land_next = iss_grant & ~iss_cancel;
    iss_fetch_next = iss_fetch_reg + {{(PTR_W - 1) {1'b0}}, iss_fetch_step};
    iss_req_next   = ~iss_fetch_done & ~(iss_count_next == COUNT_FULL) &
        ~(iss_count_next == COUNT_TWO & iss_land_next);
    if (ctx_wr) begin
      iss_land_next  = 1'b0;
      iss_fetch_next = {PTR_W{1'b0}};
      iss_req_next   = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      base_reg <= reset_base;
      size_log2_reg <= RESET_SIZE_LOG2[SIZE_W-1:0];
      alloc_reg <= {PTR_W{1'b0}};
      issue_reg <= {PTR_W{1'b0}};
      commit_reg <= {PTR_W{1'b0}};
      space_reg <= {PTR_W{1'b0}} < RESET_SIZE;
    end else begin
      base_reg <= base_next;
      size_log2_reg <= size_log2_next;
      alloc_reg <= alloc_next;
      issue_reg <= issue_next;
      commit_reg <= commit_next;
      space_reg <= space_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmt_count_reg <= COUNT_EMPTY;
      cmt_land_reg  <= 1'b0;
      cmt_fetch_reg <= {PTR_W{1'b0}};
      cmt_req_reg   <= 1'b0;
      iss_count_reg <= COUNT_EMPTY;
      iss_land_reg  <= 1'b0;
      iss_fetch_reg <= {PTR_W{1'b0}};
      iss_req_reg   <= 1'b0;
      lat_count_reg <= {LAT_W{1'b0}};
      urgent_reg    <= 1'b0;
    end else begin
      cmt_count_reg <= cmt_count_next;
      cmt_land_reg  <= cmt_land_next;
      cmt_fetch_reg <= cmt_fetch_next;
      cmt_req_reg   <= cmt_req_next;
      iss_count_reg <= iss_count_next;
      iss_land_reg  <= iss_land_next;
      iss_fetch_reg <= iss_fetch_next;
      iss_req_reg   <= iss_req_next;
      lat_count_reg <= lat_count_next;
      urgent_reg    <= lat_count_next != {LAT_W{1'b0}};
    end
  end

  // Buffered indices are data, qualified by the counts
  always @(posedge clk) begin
    cmt_head_reg   <= cmt_head_next;
    cmt_second_reg <= cmt_second_next;
    cmt_third_reg  <= cmt_third_next;
    iss_head_reg   <= iss_head_next;
    iss_second_reg <= iss_second_next;
    iss_third_reg  <= iss_third_next;
  end

endmodule
