// Atomic unit

`include "tcb_defines.vh"

module tcb_atomic #(
    parameter NUM_WT = 128
) (
    input wire clk,
    input wire rst_n,

    // Operand entry at AW acceptance
    input  wire                          s_aop_valid,
    output wire                          s_aop_ready,
    output wire [       `TCB_OPND_W-1:0] s_aop_idx,
    input  wire [       `TCB_ATOP_W-1:0] s_aop_atop,
    input  wire [   `TCB_AXI_SIZE_W-1:0] s_aop_size,
    input  wire [`TCB_LINE_OFFSET_W-1:0] s_aop_offset,

    // Operand half line from the W beat
    input wire                        s_aopw_valid,
    input wire [     `TCB_OPND_W-1:0] s_aopw_idx,
    input wire [`TCB_OPND_DATA_W-1:0] s_aopw_data,

    // Execution in the commit cycle, and the landing. An execution whose read
    // is refused for a snoop read waits in a hold register. Meanwhile the
    // write tracker offers only an execution whose slot the snoop port reads
    // in the same cycle, which goes ahead of the held one.
    input  wire                      s_aexe_valid,
    output wire                      s_aexe_ready,
    input  wire [$clog2(NUM_WT)-1:0] s_aexe_idx,
    input  wire [   `TCB_OPND_W-1:0] s_aexe_opnd,
    input  wire                      s_aexe_armed,
    output wire                      m_aexe_done_valid,
    output wire [$clog2(NUM_WT)-1:0] m_aexe_done_idx,

    // Failure without execution
    input wire                   s_afail_valid,
    input wire [`TCB_OPND_W-1:0] s_afail_opnd,

    // Line buffer: read on the copy port, masked write two cycles later
    output wire                      m_arw_valid,
    input  wire                      m_arw_ready,
    output wire [$clog2(NUM_WT)-1:0] m_arw_slot,
    output wire                      m_arw_armed,
    input  wire [   `TCB_LINE_W-1:0] ard_data,
    output wire [   `TCB_LINE_W-1:0] m_awr_data,
    output wire [   `TCB_MASK_W-1:0] m_awr_mask,

    // Old value or failure to the R return unit
    output wire [`TCB_OPND_ENTRIES-1:0] aret_ready_vec,
    input  wire [      `TCB_OPND_W-1:0] aret_idx,
    output wire [      `TCB_LINE_W-1:0] aret_data,
    output wire                         aret_err,
    input  wire                         s_aret_done_valid,
    input  wire [      `TCB_OPND_W-1:0] s_aret_done_idx,

    output wire idle
);

  localparam ENTRIES = `TCB_OPND_ENTRIES;
  localparam OPND_W = `TCB_OPND_W;
  localparam HALF_W = `TCB_OPND_DATA_W;
  localparam HALF_BYTES = HALF_W / 8;
  localparam WT_IDX_W = $clog2(NUM_WT);
  localparam ATOP_W = `TCB_ATOP_W;
  localparam SHIFT_W = 2;
  localparam [SHIFT_W-1:0] SHIFT_4 = 2'd0;
  localparam [SHIFT_W-1:0] SHIFT_8 = 2'd1;
  localparam [SHIFT_W-1:0] SHIFT_16 = 2'd2;
  localparam POSITION_W = `TCB_LINE_OFFSET_W;
  localparam [POSITION_W-1:0] POSITION_ONE = 1;

  // Entry control
  reg     [    ENTRIES-1:0] busy_reg;
  reg     [    ENTRIES-1:0] busy_next;
  reg     [    ENTRIES-1:0] operand_reg;
  reg     [    ENTRIES-1:0] operand_next;
  reg     [    ENTRIES-1:0] done_reg;
  reg     [    ENTRIES-1:0] done_next;
  reg     [    ENTRIES-1:0] fail_reg;
  reg     [    ENTRIES-1:0] fail_next;
  reg     [    ENTRIES-1:0] returned_reg;
  reg     [    ENTRIES-1:0] returned_next;

  // Entry contents
  reg     [     ATOP_W-1:0] atop_mem          [0:ENTRIES-1];
  reg                       wide_mem          [0:ENTRIES-1];
  reg                       half_mem          [0:ENTRIES-1];
  reg     [    SHIFT_W-1:0] shift_mem         [0:ENTRIES-1];
  reg     [ HALF_BYTES-1:0] location_mem      [0:ENTRIES-1];
  reg     [     HALF_W-1:0] data_mem          [0:ENTRIES-1];

  // Allocation decode
  reg     [     OPND_W-1:0] free_idx;
  reg                       alloc_wide;
  reg     [    SHIFT_W-1:0] alloc_shift;
  reg     [ HALF_BYTES-1:0] alloc_location;
  reg     [ POSITION_W-1:0] alloc_bytes;
  reg     [ POSITION_W-1:0] alloc_start;
  reg     [ POSITION_W-1:0] alloc_end;
  wire                      alloc_fire;

  // Execution held for its read
  reg                       hold_valid_reg;
  reg                       hold_valid_next;
  reg     [   WT_IDX_W-1:0] hold_slot_reg;
  reg     [     OPND_W-1:0] hold_opnd_reg;
  wire                      exec_valid;
  wire    [   WT_IDX_W-1:0] exec_slot;
  wire    [     OPND_W-1:0] exec_opnd;

  // Read stage, in the cycle after the read
  reg                       read_valid_reg;
  reg                       read_valid_next;
  reg     [     OPND_W-1:0] read_entry_reg;
  reg     [   WT_IDX_W-1:0] read_slot_reg;
  reg     [     ATOP_W-1:0] read_atop_reg;
  reg                       read_wide_reg;
  reg                       read_half_reg;
  reg     [ HALF_BYTES-1:0] read_location_reg;
  reg     [     HALF_W-1:0] read_operand_reg;
  reg     [     HALF_W-1:0] read_swap_reg;
  reg     [     HALF_W-1:0] exec_swap;

  // Write stage, two cycles after the read
  reg                       write_valid_reg;
  reg                       write_valid_next;
  reg     [     OPND_W-1:0] write_entry_reg;
  reg     [   WT_IDX_W-1:0] write_slot_reg;
  reg     [     HALF_W-1:0] write_data_reg;
  reg     [`TCB_MASK_W-1:0] write_mask_reg;

  wire                      exec_fire;
  wire    [     HALF_W-1:0] alu_old;
  wire    [     HALF_W-1:0] alu_new;
  // verilator lint_off UNUSEDSIGNAL
  // The compare outcome is read only by the bound checker
  wire                      alu_equal;
  // verilator lint_on UNUSEDSIGNAL

  integer                   entry;
  integer                   byte_index;
  integer                   store_entry;
  integer                   state_entry;

  // Offer the lowest free entry
  always @(*) begin
    free_idx = {OPND_W{1'b0}};
    for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (!busy_reg[entry]) free_idx = entry[OPND_W-1:0];
    end
  end

  assign s_aop_ready = rst_n & ~&busy_reg;
  assign s_aop_idx   = free_idx;
  assign alloc_fire  = s_aop_valid & s_aop_ready;

  // Decode the location from AWSIZE and the line offset
  // A compare-and-swap of N bytes has AWSIZE for 2N bytes, and its location
  // is the lower half of that window.
  always @(*) begin
    alloc_wide = s_aop_size == 3'd3;
    case (s_aop_size)
      3'd4: alloc_shift = SHIFT_8;
      3'd5: alloc_shift = SHIFT_16;
      default: alloc_shift = SHIFT_4;
    endcase
    alloc_bytes = POSITION_ONE << s_aop_size;
    if (s_aop_atop == `TCB_ATOP_CAS) alloc_bytes = alloc_bytes >> 1;
    alloc_start = {1'b0, s_aop_offset[`TCB_LINE_OFFSET_W-2:0]};
    alloc_end   = alloc_start + alloc_bytes;
    for (byte_index = 0; byte_index < HALF_BYTES; byte_index = byte_index + 1) begin
      alloc_location[byte_index] = (byte_index[POSITION_W-1:0] >= alloc_start) &&
          (byte_index[POSITION_W-1:0] < alloc_end);
    end
  end

  // Start the execution with the read, a new one ahead of the held one
  assign s_aexe_ready = rst_n & ~hold_valid_reg;
  assign exec_valid   = hold_valid_reg | s_aexe_valid;
  assign exec_slot    = s_aexe_valid ? s_aexe_idx : hold_slot_reg;
  assign exec_opnd    = s_aexe_valid ? s_aexe_opnd : hold_opnd_reg;
  assign exec_fire    = exec_valid & m_arw_ready;
  assign m_arw_valid  = exec_valid;
  assign m_arw_slot   = exec_slot;
  assign m_arw_armed  = hold_valid_reg | s_aexe_armed;

  // Hold an execution until its read goes
  always @(*) begin
    hold_valid_next = rst_n & (hold_valid_reg ? ~(exec_fire & ~s_aexe_valid) :
        (s_aexe_valid & ~m_arw_ready));
  end

  always @(posedge clk) begin
    if (!hold_valid_reg) begin
      hold_slot_reg <= s_aexe_idx;
      hold_opnd_reg <= s_aexe_opnd;
    end
  end

  // Move the swap value down onto the location
  always @(*) begin
    case (shift_mem[exec_opnd])
      SHIFT_8:  exec_swap = data_mem[exec_opnd] >> 64;
      SHIFT_16: exec_swap = data_mem[exec_opnd] >> 128;
      default:  exec_swap = data_mem[exec_opnd] >> 32;
    endcase
  end

  always @(*) begin
    read_valid_next  = rst_n & exec_fire;
    write_valid_next = rst_n & read_valid_reg;
  end

  always @(posedge clk) begin
    read_entry_reg    <= exec_opnd;
    read_slot_reg     <= exec_slot;
    read_atop_reg     <= atop_mem[exec_opnd];
    read_wide_reg     <= wide_mem[exec_opnd];
    read_half_reg     <= half_mem[exec_opnd];
    read_location_reg <= location_mem[exec_opnd];
    read_operand_reg  <= data_mem[exec_opnd];
    read_swap_reg     <= exec_swap;
  end

  // Compute on the slot data
  tcb_atomic_alu u_alu (
      .atop(read_atop_reg),
      .wide(read_wide_reg),
      .half(read_half_reg),
      .location(read_location_reg),
      .operand(read_operand_reg),
      .swap(read_swap_reg),
      .line(ard_data),
      .old_value(alu_old),
      .new_value(alu_new),
      .equal(alu_equal)
  );

  always @(posedge clk) begin
    write_entry_reg <= read_entry_reg;
    write_slot_reg <= read_slot_reg;
    write_data_reg <= alu_new;
    write_mask_reg  <= read_half_reg ? {read_location_reg, {HALF_BYTES{1'b0}}} :
        {{HALF_BYTES{1'b0}}, read_location_reg};
  end

  // Store the operand, then the old value over it
  always @(posedge clk) begin
    for (store_entry = 0; store_entry < ENTRIES; store_entry = store_entry + 1) begin
      if (alloc_fire && free_idx == store_entry[OPND_W-1:0]) begin
        atop_mem[store_entry]     <= s_aop_atop;
        wide_mem[store_entry]     <= alloc_wide;
        half_mem[store_entry]     <= s_aop_offset[`TCB_LINE_OFFSET_W-1];
        shift_mem[store_entry]    <= alloc_shift;
        location_mem[store_entry] <= alloc_location;
      end
      if (read_valid_reg && read_entry_reg == store_entry[OPND_W-1:0]) begin
        data_mem[store_entry] <= alu_old;
      end else if (s_aopw_valid && s_aopw_idx == store_entry[OPND_W-1:0]) begin
        data_mem[store_entry] <= s_aopw_data;
      end
    end
  end

  // Track each entry from allocation to its R beat
  // An entry is freed only once its W beat has come as well, because a
  // failed atomic can return on R before its operand arrives.
  always @(*) begin
    busy_next = busy_reg;
    operand_next = operand_reg;
    done_next = done_reg;
    fail_next = fail_reg;
    returned_next = returned_reg;
    for (state_entry = 0; state_entry < ENTRIES; state_entry = state_entry + 1) begin
      if (s_aopw_valid && s_aopw_idx == state_entry[OPND_W-1:0]) operand_next[state_entry] = 1'b1;
      if (write_valid_reg && write_entry_reg == state_entry[OPND_W-1:0])
        done_next[state_entry] = 1'b1;
      if (s_afail_valid && s_afail_opnd == state_entry[OPND_W-1:0]) fail_next[state_entry] = 1'b1;
      if (s_aret_done_valid && s_aret_done_idx == state_entry[OPND_W-1:0]) begin
        returned_next[state_entry] = 1'b1;
      end
      if (returned_next[state_entry] && operand_next[state_entry]) busy_next[state_entry] = 1'b0;
      if (alloc_fire && free_idx == state_entry[OPND_W-1:0]) begin
        busy_next[state_entry] = 1'b1;
        operand_next[state_entry] = 1'b0;
        done_next[state_entry] = 1'b0;
        fail_next[state_entry] = 1'b0;
        returned_next[state_entry] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg        <= {ENTRIES{1'b0}};
      operand_reg     <= {ENTRIES{1'b0}};
      done_reg        <= {ENTRIES{1'b0}};
      fail_reg        <= {ENTRIES{1'b0}};
      returned_reg    <= {ENTRIES{1'b0}};
      hold_valid_reg  <= 1'b0;
      read_valid_reg  <= 1'b0;
      write_valid_reg <= 1'b0;
    end else begin
      busy_reg        <= busy_next;
      operand_reg     <= operand_next;
      done_reg        <= done_next;
      fail_reg        <= fail_next;
      returned_reg    <= returned_next;
      hold_valid_reg  <= hold_valid_next;
      read_valid_reg  <= read_valid_next;
      write_valid_reg <= write_valid_next;
    end
  end

  // Land the result
  assign m_awr_data        = {write_data_reg, write_data_reg};
  assign m_awr_mask        = write_mask_reg;
  assign m_aexe_done_valid = write_valid_reg;
  assign m_aexe_done_idx   = write_slot_reg;

  // Serve the old value in its own lanes, or zero data on failure
  wire              ret_fail = fail_reg[aret_idx];
  wire [HALF_W-1:0] ret_old = ret_fail ? {HALF_W{1'b0}} : data_mem[aret_idx];

  assign aret_ready_vec = busy_reg & (done_reg | fail_reg) & ~returned_reg;
  assign aret_data = half_mem[aret_idx] ? {ret_old, {HALF_W{1'b0}}} : {{HALF_W{1'b0}}, ret_old};
  assign aret_err = ret_fail;
  assign idle = ~|busy_reg;

endmodule
