// Top-level tests of the write path
#include "tests.h"

#include <algorithm>
#include <memory>
#include <set>

namespace tb {

namespace {

// Address map of the tests: a coherent region that crosses a 4 KB boundary,
// a no-snoop region that the CPUs read uncached, and a page of flags
constexpr uint64_t kRegionLine = 0x10000C00ull >> 6;
constexpr int kRegionLines = 64;
constexpr uint64_t kNsLine = 0x20000000ull >> 6;
constexpr int kNsLines = 16;
constexpr uint64_t kFlagLine = 0x30000000ull >> 6;

Traffic default_traffic() {
  Traffic t;
  t.ids = {0, 1, 2, 3, 4, 5, 6, 7, 64, 65, 66, 67};
  t.region_line = kRegionLine;
  t.region_lines = kRegionLines;
  t.ns_line = kNsLine;
  t.ns_lines = kNsLines;
  return t;
}

void cpu_traffic(Env& env, int cpus, double rate) {
  env.home.config.cpus = cpus;
  env.home.config.cpu_op_prob = rate;
  env.home.config.cpu_lines.clear();
  for (int l = 0; l < kRegionLines; ++l) env.home.config.cpu_lines.push_back(kRegionLine + l);
  env.home.config.cpu_uncached_lines.clear();
  for (int l = 0; l < kNsLines; ++l) env.home.config.cpu_uncached_lines.push_back(kNsLine + l);
}

void expect(bool ok, const char* what) {
  if (!ok) fail("check failed: %s", what);
}

void expect_csr(Env& env, uint16_t addr, uint32_t want, const char* what) {
  uint32_t got = env.csr_read(addr);
  if (got != want) fail("check failed: %s: offset 0x%03x reads 0x%08x, expected 0x%08x", what, addr, got, want);
}

// Field of a line as a little-endian integer
uint64_t field(const Line& l, int offset, int bytes) {
  uint64_t v = 0;
  for (int b = 0; b < bytes; ++b) v |= uint64_t(l[offset + b]) << (8 * b);
  return v;
}

}  // namespace

// Plusargs

Args::Args(int argc, char** argv) {
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    if (a.size() < 2 || a[0] != '+') continue;
    size_t eq = a.find('=');
    if (eq == std::string::npos)
      values_[a.substr(1)] = "1";
    else
      values_[a.substr(1, eq - 1)] = a.substr(eq + 1);
  }
}

std::string Args::get(const std::string& key, const std::string& fallback) const {
  auto it = values_.find(key);
  return it == values_.end() ? fallback : it->second;
}

uint64_t Args::get_int(const std::string& key, uint64_t fallback) const {
  auto it = values_.find(key);
  return it == values_.end() ? fallback : strtoull(it->second.c_str(), nullptr, 0);
}

std::vector<TestEntry>& test_registry() {
  static std::vector<TestEntry> registry;
  return registry;
}

// Helpers

Line cpu_load(Env& env, int cpu, uint64_t line, bool uncached) {
  auto result = std::make_shared<std::pair<bool, Line>>();
  CpuOp op;
  op.kind = uncached ? CpuOp::UNCACHED_LOAD : CpuOp::LOAD;
  op.line = line;
  op.on_done = [result](const Line& v) {
    result->first = true;
    result->second = v;
  };
  env.home.cpu_op(cpu, op);
  env.run_until([result] { return result->first; }, 50000, "a CPU load");
  return result->second;
}

bool cpu_store(Env& env, int cpu, uint64_t line, Mask mask, Line* seen, uint64_t max_cycles) {
  auto result = std::make_shared<std::pair<bool, Line>>();
  CpuOp op;
  op.kind = CpuOp::STORE;
  op.line = line;
  op.mask = mask;
  op.on_done = [result](const Line& v) {
    result->first = true;
    result->second = v;
  };
  env.home.cpu_op(cpu, op);
  if (!env.run_until([result] { return result->first; }, max_cycles, "a CPU store")) return false;
  if (seen) *seen = result->second;
  return true;
}

bool wait_b(Env& env, AxiWrite* w, uint64_t max_cycles) {
  return env.run_until([w] { return w->answered; }, max_cycles, "a write response");
}

uint64_t wrap_address(Rng& rng, uint64_t first, uint64_t end, int len, int& size) {
  // Narrow the beats until an aligned container fits, since a region may be
  // smaller than the container or not aligned to it
  uint64_t wrap = uint64_t(len + 1) << size;
  uint64_t low = (first + wrap - 1) / wrap * wrap;
  while (size > 0 && low + wrap > end) {
    --size;
    wrap >>= 1;
    low = (first + wrap - 1) / wrap * wrap;
  }
  uint64_t lower = low + wrap * rng.range(0, (end - wrap - low) / wrap);
  return lower + (1ull << size) * rng.range(0, len);
}

AxiWrite* random_write(Env& env, const Traffic& t) {
  Rng& r = env.rng;
  int id = r.pick(t.ids);
  uint8_t user = uint8_t(r.range(0, 3) << kUserClassShift);
  bool ns = t.ns_lines > 0 && r.chance(t.nosnoop);
  if (r.chance(t.relaxed)) user |= USER_RELAXED;
  if (ns) user |= USER_NOSNOOP;
  uint64_t base = ns ? t.ns_line : t.region_line;
  int lines = ns ? t.ns_lines : t.region_lines;
  uint64_t first = base * 64;
  uint64_t end = (base + lines) * 64;

  double m = double(r.range(0, 999)) / 1000.0;
  StrobeMode mode = m < 0.5 ? STROBE_FULL : m < 0.85 ? STROBE_RANDOM : m < 1.0 - t.empty ? STROBE_SPARSE : STROBE_EMPTY;

  double kind = double(r.range(0, 999)) / 1000.0;
  if (ns || kind < 0.45) {
    // INCR of full beats
    int n = int(r.range(1, std::min(t.max_lines, lines)));
    uint64_t start = base + r.range(0, lines - n);
    return env.axi.write(id, start * 64, n - 1, 6, BURST_INCR, user, mode, t.outside_lane);
  }
  if (kind < 0.65) {
    // Narrow INCR, possibly unaligned
    int size = int(r.range(0, 5));
    uint64_t bytes = 1ull << size;
    uint64_t most = std::min<uint64_t>(160, uint64_t(lines) * 64) / bytes;
    int len = int(r.range(0, std::min<uint64_t>(255, most - 1)));
    uint64_t total = uint64_t(len + 1) * bytes;
    uint64_t addr = r.range(first, end - total - bytes);
    return env.axi.write(id, addr, len, size, BURST_INCR, user, mode, t.outside_lane);
  }
  if (kind < 0.85) {
    // WRAP, which may start in the middle of a line
    static const int lens[] = {1, 3, 7, 15};
    int size = int(r.range(0, 6));
    int len = lens[r.range(0, 3)];
    uint64_t addr = wrap_address(r, first, end, len, size);
    return env.axi.write(id, addr, len, size, BURST_WRAP, user, mode, t.outside_lane);
  }
  // FIXED: every beat to one address
  int size = int(r.range(0, 6));
  uint64_t bytes = 1ull << size;
  int len = int(r.range(0, 15));
  uint64_t line = base + r.range(0, lines - 1);
  uint64_t addr = line * 64 + bytes * r.range(0, 64 / bytes - 1);
  if (size < 6 && r.chance(0.2)) addr += r.range(0, bytes - 1);
  return env.axi.write(id, addr, len, size, BURST_FIXED, user, mode, t.outside_lane);
}

void randomize_fabric(Env& env, bool faults) {
  Rng& r = env.rng;
  HomeConfig& c = env.home.config;
  c.grant_latency = {2, r.range(4, 60)};
  c.data_latency = {4, r.range(8, 80)};
  c.wback_latency = {1, 20};
  c.nscomp_latency = {1, 20};
  c.credit_latency = {1, 4};
  c.request_delay = {0, r.range(0, 4)};
  c.ack_delay = {0, r.range(0, 3)};
  c.cpu_latency = {1, r.range(2, 12)};
  c.stall_prob = 0.01;
  c.stall_length = {4, 40};
  c.retry_prob = 0.04;
  // More acquire credits than CREDIT_RESERVE, which holds some back for the latency class
  c.credits[CC_ACQ] = int(r.range(4, 16));
  c.credits[CC_REL] = int(r.range(2, 16));
  c.credits[CC_ACK] = int(r.range(2, 16));
  c.credits[CC_SNPRSP] = int(r.range(8, 16));
  c.credits[CC_DAT] = int(r.range(9, 16));
  if (faults) {
    c.error_prob = 0.002;
    c.error_data_prob = 0.002;
  }
  info("fabric: grant up to %llu, data up to %llu, credits acq %d rel %d ack %d snprsp %d dat %d",
       (unsigned long long)c.grant_latency.hi, (unsigned long long)c.data_latency.hi, c.credits[CC_ACQ],
       c.credits[CC_REL], c.credits[CC_ACK], c.credits[CC_SNPRSP], c.credits[CC_DAT]);
}

void randomize_axi(Env& env) {
  Rng& r = env.rng;
  env.axi.bready_prob = 0.5 + 0.1 * double(r.range(0, 5));
  env.axi.wvalid_prob = 0.6 + 0.1 * double(r.range(0, 4));
  env.axi.awvalid_prob = 0.6 + 0.1 * double(r.range(0, 4));
  env.axi.early_w_prob = 0.1;
  env.axi.max_outstanding = 100;
}

// Reset the bridge with new credit counts and the fabric as configured
static void restart(Env& env) {
  env.reset(4);
}

// Random traffic with CPU agents on the same lines

TB_TEST(random_writes, 3000000) {
  uint64_t bursts = args.get_int("bursts", 600);
  int segments = int(args.get_int("segments", 3));
  uint64_t seed = args.get_int("seed", 1);
  for (int segment = 0; segment < segments; ++segment) {
    // Each segment has its own seed, fabric and pacing, and ends with a drain
    env.rng.seed(seed * 1000 + segment);
    randomize_fabric(env, false);
    randomize_axi(env);
    restart(env);
    cpu_traffic(env, int(env.rng.range(2, 4)), 0.03);
    uint32_t window = uint32_t(env.rng.range(0, 40));
    uint32_t backoff = uint32_t(env.rng.range(1, 32));
    env.set_window(window);
    env.set_backoff(backoff);
    info("segment %d: window %u, backoff %u, %d CPU agents, %llu bursts", segment, window, backoff,
         env.home.config.cpus, (unsigned long long)bursts);

    // Directed: one line written by three streams, partial masks, back to back
    uint64_t line = kRegionLine + 5 + segment;
    env.axi.write(1, line * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM);
    env.axi.write(2, line * 64 + 8, 3, 3, BURST_INCR, 0, STROBE_FULL);
    env.axi.write(3, line * 64, 0, 6, BURST_INCR, USER_RELAXED, STROBE_RANDOM);
    env.axi.write(1, line * 64, 0, 6, BURST_INCR, 0, STROBE_FULL);

    // Directed: a full line, then partial writes on top in the same stream
    env.axi.write_lines(4, (kRegionLine + 40) * 64, 2);
    env.axi.write(4, (kRegionLine + 41) * 64 + 4, 1, 2, BURST_INCR, 0, STROBE_FULL);

    Traffic t = default_traffic();
    for (uint64_t b = 0; b < bursts; ++b) random_write(env, t);
    env.wait_axi_idle(1000000);
    env.finish();
  }
}

// A partial write to a line that a CPU holds dirty

TB_TEST(partial_write_cpu_dirty, 400000) {
  restart(env);
  env.home.config.cpus = 3;
  env.set_window(8);

  for (int round = 0; round < 24 && !Log::failed; ++round) {
    uint64_t line = kRegionLine + round;
    int owner = round % 3;

    // CPU takes the line in M with a store, sometimes a second CPU shares it first
    if (round % 4 == 1) cpu_load(env, (owner + 1) % 3, line);
    cpu_store(env, owner, line, 0x00ff00ff00ff00ffull >> (round % 8));
    if (round % 4 == 2) cpu_store(env, owner, line, 0xff00000000000000ull);
    Line before = env.home.coherent_value(line);

    // Partial AXI write, narrow or with sparse strobes
    AxiWrite* w;
    if (round % 2)
      w = env.axi.write(round % 4, line * 64 + 16, 3, 2, BURST_INCR, 0, STROBE_FULL);
    else
      w = env.axi.write(round % 4, line * 64, 0, 6, BURST_INCR, 0, STROBE_SPARSE);
    // A racing CPU store in some rounds
    if (round % 3 == 0) {
      CpuOp op;
      op.kind = CpuOp::STORE;
      op.line = line;
      op.mask = 0x0f;
      env.home.cpu_op((owner + 2) % 3, op);
    }
    if (!wait_b(env, w, 20000)) return;
    expect(w->bresp == RESP_OKAY, "partial write answered OKAY");

    // Another CPU reads the merge of the dirty copy and the write
    Line seen = cpu_load(env, (owner + 1) % 3, line);
    const LineOpSpec& op = w->spec.ops[0];
    if (round % 3 != 0) {
      Line want = merge(before, op.data, op.mask);
      if (seen != want) fail("line 0x%llx after the partial write:%s", (unsigned long long)line, diff_lines(seen, want).c_str());
    } else if (!equal_under(seen, op.data, op.mask & ~0x0full) ) {
      // The racing store may land before or after the write, but the write's other bytes are there
      fail("line 0x%llx lost bytes of the partial write", (unsigned long long)line);
    }
  }
  env.finish();
}

