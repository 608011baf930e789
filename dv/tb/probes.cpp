// Port probes and checks shared by the atomic, QoS, progress and register tests
#include "probes.h"

#include <cstdarg>
#include <cstdio>

namespace tb {

void Findings::add(const char* fmt, ...) {
  char buffer[512];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  info("%s", buffer);
  lines.push_back(buffer);
}

void Findings::report(const char* what) const {
  if (lines.empty()) return;
  fail("%s: %zu failing check(s), first: %s", what, lines.size(), lines.front().c_str());
}

void expect(bool ok, const char* what) {
  if (!ok) fail("check failed: %s", what);
}

void expect_csr(Env& env, uint16_t addr, uint32_t want, const char* what) {
  uint32_t got = env.csr_read(addr);
  if (got != want) fail("check failed: %s: offset 0x%03x reads 0x%08x, expected 0x%08x", what, addr, got, want);
}

// Home of the target runs
void target_home(Env& env) {
  HomeConfig& c = env.home.config;
  c.grant_latency = {80, 80};
  c.data_latency = {100, 100};
  c.wback_latency = {10, 20};
  c.credit_latency = {1, 4};
  c.request_delay = {0, 0};
  c.ack_delay = {0, 0};
  c.retry_prob = 0.0;
  for (int cls = 0; cls < CC_COUNT; ++cls) c.credits[cls] = 16;
}

// Latency streams in every slot of the slot table, in turn
void program_slots(Env& env, const std::vector<int>& streams) {
  uint32_t words[2] = {0, 0};
  for (unsigned slot = 0; slot < TCB_SLOTS; ++slot) {
    uint32_t entry = TCB_SLOT_VALID | (uint32_t(streams[slot % streams.size()]) & TCB_SLOT_STREAM_MASK);
    words[slot >> 2] |= entry << TCB_SLOT_SHIFT(slot);
  }
  env.csr_write(TCB_SLOT_TABLE_LO, words[0]);
  env.csr_write(TCB_SLOT_TABLE_HI, words[1]);
}

size_t RCapture::count(int id) const {
  size_t n = 0;
  for (const RBeat& b : beats) n += b.id == id;
  return n;
}

const RBeat* RCapture::nth(int id, size_t n) const {
  for (const RBeat& b : beats)
    if (b.id == id && n-- == 0) return &b;
  return nullptr;
}

std::shared_ptr<RCapture> capture_r(Env& env) {
  auto capture = std::make_shared<RCapture>();
  auto previous = env.monitor;
  env.monitor = [capture, previous](const BridgeIn& in, const BridgeOut& out) {
    if (previous) previous(in, out);
    if (out.rvalid && in.rready) {
      RBeat b;
      b.cycle = Log::cycle;
      b.id = out.rid;
      b.data = out.rdata;
      b.resp = out.rresp;
      b.last = out.rlast;
      capture->beats.push_back(b);
    }
  };
  return capture;
}

Cycle FabricProbe::granted(uint64_t line) const {
  for (auto it = acquires.rbegin(); it != acquires.rend(); ++it)
    if (it->line == line) return (it->answer == RSP_GRANT || it->answer == -1) ? it->answered : kNever;
  return kNever;
}

std::shared_ptr<FabricProbe> probe_fabric(Env& env) {
  auto probe = std::make_shared<FabricProbe>();
  auto previous = env.monitor;
  env.monitor = [probe, previous](const BridgeIn& in, const BridgeOut& out) {
    if (previous) previous(in, out);
    if (!in.rst_n) {
      probe->open.clear();
      probe->read_open.clear();
      probe->compacks_open.clear();
      probe->snoops_open.clear();
      return;
    }

    // Answers to write-side acquires; WbAck and NsComp answer releases
    auto answer = [&](int txn, int op) {
      auto it = probe->open.find(txn);
      if (it == probe->open.end()) return;
      AcquireRecord& a = probe->acquires[it->second];
      a.answered = Log::cycle;
      a.answer = op;
      probe->open.erase(it);
      if (op == RSP_GRANT || op == -1) {
        probe->compacks_open[txn] = probe->compacks.size();
        probe->compacks.push_back({txn, a.line, Log::cycle, kNever});
      }
    };
    for (int k = 0; k < 2; ++k)
      if (in.rsp_valid[k] && in.rsp_txn[k] < kReadTxnBase && in.rsp_op[k] != RSP_WB_ACK &&
          in.rsp_op[k] != RSP_NS_COMP)
        answer(in.rsp_txn[k], in.rsp_op[k]);
    if (in.dat_valid && in.dat_txn < kReadTxnBase) answer(in.dat_txn, in.dat_status ? -2 : -1);
    auto read_answer = [&](int txn, int op) {
      auto it = probe->read_open.find(txn);
      if (it == probe->read_open.end()) return;
      AcquireRecord& a = probe->read_acquires[it->second];
      a.answered = Log::cycle;
      a.answer = op;
      probe->read_open.erase(it);
    };
    for (int k = 0; k < 2; ++k)
      if (in.rsp_valid[k] && in.rsp_txn[k] >= kReadTxnBase) read_answer(in.rsp_txn[k], in.rsp_op[k]);
    if (in.dat_valid && in.dat_txn >= kReadTxnBase) read_answer(in.dat_txn, in.dat_status ? -2 : -1);

    // Write-side CompAck sends
    if (out.ack_valid[0]) {
      probe->compack_sends.push_back(Log::cycle);
      auto it = probe->compacks_open.find(out.ack_txn[0]);
      if (it != probe->compacks_open.end()) {
        probe->compacks[it->second].sent = Log::cycle;
        probe->compacks_open.erase(it);
      }
    }

    if (out.wacq.valid) {
      AcquireRecord a;
      a.sent = Log::cycle;
      a.txn = out.wacq.txn;
      a.op = out.wacq.op;
      a.line = out.wacq.addr;
      probe->open[a.txn] = probe->acquires.size();
      probe->acquires.push_back(a);
    }

    if (out.racq.valid) {
      AcquireRecord a;
      a.sent = Log::cycle;
      a.txn = out.racq.txn;
      a.op = out.racq.op;
      a.line = out.racq.addr;
      probe->read_open[a.txn] = probe->read_acquires.size();
      probe->read_acquires.push_back(a);
    }

    // Snoops and their answers
    if (in.snp_valid) probe->snoops_open[in.snp_id] = {in.snp_addr, Log::cycle};
    if (out.snprsp_valid) {
      auto it = probe->snoops_open.find(out.snprsp_id);
      if (it != probe->snoops_open.end()) {
        FabricProbe::SnoopAnswer s;
        s.line = it->second.first;
        s.asked = it->second.second;
        s.answered = Log::cycle;
        s.data = out.snprsp_op == SNPRSP_DATA;
        probe->snoops.push_back(s);
        probe->snoops_open.erase(it);
      }
    }
  };
  return probe;
}

}  // namespace tb
