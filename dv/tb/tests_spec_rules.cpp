// Top-level tests of further interface rules
#include <algorithm>
#include <cstdarg>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "probes.h"

namespace tb {

namespace {

constexpr uint64_t kRulesLine = 0x7C000000ull >> 6;

const char* resp_name(int resp) {
  static const char* const names[] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
  return resp >= 0 && resp < 4 ? names[resp] : "none";
}

// Step until the next cycle to run is the given one
bool step_to(Env& env, Cycle cycle) {
  if (Log::cycle > cycle) return false;
  while (Log::cycle < cycle) env.step();
  return true;
}

// Queue an APB access whose setup phase is the given cycle, so that a write
// takes effect at the end of the next cycle and a read returns the values of
// the next cycle. Null when that cycle has passed or APB is busy.
ApbOp* apb_setup_at(Env& env, Cycle setup, bool write, uint16_t addr, uint32_t data) {
  if (!env.apb.idle() || !step_to(env, setup)) return nullptr;
  return write ? env.apb.write(addr, data) : env.apb.read(addr);
}

uint16_t stream_err_reg(int stream) { return stream < 32 ? TCB_STREAM_ERR_LO : TCB_STREAM_ERR_HI; }
uint32_t stream_err_bit(int stream) { return 1u << (stream % 32); }

// Expected line values, written op by op in allocation order
struct Expect {
  std::map<uint64_t, Line> value;
  Line& at(Env& env, uint64_t line) {
    auto it = value.find(line);
    if (it == value.end()) it = value.emplace(line, env.ref.value(line)).first;
    return it->second;
  }
  void apply(Env& env, const AxiWrite* w) {
    for (const LineOpSpec& op : w->spec.ops) at(env, op.line) = merge(at(env, op.line), op.data, op.mask);
  }
};

// Every line of the map read by a CPU agent
void check_lines(Env& env, const Expect& e, const char* what, Findings& findings) {
  for (const auto& entry : e.value) {
    Line seen = cpu_load(env, int(entry.first % 2), entry.first);
    if (seen != entry.second)
      findings.add("%s: line 0x%llx reads back wrong:%s", what, (unsigned long long)entry.first,
                   diff_lines(seen, entry.second).c_str());
  }
}

uint64_t read_ordered(Env& env) {
  uint64_t lo = env.csr_read(TCB_ORDERED_LO);
  uint64_t hi = env.csr_read(TCB_ORDERED_HI);
  return lo | (hi << 32);
}

}  // namespace

// Perform an exclusive access as a normal one, OKAY or SLVERR, never EXOKAY
//
// AWLOCK and ARLOCK are set on half the bursts, with random AxCACHE, AxPROT and
// AxQOS. Directed rounds read, write and read back one ID's lines with locked
// and plain bursts mixed, then locked bursts whose acquire gets Error, then
// random traffic with CPU agents checked by the reference model.

TB_TEST(axlock_ignored, 1500000) {
  env.axi.reads_built = true;
  env.home.config.cpus = 2;
  env.home.config.retry_prob = 0.0;
  env.reset(4);
  env.set_window(uint32_t(env.rng.range(0, 16)));
  Findings findings;
  uint64_t locked_b = 0, locked_r = 0, aw_locked = 0, ar_locked = 0;
  std::map<int, uint64_t> wrong_resp;
  auto previous = env.monitor;
  env.monitor = [&, previous](const BridgeIn& in, const BridgeOut& out) {
    if (previous) previous(in, out);
    if (!in.rst_n) return;
    aw_locked += in.awvalid && out.awready && in.awlock;
    ar_locked += in.arvalid && out.arready && in.arlock;
    if (out.bvalid && in.bready && out.bresp != RESP_OKAY && out.bresp != RESP_SLVERR) ++wrong_resp[out.bresp];
    if (out.rvalid && in.rready && out.rresp != RESP_OKAY && out.rresp != RESP_SLVERR) ++wrong_resp[out.rresp];
  };
  auto lock_write = [&env](AxiWrite* w, bool lock) {
    w->lock = lock;
    w->cache = uint8_t(env.rng.range(0, 15));
    w->prot = uint8_t(env.rng.range(0, 7));
    w->qos = uint8_t(env.rng.range(0, 15));
    return w;
  };
  auto lock_read = [&env](AxiRead* r, bool lock) {
    r->lock = lock;
    r->cache = uint8_t(env.rng.range(0, 15));
    r->prot = uint8_t(env.rng.range(0, 7));
    r->qos = uint8_t(env.rng.range(0, 15));
    return r;
  };

  // Directed rounds: an exclusive read, then locked and plain writes, then an exclusive read of them
  int rounds = int(args.get_int("rounds", 16));
  for (int round = 0; round < rounds && !Log::failed; ++round) {
    int id = int(env.rng.range(0, 255));
    uint64_t line = kRulesLine + uint64_t(round) * 8;
    Expect want;
    Line before = want.at(env, line);
    AxiRead* r1 = lock_read(env.axi.read(id, line * 64, 0, 6, BURST_INCR, 0), true);
    if (!env.wait_axi_idle(20000)) break;
    if (r1->failed()) findings.add("round %d: exclusive read answered SLVERR", round);
    if (!equal_under(r1->lines[0].data, before, r1->lines[0].mask))
      findings.add("round %d: exclusive read returned wrong data:%s", round,
                   diff_lines(r1->lines[0].data, before).c_str());

    std::vector<AxiWrite*> writes;
    writes.push_back(lock_write(env.axi.write(id, line * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM), true));
    writes.push_back(lock_write(env.axi.write(id, line * 64, 3, 4, BURST_INCR, 0, STROBE_RANDOM), false));
    writes.push_back(lock_write(env.axi.write(id, line * 64 + 24, 7, 3, BURST_WRAP, 0, STROBE_RANDOM), true));
    writes.push_back(lock_write(env.axi.write_lines(id, (line + 1) * 64, 2), true));
    writes.push_back(lock_write(env.axi.write(id, (line + 3) * 64 + 8, 3, 3, BURST_FIXED, 0, STROBE_FULL), true));
    writes.push_back(lock_write(env.axi.write(id, (line + 1) * 64 + 32, 15, 2, BURST_INCR, 0, STROBE_SPARSE), false));
    for (AxiWrite* w : writes) want.apply(env, w);
    if (!env.run_until([&] { return writes.back()->aw_done; }, 20000, "the AWs of the round")) break;
    // Accepted after every AW of the round, on the same ID and stream, so it reads them all
    AxiRead* r2 = lock_read(env.axi.read(id, line * 64, 3, 6, BURST_INCR, 0), true);
    if (!env.wait_axi_idle(20000)) break;
    for (size_t k = 0; k < writes.size(); ++k) {
      AxiWrite* w = writes[k];
      locked_b += w->lock;
      if (w->bresp != RESP_OKAY)
        findings.add("round %d: %s write %zu answered %s, expected OKAY", round, w->lock ? "exclusive" : "plain", k,
                     resp_name(w->bresp));
      if (k && w->b_cycle <= writes[k - 1]->b_cycle)
        findings.add("round %d: B of write %zu on ID 0x%02x left before B of write %zu", round, k, id, k - 1);
    }
    locked_r += r1->lock + r2->lock;
    for (size_t k = 0; k < r2->resp.size(); ++k)
      if (r2->resp[k] != RESP_OKAY)
        findings.add("round %d: beat %zu of the exclusive read-back answered %s", round, k, resp_name(r2->resp[k]));
    if (r2->first_r_cycle <= r1->last_r_cycle) findings.add("round %d: R order broken on ID 0x%02x", round, id);
    for (size_t k = 0; k < r2->lines.size(); ++k) {
      uint64_t l = r2->spec.ops[k].line;
      if (!equal_under(r2->lines[k].data, want.at(env, l), r2->lines[k].mask))
        findings.add("round %d: exclusive read-back of line 0x%llx misses the writes before it:%s", round,
                     (unsigned long long)l, diff_lines(r2->lines[k].data, want.at(env, l)).c_str());
    }
    check_lines(env, want, "directed round", findings);
  }

  // Locked bursts whose acquire gets Error: SLVERR, never EXOKAY
  if (!Log::failed) {
    env.ref.faults_expected = true;
    uint64_t bad_w = kRulesLine + 0x400, bad_r = kRulesLine + 0x401;
    env.home.acquire_hook = [&](const RequestInfo& r, Decision& d) {
      if (r.line != bad_w && r.line != bad_r) return false;
      d.answer = Answer::ERROR;
      return true;
    };
    int id = 77;
    AxiWrite* w = lock_write(env.axi.write_lines(id, bad_w * 64, 1), true);
    AxiRead* r = lock_read(env.axi.read_lines(id, bad_r * 64, 1), true);
    if (env.wait_axi_idle(20000)) {
      if (w->bresp != RESP_SLVERR)
        findings.add("exclusive write whose ClaimUnique got Error answered %s, expected SLVERR", resp_name(w->bresp));
      if (r->resp.empty() || r->resp[0] != RESP_SLVERR)
        findings.add("exclusive read whose ReadShared got Error answered %s, expected SLVERR",
                     resp_name(r->resp.empty() ? -1 : r->resp[0]));
    }
    env.home.acquire_hook = nullptr;
    // The failed write never commits, so CNT_COMMITS is not compared at the end; every later response is checked here
    env.clear_stream_errors(1ull << env.ref.stream_of(id));
  }

  // Random traffic with CPU agents, half the bursts locked
  if (!Log::failed) {
    Traffic t;
    t.ids = {3, 4, 67, 130, 131, 200};
    t.region_line = kRulesLine + 0x800;
    t.region_lines = 48;
    t.ns_line = kRulesLine + 0x900;
    t.ns_lines = 8;
    env.home.config.cpu_lines.clear();
    for (int l = 0; l < t.region_lines; ++l) env.home.config.cpu_lines.push_back(t.region_line + uint64_t(l));
    env.home.config.cpu_op_prob = 0.02;
    randomize_axi(env);
    std::vector<AxiWrite*> writes;
    std::vector<AxiRead*> reads;
    int bursts = int(args.get_int("bursts", 400));
    for (int b = 0; b < bursts; ++b) {
      if (env.rng.chance(0.6))
        writes.push_back(lock_write(random_write(env, t), env.rng.chance(0.5)));
      else
        reads.push_back(lock_read(random_read(env, t), env.rng.chance(0.5)));
    }
    env.wait_axi_idle(400000);
    env.home.config.cpu_op_prob = 0.0;
    for (AxiWrite* w : writes) {
      locked_b += w->lock;
      if (w->bresp != RESP_OKAY)
        findings.add("random %s write on ID 0x%02x answered %s", w->lock ? "exclusive" : "plain", w->spec.id,
                     resp_name(w->bresp));
    }
    for (AxiRead* r : reads) {
      locked_r += r->lock;
      if (r->failed()) findings.add("random %s read on ID 0x%02x answered SLVERR", r->lock ? "exclusive" : "plain", r->id);
    }
  }
  env.finish();
  env.monitor = previous;
  for (const auto& entry : wrong_resp)
    findings.add("%llu responses answered %s, which the bridge never returns", (unsigned long long)entry.second,
                 resp_name(entry.first));
  printf("measure: axlock_ignored: %llu exclusive writes and %llu exclusive reads answered, %llu AWs and %llu ARs "
         "accepted with AxLOCK high\n",
         (unsigned long long)locked_b, (unsigned long long)locked_r, (unsigned long long)aw_locked,
         (unsigned long long)ar_locked);
  findings.report("axlock_ignored");
  if (!Log::failed && (aw_locked < locked_b || ar_locked < locked_r))
    fail("AxLOCK was high on fewer handshakes than the exclusive bursts sent");
}

// Treat a LOSS_THRESHOLD of 0 as 1
//
// No ordered mode without a loss, and ordered mode at the first loss. W0 to
// line A waits for ownership while W1 of the same stream holds line B
// uncommitted, and a CPU store takes B from it. The last rounds set 2 instead,
// where one loss must not be enough.

TB_TEST(loss_threshold_zero, 800000) {
  env.home.config.cpus = 2;
  env.home.config.retry_prob = 0.0;
  env.reset(4);
  env.set_window(8);
  auto probe = probe_fabric(env);
  const int id = 41;
  const int stream = env.ref.stream_of(id);
  const uint64_t kHeld = 300;
  Findings findings;
  env.csr_write(TCB_LOSS_THRESHOLD, 0);
  expect_csr(env, TCB_LOSS_THRESHOLD, 0, "LOSS_THRESHOLD holds 0");

  // Without a loss, a threshold of 0 puts no stream in ordered mode
  uint32_t entries = env.csr_read(TCB_CNT_ORDERED);
  std::vector<AxiWrite*> quiet;
  for (int k = 0; k < 16; ++k) quiet.push_back(env.axi.write_lines(id, (kRulesLine + 0x1000 + uint64_t(k)) * 64, 1));
  uint64_t seen = 0;
  while (!env.axi.idle() && !Log::failed) seen |= read_ordered(env);
  if (seen) findings.add("ORDERED read 0x%016llx with LOSS_THRESHOLD 0 and no loss", (unsigned long long)seen);
  if (env.csr_read(TCB_CNT_ORDERED) != entries) findings.add("CNT_ORDERED counted an entry with no loss");

  const int rounds = int(args.get_int("rounds", 6));
  for (int round = 0; round < rounds && !Log::failed; ++round) {
    uint32_t threshold = round < rounds - 2 ? 0 : 2;
    bool ordered_mode = threshold == 0;
    bool partial = round % 2 == 1;
    env.csr_write(TCB_LOSS_THRESHOLD, threshold);
    entries = env.csr_read(TCB_CNT_ORDERED);
    uint64_t line_a = kRulesLine + 0x1100 + 8 * uint64_t(round);
    uint64_t line_b = line_a + 1;
    uint64_t line_c = line_a + 2;
    info("round %d: LOSS_THRESHOLD %u, oldest write %s", round, threshold,
         partial ? "partial (awaits data)" : "full (awaits Grant)");

    // W0 to A waits for ownership; W1 to B is granted at once
    env.home.acquire_hook = [&, line_a](const RequestInfo& r, Decision& d) {
      d.latency = r.line == line_a ? kHeld : 4;
      return true;
    };
    Line before_b = env.ref.value(line_b);
    AxiWrite* w0 = env.axi.write(id, line_a * 64, 0, 6, BURST_INCR, 0, partial ? STROBE_RANDOM : STROBE_FULL);
    AxiWrite* w1 = env.axi.write(id, line_b * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM);
    if (!env.run_until([&] { return env.home.bridge_holds(line_b); }, 2000, "W1's data")) break;
    env.run(10);
    uint64_t losses = env.home.stats.losses;

    // One CPU store takes B from the uncommitted W1: one loss
    const Mask store_mask = 0x00ff00ff00ff00ffull;
    Line after_store;
    if (!cpu_store(env, 0, line_b, store_mask, &after_store, 2000)) break;
    if (!equal_under(after_store, before_b, ~store_mask))
      findings.add("round %d: the store saw W1's uncommitted bytes", round);
    if (env.home.stats.losses != losses + 1)
      findings.add("round %d: %llu losses, expected exactly one", round,
                   (unsigned long long)(env.home.stats.losses - losses));

    // A younger write of the stream, allocated after the loss
    env.run(4);
    AxiWrite* w2 = env.axi.write_lines(id, line_c * 64, 1);
    bool mode = read_ordered(env) >> stream & 1;
    if (ordered_mode && !mode)
      findings.add("round %d: one loss at LOSS_THRESHOLD 0 did not put the stream in ordered mode", round);
    if (!ordered_mode && mode) findings.add("round %d: one loss at LOSS_THRESHOLD 2 entered ordered mode", round);

    if (!wait_b(env, w0, 4000) || !wait_b(env, w1, 4000) || !wait_b(env, w2, 4000)) break;
    Cycle a_granted = probe->granted(line_a);
    std::vector<const AcquireRecord*> acq_b, acq_c;
    for (const AcquireRecord& a : probe->acquires) {
      if (a.line == line_b) acq_b.push_back(&a);
      if (a.line == line_c) acq_c.push_back(&a);
    }
    if (acq_b.size() != 2) {
      findings.add("round %d: %zu acquires of B, expected the first and one re-acquire", round, acq_b.size());
    } else if (ordered_mode) {
      // Only the write at the commit pointer acquires in ordered mode
      if (acq_b[1]->sent < a_granted)
        findings.add("round %d: at LOSS_THRESHOLD 0, W1 re-acquired B at cycle %llu before W0 was granted A at %llu",
                     round, (unsigned long long)acq_b[1]->sent, (unsigned long long)a_granted);
      if (acq_c.empty() || acq_c[0]->sent < acq_b[1]->answered)
        findings.add("round %d: at LOSS_THRESHOLD 0, W2 acquired C before W1 had B again", round);
    } else if (acq_b[1]->sent >= a_granted) {
      info("round %d: W1 re-acquired B after W0's grant, although not in ordered mode", round);
    }
    uint32_t counted = env.csr_read(TCB_CNT_ORDERED) - entries;
    if (counted != (ordered_mode ? 1u : 0u))
      findings.add("round %d: CNT_ORDERED grew by %u, expected %u", round, counted, ordered_mode ? 1u : 0u);
    for (AxiWrite* w : {w0, w1, w2})
      if (w->bresp != RESP_OKAY) findings.add("round %d: a write answered %s", round, resp_name(w->bresp));

    // Mode left once W1, the last write allocated before the entry, has passed
    env.run(16);
    if (read_ordered(env) >> stream & 1) findings.add("round %d: still in ordered mode after the writes passed", round);
    Line want_b = merge(after_store, w1->spec.ops[0].data, w1->spec.ops[0].mask);
    Line seen_b = cpu_load(env, 1, line_b);
    if (seen_b != want_b) findings.add("round %d: B afterwards is wrong:%s", round, diff_lines(seen_b, want_b).c_str());
    env.home.acquire_hook = nullptr;
  }
  env.home.acquire_hook = nullptr;
  env.csr_write(TCB_LOSS_THRESHOLD, TCB_LOSS_THRESHOLD_RESET);
  env.finish();
  findings.report("loss_threshold_zero");
}

// Keep the STREAM_ERR bit set when a new failure retires in the cycle of the clear
//
// A lone write's ClaimUnique gets Error on an idle bridge, so the failure
// retires the same number of cycles after its acquire in every trial. Reads of
// STREAM_ERR at every cycle find the retirement (the bit reads 1 from the cycle
// after it), and then clearing writes take effect from three cycles before it
// to three cycles after. A clear up to the retirement cycle must leave the bit
// set, a later one clear it.

TB_TEST(stream_err_clear_race, 1500000) {
  HomeConfig& c = env.home.config;
  c.request_delay = {0, 0};
  c.retry_prob = 0.0;
  env.reset(4);
  env.ref.faults_expected = true;
  env.set_window(4);
  Findings findings;
  const int id = 0x59;
  const int stream = env.ref.stream_of(id);
  const uint16_t reg = stream_err_reg(stream);
  const uint32_t mask = stream_err_bit(stream);
  uint64_t line = kRulesLine + 0x2000;
  uint64_t target = 0;
  int target_txn = -1;
  Cycle acq = kNever, err = kNever;
  auto previous = env.monitor;
  env.monitor = [&, previous](const BridgeIn& in, const BridgeOut& out) {
    if (previous) previous(in, out);
    if (!in.rst_n) return;
    if (out.wacq.valid && out.wacq.addr == target && acq == kNever) {
      acq = Log::cycle;
      target_txn = out.wacq.txn;
    }
    for (int k = 0; k < 2; ++k)
      if (in.rsp_valid[k] && in.rsp_op[k] == RSP_ERROR && in.rsp_txn[k] == target_txn && err == kNever)
        err = Log::cycle;
  };
  env.home.acquire_hook = [&](const RequestInfo& r, Decision& d) {
    if (r.line != target) return false;
    d.answer = Answer::ERROR;
    d.latency = 6;
    return true;
  };

  // One failing write; an APB access set up so its access phase falls at
  // acq + offset. Returns the bit read by that access, or the bit after B.
  struct Trial {
    bool ok = false;
    Cycle err_after_acq = 0;
    int read_bit = -1;
    int bit_after = -1;
  };
  auto trial = [&](bool write, long offset) {
    Trial t;
    if (env.read_stream_errors() >> stream & 1) fail("stream %d in the error state before a trial", stream);
    target = line++;
    acq = err = kNever;
    target_txn = -1;
    AxiWrite* w = env.axi.write_lines(id, target * 64, 1);
    if (!env.run_until([&] { return acq != kNever; }, 2000, "the failing write's acquire")) return t;
    ApbOp* op = nullptr;
    if (offset != 0) {
      op = apb_setup_at(env, Cycle(long(acq) + offset - 1), write, reg, mask);
      if (!op) {
        info("offset %ld: the setup cycle had passed", offset);
        return t;
      }
    }
    if (!wait_b(env, w, 4000)) return t;
    if (op && !env.run_until([op] { return op->done; }, 100, "the APB access")) return t;
    env.run(20);
    if (w->bresp != RESP_SLVERR) findings.add("the write whose ClaimUnique got Error answered %s", resp_name(w->bresp));
    t.err_after_acq = err - acq;
    if (op && !write) t.read_bit = (op->rdata & mask) != 0;
    t.bit_after = int(env.read_stream_errors() >> stream & 1);
    // Clear the bit with the reference told, whether or not the bridge still has it
    if (t.bit_after)
      env.clear_stream_errors(1ull << stream);
    else
      env.ref.stream_error_cleared(stream < 32 ? mask : 0, stream < 32 ? 0 : mask);
    t.ok = err != kNever;
    return t;
  };

  // The Error arrives a fixed time after the acquire
  Trial first = trial(false, 0);
  if (!first.ok) return;
  const long err_at = long(first.err_after_acq);
  info("Error answer %ld cycles after the acquire", err_at);

  // Find the retirement: the first access cycle at which the bit reads 1 is the cycle after it
  long retire_at = -1;
  std::string sweep;
  for (long offset = std::max(2l, err_at); offset <= err_at + 48 && !Log::failed; ++offset) {
    Trial t = trial(false, offset);
    if (!t.ok || long(t.err_after_acq) != err_at) {
      fail("offset %ld: the Error answer came %llu cycles after the acquire, not %ld", offset,
           (unsigned long long)t.err_after_acq, err_at);
      return;
    }
    sweep += std::to_string(t.read_bit);
    if (t.bit_after != 1) findings.add("offset %ld: STREAM_ERR clear after the failed write's B", offset);
    if (t.read_bit == 1 && retire_at < 0) retire_at = offset - 1;
    if (t.read_bit == 0 && retire_at >= 0)
      findings.add("STREAM_ERR read 1 at offset %ld and 0 again at offset %ld", retire_at + 1, offset);
    if (retire_at >= 0 && offset > retire_at + 4) break;
  }
  info("STREAM_ERR read from offset %ld on: %s", std::max(2l, err_at), sweep.c_str());
  if (retire_at < 0 || retire_at + 1 == std::max(2l, err_at)) {
    fail("no cycle found at which STREAM_ERR rises after the Error answer (reads %s)", sweep.c_str());
    return;
  }
  info("the failure retires %ld cycles after the acquire, %ld after the Error answer", retire_at, retire_at - err_at);

  // Clears from three cycles before the retirement to three after
  int repeats = int(args.get_int("repeats", 3));
  int same_cycle = 0;
  for (int rep = 0; rep < repeats && !Log::failed; ++rep)
    for (long d = -3; d <= 3 && !Log::failed; ++d) {
      Trial t = trial(true, retire_at + d);
      if (!t.ok) continue;
      if (long(t.err_after_acq) != err_at) {
        findings.add("clear at retirement %+ld: the Error answer moved to %llu cycles after the acquire", d,
                     (unsigned long long)t.err_after_acq);
        continue;
      }
      int want = d <= 0 ? 1 : 0;
      same_cycle += d == 0;
      if (t.bit_after != want)
        findings.add("STREAM_ERR clear taking effect %ld cycle(s) %s the failure's retirement left the bit %d, "
                     "expected %d",
                     d < 0 ? -d : d, d < 0 ? "before" : d == 0 ? "in the cycle of" : "after", t.bit_after, want);
    }
  env.home.acquire_hook = nullptr;
  env.monitor = previous;
  env.finish();
  printf("measure: stream_err_clear_race: retirement %ld cycles after the acquire, %d clears in its cycle\n",
         retire_at, same_cycle);
  findings.report("stream_err_clear_race");
  if (!Log::failed && same_cycle < repeats) fail("only %d clears fell in the retirement cycle", same_cycle);
}

// Write a line back in the cycle after it commits when WINDOW is 0
//
// A lone write on an idle bridge commits the same number of cycles after its
// acquire in every trial. Reads of CNT_WRITEBACKS at every cycle around the
// WriteBack flit give the delay of a counter, and reads of CNT_COMMITS with the
// same delay give the commit cycle. The WriteBack must leave one cycle after
// the commit, and no later than BVALID. With WINDOW 16 it must wait at least 16
// cycles after the commit.

TB_TEST(window_zero_writeback, 1500000) {
  HomeConfig& c = env.home.config;
  c.request_delay = {0, 0};
  c.grant_latency = {20, 20};
  c.data_latency = {24, 24};
  c.wback_latency = {4, 4};
  c.retry_prob = 0.0;
  env.reset(4);
  Findings findings;
  const int id = 0x2c;
  uint64_t line = kRulesLine + 0x3000;
  uint64_t target = ~0ull;
  Cycle acq = kNever, wb = kNever, bvalid = kNever;
  auto previous = env.monitor;
  env.monitor = [&, previous](const BridgeIn& in, const BridgeOut& out) {
    if (previous) previous(in, out);
    if (!in.rst_n) return;
    if (out.wacq.valid && out.wacq.addr == target && acq == kNever) acq = Log::cycle;
    if (out.wrel.valid && out.wrel.op == REL_WRITE_BACK && out.wrel.addr == target && wb == kNever) wb = Log::cycle;
    if (out.bvalid && out.bid == id && acq != kNever && bvalid == kNever) bvalid = Log::cycle;
  };

  struct Trial {
    bool ok = false;
    long wb = 0, bvalid = 0;
    long delta = -1;
  };
  // One write; a counter read whose access phase falls at acq + offset, if offset is not 0
  auto trial = [&](bool partial, uint16_t counter, long offset) {
    Trial t;
    uint32_t base = counter ? env.csr_read(counter) : 0;
    target = line++;
    acq = wb = bvalid = kNever;
    AxiWrite* w = env.axi.write(id, target * 64, 0, 6, BURST_INCR, 0, partial ? STROBE_RANDOM : STROBE_FULL);
    if (!env.run_until([&] { return acq != kNever; }, 2000, "the write's acquire")) return t;
    ApbOp* op = nullptr;
    if (offset) {
      op = apb_setup_at(env, Cycle(long(acq) + offset - 1), false, counter, 0);
      if (!op) return t;
    }
    if (!wait_b(env, w, 4000)) return t;
    if (!env.run_until([&] { return wb != kNever; }, 4000, "the WriteBack")) return t;
    if (op && !env.run_until([op] { return op->done; }, 100, "the counter read")) return t;
    env.run(30);
    if (w->bresp != RESP_OKAY) findings.add("a write answered %s", resp_name(w->bresp));
    t.wb = long(wb - acq);
    t.bvalid = long(bvalid - acq);
    if (op) t.delta = long(op->rdata - base);
    t.ok = true;
    return t;
  };

  // First offset at which the counter reads one more, from the given range
  auto sweep = [&](bool partial, uint16_t counter, const char* name, long wb_at, long from, long to) -> long {
    std::string text;
    long first = -1;
    for (long offset = std::max(2l, from); offset <= to && !Log::failed; ++offset) {
      Trial t = trial(partial, counter, offset);
      if (!t.ok) return -1;
      if (t.wb != wb_at) {
        fail("%s sweep: the WriteBack came %ld cycles after the acquire, not %ld as before", name, t.wb, wb_at);
        return -1;
      }
      text += std::to_string(t.delta);
      if (t.delta == 1 && first < 0) first = offset;
      if (t.delta == 0 && first >= 0) findings.add("%s read one more at offset %ld and not at %ld", name, first, offset);
      if (t.delta > 1) findings.add("%s grew by %ld for one write", name, t.delta);
    }
    info("%s %s from offset %ld: %s", partial ? "partial" : "full", name, std::max(2l, from), text.c_str());
    if (first < 0 || first == std::max(2l, from)) {
      fail("%s: no offset found at which it grows (reads %s)", name, text.c_str());
      return -1;
    }
    return first;
  };

  long measured[2][2] = {{-1, -1}, {-1, -1}};
  for (int kind = 0; kind < 2 && !Log::failed; ++kind) {
    bool partial = kind == 1;
    for (int wi = 0; wi < 2 && !Log::failed; ++wi) {
      uint32_t window = wi == 0 ? 0 : TCB_WINDOW_RESET;
      env.set_window(window);
      Trial t0 = trial(partial, 0, 0);
      Trial t1 = trial(partial, 0, 0);
      if (!t0.ok || !t1.ok) break;
      if (t0.wb != t1.wb) {
        fail("the WriteBack came %ld and then %ld cycles after the acquire", t0.wb, t1.wb);
        break;
      }
      long wb_at = t0.wb;
      // The counters' delay after their event, from the WriteBack flit
      long wb_count = sweep(partial, TCB_CNT_WRITEBACKS, "CNT_WRITEBACKS", wb_at, wb_at - 3, wb_at + 8);
      if (wb_count < 0) break;
      long delay = wb_count - wb_at;
      long commit_count = sweep(partial, TCB_CNT_COMMITS, "CNT_COMMITS", wb_at, wb_at - 40, wb_count + 1);
      if (commit_count < 0) break;
      long commit = commit_count - delay;
      measured[kind][wi] = wb_at - commit;
      info("%s write, WINDOW %u: acquire at 0, commit at %ld, WriteBack at %ld, BVALID at %ld (counter delay %ld)",
           partial ? "partial" : "full", window, commit, wb_at, t0.bvalid, delay);
      if (window == 0) {
        if (wb_at != commit + 1)
          findings.add("%s write, WINDOW 0: WriteBack %ld cycle(s) after the commit, expected 1 (in the cycle after)",
                       partial ? "partial" : "full", wb_at - commit);
        if (wb_at > t0.bvalid)
          findings.add("%s write, WINDOW 0: WriteBack %ld cycles after BVALID, which needs the commit first",
                       partial ? "partial" : "full", wb_at - t0.bvalid);
      } else if (wb_at - commit < long(window)) {
        findings.add("%s write, WINDOW %u: WriteBack only %ld cycle(s) after the commit", partial ? "partial" : "full",
                     window, wb_at - commit);
      }
    }
  }
  env.monitor = previous;
  env.finish();
  printf("measure: window_zero_writeback: WriteBack after commit: full %ld (WINDOW 0), %ld (WINDOW 16); partial %ld "
         "(WINDOW 0), %ld (WINDOW 16)\n",
         measured[0][0], measured[0][1], measured[1][0], measured[1][1]);
  findings.report("window_zero_writeback");
}

// Take ring entries modulo 512, so that a region may wrap past the end of the pool
//
// Stream 63 gets entries 508 to 511 and 0 to 3, and stream 0 entries 4 to 7.
// With the oldest write of each held, exactly as many line ops as the ring has
// entries are allocated, and then traffic goes round the rings many times. A
// second layout gives stream 5 a 256-entry region from entry 400 and every
// other stream one entry. Every value is checked by the reference model and CPU
// loads.

TB_TEST(ring_region_wraps, 2000000) {
  env.axi.reads_built = true;
  env.home.config.cpus = 2;
  env.home.config.retry_prob = 0.0;
  env.reset(4);
  env.set_window(4);
  auto probe = probe_fabric(env);
  Findings findings;
  auto context = [](int base, int size_log2) {
    return (uint32_t(base) & TCB_RING_CTX_BASE_MASK) | (uint32_t(size_log2) << TCB_RING_CTX_SIZE_SHIFT);
  };
  uint64_t line = kRulesLine + 0x4000;

  // Hold the oldest write of a stream and count the line ops that get a tracker
  auto capacity = [&](int id, int entries, const char* what) {
    uint64_t first = line;
    uint64_t lines = uint64_t(entries) + 6;
    line += lines;
    env.home.acquire_hook = [first](const RequestInfo& r, Decision& d) {
      if (r.line != first) return false;
      d.latency = 500;
      return true;
    };
    size_t acq_before = probe->acquires.size();
    uint64_t w_before = env.axi.w_count();
    std::vector<AxiWrite*> writes;
    for (uint64_t k = 0; k < lines; ++k) writes.push_back(env.axi.write_lines(id, (first + k) * 64, 1));
    env.run(300);
    std::set<uint64_t> acquired;
    for (size_t k = acq_before; k < probe->acquires.size(); ++k)
      if (probe->acquires[k].line >= first && probe->acquires[k].line < first + lines)
        acquired.insert(probe->acquires[k].line);
    uint64_t beats = env.axi.w_count() - w_before;
    info("%s: %zu lines acquired and %llu W beats taken with the oldest write held", what, acquired.size(),
         (unsigned long long)beats);
    if (acquired.size() != size_t(entries))
      findings.add("%s: %zu line ops acquired while the oldest was held, expected the ring's %d entries", what,
                   acquired.size(), entries);
    if (beats != uint64_t(entries))
      findings.add("%s: %llu W beats taken while the oldest was held, expected %d", what, (unsigned long long)beats,
                   entries);
    env.wait_axi_idle(20000);
    env.home.acquire_hook = nullptr;
    for (AxiWrite* w : writes)
      if (w->bresp != RESP_OKAY) findings.add("%s: a write answered %s", what, resp_name(w->bresp));
  };

  // Traffic on some IDs over a region of lines, with CPU agents on the lines
  auto traffic = [&](const std::vector<int>& ids, int bursts, const char* what) {
    Traffic t;
    t.ids = ids;
    t.region_line = line;
    t.region_lines = 64;
    t.ns_line = line + 64;
    t.ns_lines = 8;
    t.max_lines = 4;
    line += 80;
    env.home.config.cpu_lines.clear();
    for (int l = 0; l < t.region_lines; ++l) env.home.config.cpu_lines.push_back(t.region_line + uint64_t(l));
    env.home.config.cpu_op_prob = 0.02;
    std::vector<AxiWrite*> writes;
    std::vector<AxiRead*> reads;
    uint64_t ops = 0;
    for (int b = 0; b < bursts; ++b) {
      if (env.rng.chance(0.8)) {
        writes.push_back(random_write(env, t));
        ops += writes.back()->spec.ops.size();
      } else {
        reads.push_back(random_read(env, t));
      }
    }
    env.wait_axi_idle(400000);
    env.home.config.cpu_op_prob = 0.0;
    env.run_until([&] { return env.home.cpus_idle(); }, 50000, "the CPU agents");
    for (AxiWrite* w : writes)
      if (w->bresp != RESP_OKAY) findings.add("%s: a write on ID 0x%02x answered %s", what, w->spec.id, resp_name(w->bresp));
    for (AxiRead* r : reads)
      if (r->failed()) findings.add("%s: a read on ID 0x%02x answered SLVERR", what, r->id);
    // Every line of the region as the reference has it
    for (int l = 0; l < t.region_lines; ++l) {
      uint64_t x = t.region_line + uint64_t(l);
      Line seen = cpu_load(env, l % 2, x);
      Line want = env.ref.value(x);
      if (seen != want)
        findings.add("%s: line 0x%llx reads back wrong:%s", what, (unsigned long long)x, diff_lines(seen, want).c_str());
    }
    info("%s: %zu writes with %llu line ops and %zu reads", what, writes.size(), (unsigned long long)ops, reads.size());
    return ops;
  };

  // Layout 1: stream 63 from entry 508 round to entry 3, stream 0 at entries 4 to 7
  env.csr_write(uint16_t(TCB_RING_CTX(0)), context(4, 2));
  env.csr_write(uint16_t(TCB_RING_CTX(63)), context(508, 3));
  env.run(4);
  expect_csr(env, uint16_t(TCB_RING_CTX(0)), context(4, 2), "RING_CTX(0) of entries 4 to 7");
  expect_csr(env, uint16_t(TCB_RING_CTX(63)), context(508, 3), "RING_CTX(63) from entry 508, wrapping");
  capacity(63, 8, "stream 63, entries 508 to 3");
  capacity(0, 4, "stream 0, entries 4 to 7");
  capacity(191, 8, "stream 63 again");
  uint64_t ops = traffic({63, 127, 191, 255, 0, 64, 1}, int(args.get_int("bursts", 300)), "layout 1");
  if (ops < 3 * 8) findings.add("layout 1: only %llu line ops, too few to go round the ring", (unsigned long long)ops);

  // Layout 2: stream 5 from entry 400 round to entry 143, every other stream one entry from 144
  if (!Log::failed) {
    int next = 144;
    for (int s = 0; s < 64; ++s)
      if (s != 5) env.csr_write(uint16_t(TCB_RING_CTX(s)), context(next++, 0));
    env.csr_write(uint16_t(TCB_RING_CTX(5)), context(400, 8));
    env.run(4);
    expect_csr(env, uint16_t(TCB_RING_CTX(5)), context(400, 8), "RING_CTX(5) from entry 400, wrapping");
    expect_csr(env, uint16_t(TCB_RING_CTX(63)), context(144 + 62, 0), "RING_CTX(63) of one entry");
    capacity(6, 1, "stream 6, one entry");
    uint64_t ops2 = traffic({5, 69, 133, 197, 6}, int(args.get_int("bursts2", 500)), "layout 2");
    if (ops2 < 600) findings.add("layout 2: only %llu line ops, too few to go round twice", (unsigned long long)ops2);
  }
  env.finish();
  findings.report("ring_region_wraps");
}

// Accept an unaligned WRAP burst, its first beat from AWADDR up and later beats aligned
//
// A wrap that starts inside a line gives that line two line ops, and the burst
// is answered OKAY. Each write also strobes the lanes below AWADDR of its first
// beat, with data that differs from the line, and those bytes must keep their
// value. ARs of the same shapes must return OKAY with the data. No burst is
// refused, so the error log stays empty.

TB_TEST(wrap_unaligned, 800000) {
  env.axi.reads_built = true;
  env.home.config.cpus = 2;
  env.home.config.retry_prob = 0.0;
  env.reset(4);
  env.set_window(uint32_t(env.rng.range(0, 16)));
  Findings findings;
  const uint32_t errors_before = env.csr_read(TCB_CNT_ERRORS);
  uint64_t region = kRulesLine + 0x5000;

  // One write, with the strobes below AWADDR set on its first beat; true if sent and answered
  auto wrap_write = [&](int id, uint64_t addr, int len, int size, StrobeMode mode, Expect& want) -> AxiWrite* {
    AxiWrite* w = env.axi.write(id, addr, len, size, BURST_WRAP, 0, mode);
    WriteBeat& b = w->beats[0];
    uint64_t bytes = 1ull << size;
    Mask group = 0;
    for (uint64_t k = 0; k < bytes; ++k) group |= bit(int(((addr & ~(bytes - 1)) + k) & 63));
    Mask below = group & ~AxiMaster::beat_lanes(addr, len, size, BURST_WRAP, 0);
    Line cur = want.at(env, line_of(addr));
    for (int k = 0; k < kLineBytes; ++k)
      if (below & bit(k)) b.data[size_t(k)] = uint8_t(~cur[size_t(k)]);
    b.strb |= below;
    want.apply(env, w);
    return w;
  };

  // The example of the specification: 4 beats of 32 bytes from line offset 0x28 in a 128-byte container
  {
    Expect want;
    uint64_t l0 = region;
    uint32_t commits = env.csr_read(TCB_CNT_COMMITS);
    AxiWrite* w = wrap_write(0x31, l0 * 64 + 0x28, 3, 5, STROBE_FULL, want);
    // Line ops in beat order: line 0 from byte 40, line 1 whole, line 0 bytes 0 to 31
    const std::vector<std::pair<uint64_t, Mask>> ops = {
        {l0, ~0ull << 40}, {l0 + 1, kFullMask}, {l0, 0xffffffffull}};
    bool same = w->spec.ops.size() == ops.size();
    for (size_t k = 0; same && k < ops.size(); ++k)
      same = w->spec.ops[k].line == ops[k].first && w->spec.ops[k].mask == ops[k].second;
    if (!same) fail("the testbench splits the example of the specification differently");
    Line before = env.ref.value(l0);
    if (!wait_b(env, w, 20000)) return;
    if (w->bresp != RESP_OKAY) findings.add("the example WRAP burst answered %s, expected OKAY", resp_name(w->bresp));
    env.run(40);
    uint32_t grew = env.csr_read(TCB_CNT_COMMITS) - commits;
    if (grew != 3) findings.add("the example WRAP burst committed %u line ops, expected 3 (two for its first line)", grew);
    Line seen = cpu_load(env, 0, l0);
    if (!equal_under(seen, before, 0xffull << 32))
      findings.add("bytes 32 to 39 below AWADDR were written:%s", diff_lines(seen, before).c_str());
    check_lines(env, want, "the example", findings);
  }

  // Random shapes: sizes 1 to 6, every WRAP length, unaligned offsets in the container
  int rounds = int(args.get_int("rounds", 120));
  int read_rounds = 0;
  for (int round = 0; round < rounds && !Log::failed; ++round) {
    static const int kLens[] = {1, 3, 7, 15};
    int size = int(env.rng.range(1, 6));
    int len = kLens[env.rng.range(0, 3)];
    uint64_t bytes = 1ull << size;
    uint64_t container = bytes * uint64_t(len + 1);
    uint64_t lower = region * 64 + 0x1000 + uint64_t(round) * 2048;
    lower = (lower + container - 1) / container * container;
    uint64_t offset;
    do offset = env.rng.range(0, container - 1);
    while ((offset & (bytes - 1)) == 0);
    uint64_t addr = lower + offset;
    int id = int(env.rng.range(0, 255));
    Expect want;
    static const StrobeMode kModes[] = {STROBE_FULL, STROBE_RANDOM, STROBE_SPARSE};
    StrobeMode mode = kModes[env.rng.range(0, 2)];
    uint32_t commits = env.csr_read(TCB_CNT_COMMITS);
    AxiWrite* w = wrap_write(id, addr, len, size, mode, want);
    if (!wait_b(env, w, 20000)) break;
    if (w->bresp != RESP_OKAY)
      findings.add("round %d: WRAP at 0x%llx, %d beats of %llu bytes, answered %s, expected OKAY", round,
                   (unsigned long long)addr, len + 1, (unsigned long long)bytes, resp_name(w->bresp));
    env.run(40);
    uint32_t grew = env.csr_read(TCB_CNT_COMMITS) - commits;
    bool empty_op = std::any_of(w->spec.ops.begin(), w->spec.ops.end(), [](const LineOpSpec& op) { return !op.mask; });
    if (!empty_op && grew != w->spec.ops.size())
      findings.add("round %d: WRAP at 0x%llx, %d beats of %llu bytes, committed %u line ops, expected %zu", round,
                   (unsigned long long)addr, len + 1, (unsigned long long)bytes, grew, w->spec.ops.size());

    // The same shape read back, on another ID
    AxiRead* r = env.axi.read(id ^ 0x80, addr, len, size, BURST_WRAP, 0);
    ++read_rounds;
    if (!env.wait_axi_idle(20000)) break;
    if (r->resp.size() != size_t(len + 1))
      findings.add("round %d: unaligned WRAP read returned %zu beats, expected %d", round, r->resp.size(), len + 1);
    if (r->failed())
      findings.add("round %d: unaligned WRAP read at 0x%llx, %d beats of %llu bytes, answered SLVERR", round,
                   (unsigned long long)addr, len + 1, (unsigned long long)bytes);
    for (size_t k = 0; k < r->lines.size(); ++k) {
      uint64_t l = r->spec.ops[k].line;
      if (!equal_under(r->lines[k].data, want.at(env, l), r->lines[k].mask))
        findings.add("round %d: unaligned WRAP read of line 0x%llx returned wrong data:%s", round,
                     (unsigned long long)l, diff_lines(r->lines[k].data, want.at(env, l)).c_str());
    }
    check_lines(env, want, "unaligned WRAP write", findings);
  }
  expect_csr(env, TCB_ERR_TYPE, 0, "no burst logged as refused");
  uint32_t errors = env.csr_read(TCB_CNT_ERRORS) - errors_before;
  if (errors) findings.add("CNT_ERRORS grew by %u with no error", errors);
  env.finish();
  printf("measure: wrap_unaligned: %d unaligned WRAP writes and %d reads\n", rounds + 1, read_rounds);
  findings.report("wrap_unaligned");
}

}  // namespace tb