// A 4 KB buffer across a page, then a flag and an MSI

static void flag_msi_round(Env& env, int round, uint64_t data_line, bool expect_ok) {
  const int kLines = 64;
  uint64_t flag_line = kFlagLine + round;
  uint64_t msi_line = kNsLine + round;

  // Buffer as bursts of 16 lines, flag as an 8-byte write, MSI as a no-snoop write
  std::vector<AxiWrite*> data;
  for (int b = 0; b < kLines / 16; ++b) data.push_back(env.axi.write_lines(0, (data_line + 16 * b) * 64, 16));
  AxiWrite* flag = env.axi.write(0, flag_line * 64 + 8, 0, 3, BURST_INCR, 0, STROBE_FULL);
  AxiWrite* msi = env.axi.write(0, msi_line * 64, 0, 2, BURST_INCR, USER_NOSNOOP, STROBE_FULL);
  Line flag_data = flag->spec.ops[0].data;
  Line msi_data = msi->spec.ops[0].data;
  uint64_t flag_value = field(flag_data, 8, 8);
  uint32_t msi_value = uint32_t(field(msi_data, 0, 4));

  // CPU 0 polls the flag, CPU 1 polls the MSI, both then read the buffer
  auto check_buffer = [&](int cpu) {
    for (int l = 0; l < kLines && !Log::failed; ++l) {
      Line v = cpu_load(env, cpu, data_line + l);
      const LineOpSpec& op = data[l / 16]->spec.ops[l % 16];
      if (!equal_under(v, op.data, op.mask))
        fail("round %d: %s saw the flag or MSI but line %d of the buffer is stale", round, cpu ? "cpu1" : "cpu0", l);
    }
  };
  if (expect_ok) {
    bool flag_seen = false;
    bool msi_seen = false;
    Cycle start = Log::cycle;
    while (!Log::failed && !(flag_seen && msi_seen)) {
      if (!flag_seen && field(cpu_load(env, 0, flag_line), 8, 8) == flag_value) {
        flag_seen = true;
        check_buffer(0);
      }
      if (!msi_seen && uint32_t(field(cpu_load(env, 1, msi_line, true), 0, 4)) == msi_value) {
        msi_seen = true;
        check_buffer(1);
        if (field(cpu_load(env, 1, flag_line), 8, 8) != flag_value) fail("round %d: MSI seen before the flag", round);
      }
      if (Log::cycle - start > 200000) {
        fail("round %d: the flag or the MSI never became visible", round);
        return;
      }
    }
  }
  for (AxiWrite* w : data) wait_b(env, w, 200000);
  wait_b(env, flag, 200000);
  wait_b(env, msi, 200000);
  if (expect_ok)
    for (AxiWrite* w : data) expect(w->bresp == RESP_OKAY, "buffer answered OKAY");
}

TB_TEST(flag_msi_after_page, 2000000) {
  restart(env);
  env.home.config.cpus = 2;
  randomize_axi(env);
  // Buffer at 0x...800 so that its 64 lines cross a 4 KB boundary
  uint64_t data_line = 0x10020800ull >> 6;
  const uint32_t windows[] = {0, 16, 300, 4};
  for (int round = 0; round < 4 && !Log::failed; ++round) {
    env.set_window(windows[round]);
    if (round == 3) {
      env.home.config.stall_prob = 0.02;
      env.home.config.request_delay = {0, 6};
    }
    info("round %d, window %u", round, windows[round]);
    flag_msi_round(env, round, data_line + 64 * round, true);
  }
  env.finish();
}

// DR-12: an Error on a line in the middle of a buffer before a flag and MSI

static void error_round(Env& env, bool data_error, uint64_t buffer_line, int round) {
  uint64_t bad_line = buffer_line + 10;
  bool injected = false;
  env.home.acquire_hook = [&injected, bad_line, data_error](const RequestInfo& r, Decision& d) {
    if (r.line != bad_line || injected) return false;
    injected = true;
    d.answer = data_error ? Answer::ERROR_DATA : Answer::ERROR;
    return true;
  };
  env.ref.faults_expected = true;

  // Buffer in bursts of 8 lines; the error line is partial so it is a ReadUnique
  std::vector<AxiWrite*> bursts;
  for (int b = 0; b < 8; ++b) {
    if (b == 1) {
      bursts.push_back(env.axi.write_lines(0, (buffer_line + 8) * 64, 2));
      bursts.push_back(env.axi.write(0, bad_line * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM));
      bursts.push_back(env.axi.write_lines(0, (buffer_line + 11) * 64, 5));
      continue;
    }
    bursts.push_back(env.axi.write_lines(0, (buffer_line + 8 * b) * 64, 8));
  }
  AxiWrite* flag = env.axi.write(0, (kFlagLine + 8 + round) * 64, 0, 3, BURST_INCR, 0, STROBE_FULL);
  AxiWrite* msi = env.axi.write(0, (kNsLine + 8 + round) * 64, 0, 2, BURST_INCR, USER_NOSNOOP, STROBE_FULL);
  uint64_t ns_before = env.home.stats.write_no_snoops;

  // The CPU polls the flag meanwhile: it must never see it
  for (int poll = 0; poll < 40 && !Log::failed; ++poll) {
    Line v = cpu_load(env, 0, kFlagLine + 8 + round);
    if (equal_under(v, flag->spec.ops[0].data, flag->spec.ops[0].mask)) fail("the flag became visible after a lost line");
    env.run(20);
  }
  if (!env.wait_axi_idle(200000)) return;

  expect(bursts[0]->bresp == RESP_OKAY, "lines 0 to 7 answered OKAY");
  expect(bursts[1]->bresp == RESP_OKAY, "lines 8 and 9 answered OKAY");
  expect(bursts[2]->bresp == RESP_SLVERR, "the failed line answered SLVERR");
  for (size_t b = 3; b < bursts.size(); ++b) expect(bursts[b]->bresp == RESP_SLVERR, "younger lines answered SLVERR");
  expect(flag->bresp == RESP_SLVERR, "flag answered SLVERR");
  expect(msi->bresp == RESP_SLVERR, "MSI answered SLVERR");
  expect(env.home.stats.write_no_snoops == ns_before, "no WriteNoSnoop for the MSI");

  // Log, interrupt and stream error
  uint32_t type = env.csr_read(TCB_ERR_TYPE);
  uint32_t want_type = data_error ? TCB_ERR_DATA : TCB_ERR_FABRIC;
  if (type != (TCB_ERR_VALID | want_type)) fail("ERR_TYPE reads 0x%08x, expected 0x%08x", type, TCB_ERR_VALID | want_type);
  expect_csr(env, TCB_ERR_STREAM, 0, "ERR_STREAM is 0");
  expect_csr(env, TCB_ERR_ID, 0, "ERR_ID is 0");
  uint64_t addr = env.csr_read(TCB_ERR_ADDR_LO) | (uint64_t(env.csr_read(TCB_ERR_ADDR_HI)) << 32);
  if (addr != bad_line * 64) fail("ERR_ADDR reads 0x%llx, expected 0x%llx", (unsigned long long)addr, (unsigned long long)(bad_line * 64));
  env.csr_write(TCB_CTRL, TCB_CTRL_IRQ_EN);
  env.run(2);
  expect(env.last_out.irq, "irq high with a logged error and IRQ_EN");
  env.csr_write(TCB_ERR_TYPE, TCB_ERR_VALID);
  env.run(2);
  expect(!env.last_out.irq, "irq low after the log is cleared");
  expect_csr(env, TCB_ERR_TYPE, 0, "clearing the log zeroes ERR_TYPE");
  expect_csr(env, TCB_ERR_ADDR_LO, 0, "clearing the log zeroes ERR_ADDR_LO");
  expect_csr(env, TCB_ERR_ADDR_HI, 0, "clearing the log zeroes ERR_ADDR_HI");
  env.csr_write(TCB_CTRL, 0);

  uint64_t errors = env.read_stream_errors();
  if (errors != 1) fail("STREAM_ERR reads 0x%016llx, expected stream 0 only", (unsigned long long)errors);
  if (errors != env.ref.stream_error_bits())
    fail("STREAM_ERR 0x%016llx differs from the reference 0x%016llx", (unsigned long long)errors,
         (unsigned long long)env.ref.stream_error_bits());

  // Software clears the error and the stream works again
  env.clear_stream_errors(1);
  expect(env.read_stream_errors() == 0, "STREAM_ERR cleared");
  env.home.acquire_hook = nullptr;
  flag_msi_round(env, 8 + round, buffer_line, true);
}

TB_TEST(error_mid_stream, 1500000) {
  restart(env);
  env.home.config.cpus = 2;
  env.set_window(4);
  error_round(env, false, 0x10040000ull >> 6, 0);
  if (!Log::failed) error_round(env, true, 0x10050000ull >> 6, 1);
  if (!Log::failed) {
    uint32_t errors = env.csr_read(TCB_CNT_ERRORS);
    if (errors != 2) fail("CNT_ERRORS reads %u, expected 2 logged errors", errors);
  }
  env.finish();
}

// Reset with every write tracker busy

TB_TEST(reset_all_busy, 600000) {
  restart(env);
  int trackers = env.dut.num_wt();
  env.home.config.junk_credits_in_reset = true;

  // Grants are withheld, so every tracker holds an outstanding acquire
  env.home.acquire_hook = [](const RequestInfo&, Decision& d) {
    d.latency = 1000000;
    return true;
  };
  env.set_timeout(0);
  // Latency-class writes first, so that class reservations cannot keep a tracker free
  for (int l = 0; l < 4; ++l)
    env.axi.write_lines(40 + l, ((0x11000000ull >> 6) + 32 * 64 + l) * 64, 1, uint8_t(3 << kUserClassShift));
  for (int s = 0; s < 32; ++s)
    for (int l = 0; l < 8; ++l) env.axi.write_lines(s, ((0x11000000ull >> 6) + s * 64 + l) * 64, 1);
  env.run_until([&] { return env.home.stats.acquires >= uint64_t(trackers); }, 50000, "every write tracker to acquire");
  env.run(200);
  info("%llu acquires outstanding, %llu AW accepted, resetting", (unsigned long long)env.home.stats.acquires,
       (unsigned long long)env.axi.aw_count());
  expect(env.home.stats.acquires == uint64_t(trackers), "one acquire per write tracker");
  expect((env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE) == 0, "STATUS.IDLE low while busy");

  env.home.acquire_hook = nullptr;
  env.reset(7);

  // The bridge comes back empty with reset values
  expect(env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE, "STATUS.IDLE after reset");
  expect_csr(env, TCB_TIMEOUT, TCB_TIMEOUT_RESET, "TIMEOUT back to its reset value");
  expect_csr(env, TCB_CNT_COMMITS, 0, "CNT_COMMITS back to zero");

  // Same lines again, with CPU traffic on them
  env.home.config.junk_credits_in_reset = false;
  cpu_traffic(env, 2, 0.02);
  Traffic t = default_traffic();
  t.region_line = 0x11000000ull >> 6;
  t.region_lines = 64;
  env.home.config.cpu_lines.clear();
  for (int l = 0; l < 64; ++l) env.home.config.cpu_lines.push_back(t.region_line + l);
  for (int b = 0; b < 300; ++b) random_write(env, t);
  env.wait_axi_idle(400000);
  env.finish();
}

// Reset in the middle of random traffic, three times

TB_TEST(reset_mid_traffic, 2000000) {
  randomize_fabric(env, false);
  randomize_axi(env);
  restart(env);
  env.home.config.junk_credits_in_reset = true;
  Traffic t = default_traffic();
  for (int round = 0; round < 4 && !Log::failed; ++round) {
    cpu_traffic(env, 3, 0.03);
    env.set_window(uint32_t(env.rng.range(0, 30)));
    for (int b = 0; b < 250; ++b) random_write(env, t);
    if (round == 3) break;
    uint64_t when = env.rng.range(200, 3000);
    env.run(when);
    int cycles = int(env.rng.range(1, 20));
    info("round %d: reset for %d cycles with %zu writes outstanding", round, cycles, env.axi.outstanding_writes());
    env.reset(cycles);
  }
  env.wait_axi_idle(400000);
  env.finish();
}

// An AW and an APB access in the first cycle after reset

