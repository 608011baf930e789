// Test environment: clock, reset, agents and checks
#include "env.h"

#include <chrono>

namespace tb {

Env::Env(Dut& d, uint64_t seed)
    : dut(d), rng(seed), gen(rng), axi(ref, rng, gen), home(ref, rng, gen) {
  wall_start_ = std::chrono::steady_clock::now();
  ref.bridge_holds = [this](uint64_t line) { return home.bridge_holds(line); };
  ref.home_value = [this](uint64_t line) { return home.coherent_value(line); };
  axi.quarantine_possible = [this] { return home.quarantine_possible(); };
  home.config.num_wt = dut.num_wt();
  home.config.num_rt = dut.num_rt();
  ref.set_trackers(dut.num_wt(), dut.num_rt());
}

void Env::check_reset_outputs(const BridgeOut& o) {
  struct Signal {
    const char* name;
    bool high;
  } signals[] = {
      {"s_axi_awready", o.awready},     {"s_axi_wready", o.wready},         {"s_axi_bvalid", o.bvalid},
      {"s_axi_arready", o.arready},     {"s_axi_rvalid", o.rvalid},         {"m_req_wacq_valid", o.wacq.valid},
      {"m_req_racq_valid", o.racq.valid}, {"m_req_wrel_valid", o.wrel.valid}, {"m_req_rrel_valid", o.rrel.valid},
      {"m_rsp_ack0_valid", o.ack_valid[0]}, {"m_rsp_ack1_valid", o.ack_valid[1]},
      {"m_rsp_snp_valid", o.snprsp_valid}, {"m_dat_valid", o.mdat_valid},   {"s_snp_credit", o.snp_credit != 0},
      {"s_rsp_credit", o.rsp_credit != 0}, {"s_dat_credit", o.datin_credit != 0}, {"irq", o.irq},
  };
  std::string high;
  for (const Signal& s : signals)
    if (s.high) high += std::string(" ") + s.name;
  if (!high.empty())
    fail("reset: outputs high while rst_n is low, %llu cycles into reset:%s",
         (unsigned long long)(Log::cycle - reset_start_), high.c_str());
}

void Env::step() {
  if (Log::failed) throw TestAbort();
  BridgeIn in;
  in.rst_n = !in_reset;
  axi.drive(in);
  apb.drive(in);
  home.drive(in, in_reset);
  if (in_reset) {
    // Nothing but the APB setup phase is offered to a bridge in reset
    in.awvalid = in.wvalid = in.arvalid = false;
    in.bready = in.rready = false;
  }

  BridgeOut out;
  dut.evaluate(in, out);

  // Any transfer or flit counts as progress
  bool active = (in.awvalid && out.awready) || (in.wvalid && out.wready) || (out.bvalid && in.bready) ||
                (in.arvalid && out.arready) || (out.rvalid && in.rready) ||
                out.wacq.valid || out.racq.valid || out.wrel.valid || out.rrel.valid || out.ack_valid[0] ||
                out.ack_valid[1] || out.snprsp_valid || out.mdat_valid || in.snp_valid || in.rsp_valid[0] ||
                in.rsp_valid[1] || in.dat_valid || in.psel;
  if (active || in_reset) last_activity_ = Log::cycle;
  // Check the outputs in every cycle with rst_n low, the first one included
  if (in_reset) {
    check_reset_outputs(out);
  } else {
    axi.sample(in, out);
    home.sample(in, out, false);
  }
  apb.sample(in, out);
  if (monitor) monitor(in, out);
  last_in = in;
  last_out = out;

  dut.clock();
  if (!Log::failed && dut.error()) {
    if (!rtl_errors_warn)
      fail("the RTL reported an assertion or $error");
    else if (!rtl_error_seen_)
      info("the RTL reported an assertion or $error; going on (+rtl_errors=warn)");
    rtl_error_seen_ = true;
  }
  ++Log::cycle;
  if (progress_every && Log::cycle % progress_every == 0) progress();
  if (Log::cycle >= watchdog && !Log::failed) fail("watchdog: %llu cycles", (unsigned long long)watchdog);
  if (stall_limit && Log::cycle - last_activity_ > stall_limit && !Log::failed &&
      (!axi.idle() || !home.quiet()))
    fail("watchdog: no transfer for %llu cycles with work outstanding; %s; AXI %zu writes and %zu reads outstanding",
         (unsigned long long)stall_limit, home.pending_summary().c_str(), axi.outstanding_writes(),
         axi.outstanding_reads());
  if (Log::cycle % 4096 == 0 && wall_limit && !Log::failed) {
    double elapsed = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start_).count();
    if (elapsed > wall_limit) fail("watchdog: %.0f s of wall time", elapsed);
  }
  if (Log::failed) throw TestAbort();
}

