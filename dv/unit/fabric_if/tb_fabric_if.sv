// Fabric interface unit testbench

`include "tcb_defines.vh"

module tb_fabric_if;

  localparam CYCLES = 60000;
  localparam WATCHDOG = 400000;

  logic clk;
  logic done_large;
  logic done_small;
  logic done_uneven;
  int   passed_large;
  int   failed_large;
  int   passed_small;
  int   failed_small;
  int   passed_uneven;
  int   failed_uneven;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_fabric_if_bench #(
      .NUM(128),
      .CYCLES(CYCLES),
      .NAME("fabric_if[128]"),
      .ID(0)
  ) u_large (
      .clk(clk),
      .done(done_large),
      .passed(passed_large),
      .failed(failed_large)
  );

  tb_fabric_if_bench #(
      .NUM(4),
      .CYCLES(CYCLES / 2),
      .NAME("fabric_if[4]"),
      .ID(1)
  ) u_small (
      .clk(clk),
      .done(done_small),
      .passed(passed_small),
      .failed(failed_small)
  );

  tb_fabric_if_bench #(
      .NUM(8),
      .NUM_R(32),
      .CYCLES(CYCLES / 2),
      .NAME("fabric_if[8/32]"),
      .ID(2)
  ) u_uneven (
      .clk(clk),
      .done(done_uneven),
      .passed(passed_uneven),
      .failed(failed_uneven)
  );

  // Run the cycle work of every bench from this process, in the order the
  // benches ask for it. Verilator expands each task call in place, so one
  // call site per bench keeps the build small. The benches draw from one
  // random generator, and keeping their order keeps the stimulus of a seed.
  // This process is started ahead of the benches, so it takes the
  // handshakes after each falling edge before any bench resumes.
  int cycle_order[$];

  initial begin
    int benches[$];
    forever begin
      @(negedge clk);
      benches = cycle_order;
      cycle_order.delete();
      foreach (benches[i]) begin
        case (benches[i])
          0: u_large.cycle_work();
          1: u_small.cycle_work();
          default: u_uneven.cycle_work();
        endcase
      end
      #1;
      foreach (benches[i]) begin
        case (benches[i])
          0: u_large.take_handshakes();
          1: u_small.take_handshakes();
          default: u_uneven.take_handshakes();
        endcase
      end
    end
  end

  // Report when every bench finishes
  initial begin
    int cycle;
    int passed;
    int failed;
    cycle = 0;
    @(posedge clk);
    while (!(done_large === 1'b1 && done_small === 1'b1 && done_uneven === 1'b1) &&
           cycle < WATCHDOG) begin
      @(posedge clk);
      cycle++;
    end
    passed = passed_large + passed_small + passed_uneven;
    failed = failed_large + failed_small + failed_uneven;
    if (cycle >= WATCHDOG) begin
      $display("fabric_if: watchdog expired after %0d cycles", cycle);
      $display("fabric_if: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
    $display("fabric_if: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule

module tb_fabric_if_bench #(
    parameter NUM = 128,
    parameter NUM_R = NUM,
    parameter CYCLES = 10000,
    parameter string NAME = "fabric_if",
    parameter int ID = 0
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam IDX_W = $clog2(NUM);
  localparam R_IDX_W = $clog2(NUM_R);
  localparam KEYS = NUM + NUM_R;
  localparam LINE_W = `TCB_LINE_W;
  localparam MASK_W = `TCB_MASK_W;

  // Credits the home gives the bridge per class
  localparam ACQ_INIT = 12;
  localparam REL_INIT = 8;
  localparam ACK_INIT = 6;
  localparam SNPRSP_INIT = 10;
  localparam DAT_INIT = 14;

  // Tracker and home states
  localparam T_IDLE = 0;
  localparam T_ACQ = 1;
  localparam T_REL = 2;
  localparam T_HOLD = 3;
  localparam H_NONE = 0;
  localparam H_ACQ = 1;
  localparam H_RETRY = 2;
  localparam H_REL = 3;

  // Read-side paths counted for coverage
  localparam R_SHARED_DATA = 0;
  localparam R_NOSNOOP_DATA = 1;
  localparam R_CLEAN_EVICT = 2;
  localparam R_RESEND = 3;
  localparam R_ERROR = 4;
  localparam R_ERROR_DATA = 5;
  localparam R_TIMEOUT = 6;
  localparam R_LATE = 7;
  localparam R_LATE_RETRY = 8;
  localparam R_ACK = 9;
  localparam R_LATE_ACK = 10;
  localparam R_TWO_RSP = 11;
  localparam R_PATHS = 12;

  // Timeout register values tried one request at a time
  localparam int TIMEOUT_VALUES[4] = '{4096, 1, 9, 65535};

  // Acquire turn cases, each at an even and an odd credit interval
  localparam TURN_BULK = 0;
  localparam TURN_LATENCY = 1;
  localparam TURN_RESERVE = 2;
  localparam TURN_MIXED = 3;
  localparam TURN_RETRY = 4;
  localparam TURN_CASES = 5;
  localparam int TURN_INTERVALS[2] = '{12, 13};

  // DUT ports
  logic                         rst_n;
  logic                         m_req_wacq_valid;
  logic [    `TCB_ACQ_OP_W-1:0] m_req_wacq_op;
  logic [       `TCB_TXN_W-1:0] m_req_wacq_txn;
  logic [ `TCB_LINE_ADDR_W-1:0] m_req_wacq_addr;
  logic                         m_req_racq_valid;
  logic [    `TCB_ACQ_OP_W-1:0] m_req_racq_op;
  logic [       `TCB_TXN_W-1:0] m_req_racq_txn;
  logic [ `TCB_LINE_ADDR_W-1:0] m_req_racq_addr;
  logic                         m_req_wrel_valid;
  logic [    `TCB_REL_OP_W-1:0] m_req_wrel_op;
  logic [       `TCB_TXN_W-1:0] m_req_wrel_txn;
  logic [ `TCB_LINE_ADDR_W-1:0] m_req_wrel_addr;
  logic                         m_req_rrel_valid;
  logic [    `TCB_REL_OP_W-1:0] m_req_rrel_op;
  logic [       `TCB_TXN_W-1:0] m_req_rrel_txn;
  logic [ `TCB_LINE_ADDR_W-1:0] m_req_rrel_addr;
  logic [   `TCB_CRD_ACQ_W-1:0] m_req_acq_credit;
  logic [   `TCB_CRD_REL_W-1:0] m_req_rel_credit;
  logic                         m_rsp_ack0_valid;
  logic [       `TCB_TXN_W-1:0] m_rsp_ack0_txn;
  logic                         m_rsp_ack1_valid;
  logic [       `TCB_TXN_W-1:0] m_rsp_ack1_txn;
  logic                         m_rsp_snp_valid;
  logic [ `TCB_SNPRSP_OP_W-1:0] m_rsp_snp_op;
  logic [    `TCB_SNP_ID_W-1:0] m_rsp_snp_id;
  logic [   `TCB_CRD_ACK_W-1:0] m_rsp_ack_credit;
  logic [`TCB_CRD_SNPRSP_W-1:0] m_rsp_snp_credit;
  logic                         m_dat_valid;
  logic [  `TCB_DAT_KIND_W-1:0] m_dat_kind;
  logic [       `TCB_TXN_W-1:0] m_dat_id;
  logic [           LINE_W-1:0] m_dat_data;
  logic [           MASK_W-1:0] m_dat_be;
  logic [   `TCB_CRD_DAT_W-1:0] m_dat_credit;
  logic                         s_snp_valid;
  logic [   `TCB_CRD_SNP_W-1:0] s_snp_credit;
  logic                         s_rsp0_valid;
  logic [    `TCB_RSP_OP_W-1:0] s_rsp0_op;
  logic [       `TCB_TXN_W-1:0] s_rsp0_txn;
  logic                         s_rsp1_valid;
  logic [    `TCB_RSP_OP_W-1:0] s_rsp1_op;
  logic [       `TCB_TXN_W-1:0] s_rsp1_txn;
  logic [   `TCB_CRD_RSP_W-1:0] s_rsp_credit;
  logic                         s_dat_valid;
  logic [       `TCB_TXN_W-1:0] s_dat_txn;
  logic                         s_dat_status;
  logic [           LINE_W-1:0] s_dat_data;
  logic [ `TCB_CRD_DATIN_W-1:0] s_dat_credit;
  logic                         s_wacq_valid;
  logic                         s_wacq_ready;
  logic [    `TCB_ACQ_OP_W-1:0] s_wacq_op;
  logic [            IDX_W-1:0] s_wacq_idx;
  logic [ `TCB_LINE_ADDR_W-1:0] s_wacq_addr;
  logic                         s_wacq_latency;
  logic                         s_racq_valid;
  logic                         s_racq_ready;
  logic [    `TCB_ACQ_OP_W-1:0] s_racq_op;
  logic [          R_IDX_W-1:0] s_racq_idx;
  logic [ `TCB_LINE_ADDR_W-1:0] s_racq_addr;
  logic                         s_racq_latency;
  logic                         s_wrel_valid;
  logic                         s_wrel_ready;
  logic [    `TCB_REL_OP_W-1:0] s_wrel_op;
  logic [            IDX_W-1:0] s_wrel_idx;
  logic [ `TCB_LINE_ADDR_W-1:0] s_wrel_addr;
  logic [           MASK_W-1:0] s_wrel_be;
  logic                         s_rrel_valid;
  logic                         s_rrel_ready;
  logic [    `TCB_REL_OP_W-1:0] s_rrel_op;
  logic [          R_IDX_W-1:0] s_rrel_idx;
  logic [ `TCB_LINE_ADDR_W-1:0] s_rrel_addr;
  logic                         m_relrd_valid;
  logic                         m_relrd_ready;
  logic [            IDX_W-1:0] m_relrd_slot;
  logic [  `TCB_DAT_KIND_W-1:0] m_relrd_kind;
  logic [       `TCB_TXN_W-1:0] m_relrd_txn;
  logic [           MASK_W-1:0] m_relrd_be;
  logic                         s_rdat_valid;
  logic [  `TCB_DAT_KIND_W-1:0] s_rdat_kind;
  logic [       `TCB_TXN_W-1:0] s_rdat_id;
  logic [           LINE_W-1:0] s_rdat_data;
  logic [           MASK_W-1:0] s_rdat_be;
  logic                         s_snprsp_valid;
  logic [ `TCB_SNPRSP_OP_W-1:0] s_snprsp_op;
  logic [    `TCB_SNP_ID_W-1:0] s_snprsp_id;
  logic                         m_fill_valid;
  logic [       `TCB_TXN_W-1:0] m_fill_txn;
  logic [           LINE_W-1:0] m_fill_data;
  logic                         fill_free;
  logic                         m_wrsp0_valid;
  logic [    `TCB_RSP_OP_W-1:0] m_wrsp0_op;
  logic [            IDX_W-1:0] m_wrsp0_idx;
  logic                         m_wrsp1_valid;
  logic [    `TCB_RSP_OP_W-1:0] m_wrsp1_op;
  logic [            IDX_W-1:0] m_wrsp1_idx;
  logic                         m_wdat_valid;
  logic [            IDX_W-1:0] m_wdat_idx;
  logic                         m_wdat_err;
  logic                         m_wtmo_valid;
  logic [            IDX_W-1:0] m_wtmo_idx;
  logic                         m_rrsp0_valid;
  logic [    `TCB_RSP_OP_W-1:0] m_rrsp0_op;
  logic [          R_IDX_W-1:0] m_rrsp0_idx;
  logic                         m_rrsp1_valid;
  logic [    `TCB_RSP_OP_W-1:0] m_rrsp1_op;
  logic [          R_IDX_W-1:0] m_rrsp1_idx;
  logic                         m_rdat_evt_valid;
  logic [          R_IDX_W-1:0] m_rdat_evt_idx;
  logic                         m_rdat_evt_err;
  logic                         m_rtmo_valid;
  logic [          R_IDX_W-1:0] m_rtmo_idx;
  logic [   `TCB_TIMEOUT_W-1:0] timeout;
  logic [   `TCB_BACKOFF_W-1:0] backoff;
  logic [                  3:0] credit_reserve;
  logic [                  1:0] ev_retry;
  logic                         ev_timeout;
  logic [              NUM-1:0] ack_due_w;

  tcb_fabric_if #(
      .NUM_WT(NUM),
      .NUM_RT(NUM_R)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .m_req_wacq_valid(m_req_wacq_valid),
      .m_req_wacq_op(m_req_wacq_op),
      .m_req_wacq_txn(m_req_wacq_txn),
      .m_req_wacq_addr(m_req_wacq_addr),
      .m_req_racq_valid(m_req_racq_valid),
      .m_req_racq_op(m_req_racq_op),
      .m_req_racq_txn(m_req_racq_txn),
      .m_req_racq_addr(m_req_racq_addr),
      .m_req_wrel_valid(m_req_wrel_valid),
      .m_req_wrel_op(m_req_wrel_op),
      .m_req_wrel_txn(m_req_wrel_txn),
      .m_req_wrel_addr(m_req_wrel_addr),
      .m_req_rrel_valid(m_req_rrel_valid),
      .m_req_rrel_op(m_req_rrel_op),
      .m_req_rrel_txn(m_req_rrel_txn),
      .m_req_rrel_addr(m_req_rrel_addr),
      .m_req_acq_credit(m_req_acq_credit),
      .m_req_rel_credit(m_req_rel_credit),
      .m_rsp_ack0_valid(m_rsp_ack0_valid),
      .m_rsp_ack0_txn(m_rsp_ack0_txn),
      .m_rsp_ack1_valid(m_rsp_ack1_valid),
      .m_rsp_ack1_txn(m_rsp_ack1_txn),
      .m_rsp_snp_valid(m_rsp_snp_valid),
      .m_rsp_snp_op(m_rsp_snp_op),
      .m_rsp_snp_id(m_rsp_snp_id),
      .m_rsp_ack_credit(m_rsp_ack_credit),
      .m_rsp_snp_credit(m_rsp_snp_credit),
      .m_dat_valid(m_dat_valid),
      .m_dat_kind(m_dat_kind),
      .m_dat_id(m_dat_id),
      .m_dat_data(m_dat_data),
      .m_dat_be(m_dat_be),
      .m_dat_credit(m_dat_credit),
      .s_snp_valid(s_snp_valid),
      .s_snp_credit(s_snp_credit),
      .s_rsp0_valid(s_rsp0_valid),
      .s_rsp0_op(s_rsp0_op),
      .s_rsp0_txn(s_rsp0_txn),
      .s_rsp1_valid(s_rsp1_valid),
      .s_rsp1_op(s_rsp1_op),
      .s_rsp1_txn(s_rsp1_txn),
      .s_rsp_credit(s_rsp_credit),
      .s_dat_valid(s_dat_valid),
      .s_dat_txn(s_dat_txn),
      .s_dat_status(s_dat_status),
      .s_dat_data(s_dat_data),
      .s_dat_credit(s_dat_credit),
      .s_wacq_valid(s_wacq_valid),
      .s_wacq_ready(s_wacq_ready),
      .s_wacq_op(s_wacq_op),
      .s_wacq_idx(s_wacq_idx),
      .s_wacq_addr(s_wacq_addr),
      .s_wacq_latency(s_wacq_latency),
      .s_racq_valid(s_racq_valid),
      .s_racq_ready(s_racq_ready),
      .s_racq_op(s_racq_op),
      .s_racq_idx(s_racq_idx),
      .s_racq_addr(s_racq_addr),
      .s_racq_latency(s_racq_latency),
      .s_wrel_valid(s_wrel_valid),
      .s_wrel_ready(s_wrel_ready),
      .s_wrel_op(s_wrel_op),
      .s_wrel_idx(s_wrel_idx),
      .s_wrel_addr(s_wrel_addr),
      .s_wrel_be(s_wrel_be),
      .s_rrel_valid(s_rrel_valid),
      .s_rrel_ready(s_rrel_ready),
      .s_rrel_op(s_rrel_op),
      .s_rrel_idx(s_rrel_idx),
      .s_rrel_addr(s_rrel_addr),
      .m_relrd_valid(m_relrd_valid),
      .m_relrd_ready(m_relrd_ready),
      .m_relrd_slot(m_relrd_slot),
      .m_relrd_kind(m_relrd_kind),
      .m_relrd_txn(m_relrd_txn),
      .m_relrd_be(m_relrd_be),
      .s_rdat_valid(s_rdat_valid),
      .s_rdat_kind(s_rdat_kind),
      .s_rdat_id(s_rdat_id),
      .s_rdat_data(s_rdat_data),
      .s_rdat_be(s_rdat_be),
      .s_snprsp_valid(s_snprsp_valid),
      .s_snprsp_op(s_snprsp_op),
      .s_snprsp_id(s_snprsp_id),
      .m_fill_valid(m_fill_valid),
      .m_fill_txn(m_fill_txn),
      .m_fill_data(m_fill_data),
      .fill_free(fill_free),
      .m_wrsp0_valid(m_wrsp0_valid),
      .m_wrsp0_op(m_wrsp0_op),
      .m_wrsp0_idx(m_wrsp0_idx),
      .m_wrsp1_valid(m_wrsp1_valid),
      .m_wrsp1_op(m_wrsp1_op),
      .m_wrsp1_idx(m_wrsp1_idx),
      .m_wdat_valid(m_wdat_valid),
      .m_wdat_idx(m_wdat_idx),
      .m_wdat_err(m_wdat_err),
      .m_wtmo_valid(m_wtmo_valid),
      .m_wtmo_idx(m_wtmo_idx),
      .m_rrsp0_valid(m_rrsp0_valid),
      .m_rrsp0_op(m_rrsp0_op),
      .m_rrsp0_idx(m_rrsp0_idx),
      .m_rrsp1_valid(m_rrsp1_valid),
      .m_rrsp1_op(m_rrsp1_op),
      .m_rrsp1_idx(m_rrsp1_idx),
      .m_rdat_evt_valid(m_rdat_evt_valid),
      .m_rdat_evt_idx(m_rdat_evt_idx),
      .m_rdat_evt_err(m_rdat_evt_err),
      .m_rtmo_valid(m_rtmo_valid),
      .m_rtmo_idx(m_rtmo_idx),
      .timeout(timeout),
      .backoff(backoff),
      .credit_reserve(credit_reserve),
      .ack_due_w(ack_due_w),
      .ev_retry(ev_retry),
      .ev_timeout(ev_timeout)
  );

  // ---------------------------------------------------------------------
  // Testbench state. A key is the index on the write side and NUM plus the
  // index on the read side.

  typedef struct {
    int                       due;
    bit                       is_data;
    logic [`TCB_RSP_OP_W-1:0] op;
    int                       key;
    bit                       status;
    logic [LINE_W-1:0]        data;
  } msg_t;
  typedef struct {
    int                         due;
    logic [`TCB_DAT_KIND_W-1:0] kind;
    logic [`TCB_TXN_W-1:0]      id;
    logic [MASK_W-1:0]          be;
    logic [LINE_W-1:0]          data;
  } dat_t;
  typedef struct {
    int                       capture;
    logic [`TCB_SNP_ID_W-1:0] id;
    bit                       with_data;
    logic [LINE_W-1:0]        data;
  } snp_t;
  typedef struct {
    int due;
    int count;
  } ret_t;

  // Tracker view
  int                          tr_state             [KEYS];
  int                          tr_accept            [KEYS];
  int                          tr_sent              [KEYS];
  bit                          tr_sent_valid        [KEYS];
  int                          tr_epoch             [KEYS];
  int                          tr_limit             [KEYS];
  bit                          tr_tmo               [KEYS];
  logic [   `TCB_ACQ_OP_W-1:0] tr_op                [KEYS];
  logic [   `TCB_REL_OP_W-1:0] tr_rel_op            [KEYS];
  logic [`TCB_LINE_ADDR_W-1:0] tr_addr              [KEYS];
  bit                          tr_is_release        [KEYS];

  // Home view
  int                          h_state              [KEYS];
  int                          h_retry_cycle        [KEYS];
  int                          h_retry_epoch        [KEYS];
  bit                          h_withheld           [KEYS];
  bit                          ack_expected         [KEYS];
  int                          ack_flit_cycle       [KEYS];
  msg_t                        outbox               [   $];

  // Expected per-cycle outputs
  msg_t                        rsp_expect           [   $];
  dat_t                        dat_expect           [   $];
  snp_t                        snoops               [   $];
  int                          fill_fifo            [   $];
  int                          tmo_history          [   $];

  // Release data the line buffer returns next cycle
  dat_t                        pending_rdat;
  bit                          pending_rdat_valid;

  // Credits: given by the home to the bridge, and the returns still owed
  int                          given_acq;
  int                          given_rel;
  int                          given_ack;
  int                          given_snprsp;
  int                          given_dat;
  int                          used_acq;
  int                          used_rel;
  int                          used_ack;
  int                          used_snprsp;
  int                          used_dat;
  int                          rel_data_pending;
  ret_t                        ret_acq              [   $];
  ret_t                        ret_rel              [   $];
  ret_t                        ret_ack              [   $];
  ret_t                        ret_snprsp           [   $];
  ret_t                        ret_dat              [   $];

  // Credits the bridge gave the home
  int                          home_snp;
  int                          home_rsp;
  int                          home_dat;
  int                          snp_outstanding;

  // Requests presented by the trackers
  bit                          wacq_present;
  bit                          racq_present;
  bit                          wrel_present;
  bit                          rrel_present;
  int                          wacq_key;
  int                          racq_key;
  int                          wrel_key;
  int                          rrel_key;
  int                          last_rel_accept;
  int                          taken_at;

  // Control and traffic mix
  int                          cycle;
  int                          epoch;
  int                          epoch_start;
  int                          p_acq;
  int                          p_rel;
  int                          p_retry;
  int                          p_error;
  int                          p_withhold;
  int                          p_snoop;
  int                          p_snoop_data;
  int                          p_relrd_ready;
  int                          p_fill_free;
  int                          delay_max;
  bit                          starve_acq;
  bit                          starve_dat;
  bit                          starve_ack;
  bit                          quiesce;
  int                          relrd_data_count;
  int                          p_handover;
  bit                          hold_ack;
  bit                          hold_acq;
  int                          paced_at;
  int                          paced_count;
  int                          paced_interval;
  bit                          retry_first;
  bit                          retry_once           [   KEYS];
  int                          handover_key;
  int                          handover_at;

  // Statistics
  int                          n_acq;
  int                          n_resend;
  int                          n_retry;
  int                          n_retry_late;
  int                          n_error;
  int                          n_tmo;
  int                          n_late;
  int                          n_ack;
  int                          n_rel;
  int                          n_rel_data;
  int                          n_snoop;
  int                          n_fill;
  int                          n_same_cycle_rel_acq;
  int                          resend_min;
  int                          resend_max;
  int                          tmo_early_min;
  int                          tmo_late_max;
  int                          n_latency_acq;
  int                          n_handover;
  int                          n_acq_behind_ack;
  int                          n_read               [R_PATHS];
  int                          n_both_acq;
  int                          n_both_rel;
  int                          n_both_ack;
  int                          n_due_cycles;
  bit                          full_rate;
  bit                          fast_returns;
  bit                          write_idle;
  int                          answer_batch;
  int                          next_key_at          [2];
  int                          last_resend          [2];
  int                          run_start;

  // Compile the random draws once rather than at every call
  function automatic bit chance(input int percent);  /*verilator no_inline_task*/
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic logic [LINE_W-1:0] rand_line();  /*verilator no_inline_task*/
    logic [LINE_W-1:0] value;
    for (int i = 0; i < LINE_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic int side_size(input bit read_side);
    return read_side ? NUM_R : NUM;
  endfunction

  function automatic logic [`TCB_LINE_ADDR_W-1:0] rand_addr();  /*verilator no_inline_task*/
    return `TCB_LINE_ADDR_W'({$urandom, $urandom});
  endfunction

  function automatic logic [`TCB_TXN_W-1:0] txn_of(input int key);
    logic [`TCB_TXN_W-1:0] txn;
    txn = '0;
    if (key >= NUM) begin
      txn[`TCB_TXN_READ_BIT] = 1'b1;
      txn[R_IDX_W-1:0] = R_IDX_W'(key - NUM);
    end else begin
      txn[IDX_W-1:0] = IDX_W'(key);
    end
    return txn;
  endfunction

  function automatic int key_of(input logic [`TCB_TXN_W-1:0] txn);
    return txn[`TCB_TXN_READ_BIT] ? NUM + int'(txn[R_IDX_W-1:0]) : int'(txn[IDX_W-1:0]);
  endfunction

  bit stop_on_fail = $test$plusargs("stop_on_fail");

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) $display("%s: FAIL cycle %0d: %s", NAME, cycle, what);
      if (stop_on_fail) $fatal(1, "%s: stopped at the first failed check", NAME);
    end
  endtask

  // Hold an answer back until past the latest timeout
  function automatic int withheld_delay();
    return int'(timeout) + int'(timeout) / 8 + 40 + $urandom_range(0, 100);
  endfunction

  // Pulses of timeouts seen since a cycle
  function automatic int pulses_since(input int start);
    int count;
    count = 0;
    foreach (tmo_history[i]) if (tmo_history[i] >= start) count++;
    return count;
  endfunction

  // A final answer or timeout must come inside the timeout window
  // Window after the first flit: 8P + 2 to 9P + 1 with P = ceil(TIMEOUT / 8),
  // when no other timeout is reported ahead of it
  task automatic check_timeout_window(input int key, input bit is_pulse);
    int period;
    int early;
    int late;
    if (!tr_sent_valid[key]) begin
      check(!is_pulse, $sformatf("timeout of key %0d before its first flit", key));
      return;
    end
    if (tr_epoch[key] != epoch || tr_sent[key] < epoch_start + 2) return;
    if (tr_limit[key] == 0) begin
      check(!is_pulse, $sformatf("timeout of key %0d with the timeout disabled", key));
      return;
    end
    period = (tr_limit[key] + 7) / 8;
    early = tr_sent[key] + 8 * period + 2;
    late = tr_sent[key] + 9 * period + 1 + pulses_since(early - 2);
    if (is_pulse) begin
      check(cycle >= early && cycle >= tr_sent[key] + tr_limit[key] + 2, $sformatf(
            "timeout of key %0d before its window", key));
      check(cycle <= late && (cycle <= tr_sent[key] + tr_limit[key] + period + 8 ||
            pulses_since(early - 2) != 0), $sformatf(
            "timeout of key %0d after its window (sent %0d late %0d)", key, tr_sent[key], late));
      if (cycle - tr_sent[key] - tr_limit[key] < tmo_early_min)
        tmo_early_min = cycle - tr_sent[key] - tr_limit[key];
      if (cycle - tr_sent[key] - tr_limit[key] > tmo_late_max)
        tmo_late_max = cycle - tr_sent[key] - tr_limit[key];
    end else if (!tr_tmo[key]) begin
      check(cycle <= late, $sformatf("key %0d answered after its timeout without a pulse", key));

      // A timeout already picked is dropped when its answer arrives, and its
      // pulse slot is lost to the others
      if (tr_sent_valid[key] && cycle >= early - 2) begin
        tmo_history.push_back(cycle);
        while (tmo_history[0] < cycle - 1000) void'(tmo_history.pop_front());
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Outputs of this cycle

  task automatic take_final(input int key, input logic [`TCB_RSP_OP_W-1:0] op);
    check(tr_state[key] == T_ACQ || tr_state[key] == T_REL, $sformatf(
          "answer for key %0d with nothing outstanding", key));
    check_timeout_window(key, 0);
    if (tr_tmo[key]) n_late++;
    if (tr_tmo[key] && key >= NUM) n_read[R_LATE]++;
    if (op == `TCB_RSP_GRANT) begin
      tr_state[key] = T_HOLD;
    end else begin
      tr_state[key] = T_IDLE;
    end
  endtask

  task automatic check_tracker_outputs();
    msg_t want;
    bit seen_w0, seen_w1, seen_r0, seen_r1, seen_d;
    int key;
    seen_w0 = 0;
    seen_w1 = 0;
    seen_r0 = 0;
    seen_r1 = 0;
    seen_d  = 0;

    // Answers the home sent last cycle, slot by slot
    while (rsp_expect.size() != 0 && rsp_expect[0].due == cycle) begin
      want = rsp_expect.pop_front();
      key  = want.key;
      if (want.is_data) begin
        seen_d = 1;
        check(m_fill_valid === 1'b1 && m_fill_txn == txn_of(key) && m_fill_data == want.data,
              "fill forwarded one cycle after data in");
        if (key < NUM) begin
          check(
              m_wdat_valid === 1'b1 && int'(m_wdat_idx) == key && m_wdat_err == want.status &&
                m_rdat_evt_valid === 1'b0,
              "write data event with the fill");
          fill_fifo.push_back(cycle);
        end else begin
          if (want.status) n_read[R_ERROR_DATA]++;
          else if (tr_op[key] == `TCB_ACQ_READ_NO_SNOOP) n_read[R_NOSNOOP_DATA]++;
          else n_read[R_SHARED_DATA]++;
          check(
              m_rdat_evt_valid === 1'b1 && int'(m_rdat_evt_idx) == key - NUM &&
                m_rdat_evt_err == want.status && m_wdat_valid === 1'b0,
              "read data event with the fill");
        end
        // Coherent data without error leaves the tracker holding the line
        take_final(key,
                   (!want.status && tr_op[key] != `TCB_ACQ_READ_NO_SNOOP) ? `TCB_RSP_GRANT :
                   `TCB_RSP_ERROR);
        n_fill++;
      end else begin
        logic [`TCB_RSP_OP_W-1:0] op;
        bit converted;
        bit slot1;
        slot1 = want.status;
        op = want.op;
        converted = 0;
        if (op == `TCB_RSP_RETRY) begin
          if (tr_tmo[key]) begin
            op = `TCB_RSP_ERROR;
            converted = 1;
            n_retry_late++;
            if (key >= NUM) n_read[R_LATE_RETRY]++;
          end
        end
        if (op == `TCB_RSP_RETRY) begin
          // Retry stays in the fabric interface
          continue;
        end
        if (key < NUM) begin
          if (!slot1) begin
            seen_w0 = 1;
            check(m_wrsp0_valid === 1'b1 && int'(m_wrsp0_idx) == key && m_wrsp0_op == op, $sformatf(
                  "write response slot 0 (key %0d op %0d conv %0d)", key, op, converted));
          end else begin
            seen_w1 = 1;
            check(m_wrsp1_valid === 1'b1 && int'(m_wrsp1_idx) == key && m_wrsp1_op == op,
                  "write response slot 1");
          end
        end else begin
          if (op == `TCB_RSP_ERROR && !converted) n_read[R_ERROR]++;
          if (!slot1) begin
            seen_r0 = 1;
            check(m_rrsp0_valid === 1'b1 && int'(m_rrsp0_idx) == key - NUM && m_rrsp0_op == op,
                  "read response slot 0");
          end else begin
            seen_r1 = 1;
            check(m_rrsp1_valid === 1'b1 && int'(m_rrsp1_idx) == key - NUM && m_rrsp1_op == op,
                  "read response slot 1");
          end
        end
        take_final(key, op);
      end
    end
    if (seen_r0 && seen_r1) n_read[R_TWO_RSP]++;
    check(seen_w0 || m_wrsp0_valid === 1'b0, "write response slot 0 without an answer");
    check(seen_w1 || m_wrsp1_valid === 1'b0, "write response slot 1 without an answer");
    check(seen_r0 || m_rrsp0_valid === 1'b0, "read response slot 0 without an answer");
    check(seen_r1 || m_rrsp1_valid === 1'b0, "read response slot 1 without an answer");
    check(seen_d || (m_fill_valid === 1'b0 && m_wdat_valid === 1'b0 && m_rdat_evt_valid === 1'b0),
          "data event without data");

    // Timeouts
    check(!(m_wtmo_valid === 1'b1 && m_rtmo_valid === 1'b1), "two timeouts in one cycle");
    check(ev_timeout === (m_wtmo_valid | m_rtmo_valid), "timeout event count");
    if (m_wtmo_valid === 1'b1 || m_rtmo_valid === 1'b1) begin
      key = (m_wtmo_valid === 1'b1) ? int'(m_wtmo_idx) : NUM + int'(m_rtmo_idx);
      check(tr_state[key] == T_ACQ || tr_state[key] == T_REL, $sformatf(
            "timeout for key %0d with nothing outstanding", key));
      check(!tr_tmo[key], "second timeout for one request");
      check_timeout_window(key, 1);
      tr_tmo[key] = 1;
      if (key >= NUM) n_read[R_TIMEOUT]++;
      tmo_history.push_back(cycle);
      while (tmo_history[0] < cycle - 1000) void'(tmo_history.pop_front());
      n_tmo++;
    end
  endtask

  task automatic check_fabric_outputs();
    dat_t want;
    snp_t snoop;
    int   key;

    // Acquire flits
    if (m_req_wacq_valid === 1'b1) take_acquire(m_req_wacq_txn, m_req_wacq_op, m_req_wacq_addr, 0);
    if (m_req_racq_valid === 1'b1) take_acquire(m_req_racq_txn, m_req_racq_op, m_req_racq_addr, 1);
    used_acq += int'(m_req_wacq_valid === 1'b1) + int'(m_req_racq_valid === 1'b1);
    check(used_acq <= given_acq, "acquire sent without a credit");

    // Release flits, one cycle after the accept
    if (m_req_wrel_valid === 1'b1) take_release(m_req_wrel_txn, m_req_wrel_op, m_req_wrel_addr, 0);
    if (m_req_rrel_valid === 1'b1) take_release(m_req_rrel_txn, m_req_rrel_op, m_req_rrel_addr, 1);
    used_rel += int'(m_req_wrel_valid === 1'b1) + int'(m_req_rrel_valid === 1'b1);
    check(used_rel <= given_rel, "release sent without a credit");

    // CompAcks: write side on slot 0, read side on slot 1
    if (m_rsp_ack0_valid === 1'b1) begin
      key = key_of(m_rsp_ack0_txn);
      check(key < NUM && ack_expected[key], $sformatf("unexpected CompAck slot 0 key %0d", key));
      check(cycle >= ack_flit_cycle[key] + 3, "CompAck three cycles after its Grant or data");
      ack_expected[key] = 0;
      n_ack++;
    end
    if (m_rsp_ack1_valid === 1'b1) begin
      key = key_of(m_rsp_ack1_txn);
      check(key >= NUM && ack_expected[key], $sformatf("unexpected CompAck slot 1 key %0d", key));
      check(cycle >= ack_flit_cycle[key] + 3, "CompAck three cycles after its data");
      ack_expected[key] = 0;
      n_ack++;
      n_read[R_ACK]++;
      if (tr_tmo[key]) n_read[R_LATE_ACK]++;
    end
    used_ack += int'(m_rsp_ack0_valid === 1'b1) + int'(m_rsp_ack1_valid === 1'b1);
    if (m_rsp_ack0_valid === 1'b1 && m_rsp_ack1_valid === 1'b1) n_both_ack++;

    // Owed write-side CompAcks, from the cycle the Grant or data is taken
    // until the cycle the CompAck leaves
    if (rst_n === 1'b1) begin
      string wrong;
      wrong = "";
      for (int k = 0; k < NUM; k++) begin
        bit owed;
        owed = ack_expected[k] && ack_flit_cycle[k] < cycle;
        if (owed) n_due_cycles++;
        if (ack_due_w[k] !== owed && wrong == "")
          wrong = $sformatf("tracker %0d shows %b, expected %b", k, ack_due_w[k], owed);
      end
      check(wrong == "", {"owed CompAck output: ", wrong});
    end
    if (m_req_wacq_valid === 1'b1 && m_req_racq_valid === 1'b1) n_both_acq++;
    if (m_req_wrel_valid === 1'b1 && m_req_rrel_valid === 1'b1) n_both_rel++;
    check(used_ack <= given_ack, "CompAck sent without a credit");
    for (int i = 0; i < int'(m_rsp_ack0_valid === 1'b1) + int'(m_rsp_ack1_valid === 1'b1); i++)
      schedule_return(ret_ack, starve_ack);

    // Snoop responses five cycles after capture
    if (snoops.size() != 0 && snoops[0].capture + 5 == cycle) begin
      snoop = snoops.pop_front();
      check(
          m_rsp_snp_valid === 1'b1 && m_rsp_snp_id == snoop.id &&
            m_rsp_snp_op == (snoop.with_data ? `TCB_SNPRSP_DATA : `TCB_SNPRSP_I),
          "snoop response one cycle after the handler's");
      snp_outstanding--;
    end else begin
      check(m_rsp_snp_valid === 1'b0, "snoop response without a snoop");
    end
    if (m_rsp_snp_valid === 1'b1) begin
      used_snprsp++;
      schedule_return(ret_snprsp, 0);
    end
    check(used_snprsp <= given_snprsp, "snoop response sent without a credit");

    // Data out
    if (dat_expect.size() != 0 && dat_expect[0].due == cycle) begin
      want = dat_expect.pop_front();
      check(
          m_dat_valid === 1'b1 && m_dat_kind == want.kind && m_dat_id == want.id &&
            m_dat_be == want.be && m_dat_data == want.data,
          "data out");
      if (want.kind != `TCB_DAT_SNOOP) rel_data_pending--;
    end else begin
      check(m_dat_valid === 1'b0, "data out without a read");
    end
    if (m_dat_valid === 1'b1) begin
      used_dat++;
      schedule_return(ret_dat, starve_dat);
    end
    check(used_dat <= given_dat, "data flit sent without a credit");

    // Snoop credits: each outstanding snoop has a data-out and a response credit
    if (s_snp_credit === 1'b1) begin
      home_snp++;
      snp_outstanding++;
    end
    check(snp_outstanding <= `TCB_SNP_CREDITS, "more snoops outstanding than snoop credits");
    check(snp_outstanding <= given_dat - used_dat - rel_data_pending,
          "a snoop credit without a data-out credit set aside");
    check(snp_outstanding <= given_snprsp - used_snprsp,
          "a snoop credit without a response credit set aside");

    // Credits handed to the home
    home_rsp += int'(s_rsp_credit);
    home_dat += int'(s_dat_credit);
    check(home_rsp <= `TCB_RSP_CREDITS, "response-in credits over the maximum");
    check(home_dat <= `TCB_FILL_DEPTH, "data-in credits over the maximum");
    check(ev_retry <= 2, "retry event count");
  endtask

  // The home receives an acquire
  task automatic take_acquire(input logic [`TCB_TXN_W-1:0] txn, input logic [`TCB_ACQ_OP_W-1:0] op,
                              input logic [`TCB_LINE_ADDR_W-1:0] addr, input bit read_side);
    int   key;
    bit   resend;
    msg_t msg;
    key = key_of(txn);
    resend = h_state[key] == H_RETRY;
    check(txn[`TCB_TXN_READ_BIT] == read_side, "acquire on the slot of its side");
    check((txn & ~(8'h80 | 8'(side_size(read_side) - 1))) == 0, "transaction padding zero");
    check(tr_state[key] == T_ACQ && !tr_is_release[key], $sformatf(
          "acquire for key %0d not outstanding", key));
    check(op == tr_op[key] && addr == tr_addr[key], "acquire fields");
    if (resend) begin
      if (h_retry_epoch[key] == epoch) begin
        check(cycle >= h_retry_cycle[key] + (backoff == 0 ? 1 : int'(backoff)) + 5,
              "resend before max(BACKOFF, 1) + 5 cycles");
      end
      check(cycle >= last_resend[read_side] + 2, "two resends of one side within 2 cycles");
      last_resend[read_side] = cycle;
      if (cycle - h_retry_cycle[key] < resend_min) resend_min = cycle - h_retry_cycle[key];
      if (cycle - h_retry_cycle[key] > resend_max) resend_max = cycle - h_retry_cycle[key];
      n_resend++;
      if (read_side) n_read[R_RESEND]++;
    end else begin
      check(h_state[key] == H_NONE, $sformatf("second acquire for key %0d", key));
      check(cycle >= tr_accept[key] + 2, "acquire flit at least two cycles after the accept");
      check(cycle >= last_rel_accept + 1, "acquire ahead of an earlier release");
      check(!ack_expected[key], $sformatf(
            "acquire for key %0d sent before the CompAck of its last answer", key));
      mark_sent(key);
      n_acq++;
    end
    h_state[key] = H_ACQ;
    schedule_return(ret_acq, starve_acq);

    // Decide the answer
    msg.key = key;
    msg.data = rand_line();
    msg.status = 0;
    msg.due = cycle + 1 + $urandom_range(0, delay_max);
    if (answer_batch > 1) msg.due = (msg.due + answer_batch - 1) / answer_batch * answer_batch;
    h_withheld[key] = 0;
    if (chance(p_withhold)) begin
      msg.due = cycle + withheld_delay();
      h_withheld[key] = 1;
    end
    if (retry_first ? !resend : (retry_once[key] || chance(p_retry))) begin
      msg.is_data = 0;
      msg.op = `TCB_RSP_RETRY;
      retry_once[key] = 0;
    end else if (chance(p_error)) begin
      msg.is_data = 0;
      msg.op = `TCB_RSP_ERROR;
    end else if (op == `TCB_ACQ_CLAIM_UNIQUE) begin
      msg.is_data = 0;
      msg.op = `TCB_RSP_GRANT;
    end else begin
      msg.is_data = 1;
      msg.op = `TCB_RSP_GRANT;
      msg.status = chance(p_error) ? `TCB_DAT_STATUS_ERROR : `TCB_DAT_STATUS_OK;
    end
    outbox.push_back(msg);
  endtask

  // The home receives a release
  task automatic take_release(input logic [`TCB_TXN_W-1:0] txn, input logic [`TCB_REL_OP_W-1:0] op,
                              input logic [`TCB_LINE_ADDR_W-1:0] addr, input bit read_side);
    int   key;
    msg_t msg;
    key = key_of(txn);
    check(txn[`TCB_TXN_READ_BIT] == read_side, "release on the slot of its side");
    check(cycle == last_rel_accept + 1, "release flit one cycle after the accept");
    check(op == tr_rel_op[key] && addr == tr_addr[key], "release fields");
    schedule_return(ret_rel, 0);
    n_rel++;
    if (read_side) n_read[R_CLEAN_EVICT]++;
    if (op != `TCB_REL_CLEAN_EVICT) begin
      check(!read_side, "data release on the read side");
      mark_sent(key);
      h_state[key] = H_REL;
      msg.key = key;
      msg.is_data = 0;
      msg.op = (op == `TCB_REL_WRITE_BACK) ? `TCB_RSP_WB_ACK : `TCB_RSP_NS_COMP;
      msg.status = 0;
      msg.due = cycle + 1 + $urandom_range(0, delay_max);
      if (chance(p_withhold)) msg.due = cycle + withheld_delay();
      outbox.push_back(msg);
    end
  endtask

  // Credit returns from the home, after a delay
  task automatic schedule_return(ref ret_t queue[$], input bit starved);
    ret_t entry;
    entry.due   = cycle + 1 + (fast_returns ? 0 : $urandom_range(0, 6)) + (starved ? 300 : 0);
    entry.count = 1;
    queue.push_back(entry);
  endtask

  function automatic int take_returns(ref ret_t queue[$], input int most);
    int count;
    int index;
    count = 0;
    index = 0;
    while (index < queue.size() && count < most) begin
      if (queue[index].due <= cycle) begin
        queue.delete(index);
        count++;
      end else begin
        index++;
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------
  // Inputs of this cycle

  task automatic drive_home();
    int   sent;
    int   index;
    int   count;
    snp_t snoop;

    // Credit returns, limited by the field widths
    if (hold_acq) begin
      count = 0;
      if (cycle == paced_at) begin
        count = paced_count;
        paced_count = 1;
        paced_at += paced_interval;
      end
    end else begin
      count = take_returns(ret_acq, 3);
    end
    m_req_acq_credit = count[1:0];
    given_acq += count;
    count = take_returns(ret_rel, 3);
    m_req_rel_credit = count[1:0];
    given_rel += count;
    count = hold_ack ? 0 : take_returns(ret_ack, 3);
    m_rsp_ack_credit = count[1:0];
    given_ack += count;
    count = take_returns(ret_snprsp, 1);
    m_rsp_snp_credit = count[0:0];
    given_snprsp += count;
    count = take_returns(ret_dat, 1);
    m_dat_credit = count[0:0];
    given_dat += count;

    // Responses and data under the bridge's credits
    s_rsp0_valid = 0;
    s_rsp1_valid = 0;
    s_dat_valid = 0;
    sent = 0;
    index = 0;
    while (index < outbox.size()) begin
      msg_t msg;
      msg = outbox[index];
      if (msg.due > cycle) begin
        index++;
        continue;
      end
      if (msg.is_data) begin
        if (s_dat_valid || home_dat == 0) begin
          index++;
          continue;
        end
        s_dat_valid = 1;
        s_dat_txn = txn_of(msg.key);
        s_dat_status = msg.status;
        s_dat_data = msg.data;
        home_dat--;
        if (!msg.status && !(tr_op[msg.key] == `TCB_ACQ_READ_NO_SNOOP)) begin
          check(!ack_expected[msg.key], $sformatf("second CompAck owed for key %0d", msg.key));
          ack_expected[msg.key] = 1;
          ack_flit_cycle[msg.key] = cycle;
        end
        h_state[msg.key] = H_NONE;
      end else begin
        if (sent == 2 || home_rsp == 0) begin
          index++;
          continue;
        end
        if (sent == 0) begin
          s_rsp0_valid = 1;
          s_rsp0_op = msg.op;
          s_rsp0_txn = txn_of(msg.key);
        end else begin
          s_rsp1_valid = 1;
          s_rsp1_op = msg.op;
          s_rsp1_txn = txn_of(msg.key);
        end
        msg.status = (sent == 1);
        home_rsp--;
        sent++;
        if (msg.op == `TCB_RSP_RETRY) begin
          n_retry++;
          if (!tr_tmo[msg.key]) begin
            h_state[msg.key] = H_RETRY;
            h_retry_cycle[msg.key] = cycle;
            h_retry_epoch[msg.key] = epoch;
          end else begin
            h_state[msg.key] = H_NONE;
          end
        end else begin
          if (msg.op == `TCB_RSP_GRANT) begin
            check(!ack_expected[msg.key], $sformatf("second CompAck owed for key %0d", msg.key));
            ack_expected[msg.key] = 1;
            ack_flit_cycle[msg.key] = cycle;
          end
          if (msg.op == `TCB_RSP_ERROR) n_error++;
          h_state[msg.key] = H_NONE;
        end
      end
      msg.due = cycle + 1;
      rsp_expect.push_back(msg);
      outbox.delete(index);
    end

    // Snoops under snoop credits
    s_snp_valid = 0;
    if (home_snp > 0 && chance(p_snoop)) begin
      s_snp_valid = 1;
      home_snp--;
      snoop.capture = cycle;
      snoop.id = 8'($urandom);
      snoop.with_data = chance(p_snoop_data);
      snoop.data = rand_line();
      snoops.push_back(snoop);
      n_snoop++;
    end
  endtask

  // Snoop handler and line buffer stand-ins
  task automatic drive_bridge_side();
    bit   snoop_read;
    dat_t want;

    s_snprsp_valid = 0;
    s_rdat_valid = 0;
    snoop_read = 0;
    foreach (snoops[i]) begin
      if (snoops[i].capture + 3 == cycle && snoops[i].with_data) snoop_read = 1;
      if (snoops[i].capture + 4 == cycle) begin
        s_snprsp_valid = 1;
        s_snprsp_op = snoops[i].with_data ? `TCB_SNPRSP_DATA : `TCB_SNPRSP_I;
        s_snprsp_id = snoops[i].id;
        if (snoops[i].with_data) begin
          s_rdat_valid = 1;
          s_rdat_kind = `TCB_DAT_SNOOP;
          s_rdat_id = snoops[i].id;
          s_rdat_data = snoops[i].data;
          s_rdat_be = '1;
          want.due = cycle + 1;
          want.kind = `TCB_DAT_SNOOP;
          want.id = snoops[i].id;
          want.be = '1;
          want.data = snoops[i].data;
          dat_expect.push_back(want);
        end
      end
    end

    // Release data read the cycle before
    if (relrd_data_count != 0) begin
      check(!s_rdat_valid, "testbench put two reads on one line buffer cycle");
    end

    // Line buffer read port: a snoop read blocks the release read
    m_relrd_ready = !snoop_read && chance(p_relrd_ready);

    // Fill buffer entries free after a while
    fill_free = 0;
    if (fill_fifo.size() != 0 && fill_fifo[0] < cycle && chance(p_fill_free)) begin
      void'(fill_fifo.pop_front());
      fill_free = 1;
    end
  endtask

  function automatic int pick_key(input bit read_side, input int want_state);
    int key;
    for (int attempt = 0; attempt < 4; attempt++) begin
      key = (read_side ? NUM : 0) + $urandom_range(0, side_size(read_side) - 1);
      if (tr_state[key] == want_state && !(wacq_present && wacq_key == key) &&
          !(racq_present && racq_key == key) && !(wrel_present && wrel_key == key) &&
          !(rrel_present && rrel_key == key))
        return key;
    end
    return -1;
  endfunction

  // Present an acquire for a tracker
  task automatic present_acquire(input int key);
    bit latency;
    latency = chance(20);
    tr_addr[key] = rand_addr();
    if (ack_expected[key]) n_acq_behind_ack++;
    if (key < NUM) begin
      wacq_present = 1;
      wacq_key = key;
      s_wacq_op = tr_op[key];
      s_wacq_idx = key[IDX_W-1:0];
      s_wacq_addr = tr_addr[key];
      s_wacq_latency = latency;
    end else begin
      racq_present = 1;
      racq_key = key;
      s_racq_op = tr_op[key];
      s_racq_idx = R_IDX_W'(key - NUM);
      s_racq_addr = tr_addr[key];
      s_racq_latency = latency;
    end
  endtask

  // Drop a held line without a release, as after a hand-over to a younger
  // write or a snoop, and acquire again at once when asked to
  task automatic hand_over(input int key, input bit reacquire);
    tr_state[key] = T_IDLE;
    n_handover++;
    if (reacquire) begin
      if (key < NUM) begin
        tr_op[key] = chance(50) ? `TCB_ACQ_CLAIM_UNIQUE : `TCB_ACQ_READ_UNIQUE;
      end else begin
        tr_op[key] = chance(70) ? `TCB_ACQ_READ_SHARED : `TCB_ACQ_READ_NO_SNOOP;
      end
      present_acquire(key);
    end
  endtask

  task automatic present_wrel(input int key, input logic [`TCB_REL_OP_W-1:0] op);
    wrel_present = 1;
    wrel_key = key;
    tr_rel_op[key] = op;
    tr_addr[key] = rand_addr();
    s_wrel_op = op;
    s_wrel_idx = key[IDX_W-1:0];
    s_wrel_addr = tr_addr[key];
    s_wrel_be = {$urandom, $urandom};
  endtask

  task automatic present_rrel(input int key);
    rrel_present = 1;
    rrel_key = key;
    tr_rel_op[key] = `TCB_REL_CLEAN_EVICT;
    tr_addr[key] = rand_addr();
    s_rrel_op = `TCB_REL_CLEAN_EVICT;
    s_rrel_idx = R_IDX_W'(key - NUM);
    s_rrel_addr = tr_addr[key];
  endtask

  // Next tracker of a side in a state, round robin, that owes no CompAck and
  // has nothing presented
  function automatic int next_key(input bit read_side, input int want_state);
    int key;
    for (int step = 0; step < side_size(read_side); step++) begin
      key = (read_side ? NUM : 0) + (next_key_at[read_side] + step) % side_size(read_side);
      if (tr_state[key] == want_state && !ack_expected[key] &&
          !(wacq_present && wacq_key == key) && !(racq_present && racq_key == key) &&
          !(wrel_present && wrel_key == key) && !(rrel_present && rrel_key == key)) begin
        next_key_at[read_side] = (key - (read_side ? NUM : 0) + 1) % side_size(read_side);
        return key;
      end
    end
    return -1;
  endfunction

  // Every cycle, each side presents an acquire and a CleanEvict of a line
  // it holds. Write acquires are ClaimUnique and read acquires ReadShared.
  task automatic drive_full_rate();
    int key;
    if (!wacq_present && !quiesce) begin
      key = next_key(0, T_IDLE);
      if (key >= 0) begin
        tr_op[key] = `TCB_ACQ_CLAIM_UNIQUE;
        present_acquire(key);
      end
    end
    if (!racq_present && !quiesce) begin
      key = next_key(1, T_IDLE);
      if (key >= 0) begin
        tr_op[key] = `TCB_ACQ_READ_SHARED;
        present_acquire(key);
      end
    end
    if (!wrel_present) begin
      key = next_key(0, T_HOLD);
      if (key >= 0) present_wrel(key, `TCB_REL_CLEAN_EVICT);
    end
    if (!rrel_present) begin
      key = next_key(1, T_HOLD);
      if (key >= 0) present_rrel(key);
    end
    s_wacq_valid = wacq_present;
    s_racq_valid = racq_present;
    s_wrel_valid = wrel_present;
    s_rrel_valid = rrel_present;
  endtask

  task automatic drive_trackers();
    int key;

    if (full_rate) begin
      drive_full_rate();
      return;
    end

    // Directed hand-over, from the cycle its answer reaches the tracker, and
    // an acquire with the same opcode
    if (handover_key >= 0 && tr_state[handover_key] == T_HOLD && cycle >= handover_at &&
        !(handover_key < NUM ? wacq_present : racq_present)) begin
      hand_over(handover_key, 0);
      present_acquire(handover_key);
      handover_key = -1;
    end

    // Hand-overs at random
    if (!wacq_present && chance(p_handover)) begin
      key = pick_key(0, T_HOLD);
      if (key >= 0) hand_over(key, !quiesce && chance(50));
    end
    if (!racq_present && chance(p_handover)) begin
      key = pick_key(1, T_HOLD);
      if (key >= 0) hand_over(key, !quiesce && chance(50));
    end

    // Write-side acquire
    if (!wacq_present && !quiesce && !write_idle && chance(p_acq)) begin
      key = pick_key(0, T_IDLE);
      if (key >= 0) begin
        tr_op[key] = chance(50) ? `TCB_ACQ_CLAIM_UNIQUE : `TCB_ACQ_READ_UNIQUE;
        present_acquire(key);
      end
    end
    s_wacq_valid = wacq_present;

    // Read-side acquire
    if (!racq_present && !quiesce && chance(p_acq)) begin
      key = pick_key(1, T_IDLE);
      if (key >= 0) begin
        tr_op[key] = chance(70) ? `TCB_ACQ_READ_SHARED : `TCB_ACQ_READ_NO_SNOOP;
        present_acquire(key);
      end
    end
    s_racq_valid = racq_present;

    // Write-side release: from a held line, or any idle tracker
    if (!wrel_present && !write_idle && chance(p_rel)) begin
      key = pick_key(0, T_HOLD);
      if (key < 0 && !quiesce) key = pick_key(0, T_IDLE);
      if (key >= 0) begin
        case ($urandom_range(
            0, 2
        ))
          0: present_wrel(key, quiesce ? `TCB_REL_CLEAN_EVICT : `TCB_REL_WRITE_BACK);
          1: present_wrel(key, quiesce ? `TCB_REL_CLEAN_EVICT : `TCB_REL_WRITE_NO_SNOOP);
          default: present_wrel(key, `TCB_REL_CLEAN_EVICT);
        endcase
      end
    end
    s_wrel_valid = wrel_present;

    // Read-side CleanEvict
    if (!rrel_present && chance(p_rel)) begin
      key = pick_key(1, T_HOLD);
      if (key < 0 && !quiesce) key = pick_key(1, T_IDLE);
      if (key >= 0) present_rrel(key);
    end
    s_rrel_valid = rrel_present;
  endtask

  task automatic start_request(input int key, input bit is_release);
    tr_state[key] = is_release ? T_REL : T_ACQ;
    tr_is_release[key] = is_release;
    tr_accept[key] = cycle;
    tr_sent_valid[key] = 0;
    tr_tmo[key] = 0;
  endtask

  task automatic mark_sent(input int key);
    tr_sent[key] = cycle;
    tr_sent_valid[key] = 1;
    tr_epoch[key] = epoch;
    tr_limit[key] = int'(timeout);
  endtask

  // Record what the bridge took this cycle
  task automatic take_handshakes();
    dat_t want;
    bit   acq_taken;
    acq_taken = 0;

    if (wacq_present && s_wacq_ready) begin
      start_request(wacq_key, 0);
      wacq_present = 0;
      acq_taken = 1;
      if (s_wacq_latency) n_latency_acq++;
    end
    if (racq_present && s_racq_ready) begin
      start_request(racq_key, 0);
      racq_present = 0;
      acq_taken = 1;
      if (s_racq_latency) n_latency_acq++;
    end

    // Release accept and its line buffer read in the same cycle
    relrd_data_count = 0;
    if (m_relrd_valid && m_relrd_ready) begin
      check(wrel_present && s_wrel_ready, "line buffer read without a release accept");
      check(m_relrd_slot == s_wrel_idx && m_relrd_txn == txn_of(wrel_key
            ) && m_relrd_be == s_wrel_be && m_relrd_kind == (
                (s_wrel_op == `TCB_REL_WRITE_BACK) ? `TCB_DAT_WRITE_BACK : `TCB_DAT_WRITE_NO_SNOOP),
            "line buffer read fields");
    end
    if (wrel_present && s_wrel_ready) begin
      check(!ack_expected[wrel_key], "release accepted while its CompAck is owed");
      if (s_wrel_op != `TCB_REL_CLEAN_EVICT) begin
        check(m_relrd_valid && m_relrd_ready, "data release without its line buffer read");
        start_request(wrel_key, 1);
        want.due  = cycle + 2;
        want.kind = m_relrd_kind;
        want.id   = m_relrd_txn;
        want.be   = s_wrel_be;
        want.data = '0;  // drawn by the bench after the handshakes
        dat_expect.push_back(want);
        relrd_data_count = 1;
        rel_data_pending++;
        n_rel_data++;
        // The data arrives from the line buffer next cycle
        pending_rdat = want;
        pending_rdat_valid = 1;
      end else begin
        tr_state[wrel_key] = T_IDLE;
      end
      last_rel_accept = cycle;
      wrel_present = 0;
      if (acq_taken) n_same_cycle_rel_acq++;
    end
    if (rrel_present && s_rrel_ready) begin
      check(!ack_expected[rrel_key], "read release accepted while its CompAck is owed");
      tr_state[rrel_key] = T_IDLE;
      last_rel_accept = cycle;
      rrel_present = 0;
      if (acq_taken) n_same_cycle_rel_acq++;
    end
    taken_at = cycle;
  endtask

  // Draw the data of a release taken in this cycle, and let the tracker
  // withdraw an unaccepted release
  task automatic draw_after_handshakes();
    logic [LINE_W-1:0] line;
    if (relrd_data_count != 0) begin
      line = rand_line();
      dat_expect[$].data = line;
      pending_rdat.data = line;
    end
    if (wrel_present && chance(5) && tr_state[wrel_key] == T_IDLE) wrel_present = 0;
  endtask

  task automatic drive_rdat();
    if (pending_rdat_valid) begin
      check(!s_rdat_valid, "release data and snoop data on one cycle");
      s_rdat_valid = 1;
      s_rdat_kind = pending_rdat.kind;
      s_rdat_id = pending_rdat.id;
      s_rdat_data = pending_rdat.data;
      s_rdat_be = pending_rdat.be;
      pending_rdat_valid = 0;
    end
  endtask

  task automatic set_mix(input int phase);
    p_acq = 60;
    p_rel = 40;
    p_retry = 10;
    p_error = 4;
    p_withhold = 2;
    p_snoop = 20;
    p_snoop_data = 50;
    p_relrd_ready = 80;
    p_fill_free = 60;
    p_handover = 8;
    delay_max = 20;
    starve_acq = 0;
    starve_dat = 0;
    starve_ack = 0;
    case (phase % 6)
      0: ;
      1: begin
        // Retry storm with a long backoff
        p_retry = 50;
        backoff = 8'd200;
      end
      2: begin
        // Credit starvation
        starve_acq = 1;
        starve_dat = 1;
        starve_ack = 1;
        p_snoop = 60;
      end
      3: begin
        // Back-to-back snoops with data while releases saturate data out
        p_snoop = 100;
        p_snoop_data = 100;
        p_rel = 90;
        p_relrd_ready = 100;
      end
      4: begin
        // Withheld answers past the timeout
        p_withhold = 20;
        p_retry = 20;
        p_error = 10;
      end
      default: begin
        p_acq = 100;
        p_rel = 100;
        delay_max = 4;
        p_fill_free = 100;
      end
    endcase
  endtask

  task automatic set_control(input int phase);
    int choice;
    choice  = phase % 4;
    timeout = (choice == 0) ? 16'd300 : (choice == 1) ? 16'd100 : (choice == 2) ? 16'd17 : 16'd0;
    if (phase == 2) timeout = 16'd4096;
    if (phase % 6 != 1) backoff = 8'($urandom_range(0, 40));
    credit_reserve = 4'($urandom_range(0, 4));
    epoch++;
    epoch_start = cycle;
  endtask

  task automatic clear_state();
    for (int k = 0; k < KEYS; k++) begin
      tr_state[k] = T_IDLE;
      tr_tmo[k] = 0;
      tr_is_release[k] = 0;
      tr_sent_valid[k] = 0;
      h_state[k] = H_NONE;
      ack_expected[k] = 0;
      retry_once[k] = 0;
    end
    outbox.delete();
    rsp_expect.delete();
    dat_expect.delete();
    snoops.delete();
    fill_fifo.delete();
    tmo_history.delete();
    ret_acq.delete();
    ret_rel.delete();
    ret_ack.delete();
    ret_snprsp.delete();
    ret_dat.delete();
    given_acq = 0;
    given_rel = 0;
    given_ack = 0;
    given_snprsp = 0;
    given_dat = 0;
    used_acq = 0;
    used_rel = 0;
    used_ack = 0;
    used_snprsp = 0;
    used_dat = 0;
    rel_data_pending = 0;
    home_snp = 0;
    home_rsp = 0;
    home_dat = 0;
    snp_outstanding = 0;
    wacq_present = 0;
    racq_present = 0;
    wrel_present = 0;
    rrel_present = 0;
    pending_rdat_valid = 0;
    relrd_data_count = 0;
    last_rel_accept = -10;
    for (int i = 0; i < ACQ_INIT; i++) ret_acq.push_back('{due: 0, count: 1});
    for (int i = 0; i < REL_INIT; i++) ret_rel.push_back('{due: 0, count: 1});
    for (int i = 0; i < ACK_INIT; i++) ret_ack.push_back('{due: 0, count: 1});
    for (int i = 0; i < SNPRSP_INIT; i++) ret_snprsp.push_back('{due: 0, count: 1});
    for (int i = 0; i < DAT_INIT; i++) ret_dat.push_back('{due: 0, count: 1});
  endtask

  task automatic idle_inputs();
    s_snp_valid = 0;
    s_rsp0_valid = 0;
    s_rsp1_valid = 0;
    s_dat_valid = 0;
    s_wacq_valid = 0;
    s_racq_valid = 0;
    s_wrel_valid = 0;
    s_rrel_valid = 0;
    s_rdat_valid = 0;
    s_snprsp_valid = 0;
    m_relrd_ready = 0;
    fill_free = 0;
    m_req_acq_credit = 0;
    m_req_rel_credit = 0;
    m_rsp_ack_credit = 0;
    m_rsp_snp_credit = 0;
    m_dat_credit = 0;
  endtask

  task automatic apply_reset(input int length, input bit mid_traffic);
    rst_n = 0;
    idle_inputs();
    for (int i = 0; i < length; i++) begin
      @(negedge clk);
      cycle++;
      #1;
      check(
          s_wacq_ready === 1'b0 && s_racq_ready === 1'b0 && s_wrel_ready === 1'b0 &&
            s_rrel_ready === 1'b0,
          "no port ready in reset");
      if (i > 0) begin
        check(s_snp_credit === 1'b0 && s_rsp_credit === 0 && s_dat_credit === 0,
              "no credit returned in reset");
      end
    end
    clear_state();
    @(negedge clk);
    cycle++;
    rst_n = 1;
    epoch++;
    epoch_start = cycle;
    #1;
    check(
        s_snp_credit === 1'b0 && m_req_wacq_valid === 1'b0 && m_dat_valid === 1'b0 &&
          m_rsp_ack0_valid === 1'b0,
        "nothing leaves right after reset");

    // Receiver credits start in the first cycle after reset
    check(s_rsp_credit === 2'd3 && s_dat_credit === 1'b1,
          "response and data credits returned in the first cycle after reset");
    home_rsp += int'(s_rsp_credit);
    home_dat += int'(s_dat_credit);
    if (mid_traffic) begin
      // First cycle after reset: an acquire is taken at once
      s_wacq_valid = 1;
      s_wacq_op = `TCB_ACQ_CLAIM_UNIQUE;
      s_wacq_idx = 0;
      s_wacq_addr = 42'h123;
      s_wacq_latency = 1;
      tr_op[0] = `TCB_ACQ_CLAIM_UNIQUE;
      tr_addr[0] = 42'h123;
      #1;
      check(s_wacq_ready === 1'b1, "acquire accepted in the first cycle after reset");
      start_request(0, 0);
      @(posedge clk);
      #1;
      s_wacq_valid = 0;
    end
  endtask

  // A tracker is answered, hands its line over without a release and
  // acquires again while the CompAck of the answer waits for a credit. The
  // second acquire must not leave before that CompAck. With same_cycle, the
  // new acquire is presented in the cycle the answer reaches the tracker.
  task automatic directed_acquire_behind_ack(input bit read_side, input bit same_cycle);
    int key;
    int start;
    int acks;
    int acquires;
    int first_ack;
    string name;
    name = read_side ? "read-side acquire behind an owed CompAck" :
        "write-side acquire behind an owed CompAck";
    if (same_cycle) name = {name, ", same cycle"};
    $display("%s: directed, %s", NAME, name);
    p_acq = 0;
    p_rel = 0;
    p_snoop = 0;
    p_retry = 0;
    p_error = 0;
    p_withhold = 0;
    p_handover = 0;
    delay_max = 0;
    hold_ack = 1;
    key = (read_side ? NUM : 0) + (same_cycle ? side_size(read_side) - 1 : 0);
    acks = n_ack;
    acquires = n_acq;

    // First acquire, answered at once
    while (read_side ? racq_present : wacq_present) one_cycle();
    if (read_side) begin
      tr_op[key] = `TCB_ACQ_READ_SHARED;
    end else begin
      tr_op[key] = same_cycle ? `TCB_ACQ_READ_UNIQUE : `TCB_ACQ_CLAIM_UNIQUE;
    end
    present_acquire(key);
    if (same_cycle) begin
      handover_key = key;
      handover_at  = 0;
    end
    start = cycle;
    if (!same_cycle) begin
      while (tr_state[key] != T_HOLD && cycle < start + 100) one_cycle();
      check(tr_state[key] == T_HOLD, {name, ": first acquire answered"});
      handover_key = key;
      handover_at  = cycle + 4;
    end

    // Hand the line over and acquire again
    while (handover_key >= 0 && cycle < start + 200) one_cycle();
    check(handover_key < 0 && ack_expected[key] && n_ack == acks, {
          name, ": second acquire presented while the CompAck is owed"});
    repeat (30) one_cycle();
    check(n_acq == acquires + 1 && n_ack == acks, {
          name, ": no acquire leaves while its CompAck has no credit"});

    // Return CompAck credits: the CompAck leaves, then the acquire
    hold_ack = 0;
    first_ack = -1;
    start = cycle;
    while (!(tr_state[key] == T_HOLD && !ack_expected[key]) && cycle < start + 200) begin
      one_cycle();
      if (first_ack < 0 && n_ack > acks) first_ack = cycle;
    end
    check(
        tr_state[key] == T_HOLD && !ack_expected[key] && n_acq == acquires + 2 && n_ack == acks + 2,
        {name, ": second acquire answered, two CompAcks"});
    check(first_ack >= 0 && tr_sent[key] > first_ack, {
          name, ": second acquire left after the first CompAck"});
    handover_key = -1;
  endtask

  // Two write trackers owe bulk CompAcks while the bridge holds no CompAck
  // credit, and the higher one hands its line over and acquires again in the
  // latency class. Its CompAck must take the first credit, ahead of the bulk
  // CompAck of the lower tracker, and its acquire must follow.
  task automatic directed_ack_promotion();
    int keys[2];
    int start;
    $display("%s: directed, latency acquire behind an owed bulk CompAck", NAME);
    p_acq = 0;
    p_rel = 0;
    p_snoop = 0;
    p_retry = 0;
    p_error = 0;
    p_withhold = 0;
    p_handover = 0;
    delay_max = 0;
    hold_ack = 1;
    keys = '{0, NUM - 1};

    // Acquire both lines in the bulk class
    foreach (keys[n]) begin
      while (wacq_present) one_cycle();
      tr_op[keys[n]] = `TCB_ACQ_CLAIM_UNIQUE;
      present_acquire(keys[n]);
      s_wacq_latency = 0;
      start = cycle;
      while (tr_state[keys[n]] != T_HOLD && cycle < start + 100) one_cycle();
      check(tr_state[keys[n]] == T_HOLD && ack_expected[keys[n]], $sformatf(
            "promotion: tracker %0d granted and owes its CompAck", keys[n]));
    end

    // Acquire again on the higher transaction, in the latency class
    hand_over(keys[1], 0);
    tr_op[keys[1]] = `TCB_ACQ_CLAIM_UNIQUE;
    present_acquire(keys[1]);
    s_wacq_latency = 1;
    repeat (20) one_cycle();
    check(wacq_present && ack_expected[keys[0]] && ack_expected[keys[1]],
          "promotion: latency acquire held while both CompAcks wait for a credit");

    // Return one credit: the promoted CompAck leaves first
    ret_ack.delete();
    ret_ack.push_back('{due: cycle, count: 1});
    hold_ack = 0;
    start = cycle;
    while (ack_expected[keys[0]] && ack_expected[keys[1]] && cycle < start + 50) one_cycle();
    check(!ack_expected[keys[1]] && ack_expected[keys[0]],
          "promotion: the CompAck of the held latency acquire takes the first credit");
    start = cycle;
    while ((wacq_present || tr_state[keys[1]] != T_HOLD || ack_expected[keys[0]]) &&
           cycle < start + 100) begin
      one_cycle();
    end
    check(!wacq_present && tr_state[keys[1]] == T_HOLD && !ack_expected[keys[0]],
          "promotion: latency acquire answered and the bulk CompAck sent");
  endtask

  // Both sides at full rate together: every acquire, release and CompAck slot
  // and the data-in channel carry a flit in every cycle of the window
  task automatic directed_full_rate();
    int window;
    int wacq;
    int racq;
    int wrel;
    int rrel;
    int ack0;
    int ack1;
    int rdat;
    int start;
    int open_requests;
    int open_acks;
    int held;
    $display("%s: directed, both sides at full rate", NAME);
    p_snoop = 0;
    p_retry = 0;
    p_error = 0;
    p_withhold = 0;
    p_handover = 0;
    delay_max = 0;
    window = 400;
    wacq = 0;
    racq = 0;
    wrel = 0;
    rrel = 0;
    ack0 = 0;
    ack1 = 0;
    rdat = 0;

    // Give enough credits to cover the credit loops of two slots
    fast_returns = 1;
    for (int i = 0; i < 24; i++) begin
      ret_acq.push_back('{due: cycle, count: 1});
      ret_rel.push_back('{due: cycle, count: 1});
      ret_ack.push_back('{due: cycle, count: 1});
    end

    // Fill the pipelines, then count flits over the window
    full_rate = 1;
    repeat (100) one_cycle();
    for (int i = 0; i < window; i++) begin
      one_cycle();
      wacq += int'(m_req_wacq_valid === 1'b1);
      racq += int'(m_req_racq_valid === 1'b1);
      wrel += int'(m_req_wrel_valid === 1'b1);
      rrel += int'(m_req_rrel_valid === 1'b1);
      ack0 += int'(m_rsp_ack0_valid === 1'b1);
      ack1 += int'(m_rsp_ack1_valid === 1'b1);
      rdat += int'(m_rdat_evt_valid === 1'b1);
    end
    $display(
        "%s: full rate over %0d cycles: acquires %0d/%0d, releases %0d/%0d, CompAcks %0d/%0d, read data %0d",
        NAME, window, wacq, racq, wrel, rrel, ack0, ack1, rdat);
    check(wacq == window && racq == window, "an acquire flit on each side in every cycle");
    check(wrel == window && rrel == window, "a release flit on each side in every cycle");
    check(ack0 == window && ack1 == window, "a CompAck on each slot in every cycle");
    check(rdat == window, "a read data event in every cycle");

    // Stop acquiring and release every held line
    quiesce = 1;
    start = cycle;
    do begin
      one_cycle();
      open_requests = 0;
      open_acks = 0;
      held = 0;
      for (int k = 0; k < KEYS; k++) begin
        if (tr_state[k] == T_ACQ || tr_state[k] == T_REL) open_requests++;
        if (ack_expected[k]) open_acks++;
        if (tr_state[k] == T_HOLD) held++;
      end
    end while (open_requests + open_acks + held != 0 && cycle < start + 300);
    check(open_requests + open_acks + held == 0, $sformatf(
          "full rate drained (%0d requests, %0d CompAcks, %0d lines left)", open_requests,
          open_acks, held));
    full_rate = 0;
    fast_returns = 0;
    quiesce = 0;
  endtask

  // Read answers bunched so that both response slots carry read-side Errors
  // and data in one cycle
  task automatic directed_read_responses();
    int pairs;
    int acks;
    $display("%s: directed, read responses on both slots", NAME);
    p_acq = 100;
    p_rel = 100;
    p_snoop = 0;
    p_retry = 0;
    p_error = 50;
    p_withhold = 0;
    p_handover = 0;
    delay_max = 0;
    write_idle = 1;
    answer_batch = 8;
    pairs = n_read[R_TWO_RSP];
    acks = n_read[R_ACK];
    repeat (400) one_cycle();
    quiesce = 1;
    repeat (100) one_cycle();
    $display("%s: %0d cycles with two read responses, %0d CompAcks on ack1", NAME,
             n_read[R_TWO_RSP] - pairs, n_read[R_ACK] - acks);
    check(n_read[R_TWO_RSP] - pairs >= 10, "read responses on both slots in one cycle");
    check(n_read[R_ACK] > acks, "read data acknowledged on ack1");
    write_idle = 0;
    answer_batch = 0;
    quiesce = 0;
  endtask

  // One acquire per side with its answer held back past the timeout: each
  // times out inside its window and its late answer still arrives
  task automatic directed_timeout_window(input int value);
    int start;
    int keys[2];
    int pulses;
    $display("%s: directed, timeout window at TIMEOUT = %0d", NAME, value);
    p_acq = 0;
    p_rel = 0;
    p_snoop = 0;
    p_retry = 0;
    p_error = 0;
    p_withhold = 100;
    p_handover = 0;
    delay_max = 0;
    timeout = 16'(value);
    epoch++;
    epoch_start = cycle;
    repeat (4) one_cycle();

    // Present both acquires at once
    keys = '{0, NUM + NUM_R - 1};
    tr_op[keys[0]] = `TCB_ACQ_CLAIM_UNIQUE;
    tr_op[keys[1]] = `TCB_ACQ_READ_SHARED;
    present_acquire(keys[0]);
    present_acquire(keys[1]);
    pulses = n_tmo;
    start = cycle;
    while (!(tr_tmo[keys[0]] && tr_tmo[keys[1]]) && cycle < start + value + value / 8 + 100) begin
      one_cycle();
    end
    check(tr_tmo[keys[0]] && tr_tmo[keys[1]] && n_tmo == pulses + 2, $sformatf(
          "both acquires timed out at TIMEOUT = %0d", value));

    // Wait for the late answers
    p_withhold = 0;
    start = cycle;
    while ((tr_state[keys[0]] == T_ACQ || tr_state[keys[1]] == T_ACQ) &&
           cycle < start + value / 8 + 200) begin
      one_cycle();
    end
    check(tr_state[keys[0]] != T_ACQ && tr_state[keys[1]] != T_ACQ, "late answers after the timeout");
  endtask

  // Both acquire slots hold acquires of different lines while the home keeps
  // every acquire credit back and then returns one every interval cycles.
  // Whenever both slots wait with acquires of one class and one credit is
  // left for that class, the credit must go to the other slot than the last
  // such credit did. A latency-class acquire takes a credit ahead of a bulk
  // one, and that is no turn. The sends are listed as W and R for turns and
  // as w and r for latency-class acquires sent ahead of bulk ones.
  task automatic directed_acquire_turns(input int interval, input int turn_case);
    bit                         latency_of    [KEYS];
    bit                         want          [   2];
    bit                         want_latency  [   2];
    logic  [               3:0] reserve_saved;
    logic  [`TCB_BACKOFF_W-1:0] backoff_saved;
    string                      name;
    string                      order;
    int                         count_w;
    int                         count_r;
    int                         next_w;
    int                         next_r;
    int                         reserve;
    int                         held;
    int                         sendable;
    int                         granted;
    int                         turns;
    int                         latency_first;
    int                         resend_turns;
    int                         resends;
    int                         last_winner;
    bit                         expect_turn;
    bit                         expect_first;
    bit                         expect_read;
    int                         limit;
    int                         minimum;

    case (turn_case)
      TURN_LATENCY: name = "latency class";
      TURN_RESERVE: name = "bulk above a reserve of 2";
      TURN_MIXED: name = "bulk with one latency-class write";
      TURN_RETRY: name = "bulk, every acquire retried once";
      default: name = "bulk";
    endcase
    name = $sformatf("acquire turns, %s, a credit every %0d cycles", name, interval);
    $display("%s: directed, %s", NAME, name);
    p_acq = 0;
    p_rel = 0;
    p_snoop = 0;
    p_retry = 0;
    p_error = 0;
    p_withhold = 0;
    p_handover = 0;
    delay_max = 0;
    hold_ack = 0;
    reserve_saved = credit_reserve;
    backoff_saved = backoff;

    // Ten acquires a side, four in the latency class, as far as the side has trackers
    count_w = (turn_case == TURN_LATENCY) ? 4 : 10;
    count_r = count_w;
    if (count_w > NUM) count_w = NUM;
    if (count_r > NUM_R) count_r = NUM_R;
    for (int k = 0; k < KEYS; k++) latency_of[k] = (turn_case == TURN_LATENCY);
    if (turn_case == TURN_MIXED) latency_of[2] = 1;
    reserve = (turn_case == TURN_RESERVE) ? 2 : (turn_case == TURN_LATENCY) ? 1 : 0;
    credit_reserve = 4'(reserve);
    backoff = 8'd3;
    retry_first = (turn_case == TURN_RETRY);

    // Return the bulk reserve with the first credit
    hold_acq = 1;
    paced_interval = interval;
    paced_at = cycle + interval;
    paced_count = (turn_case == TURN_LATENCY) ? 1 : reserve + 1;

    next_w = 0;
    next_r = 0;
    granted = 0;
    turns = 0;
    latency_first = 0;
    resend_turns = 0;
    last_winner = -1;
    expect_turn = 0;
    expect_first = 0;
    expect_read = 0;
    order = "";
    limit = cycle + (count_w + count_r) * interval * (retry_first ? 2 : 1) + 100;
    while (granted < count_w + count_r && cycle < limit) begin
      // Present the next acquire of each side once the last one has dropped
      if (!wacq_present && s_wacq_valid === 1'b0 && next_w < count_w) begin
        tr_op[next_w] = `TCB_ACQ_CLAIM_UNIQUE;
        present_acquire(next_w);
        s_wacq_latency = latency_of[next_w];
        next_w++;
      end
      if (!racq_present && s_racq_valid === 1'b0 && next_r < count_r) begin
        tr_op[NUM+next_r] = `TCB_ACQ_READ_SHARED;
        present_acquire(NUM + next_r);
        s_racq_latency = latency_of[NUM+next_r];
        next_r++;
      end
      resends = n_resend;
      one_cycle();

      // Check the flits of the send decided in the cycle before
      if (expect_turn) begin
        check(m_req_wacq_valid !== m_req_racq_valid, {
              name, ": one acquire leaves for the last credit"});
        if (m_req_wacq_valid !== m_req_racq_valid) begin
          order = {order, (m_req_racq_valid === 1'b1) ? "R" : "W"};
          check(last_winner != int'(m_req_racq_valid === 1'b1), $sformatf(
                "%s: the slots take turns, sends so far %s", name, order));
          last_winner = int'(m_req_racq_valid === 1'b1);
          if (n_resend != resends) resend_turns++;
          turns++;
        end
      end else if (expect_first) begin
        check((expect_read ? m_req_racq_valid : m_req_wacq_valid) === 1'b1, {
              name, ": latency-class acquire ahead of a bulk one"});
        order = {order, expect_read ? "r" : "w"};
        latency_first++;
      end

      // Find the waiting acquires and the credits of this cycle's send
      held = given_acq - int'(m_req_acq_credit) - used_acq;
      want = '{0, 0};
      want_latency = '{0, 0};
      granted = 0;
      for (int k = 0; k < KEYS; k++) begin
        int side;
        side = int'(k >= NUM);
        if (tr_state[k] == T_HOLD) granted++;
        if (tr_state[k] != T_ACQ) continue;
        if ((!tr_sent_valid[k] && tr_accept[k] < cycle) || (h_state[k] == H_RETRY &&
            h_retry_cycle[k] + (backoff == 0 ? 1 : int'(backoff)) + 5 <= cycle + 1)) begin
          want[side] = 1;
          if (latency_of[k]) want_latency[side] = 1;
        end
      end
      sendable = want_latency[0] ? held : held - reserve;
      expect_turn = want[0] && want[1] && want_latency[0] == want_latency[1] && sendable == 1;
      expect_first = want[0] && want[1] && want_latency[0] != want_latency[1] && held >= 1;
      expect_read = want_latency[1];
    end

    $display("%s: %s: %0d turns (%0d by resends), %0d latency first: %s", NAME, name, turns,
             resend_turns, latency_first, order);
    check(granted == count_w + count_r, {name, ": every acquire granted"});

    // Turns while both wait: twice the same-class acquires of the shorter side, less one
    minimum = (turn_case == TURN_MIXED) ? count_w - 1 : count_w;
    if (count_r < minimum) minimum = count_r;
    minimum = 2 * minimum - 1;
    check(turns >= minimum, $sformatf(
          "%s: %0d turns while both slots wait, expected %0d or more", name, turns, minimum));
    if (turn_case == TURN_MIXED) check(latency_first >= 1, {name, ": latency first once"});
    if (turn_case == TURN_RETRY) check(resend_turns >= 1, {name, ": a resend takes a turn"});
    hold_acq = 0;
    retry_first = 0;
    credit_reserve = reserve_saved;
    backoff = backoff_saved;
  endtask

  // Return acquire credits in the next cycle only
  task automatic return_acquire_credits(input int count);
    paced_at = cycle + 1;
    paced_count = count;
    paced_interval = 1 << 20;
  endtask

  // Run one cycle and report the acquire flits that leave in it
  task automatic acquire_cycle(output bit write_flit, output bit read_flit);
    one_cycle();
    write_flit = m_req_wacq_valid === 1'b1;
    read_flit  = m_req_racq_valid === 1'b1;
  endtask

  // Run until acquire flits leave, for at most limit cycles
  task automatic wait_acquire_flits(input int limit, output bit write_flit, output bit read_flit);
    int start;
    start = cycle;
    write_flit = 0;
    read_flit = 0;
    while (!write_flit && !read_flit && cycle < start + limit) acquire_cycle(write_flit, read_flit);
  endtask

  // Return one acquire credit and expect one acquire flit, from the given side alone
  // (1 for the read side)
  task automatic expect_lone_acquire(input bit read_side, input string what);
    bit write_flit;
    bit read_flit;
    return_acquire_credits(1);
    wait_acquire_flits(10, write_flit, read_flit);
    check((read_side ? read_flit : write_flit) && !(read_side ? write_flit : read_flit), what);
  endtask

  // Run cycles in which no acquire may leave
  task automatic expect_no_acquire(input int count, input string what);
    bit write_flit;
    bit read_flit;
    repeat (count) begin
      acquire_cycle(write_flit, read_flit);
      check(!write_flit && !read_flit, what);
    end
  endtask

  // Find an idle tracker of a side, dropping a held line whose CompAck has left
  task automatic free_key(input bit read_side, output int key);
    int start;
    start = cycle;
    key   = -1;
    while (key < 0 && cycle < start + 100) begin
      for (int n = 0; n < side_size(read_side) && key < 0; n++) begin
        int k;
        k = (read_side ? NUM : 0) + n;
        if (tr_state[k] == T_IDLE && !ack_expected[k] && !(wacq_present && wacq_key == k) &&
            !(racq_present && racq_key == k)) begin
          key = k;
        end
      end
      for (int n = 0; n < side_size(read_side) && key < 0; n++) begin
        int k;
        k = (read_side ? NUM : 0) + n;
        if (tr_state[k] == T_HOLD && !ack_expected[k]) begin
          hand_over(k, 0);
          key = k;
        end
      end
      if (key < 0) one_cycle();
    end
    check(key >= 0, "directed test found an idle tracker");
    if (key < 0) key = read_side ? NUM : 0;
  endtask

  // Present an acquire of one class on a side. An acquire taken in this
  // cycle still drives the port until the next cycle, so wait for that.
  task automatic offer_acquire(input bit read_side, input int key, input bit latency);
    while ((read_side ? s_racq_valid : s_wacq_valid) === 1'b1 &&
           !(read_side ? racq_present : wacq_present)) begin
      one_cycle();
    end
    tr_op[key] = read_side ? `TCB_ACQ_READ_SHARED : `TCB_ACQ_CLAIM_UNIQUE;
    present_acquire(key);
    if (read_side) begin
      s_racq_latency = latency;
    end else begin
      s_wacq_latency = latency;
    end
  endtask

  task automatic wait_accepted(input bit read_side, input string what);
    int start;
    start = cycle;
    while ((read_side ? racq_present : wacq_present) && cycle < start + 50) one_cycle();
    check(!(read_side ? racq_present : wacq_present), what);
  endtask

  // Queue an acquire of one class on each side and let both become candidates
  task automatic offer_pair(input bit write_latency, input bit read_latency, input string name);
    int key;
    free_key(0, key);
    offer_acquire(0, key, write_latency);
    free_key(1, key);
    offer_acquire(1, key, read_latency);
    wait_accepted(0, {name, ": write acquire accepted"});
    wait_accepted(1, {name, ": read acquire accepted"});
    repeat (2) one_cycle();
  endtask

  // Give one credit to two waiting bulk acquires and return the side that
  // sends, then send the other one
  task automatic bulk_contest(input string name, output bit winner);
    bit write_flit;
    bit read_flit;
    offer_pair(0, 0, name);
    return_acquire_credits(1);
    wait_acquire_flits(10, write_flit, read_flit);
    check(write_flit != read_flit, {name, ": one bulk acquire leaves for the last credit"});
    winner = read_flit;
    expect_no_acquire(4, {name, ": no acquire leaves without a credit"});
    return_acquire_credits(1);
    wait_acquire_flits(10, write_flit, read_flit);
    check(read_flit == !winner && write_flit == winner, {
          name, ": the other bulk acquire takes the next credit"});
  endtask

  task automatic directed_contest_setup(input int reserve);
    p_acq = 0;
    p_rel = 0;
    p_snoop = 0;
    p_retry = 0;
    p_error = 0;
    p_withhold = 0;
    p_handover = 0;
    delay_max = 0;
    hold_ack = 0;
    hold_acq = 1;
    paced_at = -1;
    credit_reserve = 4'(reserve);
    backoff = 8'd3;
  endtask

  // CREDIT_RESERVE 0 and one credit: a latency-class acquire of one side
  // and a bulk acquire of the other. The latency-class acquire takes the
  // credit, the bulk one waits, and the turn between same-class acquires
  // stays where the last same-class contest left it. Each side offers the
  // latency-class acquire once.
  task automatic directed_mixed_last_credit();
    string name;
    bit    winner;
    bit    latency_side;
    bit    write_flit;
    bit    read_flit;
    int    key;
    name = "mixed-class contest for the last credit";
    $display("%s: directed, %s", NAME, name);
    directed_contest_setup(0);

    // Set the turn with a bulk contest
    bulk_contest(name, winner);

    for (int round = 0; round < 2; round++) begin
      // Latency class on the side whose turn it is, bulk on the other
      latency_side = !winner;
      offer_pair(!latency_side, latency_side, name);
      return_acquire_credits(1);
      wait_acquire_flits(10, write_flit, read_flit);
      check(read_flit == latency_side && write_flit == !latency_side, $sformatf(
            "%s: round %0d, the latency-class acquire takes the last credit", name, round));
      expect_no_acquire(4, {name, ": the bulk acquire waits with no credit left"});

      // Bulk on both sides: the turn is still with the latency side
      free_key(latency_side, key);
      offer_acquire(latency_side, key, 0);
      wait_accepted(latency_side, {name, ": second acquire accepted"});
      repeat (2) one_cycle();
      return_acquire_credits(1);
      wait_acquire_flits(10, write_flit, read_flit);
      check(read_flit == latency_side && write_flit == !latency_side, $sformatf(
            "%s: round %0d, the mixed contest leaves the turn where it was", name, round));
      winner = latency_side;
      return_acquire_credits(1);
      wait_acquire_flits(10, write_flit, read_flit);
      check(read_flit == !latency_side && write_flit == latency_side, {
            name, ": the waiting bulk acquire takes the next credit"});
    end
    hold_acq = 0;
  endtask

  // CREDIT_RESERVE 2 and three credits: a latency-class acquire of one side
  // and a bulk acquire of the other. The bulk acquire counts the
  // latency-class send of the same cycle and waits. In the next cycle both
  // sides offer latency-class acquires, and both leave on the two credits
  // left.
  task automatic directed_mixed_reserve(input bit latency_side);
    string name;
    bit    write_flit;
    bit    read_flit;
    int    key;
    int    late_key;
    name = "mixed-class contest above a reserve of 2, latency class on the write side";
    if (latency_side) begin
      name = "mixed-class contest above a reserve of 2, latency class on the read side";
    end
    $display("%s: directed, %s", NAME, name);
    directed_contest_setup(2);

    // Two latency-class acquires on one side, a bulk acquire on the other
    repeat (2) begin
      free_key(latency_side, key);
      offer_acquire(latency_side, key, 1);
      wait_accepted(latency_side, {name, ": latency-class acquire accepted"});
    end
    free_key(!latency_side, key);
    offer_acquire(!latency_side, key, 0);
    wait_accepted(!latency_side, {name, ": bulk acquire accepted"});
    repeat (2) one_cycle();

    // Return three credits, and a latency-class acquire on the bulk side
    // while they arrive
    return_acquire_credits(3);
    one_cycle();
    free_key(!latency_side, late_key);
    offer_acquire(!latency_side, late_key, 1);
    one_cycle();
    check(!(latency_side ? wacq_present : racq_present), {
          name, ": late latency-class acquire accepted with the credits"});

    acquire_cycle(write_flit, read_flit);
    check(read_flit == latency_side && write_flit == !latency_side, {
          name, ": the latency-class acquire leaves and the bulk one leaves the reserve"});
    acquire_cycle(write_flit, read_flit);
    check(write_flit && read_flit, {
          name, ": both latency-class acquires leave on the two credits left"});
    expect_no_acquire(4, {name, ": the bulk acquire waits for credits beyond the reserve"});

    // Credits beyond the reserve release the bulk acquire
    return_acquire_credits(3);
    wait_acquire_flits(10, write_flit, read_flit);
    check(read_flit == !latency_side && write_flit == latency_side, {
          name, ": the bulk acquire leaves above the reserve"});
    hold_acq = 0;
  endtask

  // One side holds the turn after lead bulk contests, and two of its bulk
  // acquires are retried. The other side queues three bulk acquires. Credits
  // 2, 1 and 1 in consecutive cycles: both sides send, then the other side
  // sends alone while the second resend waits out the 2-cycle limit, then
  // both wait with one credit and the side with the turn must send.
  task automatic directed_turn_held_resend(input int lead);
    string name;
    bit    winner;
    bit    preferred;
    bit    write_flit;
    bit    read_flit;
    bit    flits      [3] [2];
    int    retried    [2];
    int    key;
    int    start;
    int    first;
    name = $sformatf("acquire turn over a held-back resend, after %0d bulk contests", lead);
    $display("%s: directed, %s", NAME, name);
    directed_contest_setup(0);

    // Give the turn to one side
    for (int n = 0; n < lead; n++) bulk_contest(name, winner);
    preferred = !winner;

    // Send two acquires of that side and have both retried
    foreach (retried[n]) begin
      free_key(preferred, key);
      retried[n] = key;
      retry_once[key] = 1;
      offer_acquire(preferred, key, 0);
      wait_accepted(preferred, {name, ": acquire to retry accepted"});
    end
    repeat (2) one_cycle();
    return_acquire_credits(2);
    start = cycle;
    while (!(h_state[retried[0]] == H_RETRY && h_state[retried[1]] == H_RETRY) &&
           cycle < start + 30) begin
      one_cycle();
    end
    check(h_state[retried[0]] == H_RETRY && h_state[retried[1]] == H_RETRY, {
          name, ": both acquires retried"});

    // Send one bulk acquire of the other side alone, so that the lone sends
    // since the last contest are odd in number and a turn passed by every
    // lone send would show
    free_key(winner, key);
    offer_acquire(winner, key, 0);
    wait_accepted(winner, {name, ": bulk acquire accepted"});
    repeat (2) one_cycle();
    expect_lone_acquire(winner, {name, ": the other side sends alone"});

    // Queue three bulk acquires on the other side, the third left presented
    for (int n = 0; n < 3; n++) begin
      free_key(winner, key);
      offer_acquire(winner, key, 0);
      if (n < 2) wait_accepted(winner, {name, ": bulk acquire accepted"});
    end

    // Wait out the backoff of both retries
    while (cycle < h_retry_cycle[retried[1]] + int'(backoff) + 10) one_cycle();
    check(winner ? racq_present : wacq_present, {name, ": third bulk acquire waits for room"});

    // Return 2, 1 and 1 credits in consecutive cycles
    return_acquire_credits(2);
    paced_interval = 1;
    first = -1;
    start = cycle;
    while (cycle < start + 12) begin
      acquire_cycle(write_flit, read_flit);
      if (cycle == start + 3) paced_at = -1;
      if (first < 0 && (write_flit || read_flit)) first = cycle;
      if (first >= 0 && cycle - first < 3) begin
        flits[cycle-first][0] = write_flit;
        flits[cycle-first][1] = read_flit;
        if (cycle == first + 1) begin
          check(h_state[retried[0]] == H_RETRY || h_state[retried[1]] == H_RETRY, {
                name, ": a resend is due while the other side sends alone"});
        end
      end else if (first >= 0) begin
        check(!write_flit && !read_flit, {name, ": no acquire leaves without a credit"});
      end
    end
    check(first >= 0 && flits[0][0] && flits[0][1], {name, ": both sides send on two credits"});
    check(first >= 0 && flits[1][winner] && !flits[1][preferred], {
          name, ": the other side sends alone while the resend is held back"});
    check(first >= 0 && flits[2][preferred] && !flits[2][winner], {
          name, ": the side with the held-back resend keeps its turn"});

    // Let the last bulk acquire go
    expect_lone_acquire(winner, {name, ": the last bulk acquire leaves"});
    hold_acq = 0;
  endtask

  // One side holds the turn, and its next acquire reuses a transaction whose
  // CompAck has no credit. The other side sends alone on one credit. Once the
  // CompAck has left, both wait with one credit and the held side must send.
  task automatic directed_turn_owed_ack();
    string name;
    bit    winner;
    bit    preferred;
    int    key;
    int    held_key;
    int    start;
    name = "acquire turn over an acquire held by its CompAck";
    $display("%s: directed, %s", NAME, name);
    directed_contest_setup(0);
    hold_ack = 1;

    // Give the turn to one side, whose acquire is granted and owes its CompAck
    bulk_contest(name, winner);
    preferred = !winner;
    held_key = preferred ? racq_key : wacq_key;
    start = cycle;
    while (!(tr_state[held_key] == T_HOLD && ack_expected[held_key]) && cycle < start + 30) begin
      one_cycle();
    end
    check(tr_state[held_key] == T_HOLD && ack_expected[held_key], {
          name, ": acquire granted, CompAck owed"});

    // Acquire the transaction again behind its CompAck
    hand_over(held_key, 0);
    offer_acquire(preferred, held_key, 0);
    repeat (4) one_cycle();
    check(preferred ? racq_present : wacq_present, {name, ": acquire waits for its CompAck"});

    // The other side sends alone on one credit, twice, so that the turn
    // would come back if every lone send passed it
    repeat (2) begin
      free_key(winner, key);
      offer_acquire(winner, key, 0);
      wait_accepted(winner, {name, ": bulk acquire accepted"});
      repeat (2) one_cycle();
      expect_lone_acquire(winner, {name, ": the other side sends alone"});
      check(preferred ? racq_present : wacq_present, {name, ": acquire still held"});
    end

    // Let the CompAck leave and queue another bulk acquire on the other side
    free_key(winner, key);
    offer_acquire(winner, key, 0);
    wait_accepted(winner, {name, ": second bulk acquire accepted"});
    hold_ack = 0;
    wait_accepted(preferred, {name, ": acquire accepted after its CompAck"});
    repeat (2) one_cycle();

    // One credit: the side that waited for its CompAck sends
    expect_lone_acquire(preferred, {name, ": the side held by its CompAck keeps its turn"});
    expect_lone_acquire(winner, {name, ": the other side takes the next credit"});
    hold_acq = 0;
  endtask

  // Check the outputs and drive the inputs at a falling edge
  task automatic cycle_work();
    cycle++;
    check_tracker_outputs();
    check_fabric_outputs();
    drive_home();
    drive_bridge_side();
    drive_rdat();
    drive_trackers();
  endtask

  // Run one cycle, its edge work and handshakes done by the top. The draws
  // after the handshakes stay in this process, because the benches must draw
  // in the order of their own processes.
  task automatic one_cycle();
    tb_fabric_if.cycle_order.push_back(ID);
    @(negedge clk);
    #1;
    if (taken_at != cycle)
      $fatal(1, "%s: handshakes of cycle %0d not taken by the top", NAME, cycle);
    draw_after_handshakes();
  endtask

  initial begin
    done = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    epoch = 0;
    epoch_start = 0;
    n_acq = 0;
    n_resend = 0;
    n_retry = 0;
    n_retry_late = 0;
    n_error = 0;
    n_tmo = 0;
    n_late = 0;
    n_ack = 0;
    n_rel = 0;
    n_rel_data = 0;
    n_snoop = 0;
    n_fill = 0;
    n_same_cycle_rel_acq = 0;
    n_latency_acq = 0;
    n_handover = 0;
    n_acq_behind_ack = 0;
    n_both_acq = 0;
    n_both_rel = 0;
    n_both_ack = 0;
    n_due_cycles = 0;
    foreach (n_read[i]) n_read[i] = 0;
    full_rate = 0;
    fast_returns = 0;
    write_idle = 0;
    answer_batch = 0;
    next_key_at = '{0, 0};
    last_resend = '{-10, -10};
    hold_ack = 0;
    hold_acq = 0;
    paced_at = 0;
    paced_count = 0;
    paced_interval = 0;
    retry_first = 0;
    handover_key = -1;
    handover_at = 0;
    resend_min = 1 << 30;
    resend_max = 0;
    tmo_early_min = 1 << 30;
    tmo_late_max = 0;
    quiesce = 0;
    s_snp_valid = 0;
    s_rsp0_op = '0;
    s_rsp0_txn = '0;
    s_rsp1_op = '0;
    s_rsp1_txn = '0;
    s_dat_txn = '0;
    s_dat_status = 0;
    s_dat_data = '0;
    s_wacq_op = '0;
    s_wacq_idx = '0;
    s_wacq_addr = '0;
    s_wacq_latency = 0;
    s_racq_op = '0;
    s_racq_idx = '0;
    s_racq_addr = '0;
    s_racq_latency = 0;
    s_wrel_op = '0;
    s_wrel_idx = '0;
    s_wrel_addr = '0;
    s_wrel_be = '0;
    s_rrel_op = `TCB_REL_CLEAN_EVICT;
    s_rrel_idx = '0;
    s_rrel_addr = '0;
    s_rdat_kind = '0;
    s_rdat_id = '0;
    s_rdat_data = '0;
    s_rdat_be = '0;
    s_snprsp_op = '0;
    s_snprsp_id = '0;
    backoff = 8'd5;
    set_mix(0);
    set_control(0);
    clear_state();

    // Directed: acquires behind a CompAck that has no credit to leave, each
    // from reset so that the bridge holds no CompAck credit
    for (int c = 0; c < 4; c++) begin
      apply_reset(4, 0);
      directed_acquire_behind_ack(c[1], c[0]);
    end

    apply_reset(4, 0);
    directed_ack_promotion();

    // Directed: the acquire slots take turns, each case from reset so that
    // the bridge holds no acquire credit
    foreach (TURN_INTERVALS[i]) begin
      for (int c = 0; c < TURN_CASES; c++) begin
        apply_reset(4, 0);
        directed_acquire_turns(TURN_INTERVALS[i], c);
      end
    end

    // Directed: mixed-class contests, and turns kept by a slot that cannot send
    begin
      logic [               3:0] reserve_saved;
      logic [`TCB_BACKOFF_W-1:0] backoff_saved;
      reserve_saved = credit_reserve;
      backoff_saved = backoff;
      apply_reset(4, 0);
      directed_mixed_last_credit();
      for (int side = 0; side < 2; side++) begin
        apply_reset(4, 0);
        directed_mixed_reserve(side[0]);
      end
      for (int lead = 1; lead <= 2; lead++) begin
        apply_reset(4, 0);
        directed_turn_held_resend(lead);
      end
      apply_reset(4, 0);
      directed_turn_owed_ack();
      credit_reserve = reserve_saved;
      backoff = backoff_saved;
    end

    // Directed: both sides at full rate, which needs more trackers than the
    // small bench has to cover the round trip
    apply_reset(4, 0);
    if (NUM >= 32 && NUM_R >= 32) begin
      directed_full_rate();
    end else begin
      $display("%s: full-rate test not run, %0d/%0d trackers cannot cover the round trip", NAME,
               NUM, NUM_R);
    end
    apply_reset(4, 0);
    directed_read_responses();
    foreach (TIMEOUT_VALUES[i]) begin
      apply_reset(4, 0);
      directed_timeout_window(TIMEOUT_VALUES[i]);
    end
    set_mix(0);
    apply_reset(4, 0);

    run_start = cycle;
    while (cycle < run_start + CYCLES) begin
      if ((cycle - run_start) % 3000 == 0) begin
        set_mix((cycle - run_start) / 3000);
        set_control((cycle - run_start) / 3000);
      end
      if ((cycle - run_start) % 10000 == 0) begin
        $display("%s: cycle %0d, %0d checks passed, %0d failed", NAME, cycle, passed, failed);
      end
      if (cycle == run_start + CYCLES / 2) begin
        $display("%s: reset in mid-traffic at cycle %0d", NAME, cycle);
        apply_reset(3, 1);
        continue;
      end
      one_cycle();
    end

    // Drain: answer everything, release every held line
    quiesce = 1;
    p_withhold = 0;
    p_retry = 0;
    starve_acq = 0;
    starve_dat = 0;
    starve_ack = 0;
    p_rel = 100;
    p_fill_free = 100;
    for (int i = 0; i < 1500; i++) one_cycle();
    begin
      int open_requests;
      int open_acks;
      open_requests = 0;
      open_acks = 0;
      for (int k = 0; k < KEYS; k++) begin
        if (tr_state[k] == T_ACQ || tr_state[k] == T_REL) open_requests++;
        if (ack_expected[k]) open_acks++;
      end
      check(open_requests == 0, $sformatf("%0d requests never answered", open_requests));
      check(open_acks == 0, $sformatf("%0d CompAcks never sent", open_acks));
      check(outbox.size() == 0 && fill_fifo.size() == 0, "home and fill buffer drained");
    end

    $display("%s: %0d acquires, %0d resends after %0d Retry (%0d late, answered as Error)", NAME,
             n_acq, n_resend, n_retry, n_retry_late);
    $display("%s: resend delay %0d..%0d cycles after the Retry", NAME, resend_min, resend_max);
    $display(
        "%s: %0d timeouts (pulse TIMEOUT+%0d..TIMEOUT+%0d after the first flit), %0d late answers",
        NAME, n_tmo, tmo_early_min, tmo_late_max, n_late);
    $display("%s: %0d errors, %0d CompAcks, %0d releases (%0d with data), %0d snoops, %0d fills",
             NAME, n_error, n_ack, n_rel, n_rel_data, n_snoop, n_fill);
    $display("%s: %0d latency acquires, %0d cycles with a release and an acquire accepted", NAME,
             n_latency_acq, n_same_cycle_rel_acq);
    $display("%s: %0d lines handed over, %0d acquires presented behind an owed CompAck", NAME,
             n_handover, n_acq_behind_ack);
    $display("%s: %0d tracker cycles with a write-side CompAck owed", NAME, n_due_cycles);
    $display("%s: cycles with both acquire slots %0d, both release slots %0d, both CompAck slots %0d",
             NAME, n_both_acq, n_both_rel, n_both_ack);
    $display("%s: read side: %0d ReadShared data, %0d ReadNoSnoop data, %0d CleanEvict, %0d resends",
             NAME, n_read[R_SHARED_DATA], n_read[R_NOSNOOP_DATA], n_read[R_CLEAN_EVICT],
             n_read[R_RESEND]);
    $display("%s: read side: %0d Error, %0d error data, %0d timeouts, %0d late answers, %0d late Retry",
             NAME, n_read[R_ERROR], n_read[R_ERROR_DATA], n_read[R_TIMEOUT], n_read[R_LATE],
             n_read[R_LATE_RETRY]);
    $display("%s: read side: %0d CompAcks on ack1 (%0d late), %0d cycles with two read responses",
             NAME, n_read[R_ACK], n_read[R_LATE_ACK], n_read[R_TWO_RSP]);
    check(
        n_acq > 1000 && n_resend > 50 && n_tmo > 10 && n_late > 5 && n_retry_late > 0 &&
          n_snoop > 500 && n_rel_data > 200 && n_same_cycle_rel_acq > 20 && n_acq_behind_ack > 20 &&
          n_due_cycles > 1000,
        "traffic covered every case");
    check(n_both_acq > 100 && n_both_rel > 100 && n_both_ack > 50,
          "traffic used both slots of acquires, releases and CompAcks together");
    for (int i = 0; i < R_PATHS; i++) begin
      check(n_read[i] > 10, $sformatf("read-side path %0d covered", i));
    end

    // Park the bench in reset so nothing more is sent
    idle_inputs();
    rst_n = 0;
    done  = 1;
  end

endmodule