TB_TEST(first_cycle_after_reset, 100000) {
  restart(env);
  const int lengths[] = {1, 2, 5, 3};
  for (int round = 0; round < 4 && !Log::failed; ++round) {
    // Access phase in the first cycle (setup in the last reset cycle), or setup in it
    bool access_first = round % 2 == 0;
    bool write_first = round == 2;
    ApbOp* apb = nullptr;
    env.reset(lengths[round], [&] {
      if (access_first) {
        apb = write_first ? env.apb.write(TCB_WINDOW, 7) : env.apb.read(TCB_VERSION);
        env.apb.setup_now = true;
      }
    });
    if (!access_first) apb = env.apb.write(TCB_WINDOW, 5);
    AxiWrite* w = env.axi.write_lines(round, (kRegionLine + round) * 64, 1);
    Cycle first = env.first_cycle;
    bool aw_first = false;
    env.monitor = [&](const BridgeIn& in, const BridgeOut& out) {
      if (Log::cycle == first) aw_first = in.awvalid && out.awready;
    };
    env.run(3);
    env.monitor = nullptr;
    if (!aw_first) fail("round %d: AWREADY low in the first cycle after reset", round);
    if (access_first) {
      // An access set up in reset is not performed, and PRDATA reads zero until the first read
      if (!apb->done || apb->done_cycle != first)
        fail("round %d: APB %s set up in reset did not complete in the first cycle", round, write_first ? "write" : "read");
      else if (!write_first && apb->rdata != 0)
        fail("round %d: APB read set up in reset returned 0x%08x", round, apb->rdata);
      if (write_first) expect_csr(env, TCB_WINDOW, TCB_WINDOW_RESET, "WINDOW kept by a write set up in reset");
      else expect_csr(env, TCB_VERSION, TCB_VERSION_VALUE, "VERSION read after reset");
    } else {
      if (!apb->done || apb->done_cycle != first + 1) fail("round %d: APB write did not complete in the second cycle", round);
      expect_csr(env, TCB_WINDOW, 5, "WINDOW written right after reset");
    }
    if (!wait_b(env, w, 20000)) return;
    expect(w->bresp == RESP_OKAY, "first write answered OKAY");
    Line v = cpu_load(env, 0, kRegionLine + round);
    expect(v == w->spec.ops[0].data, "first write visible to a CPU");
  }
  env.finish();
}

// DR-1: a WriteBack crossing a snoop while the request channel is backpressured

TB_TEST(dr1_writeback_crosses_snoop, 600000) {
  env.home.config.credits[CC_REL] = 1;
  restart(env);
  env.home.config.cpus = 2;
  env.set_window(2);
  uint64_t base = 0x10060000ull >> 6;

  for (int round = 0; round < 24 && !Log::failed; ++round) {
    uint64_t line = base + round;
    int mode = round % 3;
    // Mode 0: no release credit, so the WriteBack waits in the bridge
    // Mode 1: the home holds the WriteBack in its request channel
    // Mode 2: the release credit comes back around the snoop
    bool hold = true;
    if (mode == 1) {
      env.home.hold_request = [&hold, line](const RequestInfo& r, bool release) {
        return hold && release && r.line == line && r.op == REL_WRITE_BACK;
      };
    } else {
      // Use up the one release credit with a WriteBack of another line
      env.home.stall_credits(CC_REL, kNever);
      uint64_t writebacks = env.home.stats.writebacks;
      env.axi.write_lines(1, (base + 100 + round) * 64, 1);
      env.run_until([&] { return env.home.stats.writebacks > writebacks; }, 5000, "the credit to be used");
    }

    AxiWrite* w = env.axi.write_lines(0, line * 64, 1);
    if (!wait_b(env, w, 20000)) return;
    env.run(6 + round % 5);
    uint64_t data_before = env.home.stats.snoop_data;
    if (mode == 2) {
      int offset = round % 8;
      env.run(offset);
      env.home.stall_credits(CC_REL, 0);
    }
    Line v = cpu_load(env, 1, line);
    if (v != w->spec.ops[0].data) fail("round %d: CPU load after B misses the write", round);
    if (mode != 2 && env.home.stats.snoop_data == data_before) fail("round %d: the snoop was not answered with data", round);
    hold = false;
    env.home.stall_credits(CC_REL, 0);
    env.run(40);
    env.home.hold_request = nullptr;
  }
  env.finish();
}

// DR-2: relaxed writes behind a write whose acquire is retried many times

TB_TEST(dr2_relaxed_behind_retried, 1500000) {
  randomize_axi(env);
  restart(env);
  cpu_traffic(env, 2, 0.02);
  env.set_window(0);
  env.set_backoff(4);
  uint64_t base = 0x10080000ull >> 6;

  for (int round = 0; round < 6 && !Log::failed; ++round) {
    uint64_t stuck = base + round * 64;
    env.home.acquire_hook = [stuck](const RequestInfo& r, Decision& d) {
      if (r.line != stuck || r.attempt >= 25) return false;
      d.answer = Answer::RETRY;
      return true;
    };
    env.home.config.cpu_lines.clear();
    for (int l = 0; l < 32; ++l) env.home.config.cpu_lines.push_back(stuck + l);

    // Stream 0: the retried write, relaxed writes behind it, then a non-relaxed one
    env.axi.write_lines(0, stuck * 64, 1);
    for (int r = 1; r <= 20; ++r) env.axi.write(0, (stuck + r) * 64, 0, 6, BURST_INCR, USER_RELAXED, r % 3 ? STROBE_FULL : STROBE_RANDOM);
    env.axi.write_lines(0, (stuck + 21) * 64, 2);

    // Other streams take trackers meanwhile
    Traffic t = default_traffic();
    t.ids = {1, 2, 3, 4, 5, 6, 7};
    t.region_line = base + 1024 + round * 256;
    t.region_lines = 256;
    t.relaxed = 0.3;
    t.ns_lines = 0;
    t.max_lines = 8;
    for (int b = 0; b < 120; ++b) random_write(env, t);
    env.wait_axi_idle(400000);
  }
  env.home.acquire_hook = nullptr;
  env.finish();
}

// DR-5: back-to-back partial writes to one line, snooped during the copies

TB_TEST(dr5_partial_chain_snoop, 1500000) {
  restart(env);
  env.home.config.cpus = 3;
  env.home.config.cpu_latency = {1, 2};
  uint64_t base = 0x100A0000ull >> 6;
  for (int round = 0; round < 120 && !Log::failed; ++round) {
    uint64_t line = base + (round % 16);
    env.set_window(uint32_t(round % 5 == 0 ? 40 : round % 4));
    int writes = 3 + round % 3;
    bool streams = round % 2;
    for (int k = 0; k < writes; ++k) {
      int id = streams ? k : 0;
      if (k == 0 && round % 3 == 0)
        env.axi.write_lines(id, line * 64, 1);
      else
        env.axi.write(id, line * 64, 0, 6, BURST_INCR, (round % 7 == 6 && k == 1) ? USER_RELAXED : 0,
                      k % 2 ? STROBE_RANDOM : STROBE_SPARSE);
    }
    // Loads from two CPUs at staggered times while the chain resolves
    uint64_t delay = env.rng.range(0, 40);
    env.run(delay);
    CpuOp load;
    load.kind = CpuOp::LOAD;
    load.line = line;
    env.home.cpu_op(0, load);
    env.run(env.rng.range(0, 6));
    env.home.cpu_op(1, load);
    if (round % 5 == 4) {
      CpuOp store;
      store.kind = CpuOp::STORE;
      store.line = line;
      store.mask = 0xf0ull << (8 * (round % 7));
      env.home.cpu_op(2, store);
    }
    env.wait_axi_idle(40000);
    env.run_until([&] { return env.home.cpus_idle(); }, 40000, "CPU loads");
  }
  env.finish();
}

// DR-11: a response withheld past the timeout and answered late

TB_TEST(dr11_late_response, 800000) {
  restart(env);
  env.home.config.cpus = 2;
  const uint32_t kTimeout = 200;
  env.set_timeout(kTimeout);
  env.set_window(4);
  env.ref.faults_expected = true;
  uint64_t base = 0x100C0000ull >> 6;

  struct Case {
    const char* name;
    bool partial;
    Answer late;
    bool nosnoop;
  };
  const Case cases[] = {
      {"late Grant", false, Answer::NORMAL, false},  {"late data", true, Answer::NORMAL, false},
      {"late Retry", false, Answer::RETRY, false},   {"late Error", true, Answer::ERROR, false},
      {"late error data", true, Answer::ERROR_DATA, false}, {"late NsComp", false, Answer::NORMAL, true},
  };
  int index = 0;
  for (const Case& c : cases) {
    if (Log::failed) break;
    uint64_t line = c.nosnoop ? kNsLine + 12 : base + index * 4;
    info("case: %s", c.name);
    const uint64_t late_delay = 3 * kTimeout + 150;
    Cycle first_sent = kNever;
    Cycle answered = kNever;
    env.home.acquire_hook = [&, line](const RequestInfo& r, Decision& d) {
      if (r.line != line || first_sent != kNever) return false;
      first_sent = Log::cycle;
      d.answer = Answer::LATE;
      d.late_delay = late_delay;
      d.late_answer = c.late;
      return true;
    };
    env.home.release_hook = [&, line](const RequestInfo& r, Decision& d) {
      if (r.line != line || r.op != REL_WRITE_NO_SNOOP || first_sent != kNever) return false;
      first_sent = Log::cycle;
      d.answer = Answer::LATE;
      d.late_delay = late_delay;
      return true;
    };
    uint8_t user = c.nosnoop ? USER_NOSNOOP : 0;
    AxiWrite* w = c.partial ? env.axi.write(0, line * 64, 0, 6, BURST_INCR, user, STROBE_RANDOM)
                            : env.axi.write(0, line * 64, 0, 6, BURST_INCR, user, STROBE_FULL);
    if (!wait_b(env, w, 20000)) return;
    expect(w->bresp == RESP_SLVERR, "timed-out write answered SLVERR");
    if (first_sent != kNever && w->b_cycle > first_sent + kTimeout + 32 + 100)
      fail("%s: SLVERR %llu cycles after the request, TIMEOUT is %u", c.name,
           (unsigned long long)(w->b_cycle - first_sent), kTimeout);
    answered = first_sent + late_delay;

    // A second stream writes the same line behind the quarantined head: SLVERR at once
    AxiWrite* behind = env.axi.write_lines(1, line * 64, 1, user);
    if (!wait_b(env, behind, 20000)) return;
    expect(behind->bresp == RESP_SLVERR, "write behind a quarantined line answered SLVERR");
    if (behind->b_cycle >= answered) fail("%s: the write behind the quarantined line waited for the late answer", c.name);

    // Snoop to the quarantined line is answered SnpRespI
    if (!c.nosnoop) {
      Line v = cpu_load(env, 0, line);
      expect(v == env.ref.value(line), "quarantined line reads its old value");
    }

    uint64_t errors = env.read_stream_errors();
    if (errors != 3) fail("%s: STREAM_ERR reads 0x%llx, expected streams 0 and 1", c.name, (unsigned long long)errors);
    uint32_t type = env.csr_read(TCB_ERR_TYPE);
    if (index == 0 && type != (TCB_ERR_VALID | TCB_ERR_TIMEOUT)) fail("ERR_TYPE reads 0x%08x after a timeout", type);
    env.csr_write(TCB_ERR_TYPE, TCB_ERR_VALID);

    // Quarantine ends after the late answer, then the line works again
    env.run_until([&] { return Log::cycle > answered + 20 && env.home.quiet(); }, late_delay + 2000, "the late answer");
    env.run_until([&] { return (env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE) != 0; }, 5000, "STATUS.IDLE after quarantine");
    env.clear_stream_errors(3);
    env.home.acquire_hook = nullptr;
    env.home.release_hook = nullptr;
    AxiWrite* again = env.axi.write_lines(0, line * 64, 1, user);
    if (!wait_b(env, again, 20000)) return;
    expect(again->bresp == RESP_OKAY, "write after quarantine answered OKAY");
    ++index;
  }
  expect_csr(env, TCB_CNT_TIMEOUTS, 6, "CNT_TIMEOUTS counts six timeouts");
  env.finish();
}

// DR-13: a refused atomic followed by a write on the same ID, and a 4 KB crossing

