// Conflict CAM checker

module tcb_conflict_cam_chk #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128,
    localparam IDX_W = $clog2(NUM_WT),
    localparam ENTRY_W = IDX_W + 1,
    localparam NUM_ENTRIES = NUM_WT + NUM_RT,
    localparam ADDR_W = 42
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic              s_wins_valid,
    input logic [ IDX_W-1:0] s_wins_idx,
    input logic [ADDR_W-1:0] s_wins_addr,
    input logic              s_rins_valid,
    input logic [ IDX_W-1:0] s_rins_idx,
    input logic [ADDR_W-1:0] s_rins_addr,
    input logic              m_wlink_valid,
    input logic [ IDX_W-1:0] m_wlink_idx,
    input logic              m_wlink_head,
    input logic              m_rlink_valid,
    input logic [ IDX_W-1:0] m_rlink_idx,
    input logic              m_rlink_head,
    input logic [NUM_WT-1:0] head_w,
    input logic [NUM_RT-1:0] head_r,
    input logic [NUM_WT-1:0] insert_match_w,
    input logic [NUM_RT-1:0] insert_match_r,
    input logic              s_wleave_valid,
    input logic [ IDX_W-1:0] s_wleave_idx,
    input logic              s_rleave_valid,
    input logic [ IDX_W-1:0] s_rleave_idx,
    input logic              s_snp_valid,
    input logic [ADDR_W-1:0] s_snp_addr,
    input logic [NUM_WT-1:0] snp_match_w,
    input logic [NUM_RT-1:0] snp_match_r,

    // Chain state
    input logic [        NUM_ENTRIES-1:0] valid_reg,
    input logic [        NUM_ENTRIES-1:0] head_reg,
    input logic [        NUM_ENTRIES-1:0] tail_reg,
    input logic [NUM_ENTRIES*ENTRY_W-1:0] succ_reg,
    input logic [ NUM_ENTRIES*ADDR_W-1:0] addr_reg,

    // Pipeline
    input logic                   cmp_w_valid_reg,
    input logic [      IDX_W-1:0] cmp_w_idx_reg,
    input logic                   cmp_r_valid_reg,
    input logic [      IDX_W-1:0] cmp_r_idx_reg,
    input logic                   res_w_valid_reg,
    input logic [      IDX_W-1:0] res_w_idx_reg,
    input logic [NUM_ENTRIES-1:0] res_w_match_reg,
    input logic                   res_r_valid_reg,
    input logic [      IDX_W-1:0] res_r_idx_reg,
    input logic [NUM_ENTRIES-1:0] res_r_match_reg
);

  localparam LINK_LATENCY = 3;

  function automatic logic [ENTRY_W-1:0] succ_of(input int entry);
    return succ_reg[entry*ENTRY_W+:ENTRY_W];
  endfunction

  function automatic logic [ADDR_W-1:0] addr_of(input int entry);
    return addr_reg[entry*ADDR_W+:ADDR_W];
  endfunction

  // Check the configuration
  initial begin
    assert (NUM_WT == NUM_RT && NUM_WT == (1 << IDX_W))
    else $fatal(1, "tcb_conflict_cam needs NUM_WT == NUM_RT, a power of two");
  end

  // Walk the chains
  // Every valid entry that is not a tail links to a valid non-head entry of
  // its own line, each non-head has exactly one predecessor, and the walks
  // from the heads cover every valid entry, which rules out cycles.
  logic links_ok;
  logic heads_ok;
  int pred_count[NUM_ENTRIES];
  int walked;
  int valid_count;
  int head_count;
  logic [ADDR_W-1:0] head_line[NUM_ENTRIES];

  always_comb begin
    int   cursor;
    int   successor;
    logic done;
    cursor = 0;
    successor = 0;
    done = 1'b0;
    links_ok = 1'b1;
    heads_ok = 1'b1;
    walked = 0;
    valid_count = 0;
    head_count = 0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      pred_count[e] = 0;
      head_line[e]  = '0;
    end

    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (valid_reg[e] && !tail_reg[e]) begin
        successor = int'(succ_of(e));
        pred_count[successor]++;
        if (!valid_reg[successor] || head_reg[successor] || addr_of(successor) != addr_of(e)) begin
          links_ok = 1'b0;
        end
      end
    end

    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (valid_reg[e]) begin
        valid_count++;
        if (pred_count[e] != (head_reg[e] ? 0 : 1)) links_ok = 1'b0;
      end else if (pred_count[e] != 0) begin
        links_ok = 1'b0;
      end
    end

    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (valid_reg[e] && head_reg[e]) begin
        head_line[head_count] = addr_of(e);
        head_count++;
        cursor = e;
        done   = 1'b0;
        for (int step = 0; step < NUM_ENTRIES; step++) begin
          if (!done) begin
            walked++;
            if (tail_reg[cursor]) done = 1'b1;
            else cursor = int'(succ_of(cursor));
          end
        end
      end
    end
    if (walked != valid_count) links_ok = 1'b0;

    for (int i = 0; i < head_count; i++) begin
      for (int j = i + 1; j < head_count; j++) begin
        if (head_line[i] == head_line[j]) heads_ok = 1'b0;
      end
    end
  end

  // Follow the snoop and the leaves
  logic                   snp_valid_q;
  logic [     ADDR_W-1:0] snp_addr_q;
  logic [NUM_ENTRIES-1:0] snp_expect;
  logic [    ENTRY_W-1:0] wleave_entry;
  logic [    ENTRY_W-1:0] rleave_entry;
  logic [NUM_ENTRIES-1:0] leave_vec;

  always_ff @(posedge clk) begin
    snp_valid_q <= rst_n && s_snp_valid;
    snp_addr_q  <= s_snp_addr;
  end

  always_comb begin
    wleave_entry = {1'b0, s_wleave_idx};
    rleave_entry = {1'b1, s_rleave_idx};
    leave_vec = '0;
    if (s_wleave_valid) leave_vec[wleave_entry] = 1'b1;
    if (s_rleave_valid) leave_vec[rleave_entry] = 1'b1;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      snp_expect[e] = snp_valid_q && valid_reg[e] && addr_of(e) == snp_addr_q;
    end
  end

  // Chain invariants
  a_flags_need_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ((head_reg | tail_reg) & ~valid_reg) == '0);

  a_links :
  assert property (@(posedge clk) disable iff (!rst_n) links_ok);

  a_one_head_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) heads_ok);

  a_heads_registered :
  assert property (@(posedge clk) disable iff (!rst_n) {head_r, head_w} == head_reg);

  a_head_stays :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ($past(
      head_reg & ~leave_vec
  ) & ~head_reg) == '0);

  a_one_tail_found_w :
  assert property (@(posedge clk) disable iff (!rst_n) res_w_valid_reg |-> $onehot0(
      res_w_match_reg & valid_reg & tail_reg
  ));

  a_one_tail_found_r :
  assert property (@(posedge clk) disable iff (!rst_n) res_r_valid_reg |-> $onehot0(
      res_r_match_reg & valid_reg & tail_reg
  ));

  // Leave rules
  a_wleave_head :
  assert property (@(posedge clk) disable iff (!rst_n) s_wleave_valid |-> head_w[s_wleave_idx]);

  a_rleave_head :
  assert property (@(posedge clk) disable iff (!rst_n) s_rleave_valid |-> head_r[s_rleave_idx]);

  a_leaves_apart :
  assert property (@(posedge clk) disable iff (!rst_n) s_wleave_valid && s_rleave_valid |-> addr_of(
      int'(wleave_entry)
  ) != addr_of(
      int'(rleave_entry)
  ));

  a_wleave_promotes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_wleave_valid && !tail_reg[wleave_entry] |=>
                   head_reg[$past(
      succ_of(int'(wleave_entry))
  )]);

  a_rleave_promotes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_rleave_valid && !tail_reg[rleave_entry] |=>
                   head_reg[$past(
      succ_of(int'(rleave_entry))
  )]);

  // Insert rules
  a_wins_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_wins_valid |-> !valid_reg[{1'b0, s_wins_idx}] &&
                   !(cmp_w_valid_reg && cmp_w_idx_reg == s_wins_idx) &&
                   !(res_w_valid_reg && res_w_idx_reg == s_wins_idx));

  a_rins_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_rins_valid |-> !valid_reg[{1'b1, s_rins_idx}] &&
                   !(cmp_r_valid_reg && cmp_r_idx_reg == s_rins_idx) &&
                   !(res_r_valid_reg && res_r_idx_reg == s_rins_idx));

  // Link results
  a_wlink_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_wins_valid |-> ##LINK_LATENCY m_wlink_valid &&
                   m_wlink_idx == $past(
      s_wins_idx, LINK_LATENCY
  ));

  a_rlink_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_rins_valid |-> ##LINK_LATENCY m_rlink_valid &&
                   m_rlink_idx == $past(
      s_rins_idx, LINK_LATENCY
  ));

  a_wlink_only_after_insert :
  assert property (@(posedge clk) disable iff (!rst_n) m_wlink_valid |-> $past(
      s_wins_valid, LINK_LATENCY
  ));

  a_rlink_only_after_insert :
  assert property (@(posedge clk) disable iff (!rst_n) m_rlink_valid |-> $past(
      s_rins_valid, LINK_LATENCY
  ));

  a_wlink_head_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_wlink_valid |-> valid_reg[{1'b0, m_wlink_idx}] &&
                   head_w[m_wlink_idx] == m_wlink_head);

  a_rlink_head_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_rlink_valid |-> valid_reg[{1'b1, m_rlink_idx}] &&
                   head_r[m_rlink_idx] == m_rlink_head);

  // Lines of recent inserts
  // An insert made out of reset flags, two and three cycles later, every
  // entry that held its line in the table in the cycle after the insert.
  logic                   ins_w_valid_q;
  logic [     ADDR_W-1:0] ins_w_addr_q;
  logic                   ins_r_valid_q;
  logic [     ADDR_W-1:0] ins_r_addr_q;
  logic [NUM_ENTRIES-1:0] ins_table_hit;
  logic [NUM_ENTRIES-1:0] ins_resolving_q;
  logic [NUM_ENTRIES-1:0] ins_linking_q;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      ins_table_hit[e] = valid_reg[e] && (ins_w_valid_q && addr_of(e) == ins_w_addr_q ||
                                          ins_r_valid_q && addr_of(e) == ins_r_addr_q);
    end
  end

  always_ff @(posedge clk) begin
    ins_w_valid_q <= rst_n && s_wins_valid;
    ins_w_addr_q <= s_wins_addr;
    ins_r_valid_q <= rst_n && s_rins_valid;
    ins_r_addr_q <= s_rins_addr;
    ins_resolving_q <= rst_n ? ins_table_hit : '0;
    ins_linking_q <= rst_n ? ins_resolving_q : '0;
  end

  a_insert_match :
  assert property (@(posedge clk) disable iff (!rst_n)
                   {insert_match_r, insert_match_w} == (ins_resolving_q | ins_linking_q));

  // Snoop match
  a_snoop_exact :
  assert property (@(posedge clk) disable iff (!rst_n) {snp_match_r, snp_match_w} == snp_expect);

endmodule

bind tcb_conflict_cam tcb_conflict_cam_chk #(
    .NUM_WT(NUM_WT),
    .NUM_RT(NUM_RT)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_wins_valid(s_wins_valid),
    .s_wins_idx(s_wins_idx),
    .s_wins_addr(s_wins_addr),
    .s_rins_valid(s_rins_valid),
    .s_rins_idx(s_rins_idx),
    .s_rins_addr(s_rins_addr),
    .m_wlink_valid(m_wlink_valid),
    .m_wlink_idx(m_wlink_idx),
    .m_wlink_head(m_wlink_head),
    .m_rlink_valid(m_rlink_valid),
    .m_rlink_idx(m_rlink_idx),
    .m_rlink_head(m_rlink_head),
    .head_w(head_w),
    .head_r(head_r),
    .insert_match_w(insert_match_w),
    .insert_match_r(insert_match_r),
    .s_wleave_valid(s_wleave_valid),
    .s_wleave_idx(s_wleave_idx),
    .s_rleave_valid(s_rleave_valid),
    .s_rleave_idx(s_rleave_idx),
    .s_snp_valid(s_snp_valid),
    .s_snp_addr(s_snp_addr),
    .snp_match_w(snp_match_w),
    .snp_match_r(snp_match_r),
    .valid_reg(valid_reg),
    .head_reg(head_reg),
    .tail_reg(tail_reg),
    .succ_reg(succ_reg),
    .addr_reg(addr_reg),
    .cmp_w_valid_reg(cmp_w_valid_reg),
    .cmp_w_idx_reg(cmp_w_idx_reg),
    .cmp_r_valid_reg(cmp_r_valid_reg),
    .cmp_r_idx_reg(cmp_r_idx_reg),
    .res_w_valid_reg(res_w_valid_reg),
    .res_w_idx_reg(res_w_idx_reg),
    .res_w_match_reg(res_w_match_reg),
    .res_r_valid_reg(res_r_valid_reg),
    .res_r_idx_reg(res_r_idx_reg),
    .res_r_match_reg(res_r_match_reg)
);