void Env::reset(int cycles, const std::function<void()>& last_cycle) {
  in_reset = true;
  reset_start_ = Log::cycle;
  axi.reset();
  apb.reset();
  home.bridge_reset();
  ref.reset();
  for (int c = 0; c < cycles; ++c) {
    if (c == cycles - 1 && last_cycle) last_cycle();
    step();
  }
  in_reset = false;
  home.bridge_reset();
  first_cycle = Log::cycle;
  stats_base_ = home.stats;
  ops_base_ = ref.op_count();
}

void Env::run(uint64_t cycles) {
  for (uint64_t c = 0; c < cycles; ++c) step();
}

bool Env::run_until(const std::function<bool()>& done, uint64_t max_cycles, const char* what) {
  Cycle start = Log::cycle;
  for (;;) {
    if (Log::failed) throw TestAbort();
    if (done()) return true;
    if (Log::cycle - start >= max_cycles) {
      fail("timed out after %llu cycles waiting for %s; %s; AXI %llu AW, %llu B, %zu outstanding, %llu AR, %zu reads "
           "outstanding",
           (unsigned long long)max_cycles, what, home.pending_summary().c_str(), (unsigned long long)axi.aw_count(),
           (unsigned long long)axi.b_count(), axi.outstanding_writes(), (unsigned long long)axi.ar_count(),
           axi.outstanding_reads());
      throw TestAbort();
    }
    step();
  }
}

uint32_t Env::csr_read(uint16_t addr) {
  ApbOp* op = apb.read(addr);
  run_until([op] { return op->done; }, 1000, "an APB read");
  return op->rdata;
}

void Env::csr_write(uint16_t addr, uint32_t data, uint8_t strb) {
  ApbOp* op = apb.write(addr, data, strb);
  run_until([op] { return op->done; }, 1000, "an APB write");
}

void Env::set_window(uint32_t cycles) { csr_write(TCB_WINDOW, cycles); }

void Env::set_timeout(uint32_t cycles) { csr_write(TCB_TIMEOUT, cycles); }

void Env::set_backoff(uint32_t cycles) { csr_write(TCB_BACKOFF, cycles); }

void Env::set_stream(int id, int stream) {
  uint16_t addr = uint16_t(TCB_STREAM_MAP(id));
  uint32_t word = csr_read(addr);
  int shift = int(TCB_STREAM_MAP_SHIFT(id));
  word = (word & ~(0xffu << shift)) | (uint32_t(stream & 63) << shift);
  csr_write(addr, word);
  ref.set_stream_map(id, stream);
}

void Env::set_ring(int stream, int base, int size_log2) {
  csr_write(uint16_t(TCB_RING_CTX(stream)),
            (uint32_t(base) & TCB_RING_CTX_BASE_MASK) | (uint32_t(size_log2) << TCB_RING_CTX_SIZE_SHIFT));
}

void Env::clear_stream_errors(uint64_t bits) {
  if (bits & 0xffffffffull) csr_write(TCB_STREAM_ERR_LO, uint32_t(bits));
  if (bits >> 32) csr_write(TCB_STREAM_ERR_HI, uint32_t(bits >> 32));
  ref.stream_error_cleared(bits & 0xffffffffull, bits >> 32);
}

uint64_t Env::read_stream_errors() {
  uint64_t lo = csr_read(TCB_STREAM_ERR_LO);
  uint64_t hi = csr_read(TCB_STREAM_ERR_HI);
  return lo | (hi << 32);
}

bool Env::wait_axi_idle(uint64_t max_cycles) {
  return run_until([this] { return axi.idle(); }, max_cycles, "every AXI write to be answered");
}