TB_TEST(dr13_refused_then_write, 200000) {
  restart(env);
  // Expect the SLVERR R beat of each refused atomic as well as its B
  env.axi.atomics_built = true;
  env.axi.reads_built = true;
  env.set_window(4);
  uint64_t base = 0x100E0000ull >> 6;

  // Reserved opcode, then a write on the same ID
  AxiWrite* a1 = env.axi.atomic(5, base * 64 + 8, 3, 5);
  AxiWrite* w1 = env.axi.write_lines(5, base * 64, 1);
  // Multi-beat fetch-add, then a write
  AxiWrite* a2 = env.axi.atomic(5, (base + 1) * 64, 3, 1, 0, 3);
  AxiWrite* w2 = env.axi.write(5, (base + 1) * 64, 1, 5, BURST_INCR, 0, STROBE_RANDOM);
  // No-snoop swap and a misaligned compare-and-swap
  AxiWrite* a3 = env.axi.atomic(5, (base + 2) * 64, 3, 2, USER_NOSNOOP);
  AxiWrite* a4 = env.axi.atomic(6, (base + 2) * 64 + 8, 4, 3);
  AxiWrite* w3 = env.axi.write_lines(6, (base + 2) * 64, 1);
  (void)w3;
  if (!env.wait_axi_idle(20000)) return;
  expect(a1->bresp == RESP_SLVERR && a2->bresp == RESP_SLVERR && a3->bresp == RESP_SLVERR && a4->bresp == RESP_SLVERR,
         "refused atomics answered SLVERR");
  expect(w1->bresp == RESP_OKAY && w2->bresp == RESP_OKAY && w3->bresp == RESP_OKAY, "writes after them answered OKAY");
  expect(a1->b_cycle < w1->b_cycle && a2->b_cycle < w2->b_cycle && a4->b_cycle < w3->b_cycle, "B in per-ID order");

  uint32_t type = env.csr_read(TCB_ERR_TYPE);
  if (type != (TCB_ERR_VALID | TCB_ERR_REFUSED)) fail("ERR_TYPE reads 0x%08x after a refused atomic", type);
  uint64_t addr = env.csr_read(TCB_ERR_ADDR_LO) | (uint64_t(env.csr_read(TCB_ERR_ADDR_HI)) << 32);
  if (addr != base * 64 + 8) fail("ERR_ADDR reads 0x%llx, expected the refused AWADDR", (unsigned long long)addr);
  expect_csr(env, TCB_ERR_ID, 5, "ERR_ID holds the refused ID");
  expect_csr(env, TCB_ERR_STREAM, 5, "ERR_STREAM holds the refused burst's stream");
  expect(env.read_stream_errors() == 0, "a refused atomic leaves the stream error state alone");
  env.csr_write(TCB_ERR_TYPE, TCB_ERR_VALID);
  expect_csr(env, TCB_ERR_ADDR_LO, 0, "clearing the log zeroes ERR_ADDR_LO");
  expect_csr(env, TCB_ERR_ID, 0, "clearing the log zeroes ERR_ID");

  // Other refused bursts: reserved burst type, a beat wider than the bus, a WRAP of 3 beats
  AxiWrite* r1 = env.axi.write(9, (base + 3) * 64, 1, 6, 3, 0, STROBE_FULL);
  AxiWrite* r2 = env.axi.write(9, (base + 3) * 64, 0, 7, BURST_INCR, 0, STROBE_FULL);
  AxiWrite* r3 = env.axi.write(9, (base + 3) * 64, 2, 4, BURST_WRAP, 0, STROBE_FULL);
  AxiWrite* w4 = env.axi.write_lines(9, (base + 3) * 64, 1);
  env.wait_axi_idle(20000);
  expect(r1->bresp == RESP_SLVERR && r2->bresp == RESP_SLVERR && r3->bresp == RESP_SLVERR,
         "reserved burst type, AWSIZE 7 and a 3-beat WRAP answered SLVERR");
  expect(w4->bresp == RESP_OKAY && r3->b_cycle < w4->b_cycle, "write after them answered OKAY, in order");
  expect_csr(env, TCB_ERR_TYPE, TCB_ERR_VALID | TCB_ERR_REFUSED, "refused burst logged");
  expect_csr(env, TCB_ERR_ADDR_LO, uint32_t((base + 3) * 64), "refused burst logs its AWADDR");

  // An INCR burst past the top of the 48-bit space wraps to address 0
  AxiWrite* top = env.axi.write_lines(10, 0xffffffffffc0ull, 2);
  env.wait_axi_idle(20000);
  expect(top->spec.ops.size() == 2 && top->spec.ops[1].line == 0, "burst split at the top of the address space");
  expect(cpu_load(env, 0, 0) == top->spec.ops[1].data, "the wrapped line op wrote line 0");

  // Bursts across a 4 KB boundary: full lines, narrow beats, and a long one
  uint64_t page = 0x10101000ull;
  AxiWrite* c1 = env.axi.write_lines(7, page - 4 * 64, 8);
  AxiWrite* c2 = env.axi.write(7, 0x10120000ull - 64 - 32 + 4, 5, 5, BURST_INCR, 0, STROBE_RANDOM);
  AxiWrite* c3 = env.axi.write_lines(8, 0x10110000ull - 100 * 64, 200);
  env.wait_axi_idle(100000);
  expect(c1->spec.ops.size() == 8 && c3->spec.ops.size() == 200, "crossing bursts split into line ops");
  expect(c1->bresp == RESP_OKAY && c2->bresp == RESP_OKAY && c3->bresp == RESP_OKAY, "crossing bursts answered OKAY");
  for (int l = 0; l < 8 && !Log::failed; ++l) {
    Line v = cpu_load(env, l % 2, line_of(page) - 4 + l);
    expect(v == c1->spec.ops[l].data, "crossing burst data visible");
  }
  uint32_t errors = env.csr_read(TCB_CNT_ERRORS);
  if (errors != 7) fail("CNT_ERRORS reads %u, expected 7 refused bursts", errors);
  env.finish();
}

// Register reset values, access types and field widths

TB_TEST(csr_regs, 200000) {
  restart(env);
  struct Reset {
    uint16_t addr;
    uint32_t value;
    const char* name;
  };
  const Reset resets[] = {
      {TCB_VERSION, TCB_VERSION_VALUE, "VERSION"},      {TCB_CTRL, 0, "CTRL"},
      {TCB_STATUS, TCB_STATUS_IDLE, "STATUS"},           {TCB_STREAM_ERR_LO, 0, "STREAM_ERR_LO"},
      {TCB_STREAM_ERR_HI, 0, "STREAM_ERR_HI"},           {TCB_ORDERED_LO, 0, "ORDERED_LO"},
      {TCB_ORDERED_HI, 0, "ORDERED_HI"},                 {TCB_WINDOW, TCB_WINDOW_RESET, "WINDOW"},
      {TCB_TIMEOUT, TCB_TIMEOUT_RESET, "TIMEOUT"},       {TCB_BACKOFF, TCB_BACKOFF_RESET, "BACKOFF"},
      {TCB_LOSS_THRESHOLD, TCB_LOSS_THRESHOLD_RESET, "LOSS_THRESHOLD"},
      {TCB_CREDIT_RESERVE, TCB_CREDIT_RESERVE_RESET, "CREDIT_RESERVE"},
      {TCB_ERR_TYPE, 0, "ERR_TYPE"},                     {TCB_ERR_STREAM, 0, "ERR_STREAM"},
      {TCB_ERR_ID, 0, "ERR_ID"},                         {TCB_ERR_ADDR_LO, 0, "ERR_ADDR_LO"},
      {TCB_ERR_ADDR_HI, 0, "ERR_ADDR_HI"},               {TCB_RESV_WR, 0x04000000u, "RESV_WR"},
      {TCB_RESV_RD, 0x04000000u, "RESV_RD"},             {TCB_SLOT_TABLE_LO, 0, "SLOT_TABLE_LO"},
      {TCB_SLOT_TABLE_HI, 0, "SLOT_TABLE_HI"},           {TCB_CNT_COMMITS, 0, "CNT_COMMITS"},
      {TCB_CNT_WRITEBACKS, 0, "CNT_WRITEBACKS"},         {TCB_CNT_SNOOPS, 0, "CNT_SNOOPS"},
      {TCB_CNT_LOSSES, 0, "CNT_LOSSES"},                 {TCB_CNT_REPLAYS, 0, "CNT_REPLAYS"},
      {TCB_CNT_RETRIES, 0, "CNT_RETRIES"},               {TCB_CNT_TIMEOUTS, 0, "CNT_TIMEOUTS"},
      {TCB_CNT_ERRORS, 0, "CNT_ERRORS"},
  };
  for (const Reset& r : resets) {
    uint32_t v = env.csr_read(r.addr);
    if (v != r.value) fail("%s (0x%03x) resets to 0x%08x, expected 0x%08x", r.name, r.addr, v, r.value);
  }
  for (int id = 0; id < 256; id += 4) {
    uint32_t want = 0;
    for (int k = 0; k < 4; ++k) want |= uint32_t((id + k) & 63) << (8 * k);
    uint32_t v = env.csr_read(uint16_t(TCB_STREAM_MAP(id)));
    if (v != want) fail("STREAM_MAP word of ID %d resets to 0x%08x, expected 0x%08x", id, v, want);
  }
  for (int s = 0; s < 64; ++s) {
    uint32_t want = uint32_t(8 * s) | (3u << TCB_RING_CTX_SIZE_SHIFT);
    uint32_t v = env.csr_read(uint16_t(TCB_RING_CTX(s)));
    if (v != want) fail("RING_CTX(%d) resets to 0x%08x, expected 0x%08x", s, v, want);
  }

  // Unmapped offsets read zero, address bits 1:0 are ignored
  const uint16_t holes[] = {0x00C, 0x034, 0x03C, 0x054, 0x068, 0x078, 0x120, 0x200, 0x500, 0x700, 0xFFC};
  for (uint16_t a : holes) {
    env.csr_write(a, 0xffffffffu);
    uint32_t v = env.csr_read(a);
    if (v != 0) fail("unmapped offset 0x%03x reads 0x%08x", a, v);
  }
  expect_csr(env, TCB_VERSION | 3, TCB_VERSION_VALUE, "PADDR bits 1:0 ignored");

  // Read-write fields keep their width
  struct Field {
    uint16_t addr;
    uint32_t mask;
    const char* name;
  };
  const Field fields[] = {
      {TCB_WINDOW, 0xffff, "WINDOW"},           {TCB_TIMEOUT, 0xffff, "TIMEOUT"},
      {TCB_BACKOFF, 0xff, "BACKOFF"},           {TCB_LOSS_THRESHOLD, 0xff, "LOSS_THRESHOLD"},
      {TCB_CREDIT_RESERVE, 0xf, "CREDIT_RESERVE"}, {TCB_RESV_WR, 0xffffffffu, "RESV_WR"},
      {TCB_RESV_RD, 0xffffffffu, "RESV_RD"},    {TCB_SLOT_TABLE_LO, 0xbfbfbfbfu, "SLOT_TABLE_LO"},
      {TCB_SLOT_TABLE_HI, 0xbfbfbfbfu, "SLOT_TABLE_HI"}, {TCB_CTRL, 0x3, "CTRL"},
      {uint16_t(TCB_STREAM_MAP(40)), 0x3f3f3f3fu, "STREAM_MAP"},
  };
  for (const Field& f : fields) {
    uint32_t old = env.csr_read(f.addr);
    const uint32_t patterns[] = {0xffffffffu, 0xa5a5a5a5u, 0x5a5a5a5au};
    for (uint32_t p : patterns) {
      env.csr_write(f.addr, p);
      uint32_t v = env.csr_read(f.addr);
      if (v != (p & f.mask)) fail("%s written 0x%08x reads 0x%08x", f.name, p, v);
    }
    env.csr_write(f.addr, old);
  }

  // Read-only registers ignore writes; W1C bits stay clear
  const uint16_t read_only[] = {TCB_VERSION, TCB_STATUS, TCB_ORDERED_LO, TCB_ERR_STREAM, TCB_ERR_ADDR_LO, TCB_CNT_COMMITS};
  for (uint16_t a : read_only) {
    uint32_t before = env.csr_read(a);
    env.csr_write(a, ~before);
    uint32_t after = env.csr_read(a);
    if (after != before) fail("read-only offset 0x%03x changed from 0x%08x to 0x%08x", a, before, after);
  }
  env.csr_write(TCB_STREAM_ERR_LO, 0xffffffffu);
  expect_csr(env, TCB_STREAM_ERR_LO, 0, "STREAM_ERR_LO stays clear after a write of ones");
  env.csr_write(TCB_ERR_TYPE, 0xffffffffu);
  expect_csr(env, TCB_ERR_TYPE, 0, "ERR_TYPE stays clear");

  // APB byte strobes: a byte without its strobe is not written
  env.csr_write(TCB_WINDOW, 0xabcd, 0x2);
  expect_csr(env, TCB_WINDOW, 0xab00 | TCB_WINDOW_RESET, "WINDOW written with one byte strobe");
  env.csr_write(TCB_WINDOW, TCB_WINDOW_RESET);

  // Ring context: a size above 8 is clamped to 8
  env.csr_write(uint16_t(TCB_RING_CTX(9)), 72u | (9u << TCB_RING_CTX_SIZE_SHIFT));
  expect_csr(env, uint16_t(TCB_RING_CTX(9)), 72u | (8u << TCB_RING_CTX_SIZE_SHIFT), "RING_CTX size_log2 9 clamped to 8");
  expect_csr(env, TCB_ERR_TYPE, 0, "a clamped context is not logged");
  env.csr_write(uint16_t(TCB_RING_CTX(9)), 72u | (3u << TCB_RING_CTX_SIZE_SHIFT));
  expect_csr(env, uint16_t(TCB_RING_CTX(9)), 72u | (3u << TCB_RING_CTX_SIZE_SHIFT), "RING_CTX restored");

  // Ring context while a write is outstanding: ignored and logged
  env.home.acquire_hook = [](const RequestInfo&, Decision& d) {
    d.latency = 400;
    return true;
  };
  AxiWrite* w = env.axi.write_lines(0, kRegionLine * 64, 1);
  env.run_until([&] { return env.home.stats.acquires > 0; }, 2000, "an acquire");
  env.csr_write(uint16_t(TCB_RING_CTX(5)), 40u | (2u << TCB_RING_CTX_SIZE_SHIFT));
  expect_csr(env, uint16_t(TCB_RING_CTX(5)), 40u | (3u << TCB_RING_CTX_SIZE_SHIFT), "busy context write ignored");
  expect_csr(env, TCB_ERR_TYPE, (TCB_ERR_VALID | TCB_ERR_CTX_IGNORED), "busy context write logged");
  expect_csr(env, TCB_ERR_STREAM, 5, "ignored context logs its stream");
  expect_csr(env, TCB_ERR_ADDR_LO, 0, "context log has a zero address");
  expect_csr(env, TCB_ERR_ID, 0, "context log has a zero ID");
  expect((env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE) == 0, "STATUS.IDLE low with a write outstanding");
  env.csr_write(TCB_CTRL, TCB_CTRL_IRQ_EN);
  env.run(1);
  expect(env.last_out.irq, "irq with IRQ_EN and a logged error");
  env.csr_write(TCB_ERR_TYPE, TCB_ERR_VALID);
  env.run(1);
  expect(!env.last_out.irq, "irq low after the log is cleared");
  expect_csr(env, TCB_ERR_STREAM, 0, "clearing the log zeroes ERR_STREAM");
  wait_b(env, w, 20000);
  env.home.acquire_hook = nullptr;
  env.csr_write(TCB_CTRL, 0);

  // Idle: the context takes effect, and the stream map moves an ID
  env.run_until([&] { return (env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE) != 0; }, 5000, "STATUS.IDLE");
  env.csr_write(uint16_t(TCB_RING_CTX(5)), 40u | (2u << TCB_RING_CTX_SIZE_SHIFT));
  expect_csr(env, uint16_t(TCB_RING_CTX(5)), 40u | (2u << TCB_RING_CTX_SIZE_SHIFT), "idle context write");
  env.set_stream(77, 5);
  for (int b = 0; b < 6; ++b) env.axi.write_lines(77, (kRegionLine + 8 + b) * 64, 1);
  env.wait_axi_idle(20000);
  expect_csr(env, TCB_CNT_ERRORS, 1, "CNT_ERRORS counts the ignored context write");
  env.finish();
}

