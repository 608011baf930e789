// Top-level tests of all traffic at once
#include <algorithm>
#include <memory>
#include <set>

#include "atomics.h"
#include "probes.h"

namespace tb {

namespace {

// Strict and relaxed streams write regions of their own, and all three regions
// cross 4 KB. mixed_traffic keeps Error answers off the relaxed region, because
// a relaxed write may commit or fail when an older write of its stream fails.
constexpr uint64_t kStrictLine = 0x58000C00ull >> 6;
constexpr int kStrictLines = 64;
constexpr uint64_t kRelaxedLine = 0x58010E00ull >> 6;
constexpr int kRelaxedLines = 32;
constexpr uint64_t kMixedNsLine = 0x59000E00ull >> 6;
constexpr int kMixedNsLines = 16;
constexpr uint64_t kSnoopBound = 8;
constexpr uint8_t kLatencyClass = uint8_t(TCB_CLASS_LATENCY << kUserClassShift);

struct IdMap {
  int id;
  int stream;
};

// Several IDs share a stream, and IDs above 63 are mapped away from their reset stream
const IdMap kStrictIds[] = {{0, 10}, {1, 10}, {2, 11}, {3, 12}, {64, 12}, {4, 13}, {5, 14}, {130, 14}, {65, 15}};
const IdMap kLatencyIds[] = {{6, 16}, {7, 17}};
const IdMap kRelaxedIds[] = {{8, 20}, {72, 20}, {9, 21}};

struct MixedCase {
  int opcode;
  int bytes;
};

const MixedCase kAtomicCases[] = {
    {ATOP_ADD, 4}, {ATOP_ADD, 8}, {ATOP_SWAP, 4}, {ATOP_SWAP, 8}, {ATOP_CAS, 4}, {ATOP_CAS, 8}, {ATOP_CAS, 16},
};

bool in_region(uint64_t line, uint64_t first, int lines) { return line >= first && line < first + uint64_t(lines); }

// Draw a random atomic whose compare value mostly matches the line as the reference holds it
int draw_mixed_atomic(Rng& rng, const Line& before, int& opcode, int& bytes, Line& wdata) {
  const MixedCase& c = kAtomicCases[rng.range(0, 6)];
  opcode = c.opcode;
  bytes = c.bytes;
  int window = 1 << atomic_size(opcode, bytes);
  int offset = int(rng.range(0, 64 / window - 1)) * window;
  uint64_t compare_lo = line_field(before, offset, std::min(bytes, 8));
  uint64_t compare_hi = bytes > 8 ? line_field(before, offset + 8, 8) : 0;
  if (opcode == ATOP_CAS && rng.chance(0.3)) compare_lo ^= 1ull << rng.range(0, 8 * std::min(bytes, 8) - 1);
  uint64_t lo = rng.next();
  if (opcode == ATOP_ADD && rng.chance(0.3)) lo = ~0ull - rng.range(0, 3);
  wdata = atomic_wdata(opcode, offset, bytes, lo, rng.next(), compare_lo, compare_hi);
  return offset;
}

struct MixCount {
  uint64_t writes = 0, relaxed = 0, latency = 0, reads = 0, atomics = 0, cpu_atomics = 0;
};

// Bursts as they were queued, by the properties the mix must cover
struct MixItems {
  std::set<int> write_ids, write_streams, read_ids, read_streams, atomic_ids, atomic_streams;
  uint64_t write_class[4] = {}, read_class[4] = {};
  uint64_t plain = 0, relaxed = 0, nosnoop = 0, reads = 0, nosnoop_reads = 0;
  uint64_t full_ops = 0, partial_ops = 0;
  uint64_t write_4k = 0, nosnoop_4k = 0, read_4k = 0;
  std::vector<const AxiWrite*> atomics;
  // Every write, atomic and read, in queue order
  std::vector<const AxiWrite*> writes;
  std::vector<const AxiRead*> read_bursts;
};

// Look for two line ops of a burst on either side of a 4 KB boundary
bool crosses_4k(const BurstSpec& spec) {
  for (size_t n = 1; n < spec.ops.size(); ++n)
    if ((spec.ops[n].line >> 6) != (spec.ops[n - 1].line >> 6)) return true;
  return false;
}

// Count a queued write or atomic under every item it covers
void note_write(Env& env, MixItems& items, const AxiWrite* w) {
  const BurstSpec& s = w->spec;
  items.writes.push_back(w);
  if (s.refused) return;
  int stream = env.ref.stream_of(s.id);
  ++items.write_class[(s.user >> kUserClassShift) & 3];
  if ((s.user >> kUserAtopShift) & 7) {
    items.atomic_ids.insert(s.id);
    items.atomic_streams.insert(stream);
    items.atomics.push_back(w);
    return;
  }
  ++items.plain;
  items.write_ids.insert(s.id);
  items.write_streams.insert(stream);
  if (s.user & USER_RELAXED) ++items.relaxed;
  if (s.user & USER_NOSNOOP) ++items.nosnoop;
  for (const LineOpSpec& op : s.ops) {
    if (op.mask == kFullMask)
      ++items.full_ops;
    else if (op.mask)
      ++items.partial_ops;
  }
  if (crosses_4k(s) && (s.user & USER_NOSNOOP))
    ++items.nosnoop_4k;
  else if (crosses_4k(s))
    ++items.write_4k;
}

// Count a queued read the same way
void note_read(Env& env, MixItems& items, const AxiRead* r) {
  items.read_bursts.push_back(r);
  if (r->spec.refused) return;
  ++items.reads;
  items.read_ids.insert(r->id);
  items.read_streams.insert(env.ref.stream_of(r->id));
  ++items.read_class[(r->user >> kUserClassShift) & 3];
  if (r->user & USER_NOSNOOP) ++items.nosnoop_reads;
  if (crosses_4k(r->spec)) ++items.read_4k;
}

// One line of the printed mix, and the least count that passes
struct ItemCount {
  std::string name;
  uint64_t count;
  uint64_t least;
};

// Writes and reads of one segment
struct MixTraffic {
  Traffic strict;
  Traffic relaxed;
  Traffic reads;
  Traffic relaxed_reads;
};

// Give a segment its own seed, fabric and pacing, with Error answers, and reset the bridge
void start_segment(Env& env, uint64_t seed, int segment) {
  env.rng.seed(seed * 1000 + segment);
  randomize_fabric(env, true);
  env.home.config.error_prob = 0.004;
  env.home.config.error_data_prob = 0.004;
  randomize_axi(env);
  env.axi.rready_prob = 0.5 + 0.1 * double(env.rng.range(0, 5));
  env.axi.arvalid_prob = 0.6 + 0.1 * double(env.rng.range(0, 4));
  env.axi.max_outstanding_reads = 100;
  env.reset(4);
  env.ref.faults_expected = true;
}

// Set up the CPU agents, stream map, slot table, window and backoff of a segment, and split its traffic
MixTraffic setup_segment(Env& env, int segment, uint64_t ops) {
  // Run the CPU agents on both regions, with uncached loads of the no-snoop region
  HomeConfig& home = env.home.config;
  home.cpus = int(env.rng.range(2, 4));
  home.cpu_op_prob = 0.03;
  home.cpu_store_prob = 0.3;
  home.cpu_evict_prob = 0.15;
  home.cpu_lines.clear();
  for (int l = 0; l < kStrictLines; ++l) home.cpu_lines.push_back(kStrictLine + l);
  for (int l = 0; l < kRelaxedLines; ++l) home.cpu_lines.push_back(kRelaxedLine + l);
  home.cpu_uncached_lines.clear();
  for (int l = 0; l < kMixedNsLines; ++l) home.cpu_uncached_lines.push_back(kMixedNsLine + l);

  // Map the IDs to streams and fill the slot table with the latency streams
  for (const IdMap& m : kStrictIds) env.set_stream(m.id, m.stream);
  for (const IdMap& m : kLatencyIds) env.set_stream(m.id, m.stream);
  for (const IdMap& m : kRelaxedIds) env.set_stream(m.id, m.stream);
  program_slots(env, {kLatencyIds[0].stream, kLatencyIds[1].stream});
  uint32_t window = uint32_t(env.rng.range(0, 40));
  env.set_window(window);
  env.set_backoff(uint32_t(env.rng.range(1, 32)));
  info("segment %d: window %u, %d CPU agents, %llu operations", segment, window, home.cpus,
       (unsigned long long)ops);

  // Split the traffic into strict writes, relaxed writes and reads
  MixTraffic t;
  for (const IdMap& m : kStrictIds) t.strict.ids.push_back(m.id);
  for (const IdMap& m : kLatencyIds) t.strict.ids.push_back(m.id);
  t.strict.region_line = kStrictLine;
  t.strict.region_lines = kStrictLines;
  t.strict.ns_line = kMixedNsLine;
  t.strict.ns_lines = kMixedNsLines;
  t.strict.relaxed = 0.0;
  t.strict.max_lines = 8;
  t.relaxed = t.strict;
  t.relaxed.ids.clear();
  for (const IdMap& m : kRelaxedIds) t.relaxed.ids.push_back(m.id);
  t.relaxed.region_line = kRelaxedLine;
  t.relaxed.region_lines = kRelaxedLines;
  t.relaxed.relaxed = 0.5;
  t.reads = t.strict;
  for (const IdMap& m : kRelaxedIds) t.reads.ids.push_back(m.id);
  t.relaxed_reads = t.reads;
  t.relaxed_reads.region_line = kRelaxedLine;
  t.relaxed_reads.region_lines = kRelaxedLines;
  return t;
}

// Queue one operation of the mix, drawn at random, with a short gap after it
void mix_step(Env& env, const MixTraffic& t, bool atomics, MixItems& items, MixCount& count) {
  Rng& r = env.rng;
  HomeConfig& home = env.home.config;
  uint64_t pick = r.range(0, 99);
  if (pick < 30) {
    note_write(env, items, random_write(env, t.strict));
    ++count.writes;
  } else if (pick < 45) {
    note_write(env, items, random_write(env, t.relaxed));
    ++count.relaxed;
  } else if (pick < 50) {
    // Send a latency-class write of one or two lines
    const IdMap& m = kLatencyIds[r.range(0, 1)];
    int lines = int(r.range(1, 2));
    uint64_t start = kStrictLine + r.range(0, kStrictLines - lines);
    note_write(env, items,
               env.axi.write(m.id, start * 64, lines - 1, 6, BURST_INCR, kLatencyClass,
                             r.chance(0.7) ? STROBE_FULL : STROBE_RANDOM));
    ++count.latency;
  } else if (pick < 75) {
    note_read(env, items, random_read(env, r.chance(0.6) ? t.reads : t.relaxed_reads));
    ++count.reads;
  } else if (pick < 90 && atomics) {
    // Send a device atomic of a strict or relaxed stream to its own region
    bool on_relaxed = r.chance(0.3);
    int id = on_relaxed ? kRelaxedIds[r.range(0, 2)].id : kStrictIds[r.range(0, 8)].id;
    uint64_t line = on_relaxed ? kRelaxedLine + r.range(0, kRelaxedLines - 1)
                               : kStrictLine + r.range(0, kStrictLines - 1);
    int opcode = 0, bytes = 0;
    Line wdata{};
    int offset = draw_mixed_atomic(r, env.ref.value(line), opcode, bytes, wdata);
    uint8_t user = uint8_t(r.range(0, 3) << kUserClassShift);
    note_write(env, items, device_atomic(env, id, line * 64 + uint64_t(offset), opcode, bytes, wdata, user));
    ++count.atomics;
  } else if (pick < 95) {
    // Run a CPU atomic on a line that the bridge writes
    uint64_t line = r.chance(0.5) ? kStrictLine + r.range(0, kStrictLines - 1)
                                  : kRelaxedLine + r.range(0, kRelaxedLines - 1);
    int opcode = 0, bytes = 0;
    Line wdata{};
    int offset = draw_mixed_atomic(r, env.ref.value(line), opcode, bytes, wdata);
    cpu_atomic(env, int(r.range(0, home.cpus - 1)), line * 64 + uint64_t(offset), opcode, bytes, wdata);
    ++count.cpu_atomics;
  } else {
    env.run(r.range(1, 40));
  }
  if (r.chance(0.3)) env.run(r.range(0, 6));
}

// Check the stream errors against the reference, then clear them as software would
void settle_errors(Env& env, bool relaxed_clean) {
  env.wait_axi_idle(1000000);
  uint64_t bits = env.read_stream_errors();
  if (bits != env.ref.stream_error_bits())
    fail("STREAM_ERR 0x%016llx differs from the reference 0x%016llx", (unsigned long long)bits,
         (unsigned long long)env.ref.stream_error_bits());
  if (relaxed_clean)
    for (const IdMap& m : kRelaxedIds)
      if (bits & (1ull << m.stream)) fail("relaxed stream %d is in the error state", m.stream);
  info("stream errors 0x%016llx cleared", (unsigned long long)bits);
  env.clear_stream_errors(bits);
}

// Print the counts of one segment
void print_segment(Env& env, int segment, const MixCount& count, uint64_t b_slverr, uint64_t r_slverr) {
  info("segment %d: %llu strict, %llu relaxed and %llu latency writes, %llu reads, %llu atomics, %llu CPU "
       "atomics; %llu B and %llu R beats SLVERR",
       segment, (unsigned long long)count.writes, (unsigned long long)count.relaxed,
       (unsigned long long)count.latency, (unsigned long long)count.reads, (unsigned long long)count.atomics,
       (unsigned long long)count.cpu_atomics, (unsigned long long)(env.axi.b_slverr() - b_slverr),
       (unsigned long long)(env.axi.r_slverr() - r_slverr));
}

// Print every item of the mix with its count, then fail on those the run left out
void report_mix(Env& env, const MixItems& items, const FabricProbe& probe, bool atomics,
                const std::vector<ItemCount>& extra) {
  // Count the fabric side of the mix
  const HomeStats& home = env.home.stats;
  uint64_t acquire_ops[4] = {}, read_acquire_ops[4] = {};
  for (const AcquireRecord& a : probe.acquires) ++acquire_ops[a.op & 3];
  for (const AcquireRecord& a : probe.read_acquires) ++read_acquire_ops[a.op & 3];
  uint64_t atomics_okay = 0;
  for (const AxiWrite* w : items.atomics) atomics_okay += w->answered && w->bresp == RESP_OKAY;

  std::vector<ItemCount> rows = {
      {"plain write bursts", items.plain, 1},
      {"write IDs", items.write_ids.size(), 2},
      {"write streams", items.write_streams.size(), 2},
      {"B OKAY", env.axi.b_count() - env.axi.b_slverr(), 1},
      {"read bursts", items.reads, 1},
      {"read IDs", items.read_ids.size(), 2},
      {"read streams", items.read_streams.size(), 2},
      {"R beats OKAY", env.axi.r_count() - env.axi.r_slverr(), 1},
  };
  if (atomics) {
    rows.push_back({"device atomics", items.atomics.size(), 1});
    rows.push_back({"atomic IDs", items.atomic_ids.size(), 2});
    rows.push_back({"atomic streams", items.atomic_streams.size(), 2});
    rows.push_back({"device atomics OKAY", atomics_okay, 1});
  }
  for (int c = 0; c < 4; ++c) rows.push_back({"class " + std::to_string(c) + " writes", items.write_class[c], 1});
  for (int c = 0; c < 4; ++c) rows.push_back({"class " + std::to_string(c) + " reads", items.read_class[c], 1});
  rows.insert(rows.end(), {
      {"relaxed writes", items.relaxed, 1},
      {"no-snoop writes", items.nosnoop, 1},
      {"WriteNoSnoop releases", home.write_no_snoops, 1},
      {"no-snoop reads", items.nosnoop_reads, 1},
      {"ReadNoSnoop acquires", read_acquire_ops[ACQ_READ_NO_SNOOP], 1},
      {"full-line write ops", items.full_ops, 1},
      {"partial-line write ops", items.partial_ops, 1},
      {"ClaimUnique acquires", acquire_ops[ACQ_CLAIM_UNIQUE], 1},
      {"ReadUnique acquires", acquire_ops[ACQ_READ_UNIQUE], 1},
      {"ReadShared acquires", read_acquire_ops[ACQ_READ_SHARED], 1},
      {"coherent writes across 4 KB", items.write_4k, 1},
      {"no-snoop writes across 4 KB", items.nosnoop_4k, 1},
      {"reads across 4 KB", items.read_4k, 1},
      {"CPU cached loads", home.cpu_loads - home.cpu_uncached_loads, 1},
      {"CPU uncached loads", home.cpu_uncached_loads, 1},
      {"CPU stores", home.cpu_stores - home.cpu_atomics, 1},
      {"CPU evictions", home.cpu_evicts, 1},
      {"CPU atomics", home.cpu_atomics, 1},
      {"snoops of the bridge", home.snoops, 1},
      {"snoops answered with data", home.snoop_data, 1},
      {"Error responses", home.errors - home.error_data, 1},
      {"Error data flits", home.error_data, 1},
      {"Retries", home.retries, 1},
      {"B SLVERR", env.axi.b_slverr(), 1},
      {"R beats SLVERR", env.axi.r_slverr(), 1},
      {"CPU observations checked", env.ref.observations(), 1},
  });
  rows.insert(rows.end(), extra.begin(), extra.end());
  std::string holes;
  for (const ItemCount& row : rows) {
    info("mix: %-28s %8llu", row.name.c_str(), (unsigned long long)row.count);
    if (row.count < row.least) holes += (holes.empty() ? "" : ", ") + row.name + " " + std::to_string(row.count);
  }
  info("mix: %llu of %llu watchdog cycles, snoops answered within %llu cycles", (unsigned long long)Log::cycle,
       (unsigned long long)env.watchdog, (unsigned long long)home.max_snoop_latency);
  if (!holes.empty()) fail("the mix was incomplete: %s", holes.c_str());

  // Check the snoop bound under the full mix
  if (home.max_snoop_latency > kSnoopBound)
    fail("a snoop was answered after %llu cycles, above the bound of %llu", (unsigned long long)home.max_snoop_latency,
         (unsigned long long)kSnoopBound);
}

}  // namespace

// Writes, reads and atomics on many IDs and streams, with CPU loads, stores,
// evictions and atomics on the same lines, Retry, Error and error data from the
// home, and every check of the reference and the observer on

TB_TEST(mixed_traffic, 3000000) {
  uint64_t ops = args.get_int("ops", 900);
  int segments = int(args.get_int("segments", 3));
  uint64_t seed = args.get_int("seed", 1);
  // +atomics=0 leaves out the device atomics, for a bridge model without them
  bool atomics = args.get_int("atomics", 1) != 0;
  env.axi.atomics_built = atomics;
  env.axi.reads_built = true;
  MixItems items;
  auto probe = probe_fabric(env);

  for (int segment = 0; segment < segments && !Log::failed; ++segment) {
    start_segment(env, seed, segment);

    // Keep Error answers off the relaxed region
    env.home.acquire_hook = [](const RequestInfo& request, Decision& d) {
      if (in_region(request.line, kRelaxedLine, kRelaxedLines) &&
          (d.answer == Answer::ERROR || d.answer == Answer::ERROR_DATA))
        d.answer = Answer::NORMAL;
      return true;
    };
    MixTraffic traffic = setup_segment(env, segment, ops);

    // Draw the operations in random order, with short gaps, and clear the stream errors twice on the way
    MixCount count;
    uint64_t b_slverr = env.axi.b_slverr();
    uint64_t r_slverr = env.axi.r_slverr();
    for (uint64_t k = 0; k < ops && !Log::failed; ++k) {
      if (k && k % (ops / 3 + 1) == 0) settle_errors(env, true);
      mix_step(env, traffic, atomics, items, count);
    }
    settle_errors(env, true);
    print_segment(env, segment, count, b_slverr, r_slverr);
    env.finish();
    env.home.acquire_hook = nullptr;
  }
  if (Log::failed) return;
  report_mix(env, items, *probe, atomics, {});
}

namespace {

// The held write of the ring context check: an ID and stream of its own, and a
// line that nothing else touches. The home answers it after kProbeLatency
// cycles, far inside the lowest TIMEOUT.
constexpr int kProbeId = 30;
constexpr uint64_t kProbeLine = 0x5A000000ull >> 6;
constexpr uint64_t kProbeLatency = 200;

// TIMEOUT once lowered. Its lower end stays far above the longest wait of a
// request that the home answers in time, because such a request must never time out.
constexpr uint32_t kTimeoutLow = 600;
constexpr uint32_t kTimeoutHigh = 2000;

// Error answers to WriteNoSnoop, which the home does not draw by itself
constexpr double kNsErrorProb = 0.02;

// Longest queue of writes or reads that the AXI master holds before the next draw
constexpr size_t kQueued = 4;

enum HeldKind { HELD_WRITE_ACQUIRE, HELD_READ_ACQUIRE, HELD_WRITE_NO_SNOOP, HELD_KINDS };
const char* const kHeldNames[HELD_KINDS] = {"write acquires", "read acquires", "WriteNoSnoops"};

// A request the home is to withhold past its timeout, once one of its kind comes
struct HeldRequest {
  HeldKind kind;
  bool for_good;
};

struct Withheld {
  Cycle decided = 0;
  uint64_t period = 0;
  bool for_good = false;
};

// Faults of one segment
struct FaultState {
  std::vector<HeldRequest> armed;
  std::vector<Withheld> withheld;
  // Withheld and not answered yet
  std::set<int> held_txns;
  // Lines of the answers withheld for good, and when
  std::vector<std::pair<uint64_t, Cycle>> lost_lines;
  uint32_t timeout = TCB_TIMEOUT_RESET;
  uint32_t resv[2] = {TCB_RESV_RESET, TCB_RESV_RESET};
  Cycle probe_decided = kNever;
};

// Totals of the fault side over the run
struct FaultCount {
  uint64_t held[HELD_KINDS] = {};
  uint64_t late = 0, for_good = 0, resets_held = 0;
  uint64_t timeout_writes = 0, resv_writes = 0, resv_raised = 0, layouts = 0, ctx_ignored = 0, ns_errors = 0;
  uint64_t relaxed_behind = 0, relaxed_behind_okay = 0;
  uint64_t longest_wait = 0;
};

// Age of each request from its first flit through retries to its answer, as the pins show it
struct Age {
  bool open = false;
  uint64_t line = 0;
  Cycle first = 0;
  uint64_t period = 0;
};

enum EventKind { EV_TIMEOUT, EV_ARM, EV_RESV, EV_CTX_BUSY };

struct Event {
  uint64_t at;
  EventKind kind;
  HeldRequest held;
};

// Take the first armed request of this kind
bool take_armed(FaultState& fault, HeldKind kind, HeldRequest& held) {
  for (auto it = fault.armed.begin(); it != fault.armed.end(); ++it) {
    if (it->kind != kind) continue;
    held = *it;
    fault.armed.erase(it);
    return true;
  }
  return false;
}

// Withhold an answer past the timeout, for good or until a late answer of any kind
void withhold(Env& env, FaultState& fault, FaultCount& total, const HeldRequest& held, const RequestInfo& request,
              Decision& d) {
  static const Answer kLateAnswers[] = {Answer::NORMAL, Answer::NORMAL, Answer::NORMAL,
                                        Answer::RETRY,  Answer::ERROR,  Answer::ERROR_DATA};
  uint64_t period = (fault.timeout + 7) / 8;
  d.answer = Answer::LATE;
  d.late_delay = held.for_good ? kNever : 9 * period + 100 + env.rng.range(0, 2 * fault.timeout);
  d.late_answer = kLateAnswers[env.rng.range(0, 5)];
  fault.withheld.push_back({Log::cycle, period, held.for_good});
  fault.held_txns.insert(request.txn);
  if (held.for_good) fault.lost_lines.push_back({request.line, Log::cycle});
  ++total.held[held.kind];
  ++(held.for_good ? total.for_good : total.late);
  debug(1, "withheld %s txn %d%s", kHeldNames[held.kind], request.txn, held.for_good ? " for good" : "");
}

// Reservations of one side: bulk classes up to an eighth of the trackers between them, and class 3 four
// to eight above its trackers that may be held until reset
uint32_t draw_reservations(Rng& r, int trackers, int stuck) {
  uint32_t value = 0;
  for (uint32_t c = 0; c < TCB_CLASS_LATENCY; ++c)
    value |= uint32_t(r.range(0, uint64_t(trackers) / 24)) << TCB_RESV_SHIFT(c);
  return value | uint32_t(stuck + int(r.range(4, 8))) << TCB_RESV_SHIFT(TCB_CLASS_LATENCY);
}

uint32_t latency_reservation(uint32_t value) { return (value >> TCB_RESV_SHIFT(TCB_CLASS_LATENCY)) & TCB_RESV_MASK; }

// Count the class 3 line ops of each side that may hold a tracker until reset, because they were not
// answered before a request of their line was withheld for good. Ops failed behind it keep their trackers.
void count_stuck(const FaultState& fault, const MixItems& items, size_t first_write, size_t first_read, int stuck[2]) {
  stuck[0] = stuck[1] = 0;
  for (const auto& lost : fault.lost_lines) {
    for (size_t n = first_write; n < items.writes.size(); ++n) {
      const AxiWrite* w = items.writes[n];
      if (w->spec.refused || ((w->spec.user >> kUserClassShift) & 3) != TCB_CLASS_LATENCY) continue;
      if (w->answered && w->b_cycle < lost.second) continue;
      for (const LineOpSpec& op : w->spec.ops) stuck[0] += op.line == lost.first;
    }
    for (size_t n = first_read; n < items.read_bursts.size(); ++n) {
      const AxiRead* r = items.read_bursts[n];
      if (r->spec.refused || ((r->user >> kUserClassShift) & 3) != TCB_CLASS_LATENCY) continue;
      if (r->done && r->last_r_cycle < lost.second) continue;
      for (const LineOpSpec& op : r->spec.ops) stuck[1] += op.line == lost.first;
    }
  }
}

// Give every stream a region of its own, the used ones 1 to 32 entries and the rest one, in random order
std::vector<uint32_t> draw_layout(Rng& r, const std::vector<int>& used) {
  std::vector<int> size_log2(64, 0);
  for (int s : used) size_log2[s] = int(r.range(0, 5));
  std::vector<int> order(64);
  for (int s = 0; s < 64; ++s) order[s] = s;
  for (int s = 63; s > 0; --s) std::swap(order[s], order[r.range(0, s)]);
  uint32_t base = uint32_t(r.range(0, 511));
  std::vector<uint32_t> context(64);
  for (int s : order) {
    context[s] = (base & TCB_RING_CTX_BASE_MASK) | uint32_t(size_log2[s]) << TCB_RING_CTX_SIZE_SHIFT;
    base += 1u << size_log2[s];
  }
  return context;
}

// Count the relaxed writes that were accepted while an older write of their stream was outstanding and failed
void count_relaxed_behind(Env& env, const std::vector<const AxiWrite*>& writes, FaultCount& total) {
  for (const AxiWrite* w : writes) {
    const BurstSpec& s = w->spec;
    if (s.refused || !w->answered || !(s.user & USER_RELAXED) || ((s.user >> kUserAtopShift) & 7)) continue;
    int stream = env.ref.stream_of(s.id);
    for (const AxiWrite* older : writes) {
      if (older->spec.refused || !older->answered || older->ref_uid >= w->ref_uid) continue;
      if (env.ref.stream_of(older->spec.id) != stream || older->bresp != RESP_SLVERR) continue;
      if (older->b_cycle <= w->aw_cycle) continue;
      ++total.relaxed_behind;
      total.relaxed_behind_okay += w->bresp == RESP_OKAY;
      break;
    }
  }
}

}  // namespace

// The traffic of mixed_traffic with Error answers on every region, requests
// withheld past a lowered TIMEOUT and answered late or only at the end, ring
// layouts changed on the idle bridge between parts of the traffic, ring context
// writes refused while a write is in flight, and reservations changed under load

TB_TEST(mixed_traffic_faults, 2000000) {
  uint64_t ops = args.get_int("ops", 900);
  int segments = int(args.get_int("segments", 3));
  uint64_t seed = args.get_int("seed", 1);
  env.axi.atomics_built = true;
  env.axi.reads_built = true;
  MixItems items;
  FaultCount total;
  FaultState fault;
  auto probe = probe_fabric(env);
  std::vector<int> used_streams = {kProbeId};
  for (const IdMap& m : kStrictIds) used_streams.push_back(m.stream);
  for (const IdMap& m : kLatencyIds) used_streams.push_back(m.stream);
  for (const IdMap& m : kRelaxedIds) used_streams.push_back(m.stream);
  std::sort(used_streams.begin(), used_streams.end());
  used_streams.erase(std::unique(used_streams.begin(), used_streams.end()), used_streams.end());

  // Follow every request, and fail once one that the home answers in time may have timed out,
  // because the reference would then miss its SLVERR
  auto ages = std::make_shared<std::vector<Age>>(256);
  auto previous = env.monitor;
  env.monitor = [ages, previous, &fault, &total](const BridgeIn& in, const BridgeOut& out) {
    if (previous) previous(in, out);
    std::vector<Age>& age = *ages;
    if (!in.rst_n) {
      for (Age& a : age) a = Age();
      return;
    }

    // Close the requests answered in this cycle. A Retry keeps its request open, unless it is a late answer
    auto close = [&](int txn) {
      Age& a = age[txn];
      if (!a.open) return;
      a.open = false;
      if (!fault.held_txns.erase(txn)) total.longest_wait = std::max(total.longest_wait, Log::cycle - a.first);
    };
    for (int k = 0; k < 2; ++k)
      if (in.rsp_valid[k] && (in.rsp_op[k] != RSP_RETRY || fault.held_txns.count(in.rsp_txn[k])))
        close(in.rsp_txn[k]);
    if (in.dat_valid) close(in.dat_txn);

    // Open a request at its first flit; a resend keeps the age
    auto open = [&](int txn, uint64_t line) {
      Age& a = age[txn];
      if (a.open && a.line == line) return;
      a.open = true;
      a.line = line;
      a.first = Log::cycle;
      a.period = (fault.timeout + 7) / 8;
    };
    if (out.wacq.valid) open(out.wacq.txn, out.wacq.addr);
    if (out.racq.valid) open(out.racq.txn, out.racq.addr);
    if (out.wrel.valid && out.wrel.op != REL_CLEAN_EVICT) open(out.wrel.txn, out.wrel.addr);

    for (int txn = 0; txn < 256; ++txn) {
      const Age& a = age[txn];
      if (!a.open || fault.held_txns.count(txn) || Log::cycle - a.first < 8 * a.period + 2) continue;
      fail("txn %d has waited %llu cycles for its answer, which TIMEOUT %u allows to time out, and the home "
           "did not withhold it",
           txn, (unsigned long long)(Log::cycle - a.first), fault.timeout);
    }
  };

  // Lower TIMEOUT, and shorten the tick period of every request outstanding
  auto lower_timeout = [&env, &fault, &total, ages](uint32_t value) {
    env.set_timeout(value);
    fault.timeout = value;
    for (Age& a : *ages) a.period = std::min<uint64_t>(a.period, (value + 7) / 8);
    ++total.timeout_writes;
    info("TIMEOUT %u", value);
  };

  for (int segment = 0; segment < segments && !Log::failed; ++segment) {
    start_segment(env, seed, segment);
    fault = FaultState();
    MixTraffic traffic = setup_segment(env, segment, ops);
    env.set_stream(kProbeId, kProbeId);
    Rng& r = env.rng;
    bool last = segment == segments - 1;
    bool reset_held = !last && r.chance(0.5);

    // Withhold some requests past their timeout, and answer others with Error
    env.home.acquire_hook = [&env, &fault, &total](const RequestInfo& request, Decision& d) {
      if (request.line == kProbeLine) {
        d.answer = Answer::NORMAL;
        d.latency = kProbeLatency;
        if (fault.probe_decided == kNever) fault.probe_decided = Log::cycle;
        return true;
      }
      HeldRequest held;
      HeldKind kind = request.txn >= kReadTxnBase ? HELD_READ_ACQUIRE : HELD_WRITE_ACQUIRE;
      if (request.certain && take_armed(fault, kind, held)) withhold(env, fault, total, held, request, d);
      return true;
    };
    env.home.release_hook = [&env, &fault, &total](const RequestInfo& request, Decision& d) {
      if (request.op != REL_WRITE_NO_SNOOP) return true;
      HeldRequest held;
      if (take_armed(fault, HELD_WRITE_NO_SNOOP, held)) {
        withhold(env, fault, total, held, request, d);
      } else if (env.rng.chance(kNsErrorProb)) {
        d.answer = Answer::ERROR;
        ++total.ns_errors;
      }
      return true;
    };

    // Schedule the events: TIMEOUT lowered twice, requests armed to be withheld (for good only near
    // the end), reservation writes, and one ring context write while a write is in flight
    std::vector<Event> events;
    uint64_t lowered = r.range(ops / 20, ops / 5);
    events.push_back({lowered, EV_TIMEOUT, {}});
    events.push_back({r.range(ops / 2, 3 * ops / 4), EV_TIMEOUT, {}});
    int late = int(r.range(3, 6));
    int first_kind = int(r.range(0, HELD_KINDS - 1));
    for (int n = 0; n < late; ++n)
      events.push_back({r.range(lowered + 1, 17 * ops / 20), EV_ARM, {HeldKind((first_kind + n) % HELD_KINDS), false}});
    for (int n = int(r.range(1, 2)); n > 0; --n)
      events.push_back({r.range(4 * ops / 5, 19 * ops / 20), EV_ARM, {HeldKind(r.range(0, HELD_KINDS - 1)), true}});
    for (int n = int(r.range(3, 6)); n > 0; --n) events.push_back({r.range(0, ops - 1), EV_RESV, {}});
    events.push_back({r.range(ops / 4, 3 * ops / 4), EV_CTX_BUSY, {}});
    std::stable_sort(events.begin(), events.end(), [](const Event& a, const Event& b) { return a.at < b.at; });
    size_t next_event = 0;

    // Change the ring layout on an idle bridge, where every context write must apply
    auto new_layout = [&]() {
      env.run(64);
      std::vector<uint32_t> layout = draw_layout(r, used_streams);
      for (int s = 0; s < 64; ++s) env.csr_write(uint16_t(TCB_RING_CTX(s)), layout[s]);
      env.run(2);
      for (int s = 0; s < 64; ++s) {
        uint32_t got = env.csr_read(uint16_t(TCB_RING_CTX(s)));
        if (got != layout[s])
          fail("RING_CTX(%d) reads 0x%08x after a write of 0x%08x on an idle bridge", s, got, layout[s]);
      }
      ++total.layouts;
      std::string used;
      for (int s : used_streams)
        used += " " + std::to_string(s) + ":" + std::to_string(1 << (layout[s] >> TCB_RING_CTX_SIZE_SHIFT));
      info("ring layout applied, entries per stream%s", used.c_str());
    };

    // Hold a write of the probe stream in its acquire, then write a ring context, which must be ignored
    auto context_while_busy = [&]() {
      int stream = int(r.range(0, 63));
      uint16_t addr = uint16_t(TCB_RING_CTX(stream));
      uint32_t errors = env.csr_read(TCB_CNT_ERRORS);
      uint32_t before = env.csr_read(addr);
      uint32_t value = before;
      while (value == before)
        value = uint32_t(r.range(0, 511)) | uint32_t(r.range(0, 8)) << TCB_RING_CTX_SIZE_SHIFT;
      fault.probe_decided = kNever;
      AxiWrite* held = env.axi.write_lines(kProbeId, kProbeLine * 64, 1);
      env.run_until([&fault] { return fault.probe_decided != kNever; }, 200000, "the acquire of the probe write");
      env.csr_write(addr, value);
      env.run(2);
      expect(!held->answered, "the probe write is outstanding at the ring context write");
      expect_csr(env, addr, before, "a ring context write while a line op holds a ring entry is ignored");
      uint32_t now = env.csr_read(TCB_CNT_ERRORS);
      if (now - errors < 1) fail("CNT_ERRORS went from %u to %u over an ignored ring context write", errors, now);
      ++total.ctx_ignored;
      info("RING_CTX(%d) write of 0x%08x ignored while the probe write was in flight", stream, value);
    };

    // Write the reservations of one side and read them back
    auto write_reservations = [&](int side, uint32_t value) {
      uint16_t addr = side ? TCB_RESV_RD : TCB_RESV_WR;
      env.csr_write(addr, value);
      expect_csr(env, addr, value, "reservation readback");
      fault.resv[side] = value;
      ++total.resv_writes;
      info("%s 0x%08x", side ? "RESV_RD" : "RESV_WR", value);
    };

    // Keep class 3 of each side at least four trackers above those it may hold until reset, because class 3
    // gets no tracker once it holds its reservation
    size_t first_write = items.writes.size();
    size_t first_read = items.read_bursts.size();
    auto keep_latency_room = [&]() {
      int stuck[2];
      count_stuck(fault, items, first_write, first_read, stuck);
      for (int side = 0; side < 2; ++side) {
        uint32_t least = uint32_t(stuck[side]) + 4;
        if (latency_reservation(fault.resv[side]) >= least) continue;
        uint32_t mask = TCB_RESV_MASK << TCB_RESV_SHIFT(TCB_CLASS_LATENCY);
        ++total.resv_raised;
        write_reservations(side, (fault.resv[side] & ~mask) | least << TCB_RESV_SHIFT(TCB_CLASS_LATENCY));
      }
    };

    MixCount count;
    uint64_t b_slverr = env.axi.b_slverr();
    uint64_t r_slverr = env.axi.r_slverr();
    for (uint64_t k = 0; k < ops && !Log::failed; ++k) {
      if (k && k % (ops / 3 + 1) == 0) {
        settle_errors(env, false);
        new_layout();
      }

      // Run the events due at this draw
      for (; next_event < events.size() && events[next_event].at <= k; ++next_event) {
        const Event& e = events[next_event];
        if (e.kind == EV_TIMEOUT) {
          lower_timeout(uint32_t(r.range(kTimeoutLow, std::min(kTimeoutHigh, fault.timeout))));
        } else if (e.kind == EV_ARM) {
          fault.armed.push_back(e.held);
        } else if (e.kind == EV_RESV) {
          int side = int(r.range(0, 1));
          int stuck[2];
          count_stuck(fault, items, first_write, first_read, stuck);
          write_reservations(side, draw_reservations(r, side ? env.home.config.num_rt : env.home.config.num_wt,
                                                     stuck[side]));
        } else {
          context_while_busy();
        }
      }

      mix_step(env, traffic, true, items, count);
      if (!fault.lost_lines.empty()) keep_latency_room();
      // Keep the master's queues short, so that the events fall among the traffic
      env.run_until([&env] { return env.axi.queued_writes() <= kQueued && env.axi.queued_reads() <= kQueued; },
                    200000, "the AXI master's queues to drain");
    }
    if (Log::failed) break;
    fault.armed.clear();

    // Let every withheld request pass its timeout, then check the stream errors and the timeout count
    Cycle due = Log::cycle;
    for (const Withheld& w : fault.withheld) due = std::max(due, w.decided + 9 * w.period + 64);
    env.run_until([due] { return Log::cycle >= due; }, 1000000, "the timeouts of the withheld requests");
    settle_errors(env, false);
    uint32_t timeouts = env.csr_read(TCB_CNT_TIMEOUTS);
    if (timeouts != fault.withheld.size())
      fail("CNT_TIMEOUTS reads %u, and the home withheld %zu requests past their timeout", timeouts,
           fault.withheld.size());
    count_relaxed_behind(env, std::vector<const AxiWrite*>(items.writes.begin() + first_write, items.writes.end()),
                         total);
    print_segment(env, segment, count, b_slverr, r_slverr);
    size_t for_good = 0;
    for (const Withheld& w : fault.withheld) for_good += w.for_good;
    info("segment %d: %zu requests withheld, %zu of them for good, longest wait of the others %llu cycles", segment,
         fault.withheld.size(), for_good, (unsigned long long)total.longest_wait);

    if (reset_held && for_good) {
      // Drain with answers still withheld, where the quarantined trackers keep STATUS.IDLE low, and reset
      env.home.config.cpu_op_prob = 0.0;
      env.csr_write(TCB_CTRL, TCB_CTRL_DRAIN);
      env.run_until([&env] {
        for (int l = 0; l < kStrictLines; ++l)
          if (env.home.bridge_holds(kStrictLine + l)) return false;
        for (int l = 0; l < kRelaxedLines; ++l)
          if (env.home.bridge_holds(kRelaxedLine + l)) return false;
        return !env.home.bridge_holds(kProbeLine);
      }, 50000, "the written lines to be written back");
      env.run(200);
      expect((env.csr_read(TCB_STATUS) & TCB_STATUS_IDLE) == 0, "STATUS.IDLE low with a quarantined tracker");
      env.axi.final_check();
      env.ref.final_check();
      env.csr_write(TCB_CTRL, 0);
      ++total.resets_held;
      info("segment %d: reset with %zu answers withheld", segment, for_good);
    } else {
      // Send the answers withheld for good, then drain and run the end checks
      env.home.answer_withheld();
      env.finish();
    }
    env.home.acquire_hook = nullptr;
    env.home.release_hook = nullptr;
  }
  if (Log::failed) return;

  std::vector<ItemCount> rows;
  for (int k = 0; k < HELD_KINDS; ++k) rows.push_back({std::string(kHeldNames[k]) + " withheld", total.held[k], 1});
  rows.insert(rows.end(), {
      {"late answers", total.late, 1},
      {"answers withheld to the end", total.for_good, 1},
      {"resets with answers withheld", total.resets_held, 0},
      {"WriteNoSnoop Error answers", total.ns_errors, 1},
      {"TIMEOUT writes", total.timeout_writes, 1},
      {"RESV writes", total.resv_writes, 1},
      {"class 3 reservations raised", total.resv_raised, 0},
      {"ring layouts applied", total.layouts, 1},
      {"ring context writes ignored", total.ctx_ignored, 1},
      {"relaxed behind failed writes", total.relaxed_behind, 1},
      {"of them OKAY", total.relaxed_behind_okay, 0},
  });
  report_mix(env, items, *probe, true, rows);
}

}  // namespace tb
