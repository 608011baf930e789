// Top-level corner-case tests
#include <algorithm>
#include <cstdarg>
#include <deque>
#include <memory>
#include <string>
#include <unordered_map>

#include "atomics.h"
#include "probes.h"

namespace tb {

namespace {

constexpr uint64_t kAtomicLine = 0x64000000ull >> 6;
constexpr uint64_t kDecoyLine = 0x65000000ull >> 6;
constexpr uint64_t kErrorWriteLine = 0x66000000ull >> 6;
constexpr uint64_t kErrorReadLine = 0x66800000ull >> 6;
constexpr uint64_t kBulkLine = 0x74000000ull >> 6;
constexpr uint64_t kLatencyLine = 0x75000000ull >> 6;
constexpr uint64_t kResetReadLine = 0x67000000ull >> 6;
constexpr uint64_t kAtomicErrorLine = 0x68000000ull >> 6;
constexpr uint64_t kLateLine = 0x69000000ull >> 6;
constexpr uint64_t kLoadRegion = 0x6A000000ull >> 6;
constexpr uint64_t kStaleTimeoutLine = 0x6B000000ull >> 6;
constexpr uint8_t kLatencyClass = uint8_t(TCB_CLASS_LATENCY << kUserClassShift);

bool wait_read(Env& env, AxiRead* r, uint64_t max_cycles) {
  return env.run_until([r] { return r->done; }, max_cycles, "a read response");
}

// Snoops and one line's acquires as seen on the fabric pins
struct SnoopSeen {
  uint64_t line = 0;
  Cycle presented = 0;
  Cycle answered = kNever;
  bool data = false;
};

struct LineWatch {
  uint64_t line = ~0ull;
  std::vector<Cycle> acquires;
  int txn = -1;
  Cycle data = kNever;
  Cycle compack = kNever;
  std::vector<SnoopSeen> snoops;
  std::unordered_map<int, size_t> open;

