// Write burst table

`include "tcb_defines.vh"

module tcb_burst_table #(
    parameter ENTRIES = 128
) (
    input wire clk,
    input wire rst_n,

    // New burst, taken with its AW
    output wire                       free_valid,
    output wire [$clog2(ENTRIES)-1:0] free_tag,
    input  wire                       s_alloc_valid,
    input  wire [  `TCB_AXI_ID_W-1:0] s_alloc_id,
    input  wire [   `TCB_AXI_LEN_W:0] s_alloc_ops,
    input  wire                       s_alloc_err,

    // Line op retired
    input wire                       s_retire_valid,
    input wire [$clog2(ENTRIES)-1:0] s_retire_tag,
    input wire                       s_retire_err,

    // Last W beat of a burst accepted
    input wire                       s_wlast_valid,
    input wire [$clog2(ENTRIES)-1:0] s_wlast_tag,

    // Write response
    output wire [  `TCB_AXI_ID_W-1:0] m_b_id,
    output wire [`TCB_AXI_RESP_W-1:0] m_b_resp,
    output wire                       m_b_valid,
    input  wire                       m_b_ready,

    output wire empty
);

  localparam TAG_W = $clog2(ENTRIES);
  localparam ID_W = `TCB_AXI_ID_W;
  localparam IDS = 1 << `TCB_AXI_ID_W;
  localparam OPS_W = `TCB_AXI_LEN_W + 1;

  // Entries
  reg     [      ENTRIES-1:0] live_reg;
  reg     [      ENTRIES-1:0] live_next;
  reg     [      ENTRIES-1:0] err_reg;
  reg     [      ENTRIES-1:0] err_next;
  reg     [      ENTRIES-1:0] wdone_reg;
  reg     [      ENTRIES-1:0] wdone_next;
  reg     [      ENTRIES-1:0] has_pred_reg;
  reg     [      ENTRIES-1:0] has_pred_next;
  reg     [ENTRIES*TAG_W-1:0] pred_reg;
  reg     [ENTRIES*TAG_W-1:0] pred_next;
  reg     [ENTRIES*OPS_W-1:0] ops_reg;
  reg     [ENTRIES*OPS_W-1:0] ops_next;
  reg     [ ENTRIES*ID_W-1:0] id_reg;
  reg     [ ENTRIES*ID_W-1:0] id_next;

  // Youngest live burst per ID
  reg     [          IDS-1:0] tail_valid_reg;
  reg     [          IDS-1:0] tail_valid_next;
  reg     [    IDS*TAG_W-1:0] tail_reg;
  reg     [    IDS*TAG_W-1:0] tail_next;

  // Burst that sent B in the previous cycle
  reg                         leave_valid_reg;
  reg                         leave_valid_next;
  reg     [        TAG_W-1:0] leave_tag_reg;
  reg     [        TAG_W-1:0] leave_tag_next;
  reg     [         ID_W-1:0] leave_id_reg;
  reg     [         ID_W-1:0] leave_id_next;

  // Response register and round-robin pointer
  reg                         b_valid_reg;
  reg                         b_valid_next;
  reg     [         ID_W-1:0] b_id_reg;
  reg     [         ID_W-1:0] b_id_next;
  reg                         b_err_reg;
  reg                         b_err_next;
  reg     [        TAG_W-1:0] rr_ptr_reg;
  reg     [        TAG_W-1:0] rr_ptr_next;

  reg     [      ENTRIES-1:0] ready_vec;
  wire    [      ENTRIES-1:0] ready_high;
  wire    [      ENTRIES-1:0] pick_high;
  wire    [      ENTRIES-1:0] pick_any;
  wire    [      ENTRIES-1:0] pick;
  wire    [        TAG_W-1:0] pick_tag;
  reg     [         ID_W-1:0] pick_id;
  reg                         pick_err;
  wire                        pick_fire;
  wire    [      ENTRIES-1:0] free_pick;
  wire    [        TAG_W-1:0] alloc_tail;
  wire                        alloc_linked;
  wire    [        TAG_W-1:0] leave_tail;
  wire    [        OPS_W-1:0] retire_ops;

  integer                     entry;

  // Find the lowest set bit through a prefix OR
  function [ENTRIES-1:0] first_one;
    input [ENTRIES-1:0] vec;
    reg     [ENTRIES-1:0] below;
    integer               step;
    begin
      below = vec << 1;
      for (step = 1; step < ENTRIES; step = step * 2) begin
        below = below | (below << step);
      end
      first_one = vec & ~below;
    end
  endfunction

  // Encode a one-hot vector
  function [TAG_W-1:0] encode;
    input [ENTRIES-1:0] onehot;
    integer bit_index;
    begin
      encode = {TAG_W{1'b0}};
      for (bit_index = 0; bit_index < ENTRIES; bit_index = bit_index + 1) begin
        encode = encode | ({TAG_W{onehot[bit_index]}} & bit_index[TAG_W-1:0]);
      end
    end
  endfunction

  // Mark entries that are done and oldest of their ID
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      ready_vec[entry] = live_reg[entry] & ~has_pred_reg[entry] & wdone_reg[entry] &
          (ops_reg[entry*OPS_W+:OPS_W] == {OPS_W{1'b0}});
    end
  end

  // Pick round robin from the pointer upward
  assign ready_high = ready_vec & ({ENTRIES{1'b1}} << rr_ptr_reg);
  assign pick_high = first_one(ready_high);
  assign pick_any = first_one(ready_vec);
  assign pick = (ready_high != {ENTRIES{1'b0}}) ? pick_high : pick_any;
  assign pick_tag = encode(pick);
  assign pick_fire = (ready_vec != {ENTRIES{1'b0}}) & (~b_valid_reg | m_b_ready);

  always @(*) begin
    pick_id  = {ID_W{1'b0}};
    pick_err = 1'b0;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      pick_id  = pick_id | ({ID_W{pick[entry]}} & id_reg[entry*ID_W+:ID_W]);
      pick_err = pick_err | (pick[entry] & err_reg[entry]);
    end
  end

  // Find a free entry
  assign free_pick = first_one(~live_reg);
  assign free_valid = (live_reg != {ENTRIES{1'b1}});
  assign free_tag = encode(free_pick);

  // Link behind the youngest burst of the ID unless it leaves now or just left
  assign alloc_tail = tail_reg[s_alloc_id*TAG_W+:TAG_W];
  assign alloc_linked = tail_valid_reg[s_alloc_id] & ~(pick_fire & (alloc_tail == pick_tag)) &
      ~(leave_valid_reg & (alloc_tail == leave_tag_reg));
  assign leave_tail = tail_reg[leave_id_reg*TAG_W+:TAG_W];

  // Count down the retired burst
  assign retire_ops = ops_reg[s_retire_tag*OPS_W+:OPS_W] - 1'b1;

  // Update entries
  always @(*) begin
    live_next     = live_reg;
    err_next      = err_reg;
    wdone_next    = wdone_reg;
    has_pred_next = has_pred_reg;
    pred_next     = pred_reg;
    ops_next      = ops_reg;
    id_next       = id_reg;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (pick_fire & (pred_reg[entry*TAG_W+:TAG_W] == pick_tag)) begin
        has_pred_next[entry] = 1'b0;
      end
    end
    if (s_retire_valid) begin
      ops_next[s_retire_tag*OPS_W+:OPS_W] = retire_ops;
      err_next[s_retire_tag] = err_reg[s_retire_tag] | s_retire_err;
    end
    if (s_wlast_valid) begin
      wdone_next[s_wlast_tag] = 1'b1;
    end
    if (pick_fire) begin
      live_next[pick_tag] = 1'b0;
    end
    if (s_alloc_valid) begin
      live_next[free_tag]              = 1'b1;
      err_next[free_tag]               = s_alloc_err;
      wdone_next[free_tag]             = 1'b0;
      has_pred_next[free_tag]          = alloc_linked;
      pred_next[free_tag*TAG_W+:TAG_W] = alloc_tail;
      ops_next[free_tag*OPS_W+:OPS_W]  = s_alloc_ops;
      id_next[free_tag*ID_W+:ID_W]     = s_alloc_id;
    end
  end

  // Track the youngest burst per ID
  always @(*) begin
    tail_valid_next = tail_valid_reg;
    tail_next       = tail_reg;
    if (leave_valid_reg & (leave_tail == leave_tag_reg)) begin
      tail_valid_next[leave_id_reg] = 1'b0;
    end
    if (s_alloc_valid) begin
      tail_valid_next[s_alloc_id]        = 1'b1;
      tail_next[s_alloc_id*TAG_W+:TAG_W] = free_tag;
    end
  end

  // Load the response register
  always @(*) begin
    b_valid_next     = b_valid_reg & ~m_b_ready;
    b_id_next        = b_id_reg;
    b_err_next       = b_err_reg;
    rr_ptr_next      = rr_ptr_reg;
    leave_valid_next = pick_fire;
    leave_tag_next   = leave_tag_reg;
    leave_id_next    = leave_id_reg;
    if (pick_fire) begin
      b_valid_next   = 1'b1;
      b_id_next      = pick_id;
      b_err_next     = pick_err;
      rr_ptr_next    = pick_tag + 1'b1;
      leave_tag_next = pick_tag;
      leave_id_next  = pick_id;
    end
  end

  // Update control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg        <= {ENTRIES{1'b0}};
      has_pred_reg    <= {ENTRIES{1'b0}};
      tail_valid_reg  <= {IDS{1'b0}};
      leave_valid_reg <= 1'b0;
      b_valid_reg     <= 1'b0;
      rr_ptr_reg      <= {TAG_W{1'b0}};
    end else begin
      live_reg        <= live_next;
      has_pred_reg    <= has_pred_next;
      tail_valid_reg  <= tail_valid_next;
      leave_valid_reg <= leave_valid_next;
      b_valid_reg     <= b_valid_next;
      rr_ptr_reg      <= rr_ptr_next;
    end
  end

  // Update entry fields
  always @(posedge clk) begin
    err_reg   <= err_next;
    wdone_reg <= wdone_next;
    pred_reg  <= pred_next;
    ops_reg   <= ops_next;
    id_reg    <= id_next;
    tail_reg  <= tail_next;
  end

  // Update response fields
  always @(posedge clk) begin
    b_id_reg      <= b_id_next;
    b_err_reg     <= b_err_next;
    leave_tag_reg <= leave_tag_next;
    leave_id_reg  <= leave_id_next;
  end

  assign m_b_valid = b_valid_reg;
  assign m_b_id = b_id_reg;
  assign m_b_resp = b_err_reg ? `TCB_RESP_SLVERR : `TCB_RESP_OKAY;
  assign empty = (live_reg == {ENTRIES{1'b0}});

endmodule
