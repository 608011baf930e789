// Top-level tests of the read path
#include <algorithm>
#include <map>
#include <memory>
#include <set>
#include <string>

#include "tests.h"

namespace tb {

namespace {

// Address map: a coherent region with CPU stores, a no-snoop region read
// uncached, and separate regions for the directed and throughput runs
constexpr uint64_t kReadRegion = 0x50000C00ull >> 6;
constexpr int kReadRegionLines = 64;
constexpr uint64_t kReadNsLine = 0x51000000ull >> 6;
constexpr int kReadNsLines = 16;
constexpr uint64_t kDirected = 0x52000000ull >> 6;

void expect(bool ok, const char* what) {
  if (!ok) fail("check failed: %s", what);
}

void expect_csr(Env& env, uint16_t addr, uint32_t want, const char* what) {
  uint32_t got = env.csr_read(addr);
  if (got != want) fail("check failed: %s: offset 0x%03x reads 0x%08x, expected 0x%08x", what, addr, got, want);
}

Traffic read_traffic() {
  Traffic t;
  t.ids = {0, 1, 2, 3, 8, 9, 64, 65, 66, 72};
  t.region_line = kReadRegion;
  t.region_lines = kReadRegionLines;
  t.ns_line = kReadNsLine;
  t.ns_lines = kReadNsLines;
  return t;
}

void read_cpu_traffic(Env& env, int cpus, double rate) {
  env.home.config.cpus = cpus;
  env.home.config.cpu_op_prob = rate;
  env.home.config.cpu_lines.clear();
  for (int l = 0; l < kReadRegionLines; ++l) env.home.config.cpu_lines.push_back(kReadRegion + l);
  env.home.config.cpu_uncached_lines.clear();
  for (int l = 0; l < kReadNsLines; ++l) env.home.config.cpu_uncached_lines.push_back(kReadNsLine + l);
}

bool wait_r(Env& env, AxiRead* r, uint64_t max_cycles) {
  return env.run_until([r] { return r->done; }, max_cycles, "a read response");
}

// Line op n of a read as the master gathered it
const Line& read_line(const AxiRead* r, int n) { return r->lines[n].data; }

// Home setup of the throughput runs
void target_home(Env& env) {
  HomeConfig& c = env.home.config;
  c.grant_latency = {80, 80};
  c.data_latency = {100, 100};
  c.wback_latency = {10, 20};
  c.credit_latency = {1, 4};
  c.request_delay = {0, 0};
  c.ack_delay = {0, 0};
  for (int cls = 0; cls < CC_COUNT; ++cls) c.credits[cls] = 16;
}

}  // namespace

AxiRead* random_read(Env& env, const Traffic& t) {
  Rng& r = env.rng;
  int id = r.pick(t.ids);
  bool ns = t.ns_lines > 0 && r.chance(t.nosnoop);
  // Class, a relaxed bit and sometimes an atomic opcode, all of which AR ignores
  uint8_t user = uint8_t(r.range(0, 3) << kUserClassShift);
  if (r.chance(0.2)) user |= USER_RELAXED;
  if (r.chance(0.05)) user |= uint8_t(r.range(1, 7) << kUserAtopShift);
  if (ns) user |= USER_NOSNOOP;
  uint64_t base = ns ? t.ns_line : t.region_line;
  int lines = ns ? t.ns_lines : t.region_lines;
  uint64_t first = base * 64;
  uint64_t end = (base + lines) * 64;

  double kind = double(r.range(0, 999)) / 1000.0;
  if (kind < 0.5) {
    // INCR of full beats
    int n = int(r.range(1, std::min(t.max_lines, lines)));
    uint64_t start = base + r.range(0, lines - n);
    return env.axi.read(id, start * 64, n - 1, 6, BURST_INCR, user);
  }
  if (kind < 0.7) {
    // Narrow INCR, possibly unaligned
    int size = int(r.range(0, 5));
    uint64_t bytes = 1ull << size;
    uint64_t most = std::min<uint64_t>(160, uint64_t(lines) * 64) / bytes;
    int len = int(r.range(0, std::min<uint64_t>(255, most - 1)));
    uint64_t total = uint64_t(len + 1) * bytes;
    uint64_t addr = r.range(first, end - total - bytes);
    return env.axi.read(id, addr, len, size, BURST_INCR, user);
  }
  if (kind < 0.9) {
    // WRAP, which may start in the middle of a line
    static const int lens[] = {1, 3, 7, 15};
    int size = int(r.range(0, 6));
    int len = lens[r.range(0, 3)];
    uint64_t addr = wrap_address(r, first, end, len, size);
    return env.axi.read(id, addr, len, size, BURST_WRAP, user);
  }
  // FIXED: every beat from one address
  int size = int(r.range(0, 6));
  uint64_t bytes = 1ull << size;
  int len = int(r.range(0, 15));
  uint64_t line = base + r.range(0, lines - 1);
  uint64_t addr = line * 64 + bytes * r.range(0, 64 / bytes - 1);
  return env.axi.read(id, addr, len, size, BURST_FIXED, user);
}

// Random reads and writes across streams, with CPU loads and stores on the same lines

static void random_reads_run(Env& env, const Args& args, bool errors) {
  uint64_t bursts = args.get_int("bursts", 500);
  int segments = int(args.get_int("segments", 3));
  uint64_t seed = args.get_int("seed", 1);
  // +write_percent=0 leaves the bridge's writes out, to look at reads and CPU stores alone
  double write_share = double(args.get_int("write_percent", 50)) / 100.0;
  env.axi.reads_built = true;
  for (int segment = 0; segment < segments; ++segment) {
    // Give each segment its own seed, fabric, pacing and window
    env.rng.seed(seed * 1000 + segment);
    randomize_fabric(env, errors);
    randomize_axi(env);
    env.axi.rready_prob = 0.5 + 0.1 * double(env.rng.range(0, 5));
    env.axi.arvalid_prob = 0.6 + 0.1 * double(env.rng.range(0, 4));
    env.axi.max_outstanding_reads = 100;
    env.reset(4);
    if (errors) env.ref.faults_expected = true;
    read_cpu_traffic(env, int(env.rng.range(2, 4)), 0.03);
    uint32_t window = uint32_t(env.rng.range(0, 40));
    env.set_window(window);
    env.set_backoff(uint32_t(env.rng.range(1, 32)));
    info("segment %d: window %u, %d CPU agents, %llu bursts, %.0f%% of them writes%s", segment, window,
         env.home.config.cpus, (unsigned long long)(2 * bursts), 100.0 * write_share,
         errors ? ", with fabric errors" : "");

    // Read right behind a write of the same ID, and behind one of another stream
    uint64_t line = kReadRegion + 3 + segment;
    if (write_share > 0.0) {
      env.axi.write(1, line * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM);
      env.axi.read(1, line * 64, 0, 6, BURST_INCR, 0);
      env.axi.write_lines(2, (line + 8) * 64, 2);
      env.axi.read(3, (line + 8) * 64, 1, 6, BURST_INCR, 0);
    }

    // Mix the two kinds in random order
    Traffic t = read_traffic();
    if (errors) t.relaxed = 0.0;
    uint64_t writes = 0, reads = 0;
    uint64_t write_bursts = uint64_t(double(2 * bursts) * write_share);
    uint64_t read_bursts = 2 * bursts - write_bursts;
    while (writes < write_bursts || reads < read_bursts) {
      bool write = reads >= read_bursts || (writes < write_bursts && env.rng.chance(write_share));
      if (write) {
        random_write(env, t);
        ++writes;
      } else {
        random_read(env, t);
        ++reads;
      }
    }
    env.wait_axi_idle(1000000);
    if (errors) {
      uint64_t bits = env.read_stream_errors();
      if (bits != env.ref.stream_error_bits())
        fail("STREAM_ERR 0x%016llx differs from the reference 0x%016llx", (unsigned long long)bits,
             (unsigned long long)env.ref.stream_error_bits());
      env.clear_stream_errors(bits);
    }
    info("segment %d: %llu AR, %llu R beats (%llu SLVERR), %llu shared copies snooped, CNT_REPLAYS %u", segment,
         (unsigned long long)env.axi.ar_count(), (unsigned long long)env.axi.r_count(),
         (unsigned long long)env.axi.r_slverr(), (unsigned long long)env.home.stats.shared_snoops,
         env.csr_read(TCB_CNT_REPLAYS));
    env.finish();
  }
}

TB_TEST(random_reads, 3000000) { random_reads_run(env, args, false); }

// The same with Error responses and error data on reads and writes
TB_TEST(random_read_errors, 3000000) { random_reads_run(env, args, true); }

// DR-3: a long AW on a small ring, then a same-stream AR to its last lines

TB_TEST(dr3_long_aw_small_ring, 800000) {
  env.axi.reads_built = true;
  env.reset(4);
  env.home.config.cpus = 2;
  env.set_window(8);
  for (int id = 0; id < 4; ++id) env.set_stream(id + 16, id);
  for (int round = 0; round < 8 && !Log::failed; ++round) {
    uint64_t base = kDirected + 0x100 * round;
    int id = round % 4;
    // Slow grants keep the 8-entry ring full while the AW still has line ops to split
    env.home.config.grant_latency = {uint64_t(20 + 10 * round), uint64_t(20 + 10 * round)};
    env.home.config.data_latency = {uint64_t(4 + round), uint64_t(4 + round)};

    // Even rounds offer the AW and the AR in the same cycle, odd rounds the AR a few cycles later
    AxiWrite* w = env.axi.write_lines(id, base * 64, 64);
    if (round % 2) env.run(2 + round);
    AxiRead* tail = env.axi.read(id, (base + 62) * 64, 1, 6, BURST_INCR, 0);
    // A narrow read of line 63 on another ID of the same stream
    AxiRead* narrow = env.axi.read(id + 16, (base + 63) * 64 + 40, 3, 2, BURST_INCR, 0);
    if (!wait_r(env, tail, 100000) || !wait_r(env, narrow, 100000) || !wait_b(env, w, 100000)) return;
    info("round %d: AW at cycle %llu, AR at cycle %llu%s, R done at %llu, B at %llu", round,
         (unsigned long long)w->aw_cycle, (unsigned long long)tail->ar_cycle,
         w->aw_cycle == tail->ar_cycle ? " (same cycle)" : "", (unsigned long long)tail->last_r_cycle,
         (unsigned long long)w->b_cycle);
    expect(w->bresp == RESP_OKAY, "long write answered OKAY");
    expect(!tail->failed() && !narrow->failed(), "reads answered OKAY");
    for (int n = 0; n < 2; ++n) {
      const LineOpSpec& op = w->spec.ops[62 + n];
      if (!equal_under(read_line(tail, n), op.data, op.mask))
        fail("round %d: the AR to line %d misses the older write of its stream:%s", round, 62 + n,
             diff_lines(read_line(tail, n), op.data).c_str());
    }
    const LineOpSpec& op63 = w->spec.ops[63];
    if (!equal_under(read_line(narrow, 0), op63.data, narrow->lines[0].mask))
      fail("round %d: the narrow AR on ID %d misses the write of line 63", round, id + 16);
  }
  env.finish();
}

// DR-4: a write behind a read of the same line, and a read behind a write in its window

TB_TEST(dr4_read_write_same_line, 800000) {
  env.axi.reads_built = true;
  env.reset(4);
  env.home.config.cpus = 2;
  for (int round = 0; round < 12 && !Log::failed; ++round) {
    uint64_t line = kDirected + 0x1000 + round;
    bool same_stream = round % 2 == 0;
    int read_id = 4;
    int write_id = same_stream ? 4 : 5;
    env.set_window(round < 6 ? 4000 : uint32_t(round));

    // Watch the fabric for the line
    Cycle read_acquire = kNever, read_evict = kNever, write_acquire = kNever, writeback = kNever;
    env.monitor = [&, line](const BridgeIn&, const BridgeOut& out) {
      if (out.racq.valid && out.racq.addr == line && read_acquire == kNever) read_acquire = Log::cycle;
      if (out.rrel.valid && out.rrel.addr == line && out.rrel.op == REL_CLEAN_EVICT) read_evict = Log::cycle;
      if (out.wacq.valid && out.wacq.addr == line && write_acquire == kNever) write_acquire = Log::cycle;
      if (out.wrel.valid && out.wrel.addr == line && out.wrel.op == REL_WRITE_BACK) writeback = Log::cycle;
    };

    // Case 1: the read's data is slow, and a write links behind it
    Line before = env.home.coherent_value(line);
    env.home.acquire_hook = [line](const RequestInfo& r, Decision& d) {
      if (r.line != line || r.op != ACQ_READ_SHARED) return false;
      d.latency = 200;
      return true;
    };
    AxiRead* r1 = env.axi.read(read_id, line * 64, 0, 6, BURST_INCR, 0);
    env.run(3 + round % 4);
    AxiWrite* w1 = round % 3 ? env.axi.write(write_id, line * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM)
                             : env.axi.write_lines(write_id, line * 64, 1);
    if (!wait_r(env, r1, 20000) || !wait_b(env, w1, 20000)) return;
    env.home.acquire_hook = nullptr;
    expect(w1->bresp == RESP_OKAY && !r1->failed(), "case 1 answered OKAY");
    if (read_line(r1, 0) != before)
      fail("round %d: the read older than the write returns%s", round, diff_lines(read_line(r1, 0), before).c_str());
    // Releases go ahead of acquires, so the two may share a cycle
    if (read_evict == kNever || write_acquire == kNever || write_acquire < read_evict)
      fail("round %d: the write acquired at cycle %lld, the read's CleanEvict left at %lld", round,
           (long long)write_acquire, (long long)read_evict);

    // Case 2: the write commits and sits in its window, then a read links behind it
    Line after_w1 = merge(before, w1->spec.ops[0].data, w1->spec.ops[0].mask);
    read_acquire = writeback = kNever;
    AxiWrite* w2 = env.axi.write(write_id, line * 64 + 16, 1, 4, BURST_INCR, 0, STROBE_FULL);
    if (!wait_b(env, w2, 20000)) return;
    env.run(5);
    AxiRead* r2 = env.axi.read(read_id, line * 64, 0, 6, BURST_INCR, 0);
    Cycle asked = Log::cycle;
    if (!wait_r(env, r2, 2000)) return;
    Line want = merge(after_w1, w2->spec.ops[0].data, w2->spec.ops[0].mask);
    if (read_line(r2, 0) != want)
      fail("round %d: the read behind the write returns%s", round, diff_lines(read_line(r2, 0), want).c_str());
    if (writeback == kNever || read_acquire == kNever || read_acquire < writeback)
      fail("round %d: the read acquired at cycle %lld, the write's WriteBack left at %lld", round,
           (long long)read_acquire, (long long)writeback);
    info("round %d: %s stream, case 1 write acquired %llu cycles after the CleanEvict, case 2 read answered in %llu "
         "cycles",
         round, same_stream ? "same" : "other", (unsigned long long)(write_acquire - read_evict),
         (unsigned long long)(r2->last_r_cycle - asked));
    env.monitor = nullptr;
  }
  env.monitor = nullptr;
  env.finish();
}

// A read replayed by a CPU store while an older write of its stream is uncommitted

TB_TEST(read_replay, 600000) {
  env.axi.reads_built = true;
  env.reset(4);
  env.home.config.cpus = 2;
  env.set_window(8);
  uint32_t replays = 0;
  expect_csr(env, TCB_CNT_REPLAYS, 0, "CNT_REPLAYS after reset");
  for (int round = 0; round < 6 && !Log::failed; ++round) {
    uint64_t line_a = kDirected + 0x2000 + 4 * round;
    uint64_t line_b = line_a + 1;
    const uint64_t kHeld = 400;
    bool narrow = round % 2 == 1;

    // Hold W1's grant on A, answer the read of B at once
    Cycle a_granted = kNever;
    int reads_of_b = 0;
    env.home.acquire_hook = [&, line_a, line_b](const RequestInfo& r, Decision& d) {
      if (r.line == line_a) {
        a_granted = Log::cycle + kHeld;
        d.latency = kHeld;
        return true;
      }
      if (r.line == line_b) {
        ++reads_of_b;
        d.latency = 6;
        return true;
      }
      return false;
    };
    AxiWrite* w1 = env.axi.write_lines(0, line_a * 64, 1);
    AxiRead* r1 = narrow ? env.axi.read(0, line_b * 64 + 8, 1, 3, BURST_INCR, 0)
                         : env.axi.read(0, line_b * 64, 0, 6, BURST_INCR, 0);

    // The read takes a shared copy of B speculatively, before W1 commits
    if (!env.run_until([&] { return reads_of_b > 0; }, 300,
                       "a speculative ReadShared of B while W1 waits for its grant"))
      return;
    env.run(30);
    expect(!r1->done, "no R beat before the older write is visible");

    // A CPU store to B snoops the shared copy away
    uint64_t shared_before = env.home.stats.shared_snoops;
    cpu_store(env, 1, line_b, 0xffull << (8 * (round % 8)));
    Line stored = env.home.coherent_value(line_b);
    if (a_granted == kNever || Log::cycle >= a_granted) {
      fail("round %d: the CPU store finished after W1's grant, the case was not reached", round);
      return;
    }
    expect(env.home.stats.shared_snoops == shared_before + 1, "the store's snoop found the shared copy");
    ++replays;
    expect_csr(env, TCB_CNT_REPLAYS, replays, "CNT_REPLAYS counts the replay");

    // W1 commits, then the read returns B with the store in it
    if (!wait_b(env, w1, 5000) || !wait_r(env, r1, 5000)) return;
    expect(w1->bresp == RESP_OKAY && !r1->failed(), "W1 and the read answered OKAY");
    if (!equal_under(read_line(r1, 0), stored, r1->lines[0].mask))
      fail("round %d: the replayed read misses the CPU store:%s", round,
           diff_lines(merge(stored, read_line(r1, 0), r1->lines[0].mask), stored).c_str());
    if (r1->first_r_cycle < a_granted)
      fail("round %d: R at cycle %llu, before W1's grant at %llu", round, (unsigned long long)r1->first_r_cycle,
           (unsigned long long)a_granted);
    if (reads_of_b != 2) fail("round %d: %d ReadShared of B, expected 2 (one replay)", round, reads_of_b);
    env.home.acquire_hook = nullptr;
    info("round %d: replayed, R %llu cycles after W1's grant, CNT_REPLAYS %u", round,
         (unsigned long long)(r1->first_r_cycle - a_granted), replays);
  }

  // Once its older writes are visible a read keeps its copy: hold R so the copy stays
  uint64_t line_c = kDirected + 0x2100;
  env.axi.rready_prob = 0.0;
  AxiRead* r2 = env.axi.read(0, line_c * 64, 0, 6, BURST_INCR, 0);
  Line before = env.home.coherent_value(line_c);
  uint64_t data_before = env.home.stats.read_data;
  env.run_until([&] { return env.home.stats.read_data > data_before && env.last_out.rvalid; }, 2000,
                "RVALID of the held read");
  uint64_t shared_before = env.home.stats.shared_snoops;
  cpu_store(env, 1, line_c, 0xff);
  env.axi.rready_prob = 1.0;
  if (!wait_r(env, r2, 2000)) return;
  bool snooped = env.home.stats.shared_snoops == shared_before + 1;
  info("held read: copy %s by the store's snoop", snooped ? "taken" : "already dropped");
  expect(read_line(r2, 0) == before, "the read whose older writes were visible returns its data");
  expect_csr(env, TCB_CNT_REPLAYS, replays, "no replay once the older writes are visible");
  env.finish();
}

// Per-ID R order with many lines in flight on one ID

TB_TEST(r_order_one_id, 800000) {
  env.axi.reads_built = true;
  env.home.config.data_latency = {4, 220};
  env.home.config.request_delay = {0, 3};
  env.reset(4);
  env.axi.rready_prob = 0.7;
  uint64_t base = kDirected + 0x3000;
  std::vector<AxiRead*> one_id;
  std::vector<AxiRead*> others;
  for (int round = 0; round < 4 && !Log::failed; ++round) {
    // 40 reads of 1 to 4 lines on ID 6, and reads of other IDs between them
    for (int k = 0; k < 40; ++k) {
      int lines = 1 + (k * 7 + round) % 4;
      one_id.push_back(env.axi.read_lines(6, (base + round * 256 + k * 4) * 64, lines));
      if (k % 3 == 0) others.push_back(env.axi.read_lines(7 + k % 5, (base + 0x800 + round * 64 + k) * 64, 1));
      if (k % 10 == 5 && !args.has("reads_only")) env.axi.write_lines(6, (base + 0x900 + round * 64 + k) * 64, 1);
    }
    env.wait_axi_idle(200000);
  }
  for (size_t k = 1; k < one_id.size(); ++k)
    if (one_id[k]->first_r_cycle <= one_id[k - 1]->last_r_cycle)
      fail("read %zu on ID 6 began its R at cycle %llu, before read %zu ended at %llu", k,
           (unsigned long long)one_id[k]->first_r_cycle, k - 1, (unsigned long long)one_id[k - 1]->last_r_cycle);
  size_t most = 0, outstanding = 0;
  std::vector<std::pair<Cycle, int>> events;
  for (AxiRead* r : one_id) {
    events.push_back({r->ar_cycle, 1});
    events.push_back({r->last_r_cycle, -1});
  }
  std::sort(events.begin(), events.end());
  for (auto& e : events) {
    outstanding = size_t(int(outstanding) + e.second);
    most = std::max(most, outstanding);
  }
  info("%zu reads on ID 6 in AR order, at most %zu outstanding at once", one_id.size(), most);
  expect(most >= 8, "several reads of ID 6 in flight at once");
  env.finish();
}

// Read errors: Error response, error data, and a read timeout answered late

TB_TEST(read_errors, 800000) {
  env.axi.reads_built = true;
  env.reset(4);
  env.home.config.cpus = 2;
  env.ref.faults_expected = true;
  const uint32_t kTimeout = 200;
  env.set_timeout(kTimeout);
  env.set_window(4);
  uint64_t base = kDirected + 0x4000;

  struct Case {
    const char* name;
    Answer answer;
    bool nosnoop;
    uint32_t type;
  };
  const Case cases[] = {
      {"Error response", Answer::ERROR, false, TCB_ERR_FABRIC},
      {"error data", Answer::ERROR_DATA, false, TCB_ERR_DATA},
      {"no-snoop Error response", Answer::ERROR, true, TCB_ERR_FABRIC},
      {"no-snoop error data", Answer::ERROR_DATA, true, TCB_ERR_DATA},
  };
  int index = 0;
  for (const Case& c : cases) {
    if (Log::failed) break;
    uint64_t bad = c.nosnoop ? kReadNsLine + index : base + 8 * index + 2;
    uint64_t first = bad - 2;
    int id = 10 + index;
    bool injected = false;
    env.home.acquire_hook = [&injected, bad, c](const RequestInfo& r, Decision& d) {
      if (r.line != bad || injected) return false;
      injected = true;
      d.answer = c.answer;
      return true;
    };
    // Four lines in one burst; the third fails, the others keep their data
    AxiRead* r = env.axi.read(id, first * 64, 3, 6, BURST_INCR, c.nosnoop ? USER_NOSNOOP : 0);
    AxiRead* after = env.axi.read_lines(id, (first + 4) * 64, 1, c.nosnoop ? USER_NOSNOOP : 0);
    if (!wait_r(env, r, 20000) || !wait_r(env, after, 20000)) return;
    for (int n = 0; n < 4; ++n) {
      bool failed = n == 2;
      if ((r->lines[n].resp == RESP_SLVERR) != failed)
        fail("%s: line %d of the burst answered %s", c.name, n, r->lines[n].resp == RESP_OKAY ? "OKAY" : "SLVERR");
    }
    expect(!after->failed(), "the next read of the ID answered OKAY");
    expect(env.read_stream_errors() == 0, "a failed read leaves the stream error state alone");
    expect_csr(env, TCB_ERR_TYPE, TCB_ERR_VALID | c.type, "read error logged with its type");
    expect_csr(env, TCB_ERR_ID, uint32_t(id), "ERR_ID holds the ARID");
    expect_csr(env, TCB_ERR_STREAM, uint32_t(id & 63), "ERR_STREAM holds the read's stream");
    expect_csr(env, TCB_ERR_ADDR_LO, uint32_t(bad * 64), "ERR_ADDR_LO holds the failed line");
    env.csr_write(TCB_ERR_TYPE, TCB_ERR_VALID);
    env.home.acquire_hook = nullptr;
    info("%s: line 2 of 4 answered SLVERR with zero data, logged type %u", c.name, c.type);
    ++index;
  }
  if (Log::failed) return;
  expect_csr(env, TCB_CNT_ERRORS, 4, "CNT_ERRORS counts the four read errors");

  // Timeout: the home withholds the data, then answers late
  uint64_t x = base + 0x80;
  const uint64_t late_delay = 3 * kTimeout + 150;
  Cycle first_sent = kNever;
  Cycle decided = kNever;
  env.monitor = [&, x](const BridgeIn&, const BridgeOut& out) {
    if (out.racq.valid && out.racq.addr == x && first_sent == kNever) first_sent = Log::cycle;
  };
  env.home.acquire_hook = [&, x](const RequestInfo& r, Decision& d) {
    if (r.line != x || decided != kNever) return false;
    decided = Log::cycle;
    d.answer = Answer::LATE;
    d.late_delay = late_delay;
    d.late_answer = Answer::NORMAL;
    return true;
  };
  AxiRead* slow = env.axi.read_lines(20, x * 64, 1);
  if (!wait_r(env, slow, 20000)) return;
  expect(slow->failed(), "timed-out read answered SLVERR");
  const uint64_t period = timeout_period(kTimeout);
  const uint64_t least = timeout_earliest(period);
  const uint64_t most = timeout_latest(period);
  uint64_t waited = slow->first_r_cycle - first_sent;
  info("read timeout: SLVERR %llu cycles after the acquire (timeout due %llu to %llu)", (unsigned long long)waited,
       (unsigned long long)least, (unsigned long long)most);
  if (first_sent == kNever || waited < least || waited > most + 64)
    fail("check failed: TIMEOUT %u and a read whose data is withheld: SLVERR %llu cycles after the acquire, expected "
         "%llu to %llu plus at most 64",
         kTimeout, (unsigned long long)waited, (unsigned long long)least, (unsigned long long)most);
  expect_csr(env, TCB_ERR_TYPE, TCB_ERR_VALID | TCB_ERR_TIMEOUT, "read timeout logged");
  expect_csr(env, TCB_CNT_TIMEOUTS, 1, "CNT_TIMEOUTS counts the read timeout");

  // Ops behind the quarantined read fail at once, before the late answer
  Cycle answered = decided + late_delay;
  env.monitor = nullptr;
  AxiRead* behind = env.axi.read_lines(21, x * 64, 1);
  AxiWrite* write_behind = env.axi.write_lines(22, x * 64, 1);
  if (!wait_r(env, behind, 20000) || !wait_b(env, write_behind, 20000)) return;
  expect(behind->failed(), "read behind the quarantined read answered SLVERR");
  expect(write_behind->bresp == RESP_SLVERR, "write behind the quarantined read answered SLVERR");
  if (behind->last_r_cycle >= answered || write_behind->b_cycle >= answered)
    fail("the ops behind the quarantined read waited for the late answer");
  expect(env.read_stream_errors() == (1ull << 22), "only the failed write's stream is in the error state");

  // The late data is acknowledged and released, then the line works again
  env.run_until([&] { return Log::cycle > answered + 20 && env.home.quiet(); }, late_delay + 2000, "the late answer");
  env.run_until([&] { return (env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE) != 0; }, 5000, "STATUS.IDLE after quarantine");
  env.clear_stream_errors(1ull << 22);
  env.home.acquire_hook = nullptr;
  AxiRead* again = env.axi.read_lines(20, x * 64, 1);
  if (!wait_r(env, again, 20000)) return;
  expect(!again->failed(), "read after the quarantine answered OKAY");
  env.finish();
}

// A read line op quarantined by a lost response while every other read
// tracker holds a read that waits for R

namespace {

enum class LostOp { FIRST, MIDDLE, LAST };

// Read transaction IDs, acquires and R beats as the pins show them
struct StallProbe {
  std::set<int> busy;
  std::map<uint64_t, Cycle> first_acquire;
  std::set<uint64_t> released;
  int lost_txn = -1;
  int withheld = 0;
  size_t least_busy = ~size_t(0);
  uint64_t window_cycles = 0;
  uint64_t arready_low_cycles = 0;
  Cycle arready_low_since = kNever;
  Cycle last_r = 0;
};

std::string id_list(const std::vector<int>& ids) {
  std::string s;
  for (int id : ids) s += (s.empty() ? "" : ", ") + std::to_string(id);
  return s;
}

void r_stall_run(Env& env, const Args& args, LostOp where) {
  env.axi.reads_built = true;
  env.home.config.data_latency = {4, env.rng.range(8, 60)};
  env.reset(4);
  env.ref.faults_expected = true;
  env.axi.rready_prob = 0.6 + 0.1 * double(env.rng.range(0, 4));
  const uint32_t kTimeout = 200;
  const uint64_t period = timeout_period(kTimeout);
  const uint64_t window_lo = timeout_earliest(period);
  const uint64_t window_hi = timeout_latest(period);
  env.set_timeout(kTimeout);
  env.set_window(4);
  const int trackers = env.dut.num_rt();
  const int id_count = int(std::min<uint64_t>(4, std::max<uint64_t>(1, args.get_int("ids", 4))));
  // +resv=reset keeps RESV_RD and fills class 3 instead, so every tracker can be taken
  const bool reset_resv = args.get("resv") == "reset";
  const uint8_t latency = uint8_t(TCB_CLASS_LATENCY << kUserClassShift);
  if (!reset_resv) env.csr_write(TCB_RESV_RD, 0);

  const uint64_t base = kDirected + 0x8000;
  const uint64_t gate_line = base;
  const uint64_t blocker_line = base + 0x10;
  const uint64_t x_line = base + 0x200;
  const uint64_t other_line = base + 0x300;
  const int x_id = 2;
  std::vector<int> blocker_ids;
  for (int k = 0; k < id_count; ++k) blocker_ids.push_back(1 + 64 * k);

  // Hold back the W beat of a write on stream 1, which keeps the fence of younger reads of stream 1 closed
  env.axi.wvalid_prob = 0.0;
  AxiWrite* gate = env.axi.write_lines(1, gate_line * 64, 1);

  // Fill every read tracker but one with reads of stream 1
  std::vector<AxiRead*> blockers;
  int held = 0;
  for (; reset_resv && held < 3; ++held)
    blockers.push_back(env.axi.read_lines(blocker_ids[held % id_count], (blocker_line + held) * 64, 1, latency));
  while (held < trackers - 1) {
    int n = std::min(int(env.rng.range(1, 16)), trackers - 1 - held);
    int id = blocker_ids[env.rng.range(0, id_count - 1)];
    blockers.push_back(env.axi.read_lines(id, (blocker_line + held) * 64, n));
    held += n;
  }

  // Read a burst on ID 2 whose line op at the chosen place is never answered
  int x_lines = int(env.rng.range(4, 8));
  int lost = where == LostOp::FIRST ? 0 : where == LostOp::LAST ? x_lines - 1 : int(env.rng.range(1, x_lines - 2));
  const uint64_t lost_line = x_line + uint64_t(lost);
  AxiRead* x = env.axi.read_lines(x_id, x_line * 64, x_lines, reset_resv ? latency : 0);

  // Queue reads of other IDs behind it
  std::vector<AxiRead*> others;
  for (int k = 0; k < 6; ++k)
    others.push_back(env.axi.read_lines(3 + k % 3, (other_line + 4 * uint64_t(k)) * 64, int(env.rng.range(1, 3))));

  auto p = std::make_shared<StallProbe>();
  env.home.acquire_hook = [p, lost_line](const RequestInfo& r, Decision& d) {
    if (r.line != lost_line) return false;
    ++p->withheld;
    d.answer = Answer::LATE;
    d.late_delay = kNever;
    return true;
  };
  env.monitor = [p, lost_line, window_lo, window_hi](const BridgeIn& in, const BridgeOut& out) {
    // Count a read transaction ID busy from its acquire to its CleanEvict
    if (out.racq.valid) {
      p->busy.insert(out.racq.txn);
      p->first_acquire.emplace(out.racq.addr, Log::cycle);
      if (out.racq.addr == lost_line && p->lost_txn < 0) p->lost_txn = out.racq.txn;
    }
    if (out.rrel.valid && out.rrel.op == REL_CLEAN_EVICT) {
      p->busy.erase(out.rrel.txn);
      p->released.insert(out.rrel.addr);
    }
    if (out.arready)
      p->arready_low_since = kNever;
    else if (p->arready_low_since == kNever)
      p->arready_low_since = Log::cycle;

    // Sample the timeout window of the lost acquire
    auto flit = p->first_acquire.find(lost_line);
    if (flit != p->first_acquire.end()) {
      Cycle age = Log::cycle - flit->second;
      if (age >= window_lo && age <= window_hi) {
        p->least_busy = std::min(p->least_busy, p->busy.size());
        ++p->window_cycles;
        if (!out.arready) ++p->arready_low_cycles;
      }
    }
    if (out.rvalid && in.rready) p->last_r = Log::cycle;
  };
  info("%zu reads of %d lines on ID %s hold %d read trackers, their fence closed by a write whose W beat is held back",
       blockers.size(), held, id_list(blocker_ids).c_str(), held);
  info("ID %d reads %d lines and the home never answers line op %d (line 0x%llx); %zu reads of IDs 3 to 5 follow",
       x_id, x_lines, lost, (unsigned long long)lost_line, others.size());

  // Wait past the timeout window of the lost acquire
  if (!env.run_until([&] { return p->first_acquire.count(lost_line) != 0; }, 20000, "the acquire of the lost line op"))
    return;
  Cycle flit = p->first_acquire[lost_line];
  env.run(flit + window_hi + 100 - Log::cycle);
  info("lost acquire at cycle %llu on transaction 0x%02x, timeout due at cycles %llu to %llu", (unsigned long long)flit,
       p->lost_txn, (unsigned long long)(flit + window_lo), (unsigned long long)(flit + window_hi));
  info("at least %zu of %d read transaction IDs busy in that window; ARREADY low in %llu of its %llu cycles; "
       "%llu of %zu ARs accepted",
       p->least_busy, trackers, (unsigned long long)p->arready_low_cycles, (unsigned long long)p->window_cycles,
       (unsigned long long)env.axi.ar_count(), blockers.size() + 1 + others.size());
  if (p->window_cycles == 0 || p->least_busy < size_t(trackers))
    fail("the stimulus missed the case: only %zu of %d read transaction IDs were busy when the lost response timed out",
         p->least_busy, trackers);

  // Release the W beat, so that the reads of stream 1 can return
  Cycle released = Log::cycle;
  env.axi.wvalid_prob = 1.0;
  info("W beat released; ID %d has %d of %d beats", x_id, x->beats_received, x->len + 1);

  // Wait for every read, and describe where R stopped if it does
  const uint64_t kQuiet = 5000;
  while (!env.axi.idle()) {
    if (Log::cycle - std::max(p->last_r, released) > kQuiet) {
      int next = x->beats_received <= x->len ? x->beat_op[size_t(x->beats_received)] : -1;
      uint64_t next_line = x_line + uint64_t(std::max(next, 0));
      auto acquired = p->first_acquire.find(next_line);
      std::string next_state = acquired == p->first_acquire.end()
                                   ? "no ReadShared sent"
                                   : "ReadShared at cycle " + std::to_string(acquired->second);
      size_t blocked = std::count_if(blockers.begin(), blockers.end(), [](AxiRead* r) { return !r->done; });
      size_t waiting = std::count_if(others.begin(), others.end(), [](AxiRead* r) { return !r->done; });
      int evicted = 0;
      for (int l = 0; l < held; ++l) evicted += int(p->released.count(blocker_line + uint64_t(l)));
      fail("R stopped after cycle %llu: ID %d has %d of %d beats and waits for line op %d (line 0x%llx, %s); "
           "%zu of %zu reads of stream 1 and %zu of %zu reads of IDs 3 to 5 unanswered, the write %s; expected every "
           "beat, OKAY but for line op %d; ARREADY low since cycle %llu, CleanEvict sent for %d of the %d lines of "
           "stream 1",
           (unsigned long long)p->last_r, x_id, x->beats_received, x->len + 1, next, (unsigned long long)next_line,
           next_state.c_str(), blocked, blockers.size(), waiting, others.size(),
           gate->answered ? "answered" : "unanswered", lost, (unsigned long long)p->arready_low_since, evicted,
           held);
      return;
    }
    env.step();
  }
  info("every read answered by cycle %llu", (unsigned long long)p->last_r);

  // Check the burst line op by line op, then every other read
  for (int n = 0; n < x_lines; ++n) {
    int want = n == lost ? RESP_SLVERR : RESP_OKAY;
    int got = x->lines[size_t(n)].resp;
    if (got != want)
      fail("line op %d of ID %d answered %s, expected %s", n, x_id, got == RESP_OKAY ? "OKAY" : "SLVERR",
           want == RESP_OKAY ? "OKAY" : "SLVERR");
  }
  Cycle slverr = x->lines[size_t(lost)].first_beat;
  if (slverr < flit + window_lo)
    fail("SLVERR %llu cycles after the lost acquire, before the timeout", (unsigned long long)(slverr - flit));
  for (AxiRead* r : blockers) expect(!r->failed(), "every read of stream 1 answered OKAY");
  for (AxiRead* r : others) expect(!r->failed(), "every read of IDs 3 to 5 answered OKAY");
  expect(gate->answered && gate->bresp == RESP_OKAY, "the held write answered OKAY");
  info("line op %d answered SLVERR at cycle %llu, %llu cycles after its acquire; %llu R beats, %llu of them SLVERR",
       lost, (unsigned long long)slverr, (unsigned long long)(slverr - flit), (unsigned long long)env.axi.r_count(),
       (unsigned long long)env.axi.r_slverr());

  // Check the log and the quarantined tracker
  expect_csr(env, TCB_ERR_TYPE, TCB_ERR_VALID | TCB_ERR_TIMEOUT, "read timeout logged");
  expect_csr(env, TCB_ERR_ID, uint32_t(x_id), "ERR_ID holds the ARID");
  expect_csr(env, TCB_ERR_STREAM, uint32_t(x_id & 63), "ERR_STREAM holds the read's stream");
  expect_csr(env, TCB_ERR_ADDR_LO, uint32_t(lost_line * 64), "ERR_ADDR_LO holds the lost line");
  expect_csr(env, TCB_ERR_ADDR_HI, uint32_t((lost_line * 64) >> 32), "ERR_ADDR_HI holds the lost line");
  expect_csr(env, TCB_CNT_TIMEOUTS, 1, "CNT_TIMEOUTS counts one timeout");
  expect_csr(env, TCB_CNT_ERRORS, 1, "CNT_ERRORS counts the timeout only");
  expect(env.read_stream_errors() == 0, "a timed-out read leaves the stream error state alone");
  expect(p->withheld == 1 && p->busy.count(p->lost_txn) == 1, "one acquire and no CleanEvict for the lost line");
  expect((env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE) == 0, "STATUS.IDLE low with a quarantined read tracker");

  // Drain the write, then check what the home holds
  env.csr_write(TCB_CTRL, TCB_CTRL_DRAIN);
  env.run_until([&] { return !env.home.bridge_holds(gate_line); }, 20000, "the held write to be written back");
  env.axi.final_check();
  env.ref.final_check();
  env.csr_write(TCB_CTRL, 0);

  // Reset to end the quarantine, then read the lost line again
  env.home.acquire_hook = nullptr;
  env.monitor = nullptr;
  env.reset(4);
  AxiRead* again = env.axi.read_lines(x_id, lost_line * 64, 1);
  if (!wait_r(env, again, 20000)) return;
  expect(!again->failed(), "read of the lost line after reset answered OKAY");
  env.finish();
}

}  // namespace

TB_TEST(r_stall_lost_response, 400000) { r_stall_run(env, args, LostOp::FIRST); }

TB_TEST(r_stall_lost_middle, 400000) { r_stall_run(env, args, LostOp::MIDDLE); }

TB_TEST(r_stall_lost_last, 400000) { r_stall_run(env, args, LostOp::LAST); }

// Ops that reach a line before, across and after the late answer of its timed-out
// head, a write that acquires or, with +nosnoop, a WriteNoSnoop

TB_TEST(late_answer_chain, 800000) {
  env.axi.reads_built = true;
  env.reset(4);
  env.ref.faults_expected = true;
  const uint32_t kTimeout = 200;
  env.set_timeout(kTimeout);
  env.set_window(4);
  bool nosnoop = args.has("nosnoop");
  uint8_t user = nosnoop ? USER_NOSNOOP : 0;
  uint64_t x = nosnoop ? kReadNsLine + 8 : kDirected + 0x7000;
  const uint64_t late_delay = 3 * kTimeout + 150;
  Cycle decided = kNever;
  auto withhold = [&, x](const RequestInfo& r, Decision& d) {
    if (r.line != x || decided != kNever) return false;
    if (nosnoop && r.op != REL_WRITE_NO_SNOOP) return false;
    decided = Log::cycle;
    d.answer = Answer::LATE;
    d.late_delay = late_delay;
    d.late_answer = Answer::NORMAL;
    return true;
  };
  if (nosnoop)
    env.home.release_hook = withhold;
  else
    env.home.acquire_hook = withhold;

  // Queue writes and reads behind the head, some before its request reaches the home
  AxiWrite* head = env.axi.write_lines(0, x * 64, 1, user);
  std::vector<AxiWrite*> piled_writes;
  std::vector<AxiRead*> piled_reads;
  for (int k = 0; k < 6; ++k) {
    piled_writes.push_back(env.axi.write_lines(1 + k, x * 64, 1, user));
    piled_reads.push_back(env.axi.read_lines(16 + k, x * 64, 1, user));
  }
  if (!wait_b(env, head, 20000)) return;
  expect(head->bresp == RESP_SLVERR, "timed-out head answered SLVERR");
  if (decided == kNever) {
    fail("the head's request never reached the home");
    return;
  }
  Cycle answered = decided + late_delay;
  Cycle piled_before = 0;
  for (AxiWrite* w : piled_writes) piled_before += w->aw_cycle < decided;
  for (AxiRead* r : piled_reads) piled_before += r->ar_cycle < decided;
  info("head timed out, late answer due at cycle %llu, %llu of 12 piled ops accepted before its request reached the "
       "home",
       (unsigned long long)answered, (unsigned long long)piled_before);

  // Send one op every few cycles from shortly before the late answer until well after it
  env.run_until([&] { return Log::cycle + 40 >= answered; }, late_delay + 2000, "the late answer");
  std::vector<AxiWrite*> writes;
  std::vector<AxiRead*> reads;
  while (Log::cycle < answered + 240) {
    if ((writes.size() + reads.size()) % 2)
      reads.push_back(env.axi.read_lines(128 + int(reads.size() % 100), x * 64, 1, user));
    else
      writes.push_back(env.axi.write_lines(24 + int(writes.size() % 40), x * 64, 1, user));
    env.run(env.rng.range(3, 14));
  }
  if (!env.wait_axi_idle(40000)) return;

  // Every op piled behind the head fails, and the line serves ops again later
  for (AxiWrite* w : piled_writes) expect(w->bresp == RESP_SLVERR, "write piled behind the head answered SLVERR");
  for (AxiRead* r : piled_reads) expect(r->failed(), "read piled behind the head answered SLVERR");
  int before = 0, failed_before = 0, failed_after = 0, ok_after = 0;
  Cycle last_failed = 0;
  auto tally = [&](Cycle accepted, bool failed) {
    if (accepted < answered) {
      ++before;
      failed_before += failed;
      return;
    }
    if (failed) {
      ++failed_after;
      last_failed = std::max(last_failed, accepted - answered);
    } else {
      ++ok_after;
    }
  };
  for (AxiWrite* w : writes) tally(w->aw_cycle, w->bresp == RESP_SLVERR);
  for (AxiRead* r : reads) tally(r->ar_cycle, r->failed());
  info("%zu ops across the late answer: %d of %d failed before it, %d failed after it (the last %llu cycles after), "
       "%d OKAY",
       writes.size() + reads.size(), failed_before, before, failed_after, (unsigned long long)last_failed, ok_after);

  // The line works again once every failed tracker has left
  env.run_until([&] { return (env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE) != 0; }, 5000, "STATUS.IDLE after quarantine");
  env.clear_stream_errors(env.read_stream_errors());
  env.home.acquire_hook = nullptr;
  env.home.release_hook = nullptr;
  AxiWrite* again = env.axi.write_lines(0, x * 64, 1, user);
  AxiRead* read_again = env.axi.read_lines(16, x * 64, 1, user);
  if (!wait_b(env, again, 20000) || !wait_r(env, read_again, 20000)) return;
  expect(again->bresp == RESP_OKAY, "write after the chain drained answered OKAY");
  expect(!read_again->failed(), "read after the chain drained answered OKAY");
  env.finish();
}

// Reset under read traffic, and an AR in the first cycle after reset

TB_TEST(reset_under_reads, 2000000) {
  env.axi.reads_built = true;
  randomize_fabric(env, false);
  randomize_axi(env);
  env.axi.rready_prob = 0.7;
  env.reset(4);
  env.home.config.junk_credits_in_reset = true;
  Traffic t = read_traffic();
  for (int round = 0; round < 4 && !Log::failed; ++round) {
    read_cpu_traffic(env, 3, 0.03);
    env.set_window(uint32_t(env.rng.range(0, 30)));
    for (int b = 0; b < 200; ++b) {
      random_read(env, t);
      if (b % 2) random_write(env, t);
    }
    if (round == 3) break;
    env.run(env.rng.range(200, 3000));
    int cycles = int(env.rng.range(1, 20));
    info("round %d: reset for %d cycles with %zu reads and %zu writes outstanding", round, cycles,
         env.axi.outstanding_reads(), env.axi.outstanding_writes());
    env.reset(cycles);
  }
  env.wait_axi_idle(400000);
  env.finish();
}

TB_TEST(ar_first_cycle_after_reset, 200000) {
  env.axi.reads_built = true;
  env.reset(4);
  const int lengths[] = {1, 2, 5, 3};
  for (int round = 0; round < 4 && !Log::failed; ++round) {
    env.reset(lengths[round]);
    uint64_t line = kDirected + 0x5000 + round;
    // Even rounds: AR alone. Odd rounds: AW and AR of one ID to one line, both offered in the first cycle
    AxiWrite* w = round % 2 ? env.axi.write_lines(round, line * 64, 1) : nullptr;
    AxiRead* r = env.axi.read_lines(round, line * 64, 1);
    Cycle first = env.first_cycle;
    bool ar_first = false, aw_first = false;
    env.monitor = [&](const BridgeIn& in, const BridgeOut& out) {
      if (Log::cycle == first) {
        ar_first = in.arvalid && out.arready;
        aw_first = in.awvalid && out.awready;
      }
    };
    if (!wait_r(env, r, 20000)) return;
    env.monitor = nullptr;
    info("round %d: AR %s in the first cycle after reset%s", round, ar_first ? "accepted" : "not accepted",
         w ? (aw_first ? ", AW accepted too" : ", AW not accepted") : "");
    expect(!r->failed(), "first read answered OKAY");
    if (w) {
      if (!wait_b(env, w, 20000)) return;
      expect(w->bresp == RESP_OKAY, "first write answered OKAY");
      if (w->aw_cycle <= r->ar_cycle && read_line(r, 0) != w->spec.ops[0].data)
        fail("round %d: the AR accepted with or after the AW misses the write", round);
    } else {
      expect(read_line(r, 0) == env.ref.value(line), "first read returns the line");
    }
  }
  env.finish();
}

// Refused ARs: SLVERR beats in per-ID order

TB_TEST(refused_ar, 200000) {
  env.axi.reads_built = true;
  env.home.config.data_latency = {40, 60};
  env.reset(4);
  uint64_t base = kDirected + 0x6000;
  int id = 12;
  // Slow reads first, so that the refused ones would overtake them if allowed
  AxiRead* r0 = env.axi.read_lines(id, base * 64, 4);
  AxiRead* bad_burst = env.axi.read(id, (base + 8) * 64, 2, 6, 3, 0);
  AxiRead* r1 = env.axi.read_lines(id, (base + 4) * 64, 1);
  AxiRead* bad_wrap = env.axi.read(id, (base + 8) * 64, 2, 4, BURST_WRAP, 0);
  AxiRead* bad_wrap5 = env.axi.read(id, (base + 8) * 64, 5, 3, BURST_WRAP, 0);
  AxiRead* bad_size = env.axi.read(id, (base + 8) * 64, 0, 7, BURST_INCR, 0);
  // An atomic opcode on AR is ignored, so this is a normal read
  AxiRead* atop = env.axi.read(id, (base + 5) * 64, 0, 6, BURST_INCR, uint8_t(3 << kUserAtopShift));
  AxiRead* r2 = env.axi.read_lines(id, (base + 6) * 64, 2);
  AxiRead* other = env.axi.read(id + 1, (base + 9) * 64, 7, 6, 3, 0);
  env.wait_axi_idle(20000);
  std::vector<AxiRead*> order = {r0, bad_burst, r1, bad_wrap, bad_wrap5, bad_size, atop, r2};
  for (AxiRead* r : {bad_burst, bad_wrap, bad_wrap5, bad_size, other}) {
    expect(r->done && r->beats_received == r->len + 1, "refused read gets ARLEN + 1 beats");
    bool all = std::all_of(r->resp.begin(), r->resp.end(), [](int v) { return v == RESP_SLVERR; });
    if (!all) fail("refused read (burst %d, size %d, len %d) has a beat that is not SLVERR", r->burst, r->size, r->len);
  }
  for (AxiRead* r : {r0, r1, atop, r2}) expect(!r->failed(), "normal reads around them answered OKAY");
  for (size_t k = 1; k < order.size(); ++k)
    if (order[k]->first_r_cycle <= order[k - 1]->last_r_cycle)
      fail("read %zu of ID %d answered at cycle %llu, before read %zu finished at %llu", k, id,
           (unsigned long long)order[k]->first_r_cycle, k - 1, (unsigned long long)order[k - 1]->last_r_cycle);
  expect(env.read_stream_errors() == 0, "refused reads leave the stream error state alone");
  info("5 refused reads answered SLVERR with zero data, in ID order with 4 normal reads");
  env.finish();
}

// Read throughput at 100-cycle memory latency

TB_TEST(perf_read, 400000) {
  env.axi.reads_built = true;
  target_home(env);
  env.reset(4);
  uint64_t lines = args.get_int("lines", 20000);
  uint64_t base = 0x60000000ull >> 6;
  for (uint64_t l = 0; l < lines; l += 16)
    env.axi.read_lines(0, (base + l) * 64, int(std::min<uint64_t>(16, lines - l)));

  // Count where the cycles go: R idle, and reads in flight at the fabric
  uint64_t r_idle = 0, in_flight = 0, in_flight_sum = 0, samples = 0, most = 0;
  env.monitor = [&](const BridgeIn& in, const BridgeOut& out) {
    in_flight += out.racq.valid;
    in_flight -= in.dat_valid;
    most = std::max(most, in_flight);
    if (env.axi.r_count() > 0 && env.axi.r_count() < lines) {
      r_idle += !(out.rvalid && in.rready);
      in_flight_sum += in_flight;
      ++samples;
    }
  };
  env.wait_axi_idle(lines * 20);
  env.monitor = nullptr;
  if (Log::failed) return;
  double cycles = double(env.axi.last_r_cycle() - env.axi.first_ar_cycle() + 1);
  double rate = double(lines) / cycles;
  printf("perf_read: %.3f lines/cycle (target 0.9), %llu lines in %.0f cycles\n", rate, (unsigned long long)lines,
         cycles);
  printf("measure: %llu cycles without an R beat between the first and the last, %.1f reads at the fabric on "
         "average, %llu at most, first AR at cycle %llu, first R beat %llu cycles later\n",
         (unsigned long long)r_idle, samples ? double(in_flight_sum) / double(samples) : 0.0,
         (unsigned long long)most, (unsigned long long)env.axi.first_ar_cycle(),
         (unsigned long long)(env.axi.last_r_cycle() - env.axi.first_ar_cycle() + 1 - lines - r_idle));
  env.finish();
  if (rate < 0.9) fail("read throughput %.3f lines per cycle is below the target of 0.9", rate);
}

// DR-6: writes and reads at the same time, each offered one line per cycle

TB_TEST(dr6_writes_reads, 600000) {
  env.axi.reads_built = true;
  target_home(env);
  env.reset(4);
  env.set_ring(0, 0, 7);
  for (int s = 1; s < 64; ++s) env.set_ring(s, 128 + 4 * (s - 1), 2);
  uint64_t lines = args.get_int("lines", 20000);
  uint64_t write_base = 0x40000000ull >> 6;
  uint64_t read_base = 0x60000000ull >> 6;
  for (uint64_t l = 0; l < lines; l += 16) {
    int n = int(std::min<uint64_t>(16, lines - l));
    env.axi.write_lines(0, (write_base + l) * 64, n);
    env.axi.read_lines(1, (read_base + l) * 64, n);
  }
  env.wait_axi_idle(lines * 20);
  if (Log::failed) return;
  double write_cycles = double(env.axi.last_b_cycle() - env.axi.first_aw_cycle() + 1);
  double read_cycles = double(env.axi.last_r_cycle() - env.axi.first_ar_cycle() + 1);
  double write_rate = double(lines) / write_cycles;
  double read_rate = double(lines) / read_cycles;
  // The write and read targets of 0.9 both describe this traffic; the budget of 1.0 each is reported only
  printf("perf_dr6: writes %.3f lines/cycle (target 0.9), reads %.3f lines/cycle (target 0.9), budget 1.0 each, "
         "%llu lines of each\n",
         write_rate, read_rate, (unsigned long long)lines);
  env.finish();
  if (write_rate < 0.9) fail("write throughput %.3f lines per cycle with reads running is below 0.9", write_rate);
  if (read_rate < 0.9) fail("read throughput %.3f lines per cycle with writes running is below 0.9", read_rate);
}

// Snoop answer time while acquire and release credits are withheld for long stretches

TB_TEST(snoop_bound_credit_stall, 1500000) {
  HomeConfig& c = env.home.config;
  c.credits[CC_DAT] = 9;
  c.credits[CC_SNPRSP] = 8;
  c.credit_latency = {2, 4};
  c.cpu_latency = {1, 1};
  c.cpus = 4;
  env.reset(4);
  uint64_t base = kDirected + 0x8000;
  for (int round = 0; round < 8 && !Log::failed; ++round) {
    // Commit 64 lines and keep them in the window
    env.set_window(4000);
    uint64_t first = base + round * 256;
    for (int b = 0; b < 8; ++b) env.axi.write_lines(b % 4, (first + 8 * b) * 64, 8);
    env.wait_axi_idle(50000);

    // Withhold both request classes, then queue WriteBacks and acquires behind them
    Cycle until = Log::cycle + 600 + 100 * uint64_t(round % 3);
    env.home.stall_credits(CC_ACQ, until);
    env.home.stall_credits(CC_REL, until);
    env.csr_write(TCB_CTRL, TCB_CTRL_DRAIN);
    for (int b = 0; b < 8; ++b) env.axi.write_lines(4 + b % 4, (first + 128 + 8 * b) * 64, 8);

    // Four CPUs snoop the held lines back to back meanwhile
    for (int cpu = 0; cpu < 4; ++cpu)
      for (int k = 0; k < 16; ++k) {
        CpuOp op;
        op.kind = k % 4 == 3 ? CpuOp::STORE : CpuOp::LOAD;
        op.line = first + ((cpu * 16 + k) * 37 + round) % 64;
        op.mask = 0xffull;
        env.home.cpu_op(cpu, op);
      }
    uint64_t snoops = env.home.stats.snoops;
    env.run_until([&] { return env.home.cpus_idle(); }, 50000, "the CPU snoops");
    uint64_t during = env.home.stats.snoops - snoops;
    info("round %d: %llu snoops while request credits were withheld until cycle %llu (now %llu), max answer %llu "
         "cycles",
         round, (unsigned long long)during, (unsigned long long)until, (unsigned long long)Log::cycle,
         (unsigned long long)env.home.stats.max_snoop_latency);
    if (env.home.stats.max_snoop_latency > 8)
      fail("round %d: a snoop was answered after %llu cycles with request credits withheld", round,
           (unsigned long long)env.home.stats.max_snoop_latency);
    expect(Log::cycle < until, "the snoops finished while the request credits were still withheld");
    env.run_until([&] { return Log::cycle >= until; }, 5000, "the end of the credit stall");
    env.wait_axi_idle(50000);
    env.run_until([&] { return env.home.quiet() && (env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE); }, 20000,
                  "the drain");
    env.csr_write(TCB_CTRL, 0);
  }
  env.finish();
  printf("snoop_bound_credit_stall: max %llu cycles (target 8)\n", (unsigned long long)env.home.stats.max_snoop_latency);
  if (env.home.stats.max_snoop_latency > 8)
    fail("a snoop was answered after %llu cycles", (unsigned long long)env.home.stats.max_snoop_latency);
}

}  // namespace tb
