// Verilated tcb_iocb behind the Dut interface
#include "dut_verilated.h"

#include "Vtcb_iocb.h"
#include "verilated.h"
#ifdef TB_TRACE
#include "verilated_fst_c.h"
#endif

#ifndef TB_NUM_WT
#define TB_NUM_WT 128
#endif
#ifndef TB_NUM_RT
#define TB_NUM_RT 128
#endif

namespace tb {

namespace {

template <typename Wide>
void put_line(Wide& wide, const Line& line) {
  for (int w = 0; w < 16; ++w) {
    uint32_t v = 0;
    for (int b = 0; b < 4; ++b) v |= uint32_t(line[w * 4 + b]) << (8 * b);
    wide[w] = v;
  }
}

template <typename Wide>
Line get_line(const Wide& wide) {
  Line line;
  for (int w = 0; w < 16; ++w)
    for (int b = 0; b < 4; ++b) line[w * 4 + b] = uint8_t(wide[w] >> (8 * b));
  return line;
}

class VerilatedDut : public Dut {
 public:
  VerilatedDut(int argc, char** argv, uint64_t seed) {
    context_.reset(new VerilatedContext);
    // Random initial state is reproducible from the test seed
    context_->randSeed(int(seed & 0x7fffffff));
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    top_.reset(new Vtcb_iocb(context_.get()));
    top_->clk = 0;
#ifdef TB_TRACE
    // Waveforms with +trace=<file.fst>
    const char* match = context_->commandArgsPlusMatch("trace=");
    if (match && *match) {
      context_->traceEverOn(true);
      trace_.reset(new VerilatedFstC);
      top_->trace(trace_.get(), 99);
      trace_->open(match + 7);
    }
#endif
  }

