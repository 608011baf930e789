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
  localparam KEY_W = ID_W + 1;
  localparam TURN_LOW = (TAG_W > 2) ? (TAG_W - 2) / 2 : 0;
  localparam TURN_TOP = 1 << (TAG_W - 2 * TURN_LOW);
  localparam NODE_W = TAG_W + 1;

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

  // Last ID served, reset so that ID 0 has the first turn. It is loaded with
  // leave_id_reg but kept apart, so the tail lookup does not load the pick.
  reg  [            ID_W-1:0] last_id_reg;
  reg  [            ID_W-1:0] last_id_next;

  // Response register
  reg                         b_valid_reg;
  reg                         b_valid_next;
  reg  [            ID_W-1:0] b_id_reg;
  reg  [            ID_W-1:0] b_id_next;
  reg                         b_err_reg;
  reg                         b_err_next;

  wire [         ENTRIES-1:0] ready_vec;
  wire [          2*SIZE-1:1] free_found;
  wire [2*SIZE*TAG_W-1:TAG_W] free_node;
  wire [           TAG_W-1:0] pick_tag;
  wire [            ID_W-1:0] pick_id;
  wire                        pick_err;
  wire                        pick_fire;
  wire [         ENTRIES-1:0] leave_clear;
  wire [         ENTRIES-1:0] pred_clear;
  wire [           TAG_W-1:0] alloc_tail;
  wire                        alloc_linked;
  wire [           TAG_W-1:0] leave_tail;
  wire [           OPS_W-1:0] retire_ops;

  genvar entry;

  // Clear the burst picked in the previous cycle and release its successor.
  // Both wait for the registered pick so that the pick tree ends at registers.
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_leave
      assign leave_clear[entry] = leave_valid_reg & (leave_tag_reg == entry);
      assign pred_clear[entry] = leave_valid_reg &
          (pred_reg[entry*TAG_W+:TAG_W] == leave_tag_reg);
    end
  endgenerate

  // Mark entries that are done and oldest of their ID
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_ready
      assign ready_vec[entry] = live_reg[entry] & ~leave_clear[entry] &
          (~has_pred_reg[entry] | pred_clear[entry]) & wdone_reg[entry] &
          (ops_reg[entry*OPS_W+:OPS_W] == {OPS_W{1'b0}});
    end
  endgenerate

  // Pick the ready burst whose ID comes first after the last ID served. The
  // key of a ready burst is its ID behind a flag that puts the IDs up to the
  // last one served at the back, so the turn wraps at the top ID. The tree
  // has four-way nodes and an up to eight-way root, because the key compares
  // of a two-way tree do not fit in the period.
  genvar level;
  genvar index;

  generate
    for (level = 0; level <= TURN_LOW + 1; level = level + 1) begin : g_turn
      localparam WAYS = (level == TURN_LOW + 1) ? TURN_TOP : 4;
      localparam COUNT = (level == TURN_LOW + 1) ? 1 : SIZE >> (2 * level);
      wire [       COUNT-1:0] found;
      // verilator lint_off UNUSEDSIGNAL
      // The wrap flag of the root key is not read
      wire [ COUNT*KEY_W-1:0] key;
      // verilator lint_on UNUSEDSIGNAL
      wire [COUNT*NODE_W-1:0] node;

      // Leaves
      if (level == 0) begin : g_leaves
        for (index = 0; index < SIZE; index = index + 1) begin : g_leaf
          if (index < ENTRIES) begin : g_entry
            assign found[index] = ready_vec[index];
            assign key[index*KEY_W+:KEY_W] = {
              id_reg[index*ID_W+:ID_W] <= last_id_reg, id_reg[index*ID_W+:ID_W]
            };
            assign node[index*NODE_W+:NODE_W] = {err_reg[index], index[TAG_W-1:0]};
          end else begin : g_pad
            assign found[index] = 1'b0;
            assign key[index*KEY_W+:KEY_W] = {KEY_W{1'b1}};
            assign node[index*NODE_W+:NODE_W] = {NODE_W{1'b0}};
          end
        end

      // Nodes, where the lowest key wins, else the first child
      end else begin : g_nodes
        for (index = 0; index < COUNT; index = index + 1) begin : g_node
          wire [       WAYS-1:0] child_found;
          wire [ WAYS*KEY_W-1:0] child_key;
          wire [WAYS*NODE_W-1:0] child_node;
          reg  [       WAYS-1:0] wins;
          reg                    earlier;
          reg  [      KEY_W-1:0] win_key;
          reg  [     NODE_W-1:0] win_node;
          integer first;
          integer second;

          assign child_found = g_turn[level-1].found[index*WAYS+:WAYS];
          assign child_key   = g_turn[level-1].key[index*WAYS*KEY_W+:WAYS*KEY_W];
          assign child_node  = g_turn[level-1].node[index*WAYS*NODE_W+:WAYS*NODE_W];

          // Compare every pair of children once, then select the winner
          always @(*) begin
            wins = child_found;
            for (first = 0; first < WAYS; first = first + 1) begin
              for (second = first + 1; second < WAYS; second = second + 1) begin
                earlier = child_key[first*KEY_W+:KEY_W] <= child_key[second*KEY_W+:KEY_W];
                wins[first] = wins[first] & (~child_found[second] | earlier);
                wins[second] = wins[second] & (~child_found[first] | ~earlier);
              end
            end
            win_key  = {KEY_W{1'b0}};
            win_node = {NODE_W{1'b0}};
            for (first = 0; first < WAYS; first = first + 1) begin
              win_key  = win_key | ({KEY_W{wins[first]}} & child_key[first*KEY_W+:KEY_W]);
              win_node = win_node | ({NODE_W{wins[first]}} & child_node[first*NODE_W+:NODE_W]);
            end
          end

          assign found[index] = |child_found;
          assign key[index*KEY_W+:KEY_W] = win_key;
          assign node[index*NODE_W+:NODE_W] = win_node;
        end
      end
    end
  endgenerate

  assign pick_tag  = g_turn[TURN_LOW+1].node[TAG_W-1:0];
  assign pick_err  = g_turn[TURN_LOW+1].node[TAG_W];
  assign pick_id   = g_turn[TURN_LOW+1].key[ID_W-1:0];
  assign pick_fire = g_turn[TURN_LOW+1].found[0] & (~b_valid_reg | m_b_ready);

  // Find the first free entry, in a heap with leaves at SIZE
  generate
    for (entry = 0; entry < SIZE; entry = entry + 1) begin : g_free_leaf
      if (entry < ENTRIES) begin : g_entry
        assign free_found[SIZE+entry] = ~live_reg[entry];
      end else begin : g_pad
        assign free_found[SIZE+entry] = 1'b0;
      end
      assign free_node[(SIZE+entry)*TAG_W+:TAG_W] = entry[TAG_W-1:0];
    end

    for (entry = 1; entry < SIZE; entry = entry + 1) begin : g_free_node
      assign free_found[entry] = free_found[2*entry] | free_found[2*entry+1];
      assign free_node[entry*TAG_W+:TAG_W] = free_found[2*entry] ?
          free_node[2*entry*TAG_W+:TAG_W] : free_node[(2*entry+1)*TAG_W+:TAG_W];
    end
  endgenerate

  assign free_valid = free_found[1];
  assign free_tag = free_node[TAG_W+:TAG_W];

  // Link behind the youngest burst of the ID unless it is being cleared
  assign alloc_tail = tail_reg[s_alloc_id*TAG_W+:TAG_W];
  assign alloc_linked = tail_valid_reg[s_alloc_id] &
      ~(leave_valid_reg & (alloc_tail == leave_tag_reg));
  assign leave_tail = tail_reg[leave_id_reg*TAG_W+:TAG_W];

  // Count down the retired burst
  assign retire_ops = ops_reg[s_retire_tag*OPS_W+:OPS_W] - 1'b1;

  // Update entries
  always @(*) begin
    live_next     = live_reg & ~leave_clear;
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
    leave_valid_next = pick_fire;
    leave_tag_next   = leave_tag_reg;
    leave_id_next    = leave_id_reg;
    last_id_next     = last_id_reg;
    if (pick_fire) begin
      b_valid_next   = 1'b1;
      b_id_next      = pick_id;
      b_err_next     = pick_err;
      leave_tag_next = pick_tag;
      leave_id_next  = pick_id;
      last_id_next   = pick_id;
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
      last_id_reg     <= {ID_W{1'b1}};
      b_valid_reg     <= 1'b0;
    end else begin
      live_reg        <= live_next;
      has_pred_reg    <= has_pred_next;
      wdone_reg       <= wdone_next;
      ops_reg         <= ops_next;
      tail_valid_reg  <= tail_valid_next;
      leave_valid_reg <= leave_valid_next;
      last_id_reg     <= last_id_next;
      b_valid_reg     <= b_valid_next;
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