// Throughput of full-line ordered writes in one stream

TB_TEST(perf_write, 400000) {
  HomeConfig& c = env.home.config;
  c.grant_latency = {80, 80};
  c.data_latency = {100, 100};
  c.wback_latency = {10, 20};
  c.credit_latency = {1, 4};
  c.request_delay = {0, 0};
  c.ack_delay = {0, 0};
  for (int cls = 0; cls < CC_COUNT; ++cls) c.credits[cls] = 16;
  restart(env);

  // Stream 0 gets 128 entries, the other streams move out of its way
  env.set_ring(0, 0, 7);
  for (int s = 1; s < 64; ++s) env.set_ring(s, 128 + 4 * (s - 1), 2);
  uint64_t lines = args.get_int("lines", 20000);
  uint64_t base = 0x40000000ull >> 6;
  for (uint64_t l = 0; l < lines; l += 16) env.axi.write_lines(0, (base + l) * 64, int(std::min<uint64_t>(16, lines - l)));
  env.wait_axi_idle(lines * 20);
  if (Log::failed) return;
  double cycles = double(env.axi.last_b_cycle() - env.axi.first_aw_cycle() + 1);
  double rate = double(lines) / cycles;
  printf("perf_write: %.3f lines/cycle (target 0.9), %llu lines in %.0f cycles\n", rate, (unsigned long long)lines,
         cycles);
  env.finish();
  if (rate < 0.9) fail("write throughput %.3f lines per cycle is below the target of 0.9", rate);
}

// Snoop answer time, with data snoops while WriteBacks fill the data channel

TB_TEST(snoop_bound, 1000000) {
  HomeConfig& c = env.home.config;
  c.credits[CC_DAT] = 9;
  c.credits[CC_SNPRSP] = 8;
  c.credit_latency = {3, 4};
  c.cpu_latency = {1, 1};
  c.cpus = 4;
  restart(env);
  uint64_t base = 0x10100000ull >> 6;
  for (int round = 0; round < 8 && !Log::failed; ++round) {
    // Commit 96 lines and keep them in the window
    env.set_window(4000);
    uint64_t first = base + round * 128;
    for (int b = 0; b < 12; ++b) env.axi.write_lines(b % 4, (first + 8 * b) * 64, 8);
    env.wait_axi_idle(50000);

    // Drain starts every WriteBack while four CPUs snoop lines back to back
    env.csr_write(TCB_CTRL, TCB_CTRL_DRAIN);
    for (int cpu = 0; cpu < 4; ++cpu)
      for (int k = 0; k < 24; ++k) {
        CpuOp op;
        op.kind = k % 5 == 4 ? CpuOp::STORE : CpuOp::LOAD;
        op.line = first + ((cpu * 24 + k) * 37 + round) % 96;
        op.mask = 0xffull;
        env.home.cpu_op(cpu, op);
      }
    env.run_until([&] { return env.home.cpus_idle(); }, 50000, "the CPU snoops");
    env.run_until([&] { return env.home.quiet() && (env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE); }, 20000,
                  "the drain");
    env.csr_write(TCB_CTRL, 0);
  }
  env.finish();
  printf("snoop_bound: max %llu cycles (target 8)\n", (unsigned long long)env.home.stats.max_snoop_latency);
  if (env.home.stats.max_snoop_latency > 8)
    fail("a snoop was answered after %llu cycles", (unsigned long long)env.home.stats.max_snoop_latency);
}

// Counterexample of the fabric protocol model: a WriteBack times out and a snoop follows

TB_TEST(model_wb_timeout_snoop, 200000) {
  restart(env);
  env.home.config.cpus = 2;
  const uint32_t kTimeout = 64;
  env.set_timeout(kTimeout);
  env.set_window(4);
  uint64_t line = 0x10200000ull >> 6;

  // Steps 1 to 5: write, ClaimUnique, Grant, commit, B
  bool hold = true;
  env.home.hold_request = [&hold, line](const RequestInfo& r, bool release) {
    return hold && release && r.line == line && r.op == REL_WRITE_BACK;
  };
  AxiWrite* w1 = env.axi.write_lines(0, line * 64, 1);
  if (!wait_b(env, w1, 5000)) return;
  expect(w1->bresp == RESP_OKAY, "step 5: B OKAY");

  // Steps 6 to 8: the WriteBack is held past the timeout
  env.run_until([&] { return env.home.stats.writebacks > 0; }, 2000, "the WriteBack");
  env.run(kTimeout + 32 + 20);
  uint32_t timeouts = env.csr_read(TCB_CNT_TIMEOUTS);
  if (timeouts != 1) fail("step 8: CNT_TIMEOUTS reads %u after the WriteBack timed out", timeouts);
  expect_csr(env, TCB_ERR_TYPE, (TCB_ERR_VALID | TCB_ERR_TIMEOUT), "step 8: timeout logged");
  env.ref.writeback_timed_out(line, 0);
  if (env.read_stream_errors() != 1) fail("step 8: STREAM_ERR reads 0x%llx after a WriteBack timeout of stream 0",
                                          (unsigned long long)env.read_stream_errors());

  // Steps 9 to 11: CPU load, SnpRespData with D1
  uint64_t data_before = env.home.stats.snoop_data;
  Line v = cpu_load(env, 0, line);
  expect(env.home.stats.snoop_data == data_before + 1, "step 10: SnpRespData");
  expect(v == w1->spec.ops[0].data, "step 11: the CPU load returns D1");

  // Steps 12 and 13: the home takes the WriteBack, drops its data, WbAck
  uint64_t dropped = env.home.stats.wb_dropped;
  hold = false;
  env.run_until([&] { return env.home.quiet(); }, 2000, "the WbAck");
  env.ref.late_answer(0, false);
  expect(env.home.stats.wb_dropped == dropped + 1, "step 12: WriteBack data dropped");
  env.home.hold_request = nullptr;

  // Step 14: another stream writes the line and it commits
  env.clear_stream_errors(1);
  AxiWrite* w2 = env.axi.write_lines(1, line * 64, 1);
  if (!wait_b(env, w2, 5000)) return;
  expect(w2->bresp == RESP_OKAY, "step 14: B OKAY");
  env.finish();
  expect(env.home.coherent_value(line) == w2->spec.ops[0].data, "final memory value D2");
}

}  // namespace tb

namespace tb {

// Counterexamples of the snoop pipeline model, replayed through the ports with
// their timing swept, since the pipeline stages are not visible at the ports

// Data snoop while WriteBacks take the data-out credits
TB_TEST(pipe_credit, 600000) {
  HomeConfig& c = env.home.config;
  c.credits[CC_DAT] = 9;
  c.credits[CC_SNPRSP] = 8;
  c.credit_latency = {4, 4};
  c.cpu_latency = {1, 1};
  restart(env);
  uint64_t base = 0x10300000ull >> 6;
  uint64_t snoops_data = 0;
  for (int round = 0; round < 16; ++round) {
    uint64_t y = base + round * 64;
    env.set_window(4000);
    AxiWrite* wy = env.axi.write(0, y * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM);
    for (int b = 0; b < 3; ++b) env.axi.write_lines(1, (y + 1 + 8 * b) * 64, 8);
    env.wait_axi_idle(20000);

    // Y's WriteBack stays in the home, the other WriteBacks wait for data-out credits
    bool hold = true;
    env.home.hold_request = [&hold, y](const RequestInfo& r, bool release) {
      return hold && release && r.line == y;
    };
    env.home.stall_credits(CC_DAT, kNever);
    // The snoop comes once the WriteBacks have used every free data-out credit
    env.csr_write(TCB_CTRL, TCB_CTRL_DRAIN);
    env.run(uint64_t(20 + round % 8));
    uint64_t before = env.home.stats.snoop_data;
    Line v = cpu_load(env, 0, y);
    snoops_data += env.home.stats.snoop_data - before;
    expect(v == merge(initial_line(y), wy->spec.ops[0].data, wy->spec.ops[0].mask), "Y read through the snoop");
    hold = false;
    env.home.stall_credits(CC_DAT, 0);

    // Drain fully, so that the next round's lines keep their windows
    env.run_until([&] { return env.home.quiet() && (env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE); }, 20000,
                  "the WriteBacks");
    env.csr_write(TCB_CTRL, 0);
    env.home.hold_request = nullptr;
  }
  env.finish();
  info("%llu of 16 snoops answered with data", (unsigned long long)snoops_data);
  expect(snoops_data == 16, "every snoop of Y answered SnpRespData");
  if (env.home.stats.max_snoop_latency > 8)
    fail("a snoop was answered after %llu cycles", (unsigned long long)env.home.stats.max_snoop_latency);
}

// Snoop data read from a tracker released in the decide cycle, with the tracker
// taken again at once by a waiting write
TB_TEST(pipe_free_read, 1500000) {
  HomeConfig& c = env.home.config;
  c.cpus = 2;
  restart(env);
  uint64_t base = 0x10400000ull >> 6;
  uint64_t fill = 0x10480000ull >> 6;
  int trackers = env.dut.num_wt();
  for (int round = 0; round < 24; ++round) {
    uint64_t x = base + round;
    env.set_window(uint32_t(round % 3));
    c.ack_delay = {uint64_t(round % 4), uint64_t(round % 4)};
    c.cpu_latency = {uint64_t(round % 5), uint64_t(round % 5)};

    // Every other tracker waits for a slow grant, and more writes wait behind them
    env.home.acquire_hook = [x](const RequestInfo& r, Decision& d) {
      d.latency = r.line == x ? 2 : 300;
      return true;
    };
    for (int k = 0; k < trackers - 1; ++k) env.axi.write_lines(1 + k % 31, (fill + round * 256 + k) * 64, 1);
    env.run_until([&] { return env.home.stats.acquires > 0 && env.axi.outstanding_writes() >= size_t(trackers - 1); },
                  20000, "the trackers to fill");
    AxiWrite* a = env.axi.write(0, x * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM);
    for (int k = 0; k < 16; ++k) env.axi.write_lines(1 + k % 31, (fill + round * 256 + 200 + k) * 64, 1);

    // The CPU load follows the fill of A, so its snoop meets A's commit
    uint64_t grants = env.home.stats.data;
    env.run_until([&] { return env.home.stats.data > grants; }, 20000, "A's fill");
    CpuOp load;
    load.kind = CpuOp::LOAD;
    load.line = x;
    env.home.cpu_op(0, load);
    wait_b(env, a, 20000);
    env.home.acquire_hook = nullptr;
    env.wait_axi_idle(50000);
    env.run_until([&] { return env.home.cpus_idle(); }, 20000, "the CPU load");
  }
  env.finish();
}

// Snoop that decides in the landing cycle of an inheritance copy, for a CPU swap
TB_TEST(pipe_land_head, 1500000) {
  HomeConfig& c = env.home.config;
  c.cpus = 2;
  restart(env);
  uint64_t base = 0x10500000ull >> 6;
  for (int round = 0; round < 64; ++round) {
    uint64_t x = base + round % 8;
    env.set_window(uint32_t(8 + round % 4));
    c.ack_delay = {uint64_t(round % 3), uint64_t(round % 3)};
    c.cpu_latency = {1, 1};
    AxiWrite* a = env.axi.write(0, x * 64 + 8, 0, 3, BURST_INCR, 0, STROBE_FULL);
    AxiWrite* b = env.axi.write(0, x * 64 + 8, 0, 3, BURST_INCR, 0, STROBE_FULL);
    (void)a;

    // The swap is a CPU store to the flag after the fill of A
    uint64_t fills = env.home.stats.data + env.home.stats.grants;
    env.run_until([&] { return env.home.stats.data + env.home.stats.grants > fills; }, 20000, "A's fill");
    env.run(uint64_t(round / 8));
    cpu_store(env, 1, x, 0xffull << 8);
    env.wait_axi_idle(20000);
    // The swap (bytes 8 to 15) and B (the same bytes) are ordered one way or the other
    Line v = cpu_load(env, 0, x);
    const LineOpSpec& bop = b->spec.ops[0];
    bool b_last = equal_under(v, bop.data, bop.mask);
    debug(1, "round %d: %s last", round, b_last ? "B" : "the swap");
  }
  env.finish();
}

// A new write that links behind a tail which leaves in the same cycle
TB_TEST(pipe_link_tail, 800000) {
  HomeConfig& c = env.home.config;
  restart(env);
  uint64_t base = 0x10600000ull >> 6;
  env.set_window(0);
  for (int round = 0; round < 48; ++round) {
    uint64_t x = base + round % 4;
    c.wback_latency = {uint64_t(1 + round % 3), uint64_t(1 + round % 3)};
    env.axi.write(0, x * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM);
    uint64_t writebacks = env.home.stats.writebacks;
    env.run_until([&] { return env.home.stats.writebacks > writebacks; }, 20000, "A's WriteBack");
    env.run(uint64_t(round / 4 % 6));
    AxiWrite* w = env.axi.write(1, x * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM);
    if (!wait_b(env, w, 5000)) return;
    expect(w->bresp == RESP_OKAY, "C answered OKAY");
  }
  env.finish();
}

// WriteBack of a committed line while an inheritance copy reads from it
TB_TEST(pipe_wb_copy, 800000) {
  HomeConfig& c = env.home.config;
  c.cpus = 2;
  restart(env);
  uint64_t base = 0x10700000ull >> 6;
  for (int round = 0; round < 64; ++round) {
    uint64_t x = base + round % 8;
    env.set_window(uint32_t(round % 8));
    c.data_latency = {uint64_t(2 + round % 5), uint64_t(2 + round % 5)};
    env.axi.write(0, x * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM);
    env.run(uint64_t(round / 8));
    env.axi.write(round % 2, x * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM);
    env.wait_axi_idle(20000);
    if (round % 4 == 3) cpu_load(env, round % 2, x);
  }
  env.finish();
}

}  // namespace tb