  void watch(uint64_t l) {
    line = l;
    acquires.clear();
    txn = -1;
    data = kNever;
    compack = kNever;
  }
  const SnoopSeen* presented_at(Cycle c) const {
    for (auto it = snoops.rbegin(); it != snoops.rend(); ++it)
      if (it->presented == c) return &*it;
    return nullptr;
  }
};

std::shared_ptr<LineWatch> watch_line(Env& env) {
  auto watch = std::make_shared<LineWatch>();
  auto previous = env.monitor;
  env.monitor = [watch, previous](const BridgeIn& in, const BridgeOut& out) {
    if (previous) previous(in, out);
    if (!in.rst_n) {
      watch->open.clear();
      return;
    }
    if (out.wacq.valid && out.wacq.addr == watch->line) {
      watch->acquires.push_back(Log::cycle);
      watch->txn = out.wacq.txn;
    }
    if (in.dat_valid && watch->txn >= 0 && in.dat_txn == watch->txn && watch->data == kNever) watch->data = Log::cycle;
    if (out.ack_valid[0] && watch->txn >= 0 && out.ack_txn[0] == watch->txn && watch->compack == kNever)
      watch->compack = Log::cycle;
    if (in.snp_valid) {
      watch->open[in.snp_id] = watch->snoops.size();
      watch->snoops.push_back({in.snp_addr, Log::cycle});
    }
    if (out.snprsp_valid) {
      auto it = watch->open.find(out.snprsp_id);
      if (it != watch->open.end()) {
        SnoopSeen& s = watch->snoops[it->second];
        s.answered = Log::cycle;
        s.data = out.snprsp_op == SNPRSP_DATA;
        watch->open.erase(it);
      }
    }
  };
  return watch;
}

// One aligned atomic of the sweep, with its operand lanes
struct AtomicCase {
  int opcode = ATOP_CAS;
  int bytes = 8;
  int offset = 0;
  Line wdata{};
};

AtomicCase draw_atomic(Rng& rng, const Line& before) {
  static const int kinds[][2] = {{ATOP_CAS, 4}, {ATOP_CAS, 8}, {ATOP_CAS, 16}, {ATOP_ADD, 4}, {ATOP_ADD, 8}};
  AtomicCase c;
  const int* kind = kinds[rng.range(0, 4)];
  c.opcode = kind[0];
  c.bytes = kind[1];
  int window = 1 << atomic_size(c.opcode, c.bytes);
  c.offset = int(rng.range(0, 64 / window - 1)) * window;

  // Compare values mostly match, so the swap changes memory
  uint64_t compare_lo = line_field(before, c.offset, std::min(c.bytes, 8));
  uint64_t compare_hi = c.bytes > 8 ? line_field(before, c.offset + 8, 8) : 0;
  if (c.opcode == ATOP_CAS && rng.chance(0.25)) compare_lo ^= 1;
  c.wdata = atomic_wdata(c.opcode, c.offset, c.bytes, rng.next(), rng.next(), compare_lo, compare_hi);
  return c;
}

}  // namespace

// R3-8: a stream's oldest write is an atomic that holds its line with its
// operand, and a CPU store to the line is swept over the cycles around the
// atomic's commit. Stores to lines committed in the bridge go just ahead of
// it, so their snoops read the write side of the line buffer in the cycles
// the atomic would commit. The home never snoops a line between its grant
// and the CompAck, so every snoop to the atomic's line arrives after the
// atomic has held ownership and data for at least three cycles. By the rule
// that a stream's oldest write commits in the cycle it holds both, such a
// snoop finds it committed and takes the line with data, and the bridge never
// acquires the line a second time before the atomic's R beat. A few rounds
// store with the atomic's AW instead, where the home serves the store first.

TB_TEST(r38_atomic_snoop_commit, 3000000) {
  env.axi.atomics_built = true;
  env.axi.reads_built = true;
  HomeConfig& home = env.home.config;
  home.cpus = 4;
  home.cpu_latency = {1, 2};
  home.ack_delay = {0, 0};
  home.request_delay = {0, 0};
  home.grant_latency = {6, 12};
  home.data_latency = {6, 12};
  for (int cls = 0; cls < CC_COUNT; ++cls) home.credits[cls] = 16;
  env.reset(4);
  env.set_window(4000);
  auto cap = capture_r(env);
  auto watch = watch_line(env);

  const int kAtomicId = 0x10;
  const int kDecoyId = 0x20;
  const int kStoreCpu = 3;
  const uint64_t kDataLatency = 12;
  const int offsets = int(args.get_int("offsets", 16));
  const int first_offset = -4;
  const int trains = 4;
  const int early = 4;
  const int rounds = early + offsets * trains;
  Findings findings;
  int behind_data = 0, earliest_behind_data = 0, answered_data = 0, store_first = 0, atomic_first = 0;
  uint64_t worst_snoop = 0, fastest_snoop = kNever;

  for (int round = 0; round < rounds && !Log::failed; ++round) {
    int sweep = round - early;
    bool store_early = sweep < 0;
    int offset = store_early ? 0 : first_offset + sweep % offsets;
    int decoys = store_early ? 0 : sweep / offsets;
    uint64_t line = kAtomicLine + uint64_t(round);

    // Commit lines of another stream, held in their window
    std::vector<uint64_t> decoy_lines;
    std::vector<AxiWrite*> decoy_writes;
    for (int k = 0; k < decoys; ++k) {
      decoy_lines.push_back(kDecoyLine + uint64_t(round) * 4 + uint64_t(k));
      decoy_writes.push_back(env.axi.write_lines(kDecoyId, decoy_lines.back() * 64, 1));
    }
    for (AxiWrite* w : decoy_writes)
      if (!wait_b(env, w, 20000)) break;
    for (uint64_t d : decoy_lines)
      if (!env.home.bridge_holds(d)) findings.add("round %d: decoy line 0x%llx is not held by the bridge", round,
                                                  (unsigned long long)d);

    // Issue the atomic with a fixed data latency, so its data arrival is known
    env.home.acquire_hook = [line, kDataLatency](const RequestInfo& r, Decision& d) {
      if (r.line != line) return false;
      d.latency = kDataLatency;
      return true;
    };
    watch->watch(line);
    Line before = env.ref.value(line);
    AtomicCase c = draw_atomic(env.rng, before);
    Mask location = atomic_location(c.offset, c.bytes);
    Mask store_mask = location | (env.rng.next() & env.rng.next());
    auto stored = std::make_shared<std::pair<bool, Line>>();
    CpuOp store;
    store.kind = CpuOp::STORE;
    store.line = line;
    store.mask = store_mask;
    store.on_done = [stored](const Line& v) {
      stored->first = true;
      stored->second = v;
    };

    // The first rounds store with the atomic's AW, so the home serves the store first
    size_t r_before = cap->count(kAtomicId);
    Cycle round_start = Log::cycle;
    if (store_early) env.home.cpu_op(kStoreCpu, store);
    AxiWrite* atomic = device_atomic(env, kAtomicId, line * 64 + uint64_t(c.offset), c.opcode, c.bytes, c.wdata);
    if (!env.run_until([&] { return !watch->acquires.empty(); }, 4000, "the atomic's acquire")) break;

    // Start the stores so their snoops leave in the offset's cycle
    Cycle expected_data = watch->acquires.front() + kDataLatency + 1;
    if (!store_early) {
      Cycle start = Cycle(int64_t(expected_data) + offset);
      if (start > Log::cycle) env.run(start - Log::cycle);
      for (int k = 0; k < decoys; ++k) {
        CpuOp op;
        op.kind = CpuOp::STORE;
        op.line = decoy_lines[k];
        op.mask = 0xffull << (8 * env.rng.range(0, 7));
        env.home.cpu_op(k, op);
      }
      env.home.cpu_op(kStoreCpu, store);
    }

    if (!wait_b(env, atomic, 20000)) break;
    if (!env.run_until([&] { return cap->count(kAtomicId) > r_before; }, 20000, "the atomic's R beat")) break;
    if (!env.run_until([&] { return stored->first && env.home.cpus_idle(); }, 20000, "the CPU stores")) break;
    const RBeat* beat = cap->nth(kAtomicId, r_before);
    size_t acquires = std::count_if(watch->acquires.begin(), watch->acquires.end(),
                                    [beat](Cycle at) { return at <= beat->cycle; });
    Cycle round_end = Log::cycle;
    Line seen = cpu_load(env, 0, line);

    // The store's snoop, and what went just ahead of it
    const SnoopSeen* snoop = nullptr;
    for (const SnoopSeen& s : watch->snoops)
      if (s.line == line && s.presented >= round_start && s.presented < round_end) {
        snoop = &s;
        break;
      }
    bool after_data = false;
    if (snoop) {
      const SnoopSeen* ahead = watch->presented_at(snoop->presented - 1);
      after_data = ahead && ahead->data;
      behind_data += after_data;
      earliest_behind_data += after_data && watch->compack != kNever && snoop->presented == watch->compack + 1;
      answered_data += snoop->data;
    }
    for (const SnoopSeen& s : watch->snoops)
      if (s.presented >= round_start && s.answered != kNever) {
        worst_snoop = std::max(worst_snoop, s.answered - s.presented);
        fastest_snoop = std::min(fastest_snoop, s.answered - s.presented);
      }
    long snoop_from_data = snoop && watch->data != kNever ? long(snoop->presented) - long(watch->data) : 0;
    char when[96];
    if (store_early)
      snprintf(when, sizeof when, "store with the atomic's AW");
    else
      snprintf(when, sizeof when, "stores at %+d cycles from the predicted data arrival behind %d decoy store(s)",
               offset, decoys);
    char answer[96] = "no snoop of the line";
    if (snoop)
      snprintf(answer, sizeof answer, "snoop at %+ld, %s%s", snoop_from_data, snoop->data ? "SnpRespData" : "SnpRespI",
               after_data ? ", right behind a data snoop" : "");
    info("round %d: %s of %d bytes, %s; data at %+ld, CompAck %ld cycles later, %s, %zu acquire(s)", round,
         atomic_name(c.opcode), c.bytes, when, long(watch->data) - long(expected_data),
         long(watch->compack) - long(watch->data), answer, acquires);

    // Every snoop answered within the bound
    for (const SnoopSeen& s : watch->snoops) {
      if (s.presented < round_start) continue;
      if (s.answered == kNever)
        findings.add("round %d: snoop of line 0x%llx presented at cycle %llu never answered", round,
                     (unsigned long long)s.line, (unsigned long long)s.presented);
      else if (s.answered - s.presented > 8)
        findings.add("round %d: snoop of line 0x%llx answered %llu cycles after it was presented, bound 8", round,
                     (unsigned long long)s.line, (unsigned long long)(s.answered - s.presented));
    }

    // The oldest atomic never gives its line up once it holds it with its operand
    if (acquires != 1)
      findings.add("round %d: %zu acquires of line 0x%llx before the atomic's R beat; the store's snoop was presented "
                   "%ld cycles after the atomic's data%s and answered %s",
                   round, acquires, (unsigned long long)line, snoop_from_data,
                   after_data ? ", right behind a data snoop" : "",
                   snoop ? (snoop->data ? "SnpRespData" : "SnpRespI") : "never");

    // Old value and final line in the order the home served them
    if (beat->resp != RESP_OKAY || atomic->bresp != RESP_OKAY) {
      findings.add("round %d: the atomic was answered RRESP %d, BRESP %d", round, beat->resp, atomic->bresp);
      continue;
    }
    Line after_store = merge(before, stored->second, store_mask);
    bool held_first = snoop != nullptr;
    Line want_old = held_first ? before : after_store;
    Line want_line = held_first ? merge(atomic_apply(c.opcode, c.offset, c.bytes, c.wdata, before), stored->second,
                                        store_mask)
                                : atomic_apply(c.opcode, c.offset, c.bytes, c.wdata, after_store);
    (held_first ? atomic_first : store_first) += 1;
    Line got_old = merge(Line{}, beat->data, location);
    Line want_old_lanes = merge(Line{}, want_old, location);
    if (got_old != want_old_lanes)
      findings.add("round %d: old value on R fits the %s order, expected %s first:%s", round,
                   got_old == merge(Line{}, held_first ? after_store : before, location) ? "other" : "neither",
                   held_first ? "atomic" : "store", diff_lines(got_old, want_old_lanes).c_str());
    if (seen != want_line)
      findings.add("round %d: line afterwards is wrong for %s first:%s", round, held_first ? "atomic" : "store",
                   diff_lines(seen, want_line).c_str());
  }
  env.home.acquire_hook = nullptr;
  env.wait_axi_idle(100000);
  env.finish();
  printf("measure: r38_atomic_snoop_commit: %d rounds, store snoop right behind a data snoop in %d (%d of them in "
         "the cycle after the CompAck), answered with data in %d, expected order atomic first in %d and store first "
         "in %d, snoop answers %llu to %llu cycles (bound 8)\n",
         rounds, behind_data, earliest_behind_data, answered_data, atomic_first, store_first,
         (unsigned long long)fastest_snoop, (unsigned long long)worst_snoop);
  findings.report("r38_atomic_snoop_commit");

  // Require a store snoop behind a data snoop at the earliest cycle the home may send it
  if (!Log::failed && earliest_behind_data == 0)
    fail("no round put the store's snoop right behind a data snoop in the cycle after the CompAck, so the commit race "
         "was not reached");
}

// A write and a read that fail in the same cycle both count in CNT_ERRORS,
// and the error log holds exactly one of them. The interface document lets
// the write tracker win the log when both reports fall in one cycle, but does
// not tie the report cycle to the fabric port, so either one is accepted in
// the log. The two failures are swept from 4 cycles apart to 3 cycles apart
// the other way, so that one of the offsets lands both reports in one cycle.

TB_TEST(errors_same_cycle, 1500000) {
  env.axi.reads_built = true;
  env.home.config.cpus = 1;
  env.home.config.request_delay = {0, 0};
  env.home.config.retry_prob = 0.0;
  for (int cls = 0; cls < CC_COUNT; ++cls) env.home.config.credits[cls] = 16;
  env.reset(4);
  env.ref.faults_expected = true;
  env.set_window(4);

  struct Kind {
    const char* name;
    Answer write;
    Answer read;
  };
  const Kind kinds[] = {
      {"Error responses on rsp0 and rsp1", Answer::ERROR, Answer::ERROR},
      {"write Error response, read error data", Answer::ERROR, Answer::ERROR_DATA},
      {"write error data, read Error response", Answer::ERROR_DATA, Answer::ERROR},
  };
  auto type_of = [](Answer a) { return a == Answer::ERROR_DATA ? TCB_ERR_DATA : TCB_ERR_FABRIC; };
  const int kWriteId = 0x05;
  const int kReadId = 0x27;
  const int write_stream = env.ref.stream_of(kWriteId);
  const int read_stream = env.ref.stream_of(kReadId);
  const uint64_t kBase = 5;

  // Acquires of the two lines and the cycle of each failure at the port
  uint64_t write_line = 0, read_line = 0;
  int write_txn = -1, read_txn = -1;
  Cycle write_error = kNever, read_error = kNever;
  env.monitor = [&](const BridgeIn& in, const BridgeOut& out) {
    if (!in.rst_n) return;
    if (out.wacq.valid && out.wacq.addr == write_line) write_txn = out.wacq.txn;
    if (out.racq.valid && out.racq.addr == read_line) read_txn = out.racq.txn;
    auto failed = [&](int txn) {
      if (txn == write_txn && write_txn >= 0 && write_error == kNever) write_error = Log::cycle;
      if (txn == read_txn && read_txn >= 0 && read_error == kNever) read_error = Log::cycle;
    };
    for (int k = 0; k < 2; ++k)
      if (in.rsp_valid[k] && in.rsp_op[k] == RSP_ERROR) failed(in.rsp_txn[k]);
    if (in.dat_valid && in.dat_status) failed(in.dat_txn);
  };

  // Hold the request channel until both acquires are out, so the home takes them together
  env.home.hold_request = [&](const RequestInfo& r, bool release) {
    if (release || (r.line != write_line && r.line != read_line)) return false;
    return write_txn < 0 || read_txn < 0;
  };

  Findings findings;
  int case_index = 0, logged_write = 0, logged_read = 0;
  for (const Kind& kind : kinds) {
    for (int skew = -4; skew <= 3 && !Log::failed; ++skew, ++case_index) {
      write_line = kErrorWriteLine + uint64_t(case_index);
      read_line = kErrorReadLine + uint64_t(case_index);
      write_txn = read_txn = -1;
      write_error = read_error = kNever;
      Answer write_answer = kind.write, read_answer = kind.read;
      uint64_t wl = write_line, rl = read_line;
      env.home.acquire_hook = [=](const RequestInfo& r, Decision& d) {
        if (r.line == wl) {
          d.answer = write_answer;
          d.latency = kBase;
        } else if (r.line == rl) {
          d.answer = read_answer;
          d.latency = uint64_t(int64_t(kBase) + skew);
        } else {
          return false;
        }
        return true;
      };
      uint32_t errors_before = env.csr_read(TCB_CNT_ERRORS);

      // Error data needs a ReadUnique, so that write is partial
      AxiWrite* w = kind.write == Answer::ERROR_DATA
                        ? env.axi.write(kWriteId, write_line * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM)
                        : env.axi.write_lines(kWriteId, write_line * 64, 1);
      if (kind.write == Answer::ERROR_DATA && w->spec.ops[0].mask == kFullMask) {
        fail("%s, skew %+d: the partial write drew a full mask", kind.name, skew);
        break;
      }
      AxiRead* r = env.axi.read_lines(kReadId, read_line * 64, 1);
      if (!wait_b(env, w, 20000) || !wait_read(env, r, 20000)) break;

      long apart = write_error != kNever && read_error != kNever ? long(read_error) - long(write_error) : -999;
      if (apart != skew) {
        fail("%s, skew %+d: the failures reached the port %ld cycles apart, the stimulus is broken", kind.name, skew,
             apart);
        break;
      }
      if (w->bresp != RESP_SLVERR)
        findings.add("%s, skew %+d: the write was answered BRESP %d", kind.name, skew, w->bresp);
      if (!r->failed()) findings.add("%s, skew %+d: the read was answered OKAY", kind.name, skew);

      // Both reports counted, and the log holds exactly one of them
      uint32_t counted = env.csr_read(TCB_CNT_ERRORS) - errors_before;
      uint32_t type = env.csr_read(TCB_ERR_TYPE);
      uint32_t stream = env.csr_read(TCB_ERR_STREAM);
      uint32_t id = env.csr_read(TCB_ERR_ID);
      uint64_t addr = env.csr_read(TCB_ERR_ADDR_LO) | (uint64_t(env.csr_read(TCB_ERR_ADDR_HI)) << 32);
      bool is_write = type == (TCB_ERR_VALID | type_of(kind.write)) && stream == uint32_t(write_stream) &&
                      id == uint32_t(kWriteId) && addr == write_line * 64;
      bool is_read = type == (TCB_ERR_VALID | type_of(kind.read)) && stream == uint32_t(read_stream) &&
                     id == uint32_t(kReadId) && addr == read_line * 64;
      logged_write += is_write;
      logged_read += is_read;
      info("%s, read failure %+d cycles from the write's: CNT_ERRORS +%u, log holds the %s", kind.name, skew, counted,
           is_write ? "write" : is_read ? "read" : "neither");
      if (counted != 2)
        findings.add("%s, read failure %+d cycles from the write's: CNT_ERRORS counted %u, expected 2", kind.name, skew,
                     counted);
      if (!is_write && !is_read)
        findings.add("%s, skew %+d: the log (type 0x%08x, stream %u, ID 0x%02x, address 0x%llx) matches neither the "
                     "write nor the read",
                     kind.name, skew, type, stream, id, (unsigned long long)addr);

      // Check that only the write's stream is in the error state, then clear it and the log
      uint64_t stream_errors = env.read_stream_errors();
      if (stream_errors != (1ull << write_stream))
        findings.add("%s, skew %+d: STREAM_ERR reads 0x%016llx, expected stream %d only", kind.name, skew,
                     (unsigned long long)stream_errors, write_stream);
      env.csr_write(TCB_ERR_TYPE, TCB_ERR_VALID);
      env.clear_stream_errors(stream_errors | (1ull << write_stream));
    }
    if (Log::failed) break;
  }
  env.home.acquire_hook = nullptr;
  env.home.hold_request = nullptr;
  env.monitor = nullptr;
  env.finish();
  printf("measure: errors_same_cycle: %d cases, log held the write in %d and the read in %d\n", case_index,
         logged_write, logged_read);
  findings.report("errors_same_cycle");
}

// Latency-class writes while bulk classes saturate the port and the home
// withholds acquire credits in long stretches, so the bulk side of the
// acquire path stays full. No latency bound is stated under request
// backpressure, so the test checks the acquire order at the request port.
// A latency acquire goes before every bulk acquire, so no bulk acquire may
// leave while a latency write has waited more than kLatencyAllowance cycles
// since its last W beat, and none whose write completed after the latency
// write's may leave ahead of it. Waits are also counted over only the cycles
// in which the bridge held a free acquire credit, and reported.

TB_TEST(qos_latency_bulk_backpressure, 4000000) {
  HomeConfig& home = env.home.config;
  home.grant_latency = {80, 80};
  home.data_latency = {100, 100};
  home.wback_latency = {10, 20};
  home.credit_latency = {1, 4};
  home.request_delay = {0, 0};
  home.ack_delay = {0, 0};
  home.retry_prob = 0.0;
  for (int cls = 0; cls < CC_COUNT; ++cls) home.credits[cls] = 16;
  env.reset(4);
  const std::vector<int> latency_ids = {48, 49};
  program_slots(env, latency_ids);
  const int writes_per_id = int(args.get_int("writes", 24));
  const uint32_t reserve = env.csr_read(TCB_CREDIT_RESERVE);

  // A latency acquire is picked at most 9 + 3 cycles after its request and
  // leaves 2 cycles later. The rest covers the line report after the last W beat.
  const uint64_t kLatencyAllowance = 24;

  struct Tracked {
    AxiWrite* write = nullptr;
    bool latency = false;
    Cycle sent = kNever;
    uint64_t credit_wait = 0;
    uint64_t commit_credit_wait = 0;
    bool during_stall = false;
  };
  std::vector<Tracked> tracked;
  std::unordered_map<uint64_t, size_t> by_line;
  std::vector<size_t> latency_open;
  bool stalled = false;
  int free_credits = 0;
  uint64_t rule_violations = 0, overtakes = 0, bulk_sent = 0, stall_cycles = 0;
  Findings findings;

  env.monitor = [&](const BridgeIn& in, const BridgeOut& out) {
    if (!in.rst_n) return;
    stall_cycles += stalled;

    // Latency waits, counting only cycles that began with a free acquire credit
    for (size_t index : latency_open) {
      Tracked& t = tracked[index];
      Cycle last_w = t.write->last_w_cycle;
      if (last_w == kNever || Log::cycle <= last_w) continue;
      if (t.sent == kNever && free_credits > 0) ++t.credit_wait;
      if (!t.write->answered && free_credits > 0) ++t.commit_credit_wait;
    }

    if (out.wacq.valid) {
      auto it = by_line.find(out.wacq.addr);
      if (it != by_line.end() && tracked[it->second].sent == kNever) {
        Tracked& sent = tracked[it->second];
        sent.sent = Log::cycle;
        if (!sent.latency) {
          ++bulk_sent;
          Cycle bulk_w = sent.write->last_w_cycle;
          for (size_t index : latency_open) {
            const Tracked& t = tracked[index];
            Cycle last_w = t.write->last_w_cycle;
            if (t.sent != kNever || last_w == kNever) continue;
            uint64_t waited = Log::cycle - last_w;
            bool late = waited > kLatencyAllowance;
            bool younger = bulk_w != kNever && bulk_w > last_w + 2;
            rule_violations += late;
            overtakes += younger;
            if ((late || younger) && findings.lines.size() < 20)
              findings.add("cycle %llu: bulk acquire of line 0x%llx (last W beat at %llu) sent while the latency write "
                           "of ID 0x%02x to line 0x%llx has waited %llu cycles since its last W beat (%llu with a "
                           "free credit), bridge holds %d free acquire credits",
                           (unsigned long long)Log::cycle, (unsigned long long)out.wacq.addr,
                           (unsigned long long)bulk_w, t.write->spec.id,
                           (unsigned long long)line_of(t.write->spec.addr), (unsigned long long)waited,
                           (unsigned long long)t.credit_wait, free_credits);
          }
        }
      }
    }
    free_credits = env.home.credits_held(CC_ACQ);
  };

  // Single-line bulk writes of classes 0 to 2 on fresh lines, kept waiting at AW
  std::deque<AxiWrite*> bulk_waiting;
  uint64_t bulk_next = kBulkLine;
  bool bulk_running = true;
  auto top_up = [&] {
    while (!bulk_waiting.empty() && bulk_waiting.front()->aw_done) bulk_waiting.pop_front();
    while (bulk_running && bulk_waiting.size() < 24) {
      int id = int(env.rng.range(0, 19));
      uint8_t user = uint8_t(env.rng.range(0, 2) << kUserClassShift);
      StrobeMode mode = env.rng.chance(0.6) ? STROBE_RANDOM : STROBE_FULL;
      AxiWrite* w = env.axi.write(id, bulk_next * 64, 0, 6, BURST_INCR, user, mode);
      by_line[bulk_next++] = tracked.size();
      tracked.push_back({w, false});
      bulk_waiting.push_back(w);
    }
  };

  struct Stream {
    int id;
    size_t open = ~size_t(0);
    Cycle next = 0;
    int issued = 0;
  };
  std::vector<Stream> streams;
  for (int id : latency_ids) streams.push_back({id, ~size_t(0), Log::cycle + env.rng.range(200, 400), 0});
  uint64_t latency_next = kLatencyLine;
  Cycle phase_end = Log::cycle + 300;
  Cycle start = Log::cycle;
  int finished = 0;

  while (!Log::failed) {
    top_up();

    // Withhold acquire credits in long stretches
    if (Log::cycle >= phase_end) {
      stalled = !stalled;
      phase_end = Log::cycle + (stalled ? env.rng.range(150, 400) : env.rng.range(30, 120));
      env.home.stall_credits(CC_ACQ, stalled ? phase_end : 0);
    }

    // Issue each stream's next latency write after the previous one's B
    bool done = true;
    for (Stream& s : streams) {
      if (s.open != ~size_t(0) && tracked[s.open].write->answered) {
        latency_open.erase(std::find(latency_open.begin(), latency_open.end(), s.open));
        s.open = ~size_t(0);
        s.next = Log::cycle + env.rng.range(20, 160);
        ++finished;
      }
      if (s.open == ~size_t(0) && s.issued < writes_per_id && Log::cycle >= s.next) {
        AxiWrite* w = env.axi.write_lines(s.id, latency_next * 64, 1, kLatencyClass);
        by_line[latency_next++] = tracked.size();
        s.open = tracked.size();
        tracked.push_back({w, true});
        latency_open.push_back(s.open);
        ++s.issued;
      }
      if (s.open != ~size_t(0) || s.issued < writes_per_id) done = false;
    }
    for (size_t index : latency_open) {
      Tracked& t = tracked[index];
      if (t.write->last_w_cycle == Log::cycle - 1 && stalled && free_credits <= int(reserve)) t.during_stall = true;
    }
    if (done) break;
    if (Log::cycle - start > 600000) {
      fail("the latency writes did not finish in 600000 cycles");
      break;
    }
    env.step();
  }
  bulk_running = false;
  env.home.stall_credits(CC_ACQ, 0);
  env.wait_axi_idle(200000);
  env.monitor = nullptr;

  // Figures over the latency writes
  uint64_t worst_acquire = 0, worst_credit_wait = 0, worst_commit = 0, worst_commit_credit = 0;
  int stalled_writes = 0, measured = 0;
  for (const Tracked& t : tracked) {
    if (!t.latency) continue;
    ++measured;
    stalled_writes += t.during_stall;
    if (t.write->bresp != RESP_OKAY) findings.add("latency write of ID 0x%02x answered SLVERR", t.write->spec.id);
    if (t.sent == kNever) {
      findings.add("latency write of ID 0x%02x to line 0x%llx sent no acquire", t.write->spec.id,
                   (unsigned long long)line_of(t.write->spec.addr));
      continue;
    }
    worst_acquire = std::max<uint64_t>(worst_acquire, t.sent - t.write->last_w_cycle);
    worst_credit_wait = std::max(worst_credit_wait, t.credit_wait);
    worst_commit = std::max<uint64_t>(worst_commit, t.write->b_cycle - t.write->last_w_cycle);
    worst_commit_credit = std::max(worst_commit_credit, t.commit_credit_wait);
  }
  printf("measure: qos_latency_bulk_backpressure: %d latency writes (%d with their last W beat in a credit stall), "
         "%llu bulk acquires; last W beat to acquire max %llu cycles (%llu counting only cycles with a free acquire "
         "credit), to B max %llu cycles (%llu with a free credit); acquire credits withheld %.0f%% of cycles; %llu "
         "bulk acquires sent past a latency write waiting over %llu cycles, %llu ahead of an older latency write\n",
         measured, stalled_writes, (unsigned long long)bulk_sent, (unsigned long long)worst_acquire,
         (unsigned long long)worst_credit_wait, (unsigned long long)worst_commit,
         (unsigned long long)worst_commit_credit,
         100.0 * double(stall_cycles) / double(std::max<uint64_t>(1, Log::cycle - start)),
         (unsigned long long)rule_violations, (unsigned long long)kLatencyAllowance, (unsigned long long)overtakes);
  fflush(stdout);
  env.finish();
  findings.report("qos_latency_bulk_backpressure");
  if (!Log::failed && stalled_writes < measured / 4)
    fail("only %d of %d latency writes arrived while acquire credits were withheld, the stimulus missed the case",
         stalled_writes, measured);
}

// Reset with every read tracker holding an outstanding ReadShared, then the
// same lines again with writes, reads and CPU traffic

TB_TEST(reset_all_reads_busy, 800000) {
  env.axi.reads_built = true;
  env.reset(4);
  const int trackers = env.dut.num_rt();
  env.home.config.junk_credits_in_reset = true;

  // Withhold every answer, so each read tracker keeps its acquire
  env.home.acquire_hook = [](const RequestInfo&, Decision& d) {
    d.latency = 1000000;
    return true;
  };
  env.set_timeout(0);

  // Latency-class lines first, so that class reservations cannot keep a tracker free
  env.axi.read_lines(40, kResetReadLine * 64, 4, uint8_t(TCB_CLASS_LATENCY << kUserClassShift));
  for (int b = 0; b < 32; ++b) env.axi.read_lines(b, (kResetReadLine + 8 + 8 * uint64_t(b)) * 64, 8);
  if (!env.run_until([&] { return env.home.stats.acquires >= uint64_t(trackers); }, 50000,
                     "every read tracker to acquire"))
    return;
  env.run(200);
  info("%llu read acquires outstanding, %llu AR accepted, resetting", (unsigned long long)env.home.stats.acquires,
       (unsigned long long)env.axi.ar_count());
  expect(env.home.stats.acquires == uint64_t(trackers), "one acquire per read tracker");
  expect((env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE) == 0, "STATUS.IDLE low while busy");

  env.home.acquire_hook = nullptr;
  env.reset(7);

  // The bridge comes back empty with reset values
  expect(env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE, "STATUS.IDLE after reset");
  expect_csr(env, TCB_TIMEOUT, TCB_TIMEOUT_RESET, "TIMEOUT back to its reset value");
  expect_csr(env, TCB_CNT_ERRORS, 0, "CNT_ERRORS back to zero");

  // Same lines again, with CPU traffic on them
  env.home.config.junk_credits_in_reset = false;
  env.home.config.cpus = 2;
  env.home.config.cpu_op_prob = 0.02;
  env.home.config.cpu_lines.clear();
  Traffic t;
  t.ids = {0, 1, 2, 3, 40, 41};
  t.region_line = kResetReadLine;
  t.region_lines = 264;
  t.nosnoop = 0.0;
  for (int l = 0; l < t.region_lines; ++l) env.home.config.cpu_lines.push_back(t.region_line + uint64_t(l));
  for (int b = 0; b < 300; ++b) {
    random_read(env, t);
    if (b % 2) random_write(env, t);
  }
  env.wait_axi_idle(400000);
  env.finish();
}

// Failed atomics: an Error response, error data and a timeout each answer
// SLVERR on B and on R with zero data, leave the line unchanged, put the stream
// in the error state and are logged. A younger atomic of that stream then
// fails the same way and is neither logged nor counted.

TB_TEST(atomic_errors, 800000) {
  env.axi.atomics_built = true;
  env.axi.reads_built = true;
  env.home.config.cpus = 2;
  env.reset(4);
  env.ref.faults_expected = true;
  const uint32_t kTimeout = 200;
  env.set_timeout(kTimeout);
  env.set_window(4);
  auto cap = capture_r(env);

  struct Case {
    const char* name;
    Answer answer;
    uint32_t type;
  };
  const Case cases[] = {
      {"Error response", Answer::ERROR, TCB_ERR_FABRIC},
      {"error data", Answer::ERROR_DATA, TCB_ERR_DATA},
      {"timeout", Answer::LATE, TCB_ERR_TIMEOUT},
  };
  auto check_failed = [&](const char* what, AxiWrite* w, int id, size_t r_index) {
    const RBeat* beat = cap->nth(id, r_index);
    bool zero = beat && std::all_of(beat->data.begin(), beat->data.end(), [](uint8_t b) { return b == 0; });
    if (w->bresp != RESP_SLVERR) fail("%s: BRESP %d, expected SLVERR", what, w->bresp);
    if (!beat || beat->resp != RESP_SLVERR || !beat->last || !zero)
      fail("%s: R beat is not SLVERR with RLAST and zero data", what);
  };

  int index = 0;
  for (const Case& c : cases) {
    if (Log::failed) break;
    int id = 0x18 + index;
    int stream = env.ref.stream_of(id);
    uint64_t line = kAtomicErrorLine + 4 * uint64_t(index);
    ++index;
    bool injected = false;
    Cycle decided = kNever;
    const uint64_t late_delay = 3 * kTimeout + 150;
    env.home.acquire_hook = [&, line, c](const RequestInfo& r, Decision& d) {
      if (r.line != line || injected) return false;
      injected = true;
      decided = Log::cycle;
      d.answer = c.answer;
      d.late_delay = late_delay;
      d.late_answer = Answer::NORMAL;
      return true;
    };

    // The atomic fails, with no memory effect
    Line before = env.ref.value(line);
    Line before_next = env.ref.value(line + 1);
    AtomicCase a = draw_atomic(env.rng, before);
    uint32_t errors_before = env.csr_read(TCB_CNT_ERRORS);
    size_t r_before = cap->count(id);
    AxiWrite* first = device_atomic(env, id, line * 64 + uint64_t(a.offset), a.opcode, a.bytes, a.wdata);
    if (!wait_b(env, first, 20000)) break;
    if (!env.run_until([&] { return cap->count(id) > r_before; }, 20000, "the failed atomic's R beat")) break;
    char what[96];
    snprintf(what, sizeof what, "atomic failed by %s", c.name);
    check_failed(what, first, id, r_before);
    expect_csr(env, TCB_ERR_TYPE, TCB_ERR_VALID | c.type, what);
    expect_csr(env, TCB_ERR_STREAM, uint32_t(stream), what);
    expect_csr(env, TCB_ERR_ID, uint32_t(id), what);
    expect_csr(env, TCB_ERR_ADDR_LO, uint32_t(line * 64), what);
    expect_csr(env, TCB_CNT_ERRORS, errors_before + 1, what);
    if (!(env.read_stream_errors() & (1ull << stream))) fail("%s: the stream is not in the error state", what);

    // A younger atomic of the stream fails without a log entry
    AtomicCase b = draw_atomic(env.rng, before_next);
    AxiWrite* second = device_atomic(env, id, (line + 1) * 64 + uint64_t(b.offset), b.opcode, b.bytes, b.wdata);
    if (!wait_b(env, second, 20000)) break;
    if (!env.run_until([&] { return cap->count(id) > r_before + 1; }, 20000, "the younger atomic's R beat")) break;
    snprintf(what, sizeof what, "younger atomic behind one failed by %s", c.name);
    check_failed(what, second, id, r_before + 1);
    expect_csr(env, TCB_CNT_ERRORS, errors_before + 1, what);
    expect_csr(env, TCB_ERR_ADDR_LO, uint32_t(line * 64), what);

    // The late answer ends the quarantine, then neither line has changed
    if (c.answer == Answer::LATE &&
        !env.run_until([&] { return decided != kNever && Log::cycle > decided + late_delay + 20 && env.home.quiet(); },
                       late_delay + 4000, "the late answer"))
      break;
    Line seen = cpu_load(env, 0, line);
    if (seen != before) fail("%s: the line changed:%s", c.name, diff_lines(seen, before).c_str());
    seen = cpu_load(env, 1, line + 1);
    if (seen != before_next)
      fail("%s: the younger atomic's line changed:%s", c.name, diff_lines(seen, before_next).c_str());
    info("%s: both atomics answered SLVERR on B and R with zero data, one error logged", c.name);
    env.csr_write(TCB_ERR_TYPE, TCB_ERR_VALID);
    env.clear_stream_errors(1ull << stream);
    env.home.acquire_hook = nullptr;
  }
  env.home.acquire_hook = nullptr;
  env.finish();
}

// Reset in the middle of atomics, writes and reads to a few lines that CPU
// agents load and store, three times

TB_TEST(reset_atomics_mid_traffic, 2000000) {
  env.axi.atomics_built = true;
  env.axi.reads_built = true;
  randomize_fabric(env, false);
  randomize_axi(env);
  env.reset(4);
  env.home.config.junk_credits_in_reset = true;
  std::vector<uint64_t> lines;
  for (int l = 0; l < 16; ++l) lines.push_back(kAtomicLine + 0x1000 + uint64_t(l));
  int busy_resets = 0;

  for (int round = 0; round < 4 && !Log::failed; ++round) {
    env.home.config.cpus = 3;
    env.home.config.cpu_op_prob = 0.03;
    env.home.config.cpu_lines = lines;
    env.set_window(uint32_t(env.rng.range(0, 30)));
    int atomics = 0;
    for (int k = 0; k < 120; ++k) {
      int id = int(env.rng.range(0, 7));
      uint64_t line = env.rng.pick(lines);
      if (env.rng.chance(0.5)) {
        AtomicCase c = draw_atomic(env.rng, env.ref.value(line));
        device_atomic(env, id, line * 64 + uint64_t(c.offset), c.opcode, c.bytes, c.wdata);
        ++atomics;
      } else if (env.rng.chance(0.7)) {
        env.axi.write(id, line * 64, 0, 6, BURST_INCR, 0, env.rng.chance(0.5) ? STROBE_RANDOM : STROBE_FULL);
      } else {
        env.axi.read_lines(id, line * 64, 1);
      }
    }
    if (round == 3) break;
    env.run(env.rng.range(20, 400));
    int cycles = int(env.rng.range(1, 20));
    busy_resets += env.axi.outstanding_writes() > 0;
    info("round %d: reset for %d cycles with %zu writes and %zu reads outstanding, %d atomics issued", round, cycles,
         env.axi.outstanding_writes(), env.axi.outstanding_reads(), atomics);
    env.reset(cycles);
  }
  env.wait_axi_idle(400000);
  env.finish();
  if (!Log::failed && busy_resets == 0) fail("no reset came while writes were outstanding");
}

// R3-8 with an atomic that holds its line and operand while an older write of
// its stream waits for its Grant. The CPU store, behind stores to lines
// committed in the bridge, is swept around that Grant. A snoop decides in its
// third stage, 3 cycles after it is presented. One that decides at or after
// the older write's B meets an oldest atomic that holds ownership and data,
// so it must be answered with data and the line never acquired again. An
// earlier snoop may take the line, and the atomic then executes on the
// store's data.

TB_TEST(r38_atomic_becomes_oldest, 3000000) {
  env.axi.atomics_built = true;
  env.axi.reads_built = true;
  HomeConfig& home = env.home.config;
  home.cpus = 4;
  home.cpu_latency = {1, 2};
  home.ack_delay = {0, 0};
  home.request_delay = {0, 0};
  for (int cls = 0; cls < CC_COUNT; ++cls) home.credits[cls] = 16;
  env.reset(4);
  env.set_window(4000);
  auto cap = capture_r(env);
  auto watch = watch_line(env);

  // Acquire and Grant of the older write, seen at the fabric pins
  uint64_t older_line = ~0ull;
  int older_txn = -1;
  Cycle older_sent = kNever, older_grant = kNever;
  auto previous = env.monitor;
  env.monitor = [&, previous](const BridgeIn& in, const BridgeOut& out) {
    previous(in, out);
    if (!in.rst_n) return;
    if (out.wacq.valid && out.wacq.addr == older_line) {
      older_txn = out.wacq.txn;
      older_sent = Log::cycle;
    }
    for (int k = 0; k < 2; ++k)
      if (in.rsp_valid[k] && in.rsp_op[k] == RSP_GRANT && in.rsp_txn[k] == older_txn && older_grant == kNever)
        older_grant = Log::cycle;
  };

  const int kAtomicId = 0x11;
  const int kDecoyId = 0x21;
  const int kStoreCpu = 3;
  const uint64_t kGrantLatency = 60;
  const uint64_t kDataLatency = 12;
  const int offsets = 16;
  const int first_offset = -8;
  const int decoys = 3;
  const Cycle kDecideStage = 3;
  Findings findings;
  int after_b = 0, after_b_behind_data = 0, taken = 0;

  for (int round = 0; round < offsets && !Log::failed; ++round) {
    int offset = first_offset + round;
    uint64_t line = kAtomicLine + 0x800 + uint64_t(round);
    older_line = kAtomicLine + 0xC00 + uint64_t(round);
    older_txn = -1;
    older_sent = older_grant = kNever;

    // Commit the decoy lines of another stream
    std::vector<uint64_t> decoy_lines;
    std::vector<AxiWrite*> decoy_writes;
    for (int k = 0; k < decoys; ++k) {
      decoy_lines.push_back(kDecoyLine + 0x800 + uint64_t(round) * 4 + uint64_t(k));
      decoy_writes.push_back(env.axi.write_lines(kDecoyId, decoy_lines.back() * 64, 1));
    }
    for (AxiWrite* w : decoy_writes)
      if (!wait_b(env, w, 20000)) break;

    // The older write waits for its Grant while the atomic gets its data
    uint64_t atomic_line = line, held_line = older_line;
    env.home.acquire_hook = [=](const RequestInfo& r, Decision& d) {
      if (r.line != held_line && r.line != atomic_line) return false;
      d.latency = r.line == held_line ? kGrantLatency : kDataLatency;
      return true;
    };
    watch->watch(line);
    Line before = env.ref.value(line);
    AtomicCase c = draw_atomic(env.rng, before);
    Mask location = atomic_location(c.offset, c.bytes);
    Mask store_mask = location | (env.rng.next() & env.rng.next());
    size_t r_before = cap->count(kAtomicId);
    AxiWrite* older = env.axi.write_lines(kAtomicId, older_line * 64, 1);
    AxiWrite* atomic = device_atomic(env, kAtomicId, line * 64 + uint64_t(c.offset), c.opcode, c.bytes, c.wdata);
    if (!env.run_until([&] { return older_sent != kNever && watch->compack != kNever; }, 4000,
                       "the older write's acquire and the atomic's CompAck"))
      break;
    if (older_grant != kNever) {
      fail("round %d: the older write was granted before the atomic held its line", round);
      break;
    }

    // Start the stores at the offset from the predicted Grant
    Cycle grant_due = older_sent + kGrantLatency + 1;
    Cycle start = Cycle(int64_t(grant_due) + offset);
    if (start > Log::cycle) env.run(start - Log::cycle);
    for (int k = 0; k < decoys; ++k) {
      CpuOp op;
      op.kind = CpuOp::STORE;
      op.line = decoy_lines[k];
      op.mask = 0xffull << (8 * env.rng.range(0, 7));
      env.home.cpu_op(k, op);
    }
    auto stored = std::make_shared<std::pair<bool, Line>>();
    CpuOp store;
    store.kind = CpuOp::STORE;
    store.line = line;
    store.mask = store_mask;
    store.on_done = [stored](const Line& v) {
      stored->first = true;
      stored->second = v;
    };
    env.home.cpu_op(kStoreCpu, store);

    if (!wait_b(env, older, 20000) || !wait_b(env, atomic, 20000)) break;
    if (!env.run_until([&] { return cap->count(kAtomicId) > r_before; }, 20000, "the atomic's R beat")) break;
    if (!env.run_until([&] { return stored->first && env.home.cpus_idle(); }, 20000, "the CPU stores")) break;
    const RBeat* beat = cap->nth(kAtomicId, r_before);
    size_t acquires = std::count_if(watch->acquires.begin(), watch->acquires.end(),
                                    [beat](Cycle at) { return at <= beat->cycle; });
    Cycle round_end = Log::cycle;
    Line seen = cpu_load(env, 0, line);

    // The store's snoop against the older write's B
    const SnoopSeen* snoop = nullptr;
    for (const SnoopSeen& s : watch->snoops)
      if (s.line == line && s.presented > watch->data && s.presented < round_end) {
        snoop = &s;
        break;
      }
    if (!snoop) {
      findings.add("round %d: the CPU store to the atomic's line sent no snoop", round);
      continue;
    }
    const SnoopSeen* ahead = watch->presented_at(snoop->presented - 1);
    bool behind_data = ahead && ahead->data;
    bool oldest = snoop->presented + kDecideStage >= older->b_cycle;
    after_b += oldest;
    after_b_behind_data += oldest && behind_data;
    taken += !snoop->data;
    info("round %d: %s of %d bytes, Grant at %+ld from its prediction, older write's B at %+ld, store snoop at %+ld%s, "
         "%s, %zu acquire(s)",
         round, atomic_name(c.opcode), c.bytes, long(older_grant) - long(grant_due),
         long(older->b_cycle) - long(older_grant), long(snoop->presented) - long(older_grant),
         behind_data ? " right behind a data snoop" : "", snoop->data ? "SnpRespData" : "SnpRespI", acquires);
    if (snoop->answered == kNever || snoop->answered - snoop->presented > 8)
      findings.add("round %d: the store's snoop was not answered within 8 cycles", round);

    // An oldest atomic that holds its line never gives it up
    if (oldest && (!snoop->data || acquires != 1))
      findings.add("round %d: the store's snoop, presented %ld cycles from the older write's B, was answered %s and "
                   "the line acquired %zu times before the atomic's R beat",
                   round, long(snoop->presented) - long(older->b_cycle), snoop->data ? "SnpRespData" : "SnpRespI",
                   acquires);

    // Old value and line in the order the snoop's answer gives
    if (beat->resp != RESP_OKAY || atomic->bresp != RESP_OKAY || older->bresp != RESP_OKAY) {
      findings.add("round %d: a write or the atomic was answered SLVERR", round);
      continue;
    }
    Line after_store = merge(before, stored->second, store_mask);
    bool atomic_first = snoop->data;
    Line want_old = merge(Line{}, atomic_first ? before : after_store, location);
    Line want_line = atomic_first ? merge(atomic_apply(c.opcode, c.offset, c.bytes, c.wdata, before), stored->second,
                                          store_mask)
                                  : atomic_apply(c.opcode, c.offset, c.bytes, c.wdata, after_store);
    Line got_old = merge(Line{}, beat->data, location);
    if (got_old != want_old)
      findings.add("round %d: old value on R does not fit %s first:%s", round, atomic_first ? "atomic" : "store",
                   diff_lines(got_old, want_old).c_str());
    if (seen != want_line)
      findings.add("round %d: line afterwards does not fit %s first:%s", round, atomic_first ? "atomic" : "store",
                   diff_lines(seen, want_line).c_str());
  }
  env.home.acquire_hook = nullptr;
  env.wait_axi_idle(100000);
  env.finish();
  printf("measure: r38_atomic_becomes_oldest: %d rounds, store snoop deciding after the older write's B in %d (%d "
         "right behind a data snoop), line taken from the atomic in %d\n",
         offsets, after_b, after_b_behind_data, taken);
  findings.report("r38_atomic_becomes_oldest");
  if (!Log::failed && (after_b == 0 || taken == 0))
    fail("the sweep did not reach both a snoop before the atomic was oldest and one after");
}

// B of two IDs that are ready together leave by turns

TB_TEST(b_id_turns, 400000) {
  env.reset(4);
  env.axi.bready_prob = 0.0;
  uint64_t base = 0x76000000ull >> 6;

  // Three writes on ID 1, the first of which waits on the B port
  std::vector<AxiWrite*> first_id;
  for (int k = 0; k < 3; ++k) first_id.push_back(env.axi.write_lines(1, (base + k) * 64, 1));
  if (!env.run_until([&env] { return env.last_out.bvalid; }, 20000, "the first B on the port")) return;
  info("B of ID %d waits on the port", int(env.last_out.bid));

  // One write on ID 2, given time to commit while the B port is held
  AxiWrite* second_id = env.axi.write_lines(2, (base + 8) * 64, 1);
  env.run(4000);
  env.axi.bready_prob = 1.0;
  if (!env.wait_axi_idle(20000)) return;
  info("B cycles ID 1 %llu %llu %llu, ID 2 %llu", (unsigned long long)first_id[0]->b_cycle,
       (unsigned long long)first_id[1]->b_cycle, (unsigned long long)first_id[2]->b_cycle,
       (unsigned long long)second_id->b_cycle);
  if (first_id[0]->b_cycle > second_id->b_cycle) fail("the B of ID 2 passed the B that waited on the port");
  if (second_id->b_cycle > first_id[1]->b_cycle)
    fail("ID 1 was served again at cycle %llu while ID 2 had been ready since before cycle %llu",
         (unsigned long long)first_id[1]->b_cycle, (unsigned long long)first_id[0]->b_cycle);
  env.finish();
}

// A write times out, and its late Error comes while reads of other lines allocate a
// line op in nearly every cycle. Allocations to other lines must not hold the failed
// trackers of its line in their chain past the leave bound.

TB_TEST(late_answer_under_load, 800000) {
  env.axi.reads_built = true;
  env.reset(4);
  env.ref.faults_expected = true;
  auto probe = probe_fabric(env);
  const uint32_t kTimeout = 200;
  const uint64_t kLateDelay = 3 * kTimeout + 150;
  const int kPiled = 6;
  const int kBurstLines = 16;
  const size_t kLoadsQueued = 16;
  env.set_timeout(kTimeout);
  env.set_window(4);
  Cycle decided = kNever;
  env.home.acquire_hook = [&](const RequestInfo& r, Decision& d) {
    if (r.line != kLateLine || decided != kNever) return false;
    decided = Log::cycle;
    d.answer = Answer::LATE;
    d.late_delay = kLateDelay;
    d.late_answer = Answer::ERROR;
    return true;
  };

  // Time out a write, with writes of other streams failed behind it
  AxiWrite* head = env.axi.write_lines(0, kLateLine * 64, 1);
  std::vector<AxiWrite*> piled;
  for (int k = 1; k <= kPiled; ++k) piled.push_back(env.axi.write_lines(k, kLateLine * 64, 1));
  if (!wait_b(env, head, 20000)) return;
  for (AxiWrite* w : piled)
    if (!wait_b(env, w, 20000)) return;
  expect(head->bresp == RESP_SLVERR, "timed-out write answered SLVERR");
  for (AxiWrite* w : piled) expect(w->bresp == RESP_SLVERR, "write piled behind the timed-out write answered SLVERR");
  size_t lost = probe->acquires.size();
  for (size_t k = 0; k < probe->acquires.size(); ++k)
    if (probe->acquires[k].line == kLateLine) lost = k;
  if (decided == kNever || lost == probe->acquires.size()) {
    fail("the acquire of the timed-out write never reached the home");
    return;
  }
  info("write timed out with %d writes failed behind it, late Error due at cycle %llu", kPiled,
       (unsigned long long)(decided + kLateDelay));

  // Keep reads of other lines queued, so that the read side allocates a line op a cycle
  std::vector<AxiRead*> loads;
  uint64_t next_line = 0;
  bool feeding = true;
  auto feed = [&] {
    size_t open = 0;
    for (AxiRead* r : loads) open += !r->done;
    for (; feeding && open < kLoadsQueued; ++open) {
      int id = 32 + int(loads.size() % 16);
      loads.push_back(env.axi.read_lines(id, (kLoadRegion + next_line) * 64, kBurstLines));
      next_line = (next_line + kBurstLines) % 0x10000;
    }
    return false;
  };
  env.run_until([&] { return Log::cycle + 200 >= decided + kLateDelay; }, kLateDelay + 2000,
                "shortly before the late Error");
  info("reads of other lines start at cycle %llu", (unsigned long long)Log::cycle);
  env.run_until([&] { return feed() || probe->acquires[lost].answered != kNever; }, 2000, "the late Error");
  Cycle answered = probe->acquires[lost].answered;

  // Write the line once the failed trackers are due to have left. The timed-out write
  // leaves within 4 cycles of a late Error and each write behind it within 2 cycles
  // of the one ahead, and nothing else on the write side delays them here.
  Cycle bound = answered + 4 + 2 * kPiled;
  info("late Error at cycle %llu, the failed trackers leave by cycle %llu", (unsigned long long)answered,
       (unsigned long long)bound);
  env.run_until([&] { return feed() || Log::cycle > bound; }, 100, "the leave bound");
  AxiWrite* again = env.axi.write_lines(kPiled + 1, kLateLine * 64, 1);
  env.run_until([&] { return feed() || again->answered; }, 20000, "the write after the leave bound");
  feeding = false;

  // Check that the reads kept the read side allocating up to the write
  Cycle previous = answered;
  Cycle longest_gap = 0;
  uint64_t acquires = 0;
  for (const AcquireRecord& a : probe->read_acquires) {
    if (a.sent < answered || a.sent > again->aw_cycle) continue;
    longest_gap = std::max(longest_gap, a.sent - previous);
    previous = a.sent;
    ++acquires;
  }
  longest_gap = std::max(longest_gap, again->aw_cycle - previous);
  info("write to the line accepted at cycle %llu and answered %s at cycle %llu; %llu read acquires in the %llu "
       "cycles from the late Error, at most %llu cycles apart",
       (unsigned long long)again->aw_cycle, again->bresp == RESP_OKAY ? "OKAY" : "SLVERR",
       (unsigned long long)again->b_cycle, (unsigned long long)acquires,
       (unsigned long long)(again->aw_cycle - answered), (unsigned long long)longest_gap);
  if (longest_gap > 2)
    fail("reads of other lines went %llu cycles without an acquire after the late Error, so allocations did not "
         "come in every other cycle",
         (unsigned long long)longest_gap);
  if (again->aw_cycle <= bound)
    fail("the write to the line was accepted at cycle %llu, within the leave bound",
         (unsigned long long)again->aw_cycle);
  expect(again->bresp == RESP_OKAY, "write to the line after the leave bound answered OKAY");

  // Read the line back against the reference model, then drain
  env.home.acquire_hook = nullptr;
  if (!env.wait_axi_idle(40000)) return;
  AxiRead* back = env.axi.read_lines(kPiled + 1, kLateLine * 64, 1);
  if (!wait_read(env, back, 20000)) return;
  expect(!back->failed(), "read of the line after the write answered OKAY");
  info("%zu reads of other lines, %llu R beats", loads.size(), (unsigned long long)env.axi.r_count());
  env.finish();
}

// A write's acquire gets Error, and the home withholds the acquire of the next
// write of its stream, which then fails in the stream's error state and
// answers SLVERR before its acquire times out. Software clears STREAM_ERR and
// the log once both B have come. The later timeout is counted and logged, but
// must leave STREAM_ERR at 0, so a write of the stream to a fresh line gets
// OKAY.

TB_TEST(timeout_after_failure, 400000) {
  env.reset(4);
  env.ref.faults_expected = true;
  const uint32_t kTimeout = 200;
  const uint64_t period = timeout_period(kTimeout);
  const uint64_t kErrorDelay = 40;
  const uint64_t kLateDelay = 3 * kTimeout + 150;
  const int id = 0x21;
  const int stream = env.ref.stream_of(id);
  const uint64_t failed_line = kStaleTimeoutLine;
  const uint64_t held_line = kStaleTimeoutLine + 1;
  const uint64_t fresh_line = kStaleTimeoutLine + 2;
  env.set_timeout(kTimeout);
  env.set_window(4);

  // Answer the first line with a late Error and withhold the second past the timeout
  Cycle error_decided = kNever;
  Cycle held_decided = kNever;
  Cycle held_flit = kNever;
  env.home.acquire_hook = [&](const RequestInfo& r, Decision& d) {
    if (r.line == failed_line && error_decided == kNever) {
      error_decided = Log::cycle;
      d.answer = Answer::LATE;
      d.late_delay = kErrorDelay;
      d.late_answer = Answer::ERROR;
      return true;
    }
    if (r.line == held_line && held_decided == kNever) {
      held_decided = Log::cycle;
      d.answer = Answer::LATE;
      d.late_delay = kLateDelay;
      d.late_answer = Answer::NORMAL;
      return true;
    }
    return false;
  };
  env.monitor = [&](const BridgeIn&, const BridgeOut& out) {
    if (out.wacq.valid && out.wacq.addr == held_line && held_flit == kNever) held_flit = Log::cycle;
  };

  // Send both writes and wait for their B
  AxiWrite* failed = env.axi.write_lines(id, failed_line * 64, 1);
  AxiWrite* doomed = env.axi.write_lines(id, held_line * 64, 1);
  if (!wait_b(env, failed, 20000) || !wait_b(env, doomed, 20000)) return;
  expect(failed->bresp == RESP_SLVERR, "write whose acquire got Error answered SLVERR");
  expect(doomed->bresp == RESP_SLVERR, "write behind it answered SLVERR in the error state");
  if (held_decided == kNever || held_flit == kNever || error_decided == kNever) {
    fail("the withheld acquire never reached the home");
    return;
  }
  if (held_decided > error_decided + kErrorDelay)
    fail("the withheld acquire reached the home at cycle %llu, after the Error at cycle %llu",
         (unsigned long long)held_decided, (unsigned long long)(error_decided + kErrorDelay));
  Cycle earliest = held_flit + timeout_earliest(period);
  Cycle latest = held_flit + timeout_latest(period);
  if (doomed->b_cycle >= earliest)
    fail("the second write answered at cycle %llu, not before its acquire could time out at cycle %llu",
         (unsigned long long)doomed->b_cycle, (unsigned long long)earliest);
  info("B SLVERR at cycles %llu and %llu, the withheld acquire times out between cycles %llu and %llu",
       (unsigned long long)failed->b_cycle, (unsigned long long)doomed->b_cycle, (unsigned long long)earliest,
       (unsigned long long)latest);

  // Check the Error's log, then clear it and the stream's error bit
  expect_csr(env, TCB_ERR_TYPE, TCB_ERR_VALID | TCB_ERR_FABRIC, "Error logged");
  expect_csr(env, TCB_CNT_ERRORS, 1, "CNT_ERRORS counts the Error only");
  expect_csr(env, TCB_CNT_TIMEOUTS, 0, "no timeout before the window");
  if (env.read_stream_errors() != (1ull << stream))
    fail("STREAM_ERR reads 0x%016llx, expected stream %d only", (unsigned long long)env.read_stream_errors(),
         stream);
  env.csr_write(TCB_ERR_TYPE, TCB_ERR_VALID);
  env.clear_stream_errors(1ull << stream);
  expect(env.read_stream_errors() == 0, "STREAM_ERR cleared");
  if (Log::cycle >= earliest) {
    fail("the clear came at cycle %llu, after the timeout window opened", (unsigned long long)Log::cycle);
    return;
  }

  // Wait past the timeout window, before the late answer
  env.run_until([&] { return Log::cycle > latest + 20; }, latest + 40 - Log::cycle, "the end of the timeout window");
  if (Log::cycle >= held_decided + kLateDelay) {
    fail("the timeout window outlasted the withheld acquire");
    return;
  }
  expect_csr(env, TCB_CNT_TIMEOUTS, 1, "CNT_TIMEOUTS counts the late timeout");
  expect_csr(env, TCB_CNT_ERRORS, 2, "CNT_ERRORS counts the late timeout");
  expect_csr(env, TCB_ERR_TYPE, TCB_ERR_VALID | TCB_ERR_TIMEOUT, "late timeout logged");
  expect_csr(env, TCB_ERR_STREAM, uint32_t(stream), "late timeout logged with its stream");
  expect_csr(env, TCB_ERR_ADDR_LO, uint32_t(held_line * 64), "late timeout logged with its line");
  uint64_t bits = env.read_stream_errors();
  if (bits != 0) fail("STREAM_ERR reads 0x%016llx after the late timeout, expected 0", (unsigned long long)bits);
  if (bits != env.ref.stream_error_bits())
    fail("STREAM_ERR 0x%016llx differs from the reference 0x%016llx", (unsigned long long)bits,
         (unsigned long long)env.ref.stream_error_bits());

  // Write a fresh line of the stream
  AxiWrite* fresh = env.axi.write_lines(id, fresh_line * 64, 1);
  if (!wait_b(env, fresh, 20000)) return;
  expect(fresh->bresp == RESP_OKAY, "write of the stream to a fresh line answered OKAY");
  info("STREAM_ERR stayed 0 through the late timeout, the fresh write answered %s at cycle %llu",
       fresh->bresp == RESP_OKAY ? "OKAY" : "SLVERR", (unsigned long long)fresh->b_cycle);

  // Let the late Grant end the quarantine, then drain
  if (!env.run_until([&] { return Log::cycle > held_decided + kLateDelay + 20 && env.home.quiet(); },
                     kLateDelay + 4000, "the late answer"))
    return;
  env.home.acquire_hook = nullptr;
  env.monitor = nullptr;
  env.finish();
}

}  // namespace tb
