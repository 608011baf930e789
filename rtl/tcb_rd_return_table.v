// R order table

`include "tcb_defines.vh"

module tcb_rd_return_table #(
    parameter NUM_RT  = 128,
    parameter ENTRIES = NUM_RT
) (
    input wire clk,
    input wire rst_n,

    // Entries taken at acceptance, the atomic AW older in a tie
    output wire                       ord_room,
    output wire [$clog2(ENTRIES)-1:0] ord_tag,
    input  wire                       s_ord_valid,
    input  wire [  `TCB_AXI_ID_W-1:0] s_ord_id,
    input  wire                       s_ord_refused,
    input  wire [ `TCB_AXI_LEN_W-1:0] s_ord_len,
    output wire [$clog2(ENTRIES)-1:0] aord_tag,
    input  wire                       s_aord_valid,
    input  wire [  `TCB_AXI_ID_W-1:0] s_aord_id,
    input  wire                       s_aord_refused,
    input  wire [    `TCB_OPND_W-1:0] s_aord_opnd,

    // First line op of a read burst allocated
    input wire                       s_first_valid,
    input wire [$clog2(ENTRIES)-1:0] s_first_rtag,
    input wire [ $clog2(NUM_RT)-1:0] s_first_idx,

    // Line ops and operand entries with their data
    input wire [           NUM_RT-1:0] ret_ready_vec,
    input wire [`TCB_OPND_ENTRIES-1:0] aret_ready_vec,

    // Next burst for the R channel
    output wire                       m_start_valid,
    input  wire                       m_start_take,
    output wire [   `TCB_RKIND_W-1:0] m_start_kind,
    output wire [$clog2(ENTRIES)-1:0] m_start_rtag,
    output wire [  `TCB_AXI_ID_W-1:0] m_start_id,
    output wire [ $clog2(NUM_RT)-1:0] m_start_idx,
    output wire [ `TCB_AXI_LEN_W-1:0] m_start_len,
    output wire [    `TCB_OPND_W-1:0] m_start_opnd,

    // Last line op of a burst moved on
    input wire                       s_leave_valid,
    input wire [$clog2(ENTRIES)-1:0] s_leave_tag,

    output wire empty
);

  localparam TAG_W = $clog2(ENTRIES);
  localparam RT_IDX_W = $clog2(NUM_RT);
  localparam ID_W = `TCB_AXI_ID_W;
  localparam LEN_W = `TCB_AXI_LEN_W;
  localparam KIND_W = `TCB_RKIND_W;
  localparam OPND_W = `TCB_OPND_W;
  localparam COUNT_W = TAG_W + 1;
  localparam CANDS = NUM_RT + ENTRIES;
  localparam CAND_W = $clog2(CANDS);
  localparam [COUNT_W-1:0] ALL_FREE = ENTRIES[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ROOM = 2;
  localparam [CAND_W-1:0] ENTRY_BASE = NUM_RT[CAND_W-1:0];

  // Entries
  reg  [         ENTRIES-1:0] live_reg;
  reg  [         ENTRIES-1:0] live_next;
  reg  [  ENTRIES*KIND_W-1:0] kind_reg;
  reg  [  ENTRIES*KIND_W-1:0] kind_next;
  reg  [    ENTRIES*ID_W-1:0] id_reg;
  reg  [    ENTRIES*ID_W-1:0] id_next;
  reg  [         ENTRIES-1:0] has_pred_reg;
  reg  [         ENTRIES-1:0] has_pred_next;
  reg  [   ENTRIES*TAG_W-1:0] pred_reg;
  reg  [   ENTRIES*TAG_W-1:0] pred_next;
  reg  [   ENTRIES*LEN_W-1:0] len_reg;
  reg  [   ENTRIES*LEN_W-1:0] len_next;
  reg  [  ENTRIES*OPND_W-1:0] opnd_reg;
  reg  [  ENTRIES*OPND_W-1:0] opnd_next;
  reg  [         ENTRIES-1:0] picked_reg;
  reg  [         ENTRIES-1:0] picked_next;
  reg  [         ENTRIES-1:0] first_valid_reg;
  reg  [         ENTRIES-1:0] first_valid_next;
  reg  [ENTRIES*RT_IDX_W-1:0] first_idx_reg;
  reg  [ENTRIES*RT_IDX_W-1:0] first_idx_next;
  reg  [         ENTRIES-1:0] young_reg;
  reg  [         ENTRIES-1:0] young_next;

  // Read trackers holding the first line op of a burst that is oldest of its ID
  reg  [          NUM_RT-1:0] cand_read_reg;
  reg  [          NUM_RT-1:0] cand_read_next;
  reg  [    NUM_RT*TAG_W-1:0] track_tag_reg;
  reg  [    NUM_RT*TAG_W-1:0] track_tag_next;

  reg  [         COUNT_W-1:0] free_count_reg;
  reg  [         COUNT_W-1:0] free_count_next;
  reg                         room_reg;
  reg  [           CANDS-1:0] rr_mask_reg;

  // verilator lint_off UNUSEDSIGNAL
  // The free count gates every allocation, so the finders always find
  wire                        low_found;
  wire                        high_found;
  // Candidate numbers above the read trackers name entries
  wire [          CAND_W-1:0] pick_entry;
  // verilator lint_on UNUSEDSIGNAL
  wire [           TAG_W-1:0] low_tag;
  wire [           TAG_W-1:0] high_rev;
  wire [         ENTRIES-1:0] free_rev;
  wire [         ENTRIES-1:0] pred_clear;
  wire [         ENTRIES-1:0] entry_ready;
  wire [         ENTRIES-1:0] cand_entry;
  wire [           CANDS-1:0] request;
  wire                        pick_found;
  wire [           CANDS-1:0] pick;
  wire [          CAND_W-1:0] pick_idx;
  wire [           CANDS-1:0] rr_mask_next;
  wire                        pick_read;
  wire [           TAG_W-1:0] rr_tag;
  wire [           TAG_W-1:0] pick_tag;
  wire [         ENTRIES-1:0] leave_hot;
  wire [         ENTRIES-1:0] aw_match;
  wire [         ENTRIES-1:0] ar_match;
  reg  [           TAG_W-1:0] aw_tail;
  reg  [           TAG_W-1:0] ar_tail;
  wire                        aw_linked;
  wire                        ar_linked;
  wire                        ar_behind_aw;
  wire                        first_head;
  wire [         ENTRIES-1:0] succ_hit;
  reg  [           TAG_W-1:0] succ_tag;
  reg                         succ_read;
  reg  [        RT_IDX_W-1:0] succ_idx;
  wire                        succ_ready;
  wire                        succ_go;
  wire                        succ_take;
  wire [         ENTRIES-1:0] take_entry;

  genvar entry;
  integer index;
  integer scan;

  // Find free entries from both ends
  tcb_find_first #(
      .N(ENTRIES)
  ) u_free_low (
      .req  (~live_reg),
      .found(low_found),
      .idx  (low_tag)
  );

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_rev
      assign free_rev[entry] = ~live_reg[ENTRIES-1-entry];
    end
  endgenerate

  tcb_find_first #(
      .N(ENTRIES)
  ) u_free_high (
      .req  (free_rev),
      .found(high_found),
      .idx  (high_rev)
  );

  assign ord_room = room_reg;
  assign ord_tag  = low_tag;

  // Complement the reversed index to name the entry, which holds only at a
  // power-of-two depth
  assign aord_tag = ~high_rev;

  // Offer the oldest entry of each ID. A refused AR goes at once, an atomic
  // once its operand entry is ready and a read once its first line op is ready.
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_cand
      wire [KIND_W-1:0] kind = kind_reg[entry*KIND_W+:KIND_W];
      assign entry_ready[entry] = (kind == `TCB_RKIND_REFUSED) |
          ((kind == `TCB_RKIND_ATOMIC) & aret_ready_vec[opnd_reg[entry*OPND_W+:OPND_W]]);
      assign cand_entry[entry] = live_reg[entry] & ~has_pred_reg[entry] & ~picked_reg[entry] &
          entry_ready[entry];
      assign succ_hit[entry] = has_pred_reg[entry] & (pred_reg[entry*TAG_W+:TAG_W] == s_leave_tag);
      assign pred_clear[entry] = s_leave_valid & (pred_reg[entry*TAG_W+:TAG_W] == s_leave_tag);
    end
  endgenerate

  assign request = {cand_entry, ret_ready_vec & cand_read_reg};

  tcb_rr_pick #(
      .NUM(CANDS)
  ) u_pick (
      .request(request),
      .mask(rr_mask_reg),
      .found(pick_found),
      .pick(pick),
      .pick_idx(pick_idx),
      .mask_next(rr_mask_next)
  );

  assign pick_read = (pick_idx < ENTRY_BASE);
  assign pick_entry = pick_idx - ENTRY_BASE;
  assign rr_tag = pick_read ? track_tag_reg[pick_idx[RT_IDX_W-1:0]*TAG_W+:TAG_W] :
      pick_entry[TAG_W-1:0];

  // Find the entry linked behind the leaving burst. It is looked up from the
  // leave tag alone, and the late leave valid only gates the result.
  always @(*) begin
    succ_tag  = {TAG_W{1'b0}};
    succ_read = 1'b0;
    succ_idx  = {RT_IDX_W{1'b0}};
    for (index = 0; index < ENTRIES; index = index + 1) begin
      if (succ_hit[index]) begin
        succ_tag = succ_tag | index[TAG_W-1:0];
      end
      if (succ_hit[index] & first_valid_reg[index] &
          (kind_reg[index*KIND_W+:KIND_W] == `TCB_RKIND_READ)) begin
        succ_read = 1'b1;
        succ_idx  = succ_idx | first_idx_reg[index*RT_IDX_W+:RT_IDX_W];
      end
    end
  end

  // Hand a ready successor straight to the line op stage as its predecessor
  // leaves. Its own offer rises a cycle later, and R would idle for a cycle
  // after every one-beat burst of the ID. It goes only when the round robin
  // finds no other offer, so the IDs keep their turns.
  assign succ_ready = (succ_read & ret_ready_vec[succ_idx]) | (|(succ_hit & entry_ready));
  assign succ_go = s_leave_valid & succ_ready & ~pick_found;
  assign succ_take = m_start_take & ~pick_found;
  assign take_entry = (pick[CANDS-1:NUM_RT] & {ENTRIES{m_start_take}}) |
      (succ_hit & {ENTRIES{succ_take}});

  assign pick_tag = pick_found ? rr_tag : succ_tag;
  assign m_start_valid = pick_found | succ_go;
  assign m_start_kind = (pick_found & pick_read) ? `TCB_RKIND_READ :
      kind_reg[pick_tag*KIND_W+:KIND_W];
  assign m_start_rtag = pick_tag;
  assign m_start_id = id_reg[pick_tag*ID_W+:ID_W];
  assign m_start_idx = pick_found ? pick_idx[RT_IDX_W-1:0] : succ_idx;
  assign m_start_len = len_reg[pick_tag*LEN_W+:LEN_W];
  assign m_start_opnd = opnd_reg[pick_tag*OPND_W+:OPND_W];

  // Match each port's ID against the live youngest entries, one at most per ID
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_young
      localparam [TAG_W-1:0] TAG = entry;
      wire [ID_W-1:0] id = id_reg[entry*ID_W+:ID_W];
      wire youngest = live_reg[entry] & young_reg[entry];
      assign aw_match[entry]  = youngest & (id == s_aord_id);
      assign ar_match[entry]  = youngest & (id == s_ord_id);
      assign leave_hot[entry] = (s_leave_tag == TAG);
    end
  endgenerate

  // Encode the matched entry
  always @(*) begin
    aw_tail = {TAG_W{1'b0}};
    ar_tail = {TAG_W{1'b0}};
    for (scan = 0; scan < ENTRIES; scan = scan + 1) begin
      if (aw_match[scan]) begin
        aw_tail = aw_tail | scan[TAG_W-1:0];
      end
      if (ar_match[scan]) begin
        ar_tail = ar_tail | scan[TAG_W-1:0];
      end
    end
  end

  // Link behind the youngest entry of the ID unless it leaves now. The leave
  // arrives late, so it selects between two reductions instead of gating
  // the match vector.
  assign aw_linked = s_leave_valid ? |(aw_match & ~leave_hot) : |aw_match;
  assign ar_behind_aw = s_aord_valid & (s_aord_id == s_ord_id);
  assign ar_linked = ar_behind_aw | (s_leave_valid ? |(ar_match & ~leave_hot) : |ar_match);

  assign first_head = ~has_pred_reg[s_first_rtag] | pred_clear[s_first_rtag];

  // Update entries
  always @(*) begin
    live_next        = live_reg;
    kind_next        = kind_reg;
    id_next          = id_reg;
    has_pred_next    = has_pred_reg & ~pred_clear;
    pred_next        = pred_reg;
    len_next         = len_reg;
    opnd_next        = opnd_reg;
    picked_next      = picked_reg | take_entry;
    first_valid_next = first_valid_reg;
    first_idx_next   = first_idx_reg;
    if (s_leave_valid) begin
      live_next[s_leave_tag] = 1'b0;
    end
    if (s_first_valid) begin
      first_valid_next[s_first_rtag]                  = 1'b1;
      first_idx_next[s_first_rtag*RT_IDX_W+:RT_IDX_W] = s_first_idx;
    end
    if (s_aord_valid) begin
      live_next[aord_tag]                = 1'b1;
      kind_next[aord_tag*KIND_W+:KIND_W] = s_aord_refused ? `TCB_RKIND_REFUSED : `TCB_RKIND_ATOMIC;
      id_next[aord_tag*ID_W+:ID_W]       = s_aord_id;
      has_pred_next[aord_tag]            = aw_linked;
      pred_next[aord_tag*TAG_W+:TAG_W]   = aw_tail;
      len_next[aord_tag*LEN_W+:LEN_W]    = {LEN_W{1'b0}};
      opnd_next[aord_tag*OPND_W+:OPND_W] = s_aord_opnd;
      picked_next[aord_tag]              = 1'b0;
      first_valid_next[aord_tag]         = 1'b0;
    end
    if (s_ord_valid) begin
      live_next[ord_tag]                = 1'b1;
      kind_next[ord_tag*KIND_W+:KIND_W] = s_ord_refused ? `TCB_RKIND_REFUSED : `TCB_RKIND_READ;
      id_next[ord_tag*ID_W+:ID_W]       = s_ord_id;
      has_pred_next[ord_tag]            = ar_linked;
      pred_next[ord_tag*TAG_W+:TAG_W]   = ar_behind_aw ? aord_tag : ar_tail;
      len_next[ord_tag*LEN_W+:LEN_W]    = s_ord_len;
      opnd_next[ord_tag*OPND_W+:OPND_W] = {OPND_W{1'b0}};
      picked_next[ord_tag]              = 1'b0;
      first_valid_next[ord_tag]         = 1'b0;
    end
  end

  // Mark the youngest entry of each ID, the AR in a tie
  always @(*) begin
    young_next = young_reg & ~(aw_match & {ENTRIES{s_aord_valid}}) &
        ~(ar_match & {ENTRIES{s_ord_valid}});
    if (s_aord_valid) begin
      young_next[aord_tag] = ~(s_ord_valid & ar_behind_aw);
    end
    if (s_ord_valid) begin
      young_next[ord_tag] = 1'b1;
    end
  end

  // Offer a read burst's first line op while its burst is oldest of its ID
  always @(*) begin
    cand_read_next = cand_read_reg & ~(pick[NUM_RT-1:0] &{NUM_RT{m_start_take}});
    track_tag_next = track_tag_reg;
    if (s_leave_valid & succ_read & ~succ_take) begin
      cand_read_next[succ_idx] = 1'b1;
    end
    if (s_first_valid) begin
      cand_read_next[s_first_idx]              = first_head;
      track_tag_next[s_first_idx*TAG_W+:TAG_W] = s_first_rtag;
    end
  end

  // Count free entries, with room for an AW and an AR in one cycle
  always @(*) begin
    free_count_next = free_count_reg + {{(COUNT_W - 1) {1'b0}}, s_leave_valid} -
        {{(COUNT_W - 1) {1'b0}}, s_ord_valid} - {{(COUNT_W - 1) {1'b0}}, s_aord_valid};
  end

  // Update control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg        <= {ENTRIES{1'b0}};
      has_pred_reg    <= {ENTRIES{1'b0}};
      young_reg       <= {ENTRIES{1'b0}};
      picked_reg      <= {ENTRIES{1'b0}};
      first_valid_reg <= {ENTRIES{1'b0}};
      cand_read_reg   <= {NUM_RT{1'b0}};
      free_count_reg  <= ALL_FREE;
      room_reg        <= 1'b1;
      rr_mask_reg     <= {CANDS{1'b1}};
    end else begin
      live_reg        <= live_next;
      has_pred_reg    <= has_pred_next;
      young_reg       <= young_next;
      picked_reg      <= picked_next;
      first_valid_reg <= first_valid_next;
      cand_read_reg   <= cand_read_next;
      free_count_reg  <= free_count_next;
      room_reg        <= (free_count_next >= ROOM);
      if (m_start_take & pick_found) begin
        rr_mask_reg <= rr_mask_next;
      end
    end
  end

  // Update entry fields
  always @(posedge clk) begin
    kind_reg      <= kind_next;
    id_reg        <= id_next;
    pred_reg      <= pred_next;
    len_reg       <= len_next;
    opnd_reg      <= opnd_next;
    first_idx_reg <= first_idx_next;
    track_tag_reg <= track_tag_next;
  end

  assign empty = (free_count_reg == ALL_FREE);

endmodule