namespace tb {

// Counterexample of the fabric protocol model: a CPU takes a line while WbAck is in flight
TB_TEST(model_wback_ack_in_flight, 200000) {
  restart(env);
  env.home.config.cpus = 2;
  env.set_window(8);
  uint64_t line = 0x10210000ull >> 6;

  // Steps 1 and 2: a full write, then a low-half write behind it
  bool taken = false;
  env.home.release_hook = [&taken, line](const RequestInfo& r, Decision& d) {
    if (r.line != line || r.op != REL_WRITE_BACK) return false;
    taken = true;
    d.latency = 400;
    return true;
  };
  uint64_t acquires = env.home.stats.acquires;
  uint64_t snoops = env.home.stats.snoops;
  AxiWrite* w0 = env.axi.write_lines(0, line * 64, 1);
  AxiWrite* w1 = env.axi.write(0, line * 64, 3, 3, BURST_INCR, 0, STROBE_FULL);
  if (!wait_b(env, w1, 5000)) return;
  expect(w0->bresp == RESP_OKAY && w1->bresp == RESP_OKAY, "steps 1 and 2: B OKAY");

  // Steps 3 to 9: one ClaimUnique, the WriteBack of W1 taken by the home
  env.run_until([&] { return taken; }, 5000, "the WriteBack of W1");
  expect(env.home.stats.acquires == acquires + 1, "step 3: W1 does not acquire, it inherits from W0");

  // Step 10: CPU load with WbAck held, from memory and with no snoop
  Line v = cpu_load(env, 0, line);
  Line want = merge(w0->spec.ops[0].data, w1->spec.ops[0].data, w1->spec.ops[0].mask);
  if (v != want) fail("step 10: the CPU load returns%s", diff_lines(v, want).c_str());
  expect(env.home.stats.snoops == snoops, "step 10: no snoop to the bridge");

  // Step 11: WbAck, and nothing more for the line
  env.home.release_hook = nullptr;
  env.run_until([&] { return env.home.quiet(); }, 1000, "the WbAck");
  uint64_t after = env.home.stats.acquires + env.home.stats.writebacks + env.home.stats.clean_evicts;
  env.run(200);
  expect(env.home.stats.acquires + env.home.stats.writebacks + env.home.stats.clean_evicts == after,
         "step 11: no further message");
  env.finish();
}

}  // namespace tb

namespace tb {

// Random traffic with Error responses and error data; failed streams stay in
// the error state until the end, so every later write of theirs must fail
TB_TEST(random_errors, 3000000) {
  randomize_fabric(env, true);
  env.home.config.error_prob = 0.004;
  env.home.config.error_data_prob = 0.004;
  randomize_axi(env);
  restart(env);
  env.ref.faults_expected = true;
  cpu_traffic(env, 3, 0.03);
  env.set_window(uint32_t(env.rng.range(0, 30)));
  // No relaxed writes: whether one commits before its stream's failure retires is timing
  Traffic t = default_traffic();
  t.relaxed = 0.0;
  for (int b = 0; b < int(args.get_int("bursts", 800)); ++b) random_write(env, t);
  env.wait_axi_idle(1000000);

  // The stream error bits match the reference, then software clears them
  uint64_t errors = env.read_stream_errors();
  info("%llu bursts failed, stream errors 0x%016llx", (unsigned long long)env.axi.b_slverr(),
       (unsigned long long)errors);
  if (errors != env.ref.stream_error_bits())
    fail("STREAM_ERR 0x%016llx differs from the reference 0x%016llx", (unsigned long long)errors,
         (unsigned long long)env.ref.stream_error_bits());
  env.clear_stream_errors(errors);

  // Every stream works again
  env.home.config.error_prob = 0.0;
  env.home.config.error_data_prob = 0.0;
  for (int b = 0; b < 100; ++b) random_write(env, t);
  env.wait_axi_idle(200000);
  expect(env.read_stream_errors() == 0, "no stream error after the clear");
  env.finish();
}

}  // namespace tb

