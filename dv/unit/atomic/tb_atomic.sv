// Atomic unit testbench

`include "tcb_defines.vh"

module tb_atomic #(
    parameter NUM_WT = 128
);

  localparam IDX_W = $clog2(NUM_WT);
  localparam LINE_W = `TCB_LINE_W;
  localparam MASK_W = `TCB_MASK_W;
  localparam HALF_W = `TCB_OPND_DATA_W;
  localparam ENTRIES = `TCB_OPND_ENTRIES;
  localparam OPND_W = `TCB_OPND_W;
  localparam int RANDOM_CYCLES = 60000;
  localparam int PHASE_CYCLES = 3000;
  localparam int PROGRESS_CYCLES = 20000;
  localparam int MAX_REPORTS = 20;
  localparam int WATCHDOG = 400000;

  import "DPI-C" function int tcb_atomic_model(
    input int atop,
    input int size,
    input int offset,
    input bit [LINE_W-1:0] line,
    input bit [HALF_W-1:0] wdata,
    output bit [LINE_W-1:0] new_line,
    output bit [LINE_W-1:0] old_data
  );

  typedef enum int {
    FREE,
    ALLOCATED,
    EXECUTED,
    FAILED
  } state_t;

  typedef struct {
    state_t            state;
    int                atop;
    int                size;
    int                offset;
    int                slot;
    int                mode;
    bit                has_operand;
    bit                loaded;
    bit                returned;
    int                exec_cycle;
    int                read_cycle;
    int                ready_from;
    int                free_from;
    logic [HALF_W-1:0] wdata;
    logic [LINE_W-1:0] new_line;
    logic [LINE_W-1:0] old_data;
    bit                matched;
  } entry_t;

  typedef struct {
    int atop;
    int size;
    int offset;
    int mode;
  } request_t;

  typedef struct {
    int                due;
    bit                known;
    logic [LINE_W-1:0] line;
  } snoop_t;

  // Device under test and its line buffer
  logic                      clk;
  logic                      rst_n;
  logic                      s_aop_valid;
  logic                      s_aop_ready;
  logic [        OPND_W-1:0] s_aop_idx;
  logic [   `TCB_ATOP_W-1:0] s_aop_atop;
  logic [`TCB_AXI_SIZE_W-1:0] s_aop_size;
  logic [`TCB_LINE_OFFSET_W-1:0] s_aop_offset;
  logic                      s_aopw_valid;
  logic [        OPND_W-1:0] s_aopw_idx;
  logic [        HALF_W-1:0] s_aopw_data;
  logic                      s_aexe_valid;
  logic                      s_aexe_ready;
  logic [         IDX_W-1:0] s_aexe_idx;
  logic [        OPND_W-1:0] s_aexe_opnd;
  logic                      s_aexe_armed;
  logic                      m_aexe_done_valid;
  logic [         IDX_W-1:0] m_aexe_done_idx;
  logic                      s_afail_valid;
  logic [        OPND_W-1:0] s_afail_opnd;
  logic                      arw_valid;
  logic                      arw_ready;
  logic [         IDX_W-1:0] arw_slot;
  logic                      arw_armed;
  logic [        LINE_W-1:0] ard_data;
  logic [        LINE_W-1:0] awr_data;
  logic [        MASK_W-1:0] awr_mask;
  logic [       ENTRIES-1:0] aret_ready_vec;
  logic [        OPND_W-1:0] aret_idx;
  logic [        LINE_W-1:0] aret_data;
  logic                      aret_err;
  logic                      s_aret_done_valid;
  logic [        OPND_W-1:0] s_aret_done_idx;
  logic                      idle;

  logic                      s_w_valid;
  logic                      s_w_ready;
  logic [         IDX_W-1:0] s_w_slot;
  logic [        LINE_W-1:0] s_w_data;
  logic                      s_snprd_valid;
  logic [         IDX_W-1:0] s_snprd_slot;
  logic [ `TCB_SNP_ID_W-1:0] s_snprd_id;
  logic                      m_rdat_valid;
  logic [        LINE_W-1:0] m_rdat_data;
  logic                      copy_ready;

  tcb_atomic #(
      .NUM_WT(NUM_WT)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_aop_valid(s_aop_valid),
      .s_aop_ready(s_aop_ready),
      .s_aop_idx(s_aop_idx),
      .s_aop_atop(s_aop_atop),
      .s_aop_size(s_aop_size),
      .s_aop_offset(s_aop_offset),
      .s_aopw_valid(s_aopw_valid),
      .s_aopw_idx(s_aopw_idx),
      .s_aopw_data(s_aopw_data),
      .s_aexe_valid(s_aexe_valid),
      .s_aexe_ready(s_aexe_ready),
      .s_aexe_idx(s_aexe_idx),
      .s_aexe_opnd(s_aexe_opnd),
      .s_aexe_armed(s_aexe_armed),
      .m_aexe_done_valid(m_aexe_done_valid),
      .m_aexe_done_idx(m_aexe_done_idx),
      .s_afail_valid(s_afail_valid),
      .s_afail_opnd(s_afail_opnd),
      .m_arw_valid(arw_valid),
      .m_arw_ready(arw_ready),
      .m_arw_slot(arw_slot),
      .m_arw_armed(arw_armed),
      .ard_data(ard_data),
      .m_awr_data(awr_data),
      .m_awr_mask(awr_mask),
      .aret_ready_vec(aret_ready_vec),
      .aret_idx(aret_idx),
      .aret_data(aret_data),
      .aret_err(aret_err),
      .s_aret_done_valid(s_aret_done_valid),
      .s_aret_done_idx(s_aret_done_idx),
      .idle(idle)
  );

  // Only the W, snoop read and atomic ports of the line buffer are used
  tcb_line_buffer #(
      .NUM_WT(NUM_WT),
      .NUM_RT(NUM_WT)
  ) u_line_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .s_w_valid(s_w_valid),
      .s_w_ready(s_w_ready),
      .s_w_slot(s_w_slot),
      .s_w_data(s_w_data),
      .s_w_strb({MASK_W{1'b1}}),
      .s_fill_valid(1'b0),
      .s_fill_txn('0),
      .s_fill_data('0),
      .fill_mask_idx(),
      .fill_mask('0),
      .m_fill_done_valid(),
      .m_fill_done_idx(),
      .m_rfill_done_valid(),
      .m_rfill_done_idx(),
      .fill_free(),
      .s_copy_valid(1'b0),
      .s_copy_ready(copy_ready),
      .s_copy_src('0),
      .s_copy_dst('0),
      .s_copy_mask('0),
      .m_copy_done_valid(),
      .m_copy_done_dst(),
      .s_arw_valid(arw_valid),
      .s_arw_ready(arw_ready),
      .s_arw_slot(arw_slot),
      .s_arw_armed(arw_armed),
      .m_ard_data(ard_data),
      .s_awr_data(awr_data),
      .s_awr_mask(awr_mask),
      .s_snprd_valid(s_snprd_valid),
      .s_snprd_slot(s_snprd_slot),
      .s_snprd_id(s_snprd_id),
      .s_relrd_valid(1'b0),
      .s_relrd_ready(),
      .s_relrd_slot('0),
      .s_relrd_kind('0),
      .s_relrd_txn('0),
      .s_relrd_be('0),
      .m_rdat_valid(m_rdat_valid),
      .m_rdat_kind(),
      .m_rdat_id(),
      .m_rdat_data(m_rdat_data),
      .m_rdat_be(),
      .s_rbeat_valid(1'b0),
      .s_rbeat_slot('0),
      .m_rbeat_valid(),
      .m_rbeat_data()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Model state
  entry_t            entries           [ENTRIES];
  logic [LINE_W-1:0] slot_line         [ NUM_WT];
  logic [LINE_W-1:0] array_line        [ NUM_WT];
  bit                array_known       [ NUM_WT];
  bit                slot_busy         [ NUM_WT];
  request_t          requests          [      $];

  // W beat being offered, snoop data owed, and the execution waiting for
  // its read
  bit                w_pending;
  int                w_entry;
  snoop_t            snoop_queue       [      $];
  int                snoop_age;
  int                waiting;
  int                wait_cycles;

  // Knobs
  int                p_alloc;
  int                p_operand;
  int                p_exec;
  int                p_fail;
  int                p_return;
  int                p_snoop;
  bit                directed;

  // Results
  int                passed;
  int                failed;
  int                reports;
  int                cycle;

  // Arm every execution, and every eighth cycle without one, as a grant that
  // does not commit does
  assign s_aexe_armed = s_aexe_valid || cycle % 8 == 5;
  int                executed;
  int                failures;
  int                returns;
  int                directed_done;

  // Cover points
  int                cov_op_size       [4][6];
  int                cov_offsets       [4][6];
  int                cov_cas_match;
  int                cov_cas_miss;
  int                cov_carry_word;
  int                cov_wrap;
  int                cov_full;
  int                cov_fail_before_w;
  int                cov_fail_after_w;
  int                cov_return_before_w;
  int                cov_snoop_age      [4];
  int                cov_exec_refused;
  int                cov_wait_long;
  int                cov_exec_beside_wait;
  int                snoop_commit_cases;
  bit                offset_seen       [4][6][64];

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] value;
    for (int i = 0; i < LINE_W / 32; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  bit stop_on_fail = $test$plusargs("stop_on_fail");

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reports < MAX_REPORTS) begin
        reports++;
        $display("atomic: FAIL cycle %0d: %s", cycle, what);
      end
      if (stop_on_fail) $fatal(1, "atomic: stopped at the first failed check");
    end
  endfunction

  function automatic int location_bytes(int atop, int size);
    return (atop == `TCB_ATOP_CAS) ? (1 << size) / 2 : (1 << size);
  endfunction

  // Queue every opcode, size and legal offset, each with its special values
  function automatic void queue_directed();
    request_t request;
    for (int atop = 1; atop <= 3; atop++) begin
      for (int size = 2; size <= 5; size++) begin
        int modes;
        if (atop != `TCB_ATOP_CAS && size > 3) continue;
        if (atop == `TCB_ATOP_CAS && size < 3) continue;
        modes = (atop == `TCB_ATOP_FETCH_ADD) ? 5 : (atop == `TCB_ATOP_CAS) ? 3 : 1;
        for (int offset = 0; offset < 64; offset += 1 << size) begin
          for (int mode = 0; mode < modes; mode++) begin
            request.atop = atop;
            request.size = size;
            request.offset = offset;
            request.mode = mode;
            requests.push_back(request);
          end
        end
      end
    end
  endfunction

  function automatic request_t random_request();
    request_t request;
    request.atop = $urandom_range(3, 1);
    if (request.atop == `TCB_ATOP_CAS) request.size = $urandom_range(5, 3);
    else request.size = $urandom_range(3, 2);
    request.offset = $urandom_range(63, 0) & ~((1 << request.size) - 1);
    request.mode = $urandom_range(4, 0);
    if (request.atop == `TCB_ATOP_SWAP) request.mode = 0;
    if (request.atop == `TCB_ATOP_CAS && request.mode > 2) request.mode = 1;
    return request;
  endfunction

  // Build the line and the W half of an atomic
  // Fetch-add modes: 0 random, 1 all ones plus one (wraps to zero and must
  // not carry out of the location), 2 low word all ones plus one, 3 add of
  // all ones, 4 small values. Compare-and-swap modes: 0 random, 1 compare
  // equal to the old value, 2 compare one bit off.
  function automatic void make_values(input request_t request, output logic [LINE_W-1:0] line,
                                      output logic [HALF_W-1:0] wdata);
    logic [LINE_W-1:0] window;
    int bytes;
    int base;
    bytes = location_bytes(request.atop, request.size);
    base = request.offset;
    line = random_line();
    window = random_line();
    if (request.atop == `TCB_ATOP_FETCH_ADD) begin
      case (request.mode)
        1: begin
          line = '1;
          for (int i = 0; i < bytes; i++) window[(base+i)*8+:8] = (i == 0) ? 8'h01 : 8'h00;
        end
        2: begin
          for (int i = 0; i < bytes; i++) begin
            line[(base+i)*8+:8] = (i < 4) ? 8'hff : 8'h00;
            window[(base+i)*8+:8] = (i == 0) ? 8'h01 : 8'h00;
          end
        end
        3: for (int i = 0; i < bytes; i++) window[(base+i)*8+:8] = 8'hff;
        4: begin
          for (int i = 0; i < bytes; i++) begin
            line[(base+i)*8+:8] = (i == 0) ? 8'(request.offset) : 8'h00;
            window[(base+i)*8+:8] = (i == 0) ? 8'h03 : 8'h00;
          end
        end
        default: ;
      endcase
    end else if (request.atop == `TCB_ATOP_CAS) begin
      if (request.mode == 1 || request.mode == 2) begin
        for (int i = 0; i < bytes; i++) window[(base+i)*8+:8] = line[(base+i)*8+:8];
      end
      if (request.mode == 2) begin
        int bit_index;
        bit_index = $urandom_range(bytes * 8 - 1, 0);
        window[base*8+bit_index] = ~window[base*8+bit_index];
      end
    end
    wdata = (request.offset >= 32) ? window[LINE_W-1:HALF_W] : window[HALF_W-1:0];
  endfunction

  function automatic int pick_slot();
    for (int attempt = 0; attempt < 16; attempt++) begin
      int slot;
      slot = $urandom_range(NUM_WT - 1, 0);
      if (!slot_busy[slot]) return slot;
    end
    return -1;
  endfunction

  function automatic int busy_entries();
    int count = 0;
    for (int e = 0; e < ENTRIES; e++) if (entries[e].state != FREE) count++;
    return count;
  endfunction

  // Pick an entry in a state, or -1
  function automatic int pick_entry(state_t state, bit need_operand, bit need_loaded);
    int start;
    start = $urandom_range(ENTRIES - 1, 0);
    for (int k = 0; k < ENTRIES; k++) begin
      int e;
      e = (start + k) % ENTRIES;
      if (entries[e].state != state) continue;
      if (need_operand && !entries[e].has_operand) continue;
      if (need_loaded && !entries[e].loaded) continue;
      return e;
    end
    return -1;
  endfunction

  function automatic void clear_inputs();
    s_aop_valid = 0;
    s_aopw_valid = 0;
    s_aexe_valid = 0;
    s_afail_valid = 0;
    s_aret_done_valid = 0;
    s_snprd_valid = 0;
    s_aop_atop = 3'($urandom());
    s_aop_size = 3'($urandom());
    s_aop_offset = 6'($urandom());
    s_aopw_idx = 3'($urandom());
    s_aopw_data = random_line();
    s_aexe_idx = 7'($urandom());
    s_aexe_opnd = 3'($urandom());
    s_afail_opnd = 3'($urandom());
    s_aret_done_idx = 3'($urandom());
    s_snprd_slot = 7'($urandom());
    s_snprd_id = 8'($urandom());
  endfunction

  function automatic void model_reset();
    for (int e = 0; e < ENTRIES; e++) entries[e].state = FREE;
    for (int s = 0; s < NUM_WT; s++) begin
      slot_busy[s]   = 0;
      array_known[s] = 0;
    end
    w_pending = 0;
    snoop_queue.delete();
    waiting = -1;
  endfunction

  // Check the outputs registered at the last edge
  task automatic check_registered();
    bit done_expected;
    int done_slot;
    logic [ENTRIES-1:0] ready_expected;

    done_expected = 0;
    done_slot = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entries[e].state == EXECUTED && entries[e].read_cycle >= 0 &&
          entries[e].read_cycle + 2 == cycle) begin
        done_expected = 1;
        done_slot = entries[e].slot;
        entries[e].ready_from = cycle + 1;
      end
    end
    check(m_aexe_done_valid === done_expected &&
              (!done_expected || int'(m_aexe_done_idx) == done_slot),
          $sformatf("landing %b slot %0d, expected %b slot %0d", m_aexe_done_valid,
                    m_aexe_done_idx, done_expected, done_slot));

    // Snoop data two cycles after its read, new value once the atomic has
    // been read
    if (snoop_queue.size() != 0 && snoop_queue[0].due == cycle) begin
      snoop_t snoop;
      snoop = snoop_queue.pop_front();
      check(m_rdat_valid === 1'b1 && (!snoop.known || m_rdat_data === snoop.line),
            "snoop data differs from the line with every atomic read before or with it");
    end else begin
      check(m_rdat_valid === 1'b0, "snoop data without a snoop read");
    end

    // Entries with an old value or a failure, not yet returned
    for (int e = 0; e < ENTRIES; e++) begin
      ready_expected[e] = entries[e].state != FREE && !entries[e].returned &&
          (entries[e].state == FAILED || (entries[e].state == EXECUTED &&
          entries[e].ready_from != 0 && entries[e].ready_from <= cycle));
    end
    check(aret_ready_vec === ready_expected, $sformatf("aret_ready_vec %b, expected %b",
                                                       aret_ready_vec, ready_expected));
    check(s_aop_ready === (busy_entries() < ENTRIES), $sformatf(
          "aop ready %b with %0d entries busy", s_aop_ready, busy_entries()));
    check(idle === (busy_entries() == 0), "idle");
  endtask

  // Follow the execution read: at commit, or while it waits, in the first
  // cycle in which no snoop reads another slot. A new execution goes ahead
  // of a waiting one. The array shows the result to every read from the
  // execution's read on.
  task automatic take_execution();
    int e;
    bit read_now;
    check(arw_armed === (s_aexe_armed || waiting >= 0),
          "atomic read armed exactly with an armed or a held execution");
    e = waiting;
    if (s_aexe_valid) begin
      e = s_aexe_opnd;
      entries[e].state = EXECUTED;
      entries[e].exec_cycle = cycle;
      entries[e].read_cycle = -1;
    end
    if (e < 0) begin
      check(arw_valid === 1'b0, "atomic read without an execution");
      return;
    end
    read_now = !s_snprd_valid || int'(s_snprd_slot) == entries[e].slot;
    check(arw_valid === 1'b1 && int'(arw_slot) == entries[e].slot && arw_ready === read_now,
          $sformatf("atomic read of slot %0d valid %b ready %b, expected ready %b",
                    entries[e].slot, arw_valid, arw_ready, read_now));
    if (read_now) begin
      entries[e].read_cycle = cycle;
      array_line[entries[e].slot] = entries[e].new_line;
      if (e == waiting) begin
        if (wait_cycles > 1) cov_wait_long++;
        waiting = -1;
      end
    end else begin
      check(waiting < 0 || e == waiting, "a second execution waits");
      if (waiting < 0) begin
        cov_exec_refused++;
        wait_cycles = 0;
      end
      waiting = e;
      wait_cycles++;
    end
    if (waiting >= 0) begin
      check(e == waiting || read_now, "a new execution beside a waiting one is read at once");
    end
  endtask

  // Choose this cycle's inputs and record what the unit takes
  task automatic run_cycle();
    int e;
    int slot;
    request_t request;
    logic [LINE_W-1:0] line;
    logic [HALF_W-1:0] wdata;
    logic [LINE_W-1:0] new_line;
    logic [LINE_W-1:0] old_data;
    int matched;
    bit snoop_now;
    int fail_entry;

    clear_inputs();

    // Snoop reads race the atomics that were just read, or keep a waiting
    // execution waiting, or read its slot and with it execute it
    snoop_now = 0;
    if (waiting >= 0 && chance(p_snoop)) begin
      slot = chance(40) ? entries[waiting].slot : $urandom_range(NUM_WT - 1, 0);
      if (!(w_pending && entries[w_entry].slot == slot)) begin
        s_snprd_valid = 1;
        s_snprd_slot = IDX_W'(slot);
        snoop_age = (slot == entries[waiting].slot) ? 0 : -1;
        snoop_now = 1;
      end
    end
    for (int k = 0; k < ENTRIES && !snoop_now; k++) begin
      if (entries[k].state == EXECUTED && entries[k].read_cycle >= 0 &&
          cycle - entries[k].read_cycle <= 3 && chance(p_snoop)) begin
        s_snprd_valid = 1;
        s_snprd_slot = IDX_W'(entries[k].slot);
        snoop_age = cycle - entries[k].read_cycle;
        snoop_now = 1;
      end
    end
    if (!snoop_now && chance(p_snoop / 4)) begin
      slot = $urandom_range(NUM_WT - 1, 0);
      if (!(w_pending && entries[w_entry].slot == slot)) begin
        s_snprd_valid = 1;
        s_snprd_slot = IDX_W'(slot);
        snoop_age = -1;
        snoop_now = 1;
      end
    end

    // Allocate, and load the slot's line through a W beat
    if (!w_pending && chance(p_alloc) && !(directed && requests.size() == 0)) begin
      slot = pick_slot();
      if (slot >= 0) begin
        request = (requests.size() != 0) ? requests[0] : random_request();
        s_aop_valid = 1;
        s_aop_atop = 3'(request.atop);
        s_aop_size = 3'(request.size);
        s_aop_offset = 6'(request.offset);
      end
    end

    // Operand from the W beat
    e = pick_entry(ALLOCATED, 0, 0);
    if (e >= 0 && entries[e].has_operand) e = -1;
    if (e < 0) begin
      for (int k = 0; k < ENTRIES; k++) begin
        if (entries[k].state == FAILED && !entries[k].has_operand) e = k;
      end
    end
    if (e >= 0 && chance(p_operand)) begin
      s_aopw_valid = 1;
      s_aopw_idx = OPND_W'(e);
      s_aopw_data = entries[e].wdata;
    end

    // Execute at commit, whatever the snoop reads, unless an execution still
    // waits for its read
    e = pick_entry(ALLOCATED, 1, 1);
    if (e >= 0 && s_aopw_valid && int'(s_aopw_idx) == e) e = -1;
    if (e >= 0 && waiting < 0 && chance(p_exec)) begin
      s_aexe_valid = 1;
      s_aexe_idx = IDX_W'(entries[e].slot);
      s_aexe_opnd = OPND_W'(e);
    end else if (e >= 0 && waiting >= 0 && chance(p_exec / 2)) begin
      // A snoop decides on an atomic while another waits: the execution
      // comes with the snoop read of its slot
      s_aexe_valid = 1;
      s_aexe_idx = IDX_W'(entries[e].slot);
      s_aexe_opnd = OPND_W'(e);
      s_snprd_valid = 1;
      s_snprd_slot = IDX_W'(entries[e].slot);
      snoop_age = 0;
      cov_exec_beside_wait++;
    end

    // Fail an atomic that has not executed
    fail_entry = pick_entry(ALLOCATED, 0, 0);
    if (fail_entry >= 0 && s_aexe_valid && int'(s_aexe_opnd) == fail_entry) fail_entry = -1;
    if (fail_entry >= 0 && chance(p_fail)) begin
      s_afail_valid = 1;
      s_afail_opnd  = OPND_W'(fail_entry);
    end

    // Look up a ready entry and sometimes take its R beat
    aret_idx = OPND_W'($urandom());
    for (int k = 0; k < ENTRIES; k++) begin
      if (aret_ready_vec[k] && chance(50)) aret_idx = OPND_W'(k);
    end
    #1;
    if (aret_ready_vec[aret_idx]) begin
      e = aret_idx;
      if (entries[e].state == FAILED) begin
        check(aret_err === 1'b1 && aret_data === '0, "failed atomic returns SLVERR and zero data");
      end else begin
        check(aret_err === 1'b0 && aret_data === entries[e].old_data, $sformatf(
              "old value of atomic %0d/%0d at offset 0x%0h", entries[e].atop, entries[e].size,
              entries[e].offset));
      end
      if (chance(p_return)) begin
        s_aret_done_valid = 1;
        s_aret_done_idx = aret_idx;
      end
    end

    // W beat into the line buffer
    if (w_pending) begin
      s_w_valid = 1;
      s_w_slot = IDX_W'(entries[w_entry].slot);
      s_w_data = slot_line[entries[w_entry].slot];
    end else begin
      s_w_valid = 0;
    end
    #1;

    // Take the handshakes
    check(s_aexe_ready === (waiting < 0) && copy_ready === (waiting < 0),
          "execution taken at commit unless one waits for its read");
    if (s_w_valid && s_w_ready) begin
      array_line[s_w_slot] = s_w_data;
      array_known[s_w_slot] = 1;
      entries[w_entry].loaded = 1;
      w_pending = 0;
    end


    if (s_aop_valid && s_aop_ready) begin
      e = s_aop_idx;
      check(entries[e].state == FREE, $sformatf("entry %0d allocated while busy", e));
      if (requests.size() != 0) begin
        void'(requests.pop_front());
        directed_done++;
      end
      make_values(request, line, wdata);
      entries[e].state = ALLOCATED;
      entries[e].atop = request.atop;
      entries[e].size = request.size;
      entries[e].offset = request.offset;
      entries[e].mode = request.mode;
      entries[e].slot = slot;
      entries[e].has_operand = 0;
      entries[e].loaded = 0;
      entries[e].returned = 0;
      entries[e].ready_from = 0;
      entries[e].wdata = wdata;
      slot_busy[slot] = 1;
      slot_line[slot] = line;
      w_pending = 1;
      w_entry = e;
    end else if (s_aop_valid) begin
      cov_full++;
    end

    if (s_aopw_valid) begin
      if (entries[s_aopw_idx].state == FAILED) cov_fail_before_w++;
      if (entries[s_aopw_idx].returned) cov_return_before_w++;
      entries[s_aopw_idx].has_operand = 1;
    end

    if (s_aexe_valid) begin
      e = s_aexe_opnd;
      matched = tcb_atomic_model(entries[e].atop, entries[e].size, entries[e].offset,
                                 slot_line[entries[e].slot], entries[e].wdata, new_line,
                                 old_data);
      entries[e].new_line = new_line;
      entries[e].old_data = old_data;
      entries[e].matched = matched != 0;
      slot_line[entries[e].slot] = new_line;
      cov_op_size[entries[e].atop][entries[e].size]++;
      if (!offset_seen[entries[e].atop][entries[e].size][entries[e].offset]) begin
        offset_seen[entries[e].atop][entries[e].size][entries[e].offset] = 1;
        cov_offsets[entries[e].atop][entries[e].size]++;
      end
      if (entries[e].atop == `TCB_ATOP_CAS) begin
        if (matched != 0) cov_cas_match++;
        else cov_cas_miss++;
      end
      if (entries[e].atop == `TCB_ATOP_FETCH_ADD && entries[e].mode == 1) cov_wrap++;
      if (entries[e].atop == `TCB_ATOP_FETCH_ADD && entries[e].mode == 2 && entries[e].size == 3)
        cov_carry_word++;
      executed++;
    end

    // Execution read, then the snoop read that may share it
    take_execution();

    if (s_snprd_valid) begin
      snoop_t snoop;
      snoop.due = cycle + 2;
      snoop.line = array_line[s_snprd_slot];
      snoop.known = array_known[s_snprd_slot];
      snoop_queue.push_back(snoop);
      if (snoop_age >= 0) cov_snoop_age[snoop_age]++;
    end

    if (s_afail_valid) begin
      e = s_afail_opnd;
      if (entries[e].has_operand) cov_fail_after_w++;
      entries[e].state = FAILED;
      failures++;
    end

    if (s_aret_done_valid) begin
      e = s_aret_done_idx;
      entries[e].returned = 1;
      returns++;
    end

    // Free entries whose R beat has gone and whose W beat has come
    for (int k = 0; k < ENTRIES; k++) begin
      if (entries[k].state != FREE && entries[k].returned && entries[k].has_operand) begin
        slot_busy[entries[k].slot] = 0;
        entries[k].state = FREE;
      end
    end
  endtask

  // Commit an atomic in a cycle in which a snoop reads another slot, keep
  // other snoop reads going for gap - 1 cycles, then let a snoop read the
  // atomic's own slot, as a snoop that decided on the committed atomic does.
  // The atomic is taken at its commit, its read goes with that snoop read,
  // and the snoop data carries the result from the reference model.
  task automatic snoop_commit_case(input int gap, input int atop, input int size, input int offset);
    request_t request;
    logic [LINE_W-1:0] line;
    logic [HALF_W-1:0] wdata;
    logic [LINE_W-1:0] new_line;
    logic [LINE_W-1:0] old_data;
    int matched;
    int e;
    int slot;
    int other;

    request.atop = atop;
    request.size = size;
    request.offset = offset;
    request.mode = 1;
    make_values(request, line, wdata);
    slot = 5 + gap;
    other = (slot + NUM_WT / 2) % NUM_WT;
    $display("atomic: directed commit during a snoop read, op %0d size %0d offset %0d, gap %0d",
             atop, size, offset, gap);

    // Allocate, then load the line and the operand
    clear_inputs();
    s_aop_valid = 1;
    s_aop_atop = 3'(atop);
    s_aop_size = 3'(size);
    s_aop_offset = 6'(offset);
    #1;
    check(s_aop_ready === 1'b1, "directed: operand entry free");
    e = s_aop_idx;
    @(negedge clk);
    cycle++;
    clear_inputs();
    s_w_valid = 1;
    s_w_slot = IDX_W'(slot);
    s_w_data = line;
    s_aopw_valid = 1;
    s_aopw_idx = OPND_W'(e);
    s_aopw_data = wdata;
    #1;
    check(s_w_ready === 1'b1, "directed: W beat taken");
    @(negedge clk);
    cycle++;
    s_w_valid = 0;
    matched = tcb_atomic_model(atop, size, offset, line, wdata, new_line, old_data);

    // Commit while a snoop reads another slot
    clear_inputs();
    s_snprd_valid = 1;
    s_snprd_slot = IDX_W'(other);
    s_aexe_valid = 1;
    s_aexe_idx = IDX_W'(slot);
    s_aexe_opnd = OPND_W'(e);
    #1;
    check(copy_ready === 1'b1 && s_aexe_ready === 1'b1,
          "directed: commit not held off by a snoop read of another slot");
    check(arw_valid === 1'b1 && arw_ready === 1'b0, "directed: read waits for the snoop read");
    for (int k = 1; k <= gap + 3; k++) begin
      @(negedge clk);
      cycle++;
      check(m_rdat_valid === (k >= 2 && k <= gap + 2), "directed: data of every snoop read");
      if (k == gap + 2) begin
        check(m_rdat_valid === 1'b1 && m_rdat_data === new_line,
              "directed: snoop that shares the read returns the atomic's result");
        check(m_aexe_done_valid === 1'b1 && int'(m_aexe_done_idx) == slot,
              "directed: result lands two cycles after the shared read");
      end else begin
        check(m_aexe_done_valid === 1'b0, "directed: no landing before the read");
      end
      clear_inputs();
      if (k < gap) begin
        s_snprd_valid = 1;
        s_snprd_slot = IDX_W'(other + k);
      end else if (k == gap) begin
        s_snprd_valid = 1;
        s_snprd_slot = IDX_W'(slot);
      end
      #1;
      if (k <= gap) begin
        check(arw_valid === 1'b1 && int'(arw_slot) == slot && arw_ready === (k == gap),
              "directed: atomic offered until the snoop read of its slot");
        check(copy_ready === 1'b0 && s_aexe_ready === 1'b0,
              "directed: no other execution or copy while the read waits");
      end else begin
        check(arw_valid === 1'b0, "directed: atomic read once");
      end
    end

    // Old value, then free the entry
    #1;
    check(aret_ready_vec[e] === 1'b1, "directed: old value ready after the landing");
    aret_idx = OPND_W'(e);
    #1;
    check(aret_err === 1'b0 && aret_data === old_data, "directed: old value");
    s_aret_done_valid = 1;
    s_aret_done_idx = OPND_W'(e);
    @(negedge clk);
    cycle++;
    clear_inputs();
    #1;
    check(idle === 1'b1, "directed: entry freed");
    array_line[slot] = new_line;
    array_known[slot] = 1;
    snoop_commit_cases++;
  endtask

  function automatic void new_phase();
    p_alloc = $urandom_range(90, 20);
    p_operand = $urandom_range(90, 20);
    p_exec = $urandom_range(90, 20);
    p_fail = chance(50) ? $urandom_range(10, 1) : 0;
    p_return = chance(30) ? $urandom_range(10, 2) : $urandom_range(90, 30);
    p_snoop = $urandom_range(90, 10);
  endfunction

  function automatic void report_cover(string name, int count);
    $display("atomic: cover %-34s %0d", name, count);
    check(count != 0, $sformatf("cover point %s never hit", name));
  endfunction

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("atomic: watchdog expired at cycle %0d", cycle);
    $display("atomic: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "atomic: watchdog");
  end

  initial begin
    int phase_end;
    $display("atomic: %0d operand entries, %0d slots", ENTRIES, NUM_WT);
    rst_n = 0;
    clear_inputs();
    s_w_valid = 0;
    s_w_slot = 0;
    s_w_data = '0;
    aret_idx = '0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1;
    #1;

    // Commit during a snoop read, with the atomic's own slot read next or later
    for (int gap = 1; gap <= 3; gap++) begin
      snoop_commit_case(gap, `TCB_ATOP_FETCH_ADD, 3, 8);
      snoop_commit_case(gap, `TCB_ATOP_CAS, 5, 32);
    end
    snoop_commit_case(1, `TCB_ATOP_SWAP, 2, 60);
    $display("atomic: %0d directed commits during a snoop read, %0d passed, %0d failed", snoop_commit_cases,
             passed, failed);

    // Every opcode, size and offset, one at a time
    directed = 1;
    queue_directed();
    $display("atomic: %0d directed atomics queued", requests.size());
    p_alloc = 100;
    p_operand = 100;
    p_exec = 100;
    p_fail = 0;
    p_return = 100;
    p_snoop = 60;
    while (requests.size() != 0 || busy_entries() != 0) begin
      cycle++;
      check_registered();
      run_cycle();
      @(negedge clk);
    end
    $display("atomic: directed sweep done after %0d cycles, %0d passed, %0d failed", cycle, passed,
             failed);

    // Random traffic with failures, back-pressure and a full buffer
    directed = 0;
    phase_end = cycle + RANDOM_CYCLES;
    while (cycle < phase_end) begin
      if (cycle % PHASE_CYCLES == 0) new_phase();
      cycle++;
      check_registered();
      run_cycle();
      @(negedge clk);
      if (cycle % PROGRESS_CYCLES == 0) begin
        $display("atomic: cycle %0d, %0d executed, %0d failed, %0d returned, %0d passed, %0d failed",
                 cycle, executed, failures, returns, passed, failed);
      end
    end

    // Drain
    p_alloc = 0;
    p_operand = 100;
    p_exec = 100;
    p_return = 100;
    for (int i = 0; i < 200 && busy_entries() != 0; i++) begin
      cycle++;
      check_registered();
      run_cycle();
      @(negedge clk);
    end
    check(busy_entries() == 0 && idle === 1'b1, "every entry freed at the end");

    for (int atop = 1; atop <= 3; atop++) begin
      for (int size = 2; size <= 5; size++) begin
        if (atop != `TCB_ATOP_CAS && size > 3) continue;
        if (atop == `TCB_ATOP_CAS && size < 3) continue;
        report_cover($sformatf("op %0d size %0d executed", atop, size), cov_op_size[atop][size]);
        check(cov_offsets[atop][size] == 64 >> size, $sformatf(
              "op %0d size %0d: %0d of %0d offsets", atop, size, cov_offsets[atop][size], 64 >> size));
      end
    end
    report_cover("compare matched", cov_cas_match);
    report_cover("compare missed", cov_cas_miss);
    report_cover("add wrapped to zero", cov_wrap);
    report_cover("add carried into the upper word", cov_carry_word);
    report_cover("operand buffer full", cov_full);
    report_cover("failure before the W beat", cov_fail_before_w);
    report_cover("failure after the W beat", cov_fail_after_w);
    report_cover("R beat before the W beat", cov_return_before_w);
    report_cover("snoop read 1 cycle after the read", cov_snoop_age[1]);
    report_cover("snoop read 2 cycles after the read", cov_snoop_age[2]);
    report_cover("snoop read 3 cycles after the read", cov_snoop_age[3]);
    report_cover("snoop read shared with the atomic's read", cov_snoop_age[0]);
    report_cover("execution held for a snoop read", cov_exec_refused);
    report_cover("execution held for several snoop reads", cov_wait_long);
    report_cover("execution with its snoop read beside a held one", cov_exec_beside_wait);
    report_cover("directed commit during a snoop read", snoop_commit_cases);
    check(directed_done > 0, "directed sweep ran");

    $display("atomic: %0d executed, %0d failed, %0d returned", executed, failures, returns);
    $display("atomic: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "atomic: failed");
    $finish;
  end

endmodule
