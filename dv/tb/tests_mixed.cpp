// Top-level test of all traffic at once
#include <algorithm>
#include <memory>
#include <set>

#include "atomics.h"
#include "probes.h"

namespace tb {

namespace {

// Strict streams write a region where the home injects Error answers. Relaxed
// streams write a region without them, because a relaxed write may commit or
// fail when an older write of its stream fails. All three regions cross 4 KB.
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
    // Give each segment its own seed, fabric, pacing and window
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

    // Keep Error answers off the relaxed region
    env.home.acquire_hook = [](const RequestInfo& request, Decision& d) {
      if (in_region(request.line, kRelaxedLine, kRelaxedLines) &&
          (d.answer == Answer::ERROR || d.answer == Answer::ERROR_DATA))
        d.answer = Answer::NORMAL;
      return true;
    };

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
    Traffic strict;
    for (const IdMap& m : kStrictIds) strict.ids.push_back(m.id);
    for (const IdMap& m : kLatencyIds) strict.ids.push_back(m.id);
    strict.region_line = kStrictLine;
    strict.region_lines = kStrictLines;
    strict.ns_line = kMixedNsLine;
    strict.ns_lines = kMixedNsLines;
    strict.relaxed = 0.0;
    strict.max_lines = 8;
    Traffic relaxed = strict;
    relaxed.ids.clear();
    for (const IdMap& m : kRelaxedIds) relaxed.ids.push_back(m.id);
    relaxed.region_line = kRelaxedLine;
    relaxed.region_lines = kRelaxedLines;
    relaxed.relaxed = 0.5;
    Traffic reads = strict;
    for (const IdMap& m : kRelaxedIds) reads.ids.push_back(m.id);
    Traffic relaxed_reads = reads;
    relaxed_reads.region_line = kRelaxedLine;
    relaxed_reads.region_lines = kRelaxedLines;

    // Check the stream errors against the reference, then clear them as software would
    auto settle = [&env]() {
      env.wait_axi_idle(1000000);
      uint64_t bits = env.read_stream_errors();
      if (bits != env.ref.stream_error_bits())
        fail("STREAM_ERR 0x%016llx differs from the reference 0x%016llx", (unsigned long long)bits,
             (unsigned long long)env.ref.stream_error_bits());
      for (const IdMap& m : kRelaxedIds)
        if (bits & (1ull << m.stream)) fail("relaxed stream %d is in the error state", m.stream);
      info("stream errors 0x%016llx cleared", (unsigned long long)bits);
      env.clear_stream_errors(bits);
    };

    // Draw the operations in random order, with short gaps, and clear the stream errors twice on the way
    MixCount count;
    uint64_t b_slverr = env.axi.b_slverr();
    uint64_t r_slverr = env.axi.r_slverr();
    for (uint64_t k = 0; k < ops && !Log::failed; ++k) {
      Rng& r = env.rng;
      if (k && k % (ops / 3 + 1) == 0) settle();
      uint64_t pick = r.range(0, 99);
      if (pick < 30) {
        note_write(env, items, random_write(env, strict));
        ++count.writes;
      } else if (pick < 45) {
        note_write(env, items, random_write(env, relaxed));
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
        note_read(env, items, random_read(env, r.chance(0.6) ? reads : relaxed_reads));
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
    settle();
    info("segment %d: %llu strict, %llu relaxed and %llu latency writes, %llu reads, %llu atomics, %llu CPU "
         "atomics; %llu B and %llu R beats SLVERR",
         segment, (unsigned long long)count.writes, (unsigned long long)count.relaxed,
         (unsigned long long)count.latency, (unsigned long long)count.reads, (unsigned long long)count.atomics,
         (unsigned long long)count.cpu_atomics, (unsigned long long)(env.axi.b_slverr() - b_slverr),
         (unsigned long long)(env.axi.r_slverr() - r_slverr));
    env.finish();
    env.home.acquire_hook = nullptr;
  }
  if (Log::failed) return;

  // Count the fabric side of the mix
  const HomeStats& home = env.home.stats;
  uint64_t acquire_ops[4] = {}, read_acquire_ops[4] = {};
  for (const AcquireRecord& a : probe->acquires) ++acquire_ops[a.op & 3];
  for (const AcquireRecord& a : probe->read_acquires) ++read_acquire_ops[a.op & 3];
  uint64_t atomics_okay = 0;
  for (const AxiWrite* w : items.atomics) atomics_okay += w->answered && w->bresp == RESP_OKAY;

  // List every item with its count, then fail on those the run left out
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

}  // namespace tb