  void evaluate(const BridgeIn& in, BridgeOut& out) override {
    Vtcb_iocb& t = *top_;
    t.rst_n = in.rst_n;

    // AXI
    t.s_axi_awid = in.awid;
    t.s_axi_awaddr = in.awaddr;
    t.s_axi_awlen = in.awlen;
    t.s_axi_awsize = in.awsize;
    t.s_axi_awburst = in.awburst;
    t.s_axi_awlock = in.awlock;
    t.s_axi_awcache = in.awcache;
    t.s_axi_awprot = in.awprot;
    t.s_axi_awqos = in.awqos;
    t.s_axi_awuser = in.awuser;
    t.s_axi_awvalid = in.awvalid;
    put_line(t.s_axi_wdata, in.wdata);
    t.s_axi_wstrb = in.wstrb;
    t.s_axi_wlast = in.wlast;
    t.s_axi_wvalid = in.wvalid;
    t.s_axi_bready = in.bready;
    t.s_axi_arid = in.arid;
    t.s_axi_araddr = in.araddr;
    t.s_axi_arlen = in.arlen;
    t.s_axi_arsize = in.arsize;
    t.s_axi_arburst = in.arburst;
    t.s_axi_arlock = in.arlock;
    t.s_axi_arcache = in.arcache;
    t.s_axi_arprot = in.arprot;
    t.s_axi_arqos = in.arqos;
    t.s_axi_aruser = in.aruser;
    t.s_axi_arvalid = in.arvalid;
    t.s_axi_rready = in.rready;

    // APB
    t.s_apb_psel = in.psel;
    t.s_apb_penable = in.penable;
    t.s_apb_pwrite = in.pwrite;
    t.s_apb_paddr = in.paddr;
    t.s_apb_pwdata = in.pwdata;
    t.s_apb_pstrb = in.pstrb;
    t.s_apb_pprot = in.pprot;

    // Fabric inputs
    t.m_req_acq_credit = in.acq_credit;
    t.m_req_rel_credit = in.rel_credit;
    t.m_rsp_ack_credit = in.ack_credit;
    t.m_rsp_snp_credit = in.snprsp_credit;
    t.m_dat_credit = in.dat_credit;
    t.s_snp_valid = in.snp_valid;
    t.s_snp_op = in.snp_op;
    t.s_snp_id = in.snp_id;
    t.s_snp_addr = in.snp_addr;
    t.s_rsp0_valid = in.rsp_valid[0];
    t.s_rsp0_op = in.rsp_op[0];
    t.s_rsp0_txn = in.rsp_txn[0];
    t.s_rsp1_valid = in.rsp_valid[1];
    t.s_rsp1_op = in.rsp_op[1];
    t.s_rsp1_txn = in.rsp_txn[1];
    t.s_dat_valid = in.dat_valid;
    t.s_dat_txn = in.dat_txn;
    t.s_dat_status = in.dat_status;
    put_line(t.s_dat_data, in.dat_data);

    t.clk = 0;
    t.eval();
    dump();

    // AXI outputs
    out.awready = t.s_axi_awready;
    out.wready = t.s_axi_wready;
    out.bid = t.s_axi_bid;
    out.bresp = t.s_axi_bresp;
    out.bvalid = t.s_axi_bvalid;
    out.arready = t.s_axi_arready;
    out.rid = t.s_axi_rid;
    out.rdata = get_line(t.s_axi_rdata);
    out.rresp = t.s_axi_rresp;
    out.rlast = t.s_axi_rlast;
    out.rvalid = t.s_axi_rvalid;

    // APB outputs
    out.prdata = t.s_apb_prdata;
    out.pready = t.s_apb_pready;
    out.pslverr = t.s_apb_pslverr;

    // Fabric outputs
    out.wacq = {bool(t.m_req_wacq_valid), uint8_t(t.m_req_wacq_op), uint8_t(t.m_req_wacq_txn),
                uint64_t(t.m_req_wacq_addr)};
    out.racq = {bool(t.m_req_racq_valid), uint8_t(t.m_req_racq_op), uint8_t(t.m_req_racq_txn),
                uint64_t(t.m_req_racq_addr)};
    out.wrel = {bool(t.m_req_wrel_valid), uint8_t(t.m_req_wrel_op), uint8_t(t.m_req_wrel_txn),
                uint64_t(t.m_req_wrel_addr)};
    out.rrel = {bool(t.m_req_rrel_valid), uint8_t(t.m_req_rrel_op), uint8_t(t.m_req_rrel_txn),
                uint64_t(t.m_req_rrel_addr)};
    out.ack_valid[0] = t.m_rsp_ack0_valid;
    out.ack_txn[0] = t.m_rsp_ack0_txn;
    out.ack_valid[1] = t.m_rsp_ack1_valid;
    out.ack_txn[1] = t.m_rsp_ack1_txn;
    out.snprsp_valid = t.m_rsp_snp_valid;
    out.snprsp_op = t.m_rsp_snp_op;
    out.snprsp_id = t.m_rsp_snp_id;
    out.mdat_valid = t.m_dat_valid;
    out.mdat_kind = t.m_dat_kind;
    out.mdat_id = t.m_dat_id;
    out.mdat_data = get_line(t.m_dat_data);
    out.mdat_be = t.m_dat_be;
    out.snp_credit = t.s_snp_credit;
    out.rsp_credit = t.s_rsp_credit;
    out.datin_credit = t.s_dat_credit;
    out.irq = t.irq;
  }

  void clock() override {
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    dump();
    context_->timeInc(1);
  }

  // Report an assertion or $error from the RTL or its checkers
  bool error() override { return context_->gotError() || context_->gotFinish(); }

  void finish() override {
    top_->final();
#if VM_COVERAGE
    context_->coveragep()->write();
#endif
#ifdef TB_TRACE
    if (trace_) trace_->close();
#endif
  }
  int num_wt() const override { return TB_NUM_WT; }
  int num_rt() const override { return TB_NUM_RT; }
  const char* name() const override { return "tcb_iocb"; }

 private:
  void dump() {
#ifdef TB_TRACE
    if (trace_) trace_->dump(context_->time());
#endif
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtcb_iocb> top_;
#ifdef TB_TRACE
  std::unique_ptr<VerilatedFstC> trace_;
#endif
};

}  // namespace

Dut* make_verilated_dut(int argc, char** argv, uint64_t seed) { return new VerilatedDut(argc, argv, seed); }

}  // namespace tb
