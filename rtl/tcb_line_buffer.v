// Line buffer

`include "tcb_defines.vh"

module tcb_line_buffer #(
    parameter NUM_WT = 128,
    parameter NUM_RT = 128,
    parameter FILL_DEPTH = `TCB_FILL_DEPTH
) (
    input wire clk,
    input wire rst_n,

    // W beats from ingress
    input  wire                      s_w_valid,
    output wire                      s_w_ready,
    input  wire [$clog2(NUM_WT)-1:0] s_w_slot,
    input  wire [   `TCB_LINE_W-1:0] s_w_data,
    input  wire [   `TCB_MASK_W-1:0] s_w_strb,

    // Fabric data in, never refused, routed by transaction ID
    input wire                   s_fill_valid,
    input wire [ `TCB_TXN_W-1:0] s_fill_txn,
    input wire [`TCB_LINE_W-1:0] s_fill_data,

    // Byte mask of the write tracker being filled
    output wire [$clog2(NUM_WT)-1:0] fill_mask_idx,
    input  wire [   `TCB_MASK_W-1:0] fill_mask,

    // Fill landed, and fill buffer entry freed
    output wire                      m_fill_done_valid,
    output wire [$clog2(NUM_WT)-1:0] m_fill_done_idx,
    output wire                      m_rfill_done_valid,
    output wire [$clog2(NUM_RT)-1:0] m_rfill_done_idx,
    output wire                      fill_free,

    // Inheritance copy, landing a fixed latency after its read
    input  wire                      s_copy_valid,
    output wire                      s_copy_ready,
    output wire                      s_copy_slot_free,
    input  wire [$clog2(NUM_WT)-1:0] s_copy_src,
    input  wire [$clog2(NUM_WT)-1:0] s_copy_dst,
    input  wire [   `TCB_MASK_W-1:0] s_copy_mask,
    output wire                      m_copy_done_valid,
    output wire [$clog2(NUM_WT)-1:0] m_copy_done_dst,

    // Atomic read on the copy port, raw slot data one cycle later, and the
    // result written under its byte mask two cycles after the read. An
    // atomic refused for a snoop read is offered again until it is read.
    input  wire                      s_arw_valid,
    output wire                      s_arw_ready,
    input  wire [$clog2(NUM_WT)-1:0] s_arw_slot,
    input  wire                      s_arw_armed,
    output wire [   `TCB_LINE_W-1:0] m_ard_data,
    input  wire [   `TCB_LINE_W-1:0] s_awr_data,
    input  wire [   `TCB_MASK_W-1:0] s_awr_mask,

    // Snoop read, top priority
    input wire                      s_snprd_valid,
    input wire [$clog2(NUM_WT)-1:0] s_snprd_slot,
    input wire [ `TCB_SNP_ID_W-1:0] s_snprd_id,

    // WriteBack and WriteNoSnoop read, lowest priority
    input  wire                       s_relrd_valid,
    output wire                       s_relrd_ready,
    input  wire [ $clog2(NUM_WT)-1:0] s_relrd_slot,
    input  wire [`TCB_DAT_KIND_W-1:0] s_relrd_kind,
    input  wire [     `TCB_TXN_W-1:0] s_relrd_txn,
    input  wire [    `TCB_MASK_W-1:0] s_relrd_be,

    // Read data toward the data-out channel, one cycle after a release read
    // and two cycles after a snoop read
    output wire                       m_rdat_valid,
    output wire [`TCB_DAT_KIND_W-1:0] m_rdat_kind,
    output wire [     `TCB_TXN_W-1:0] m_rdat_id,
    output wire [    `TCB_LINE_W-1:0] m_rdat_data,
    output wire [    `TCB_MASK_W-1:0] m_rdat_be,

    // R beat read on the read side, data one cycle later
    input  wire                      s_rbeat_valid,
    input  wire [$clog2(NUM_RT)-1:0] s_rbeat_slot,
    output wire                      m_rbeat_valid,
    output wire [   `TCB_LINE_W-1:0] m_rbeat_data
);

  localparam WT_IDX_W = $clog2(NUM_WT);
  localparam RT_IDX_W = $clog2(NUM_RT);
  localparam FILL_CNT_W = $clog2(FILL_DEPTH + 1);

  // Byte masks as bit masks
  wire [    `TCB_LINE_W-1:0] w_bits;
  wire [    `TCB_LINE_W-1:0] fill_keep_bits;
  wire [    `TCB_LINE_W-1:0] copy_keep_bits;
  wire [    `TCB_LINE_W-1:0] atomic_bits;
  wire [    `TCB_LINE_W-1:0] land_bits;

  // Fill buffer
  wire                       fill_is_read;
  wire                       fill_push;
  wire                       fill_head_valid;
  wire [       WT_IDX_W-1:0] fill_head_idx;
  wire [    `TCB_LINE_W-1:0] fill_head_data;
  // verilator lint_off UNUSEDSIGNAL
  // Occupancy is read only by the bound checker
  wire [     FILL_CNT_W-1:0] fill_count;
  // verilator lint_on UNUSEDSIGNAL

  // Write-side write port
  wire                       copy_write;
  wire                       fill_write;
  wire                       w_write;
  reg                        wram_wr_en;
  reg  [       WT_IDX_W-1:0] wram_wr_addr;
  reg  [    `TCB_LINE_W-1:0] wram_wr_data;
  reg  [    `TCB_LINE_W-1:0] wram_wr_mask;
  reg                        last_fill_reg;
  reg                        last_fill_next;

  // Write-side read port
  wire                       arw_fire;
  wire                       copy_fire;
  wire                       relrd_fire;
  reg                        wram_rd_en;
  reg  [       WT_IDX_W-1:0] wram_rd_addr;
  wire [    `TCB_LINE_W-1:0] wram_rd_data;
  reg  [    `TCB_LINE_W-1:0] rd_data_merged;

  // Atomic refused for a snoop read, read still owed
  reg                        arw_wait_reg;
  reg                        arw_wait_next;
  reg  [       WT_IDX_W-1:0] arw_wait_slot_reg;
  wire                       arw_shared;

  // Release read pipeline
  reg                        rdat_valid_reg;
  reg                        rdat_valid_next;
  reg  [`TCB_DAT_KIND_W-1:0] rdat_kind_reg;
  reg  [`TCB_DAT_KIND_W-1:0] rdat_kind_next;
  reg  [     `TCB_TXN_W-1:0] rdat_id_reg;
  reg  [     `TCB_TXN_W-1:0] rdat_id_next;
  reg  [    `TCB_MASK_W-1:0] rdat_be_reg;
  reg  [    `TCB_MASK_W-1:0] rdat_be_next;

  // Snoop read pipeline: data at t+1, handed over at t+2
  reg                        snoop_data_valid_reg;
  reg                        snoop_data_valid_next;
  reg  [  `TCB_SNP_ID_W-1:0] snoop_data_id_reg;
  reg                        snoop_data_shared_reg;
  reg                        snoop_out_valid_reg;
  reg                        snoop_out_valid_next;
  reg  [  `TCB_SNP_ID_W-1:0] snoop_out_id_reg;
  reg                        snoop_out_shared_reg;
  reg  [    `TCB_LINE_W-1:0] snoop_line_reg;
  reg  [    `TCB_LINE_W-1:0] snoop_line;

  // Copy pipeline: read at t, data at t+1, write at t+2
  reg                        copy_read_reg;
  reg                        copy_read_next;
  reg  [       WT_IDX_W-1:0] copy_read_dst_reg;
  reg  [       WT_IDX_W-1:0] copy_read_dst_next;
  reg  [    `TCB_MASK_W-1:0] copy_read_mask_reg;
  reg  [    `TCB_MASK_W-1:0] copy_read_mask_next;
  reg                        copy_write_reg;
  reg                        copy_write_next;
  reg  [       WT_IDX_W-1:0] copy_write_dst_reg;
  reg  [       WT_IDX_W-1:0] copy_write_dst_next;
  reg  [    `TCB_MASK_W-1:0] copy_write_mask_reg;
  reg  [    `TCB_MASK_W-1:0] copy_write_mask_next;
  reg  [    `TCB_LINE_W-1:0] copy_data_reg;
  reg                        copy_read_atomic_reg;
  reg                        copy_read_atomic_next;
  reg                        copy_write_atomic_reg;
  reg                        copy_write_atomic_next;

  // Atomic result bypass for reads that miss the landing
  reg                        bypass_result_reg;
  reg                        bypass_result_next;
  reg                        bypass_land_reg;
  reg                        bypass_land_next;
  reg  [    `TCB_LINE_W-1:0] land_data_reg;
  reg  [    `TCB_MASK_W-1:0] land_mask_reg;

  // Completion pulses
  reg                        fill_done_reg;
  reg                        fill_done_next;
  reg  [       WT_IDX_W-1:0] fill_done_idx_reg;
  reg  [       WT_IDX_W-1:0] fill_done_idx_next;
  reg                        rfill_done_reg;
  reg                        rfill_done_next;
  reg  [       RT_IDX_W-1:0] rfill_done_idx_reg;
  reg  [       RT_IDX_W-1:0] rfill_done_idx_next;
  reg                        rbeat_valid_reg;
  reg                        rbeat_valid_next;

  // Read-side array
  wire                       rram_wr_en;
  wire [    `TCB_LINE_W-1:0] rram_wr_mask;

  // verilator lint_off UNUSEDSIGNAL
  // Transaction bits between the index and the side bit are zero padding
  wire [     `TCB_TXN_W-1:0] fill_txn_unused;
  // verilator lint_on UNUSEDSIGNAL

  genvar byte_index;

  assign fill_txn_unused = s_fill_txn;

  // Expand byte masks
  generate
    for (byte_index = 0; byte_index < `TCB_MASK_W; byte_index = byte_index + 1) begin : g_bits
      assign w_bits[byte_index*8+:8]         = {8{s_w_strb[byte_index]}};
      assign fill_keep_bits[byte_index*8+:8] = {8{~fill_mask[byte_index]}};
      assign copy_keep_bits[byte_index*8+:8] = {8{~copy_write_mask_reg[byte_index]}};
      assign atomic_bits[byte_index*8+:8]    = {8{s_awr_mask[byte_index]}};
      assign land_bits[byte_index*8+:8]      = {8{land_mask_reg[byte_index]}};
    end
  endgenerate

  // Route fabric data by side
  assign fill_is_read = s_fill_txn[`TCB_TXN_READ_BIT];
  assign fill_push    = s_fill_valid & ~fill_is_read;

  tcb_fill_buffer #(
      .DEPTH (FILL_DEPTH),
      .IDX_W (WT_IDX_W),
      .DATA_W(`TCB_LINE_W)
  ) u_fill_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .s_push(fill_push),
      .s_idx(s_fill_txn[WT_IDX_W-1:0]),
      .s_data(s_fill_data),
      .pop(fill_write),
      .m_valid(fill_head_valid),
      .m_idx(fill_head_idx),
      .m_data(fill_head_data),
      .count(fill_count)
  );

  assign fill_mask_idx = fill_head_idx;

  // Arbitrate the write-side write port: a copy write always wins, and a
  // fill and a W beat that both wait take turns
  assign copy_write = copy_write_reg;
  assign s_w_ready = rst_n & ~copy_write & (~fill_head_valid | last_fill_reg);
  assign w_write = s_w_valid & s_w_ready;
  assign fill_write = ~copy_write & fill_head_valid & ~(s_w_valid & last_fill_reg);

  always @(*) begin
    last_fill_next = last_fill_reg;
    if (fill_write) begin
      last_fill_next = 1'b1;
    end else if (w_write) begin
      last_fill_next = 1'b0;
    end
  end

  always @(*) begin
    wram_wr_en   = copy_write | fill_write | w_write;
    wram_wr_addr = s_w_slot;
    wram_wr_data = s_w_data;
    wram_wr_mask = w_bits;
    if (copy_write && copy_write_atomic_reg) begin
      wram_wr_addr = copy_write_dst_reg;
      wram_wr_data = s_awr_data;
      wram_wr_mask = atomic_bits;
    end else if (copy_write) begin
      wram_wr_addr = copy_write_dst_reg;
      wram_wr_data = copy_data_reg;
      wram_wr_mask = copy_keep_bits;
    end else if (fill_write) begin
      wram_wr_addr = fill_head_idx;
      wram_wr_data = fill_head_data;
      wram_wr_mask = fill_keep_bits;
    end
  end

  // Give the atomic commit the copy ready as it is with no copy offered. An
  // atomic is never offered with a copy, and leaving out the copy valid keeps
  // the write tracker's copy offer out of its commit path. The slot status
  // leaves reset out: the write tracker that reads it is in reset with this
  // unit, and reset through it would reach the atomic unit's registers.
  assign s_copy_slot_free = ~arw_wait_reg;

  // Arbitrate the write-side read port: snoop, then atomic or copy, then
  // release. The write tracker offers at most one of atomic and copy per
  // cycle and commits an atomic on the slot free, and the copy ready drops
  // for a snoop read only while a copy is offered. A committed atomic that
  // meets a snoop read of another slot waits for its read, and a snoop read
  // of its own slot serves as that read. While one waits, the copy ready
  // stays low and only an atomic read shared with the snoop read can go
  // ahead of it.
  assign arw_shared       = s_snprd_valid & (s_snprd_slot == s_arw_slot);
  assign s_arw_ready      = rst_n & (~s_snprd_valid | arw_shared);
  assign arw_fire         = s_arw_valid & s_arw_ready;
  assign s_copy_ready     = rst_n & s_copy_slot_free & ~(s_copy_valid & s_snprd_valid);
  assign copy_fire        = s_copy_valid & s_copy_ready;

  // Keep the cycle after a snoop read free of release reads, whose data
  // would meet the snoop data at the handover. A release read also waits
  // whenever an atomic read is armed, which comes from flops and covers every
  // cycle with an atomic read. The atomic valid itself follows the commit, so
  // using it would chain the write tracker and the atomic unit into the
  // release path.
  wire relrd_free = ~s_snprd_valid & ~snoop_data_valid_reg;
  assign s_relrd_ready = rst_n & relrd_free & ~s_arw_armed & ~copy_fire;
  assign relrd_fire    = s_relrd_valid & s_relrd_ready;

  always @(*) begin
    if (arw_wait_reg) begin
      arw_wait_next = rst_n & ~(arw_fire & (s_arw_slot == arw_wait_slot_reg));
    end else begin
      arw_wait_next = rst_n & s_arw_valid & ~arw_fire;
    end
  end

  always @(*) begin
    wram_rd_en   = s_snprd_valid | arw_fire | copy_fire | relrd_fire;
    wram_rd_addr = s_relrd_slot;
    if (s_snprd_valid) begin
      wram_rd_addr = s_snprd_slot;
    end else if (arw_fire) begin
      wram_rd_addr = s_arw_slot;
    end else if (copy_fire) begin
      wram_rd_addr = s_copy_src;
    end
  end

  tcb_ram_1r1w #(
      .DEPTH(NUM_WT),
      .WIDTH(`TCB_LINE_W)
  ) u_write_array (
      .clk(clk),
      .wr_en(wram_wr_en),
      .wr_addr(wram_wr_addr),
      .wr_data(wram_wr_data),
      .wr_mask(wram_wr_mask),
      .rd_en(wram_rd_en),
      .rd_addr(wram_rd_addr),
      .rd_data(wram_rd_data)
  );

  // Tag read data
  always @(*) begin
    rdat_valid_next = rst_n & relrd_fire;
    rdat_kind_next  = s_relrd_kind;
    rdat_id_next    = s_relrd_txn;
    rdat_be_next    = s_relrd_be;
    snoop_data_valid_next = rst_n & s_snprd_valid;
    snoop_out_valid_next = rst_n & snoop_data_valid_reg;
  end

  // Carry copies and atomics to their write; an atomic writes its own slot
  always @(*) begin
    copy_read_next         = rst_n & (arw_fire | copy_fire);
    copy_read_atomic_next  = arw_fire;
    copy_read_dst_next     = arw_fire ? s_arw_slot : s_copy_dst;
    copy_read_mask_next    = s_copy_mask;
    copy_write_next        = rst_n & copy_read_reg;
    copy_write_atomic_next = copy_read_atomic_reg;
    copy_write_dst_next    = copy_read_dst_reg;
    copy_write_mask_next   = copy_read_mask_reg;
  end

  // Mark reads that miss an atomic landing
  // A read of the slot in the cycle after the atomic's read sees the old
  // line, and so does a read in the landing cycle itself. Both take the
  // atomic's bytes from registers in the data cycle, so a snoop deciding
  // from the commit cycle on gets the new value without waiting.
  always @(*) begin
    bypass_result_next = wram_rd_en & copy_read_reg & copy_read_atomic_reg &
        (copy_read_dst_reg == wram_rd_addr);
    bypass_land_next = wram_rd_en & copy_write_reg & copy_write_atomic_reg &
        (copy_write_dst_reg == wram_rd_addr);
  end

  // Merge the atomic bytes over the read data
  always @(*) begin
    rd_data_merged = wram_rd_data;
    if (bypass_result_reg) begin
      rd_data_merged = (wram_rd_data & ~atomic_bits) | (s_awr_data & atomic_bits);
    end else if (bypass_land_reg) begin
      rd_data_merged = (wram_rd_data & ~land_bits) | (land_data_reg & land_bits);
    end
  end

  // Merge the result of an atomic read that shared the snoop read
  // The result is written in the handover cycle, so it is taken from the
  // write data and not from the array.
  always @(*) begin
    snoop_line = snoop_line_reg;
    if (snoop_out_shared_reg) begin
      snoop_line = (snoop_line_reg & ~atomic_bits) | (s_awr_data & atomic_bits);
    end
  end

  // Signal landed fills and R beat data
  always @(*) begin
    fill_done_next      = rst_n & fill_write;
    fill_done_idx_next  = fill_head_idx;
    rfill_done_next     = rst_n & s_fill_valid & fill_is_read;
    rfill_done_idx_next = s_fill_txn[RT_IDX_W-1:0];
    rbeat_valid_next    = rst_n & s_rbeat_valid;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_fill_reg <= 1'b0;
      rdat_valid_reg <= 1'b0;
      arw_wait_reg <= 1'b0;
      snoop_data_valid_reg <= 1'b0;
      snoop_out_valid_reg <= 1'b0;
      copy_read_reg <= 1'b0;
      copy_write_reg <= 1'b0;
      bypass_result_reg <= 1'b0;
      bypass_land_reg <= 1'b0;
      fill_done_reg <= 1'b0;
      rfill_done_reg <= 1'b0;
      rbeat_valid_reg <= 1'b0;
    end else begin
      last_fill_reg <= last_fill_next;
      rdat_valid_reg <= rdat_valid_next;
      arw_wait_reg <= arw_wait_next;
      snoop_data_valid_reg <= snoop_data_valid_next;
      snoop_out_valid_reg <= snoop_out_valid_next;
      copy_read_reg <= copy_read_next;
      copy_write_reg <= copy_write_next;
      bypass_result_reg <= bypass_result_next;
      bypass_land_reg <= bypass_land_next;
      fill_done_reg <= fill_done_next;
      rfill_done_reg <= rfill_done_next;
      rbeat_valid_reg <= rbeat_valid_next;
    end
  end

  always @(posedge clk) begin
    rdat_kind_reg         <= rdat_kind_next;
    rdat_id_reg           <= rdat_id_next;
    rdat_be_reg           <= rdat_be_next;
    snoop_data_id_reg     <= s_snprd_id;
    snoop_data_shared_reg <= arw_fire & s_snprd_valid;
    snoop_out_id_reg      <= snoop_data_id_reg;
    snoop_out_shared_reg  <= snoop_data_shared_reg;
    copy_read_atomic_reg  <= copy_read_atomic_next;
    copy_write_atomic_reg <= copy_write_atomic_next;
    copy_read_dst_reg     <= copy_read_dst_next;
    copy_read_mask_reg    <= copy_read_mask_next;
    copy_write_dst_reg    <= copy_write_dst_next;
    copy_write_mask_reg   <= copy_write_mask_next;
    fill_done_idx_reg     <= fill_done_idx_next;
    rfill_done_idx_reg    <= rfill_done_idx_next;
  end

  // Hold copy data for the write
  always @(posedge clk) begin
    if (copy_read_reg) begin
      copy_data_reg <= rd_data_merged;
    end
  end

  // Remember the slot of the waiting atomic
  always @(posedge clk) begin
    if (!arw_wait_reg) begin
      arw_wait_slot_reg <= s_arw_slot;
    end
  end

  // Hold snoop data for the handover
  always @(posedge clk) begin
    if (snoop_data_valid_reg) begin
      snoop_line_reg <= rd_data_merged;
    end
  end

  // Hold a landed atomic result for a read in its landing cycle
  always @(posedge clk) begin
    if (copy_write_reg && copy_write_atomic_reg) begin
      land_data_reg <= s_awr_data;
      land_mask_reg <= s_awr_mask;
    end
  end

  // Read-side array: fabric data in, R beats out
  assign rram_wr_en   = s_fill_valid & fill_is_read;
  assign rram_wr_mask = {`TCB_LINE_W{1'b1}};

  tcb_ram_1r1w #(
      .DEPTH(NUM_RT),
      .WIDTH(`TCB_LINE_W)
  ) u_read_array (
      .clk(clk),
      .wr_en(rram_wr_en),
      .wr_addr(s_fill_txn[RT_IDX_W-1:0]),
      .wr_data(s_fill_data),
      .wr_mask(rram_wr_mask),
      .rd_en(s_rbeat_valid),
      .rd_addr(s_rbeat_slot),
      .rd_data(m_rbeat_data)
  );

  assign m_rdat_valid       = rdat_valid_reg | snoop_out_valid_reg;
  assign m_rdat_kind        = snoop_out_valid_reg ? `TCB_DAT_SNOOP : rdat_kind_reg;
  assign m_rdat_id          = snoop_out_valid_reg ? snoop_out_id_reg : rdat_id_reg;
  assign m_rdat_data        = snoop_out_valid_reg ? snoop_line : rd_data_merged;
  assign m_ard_data         = wram_rd_data;
  assign m_rdat_be          = snoop_out_valid_reg ? {`TCB_MASK_W{1'b1}} : rdat_be_reg;
  assign m_copy_done_valid  = copy_write_reg & ~copy_write_atomic_reg;
  assign m_copy_done_dst    = copy_write_dst_reg;
  assign m_fill_done_valid  = fill_done_reg;
  assign m_fill_done_idx    = fill_done_idx_reg;
  assign m_rfill_done_valid = rfill_done_reg;
  assign m_rfill_done_idx   = rfill_done_idx_reg;
  assign fill_free          = fill_done_reg;
  assign m_rbeat_valid      = rbeat_valid_reg;

endmodule
