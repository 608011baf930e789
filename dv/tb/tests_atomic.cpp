// Top-level tests of the atomic unit
#include <algorithm>
#include <map>
#include <memory>

#include "atomics.h"
#include "probes.h"

namespace tb {

namespace {

constexpr uint64_t kAtomicLine = 0x60000000ull >> 6;
constexpr uint64_t kFillLine = 0x61000000ull >> 6;

struct OpCase {
  int opcode;
  int bytes;
  bool compare_equal;
};

const OpCase kOpCases[] = {
    {ATOP_ADD, 4, false}, {ATOP_ADD, 8, false}, {ATOP_SWAP, 4, false}, {ATOP_SWAP, 8, false},
    {ATOP_CAS, 4, true},  {ATOP_CAS, 4, false}, {ATOP_CAS, 8, true},   {ATOP_CAS, 8, false},
    {ATOP_CAS, 16, true}, {ATOP_CAS, 16, false},
};

void atomic_env(Env& env) {
  env.axi.atomics_built = true;
  env.axi.reads_built = true;
}

// Operand lanes for a case; a compare value is taken from the line as the reference holds it
Line case_wdata(Rng& rng, const OpCase& c, int offset, const Line& before) {
  uint64_t lo = rng.next(), hi = rng.next();
  // Fetch-adds near the top of the range check the carry out of the field
  if (c.opcode == ATOP_ADD && rng.chance(0.3)) lo = ~0ull - rng.range(0, 3);
  uint64_t compare_lo = line_field(before, offset, std::min(c.bytes, 8));
  uint64_t compare_hi = c.bytes > 8 ? line_field(before, offset + 8, 8) : 0;
  if (!c.compare_equal) compare_lo ^= 1ull << rng.range(0, 8 * std::min(c.bytes, 8) - 1);
  return atomic_wdata(c.opcode, offset, c.bytes, lo, hi, compare_lo, compare_hi);
}

int aligned_offset(Rng& rng, const OpCase& c) {
  int window = 1 << atomic_size(c.opcode, c.bytes);
  return int(rng.range(0, 64 / window - 1)) * window;
}

bool wait_r_count(Env& env, const RCapture& cap, int id, size_t n, uint64_t max_cycles) {
  return env.run_until([&cap, id, n] { return cap.count(id) >= n; }, max_cycles, "an R beat");
}

// Check one atomic's R beat against the old line
void check_old(const RBeat* beat, const OpCase& c, int offset, const Line& before, const char* what) {
  if (!beat) {
    fail("%s: no R beat", what);
    return;
  }
  Mask location = atomic_location(offset, c.bytes);
  Line want{};
  want = merge(want, before, location);
  if (beat->resp != RESP_OKAY) fail("%s: RRESP %d, expected OKAY", what, beat->resp);
  if (!beat->last) fail("%s: RLAST low on the atomic's only beat", what);
  if (beat->data != want) fail("%s: old value on R is wrong:%s", what, diff_lines(beat->data, want).c_str());
}

}  // namespace

// Every opcode and size, with the line in memory, dirty in a CPU, or behind a write of the stream

TB_TEST(atomic_ops, 1500000) {
  atomic_env(env);
  env.home.config.cpus = 2;
  env.reset(4);
  env.set_window(uint32_t(env.rng.range(0, 24)));
  auto cap = capture_r(env);
  const char* places[] = {"memory", "CPU dirty", "behind a write", "bridge window"};
  int n = 0;

  for (int place = 0; place < 4 && !Log::failed; ++place) {
    info("line %s", places[place]);
    for (const OpCase& c : kOpCases) {
      if (Log::failed) break;
      int id = 8 + n % 4;
      uint64_t line = kAtomicLine + 2 * n++;
      int offset = aligned_offset(env.rng, c);
      uint64_t addr = line * 64 + offset;
      char what[128];
      snprintf(what, sizeof what, "%s of %d bytes at 0x%llx (%s%s)", atomic_name(c.opcode), c.bytes,
               (unsigned long long)addr, places[place],
               c.opcode == ATOP_CAS ? (c.compare_equal ? ", compare equal" : ", compare differs") : "");

      // Place the line, then take the expected old value from the reference
      Line before = env.ref.value(line);
      if (place == 1) {
        cpu_store(env, 1, line, env.rng.next() | atomic_location(offset, c.bytes));
        before = env.ref.value(line);
      } else if (place == 2 || place == 3) {
        AxiWrite* w = env.axi.write(id, line * 64, 0, 6, BURST_INCR, 0, place == 2 ? STROBE_RANDOM : STROBE_FULL);
        before = merge(before, w->spec.ops[0].data, w->spec.ops[0].mask);
        if (place == 3 && !wait_b(env, w, 20000)) break;
      }

      size_t r_before = cap->count(id);
      Line wdata = case_wdata(env.rng, c, offset, before);
      AxiWrite* a = device_atomic(env, id, addr, c.opcode, c.bytes, wdata);
      if (!wait_b(env, a, 20000) || !wait_r_count(env, *cap, id, r_before + 1, 20000)) break;
      if (a->bresp != RESP_OKAY) fail("%s: BRESP %d, expected OKAY", what, a->bresp);
      check_old(cap->nth(id, r_before), c, offset, before, what);

      // The line afterwards, seen by a CPU through the home
      Line want = atomic_apply(c.opcode, offset, c.bytes, wdata, before);
      Line seen = cpu_load(env, 0, line);
      if (seen != want) fail("%s: line afterwards is wrong:%s", what, diff_lines(seen, want).c_str());
    }
  }

  // Sixteen atomics at once on sixteen streams, with the grants held back
  if (!Log::failed) {
    env.home.config.grant_latency = {150, 150};
    env.home.config.data_latency = {150, 150};
    std::vector<AxiWrite*> batch;
    for (int k = 0; k < 16; ++k) {
      const OpCase& c = kOpCases[k % 10];
      uint64_t line = kAtomicLine + 200 + k;
      int offset = aligned_offset(env.rng, c);
      batch.push_back(device_atomic(env, 16 + k, line * 64 + offset, c.opcode, c.bytes,
                                    case_wdata(env.rng, c, offset, env.ref.value(line))));
    }
    size_t most = 0;
    env.run_until(
        [&] {
          size_t outstanding = 0;
          for (AxiWrite* w : batch) outstanding += w->aw_done && !w->answered;
          most = std::max(most, outstanding);
          return env.axi.idle();
        },
        20000, "sixteen atomics");
    info("sixteen atomics: %zu outstanding at most", most);
    if (most < 8) fail("at most %zu atomics were outstanding at once, the bridge takes up to 8", most);
    for (int k = 0; k < 16; ++k) cpu_load(env, k % 2, kAtomicLine + 200 + k);
  }
  env.finish();
}

// Fetch-adds of the device and of two CPUs on two counters of one line, one
// of 8 bytes and one of 4

TB_TEST(atomic_counter, 1500000) {
  atomic_env(env);
  env.home.config.cpus = 2;
  env.home.config.cpu_latency = {1, 8};
  env.home.config.grant_latency = {4, 30};
  env.home.config.data_latency = {6, 40};
  env.reset(4);
  env.set_window(uint32_t(env.rng.range(0, 20)));
  randomize_axi(env);
  auto cap = capture_r(env);

  const uint64_t line = kAtomicLine + 0x400;
  const int offsets[2] = {0x18, 0x24};
  const int sizes[2] = {8, 4};
  const uint64_t field_masks[2] = {~0ull, 0xffffffffull};
  uint64_t start[2];
  for (int k = 0; k < 2; ++k) start[k] = line_field(env.ref.value(line), offsets[k], sizes[k]);

  struct Add {
    int counter;
    bool device;
    int id;
    size_t r_index;
    uint64_t operand;
    std::shared_ptr<CpuAtomicResult> cpu;
  };
  std::vector<Add> adds;
  std::map<int, size_t> per_id;
  uint64_t total[2] = {0, 0};

  // Device adds on six streams and CPU adds, in waves
  for (int wave = 0; wave < 12 && !Log::failed; ++wave) {
    for (int k = 0; k < 8; ++k) {
      int counter = int(env.rng.range(0, 1));
      int id = int(env.rng.range(0, 5));
      uint64_t operand = env.rng.range(1, 1000);
      uint64_t addr = line * 64 + offsets[counter];
      device_atomic(env, id, addr, ATOP_ADD, sizes[counter],
                    atomic_wdata(ATOP_ADD, offsets[counter], sizes[counter], operand));
      adds.push_back({counter, true, id, per_id[id]++, operand, nullptr});
      total[counter] += operand;
    }
    for (int cpu = 0; cpu < 2; ++cpu) {
      int counter = int(env.rng.range(0, 1));
      uint64_t operand = env.rng.range(1, 1000);
      uint64_t addr = line * 64 + offsets[counter];
      auto result = cpu_atomic(env, cpu, addr, ATOP_ADD, sizes[counter],
                               atomic_wdata(ATOP_ADD, offsets[counter], sizes[counter], operand));
      adds.push_back({counter, false, -1, 0, operand, result});
      total[counter] += operand;
    }
    env.run(env.rng.range(0, 60));
  }
  env.wait_axi_idle(100000);
  env.run_until([&] { return env.home.cpus_idle(); }, 20000, "the CPU adds");
  Line seen = cpu_load(env, 0, line);

  // The old values, taken relative to the start, must chain one add after another
  for (int k = 0; k < 2 && !Log::failed; ++k) {
    std::vector<std::pair<uint64_t, uint64_t>> chain;
    size_t device = 0;
    for (const Add& a : adds) {
      if (a.counter != k) continue;
      uint64_t old;
      if (a.device) {
        const RBeat* b = cap->nth(a.id, a.r_index);
        if (!b || b->resp != RESP_OKAY) {
          fail("device add %zu on ID %d has no OKAY R beat", a.r_index, a.id);
          return;
        }
        old = line_field(b->data, offsets[k], sizes[k]);
        ++device;
      } else {
        old = line_field(a.cpu->old, offsets[k], sizes[k]);
      }
      chain.push_back({(old - start[k]) & field_masks[k], a.operand});
    }
    std::sort(chain.begin(), chain.end());
    uint64_t expected = 0;
    for (size_t n = 0; n < chain.size(); ++n) {
      if (chain[n].first != expected) {
        fail("counter of %d bytes: add %zu in execution order saw start+%llu, expected start+%llu (an add was lost "
             "or ran twice)",
             sizes[k], n, (unsigned long long)chain[n].first, (unsigned long long)expected);
        break;
      }
      expected = (expected + chain[n].second) & field_masks[k];
    }
    uint64_t moved = (line_field(seen, offsets[k], sizes[k]) - start[k]) & field_masks[k];
    info("counter of %d bytes: %zu adds (%zu by the device), moved by %llu, the adds sum to %llu", sizes[k],
         chain.size(), device, (unsigned long long)moved, (unsigned long long)(total[k] & field_masks[k]));
    if (moved != (total[k] & field_masks[k]))
      fail("counter of %d bytes moved by %llu, the adds sum to %llu", sizes[k], (unsigned long long)moved,
           (unsigned long long)(total[k] & field_masks[k]));
  }
  env.finish();
}

// DR-8: a compare-and-swap racing a CPU store to its line, with fills on the write port

TB_TEST(dr8_cas_store_race, 2000000) {
  atomic_env(env);
  env.home.config.cpus = 2;
  env.home.config.cpu_latency = {1, 3};
  env.home.config.grant_latency = {8, 20};
  env.home.config.data_latency = {4, 12};
  env.reset(4);
  env.set_window(8);
  auto cap = capture_r(env);
  int cas_first = 0, store_first = 0;
  const int rounds = int(args.get_int("rounds", 32));

  for (int round = 0; round < rounds && !Log::failed; ++round) {
    // Partial writes of other streams keep fills coming
    for (int k = 0; k < 24; ++k)
      env.axi.write(20 + k % 4, (kFillLine + (round * 24 + k) % 512) * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM);

    OpCase c = kOpCases[4 + 2 * (round % 3)];
    uint64_t line = kAtomicLine + 0x800 + round;
    int offset = aligned_offset(env.rng, c);
    Mask location = atomic_location(offset, c.bytes);
    Line before = env.ref.value(line);
    Line wdata = case_wdata(env.rng, c, offset, before);
    Mask store_mask = location | (env.rng.next() & env.rng.next());
    int id = 12;

    // Sweep the store from well before the atomic to after it
    int lead = round * 3 - 30;
    auto stored = std::make_shared<std::pair<bool, Line>>();
    CpuOp store;
    store.kind = CpuOp::STORE;
    store.line = line;
    store.mask = store_mask;
    store.on_done = [stored](const Line& v) {
      stored->first = true;
      stored->second = v;
    };
    size_t r_before = cap->count(id);
    AxiWrite* a = nullptr;
    if (lead < 0) {
      env.home.cpu_op(0, store);
      env.run(uint64_t(-lead));
      a = device_atomic(env, id, line * 64 + offset, c.opcode, c.bytes, wdata);
    } else {
      a = device_atomic(env, id, line * 64 + offset, c.opcode, c.bytes, wdata);
      env.run(uint64_t(lead));
      env.home.cpu_op(0, store);
    }
    if (!wait_b(env, a, 40000) || !wait_r_count(env, *cap, id, r_before + 1, 40000)) break;
    if (!env.run_until([stored] { return stored->first; }, 40000, "the CPU store")) break;
    const RBeat* beat = cap->nth(id, r_before);
    expect(a->bresp == RESP_OKAY && beat->resp == RESP_OKAY, "the compare-and-swap is answered OKAY on B and R");

    // Either order is allowed, and the atomic executes exactly once in it
    Line seen = cpu_load(env, 1, line);
    Line store_bytes = stored->second;
    Line if_cas_first = merge(atomic_apply(c.opcode, offset, c.bytes, wdata, before), store_bytes, store_mask);
    Line after_store = merge(before, store_bytes, store_mask);
    Line if_store_first = atomic_apply(c.opcode, offset, c.bytes, wdata, after_store);
    if (equal_under(beat->data, before, location) && seen == if_cas_first) {
      ++cas_first;
    } else if (equal_under(beat->data, after_store, location) && seen == if_store_first) {
      ++store_first;
    } else {
      fail("round %d (store %+d cycles from the atomic): old value and line fit neither order; old value%s; line "
           "against atomic-first%s",
           round, lead, diff_lines(merge(beat->data, before, ~location), before).c_str(),
           diff_lines(seen, if_cas_first).c_str());
    }
  }
  env.wait_axi_idle(100000);
  env.finish();
  printf("snoop_bound: max %llu cycles (target 8), compare-and-swap first %d, store first %d\n",
         (unsigned long long)env.home.stats.max_snoop_latency, cas_first, store_first);
  if (!Log::failed && (cas_first == 0 || store_first == 0))
    fail("the sweep reached only one order (%d atomic first, %d store first)", cas_first, store_first);
  if (env.home.stats.max_snoop_latency > 8)
    fail("a snoop was answered after %llu cycles", (unsigned long long)env.home.stats.max_snoop_latency);
}

// Every refusal case: SLVERR on B and R, zero data, no memory effect, logged as refused

TB_TEST(atomic_refused, 600000) {
  atomic_env(env);
  env.home.config.cpus = 1;
  env.reset(4);
  auto cap = capture_r(env);
  struct Refusal {
    const char* name;
    int opcode;
    int size;
    int len;
    int offset;
    uint8_t user;
  };
  const Refusal cases[] = {
      {"reserved opcode 4", 4, 3, 0, 0x08, 0},         {"reserved opcode 5", 5, 3, 0, 0x10, 0},
      {"reserved opcode 6", 6, 2, 0, 0x04, 0},         {"reserved opcode 7", 7, 4, 0, 0x20, 0},
      {"no-snoop fetch-add", ATOP_ADD, 3, 0, 0x08, USER_NOSNOOP},
      {"no-snoop compare-and-swap", ATOP_CAS, 4, 0, 0x10, USER_NOSNOOP},
      {"fetch-add with AWLEN 1", ATOP_ADD, 2, 1, 0x00, 0}, {"swap with AWLEN 3", ATOP_SWAP, 3, 3, 0x00, 0},
      {"compare-and-swap with AWLEN 1", ATOP_CAS, 3, 1, 0x00, 0},
      {"fetch-add of 1 byte", ATOP_ADD, 0, 0, 0x01, 0}, {"fetch-add of 2 bytes", ATOP_ADD, 1, 0, 0x02, 0},
      {"fetch-add of 16 bytes", ATOP_ADD, 4, 0, 0x10, 0}, {"swap of 32 bytes", ATOP_SWAP, 5, 0, 0x20, 0},
      {"swap of 64 bytes", ATOP_SWAP, 6, 0, 0x00, 0},   {"compare-and-swap, AWSIZE 2", ATOP_CAS, 2, 0, 0x04, 0},
      {"compare-and-swap, AWSIZE 6", ATOP_CAS, 6, 0, 0x00, 0},
      {"compare-and-swap, AWSIZE 1", ATOP_CAS, 1, 0, 0x02, 0},
      {"misaligned fetch-add of 8 bytes", ATOP_ADD, 3, 0, 0x04, 0},
      {"misaligned swap of 4 bytes", ATOP_SWAP, 2, 0, 0x02, 0},
      {"misaligned compare-and-swap of 16 bytes", ATOP_CAS, 5, 0, 0x10, 0},
      {"misaligned compare-and-swap of 4 bytes", ATOP_CAS, 3, 0, 0x0c, 0},
  };
  uint32_t errors = env.csr_read(TCB_CNT_ERRORS);
  int n = 0;
  for (const Refusal& r : cases) {
    if (Log::failed) break;
    int id = 0x30 + n % 8;
    int stream = env.ref.stream_of(id);
    uint64_t line = kAtomicLine + 0xC00 + n++;
    uint64_t addr = line * 64 + uint64_t(r.offset);
    Line before = env.ref.value(line);
    info("%s at 0x%llx on ID 0x%02x", r.name, (unsigned long long)addr, id);

    // A valid atomic on the same ID before and after keeps the R order in view
    const OpCase& good = kOpCases[n % 10];
    uint64_t good_line = kAtomicLine + 0xD00 + n;
    int good_offset = aligned_offset(env.rng, good);
    Line good_before = env.ref.value(good_line);
    size_t r_before = cap->count(id);
    device_atomic(env, id, good_line * 64 + good_offset, good.opcode, good.bytes,
                  case_wdata(env.rng, good, good_offset, good_before));
    uint8_t user = uint8_t(r.user | ((r.opcode & 7) << kUserAtopShift));
    AxiWrite* w = env.axi.write(id, addr, r.len, r.size, BURST_INCR, user, STROBE_FULL);
    if (!w->spec.refused) {
      fail("%s: the harness does not count it as refused", r.name);
      break;
    }
    if (!wait_b(env, w, 20000) || !wait_r_count(env, *cap, id, r_before + 2, 20000)) break;

    char what[160];
    snprintf(what, sizeof what, "%s: B is SLVERR", r.name);
    expect(w->bresp == RESP_SLVERR, what);
    const RBeat* beat = cap->nth(id, r_before + 1);
    bool zero = std::all_of(beat->data.begin(), beat->data.end(), [](uint8_t b) { return b == 0; });
    if (beat->resp != RESP_SLVERR || !beat->last || !zero)
      fail("%s: R beat has RRESP %d, RLAST %d, %s data; expected SLVERR, RLAST and zero data", r.name, beat->resp,
           beat->last, zero ? "zero" : "nonzero");
    snprintf(what, sizeof what, "%s: the valid atomic ahead of it on the ID is answered first, OKAY", r.name);
    expect(cap->nth(id, r_before)->resp == RESP_OKAY, what);

    // Logged once as refused, with its stream, ID and full address
    expect_csr(env, TCB_ERR_TYPE, TCB_ERR_VALID | TCB_ERR_REFUSED, r.name);
    expect_csr(env, TCB_ERR_STREAM, uint32_t(stream), r.name);
    expect_csr(env, TCB_ERR_ID, uint32_t(id), r.name);
    expect_csr(env, TCB_ERR_ADDR_LO, uint32_t(addr), r.name);
    expect_csr(env, TCB_ERR_ADDR_HI, uint32_t(addr >> 32), r.name);
    expect_csr(env, TCB_CNT_ERRORS, ++errors, r.name);
    env.csr_write(TCB_ERR_TYPE, TCB_ERR_VALID);

    // No memory effect and no stream error
    Line seen = cpu_load(env, 0, line);
    if (seen != before) fail("%s: the line changed:%s", r.name, diff_lines(seen, before).c_str());
    if (env.read_stream_errors() != 0) fail("%s: a stream entered the error state", r.name);
  }
  env.finish();
}

// Reads and atomics on one ID share one R order

TB_TEST(atomic_read_r_order, 800000) {
  atomic_env(env);
  env.home.config.data_latency = {4, 160};
  env.home.config.grant_latency = {4, 60};
  env.reset(4);
  env.axi.rready_prob = 0.7;
  auto cap = capture_r(env);
  const int id = 0x21;
  uint64_t base = kAtomicLine + 0x1000;

  struct Expect {
    Cycle accepted;
    bool atomic;
    int beats;
    const void* what;
  };
  std::vector<AxiRead*> reads;
  std::vector<AxiWrite*> atomics;
  for (int round = 0; round < 6 && !Log::failed; ++round) {
    // Reads of 1 to 4 lines mixed with atomics, some on the lines being read
    for (int k = 0; k < 12; ++k) {
      uint64_t line = base + round * 64 + k * 4;
      if (k % 3 == 1) {
        const OpCase& c = kOpCases[(round + k) % 10];
        int offset = aligned_offset(env.rng, c);
        uint64_t target = k % 2 ? line - 4 : line;
        atomics.push_back(device_atomic(env, id, target * 64 + offset, c.opcode, c.bytes,
                                        case_wdata(env.rng, c, offset, env.ref.value(target))));
      } else {
        reads.push_back(env.axi.read_lines(id, line * 64, 1 + (k + round) % 4));
      }
      if (k % 4 == 3) env.axi.read_lines(id + 1, (line + 1) * 64, 2);
    }
    env.wait_axi_idle(200000);
  }

  // Rebuild the acceptance order of the ID and compare burst by burst
  std::vector<Expect> order;
  for (AxiRead* r : reads) order.push_back({r->ar_cycle, false, r->len + 1, r});
  for (AxiWrite* w : atomics) order.push_back({w->aw_cycle, true, 1, w});
  std::stable_sort(order.begin(), order.end(), [](const Expect& a, const Expect& b) {
    return a.accepted != b.accepted ? a.accepted < b.accepted : a.atomic && !b.atomic;
  });
  size_t beat = 0;
  for (size_t k = 0; k < order.size() && !Log::failed; ++k) {
    for (int b = 0; b < order[k].beats; ++b) {
      const RBeat* r = cap->nth(id, beat++);
      if (!r) {
        fail("burst %zu on ID 0x%02x has no R beat %d", k, id, b);
        break;
      }
      if (r->last != (b == order[k].beats - 1))
        fail("burst %zu on ID 0x%02x (%s accepted at cycle %llu): beat %d has RLAST %d, so R left out of order", k, id,
             order[k].atomic ? "atomic" : "read", (unsigned long long)order[k].accepted, b, r->last);
    }
  }
  info("%zu reads and %zu atomics on ID 0x%02x returned in acceptance order", reads.size(), atomics.size(), id);
  env.finish();
}

// Atomics behind writes of their stream, with the relaxed bit set on some

TB_TEST(atomic_behind_writes, 800000) {
  atomic_env(env);
  env.home.config.cpus = 2;
  env.reset(4);
  env.set_window(4);
  auto cap = capture_r(env);
  const uint64_t kHeld = 300;

  for (int round = 0; round < 8 && !Log::failed; ++round) {
    int id = 0x40 + round % 2;
    uint64_t line_a = kAtomicLine + 0x1800 + 4 * round;
    uint64_t line_b = line_a + 1;
    uint64_t line_c = line_a + 2;
    const OpCase& c = kOpCases[(round * 3) % 10];
    const OpCase& d = kOpCases[(round * 7 + 1) % 10];
    uint8_t relaxed = round % 2 ? USER_RELAXED : 0;

    // Hold the older write's grant; the other lines are granted at once
    Cycle held_from = kNever;
    env.home.acquire_hook = [&, line_a](const RequestInfo& r, Decision& decision) {
      if (r.line != line_a) {
        decision.latency = 4;
        return true;
      }
      if (held_from == kNever) held_from = Log::cycle;
      decision.latency = kHeld;
      return true;
    };

    // W0 to A, W1 to B, an atomic on B and one on its own line C, all on one ID
    Line before_b = env.ref.value(line_b);
    Line before_c = env.ref.value(line_c);
    AxiWrite* w0 = env.axi.write(id, line_a * 64, 0, 6, BURST_INCR, 0, round % 4 < 2 ? STROBE_FULL : STROBE_RANDOM);
    AxiWrite* w1 = env.axi.write(id, line_b * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM);
    Line after_w1 = merge(before_b, w1->spec.ops[0].data, w1->spec.ops[0].mask);
    int offset_b = aligned_offset(env.rng, c);
    int offset_c = aligned_offset(env.rng, d);
    Line wdata_b = case_wdata(env.rng, c, offset_b, after_w1);
    Line wdata_c = case_wdata(env.rng, d, offset_c, before_c);
    size_t r_before = cap->count(id);
    AxiWrite* atomic_b = device_atomic(env, id, line_b * 64 + offset_b, c.opcode, c.bytes, wdata_b, relaxed);
    AxiWrite* atomic_c = device_atomic(env, id, line_c * 64 + offset_c, d.opcode, d.bytes, wdata_c, relaxed);

    // While A is held, a CPU sees neither W1 nor either atomic
    if (!env.run_until([&] { return held_from != kNever && atomic_c->aw_done; }, 4000, "the held acquire")) break;
    env.run(60);
    Line early_b = cpu_load(env, 1, line_b);
    Line early_c = cpu_load(env, 1, line_c);
    if (Log::cycle < held_from + kHeld) {
      if (early_b != before_b)
        fail("round %d: line B changed while the older write to A is not visible:%s", round,
             diff_lines(early_b, before_b).c_str());
      if (early_c != before_c)
        fail("round %d: line C changed while the older write to A is not visible%s:%s", round,
             relaxed ? " (atomic with AWUSER relaxed set)" : "", diff_lines(early_c, before_c).c_str());
    } else {
      fail("round %d: the CPU loads ended after A's grant, the case was not reached", round);
    }

    if (!wait_b(env, w0, 5000) || !wait_b(env, atomic_c, 5000)) break;
    if (!wait_r_count(env, *cap, id, r_before + 2, 5000)) break;
    expect(w0->bresp == RESP_OKAY && w1->bresp == RESP_OKAY, "the writes are answered OKAY");
    expect(atomic_b->bresp == RESP_OKAY && atomic_c->bresp == RESP_OKAY, "the atomics are answered OKAY");
    check_old(cap->nth(id, r_before), c, offset_b, after_w1, "atomic behind a write of its line");
    check_old(cap->nth(id, r_before + 1), d, offset_c, before_c, "atomic behind a held write of its stream");
    Line want_b = atomic_apply(c.opcode, offset_b, c.bytes, wdata_b, after_w1);
    Line want_c = atomic_apply(d.opcode, offset_c, d.bytes, wdata_c, before_c);
    Line seen_b = cpu_load(env, 0, line_b);
    Line seen_c = cpu_load(env, 0, line_c);
    if (seen_b != want_b) fail("round %d: line B afterwards is wrong:%s", round, diff_lines(seen_b, want_b).c_str());
    if (seen_c != want_c) fail("round %d: line C afterwards is wrong:%s", round, diff_lines(seen_c, want_c).c_str());
    env.home.acquire_hook = nullptr;
  }
  env.home.acquire_hook = nullptr;
  env.finish();
}

// Snoops that land on atomics in flight, from the acquire to the window

TB_TEST(atomic_snoops, 2000000) {
  atomic_env(env);
  env.home.config.cpus = 3;
  env.home.config.cpu_latency = {1, 4};
  env.home.config.grant_latency = {4, 24};
  env.home.config.data_latency = {4, 24};
  env.home.config.credits[CC_DAT] = 9;
  env.home.config.credits[CC_SNPRSP] = 8;
  env.reset(4);
  env.set_window(uint32_t(env.rng.range(4, 32)));
  randomize_axi(env);

  // CPU agents load, store and add on the same few lines
  std::vector<uint64_t> lines;
  for (int l = 0; l < 6; ++l) lines.push_back(kAtomicLine + 0x2000 + l);
  env.home.config.cpu_lines = lines;
  env.home.config.cpu_op_prob = 0.05;
  env.home.config.cpu_store_prob = 0.3;

  const int count = int(args.get_int("atomics", 400));
  for (int k = 0; k < count && !Log::failed; ++k) {
    const OpCase& c = kOpCases[env.rng.range(0, 9)];
    uint64_t line = env.rng.pick(lines);
    int offset = aligned_offset(env.rng, c);
    device_atomic(env, int(env.rng.range(0, 7)), line * 64 + offset, c.opcode, c.bytes,
                  case_wdata(env.rng, c, offset, env.ref.value(line)));
    if (env.rng.chance(0.2)) env.axi.write(int(env.rng.range(0, 7)), env.rng.pick(lines) * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM);
    if (env.rng.chance(0.1)) {
      uint64_t target = env.rng.pick(lines);
      int cpu = int(env.rng.range(0, 2));
      const OpCase& cc = kOpCases[env.rng.range(0, 9)];
      int cpu_offset = aligned_offset(env.rng, cc);
      cpu_atomic(env, cpu, target * 64 + cpu_offset, cc.opcode, cc.bytes,
                 case_wdata(env.rng, cc, cpu_offset, env.ref.value(target)));
    }
    env.run(env.rng.range(0, 12));
  }
  env.wait_axi_idle(400000);
  env.finish();
  printf("snoop_bound: max %llu cycles (target 8) over %llu snoops\n",
         (unsigned long long)env.home.stats.max_snoop_latency, (unsigned long long)env.home.stats.snoops);
  if (env.home.stats.max_snoop_latency > 8)
    fail("a snoop was answered after %llu cycles", (unsigned long long)env.home.stats.max_snoop_latency);
}

}  // namespace tb
