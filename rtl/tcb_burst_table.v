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
  localparam SIZE = 1 << TAG_W;
  localparam ID_W = `TCB_AXI_ID_W;
  localparam IDS = 1 << `TCB_AXI_ID_W;
  localparam OPS_W = `TCB_AXI_LEN_W + 1;

  // Entries
  reg  [         ENTRIES-1:0] live_reg;
  reg  [         ENTRIES-1:0] live_next;
  reg  [         ENTRIES-1:0] err_reg;
  reg  [         ENTRIES-1:0] err_next;
  reg  [         ENTRIES-1:0] wdone_reg;
  reg  [         ENTRIES-1:0] wdone_next;
  reg  [         ENTRIES-1:0] has_pred_reg;
  reg  [         ENTRIES-1:0] has_pred_next;
  reg  [   ENTRIES*TAG_W-1:0] pred_reg;
  reg  [   ENTRIES*TAG_W-1:0] pred_next;
  reg  [   ENTRIES*OPS_W-1:0] ops_reg;
  reg  [   ENTRIES*OPS_W-1:0] ops_next;
  reg  [    ENTRIES*ID_W-1:0] id_reg;
  reg  [    ENTRIES*ID_W-1:0] id_next;

  // Youngest live burst per ID
  reg  [             IDS-1:0] tail_valid_reg;
  reg  [             IDS-1:0] tail_valid_next;
  reg  [       IDS*TAG_W-1:0] tail_reg;
  reg  [       IDS*TAG_W-1:0] tail_next;

  // Burst that sent B in the previous cycle
  reg                         leave_valid_reg;
  reg                         leave_valid_next;
  reg  [           TAG_W-1:0] leave_tag_reg;
  reg  [           TAG_W-1:0] leave_tag_next;
  reg  [            ID_W-1:0] leave_id_reg;
  reg  [            ID_W-1:0] leave_id_next;

  // Response register and round-robin pointer
  reg                         b_valid_reg;
  reg                         b_valid_next;
  reg  [            ID_W-1:0] b_id_reg;
  reg  [            ID_W-1:0] b_id_next;
  reg                         b_err_reg;
  reg                         b_err_next;
  reg  [         ENTRIES-1:0] rr_mask_reg;
  reg  [         ENTRIES-1:0] rr_mask_next;

  wire [         ENTRIES-1:0] ready_vec;
  wire [         ENTRIES-1:0] ready_high;
  wire [          2*SIZE-1:1] high_found;
  wire [2*SIZE*TAG_W-1:TAG_W] high_node;
  wire [          2*SIZE-1:1] any_found;
  wire [2*SIZE*TAG_W-1:TAG_W] any_node;
  wire [          2*SIZE-1:1] free_found;
  wire [2*SIZE*TAG_W-1:TAG_W] free_node;
  wire [         ENTRIES-1:0] pick;
  wire [         ENTRIES-1:0] pick_above;
  wire [           TAG_W-1:0] pick_tag;
  wire [            ID_W-1:0] pick_id;
  wire                        pick_err;
  wire                        pick_fire;
  wire [         ENTRIES-1:0] pick_clear;
  wire [         ENTRIES-1:0] pred_clear;
  wire [           TAG_W-1:0] alloc_tail;
  wire                        alloc_linked;
  wire [           TAG_W-1:0] leave_tail;
  wire [           OPS_W-1:0] retire_ops;

  // Select the ID of a one-hot entry
  function [ID_W-1:0] select_id;
    input [ENTRIES-1:0] onehot;
    input [ENTRIES*ID_W-1:0] ids;
    integer index;
    begin
      select_id = {ID_W{1'b0}};
      for (index = 0; index < ENTRIES; index = index + 1) begin
        select_id = select_id | ({ID_W{onehot[index]}} & ids[index*ID_W+:ID_W]);
      end
    end
  endfunction

  genvar entry;

  // Mark entries that are done and oldest of their ID
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_ready
      assign ready_vec[entry] = live_reg[entry] & ~has_pred_reg[entry] & wdone_reg[entry] &
          (ops_reg[entry*OPS_W+:OPS_W] == {OPS_W{1'b0}});
    end
  endgenerate

  // Find the first ready entry at or above the pointer, the first ready entry
  // and the first free entry. The trees are heaps with leaves at SIZE, and the
  // pointer is kept as a mask of the entries at or above it.
  assign ready_high = ready_vec & rr_mask_reg;

  generate
    for (entry = 0; entry < SIZE; entry = entry + 1) begin : g_leaf
      if (entry < ENTRIES) begin : g_entry
        assign high_found[SIZE+entry] = ready_high[entry];
        assign any_found[SIZE+entry]  = ready_vec[entry];
        assign free_found[SIZE+entry] = ~live_reg[entry];
      end else begin : g_pad
        assign high_found[SIZE+entry] = 1'b0;
        assign any_found[SIZE+entry]  = 1'b0;
        assign free_found[SIZE+entry] = 1'b0;
      end
      assign high_node[(SIZE+entry)*TAG_W+:TAG_W] = entry[TAG_W-1:0];
      assign any_node[(SIZE+entry)*TAG_W+:TAG_W]  = entry[TAG_W-1:0];
      assign free_node[(SIZE+entry)*TAG_W+:TAG_W] = entry[TAG_W-1:0];
    end

    // Let the lower tag win at every node
    for (entry = 1; entry < SIZE; entry = entry + 1) begin : g_node
      assign high_found[entry] = high_found[2*entry] | high_found[2*entry+1];
      assign high_node[entry*TAG_W+:TAG_W] = high_found[2*entry] ?
          high_node[2*entry*TAG_W+:TAG_W] : high_node[(2*entry+1)*TAG_W+:TAG_W];
      assign any_found[entry] = any_found[2*entry] | any_found[2*entry+1];
      assign any_node[entry*TAG_W+:TAG_W] = any_found[2*entry] ?
          any_node[2*entry*TAG_W+:TAG_W] : any_node[(2*entry+1)*TAG_W+:TAG_W];
      assign free_found[entry] = free_found[2*entry] | free_found[2*entry+1];
      assign free_node[entry*TAG_W+:TAG_W] = free_found[2*entry] ?
          free_node[2*entry*TAG_W+:TAG_W] : free_node[(2*entry+1)*TAG_W+:TAG_W];
    end
  endgenerate

  // Pick round robin from the pointer upward
  assign pick_tag  = high_found[1] ? high_node[TAG_W+:TAG_W] : any_node[TAG_W+:TAG_W];
  assign pick_fire = any_found[1] & (~b_valid_reg | m_b_ready);

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_pick
      assign pick[entry] = ready_vec[entry] & (pick_tag == entry);
      if (entry == 0) begin : g_first
        assign pick_above[entry] = 1'b0;
      end else begin : g_above
        assign pick_above[entry] = (pick_tag < entry);
      end
    end
  endgenerate

  assign pick_id = select_id(pick, id_reg);
  assign pick_err = |(pick & err_reg);
  assign pick_clear = {ENTRIES{pick_fire}} & pick;

  // Release the successors of the leaving burst
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_pred
      assign pred_clear[entry] = pick_fire & (pred_reg[entry*TAG_W+:TAG_W] == pick_tag);
    end
  endgenerate

  // Find a free entry
  assign free_valid = free_found[1];
  assign free_tag = free_node[TAG_W+:TAG_W];

  // Link behind the youngest burst of the ID unless it leaves now or just left
  assign alloc_tail = tail_reg[s_alloc_id*TAG_W+:TAG_W];
  assign alloc_linked = tail_valid_reg[s_alloc_id] & ~(pick_fire & (alloc_tail == pick_tag)) &
      ~(leave_valid_reg & (alloc_tail == leave_tag_reg));
  assign leave_tail = tail_reg[leave_id_reg*TAG_W+:TAG_W];

  // Count down the retired burst
  assign retire_ops = ops_reg[s_retire_tag*OPS_W+:OPS_W] - 1'b1;

  // Update entries
  always @(*) begin
    live_next     = live_reg & ~pick_clear;
    err_next      = err_reg;
    wdone_next    = wdone_reg;
    has_pred_next = has_pred_reg & ~pred_clear;
    pred_next     = pred_reg;
    ops_next      = ops_reg;
    id_next       = id_reg;
    if (s_retire_valid) begin
      ops_next[s_retire_tag*OPS_W+:OPS_W] = retire_ops;
      err_next[s_retire_tag] = err_reg[s_retire_tag] | s_retire_err;
    end
    if (s_wlast_valid) begin
      wdone_next[s_wlast_tag] = 1'b1;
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
    rr_mask_next     = rr_mask_reg;
    leave_valid_next = pick_fire;
    leave_tag_next   = leave_tag_reg;
    leave_id_next    = leave_id_reg;
    if (pick_fire) begin
      b_valid_next   = 1'b1;
      b_id_next      = pick_id;
      b_err_next     = pick_err;
      rr_mask_next   = pick_above;
      leave_tag_next = pick_tag;
      leave_id_next  = pick_id;
    end
  end

  // Update control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg        <= {ENTRIES{1'b0}};
      has_pred_reg    <= {ENTRIES{1'b0}};
      wdone_reg       <= {ENTRIES{1'b0}};
      ops_reg         <= {(ENTRIES * OPS_W) {1'b0}};
      tail_valid_reg  <= {IDS{1'b0}};
      leave_valid_reg <= 1'b0;
      b_valid_reg     <= 1'b0;
      rr_mask_reg     <= {ENTRIES{1'b1}};
    end else begin
      live_reg        <= live_next;
      has_pred_reg    <= has_pred_next;
      wdone_reg       <= wdone_next;
      ops_reg         <= ops_next;
      tail_valid_reg  <= tail_valid_next;
      leave_valid_reg <= leave_valid_next;
      b_valid_reg     <= b_valid_next;
      rr_mask_reg     <= rr_mask_next;
    end
  end

  // Update entry fields
  always @(posedge clk) begin
    err_reg  <= err_next;
    pred_reg <= pred_next;
    id_reg   <= id_next;
    tail_reg <= tail_next;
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