namespace tb {

// R2: an acquire that the home never answers

TB_TEST(r2_lost_response, 800000) {
  restart(env);
  env.home.config.cpus = 2;
  const uint32_t kTimeout = 200;
  env.set_timeout(kTimeout);
  env.set_window(4);
  env.ref.faults_expected = true;
  const uint64_t base = 0x10800000ull >> 6;
  const uint64_t x = base;
  std::vector<uint64_t> lines_used;

  // Withhold every answer for line X, and watch its flits
  int withheld = 0;
  int x_acquires = 0;
  int x_releases = 0;
  Cycle first_flit = kNever;
  env.home.acquire_hook = [&withheld, x](const RequestInfo& r, Decision& d) {
    if (r.line != x) return false;
    ++withheld;
    d.answer = Answer::LATE;
    d.late_delay = kNever;
    return true;
  };
  env.monitor = [&, x](const BridgeIn&, const BridgeOut& out) {
    if (out.wacq.valid && out.wacq.addr == x) {
      ++x_acquires;
      if (first_flit == kNever) first_flit = Log::cycle;
    }
    if (out.wrel.valid && out.wrel.addr == x) ++x_releases;
  };
  auto line_write = [&](int id, uint64_t line, int count) {
    for (int l = 0; l < count; ++l) lines_used.push_back(line + l);
    return env.axi.write_lines(id, line * 64, count);
  };
  auto expect_resp = [&](AxiWrite* w, int want, const char* what) {
    if (!wait_b(env, w, 20000)) return;
    if (w->bresp != want)
      fail("check failed: %s: B on ID %d for line 0x%llx is %s", what, w->spec.id,
           (unsigned long long)line_of(w->spec.addr), w->bresp == RESP_OKAY ? "OKAY" : "SLVERR");
  };

  // Write X on stream 1 and let its acquire time out
  info("stream 1 writes line 0x%llx, the home never answers", (unsigned long long)x);
  AxiWrite* head = env.axi.write_lines(1, x * 64, 1);
  expect_resp(head, RESP_SLVERR, "the write whose acquire is never answered");
  // Expect the timeout in its window after the flit, with no other timeout ahead of it. The B path has no
  // stated latency, so 64 more cycles are allowed.
  const uint64_t period = timeout_period(kTimeout);
  const uint64_t least = timeout_earliest(period);
  const uint64_t most = timeout_latest(period);
  uint64_t waited = head->b_cycle - first_flit;
  info("SLVERR %llu cycles after the acquire flit (timeout due %llu to %llu)", (unsigned long long)waited,
       (unsigned long long)least, (unsigned long long)most);
  if (first_flit == kNever || waited < least || waited > most + 64)
    fail("check failed: TIMEOUT %u and a write whose acquire is never answered: SLVERR %llu cycles after the acquire "
         "flit, expected %llu to %llu plus at most 64",
         kTimeout, (unsigned long long)waited, (unsigned long long)least, (unsigned long long)most);

  // Check the log: timeout with the head's stream, ID and line
  expect_csr(env, TCB_ERR_TYPE, TCB_ERR_VALID | TCB_ERR_TIMEOUT, "timeout logged");
  expect_csr(env, TCB_ERR_STREAM, 1, "ERR_STREAM of the timeout");
  expect_csr(env, TCB_ERR_ID, 1, "ERR_ID of the timeout");
  expect_csr(env, TCB_ERR_ADDR_LO, uint32_t(x * 64), "ERR_ADDR_LO of the timeout");
  expect_csr(env, TCB_ERR_ADDR_HI, uint32_t((x * 64) >> 32), "ERR_ADDR_HI of the timeout");
  expect_csr(env, TCB_CNT_TIMEOUTS, 1, "CNT_TIMEOUTS after the timeout");
  env.csr_write(TCB_ERR_TYPE, TCB_ERR_VALID);
  uint64_t errors = env.read_stream_errors();
  if (errors != 0x2) fail("check failed: STREAM_ERR reads 0x%llx after the timeout, expected stream 1", (unsigned long long)errors);

  // Go on with stream 1: SLVERR in the error state, OKAY after the clear
  std::vector<AxiWrite*> failing;
  for (int l = 0; l < 4; ++l) failing.push_back(line_write(1, base + 1 + l, 1));
  failing.push_back(line_write(1, base + 5, 4));
  for (AxiWrite* w : failing) expect_resp(w, RESP_SLVERR, "stream 1 in the error state");
  info("stream 1: %zu writes to other lines answered SLVERR in the error state", failing.size());
  expect(env.read_stream_errors() == 0x2, "stream 1 still in the error state");
  env.clear_stream_errors(0x2);
  expect(env.read_stream_errors() == 0, "STREAM_ERR clear");
  std::vector<AxiWrite*> stream1_ok;
  for (int l = 0; l < 12; ++l) stream1_ok.push_back(line_write(1, base + 16 + l, 1));
  stream1_ok.push_back(line_write(1, base + 28, 4));
  for (AxiWrite* w : stream1_ok) expect_resp(w, RESP_OKAY, "stream 1 after the clear");
  info("stream 1: %zu writes (16 lines) answered OKAY after the clear", stream1_ok.size());

  // Write X on stream 2 one at a time, then other lines after each clear
  int x_ops = 1;
  int stream2_ok = 0;
  for (int round = 0; round < 6; ++round) {
    AxiWrite* w = round % 2 ? env.axi.write(2, x * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM)
                            : env.axi.write_lines(2, x * 64, 1);
    ++x_ops;
    expect_resp(w, RESP_SLVERR, "stream 2 behind the quarantined head");
    errors = env.read_stream_errors();
    if (errors != 0x4) fail("check failed: round %d: STREAM_ERR reads 0x%llx, expected stream 2", round, (unsigned long long)errors);
    env.clear_stream_errors(0x4);
    for (int l = 0; l < 2; ++l) {
      AxiWrite* other = line_write(2, base + 40 + 2 * round + l, 1);
      expect_resp(other, RESP_OKAY, "stream 2 on another line after the clear");
      ++stream2_ok;
    }
  }
  info("stream 2: 6 writes to X answered SLVERR, %d writes to other lines OKAY", stream2_ok);

  // Write X on stream 2 back to back, more than its 8 ring entries
  std::vector<AxiWrite*> burst_x;
  for (int k = 0; k < 20; ++k) {
    uint8_t user = k % 5 == 3 ? USER_RELAXED : 0;
    burst_x.push_back(env.axi.write(2, x * 64, 0, 6, BURST_INCR, user, k % 3 ? STROBE_FULL : STROBE_SPARSE));
    ++x_ops;
  }
  for (AxiWrite* w : burst_x) expect_resp(w, RESP_SLVERR, "back-to-back write to X");
  info("stream 2: 20 back-to-back writes to X answered SLVERR");
  expect(env.read_stream_errors() == 0x4, "stream 2 in the error state after the writes to X");
  env.clear_stream_errors(0x4);

  // Write a burst across X: the older line keeps its write, the younger one fails
  AxiWrite* across = env.axi.write_lines(2, (x - 1) * 64, 3);
  lines_used.push_back(x - 1);
  ++x_ops;
  expect_resp(across, RESP_SLVERR, "burst across X");
  Line older = cpu_load(env, 0, x - 1);
  expect(older == across->spec.ops[0].data, "the line op ahead of X in the failed burst is visible");
  expect(env.read_stream_errors() == 0x4, "stream 2 in the error state after the burst across X");
  env.clear_stream_errors(0x4);

  // Fill more than stream 2's ring with writes to other lines
  std::vector<AxiWrite*> stream2_more;
  for (int l = 0; l < 16; ++l) stream2_more.push_back(line_write(2, base + 64 + l, 1));
  for (AxiWrite* w : stream2_more) expect_resp(w, RESP_OKAY, "stream 2 on other lines");
  info("stream 2: 16 more writes to other lines answered OKAY, %d line ops to X in all", x_ops);

  // Use other lines from the CPU agents, and read the writes answered OKAY
  uint64_t cpu_line = base + 100;
  cpu_store(env, 0, cpu_line, 0xff);
  Line v = cpu_load(env, 1, cpu_line);
  expect(v == env.ref.value(cpu_line), "CPU 1 reads CPU 0's store");
  AxiWrite* after_cpu = line_write(3, cpu_line, 1);
  expect_resp(after_cpu, RESP_OKAY, "stream 3 on a line a CPU held");
  expect(cpu_load(env, 0, cpu_line) == after_cpu->spec.ops[0].data, "CPU 0 reads stream 3's write");
  expect(cpu_load(env, 1, base + 16) == stream1_ok[0]->spec.ops[0].data, "CPU 1 reads stream 1's write");
  expect(cpu_load(env, 0, base + 64) == stream2_more[0]->spec.ops[0].data, "CPU 0 reads stream 2's write");

  // Check that X saw nothing more and no response was lost
  env.wait_axi_idle(20000);
  info("AW %llu, B %llu (%llu SLVERR); %d acquire and %d release flits for X, %d withheld by the home",
       (unsigned long long)env.axi.aw_count(), (unsigned long long)env.axi.b_count(),
       (unsigned long long)env.axi.b_slverr(), x_acquires, x_releases, withheld);
  expect(env.axi.aw_count() == env.axi.b_count(), "every AW answered");
  expect(x_acquires == 1 && withheld == 1, "one acquire for X, none for the ops behind it");
  expect(x_releases == 0, "no release for X");
  expect_csr(env, TCB_ERR_TYPE, 0, "follow-on failures not logged");
  expect_csr(env, TCB_CNT_TIMEOUTS, 1, "CNT_TIMEOUTS counts one timeout");
  expect_csr(env, TCB_CNT_ERRORS, 1, "CNT_ERRORS counts the timeout only");

  // Drain every other line; the quarantined tracker keeps STATUS.IDLE low
  env.csr_write(TCB_CTRL, TCB_CTRL_DRAIN);
  env.run_until([&] {
    for (uint64_t l : lines_used)
      if (l != x && env.home.bridge_holds(l)) return false;
    return true;
  }, 20000, "the written lines to be written back");
  env.run(200);
  expect((env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE) == 0, "STATUS.IDLE low with a quarantined tracker");
  env.axi.final_check();
  env.ref.final_check();
  env.csr_write(TCB_CTRL, 0);

  // Reset to end the quarantine, then write X again
  info("reset with the acquire for X still withheld");
  env.home.acquire_hook = nullptr;
  env.monitor = nullptr;
  env.reset(4);
  AxiWrite* again = env.axi.write_lines(1, x * 64, 1);
  expect_resp(again, RESP_OKAY, "write to X after reset");
  env.finish();
}

// TIMEOUT written by the APB master while the bridge works: a small value, 0,
// a value again while an acquire is outstanding, and the reset value after a
// reset. The home withholds the answer to one acquire in each phase.

TB_TEST(timeout_rewritten, 800000) {
  restart(env);
  env.home.config.cpus = 2;
  env.set_window(4);
  env.ref.faults_expected = true;
  const uint64_t base = 0x10900000ull >> 6;
  const uint32_t kTimeout = 120;
  const uint64_t period = timeout_period(kTimeout);
  const uint64_t reset_period = timeout_period(TCB_TIMEOUT_RESET);

  // Withhold the answer to the first acquire of held_line for held_delay cycles
  uint64_t held_line = 0;
  uint64_t held_delay = 0;
  Cycle flit = kNever;
  Cycle decided = kNever;
  env.home.acquire_hook = [&](const RequestInfo& r, Decision& d) {
    if (r.line != held_line || decided != kNever) return false;
    decided = Log::cycle;
    d.answer = Answer::LATE;
    d.late_delay = held_delay;
    d.late_answer = Answer::NORMAL;
    return true;
  };
  env.monitor = [&](const BridgeIn&, const BridgeOut& out) {
    if (out.wacq.valid && out.wacq.addr == held_line && flit == kNever) flit = Log::cycle;
  };
  auto hold = [&](uint64_t line, uint64_t delay) {
    held_line = line;
    held_delay = delay;
    flit = kNever;
    decided = kNever;
  };

  // Write TIMEOUT through the APB master, with junk in the bytes that have no strobe
  auto write_timeout = [&](uint32_t value) {
    ApbOp* op = env.apb.write(TCB_TIMEOUT, 0xa5a50000u | value, 0x3);
    env.run_until([op] { return op->done; }, 1000, "the TIMEOUT write");
    Cycle done = op->done_cycle;
    expect_csr(env, TCB_TIMEOUT, value, "TIMEOUT reads back the value written");
    return done;
  };

  // Expect SLVERR from least to most cycles after start, and 64 more for the B path
  auto expect_slverr = [&](AxiWrite* w, Cycle start, uint64_t least, uint64_t most, const char* what) {
    if (w->bresp != RESP_SLVERR) {
      fail("check failed: %s: B on ID %d is OKAY, expected SLVERR from the timeout", what, w->spec.id);
      return;
    }
    if (start == kNever || w->b_cycle <= start) {
      fail("check failed: %s: SLVERR at cycle %llu, before the timeout could start", what,
           (unsigned long long)w->b_cycle);
      return;
    }
    uint64_t waited = w->b_cycle - start;
    info("%s: SLVERR %llu cycles after cycle %llu (timeout due %llu to %llu)", what, (unsigned long long)waited,
         (unsigned long long)start, (unsigned long long)least, (unsigned long long)most);
    if (waited < least || waited > most + 64)
      fail("check failed: %s: SLVERR %llu cycles after cycle %llu, expected %llu to %llu plus at most 64", what,
           (unsigned long long)waited, (unsigned long long)start, (unsigned long long)least,
           (unsigned long long)most);
  };

  // Wait for the late answer and the quarantine to end, then write the line again
  auto recover = [&](uint64_t line, int id, const char* what) {
    Cycle answered = decided + held_delay;
    if (!env.run_until([&] { return Log::cycle > answered + 20 && env.home.quiet(); }, held_delay + 4000,
                       "the late answer"))
      return;
    env.run_until([&] { return (env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE) != 0; }, 5000,
                  "STATUS.IDLE after the quarantine");
    env.csr_write(TCB_ERR_TYPE, TCB_ERR_VALID);
    env.clear_stream_errors(env.read_stream_errors());
    AxiWrite* again = env.axi.write_lines(id, line * 64, 1);
    if (!wait_b(env, again, 20000)) return;
    if (again->bresp != RESP_OKAY) fail("check failed: %s: the write after the quarantine answered SLVERR", what);
  };

  // Phase 1: a small TIMEOUT, and an acquire answered long after it
  info("phase 1: TIMEOUT written to %u by the APB master, an acquire answered after %u cycles", kTimeout,
       3 * kTimeout + 150);
  write_timeout(kTimeout);
  hold(base, 3 * kTimeout + 150);
  AxiWrite* first = env.axi.write_lines(0, base * 64, 1);
  if (!wait_b(env, first, 20000)) return;
  expect_slverr(first, flit, timeout_earliest(period), timeout_latest(period), "phase 1");
  expect_csr(env, TCB_ERR_TYPE, TCB_ERR_VALID | TCB_ERR_TIMEOUT, "phase 1: timeout logged");
  expect_csr(env, TCB_CNT_TIMEOUTS, 1, "phase 1: CNT_TIMEOUTS counts the timeout");
  recover(base, 0, "phase 1");
  if (Log::failed) return;

  // Phase 2: TIMEOUT 0, and an acquire answered after many periods
  const uint64_t disabled_delay = 20 * period;
  info("phase 2: TIMEOUT written to 0, an acquire answered after %llu cycles", (unsigned long long)disabled_delay);
  write_timeout(0);
  hold(base + 1, disabled_delay);
  AxiWrite* second = env.axi.write_lines(1, (base + 1) * 64, 1);
  if (!wait_b(env, second, 20000)) return;
  if (second->bresp != RESP_OKAY) fail("check failed: phase 2: B is SLVERR with TIMEOUT at 0");
  if (decided == kNever || second->b_cycle < decided + disabled_delay)
    fail("check failed: phase 2: B at cycle %llu, before the withheld Grant", (unsigned long long)second->b_cycle);
  expect_csr(env, TCB_CNT_TIMEOUTS, 1, "phase 2: no timeout while TIMEOUT is 0");
  if (Log::failed) return;

  // Phase 3: TIMEOUT set again while an acquire sent with TIMEOUT at 0 is outstanding
  const uint64_t disabled_wait = 4 * kTimeout;
  info("phase 3: TIMEOUT written to %u while an acquire has been outstanding for %llu cycles at 0", kTimeout,
       (unsigned long long)disabled_wait);
  if (!env.run_until([&] { return env.home.quiet(); }, 20000, "the fabric to go quiet")) return;
  hold(base + 2, disabled_wait + 3 * kTimeout + 150);
  AxiWrite* third = env.axi.write_lines(2, (base + 2) * 64, 1);
  if (!env.run_until([&] { return decided != kNever; }, 20000, "the withheld acquire")) return;
  env.run(disabled_wait);
  if (third->answered) fail("check failed: phase 3: B before TIMEOUT was set");
  Cycle enabled = write_timeout(kTimeout);
  if (!wait_b(env, third, 20000)) return;
  expect_slverr(third, enabled, 1, timeout_latest(period), "phase 3");
  expect_csr(env, TCB_CNT_TIMEOUTS, 2, "phase 3: CNT_TIMEOUTS counts the timeout");
  recover(base + 2, 2, "phase 3");
  if (Log::failed) return;

  // Phase 4: reset, then the reset value times out an acquire
  info("phase 4: reset, TIMEOUT back at %u, an acquire answered after %llu cycles", TCB_TIMEOUT_RESET,
       (unsigned long long)(9 * reset_period + 600));
  env.reset(4);
  expect_csr(env, TCB_TIMEOUT, TCB_TIMEOUT_RESET, "TIMEOUT back to its reset value");
  env.set_window(4);
  hold(base + 3, 9 * reset_period + 600);
  AxiWrite* fourth = env.axi.write_lines(3, (base + 3) * 64, 1);
  if (!wait_b(env, fourth, 20000)) return;
  expect_slverr(fourth, flit, timeout_earliest(reset_period), timeout_latest(reset_period), "phase 4");
  expect_csr(env, TCB_CNT_TIMEOUTS, 1, "phase 4: CNT_TIMEOUTS counts the timeout after reset");
  recover(base + 3, 3, "phase 4");
  env.home.acquire_hook = nullptr;
  env.monitor = nullptr;
  env.finish();
}

// DR-14: a ring context written while another stream has traffic

TB_TEST(dr14_ctx_write_busy, 800000) {
  restart(env);
  env.home.config.cpus = 2;
  const int kStream = 20;
  const uint16_t ctx = uint16_t(TCB_RING_CTX(kStream));
  auto context = [](int base, int size_log2) { return uint32_t(base) | (uint32_t(size_log2) << TCB_RING_CTX_SIZE_SHIFT); };
  const uint32_t reset_ctx = context(8 * kStream, 3);
  const uint32_t small_ctx = context(8 * kStream + 4, 0);
  const uint64_t base = 0x10900000ull >> 6;
  expect_csr(env, ctx, reset_ctx, "reset context of stream 20");

  // Count the acquires in flight for lines of the stream under test
  uint64_t region = base + 0x100;
  std::set<int> in_flight;
  size_t most = 0;
  env.monitor = [&](const BridgeIn& in, const BridgeOut& out) {
    for (int k = 0; k < 2; ++k)
      if (in.rsp_valid[k]) in_flight.erase(in.rsp_txn[k]);
    if (in.dat_valid) in_flight.erase(in.dat_txn);
    if (out.wacq.valid && out.wacq.addr >= region && out.wacq.addr < region + 0x1000) {
      in_flight.insert(out.wacq.txn);
      most = std::max(most, in_flight.size());
    }
  };
  auto slow_region = [&env, region](uint64_t latency) {
    env.home.acquire_hook = [region, latency](const RequestInfo& r, Decision& d) {
      if (r.line < region || r.line >= region + 0x1000) return false;
      d.latency = latency;
      return true;
    };
  };

  // Hold a stream 0 write in its acquire and write stream 20's context
  env.home.acquire_hook = [base](const RequestInfo& r, Decision& d) {
    if (r.line != base) return false;
    d.latency = 400;
    return true;
  };
  AxiWrite* busy = env.axi.write_lines(0, base * 64, 1);
  env.run_until([&] { return env.home.stats.acquires > 0; }, 2000, "stream 0's acquire");
  uint32_t errors_before = env.csr_read(TCB_CNT_ERRORS);
  info("stream 0 busy: writing RING_CTX(%d) = 0x%08x", kStream, small_ctx);
  env.csr_write(ctx, small_ctx);
  env.run(2);
  expect(!busy->answered, "stream 0's write still outstanding at the context write");
  expect_csr(env, ctx, reset_ctx, "context write while stream 0 is busy is ignored");
  expect_csr(env, TCB_ERR_TYPE, TCB_ERR_VALID | TCB_ERR_CTX_IGNORED, "ignored context write logged");
  expect_csr(env, TCB_ERR_STREAM, kStream, "ERR_STREAM holds the context's stream");
  expect_csr(env, TCB_ERR_ID, 0, "ERR_ID is zero for an ignored context write");
  expect_csr(env, TCB_ERR_ADDR_LO, 0, "ERR_ADDR_LO is zero for an ignored context write");
  expect_csr(env, TCB_ERR_ADDR_HI, 0, "ERR_ADDR_HI is zero for an ignored context write");
  expect_csr(env, TCB_CNT_ERRORS, errors_before + 1, "CNT_ERRORS counts the ignored context write");

  // Clear the log
  env.csr_write(TCB_ERR_TYPE, TCB_ERR_VALID);
  expect_csr(env, TCB_ERR_TYPE, 0, "log cleared");
  expect_csr(env, TCB_ERR_STREAM, 0, "clearing the log zeroes ERR_STREAM");
  if (!wait_b(env, busy, 5000)) return;
  expect(busy->bresp == RESP_OKAY, "stream 0's write answered OKAY");
  env.home.acquire_hook = nullptr;

  // Repeat the write on an idle bridge
  env.csr_write(TCB_CTRL, TCB_CTRL_DRAIN);
  env.run_until([&] { return (env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE) != 0; }, 5000, "STATUS.IDLE");
  env.csr_write(TCB_CTRL, 0);
  env.csr_write(ctx, small_ctx);
  env.run(2);
  expect_csr(env, ctx, small_ctx, "context write on an idle bridge takes effect");
  expect_csr(env, TCB_ERR_TYPE, 0, "an applied context write is not logged");
  info("stream %d now has 1 ring entry", kStream);

  // Run stream 20 with one ring entry, so one acquire at a time
  slow_region(60);
  std::vector<AxiWrite*> writes;
  for (int l = 0; l < 16; ++l) writes.push_back(env.axi.write_lines(kStream, (region + l) * 64, 1));
  for (int b = 0; b < 4; ++b) writes.push_back(env.axi.write_lines(kStream, (region + 16 + 4 * b) * 64, 4));
  env.wait_axi_idle(50000);
  for (AxiWrite* w : writes) expect(w->bresp == RESP_OKAY, "stream 20 write with 1 ring entry answered OKAY");
  info("ring of 1: 32 line ops, at most %zu acquire(s) in flight", most);
  if (most != 1) fail("check failed: %zu acquires in flight for a stream with 1 ring entry", most);
  for (int l = 0; l < 32; l += 7) {
    const AxiWrite* w = l < 16 ? writes[l] : writes[16 + (l - 16) / 4];
    const LineOpSpec& op = l < 16 ? w->spec.ops[0] : w->spec.ops[(l - 16) % 4];
    expect(cpu_load(env, l % 2, region + l) == op.data, "CPU reads a write of the 1-entry ring");
  }
  env.home.acquire_hook = nullptr;

  // Write a context with only a committed line in the window, which holds a tracker but no ring entry
  env.set_window(4000);
  AxiWrite* held = env.axi.write_lines(0, (base + 1) * 64, 1);
  if (!wait_b(env, held, 5000)) return;
  env.run(20);
  expect((env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE) == 0, "STATUS.IDLE low with a line in the window");
  env.csr_write(uint16_t(TCB_RING_CTX(21)), context(8 * 21, 2));
  env.run(2);
  expect_csr(env, uint16_t(TCB_RING_CTX(21)), context(8 * 21, 2), "context write with only a line in the window");
  expect_csr(env, TCB_ERR_TYPE, 0, "context write with only a line in the window is not logged");
  env.set_window(TCB_WINDOW_RESET);

  // Move streams 32 to 63 to two entries each, then give stream 20 entries 256 to 383
  env.csr_write(TCB_CTRL, TCB_CTRL_DRAIN);
  env.run_until([&] { return (env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE) != 0; }, 5000, "STATUS.IDLE");
  env.csr_write(TCB_CTRL, 0);
  for (int s = 32; s < 64; ++s) {
    env.csr_write(uint16_t(TCB_RING_CTX(s)), context(384 + 2 * (s - 32), 1));
    env.run(2);
    expect_csr(env, uint16_t(TCB_RING_CTX(s)), context(384 + 2 * (s - 32), 1), "idle context write of streams 32 to 63");
  }
  const uint32_t large_ctx = context(256, 7);
  env.csr_write(ctx, large_ctx);
  env.run(2);
  expect_csr(env, ctx, large_ctx, "context of 128 entries on an idle bridge");
  expect_csr(env, TCB_ERR_TYPE, 0, "applied context writes are not logged");
  info("stream %d now has 128 ring entries", kStream);

  // Run stream 20 with 128 entries, more in flight than the 8 after reset
  in_flight.clear();
  most = 0;
  region += 0x100;
  slow_region(300);
  AxiWrite* long1 = env.axi.write_lines(kStream, region * 64, 128);
  AxiWrite* long2 = env.axi.write_lines(kStream, (region + 128) * 64, 64);
  AxiWrite* other = env.axi.write_lines(40, (base + 2) * 64, 8);
  env.wait_axi_idle(50000);
  expect(long1->bresp == RESP_OKAY && long2->bresp == RESP_OKAY, "stream 20 bursts with 128 entries answered OKAY");
  expect(other->bresp == RESP_OKAY, "stream 40 with 2 entries answered OKAY");
  info("ring of 128: 192 line ops, at most %zu acquires in flight", most);
  if (most <= 8 || most > 128) fail("check failed: %zu acquires in flight for a stream with 128 ring entries", most);
  for (int l = 0; l < 192; l += 37) {
    const LineOpSpec& op = l < 128 ? long1->spec.ops[l] : long2->spec.ops[l - 128];
    expect(cpu_load(env, l % 2, region + l) == op.data, "CPU reads a write of the 128-entry ring");
  }
  env.home.acquire_hook = nullptr;
  env.monitor = nullptr;
  env.finish();
}

// DR-4: a younger write loses its line to a CPU store and re-acquires it

TB_TEST(dr4_reacquire_after_loss, 400000) {
  restart(env);
  env.home.config.cpus = 2;
  env.home.config.cpu_op_prob = 0.0;
  const uint64_t kHeldGrant = 300;
  const uint64_t base = 0x10100000ull >> 6;
  const Mask store_masks[] = {kFullMask, 0x00ff00ff00ff00ffull, 0xf0f0f0f0f0f0f0f0ull};
  const uint32_t windows[] = {0, 8, 64};
  uint32_t losses = 0;

  for (int round = 0; round < 6 && !Log::failed; ++round) {
    bool partial = round % 2 == 0;
    uint64_t line_a = base + 4 * round;
    uint64_t line_b = line_a + 1;
    Mask store_mask = store_masks[round % 3];
    env.set_window(windows[round / 2]);
    info("round %d: %s W1 to line 0x%llx, CPU store mask 0x%016llx", round, partial ? "partial" : "full",
         (unsigned long long)line_b, (unsigned long long)store_mask);

    // Hold W0's grant, grant W1 at once
    int acquires_a = 0;
    Cycle acquire_a_cycle = kNever;
    std::vector<int> ops_b;
    env.home.acquire_hook = [&, line_a, line_b](const RequestInfo& r, Decision& d) {
      if (r.line == line_a) {
        ++acquires_a;
        if (acquire_a_cycle == kNever) acquire_a_cycle = Log::cycle;
        d.latency = kHeldGrant;
        return true;
      }
      if (r.line == line_b) {
        ops_b.push_back(r.op);
        d.latency = 4;
        return true;
      }
      return false;
    };

    // Queue W0 to A, then the younger non-relaxed W1 to B, on one ID
    Line before_a = env.home.coherent_value(line_a);
    Line before_b = env.home.coherent_value(line_b);
    AxiWrite* w0 = env.axi.write_lines(0, line_a * 64, 1);
    AxiWrite* w1 = partial ? env.axi.write(0, line_b * 64 + 16 * (round % 4), 0, 4, BURST_INCR, 0, STROBE_FULL)
                           : env.axi.write_lines(0, line_b * 64, 1);
    const LineOpSpec& op0 = w0->spec.ops[0];
    const LineOpSpec& op1 = w1->spec.ops[0];
    if (partial == (op1.mask == kFullMask) || op1.mask == 0) {
      fail("round %d: W1 mask 0x%016llx does not fit the case", round, (unsigned long long)op1.mask);
      break;
    }
    int want_op = partial ? ACQ_READ_UNIQUE : ACQ_CLAIM_UNIQUE;

    // Wait until W1 holds B while W0's acquire is still held
    if (!env.run_until([&] { return env.home.bridge_holds(line_b); }, 2000, "W1's grant")) break;
    env.run(20);

    // Store to B from a CPU, which the uncommitted W1 must answer with SnpRespI
    uint64_t home_losses = env.home.stats.losses;
    auto stored = std::make_shared<std::pair<bool, Line>>();
    CpuOp store;
    store.kind = CpuOp::STORE;
    store.line = line_b;
    store.mask = store_mask;
    store.on_done = [stored](const Line& v) {
      stored->first = true;
      stored->second = v;
    };
    env.home.cpu_op(0, store);
    if (!env.run_until([stored] { return stored->first; }, 5000, "the CPU store")) break;
    if (acquire_a_cycle == kNever || Log::cycle >= acquire_a_cycle + kHeldGrant)
      fail("round %d: the CPU store finished after W0's grant, the case was not reached", round);
    expect(w0->answered == false && w1->answered == false, "no B response before W0 is granted");
    expect(equal_under(stored->second, before_b, ~store_mask), "CPU store took B without W1's bytes (SnpRespI)");
    if (env.home.stats.losses != home_losses + 1)
      fail("round %d: the home saw %llu losses for the store, expected 1", round,
           (unsigned long long)(env.home.stats.losses - home_losses));
    ++losses;
    expect_csr(env, TCB_CNT_LOSSES, losses, "CNT_LOSSES counts the loss");

    // Wait for W0 to commit, then for W1 to re-acquire B and commit
    if (!wait_b(env, w0, 5000) || !wait_b(env, w1, 5000)) break;
    expect(w0->bresp == RESP_OKAY, "W0 answered OKAY");
    expect(w1->bresp == RESP_OKAY, "W1 answered OKAY");
    if (w1->b_cycle < acquire_a_cycle + kHeldGrant)
      fail("round %d: W1's B at cycle %llu, before W0's grant (not before cycle %llu)", round,
           (unsigned long long)w1->b_cycle, (unsigned long long)(acquire_a_cycle + kHeldGrant));

    // Check that a CPU that sees W1 on B sees W0 on A
    Line want_b = merge(stored->second, op1.data, op1.mask);
    Line want_a = merge(before_a, op0.data, op0.mask);
    Line seen_b = cpu_load(env, 1, line_b);
    if (seen_b != want_b) fail("round %d: B reads wrong: %s", round, diff_lines(seen_b, want_b).c_str());
    expect(seen_b == env.ref.value(line_b), "B matches the reference model");
    Line seen_a = cpu_load(env, 1, line_a);
    if (seen_a != want_a) fail("round %d: A reads wrong after B showed W1: %s", round, diff_lines(seen_a, want_a).c_str());

    // Count one extra acquire of B, of the kind W1's mask calls for
    env.run(100);
    if (acquires_a != 1) fail("round %d: %d acquires of A, expected 1", round, acquires_a);
    if (ops_b.size() != 2) fail("round %d: %zu acquires of B, expected 2 (one re-acquire)", round, ops_b.size());
    for (int op : ops_b)
      if (op != want_op) fail("round %d: B acquired with %s, expected %s", round, acq_name(op), acq_name(want_op));
    expect_csr(env, TCB_CNT_LOSSES, losses, "CNT_LOSSES unchanged after the re-acquire");
    env.home.acquire_hook = nullptr;
  }
  env.home.acquire_hook = nullptr;
  env.finish();
}

}  // namespace tb
