// Write data walk

`include "tcb_defines.vh"

module tcb_ingress_wdata #(
    parameter NUM_WT = 128,
    parameter BURST_ENTRIES = 128,
    parameter SLOT_QUEUE_DEPTH = 16
) (
    input wire clk,
    input wire rst_n,

    // Beat walk descriptor, one per accepted AW
    input wire                             s_walk_valid,
    input wire [   `TCB_LINE_OFFSET_W+3:0] s_walk_addr,
    input wire [       `TCB_AXI_LEN_W-1:0] s_walk_len,
    input wire [      `TCB_AXI_SIZE_W-1:0] s_walk_size,
    input wire [     `TCB_AXI_BURST_W-1:0] s_walk_burst,
    input wire                             s_walk_refused,
    input wire                             s_walk_atomic,
    input wire [          `TCB_OPND_W-1:0] s_walk_opnd,
    input wire [$clog2(BURST_ENTRIES)-1:0] s_walk_tag,

    // Allocated slots, in line op order
    input  wire                      s_slot_valid,
    input  wire [$clog2(NUM_WT)-1:0] s_slot_idx,
    output wire                      slot_queue_space,

    // AXI write data
    input  wire [`TCB_AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [`TCB_AXI_STRB_W-1:0] s_axi_wstrb,
    input  wire                       s_axi_wvalid,
    output wire                       s_axi_wready,

    // W beats into the line buffer
    output wire                       m_lbw_valid,
    input  wire                       m_lbw_ready,
    output wire [ $clog2(NUM_WT)-1:0] m_lbw_slot,
    output wire [`TCB_AXI_DATA_W-1:0] m_lbw_data,
    output wire [`TCB_AXI_STRB_W-1:0] m_lbw_strb,

    // Atomic operand half line to the atomic unit
    output wire                        m_aopw_valid,
    output wire [     `TCB_OPND_W-1:0] m_aopw_idx,
    output wire [`TCB_OPND_DATA_W-1:0] m_aopw_data,

    // Line data complete
    output wire                      m_wdone_valid,
    output wire [$clog2(NUM_WT)-1:0] m_wdone_idx,
    output wire [   `TCB_MASK_W-1:0] m_wdone_mask,

    // Last beat of a burst accepted
    output wire                             m_wlast_valid,
    output wire [$clog2(BURST_ENTRIES)-1:0] m_wlast_tag,

    // Beats still owed for accepted AWs
    output wire busy
);

  localparam IDX_W = $clog2(NUM_WT);
  localparam TAG_W = $clog2(BURST_ENTRIES);
  localparam WALK_ADDR_W = `TCB_LINE_OFFSET_W + 4;
  localparam OFFSET_W = `TCB_LINE_OFFSET_W;
  localparam LANES = `TCB_AXI_STRB_W;
  localparam WQ_PTR_W = TAG_W;
  localparam WQ_COUNT_W = TAG_W + 1;
  localparam SQ_PTR_W = $clog2(SLOT_QUEUE_DEPTH);
  localparam SQ_COUNT_W = SQ_PTR_W + 1;
  localparam WRAP_LEN_W = 4;
  localparam [SQ_COUNT_W-1:0] SQ_FULL = SLOT_QUEUE_DEPTH;

  // Walk descriptor queue, one entry per live burst
  reg  [     WALK_ADDR_W-1:0] walk_addr_mem    [   0:BURST_ENTRIES-1];
  reg  [  `TCB_AXI_LEN_W-1:0] walk_len_mem     [   0:BURST_ENTRIES-1];
  reg  [ `TCB_AXI_SIZE_W-1:0] walk_size_mem    [   0:BURST_ENTRIES-1];
  reg  [`TCB_AXI_BURST_W-1:0] walk_burst_mem   [   0:BURST_ENTRIES-1];
  reg                         walk_refused_mem [   0:BURST_ENTRIES-1];
  reg                         walk_atomic_mem  [   0:BURST_ENTRIES-1];
  reg  [     `TCB_OPND_W-1:0] walk_opnd_mem    [   0:BURST_ENTRIES-1];
  reg  [           TAG_W-1:0] walk_tag_mem     [   0:BURST_ENTRIES-1];
  reg  [        WQ_PTR_W-1:0] wq_wr_ptr_reg;
  reg  [        WQ_PTR_W-1:0] wq_wr_ptr_next;
  reg  [        WQ_PTR_W-1:0] wq_rd_ptr_reg;
  reg  [        WQ_PTR_W-1:0] wq_rd_ptr_next;
  reg  [      WQ_COUNT_W-1:0] wq_count_reg;
  reg  [      WQ_COUNT_W-1:0] wq_count_next;

  // Slot queue, one entry per allocated line op
  reg  [           IDX_W-1:0] slot_mem         [0:SLOT_QUEUE_DEPTH-1];
  reg  [        SQ_PTR_W-1:0] sq_wr_ptr_reg;
  reg  [        SQ_PTR_W-1:0] sq_wr_ptr_next;
  reg  [        SQ_PTR_W-1:0] sq_rd_ptr_reg;
  reg  [        SQ_PTR_W-1:0] sq_rd_ptr_next;
  reg  [      SQ_COUNT_W-1:0] sq_count_reg;
  reg  [      SQ_COUNT_W-1:0] sq_count_next;

  // Current burst
  reg                         cur_valid_reg;
  reg                         cur_valid_next;
  reg  [     WALK_ADDR_W-1:0] cur_addr_reg;
  reg  [     WALK_ADDR_W-1:0] cur_addr_next;
  reg  [  `TCB_AXI_LEN_W-1:0] cur_left_reg;
  reg  [  `TCB_AXI_LEN_W-1:0] cur_left_next;
  reg  [ `TCB_AXI_SIZE_W-1:0] cur_size_reg;
  reg  [ `TCB_AXI_SIZE_W-1:0] cur_size_next;
  reg  [`TCB_AXI_BURST_W-1:0] cur_burst_reg;
  reg  [`TCB_AXI_BURST_W-1:0] cur_burst_next;
  reg  [     WALK_ADDR_W-1:0] cur_wrap_reg;
  reg  [     WALK_ADDR_W-1:0] cur_wrap_next;
  reg                         cur_refused_reg;
  reg                         cur_refused_next;
  reg                         cur_atomic_reg;
  reg                         cur_atomic_next;
  reg  [     `TCB_OPND_W-1:0] cur_opnd_reg;
  reg  [     `TCB_OPND_W-1:0] cur_opnd_next;
  reg  [           TAG_W-1:0] cur_tag_reg;
  reg  [           TAG_W-1:0] cur_tag_next;

  // Line op mask and completion
  reg  [     `TCB_MASK_W-1:0] mask_acc_reg;
  reg  [     `TCB_MASK_W-1:0] mask_acc_next;
  reg                         wdone_valid_reg;
  reg                         wdone_valid_next;
  reg  [           IDX_W-1:0] wdone_idx_reg;
  reg  [           IDX_W-1:0] wdone_idx_next;
  reg  [     `TCB_MASK_W-1:0] wdone_mask_reg;
  reg  [     `TCB_MASK_W-1:0] wdone_mask_next;

  wire                        slot_ready;
  wire                        beat_take;
  wire                        beat_fire;
  wire                        burst_end;
  wire                        op_end;
  wire                        cur_load;
  wire                        wq_pop;
  wire                        sq_pop;
  wire [     WALK_ADDR_W-1:0] size_low;
  wire [     WALK_ADDR_W-1:0] aligned_addr;
  wire [     WALK_ADDR_W-1:0] incr_addr;
  reg  [     WALK_ADDR_W-1:0] next_addr;
  wire [        OFFSET_W-1:0] group_mask;
  wire [           LANES-1:0] lane_mask;
  wire [           LANES-1:0] low_mask;
  wire [           LANES-1:0] beat_strb;
  wire [           LANES-1:0] mask_strb;
  wire [  `TCB_AXI_LEN_W-1:0] head_len;
  wire [ `TCB_AXI_SIZE_W-1:0] head_size;
  wire [        OFFSET_W-1:0] head_size_low;
  wire [     WALK_ADDR_W-1:0] head_wrap;

  genvar lane;

  // Accept a beat once its line op holds a slot
  // An atomic beat goes to the atomic unit, so it does not wait for the line buffer.
  assign slot_ready = (sq_count_reg != {SQ_COUNT_W{1'b0}});
  assign beat_take = cur_valid_reg &
      (cur_refused_reg | (slot_ready & (cur_atomic_reg | m_lbw_ready)));
  assign s_axi_wready = rst_n & beat_take;
  assign beat_fire = s_axi_wvalid & s_axi_wready;
  assign m_lbw_valid = s_axi_wvalid & cur_valid_reg & ~cur_refused_reg & ~cur_atomic_reg &
      slot_ready;
  assign m_lbw_slot = slot_mem[sq_rd_ptr_reg];
  assign m_lbw_data = s_axi_wdata;
  assign m_lbw_strb = beat_strb;

  // Step the beat address
  assign size_low = ~({WALK_ADDR_W{1'b1}} << cur_size_reg);
  assign aligned_addr = cur_addr_reg & ~size_low;
  assign incr_addr = aligned_addr + size_low + 1'b1;

  always @(*) begin
    case (cur_burst_reg)
      `TCB_BURST_FIXED: next_addr = cur_addr_reg;
      `TCB_BURST_WRAP:  next_addr = (cur_addr_reg & ~cur_wrap_reg) | (incr_addr & cur_wrap_reg);
      default:          next_addr = incr_addr;
    endcase
  end

  assign burst_end = (cur_left_reg == {`TCB_AXI_LEN_W{1'b0}});
  assign op_end = burst_end |
      (next_addr[WALK_ADDR_W-1:OFFSET_W] != cur_addr_reg[WALK_ADDR_W-1:OFFSET_W]);

  // Keep lanes at or above the address inside its size-aligned group
  assign group_mask = {OFFSET_W{1'b1}} << cur_size_reg;

  assign low_mask = {LANES{1'b1}} << cur_addr_reg[OFFSET_W-1:0];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [OFFSET_W-1:0] LANE_OFFSET = lane;
      assign lane_mask[lane] = low_mask[lane] &
          (((LANE_OFFSET ^ cur_addr_reg[OFFSET_W-1:0]) & group_mask) == {OFFSET_W{1'b0}});
    end
  endgenerate

  assign beat_strb = s_axi_wstrb & lane_mask;

  // Leave the mask of an atomic empty, so the tracker reads the line in
  assign mask_strb = cur_atomic_reg ? {LANES{1'b0}} : beat_strb;

  // Send the operand half of an atomic beat
  assign m_aopw_valid = beat_fire & cur_atomic_reg;
  assign m_aopw_idx = cur_opnd_reg;
  assign m_aopw_data = cur_addr_reg[OFFSET_W-1] ? s_axi_wdata[`TCB_AXI_DATA_W-1-:`TCB_OPND_DATA_W] :
      s_axi_wdata[`TCB_OPND_DATA_W-1:0];

  // Pop the queues
  assign cur_load = (~cur_valid_reg | (beat_fire & burst_end)) &
      (wq_count_reg != {WQ_COUNT_W{1'b0}});
  assign wq_pop = cur_load;
  assign sq_pop = beat_fire & ~cur_refused_reg & op_end;

  // Advance walk queue pointers
  always @(*) begin
    wq_wr_ptr_next = wq_wr_ptr_reg + {{(WQ_PTR_W - 1) {1'b0}}, s_walk_valid};
    wq_rd_ptr_next = wq_rd_ptr_reg + {{(WQ_PTR_W - 1) {1'b0}}, wq_pop};
    wq_count_next  = wq_count_reg + {{(WQ_COUNT_W - 1) {1'b0}}, s_walk_valid} -
        {{(WQ_COUNT_W - 1) {1'b0}}, wq_pop};
  end

  // Write walk queue entries
  always @(posedge clk) begin
    if (s_walk_valid) begin
      walk_addr_mem[wq_wr_ptr_reg]    <= s_walk_addr;
      walk_len_mem[wq_wr_ptr_reg]     <= s_walk_len;
      walk_size_mem[wq_wr_ptr_reg]    <= s_walk_size;
      walk_burst_mem[wq_wr_ptr_reg]   <= s_walk_burst;
      walk_refused_mem[wq_wr_ptr_reg] <= s_walk_refused;
      walk_atomic_mem[wq_wr_ptr_reg]  <= s_walk_atomic;
      walk_opnd_mem[wq_wr_ptr_reg]    <= s_walk_opnd;
      walk_tag_mem[wq_wr_ptr_reg]     <= s_walk_tag;
    end
  end

  // Advance slot queue pointers
  always @(*) begin
    sq_wr_ptr_next = sq_wr_ptr_reg + {{(SQ_PTR_W - 1) {1'b0}}, s_slot_valid};
    sq_rd_ptr_next = sq_rd_ptr_reg + {{(SQ_PTR_W - 1) {1'b0}}, sq_pop};
    sq_count_next  = sq_count_reg + {{(SQ_COUNT_W - 1) {1'b0}}, s_slot_valid} -
        {{(SQ_COUNT_W - 1) {1'b0}}, sq_pop};
  end

  // Write slot queue entries
  always @(posedge clk) begin
    if (s_slot_valid) begin
      slot_mem[sq_wr_ptr_reg] <= s_slot_idx;
    end
  end

  // Build the wrap mask of the next burst. Refused bursts never use it, so only
  // legal wrap lengths matter.
  assign head_len = walk_len_mem[wq_rd_ptr_reg];
  assign head_size = walk_size_mem[wq_rd_ptr_reg];
  assign head_size_low = ~({OFFSET_W{1'b1}} << head_size);
  assign head_wrap = ({{(WALK_ADDR_W - WRAP_LEN_W) {1'b0}}, head_len[WRAP_LEN_W-1:0]} <<
                      head_size) | {{(WALK_ADDR_W - OFFSET_W) {1'b0}}, head_size_low};

  // Load or step the current burst
  always @(*) begin
    cur_valid_next   = cur_valid_reg;
    cur_addr_next    = cur_addr_reg;
    cur_left_next    = cur_left_reg;
    cur_size_next    = cur_size_reg;
    cur_burst_next   = cur_burst_reg;
    cur_wrap_next    = cur_wrap_reg;
    cur_refused_next = cur_refused_reg;
    cur_atomic_next  = cur_atomic_reg;
    cur_opnd_next    = cur_opnd_reg;
    cur_tag_next     = cur_tag_reg;
    if (cur_load) begin
      cur_valid_next   = 1'b1;
      cur_addr_next    = walk_addr_mem[wq_rd_ptr_reg];
      cur_left_next    = head_len;
      cur_size_next    = head_size;
      cur_burst_next   = walk_burst_mem[wq_rd_ptr_reg];
      cur_wrap_next    = head_wrap;
      cur_refused_next = walk_refused_mem[wq_rd_ptr_reg];
      cur_atomic_next  = walk_atomic_mem[wq_rd_ptr_reg];
      cur_opnd_next    = walk_opnd_mem[wq_rd_ptr_reg];
      cur_tag_next     = walk_tag_mem[wq_rd_ptr_reg];
    end else if (beat_fire) begin
      if (burst_end) begin
        cur_valid_next = 1'b0;
      end else begin
        cur_addr_next = next_addr;
        cur_left_next = cur_left_reg - 1'b1;
      end
    end
  end

  // Accumulate the mask and signal completion
  always @(*) begin
    mask_acc_next    = mask_acc_reg;
    wdone_valid_next = 1'b0;
    wdone_idx_next   = wdone_idx_reg;
    wdone_mask_next  = wdone_mask_reg;
    if (beat_fire & ~cur_refused_reg) begin
      if (op_end) begin
        mask_acc_next    = {`TCB_MASK_W{1'b0}};
        wdone_valid_next = 1'b1;
        wdone_idx_next   = m_lbw_slot;
        wdone_mask_next  = mask_acc_reg | mask_strb;
      end else begin
        mask_acc_next = mask_acc_reg | mask_strb;
      end
    end
  end

  // Update control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      wq_wr_ptr_reg   <= {WQ_PTR_W{1'b0}};
      wq_rd_ptr_reg   <= {WQ_PTR_W{1'b0}};
      wq_count_reg    <= {WQ_COUNT_W{1'b0}};
      sq_wr_ptr_reg   <= {SQ_PTR_W{1'b0}};
      sq_rd_ptr_reg   <= {SQ_PTR_W{1'b0}};
      sq_count_reg    <= {SQ_COUNT_W{1'b0}};
      cur_valid_reg   <= 1'b0;
      cur_atomic_reg  <= 1'b0;
      mask_acc_reg    <= {`TCB_MASK_W{1'b0}};
      wdone_valid_reg <= 1'b0;
    end else begin
      wq_wr_ptr_reg   <= wq_wr_ptr_next;
      wq_rd_ptr_reg   <= wq_rd_ptr_next;
      wq_count_reg    <= wq_count_next;
      sq_wr_ptr_reg   <= sq_wr_ptr_next;
      sq_rd_ptr_reg   <= sq_rd_ptr_next;
      sq_count_reg    <= sq_count_next;
      cur_valid_reg   <= cur_valid_next;
      cur_atomic_reg  <= cur_atomic_next;
      mask_acc_reg    <= mask_acc_next;
      wdone_valid_reg <= wdone_valid_next;
    end
  end

  // Update current burst fields
  always @(posedge clk) begin
    cur_addr_reg    <= cur_addr_next;
    cur_left_reg    <= cur_left_next;
    cur_size_reg    <= cur_size_next;
    cur_burst_reg   <= cur_burst_next;
    cur_wrap_reg    <= cur_wrap_next;
    cur_refused_reg <= cur_refused_next;
    cur_opnd_reg    <= cur_opnd_next;
    cur_tag_reg     <= cur_tag_next;
  end

  // Update completion fields
  always @(posedge clk) begin
    wdone_idx_reg  <= wdone_idx_next;
    wdone_mask_reg <= wdone_mask_next;
  end

  assign slot_queue_space = (sq_count_reg != SQ_FULL);
  assign m_wdone_valid = wdone_valid_reg;
  assign m_wdone_idx = wdone_idx_reg;
  assign m_wdone_mask = wdone_mask_reg;
  assign m_wlast_valid = beat_fire & burst_end;
  assign m_wlast_tag = cur_tag_reg;
  assign busy = cur_valid_reg | (wq_count_reg != {WQ_COUNT_W{1'b0}});

endmodule