void Env::finish(bool check_counters) {
  if (Log::failed) return;
  home.config.cpu_op_prob = 0.0;
  if (!wait_axi_idle(200000)) return;
  if (!run_until([this] { return home.cpus_idle(); }, 50000, "the CPU agents to finish")) return;

  // Drain, then wait for STATUS.IDLE
  uint32_t ctrl = csr_read(TCB_CTRL);
  csr_write(TCB_CTRL, ctrl | TCB_CTRL_DRAIN);
  Cycle start = Log::cycle;
  while (!Log::failed) {
    if ((csr_read(TCB_STATUS) & TCB_STATUS_IDLE) && home.quiet()) break;
    if (Log::cycle - start > 100000) {
      fail("drain: STATUS.IDLE not set after %llu cycles; %s", (unsigned long long)(Log::cycle - start),
           home.pending_summary().c_str());
      return;
    }
    run(8);
  }
  csr_write(TCB_CTRL, ctrl);
  run(50);
  if (!home.quiet()) fail("drain: the bridge sent requests after STATUS.IDLE; %s", home.pending_summary().c_str());

  axi.final_check();
  home.final_check();
  ref.final_check();

  // Event counters against what the home saw since the last reset
  if (check_counters && !Log::failed) {
    struct Counter {
      uint16_t addr;
      const char* name;
      uint64_t want;
      bool exact;
    };
    const HomeStats& s = home.stats;
    bool clean = !ref.faults_expected;
    Counter counters[] = {
        {TCB_CNT_SNOOPS, "CNT_SNOOPS", s.snoops - stats_base_.snoops, true},
        {TCB_CNT_WRITEBACKS, "CNT_WRITEBACKS", s.writebacks - stats_base_.writebacks, true},
        {TCB_CNT_RETRIES, "CNT_RETRIES", s.retries - stats_base_.retries, clean},
        {TCB_CNT_LOSSES, "CNT_LOSSES", s.losses - stats_base_.losses, clean},
        {TCB_CNT_COMMITS, "CNT_COMMITS", ref.op_count() - ops_base_, clean},
    };
    for (const Counter& c : counters) {
      if (!c.exact) continue;
      uint32_t got = csr_read(c.addr);
      if (got != uint32_t(c.want))
        fail("%s reads %u, the home and the reference count %llu", c.name, got, (unsigned long long)c.want);
    }

    // Only a snoop that takes a shared copy from a read can make it replay
    uint64_t shared = s.shared_snoops - stats_base_.shared_snoops;
    uint32_t replays = csr_read(TCB_CNT_REPLAYS);
    if (replays > shared)
      fail("CNT_REPLAYS reads %u, but only %llu snoops took a shared copy from the bridge", replays,
           (unsigned long long)shared);
  }
}

void Env::progress() {
  info("cycle %llu: %llu AW, %llu B (%llu SLVERR), %llu AR, %llu R beats (%llu SLVERR), %llu acquires, "
       "%llu write-backs, %llu snoops (max %llu cycles), %llu CPU loads, %llu CPU stores",
       (unsigned long long)Log::cycle, (unsigned long long)axi.aw_count(), (unsigned long long)axi.b_count(),
       (unsigned long long)axi.b_slverr(), (unsigned long long)axi.ar_count(), (unsigned long long)axi.r_count(),
       (unsigned long long)axi.r_slverr(), (unsigned long long)home.stats.acquires,
       (unsigned long long)home.stats.writebacks, (unsigned long long)home.stats.snoops,
       (unsigned long long)home.stats.max_snoop_latency, (unsigned long long)home.stats.cpu_loads,
       (unsigned long long)home.stats.cpu_stores);
}

void Env::print_summary() {
  progress();
  info("snoop answer: max %llu cycles (bound 8), %llu observations checked, %llu line ops applied",
       (unsigned long long)home.stats.max_snoop_latency, (unsigned long long)ref.observations(),
       (unsigned long long)ref.applied_ops());
  if (axi.r_pauses())
    info("%llu read bursts gave up R to other IDs while a request could have timed out",
         (unsigned long long)axi.r_pauses());
}

}  // namespace tb
