// Conflict CAM and line chains

`include "tcb_defines.vh"

module tcb_conflict_cam #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128
) (
    input wire clk,
    input wire rst_n,

    // Write ingress insert
    input wire                        s_wins_valid,
    input wire [  $clog2(NUM_WT)-1:0] s_wins_idx,
    input wire [`TCB_LINE_ADDR_W-1:0] s_wins_addr,

    // Read ingress insert, ordered after a same-cycle write insert
    input wire                        s_rins_valid,
    input wire [  $clog2(NUM_RT)-1:0] s_rins_idx,
    input wire [`TCB_LINE_ADDR_W-1:0] s_rins_addr,

    // Link results, {read, index} predecessor
    output wire                        m_wlink_valid,
    output wire [  $clog2(NUM_WT)-1:0] m_wlink_idx,
    output wire                        m_wlink_head,
    output wire [$clog2(NUM_WT)+1-1:0] m_wlink_pred,
    output wire                        m_rlink_valid,
    output wire [  $clog2(NUM_RT)-1:0] m_rlink_idx,
    output wire                        m_rlink_head,
    output wire [$clog2(NUM_WT)+1-1:0] m_rlink_pred,

    // Chain heads, and the entries of a line whose insert has its link still on its way
    output wire [NUM_WT-1:0] head_w,
    output wire [NUM_RT-1:0] head_r,
    output wire [NUM_WT-1:0] insert_match_w,
    output wire [NUM_RT-1:0] insert_match_r,

    // Head removal
    input wire                      s_wleave_valid,
    input wire [$clog2(NUM_WT)-1:0] s_wleave_idx,
    input wire                      s_rleave_valid,
    input wire [$clog2(NUM_RT)-1:0] s_rleave_idx,

    // Snoop search, match vector one cycle later
    input  wire                        s_snp_valid,
    input  wire [`TCB_LINE_ADDR_W-1:0] s_snp_addr,
    output wire [          NUM_WT-1:0] snp_match_w,
    output wire [          NUM_RT-1:0] snp_match_r
);

  localparam IDX_W = $clog2(NUM_WT);
  localparam ENTRY_W = IDX_W + 1;
  localparam NUM_ENTRIES = NUM_WT + NUM_RT;
  localparam ADDR_W = `TCB_LINE_ADDR_W;

  integer e;

  // Chain state
  reg [NUM_ENTRIES-1:0] valid_reg;
  reg [NUM_ENTRIES-1:0] valid_next;
  reg [NUM_ENTRIES-1:0] head_reg;
  reg [NUM_ENTRIES-1:0] head_next;
  reg [NUM_ENTRIES-1:0] tail_reg;
  reg [NUM_ENTRIES-1:0] tail_next;
  reg [NUM_ENTRIES*ENTRY_W-1:0] succ_reg;
  reg [NUM_ENTRIES*ENTRY_W-1:0] succ_next;
  reg [NUM_ENTRIES*ADDR_W-1:0] addr_reg;
  reg [NUM_ENTRIES*ADDR_W-1:0] addr_next;

  // Compare stage
  reg cmp_w_valid_reg;
  reg [IDX_W-1:0] cmp_w_idx_reg;
  reg [ADDR_W-1:0] cmp_w_addr_reg;
  reg cmp_r_valid_reg;
  reg [IDX_W-1:0] cmp_r_idx_reg;
  reg [ADDR_W-1:0] cmp_r_addr_reg;

  // Resolve stage
  reg res_w_valid_reg;
  reg [IDX_W-1:0] res_w_idx_reg;
  reg [ADDR_W-1:0] res_w_addr_reg;
  reg [NUM_ENTRIES-1:0] res_w_match_reg;
  reg res_w_bypass_reg;
  reg [ENTRY_W-1:0] res_w_bypass_pred_reg;
  reg res_r_valid_reg;
  reg [IDX_W-1:0] res_r_idx_reg;
  reg [ADDR_W-1:0] res_r_addr_reg;
  reg [NUM_ENTRIES-1:0] res_r_match_reg;
  reg res_r_bypass_reg;
  reg [ENTRY_W-1:0] res_r_bypass_pred_reg;
  reg res_r_after_w_reg;

  // Link results
  reg wlink_valid_reg;
  reg [IDX_W-1:0] wlink_idx_reg;
  reg wlink_head_reg;
  reg [ENTRY_W-1:0] wlink_pred_reg;
  reg wlink_head_next;
  reg [ENTRY_W-1:0] wlink_pred_next;
  reg rlink_valid_reg;
  reg [IDX_W-1:0] rlink_idx_reg;
  reg rlink_head_reg;
  reg [ENTRY_W-1:0] rlink_pred_reg;
  reg rlink_head_next;
  reg [ENTRY_W-1:0] rlink_pred_next;

  // Snoop match
  reg [NUM_ENTRIES-1:0] snp_match_reg;
  reg [NUM_ENTRIES-1:0] snp_match_next;

  wire [ENTRY_W-1:0] w_entry = {1'b0, res_w_idx_reg};
  wire [ENTRY_W-1:0] r_entry = {1'b1, res_r_idx_reg};
  wire [ENTRY_W-1:0] wleave_entry = {1'b0, s_wleave_idx};
  wire [ENTRY_W-1:0] rleave_entry = {1'b1, s_rleave_idx};

  // Capture inserts
  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_w_valid_reg <= 1'b0;
      cmp_r_valid_reg <= 1'b0;
    end else begin
      cmp_w_valid_reg <= s_wins_valid;
      cmp_r_valid_reg <= s_rins_valid;
    end
  end

  always @(posedge clk) begin
    cmp_w_idx_reg  <= s_wins_idx;
    cmp_w_addr_reg <= s_wins_addr;
    cmp_r_idx_reg  <= s_rins_idx;
    cmp_r_addr_reg <= s_rins_addr;
  end

  // Compare against the table
  // Matches are qualified by valid now, because an index that is being
  // re-inserted keeps its old line in the table until the resolve stage.
  wire [NUM_ENTRIES-1:0] res_w_match_next;
  wire [NUM_ENTRIES-1:0] res_r_match_next;

  tcb_cam_compare #(
      .ENTRIES(NUM_ENTRIES),
      .KEY_W  (ADDR_W)
  ) u_w_compare (
      .key(cmp_w_addr_reg),
      .entry_keys(addr_reg),
      .entry_valid(valid_reg),
      .match(res_w_match_next)
  );

  tcb_cam_compare #(
      .ENTRIES(NUM_ENTRIES),
      .KEY_W  (ADDR_W)
  ) u_r_compare (
      .key(cmp_r_addr_reg),
      .entry_keys(addr_reg),
      .entry_valid(valid_reg),
      .match(res_r_match_next)
  );

  // Compare against the resolve stage
  // The resolve stage writes the table at the end of this cycle, so its
  // inserts are invisible to the table compare and are bypassed here. Its
  // read insert is younger than its write insert and wins.
  wire w_hit_res_w = res_w_valid_reg & (cmp_w_addr_reg == res_w_addr_reg);
  wire w_hit_res_r = res_r_valid_reg & (cmp_w_addr_reg == res_r_addr_reg);
  wire r_hit_res_w = res_w_valid_reg & (cmp_r_addr_reg == res_w_addr_reg);
  wire r_hit_res_r = res_r_valid_reg & (cmp_r_addr_reg == res_r_addr_reg);

  reg res_w_bypass_next;
  reg [ENTRY_W-1:0] res_w_bypass_pred_next;
  reg res_r_bypass_next;
  reg [ENTRY_W-1:0] res_r_bypass_pred_next;
  reg res_r_after_w_next;

  always @(*) begin
    res_w_bypass_next = w_hit_res_w | w_hit_res_r;
    res_w_bypass_pred_next = w_hit_res_r ? r_entry : w_entry;
    res_r_bypass_next = r_hit_res_w | r_hit_res_r;
    res_r_bypass_pred_next = r_hit_res_r ? r_entry : w_entry;
    res_r_after_w_next = cmp_w_valid_reg & (cmp_r_addr_reg == cmp_w_addr_reg);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      res_w_valid_reg <= 1'b0;
      res_r_valid_reg <= 1'b0;
    end else begin
      res_w_valid_reg <= cmp_w_valid_reg;
      res_r_valid_reg <= cmp_r_valid_reg;
    end
  end

  always @(posedge clk) begin
    res_w_idx_reg <= cmp_w_idx_reg;
    res_w_addr_reg <= cmp_w_addr_reg;
    res_w_match_reg <= res_w_match_next;
    res_w_bypass_reg <= res_w_bypass_next;
    res_w_bypass_pred_reg <= res_w_bypass_pred_next;
    res_r_idx_reg <= cmp_r_idx_reg;
    res_r_addr_reg <= cmp_r_addr_reg;
    res_r_match_reg <= res_r_match_next;
    res_r_bypass_reg <= res_r_bypass_next;
    res_r_bypass_pred_reg <= res_r_bypass_pred_next;
    res_r_after_w_reg <= res_r_after_w_next;
  end

  // Find the tails
  wire w_tail_found;
  wire [ENTRY_W-1:0] w_tail_entry;
  wire r_tail_found;
  wire [ENTRY_W-1:0] r_tail_entry;

  tcb_cam_encode #(
      .ENTRIES(NUM_ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_w_tail (
      .onehot(res_w_match_reg & valid_reg & tail_reg),
      .any(w_tail_found),
      .index(w_tail_entry)
  );

  tcb_cam_encode #(
      .ENTRIES(NUM_ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_r_tail (
      .onehot(res_r_match_reg & valid_reg & tail_reg),
      .any(r_tail_found),
      .index(r_tail_entry)
  );

  // Pick the predecessors
  // A predecessor that leaves in this cycle was the line's only entry, so
  // the insert becomes head instead of linking behind it.
  wire w_found = res_w_bypass_reg | w_tail_found;
  wire [ENTRY_W-1:0] w_pred = res_w_bypass_reg ? res_w_bypass_pred_reg : w_tail_entry;
  wire w_pred_leaves = (s_wleave_valid & (w_pred == wleave_entry)) |
                       (s_rleave_valid & (w_pred == rleave_entry));
  wire w_head = ~w_found | w_pred_leaves;

  wire r_found = res_r_after_w_reg | res_r_bypass_reg | r_tail_found;
  wire [ENTRY_W-1:0] r_pred = res_r_after_w_reg ? w_entry :
                              res_r_bypass_reg ? res_r_bypass_pred_reg : r_tail_entry;
  wire r_pred_leaves = ~res_r_after_w_reg &
                       ((s_wleave_valid & (r_pred == wleave_entry)) |
                        (s_rleave_valid & (r_pred == rleave_entry)));
  wire r_head = ~r_found | r_pred_leaves;

  // Decode entry updates
  wire [NUM_ENTRIES-1:0] w_insert_vec;
  wire [NUM_ENTRIES-1:0] r_insert_vec;
  wire [NUM_ENTRIES-1:0] w_link_vec;
  wire [NUM_ENTRIES-1:0] r_link_vec;
  wire [NUM_ENTRIES-1:0] wleave_vec;
  wire [NUM_ENTRIES-1:0] rleave_vec;
  wire [NUM_ENTRIES-1:0] wpromote_vec;
  wire [NUM_ENTRIES-1:0] rpromote_vec;

  wire [ENTRY_W-1:0] wleave_succ = succ_reg[wleave_entry*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] rleave_succ = succ_reg[rleave_entry*ENTRY_W+:ENTRY_W];
  wire wpromote = s_wleave_valid & ~tail_reg[wleave_entry];
  wire rpromote = s_rleave_valid & ~tail_reg[rleave_entry];

  tcb_cam_decode #(
      .ENTRIES(NUM_ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_w_insert (
      .valid (res_w_valid_reg),
      .index (w_entry),
      .onehot(w_insert_vec)
  );

  tcb_cam_decode #(
      .ENTRIES(NUM_ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_r_insert (
      .valid (res_r_valid_reg),
      .index (r_entry),
      .onehot(r_insert_vec)
  );

  tcb_cam_decode #(
      .ENTRIES(NUM_ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_w_link (
      .valid (res_w_valid_reg & w_found),
      .index (w_pred),
      .onehot(w_link_vec)
  );

  tcb_cam_decode #(
      .ENTRIES(NUM_ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_r_link (
      .valid (res_r_valid_reg & r_found),
      .index (r_pred),
      .onehot(r_link_vec)
  );

  tcb_cam_decode #(
      .ENTRIES(NUM_ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_wleave (
      .valid (s_wleave_valid),
      .index (wleave_entry),
      .onehot(wleave_vec)
  );

  tcb_cam_decode #(
      .ENTRIES(NUM_ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_rleave (
      .valid (s_rleave_valid),
      .index (rleave_entry),
      .onehot(rleave_vec)
  );

  tcb_cam_decode #(
      .ENTRIES(NUM_ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_wpromote (
      .valid (wpromote),
      .index (wleave_succ),
      .onehot(wpromote_vec)
  );

  tcb_cam_decode #(
      .ENTRIES(NUM_ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_rpromote (
      .valid (rpromote),
      .index (rleave_succ),
      .onehot(rpromote_vec)
  );

  // A predecessor that leaves still gets its link written. It is invalid
  // from the next cycle on, so the link is never followed.
  wire [NUM_ENTRIES-1:0] leave_vec = wleave_vec | rleave_vec;
  wire w_tail_new = ~(res_r_valid_reg & res_r_after_w_reg);

  // Update chain flags
  always @(*) begin
    valid_next = (valid_reg & ~leave_vec) | w_insert_vec | r_insert_vec;
    head_next = (head_reg & ~leave_vec) | wpromote_vec | rpromote_vec |
                (w_insert_vec & {NUM_ENTRIES{w_head}}) |
                (r_insert_vec & {NUM_ENTRIES{r_head}});
    tail_next = (tail_reg & ~leave_vec & ~w_link_vec & ~r_link_vec) |
                (w_insert_vec & {NUM_ENTRIES{w_tail_new}}) | r_insert_vec;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {NUM_ENTRIES{1'b0}};
      head_reg  <= {NUM_ENTRIES{1'b0}};
      tail_reg  <= {NUM_ENTRIES{1'b0}};
    end else begin
      valid_reg <= valid_next;
      head_reg  <= head_next;
      tail_reg  <= tail_next;
    end
  end

  // Update links and addresses
  always @(*) begin
    succ_next = succ_reg;
    addr_next = addr_reg;
    for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
      if (w_link_vec[e]) begin
        succ_next[e*ENTRY_W+:ENTRY_W] = w_entry;
      end
      if (r_link_vec[e]) begin
        succ_next[e*ENTRY_W+:ENTRY_W] = r_entry;
      end
      if (w_insert_vec[e]) begin
        addr_next[e*ADDR_W+:ADDR_W] = res_w_addr_reg;
      end
      if (r_insert_vec[e]) begin
        addr_next[e*ADDR_W+:ADDR_W] = res_r_addr_reg;
      end
    end
  end

  always @(posedge clk) begin
    succ_reg <= succ_next;
    addr_reg <= addr_next;
  end

  // Report links
  always @(*) begin
    wlink_head_next = w_head;
    wlink_pred_next = w_head ? {ENTRY_W{1'b0}} : w_pred;
    rlink_head_next = r_head;
    rlink_pred_next = r_head ? {ENTRY_W{1'b0}} : r_pred;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wlink_valid_reg <= 1'b0;
      rlink_valid_reg <= 1'b0;
    end else begin
      wlink_valid_reg <= res_w_valid_reg;
      rlink_valid_reg <= res_r_valid_reg;
    end
  end

  always @(posedge clk) begin
    wlink_idx_reg  <= res_w_idx_reg;
    wlink_head_reg <= wlink_head_next;
    wlink_pred_reg <= wlink_pred_next;
    rlink_idx_reg  <= res_r_idx_reg;
    rlink_head_reg <= rlink_head_next;
    rlink_pred_reg <= rlink_pred_next;
  end

  // Flag the lines of recent inserts
  // An insert made two or three cycles ago is in the resolve stage or returns
  // its link now, so it can still link behind a tail of its line whose leave a
  // tracker picks in this cycle. The entries it matched in the table are
  // flagged for both cycles.
  wire [NUM_ENTRIES-1:0] match_resolving = (res_w_match_reg & {NUM_ENTRIES{res_w_valid_reg}}) |
                                           (res_r_match_reg & {NUM_ENTRIES{res_r_valid_reg}});
  reg [NUM_ENTRIES-1:0] match_linking_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      match_linking_reg <= {NUM_ENTRIES{1'b0}};
    end else begin
      match_linking_reg <= match_resolving;
    end
  end

  wire [NUM_ENTRIES-1:0] insert_match = match_resolving | match_linking_reg;

  // Search for the snoop
  // The vector shows the table as it stands in the next cycle: entries that
  // leave now are dropped and entries the resolve stage writes now are added.
  wire [NUM_ENTRIES-1:0] snp_table_match;

  tcb_cam_compare #(
      .ENTRIES(NUM_ENTRIES),
      .KEY_W  (ADDR_W)
  ) u_snp_compare (
      .key(s_snp_addr),
      .entry_keys(addr_reg),
      .entry_valid(valid_reg),
      .match(snp_table_match)
  );

  wire snp_hit_w = res_w_addr_reg == s_snp_addr;
  wire snp_hit_r = res_r_addr_reg == s_snp_addr;

  always @(*) begin
    snp_match_next = {NUM_ENTRIES{s_snp_valid}} &
                     ((snp_table_match & ~leave_vec) |
                      (w_insert_vec & {NUM_ENTRIES{snp_hit_w}}) |
                      (r_insert_vec & {NUM_ENTRIES{snp_hit_r}}));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      snp_match_reg <= {NUM_ENTRIES{1'b0}};
    end else begin
      snp_match_reg <= snp_match_next;
    end
  end

  // Drive outputs
  assign m_wlink_valid = wlink_valid_reg;
  assign m_wlink_idx = wlink_idx_reg;
  assign m_wlink_head = wlink_head_reg;
  assign m_wlink_pred = wlink_pred_reg;
  assign m_rlink_valid = rlink_valid_reg;
  assign m_rlink_idx = rlink_idx_reg;
  assign m_rlink_head = rlink_head_reg;
  assign m_rlink_pred = rlink_pred_reg;
  assign head_w = head_reg[NUM_WT-1:0];
  assign head_r = head_reg[NUM_ENTRIES-1:NUM_WT];
  assign insert_match_w = insert_match[NUM_WT-1:0];
  assign insert_match_r = insert_match[NUM_ENTRIES-1:NUM_WT];
  assign snp_match_w = snp_match_reg[NUM_WT-1:0];
  assign snp_match_r = snp_match_reg[NUM_ENTRIES-1:NUM_WT];

endmodule
