// Top-level tests of latency commit under refill load and atomic admission
#include <algorithm>
#include <cstdarg>
#include <deque>
#include <memory>
#include <set>
#include <string>
#include <unordered_map>

#include "atomics.h"
#include "probes.h"

namespace tb {

namespace {

constexpr uint64_t kBulkBase = 0x7c000000ull >> 6;
constexpr uint64_t kStreamLines = 0x400;
constexpr uint64_t kLatencyBase = 0x7e000000ull >> 6;
constexpr uint64_t kAdmitBase = 0x7f000000ull >> 6;
constexpr uint64_t kLatencyTarget = 120;
constexpr uint8_t kLatencyClass = uint8_t(TCB_CLASS_LATENCY << kUserClassShift);
constexpr int kStreams = 64;
constexpr int kOperandEntries = 8;
constexpr Cycle kRPipeline = 6;

// CPU agents that load latency lines, and how many cycles before its snoop
// reaches the bridge a load is queued at the home
constexpr int kLoadCpus = 16;
constexpr Cycle kLoadLead = 1;

// Accepted AWs and ARs that wait in ingress without their entries. An atomic
// takes its entries at admission, AWREADY falls once two accepted AWs wait to
// be split, and ARREADY once two accepted ARs wait in ingress.
constexpr int kAwWaiting = 2;
constexpr int kArWaiting = 2;

// Operand entries held or awaited at the pins, at most
constexpr int kOperandLimit = kOperandEntries + kAwWaiting;

// Uncommitted line ops per stream, counted from the pins. A line op whose W
// beat has been taken and whose Grant or data has not come since cannot have
// committed, so the count is a lower bound.
struct RefillLoad {
  std::deque<AxiWrite*> w_order;
  std::unordered_map<int, uint64_t> txn_line;
  std::unordered_map<uint64_t, Cycle> granted;
  std::unordered_map<uint64_t, Cycle> written_back;
  std::unordered_map<uint64_t, Cycle> snooped;
  std::unordered_map<uint64_t, Cycle> acknowledged;
  struct Pending {
    int stream;
    uint64_t line;
    Cycle taken;
  };
  std::vector<Pending> pending;
  std::vector<bool> bulk_stream = std::vector<bool>(kStreams, false);
  bool measuring = false;
  uint64_t cycles = 0;
  uint64_t aw_stalled = 0;
  uint64_t streams_3 = 0;
  uint64_t streams_4 = 0;
  int most_3 = 0;
  int most_4 = 0;

  void sample(const BridgeIn& in, const BridgeOut& out) {
    if (!in.rst_n) return;

    // Note grants and OK data of write-side acquires, and each line's first WriteBack
    if (out.wacq.valid) txn_line[out.wacq.txn] = out.wacq.addr;
    if (out.wrel.valid && out.wrel.op == REL_WRITE_BACK) written_back.emplace(out.wrel.addr, Log::cycle);
    if (in.snp_valid) snooped.emplace(in.snp_addr, Log::cycle);
    if (out.ack_valid[0]) {
      auto it = txn_line.find(out.ack_txn[0]);
      if (it != txn_line.end()) acknowledged[it->second] = Log::cycle;
    }
    auto grant = [&](int txn) {
      auto it = txn_line.find(txn);
      if (it != txn_line.end()) granted[it->second] = Log::cycle;
    };
    for (int k = 0; k < 2; ++k)
      if (in.rsp_valid[k] && in.rsp_txn[k] < kReadTxnBase && in.rsp_op[k] == RSP_GRANT) grant(in.rsp_txn[k]);
    if (in.dat_valid && in.dat_txn < kReadTxnBase && !in.dat_status) grant(in.dat_txn);

    // Follow W beats in AW order, one line op per full-width beat
    if (in.wvalid && out.wready && !w_order.empty()) {
      AxiWrite* w = w_order.front();
      int beat = w->beats_sent - 1;
      int stream = w->spec.id % kStreams;
      if (bulk_stream[stream])
        pending.push_back({stream, line_of(AxiMaster::beat_addr(w->spec.addr, w->spec.len, w->spec.size,
                                                               w->spec.burst, beat)),
                           Log::cycle});
      if (w->beats_sent == w->spec.len + 1) w_order.pop_front();
    }
    pending.erase(std::remove_if(pending.begin(), pending.end(),
                                 [this](const Pending& p) {
                                   auto it = granted.find(p.line);
                                   return it != granted.end() && it->second >= p.taken;
                                 }),
                  pending.end());
    if (!measuring) return;

    std::vector<int> open(kStreams, 0);
    for (const Pending& p : pending) ++open[p.stream];
    int three = 0, four = 0;
    for (int n : open) {
      three += n >= 3;
      four += n >= 4;
    }
    ++cycles;
    aw_stalled += in.awvalid && !out.awready;
    streams_3 += uint64_t(three);
    streams_4 += uint64_t(four);
    most_3 = std::max(most_3, three);
    most_4 = std::max(most_4, four);
  }
};

// A CPU load of a latency write's line, queued so that its snoop reaches the
// bridge exactly kLatencyTarget cycles after the write's last W beat
struct LoadCheck {
  AxiWrite* w = nullptr;
  uint64_t line = 0;
  Cycle target = kNever;
  bool issued = false;
  bool done = false;
  Line seen{};
};

struct LatencyFigure {
  uint64_t worst_b = 0;
  uint64_t worst = 0;
  uint64_t worst_first = 0;
  uint64_t worst_later = 0;
  uint64_t worst_grant = 0;
  size_t first = 0;
  size_t later = 0;
  double sum = 0;
  AxiWrite* worst_write = nullptr;
  bool worst_is_first = false;

  // Loads at the target: committed by a snoop's data, an earlier WriteBack or B, or missed
  size_t loads = 0;
  size_t by_snoop = 0;
  size_t by_writeback = 0;
  size_t by_b = 0;
  size_t missed = 0;
  uint64_t worst_ack = 0;
  size_t snoops = 0;
  int64_t snoop_early = 0;
  int64_t snoop_late = 0;

  void add(AxiWrite* w, bool first_of_burst, Cycle granted, Cycle written_back) {
    worst_b = std::max<uint64_t>(worst_b, w->b_cycle - w->last_w_cycle);
    uint64_t figure = std::min(w->b_cycle, written_back) - w->last_w_cycle;
    if (granted != kNever && granted > w->last_w_cycle)
      worst_grant = std::max<uint64_t>(worst_grant, granted - w->last_w_cycle);
    sum += double(figure);
    if (first_of_burst) {
      ++first;
      worst_first = std::max(worst_first, figure);
    } else {
      ++later;
      worst_later = std::max(worst_later, figure);
    }
    if (figure >= worst) {
      worst = figure;
      worst_write = w;
      worst_is_first = first_of_burst;
    }
  }
};

// Newest acquire of a line
Cycle acquired(const FabricProbe& probe, uint64_t line) {
  for (auto it = probe.acquires.rbegin(); it != probe.acquires.rend(); ++it)
    if (it->line == line) return it->sent;
  return kNever;
}

// One seed: bulk bursts on the 60 other streams, bursts of latency writes on four
LatencyFigure all_streams_run(Env& env, const std::vector<int>& latency_ids, int bursts, int burst, int bulk_min,
                              int bulk_max, uint64_t bulk_grant, const char* name) {
  auto saved_monitor = env.monitor;
  auto load = std::make_shared<RefillLoad>();
  auto probe = probe_fabric(env);
  auto inner = env.monitor;
  env.monitor = [load, inner](const BridgeIn& in, const BridgeOut& out) {
    if (inner) inner(in, out);
    load->sample(in, out);
  };

  // Give each bulk stream its own ID and its own lines, written in order
  std::vector<int> bulk_ids;
  for (int id = 0; id < kStreams; ++id)
    if (std::find(latency_ids.begin(), latency_ids.end(), id) == latency_ids.end()) {
      bulk_ids.push_back(id);
      load->bulk_stream[id] = true;
    }
  std::vector<uint64_t> cursor(kStreams, 0);
  std::deque<AxiWrite*> bulk_waiting;
  uint64_t bulk_lines = 0;
  auto top_up = [&] {
    while (!bulk_waiting.empty() && bulk_waiting.front()->aw_done) bulk_waiting.pop_front();
    while (bulk_waiting.size() < 24) {
      int id = env.rng.pick(bulk_ids);
      int n = int(env.rng.range(uint64_t(bulk_min), uint64_t(bulk_max)));
      uint64_t start = kBulkBase + uint64_t(id) * kStreamLines + cursor[id];
      cursor[id] = (cursor[id] + uint64_t(n)) % (kStreamLines - 8);
      uint8_t user = uint8_t(env.rng.range(0, 2) << kUserClassShift);
      StrobeMode mode = env.rng.chance(0.6) ? STROBE_RANDOM : STROBE_FULL;
      AxiWrite* w = env.axi.write(id, start * 64, n - 1, 6, BURST_INCR, user, mode);
      load->w_order.push_back(w);
      bulk_waiting.push_back(w);
      bulk_lines += uint64_t(n);
    }
  };

  // Grant bulk lines later than latency lines, so that more of them stay uncommitted
  if (bulk_grant)
    env.home.acquire_hook = [bulk_grant](const RequestInfo& r, Decision& d) {
      if (r.line < kBulkBase || r.line >= kBulkBase + kStreams * kStreamLines) return false;
      d.latency = bulk_grant;
      return true;
    };

  // Let the bulk load fill the trackers before the first latency write
  top_up();
  for (int c = 0; c < 600; ++c) {
    top_up();
    env.step();
  }
  load->measuring = true;

  struct Stream {
    int id;
    std::vector<AxiWrite*> open;
    std::vector<std::shared_ptr<LoadCheck>> checks;
    Cycle next;
    int issued;
    uint64_t line;
  };
  std::vector<Stream> streams;
  for (int id : latency_ids)
    streams.push_back(
        {id, {}, {}, Log::cycle + env.rng.range(0, 200), 0, kLatencyBase + uint64_t(id) * kStreamLines});
  std::vector<AxiWrite*> all;
  LatencyFigure figure;
  int next_cpu = 0;

  // Queue the load of a write whose target is one lead away, on an idle CPU
  auto issue_load = [&](LoadCheck& c) {
    c.target = c.w->last_w_cycle + kLatencyTarget;
    c.issued = true;
    int cpu = next_cpu;
    for (int k = 0; k < kLoadCpus; ++k) {
      int candidate = (next_cpu + k) % kLoadCpus;
      if (env.home.cpu_idle(candidate)) {
        cpu = candidate;
        break;
      }
    }
    next_cpu = (cpu + 1) % kLoadCpus;
    LoadCheck* check = &c;
    CpuOp op;
    op.kind = CpuOp::LOAD;
    op.line = c.line;
    op.on_done = [check](const Line& v) {
      check->done = true;
      check->seen = v;
    };
    env.home.cpu_op(cpu, op);

    // Drop the shared copy, so that no later grant of the line waits for it
    CpuOp evict;
    evict.kind = CpuOp::EVICT;
    evict.line = c.line;
    env.home.cpu_op(cpu, evict);
  };

  // Judge a load: the write's data, and a snoop, WriteBack or B at the pins by the target
  auto judge = [&](const LoadCheck& c) {
    ++figure.loads;
    auto snoop = load->snooped.find(c.line);
    auto wb = load->written_back.find(c.line);
    Cycle snooped = snoop == load->snooped.end() ? kNever : snoop->second;
    Cycle written = wb == load->written_back.end() ? kNever : wb->second;
    auto ack = load->acknowledged.find(c.line);
    Cycle acked = ack == load->acknowledged.end() ? kNever : ack->second;
    if (acked != kNever) figure.worst_ack = std::max<uint64_t>(figure.worst_ack, acked - c.w->last_w_cycle);
    const WriteBeat& beat = c.w->beats.front();
    bool has_data = merge(c.seen, beat.data, beat.strb) == c.seen;
    if (snooped != kNever) {
      int64_t offset = int64_t(snooped) - int64_t(c.target);
      figure.snoop_early = figure.snoops ? std::min(figure.snoop_early, offset) : offset;
      figure.snoop_late = figure.snoops ? std::max(figure.snoop_late, offset) : offset;
      ++figure.snoops;
    }
    bool by_writeback = written != kNever && written <= c.target;
    bool by_snoop = snooped != kNever && snooped <= c.target;
    if (has_data && by_writeback) {
      ++figure.by_writeback;
      return;
    }

    // B never leaves before the commit
    if (has_data && c.w->b_cycle <= c.target) {
      ++figure.by_b;
      return;
    }
    if (has_data && by_snoop) {
      ++figure.by_snoop;
      return;
    }
    // Count a miss and go on, so that every seed gives its figures
    if (++figure.missed > 8) return;
    info("%s: missed: write on ID 0x%02x to line 0x%llx, last W beat at %llu: a CPU load at cycle %llu saw %s, snoop at "
         "%lld, WriteBack at %lld, B at %llu, grant at %lld, CompAck at %lld",
         name, c.w->spec.id, (unsigned long long)c.line, (unsigned long long)c.w->last_w_cycle,
         (unsigned long long)c.target, has_data ? "its data" : "older data",
         snooped == kNever ? -1ll : (long long)snooped, written == kNever ? -1ll : (long long)written,
         (unsigned long long)c.w->b_cycle, (long long)probe->granted(c.line),
         acked == kNever ? -1ll : (long long)acked);
  };

  Cycle start = Log::cycle;
  for (;;) {
    top_up();
    bool done = true;
    for (Stream& s : streams) {
      for (auto& c : s.checks)
        if (!c->issued && c->w->last_w_cycle != kNever &&
            Log::cycle + kLoadLead >= c->w->last_w_cycle + kLatencyTarget)
          issue_load(*c);
      bool answered = std::all_of(s.open.begin(), s.open.end(), [](AxiWrite* w) { return w->answered; }) &&
                      std::all_of(s.checks.begin(), s.checks.end(),
                                  [](const std::shared_ptr<LoadCheck>& c) { return c->done; });
      if (answered && !s.open.empty()) {
        for (size_t k = 0; k < s.open.size(); ++k) {
          uint64_t line = line_of(s.open[k]->spec.addr);
          auto wb = load->written_back.find(line);
          figure.add(s.open[k], k == 0, probe->granted(line), wb == load->written_back.end() ? kNever : wb->second);
          judge(*s.checks[k]);
        }
        s.open.clear();
        s.checks.clear();
        s.next = Log::cycle + env.rng.range(20, 160);
      }
      if (s.issued < bursts || !s.open.empty()) done = false;

      // Start a burst only once every earlier write of the stream has its B
      if (s.open.empty() && s.issued < bursts && Log::cycle >= s.next) {
        for (int k = 0; k < burst; ++k) {
          AxiWrite* w = env.axi.write_lines(s.id, s.line * 64, 1, kLatencyClass);
          auto check = std::make_shared<LoadCheck>();
          check->w = w;
          check->line = s.line++;
          load->w_order.push_back(w);
          s.open.push_back(w);
          s.checks.push_back(check);
          all.push_back(w);
        }
        ++s.issued;
      }
    }
    if (done) break;
    if (Log::cycle - start > 400000) {
      fail("%s: the latency writes did not finish in 400000 cycles", name);
      break;
    }
    env.step();
  }
  load->measuring = false;

  double cycles = double(std::max<uint64_t>(1, load->cycles));
  double stalled = double(load->aw_stalled) / cycles;
  printf("measure: %s: CPU loads %llu cycles after the last W beat of %zu latency writes: %zu saw the write by a "
         "snoop, %zu after its WriteBack, %zu after its B, %zu missed it; %zu snoops reached the bridge %lld to %lld cycles from the "
         "target; CompAck %llu cycles at most after the last W beat\n",
         name, (unsigned long long)kLatencyTarget, figure.loads, figure.by_snoop, figure.by_writeback, figure.by_b,
         figure.missed, figure.snoops, (long long)figure.snoop_early, (long long)figure.snoop_late,
         (unsigned long long)figure.worst_ack);
  printf("measure: %s: earlier of B and WriteBack %llu cycles at most after the last W beat (an upper bound of "
         "the commit), first of its burst %llu (%zu writes), behind older latency writes of its stream %llu (%zu writes), "
         "mean %.1f; grant %llu and B %llu cycles at most after the last W beat; bulk %llu lines on %zu streams, "
         "AW stalled %.0f%% of cycles; bulk streams with at least 3 ungranted line ops %.1f on average (%d at "
         "most), with at least 4 %.1f (%d at most)\n",
         name, (unsigned long long)figure.worst, (unsigned long long)figure.worst_first, figure.first, (unsigned long long)figure.worst_later, figure.later,
         figure.sum / double(std::max<size_t>(1, figure.first + figure.later)), (unsigned long long)figure.worst_grant,
         (unsigned long long)figure.worst_b, (unsigned long long)bulk_lines, bulk_ids.size(), 100.0 * stalled,
         double(load->streams_3) / cycles,
         load->most_3, double(load->streams_4) / cycles, load->most_4);
  fflush(stdout);
  if (figure.worst_write) {
    const AxiWrite* w = figure.worst_write;
    uint64_t line = line_of(w->spec.addr);
    auto wb = load->written_back.find(line);
    info("%s: worst write ID 0x%02x line 0x%llx (%s): AW at %llu, last W beat at %llu, acquire at %llu, grant at "
         "%llu, WriteBack at %llu, B at %llu",
         name, w->spec.id, (unsigned long long)line,
         figure.worst_is_first ? "first of its burst" : "later in its burst",
         (unsigned long long)w->aw_cycle, (unsigned long long)w->last_w_cycle,
         (unsigned long long)acquired(*probe, line), (unsigned long long)probe->granted(line),
         wb == load->written_back.end() ? 0ull : (unsigned long long)wb->second, (unsigned long long)w->b_cycle);
  }
  if (stalled < 0.2)
    fail("%s: AWREADY was low for only %.0f%% of the cycles, the bulk load did not saturate the bridge", name,
         100.0 * stalled);
  for (AxiWrite* w : all)
    if (w->bresp != RESP_OKAY) fail("%s: a latency write was answered SLVERR", name);
  env.wait_axi_idle(200000);
  env.home.acquire_hook = nullptr;
  env.monitor = saved_monitor;
  return figure;
}

// Atomic cases and their operands

struct OpCase {
  int opcode;
  int bytes;
  bool compare_equal;
};

const OpCase kOpCases[] = {
    {ATOP_ADD, 4, false}, {ATOP_SWAP, 8, false}, {ATOP_CAS, 16, true}, {ATOP_ADD, 8, false},
    {ATOP_CAS, 4, true},  {ATOP_SWAP, 4, false}, {ATOP_CAS, 8, false}, {ATOP_CAS, 8, true},
};

Line case_wdata(Rng& rng, const OpCase& c, int offset, const Line& before) {
  uint64_t lo = rng.next(), hi = rng.next();
  uint64_t compare_lo = line_field(before, offset, std::min(c.bytes, 8));
  uint64_t compare_hi = c.bytes > 8 ? line_field(before, offset + 8, 8) : 0;
  if (!c.compare_equal) compare_lo ^= 1ull << rng.range(0, 8 * std::min(c.bytes, 8) - 1);
  return atomic_wdata(c.opcode, offset, c.bytes, lo, hi, compare_lo, compare_hi);
}

int aligned_offset(Rng& rng, const OpCase& c) {
  int window = 1 << atomic_size(c.opcode, c.bytes);
  return int(rng.range(0, 64 / window - 1)) * window;
}

void atomic_env(Env& env) {
  env.axi.atomics_built = true;
  env.axi.reads_built = true;
}

// A valid atomic on a line of its own, with the old value the reference gives
struct Atomic {
  AxiWrite* w = nullptr;
  OpCase c{};
  int offset = 0;
  uint64_t line = 0;
  Line before{};
  Line wdata{};
};

// Operand buffer and R order table entries held, counted from the pins.
// Every atomic has an ID of its own, and reads use other IDs.
struct AdmissionWatch {
  // R order entries, one per read tracker, and the entries held or awaited
  // at the pins, at most: by others when an AR is accepted (the table leaves
  // two free for it), by reads, by both
  int r_order_entries = 0;
  int ar_others_limit() const { return r_order_entries - 2 + kAwWaiting + kArWaiting - 1; }
  int reads_limit() const { return r_order_entries - 2 + kArWaiting; }
  int r_order_limit() const { return r_order_entries + kAwWaiting + kArWaiting; }

  std::vector<AxiWrite*> atomics;
  std::vector<AxiRead*> reads;
  std::set<int> atomic_ids;
  uint64_t r_ends[256] = {};
  int operand = 0;
  int r_order = 0;
  int operand_peak = 0;
  int r_order_peak = 0;
  int reads_peak = 0;
  uint64_t operand_full_cycles = 0;
  uint64_t r_order_full_cycles = 0;
  uint64_t atomic_waits_operand = 0;
  uint64_t atomic_waits_r_order = 0;
  uint64_t ar_waits_r_order = 0;
  uint64_t ar_waits_behind = 0;

  void add_atomic(AxiWrite* w) {
    if (!atomic_ids.insert(w->spec.id).second) fail("harness: atomic ID 0x%02x used twice", w->spec.id);
    atomics.push_back(w);
  }

  bool r_issued(const AxiWrite* w) const { return r_ends[w->spec.id] != 0; }
  bool holds_operand(const AxiWrite* w) const {
    return !w->spec.refused && w->aw_done && !(w->beats_sent == w->spec.len + 1 && r_issued(w));
  }

  // Breaches of the entry rules, reported together at the end so that the test goes on
  std::vector<std::string> findings;
  __attribute__((format(printf, 2, 3))) void add(const char* fmt, ...) {
    char text[256];
    va_list args;
    va_start(args, fmt);
    vsnprintf(text, sizeof text, fmt, args);
    va_end(args);
    if (findings.size() < 8) info("%s", text);
    findings.push_back(text);
  }

  // An entry leaves the R order table when its last line op moves to the beat
  // stage, and an operand entry once its beat is in the output queue. With
  // RREADY high, such a beat shows on R within kRPipeline cycles, so those
  // beats are taken off the counts at the pins before they are compared.
  void check_pending(bool flush) {
    while (!pending.empty() && (flush || pending.front().cycle + kRPipeline <= Log::cycle)) {
      const Pending& p = pending.front();
      int beats = 0, atomic_beats = 0;
      for (const auto& b : last_beats)
        if (b.first > p.cycle && b.first <= p.cycle + kRPipeline) {
          ++beats;
          atomic_beats += b.second;
        }
      if (p.ar_others - beats > ar_others_limit())
        add("cycle %llu: an AR was accepted with %d R order entries held or awaited by others (%d at the pins), at "
            "most %d in the table, %d atomics and %d ARs without an entry",
            (unsigned long long)p.cycle, p.ar_others - beats, p.ar_others, r_order_entries - 2, kAwWaiting,
            kArWaiting - 1);
      if (p.operand - atomic_beats > kOperandLimit)
        add("cycle %llu: %d atomics hold or await operand buffer entries (%d at the pins), the buffer has %d and %d "
            "can wait",
            (unsigned long long)p.cycle, p.operand - atomic_beats, p.operand, kOperandEntries, kAwWaiting);
      if (p.reads - beats > reads_limit())
        add("cycle %llu: %d reads hold or await R order entries (%d at the pins), at most %d can",
            (unsigned long long)p.cycle, p.reads - beats, p.reads, reads_limit());
      if (p.r_order - beats > r_order_limit())
        add("cycle %llu: %d atomics and reads hold or await R order entries (%d at the pins), at most %d can",
            (unsigned long long)p.cycle, p.r_order - beats, p.r_order, r_order_limit());
      int unadmitted = std::min(p.operand_before - atomic_beats - kOperandEntries, kOperandEntries);
      if (unadmitted > 0 && p.aw_accepted && p.aw_waiting[unadmitted - 1] >= kAwWaiting)
        add("cycle %llu: an AW was accepted while %d accepted AWs waited behind an atomic that cannot have been "
            "admitted (%d atomics held or awaited operand entries)",
            (unsigned long long)p.cycle, p.aw_waiting[unadmitted - 1], p.operand_before - atomic_beats);
      if (unadmitted > 0 && p.ar_accepted && p.ar_waiting[unadmitted - 1] >= kArWaiting)
        add("cycle %llu: an AR was accepted while %d accepted ARs waited for R order entries behind an atomic that "
            "cannot have been admitted (%d atomics held or awaited operand entries)",
            (unsigned long long)p.cycle, p.ar_waiting[unadmitted - 1], p.operand_before - atomic_beats);
      pending.pop_front();
    }
    while (!last_beats.empty() && last_beats.front().first + 2 * kRPipeline < Log::cycle) last_beats.pop_front();
  }

  void report(const char* name) {
    check_pending(true);
    if (!findings.empty())
      fail("%s: %zu breaches of the operand buffer or R order table rules, first: %s", name, findings.size(),
           findings.front().c_str());
  }

  // Counts waiting for the R beats that follow them
  struct Pending {
    Cycle cycle;
    int ar_others;
    int operand;
    int reads;
    int r_order;
    int operand_before;
    bool aw_accepted;
    bool ar_accepted;
    int aw_waiting[kOperandEntries];
    int ar_waiting[kOperandEntries];
  };
  std::deque<Pending> pending;
  std::deque<std::pair<Cycle, bool>> last_beats;
  std::vector<Cycle> aw_accepts;
  std::vector<Cycle> ar_accepts;
  std::set<const AxiWrite*> accepted_r_full;
  bool r_waiting = false;

  void sample(const BridgeIn& in, const BridgeOut& out) {
    if (!in.rst_n) return;
    bool operand_full = operand >= kOperandEntries;
    bool r_order_full = r_order > r_order_entries - 2;
    if (in.rready != 1 && out.rvalid) add("harness: RREADY was low, the entry counts need it high");
    if (out.rvalid && in.rready && out.rlast) ++r_ends[out.rid];

    // Note last R beats as they first show, and whether an operand entry held each
    if (out.rvalid && out.rlast && !r_waiting) {
      bool atomic = false;
      for (AxiWrite* w : atomics)
        if (w->spec.id == out.rid && !w->spec.refused) atomic = true;
      last_beats.push_back({Log::cycle, atomic});
    }
    r_waiting = out.rvalid && !in.rready;

    // Count the entries held or awaited at the end of the cycle, and those taken in it
    operand = 0;
    r_order = 0;
    int atomics_taken = 0, reads_taken = 0;
    std::vector<Cycle> holders;
    for (AxiWrite* w : atomics) {
      operand += holds_operand(w);
      r_order += w->aw_done && !r_issued(w);
      atomics_taken += w->aw_cycle == Log::cycle;
      if (holds_operand(w) && w->aw_cycle != Log::cycle) holders.push_back(w->aw_cycle);
    }
    int reads_held = 0;
    for (AxiRead* r : reads) {
      reads_held += r->ar_cycle != kNever && !r->done;
      reads_taken += r->ar_cycle == Log::cycle;
    }
    r_order += reads_held;
    operand_peak = std::max(operand_peak, operand);
    r_order_peak = std::max(r_order_peak, r_order);
    reads_peak = std::max(reads_peak, reads_held);

    // Check that every atomic and AR handshake is tracked
    bool aw_accepted = in.awvalid && out.awready;
    bool atomic_accepted = aw_accepted && ((in.awuser >> kUserAtopShift) & 7) != 0;
    bool ar_accepted = in.arvalid && out.arready;
    if ((atomic_accepted && atomics_taken == 0) || (ar_accepted && reads_taken == 0))
      add("cycle %llu: an atomic AW or an AR was accepted that the test does not track",
          (unsigned long long)Log::cycle);

    // Count AWs and ARs accepted since each of the youngest operand holders,
    // which wait with it while it is unadmitted
    Pending p{Log::cycle, 0, operand, reads_held, r_order, int(holders.size()), aw_accepted, ar_accepted, {}, {}};
    std::sort(holders.begin(), holders.end());
    for (int k = 1; k <= kOperandEntries && k <= int(holders.size()); ++k) {
      Cycle since = holders[holders.size() - size_t(k)];
      p.aw_waiting[k - 1] = int(aw_accepts.end() - std::lower_bound(aw_accepts.begin(), aw_accepts.end(), since));
      p.ar_waiting[k - 1] = int(ar_accepts.end() - std::lower_bound(ar_accepts.begin(), ar_accepts.end(), since));
    }
    if (!aw_accepted && !ar_accepted) p.operand_before = 0;
    if (aw_accepted) aw_accepts.push_back(Log::cycle);
    if (ar_accepted) {
      ar_accepts.push_back(Log::cycle);
      p.ar_others = r_order - reads_taken;
    }

    // Hold counts above a limit until the beats of the next few cycles are seen
    if (p.ar_others > ar_others_limit() || operand > kOperandLimit || reads_held > reads_limit() ||
        r_order > r_order_limit() || p.operand_before > kOperandEntries)
      pending.push_back(p);
    check_pending(false);

    // Note atomics accepted while the R order table is full at the pins
    if (atomic_accepted && r_order - reads_taken - atomics_taken > r_order_entries - 2)
      for (AxiWrite* w : atomics)
        if (w->aw_cycle == Log::cycle) accepted_r_full.insert(w);
    bool r_full_atomic = false;
    for (const AxiWrite* w : accepted_r_full) r_full_atomic = r_full_atomic || !r_issued(w);

    // Count AWs held at the pins behind atomics waiting on a full buffer or table
    operand_full_cycles += operand_full;
    r_order_full_cycles += r_order_full;
    bool aw_waits = in.awvalid && !out.awready;
    atomic_waits_operand += aw_waits && operand > kOperandEntries;
    atomic_waits_r_order += aw_waits && r_order_full && r_full_atomic;
    ar_waits_r_order += in.arvalid && !out.arready && r_order_full;
    if (operand > kOperandEntries && in.arvalid && !out.arready) {
      Cycle since = holders.empty() ? kNever : *std::max_element(holders.begin(), holders.end());
      ar_waits_behind += ar_accepts.end() - std::lower_bound(ar_accepts.begin(), ar_accepts.end(), since) >= kArWaiting;
    }
  }
};

std::shared_ptr<AdmissionWatch> watch_admission(Env& env) {
  auto watch = std::make_shared<AdmissionWatch>();
  watch->r_order_entries = env.dut.num_rt();
  auto previous = env.monitor;
  env.monitor = [watch, previous](const BridgeIn& in, const BridgeOut& out) {
    if (previous) previous(in, out);
    watch->sample(in, out);
  };
  return watch;
}

Atomic queue_atomic(Env& env, AdmissionWatch& watch, int id, uint64_t line, const OpCase& c) {
  Atomic a;
  a.c = c;
  a.line = line;
  a.offset = aligned_offset(env.rng, c);
  a.before = env.ref.value(line);
  a.wdata = case_wdata(env.rng, c, a.offset, a.before);
  a.w = device_atomic(env, id, line * 64 + uint64_t(a.offset), c.opcode, c.bytes, a.wdata);
  if (a.w->spec.refused) fail("harness: the atomic on ID 0x%02x counts as refused", id);
  watch.add_atomic(a.w);
  return a;
}

// Old value on R, OKAY on B and R, and the line afterwards through the home
void check_atomic(Env& env, const RCapture& cap, const Atomic& a, const char* what) {
  char label[160];
  snprintf(label, sizeof label, "%s: %s of %d bytes on ID 0x%02x at line 0x%llx offset %d", what,
           atomic_name(a.c.opcode), a.c.bytes, a.w->spec.id, (unsigned long long)a.line, a.offset);
  if (!a.w->answered) {
    fail("%s: no B", label);
    return;
  }
  if (a.w->bresp != RESP_OKAY) fail("%s: BRESP %d, expected OKAY", label, a.w->bresp);
  if (cap.count(a.w->spec.id) != 1) {
    fail("%s: %zu R beats, expected exactly one", label, cap.count(a.w->spec.id));
    return;
  }
  const RBeat* beat = cap.nth(a.w->spec.id, 0);
  Line want{};
  want = merge(want, a.before, atomic_location(a.offset, a.c.bytes));
  if (beat->resp != RESP_OKAY || !beat->last)
    fail("%s: R beat has RRESP %d and RLAST %d, expected OKAY and RLAST", label, beat->resp, beat->last);
  if (beat->data != want) fail("%s: old value on R is wrong:%s", label, diff_lines(beat->data, want).c_str());
  Line after = atomic_apply(a.c.opcode, a.offset, a.c.bytes, a.wdata, a.before);
  Line seen = cpu_load(env, 0, a.line);
  if (seen != after) fail("%s: line afterwards is wrong:%s", label, diff_lines(seen, after).c_str());
}

// Every B and R beat was counted once: the master fails on an answer it did not expect
void check_answered_once(Env& env, uint64_t b_base, uint64_t r_base, const std::vector<AxiWrite*>& writes,
                         const std::vector<AxiRead*>& reads, const char* name) {
  env.run(200);
  uint64_t r_beats = 0;
  for (AxiWrite* w : writes) {
    if (!w->answered) fail("%s: the write on ID 0x%02x was never answered", name, w->spec.id);
    r_beats += ((w->spec.user >> kUserAtopShift) & 7) != 0;
  }
  for (AxiRead* r : reads) {
    if (!r->done) fail("%s: the read on ID 0x%02x was never answered", name, r->id);
    r_beats += uint64_t(r->len + 1);
  }
  uint64_t b = env.axi.b_count() - b_base;
  uint64_t r = env.axi.r_count() - r_base;
  info("%s: %llu B for %zu writes, %llu R beats for %llu expected", name, (unsigned long long)b, writes.size(),
       (unsigned long long)r, (unsigned long long)r_beats);
  if (b != writes.size() || r != r_beats)
    fail("%s: %llu B and %llu R beats, expected %zu and %llu", name, (unsigned long long)b, (unsigned long long)r,
         writes.size(), (unsigned long long)r_beats);
}

// First cycle in which an entry can have freed, from the R beats at the pins
Cycle first_release(const RCapture& cap, const std::vector<int>& ids, Cycle from) {
  Cycle first = kNever;
  for (const RBeat& b : cap.beats)
    if (b.last && b.cycle >= from && (ids.empty() || std::count(ids.begin(), ids.end(), b.id)))
      first = std::min(first, b.cycle);
  return first == kNever ? kNever : first - kRPipeline;
}

// Writes and reads accepted behind a waiting atomic wait with it, so none is
// answered before an entry can have freed for the atomic
void check_waited(const char* name, Cycle atomic_at, Cycle freed_at, const std::vector<AxiWrite*>& writes,
                  const std::vector<AxiRead*>& reads) {
  if (freed_at == kNever) {
    fail("%s: no entry was released after the atomic at cycle %llu, the wait cannot be checked", name,
         (unsigned long long)atomic_at);
    return;
  }
  int checked = 0;
  for (AxiWrite* w : writes) {
    if (w->aw_cycle == kNever || w->aw_cycle < atomic_at) continue;
    ++checked;
    if (w->b_cycle < freed_at)
      fail("%s: the AW on ID 0x%02x accepted at cycle %llu behind the atomic accepted at %llu got B at %llu, before "
           "an entry could free at %llu",
           name, w->spec.id, (unsigned long long)w->aw_cycle, (unsigned long long)atomic_at,
           (unsigned long long)w->b_cycle, (unsigned long long)freed_at);
  }
  for (AxiRead* r : reads) {
    if (r->ar_cycle == kNever || r->ar_cycle < atomic_at) continue;
    ++checked;
    if (r->first_r_cycle < freed_at)
      fail("%s: the AR on ID 0x%02x accepted at cycle %llu behind the atomic accepted at %llu got R at %llu, before "
           "an entry could free at %llu",
           name, r->id, (unsigned long long)r->ar_cycle, (unsigned long long)atomic_at,
           (unsigned long long)r->first_r_cycle, (unsigned long long)freed_at);
  }
  info("%s: %d bursts accepted behind the atomic at cycle %llu, none answered before cycle %llu", name, checked,
       (unsigned long long)atomic_at, (unsigned long long)freed_at);
  if (checked == 0) fail("%s: nothing was accepted behind the waiting atomic", name);
}

// Acquires of the given lines answered after a fixed delay
void hold_lines(Env& env, std::shared_ptr<std::set<uint64_t>> lines, uint64_t delay) {
  env.home.acquire_hook = [lines, delay](const RequestInfo& r, Decision& d) {
    if (!lines->count(r.line)) return false;
    d.latency = delay;
    return true;
  };
}

// Eight atomics whose lines are granted late, so they hold the operand buffer
std::vector<Atomic> fill_operand_buffer(Env& env, AdmissionWatch& watch, std::set<uint64_t>& held, int first_id,
                                        uint64_t first_line) {
  std::vector<Atomic> atomics;
  for (int k = 0; k < kOperandEntries; ++k) {
    uint64_t line = first_line + uint64_t(k);
    held.insert(line);
    atomics.push_back(queue_atomic(env, watch, first_id + k, line, kOpCases[k]));
  }
  env.run_until([&watch] { return watch.operand >= kOperandEntries; }, 2000, "the operand buffer to fill");
  return atomics;
}

}  // namespace

// Latency-class writes on four streams while bulk bursts keep the other 60
// streams' rings and the refill arbiters busy. A CPU agent loads each latency
// line so that its snoop reaches the bridge exactly kLatencyTarget cycles after
// the write's last W beat. The write counts as committed by then when the load
// returns its data through that snoop, or after a WriteBack or B sent by then. A
// snoop that comes later, because the home may not snoop a line before the
// bridge's CompAck for it, is a miss. The earlier of B and WriteBack is still
// printed as an upper bound of the commit. A burst of a stream starts only
// after every earlier write of the stream has its B and its load, so its first
// write meets the bound's conditions as the design review states them. Its
// later writes wait behind older latency writes of their stream, as in DR-10,
// and are held to the same target. Bulk lines are granted after +bulk_grant
// cycles, so that more bulk writes stay uncommitted, and latency lines after
// the target runs' 80.

TB_TEST(qos_latency_all_streams, 8000000) {
  target_home(env);
  uint64_t base_seed = args.get_int("seed", 1);
  int seeds = int(args.get_int("seeds", 8));
  int bursts = int(args.get_int("bursts", 12));
  int burst = int(args.get_int("burst", 4));
  int bulk_min = int(args.get_int("bulk_min", 3));
  int bulk_max = int(args.get_int("bulk_max", 4));
  uint64_t bulk_grant = args.get_int("bulk_grant", 300);
  const std::vector<int> latency_ids = {60, 61, 62, 63};
  uint64_t worst = 0, worst_first = 0, worst_later = 0, worst_seed = 0;
  size_t measured = 0, loads = 0, by_snoop = 0, by_writeback = 0, by_b = 0, missed = 0;
  env.home.config.cpus = kLoadCpus;
  for (int k = 0; k < seeds && !Log::failed; ++k) {
    uint64_t seed = base_seed * 100 + uint64_t(k);
    env.rng.seed(seed);
    env.reset(4);
    program_slots(env, latency_ids);
    env.set_window(0);
    char name[64];
    snprintf(name, sizeof name, "qos_latency_all_streams seed %llu", (unsigned long long)seed);
    info("%s: %d bursts of %d latency writes on each of streams 60 to 63", name, bursts, burst);
    LatencyFigure f = all_streams_run(env, latency_ids, bursts, burst, bulk_min, bulk_max, bulk_grant, name);
    env.finish();
    measured += f.first + f.later;
    loads += f.loads;
    by_snoop += f.by_snoop;
    by_writeback += f.by_writeback;
    by_b += f.by_b;
    missed += f.missed;
    worst_first = std::max(worst_first, f.worst_first);
    worst_later = std::max(worst_later, f.worst_later);
    if (f.worst >= worst) {
      worst = f.worst;
      worst_seed = seed;
    }
  }
  printf("measure: qos_latency_all_streams: %zu of %zu latency writes over %d seeds committed by %llu cycles after "
         "their last W beat (%zu seen by a snoop, %zu after a WriteBack, %zu after B, %zu missed)\n",
         by_snoop + by_writeback + by_b, loads, seeds, (unsigned long long)kLatencyTarget, by_snoop, by_writeback, by_b,
         missed);
  printf("measure: qos_latency_all_streams: earlier of B and WriteBack %llu cycles at most after the last W beat "
         "(worst seed %llu); first of a burst %llu, behind older latency writes of the stream %llu\n",
         (unsigned long long)worst, (unsigned long long)worst_seed, (unsigned long long)worst_first,
         (unsigned long long)worst_later);
  if (measured == 0 || loads != measured) fail("%zu latency writes and %zu loads were measured", measured, loads);
  if (missed)
    fail("%zu latency writes showed no commit at the pins %llu cycles after their last W beat", missed,
         (unsigned long long)kLatencyTarget);
  if (seeds < 8) fail("the target is taken over at least 8 seeds, %d were run", seeds);
}

// Atomics that arrive while eight atomics hold the operand buffer, with
// plain writes before and behind them and reads on other streams

TB_TEST(atomic_operand_full, 1000000) {
  atomic_env(env);
  env.reset(4);
  auto cap = capture_r(env);
  auto watch = watch_admission(env);
  auto held = std::make_shared<std::set<uint64_t>>();
  const uint64_t kHold = 2500;
  hold_lines(env, held, kHold);
  uint64_t b_base = env.axi.b_count(), r_base = env.axi.r_count();
  std::vector<AxiWrite*> writes;
  std::vector<AxiRead*> reads;
  uint64_t plain_line = kAdmitBase + 0x100;
  uint64_t read_line = kAdmitBase + 0x200;

  for (int round = 0; round < 3 && !Log::failed; ++round) {
    info("round %d: eight atomics hold the operand buffer", round);
    held->clear();
    std::vector<Atomic> holding =
        fill_operand_buffer(env, *watch, *held, 0xa0 + 8 * round, kAdmitBase + 0x40 + 8 * uint64_t(round));
    Cycle full_at = Log::cycle;

    // Read on streams that hold no write, ahead of the waiting atomics
    std::vector<AxiRead*> round_reads;
    for (int k = 0; k < 8; ++k) {
      round_reads.push_back(env.axi.read_lines(0x78 + k, read_line * 64, int(env.rng.range(1, 3))));
      watch->reads.push_back(round_reads.back());
      read_line += 4;
    }
    if (!env.run_until(
            [&] {
              return std::all_of(round_reads.begin(), round_reads.end(),
                                 [](AxiRead* r) { return r->ar_cycle != kNever; });
            },
            2000, "the reads ahead of the waiting atomics to be accepted"))
      break;

    // Queue plain writes ahead of the waiting atomics, then four atomics with plain writes behind each
    std::vector<AxiWrite*> ahead;
    for (int k = 0; k < 4; ++k) {
      ahead.push_back(env.axi.write(0x10 + k, plain_line * 64, int(env.rng.range(0, 1)), 6, BURST_INCR, 0,
                                    env.rng.chance(0.5) ? STROBE_RANDOM : STROBE_FULL));
      plain_line += 2;
    }
    std::vector<Atomic> waiting;
    std::vector<AxiWrite*> behind;
    for (int k = 0; k < 4; ++k) {
      waiting.push_back(queue_atomic(env, *watch, 0xc0 + k + 4 * round, kAdmitBase + 0x80 + 8 * round + k,
                                     kOpCases[(k + 3 * round) % 8]));
      for (int j = 0; j < 2; ++j) {
        behind.push_back(env.axi.write(0x14 + 2 * k + j, plain_line * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM));
        ++plain_line;
      }
    }

    // Read behind the first waiting atomic, which waits in ingress for its R order entry
    if (!env.run_until([&] { return waiting.front().w->aw_done; }, 2000, "the first waiting atomic to be accepted"))
      break;
    uint64_t ar_waited = watch->ar_waits_behind;
    std::vector<AxiRead*> late_reads;
    for (int k = 0; k < kArWaiting + 1; ++k) {
      late_reads.push_back(env.axi.read_lines(0x78 + k, read_line * 64, 1));
      watch->reads.push_back(late_reads.back());
      read_line += 4;
    }

    // Answer the writes ahead and the reads before the held lines are granted
    bool early = env.run_until(
        [&] {
          return std::all_of(ahead.begin(), ahead.end(), [](AxiWrite* w) { return w->answered; }) &&
                 std::all_of(round_reads.begin(), round_reads.end(), [](AxiRead* r) { return r->done; });
        },
        kHold, "the writes ahead of the waiting atomics and the reads");
    if (!early) break;
    if (watch->operand < kOperandEntries)
      fail("round %d: the held atomics left the operand buffer before their lines were granted", round);
    uint64_t waited = watch->atomic_waits_operand;
    env.run(100);
    if (watch->atomic_waits_operand <= waited)
      fail("round %d: no AW waited at the pins behind an atomic accepted with the operand buffer full, the case was "
           "not reached",
           round);
    info("round %d: writes ahead and reads answered within %llu cycles of the buffer filling", round,
         (unsigned long long)(Log::cycle - full_at));

    if (!env.wait_axi_idle(20000)) break;
    for (const Atomic& a : holding) check_atomic(env, *cap, a, "held atomic");
    for (const Atomic& a : waiting) check_atomic(env, *cap, a, "atomic that waited");
    std::vector<int> holding_ids;
    for (const Atomic& a : holding) holding_ids.push_back(a.w->spec.id);
    std::vector<AxiWrite*> after = behind;
    for (const Atomic& a : waiting) after.push_back(a.w);
    char label[64];
    snprintf(label, sizeof label, "round %d", round);
    check_waited(label, waiting.front().w->aw_cycle, first_release(*cap, holding_ids, full_at), after, late_reads);
    if (watch->ar_waits_behind <= ar_waited)
      fail("round %d: no AR waited at the pins behind ARs held by a waiting atomic, the case was not reached", round);
    for (AxiRead* r : late_reads) reads.push_back(r);
    for (AxiWrite* w : ahead) writes.push_back(w);
    for (AxiWrite* w : behind) writes.push_back(w);
    for (const Atomic& a : holding) writes.push_back(a.w);
    for (const Atomic& a : waiting) writes.push_back(a.w);
    for (AxiRead* r : round_reads) reads.push_back(r);
    for (AxiWrite* w : writes)
      if (w->answered && w->bresp != RESP_OKAY)
        fail("round %d: a write on ID 0x%02x was answered SLVERR", round, w->spec.id);
    for (AxiRead* r : round_reads)
      if (r->failed()) fail("round %d: a read on ID 0x%02x was answered SLVERR", round, r->id);
    for (AxiRead* r : late_reads)
      if (r->failed()) fail("round %d: a read on ID 0x%02x was answered SLVERR", round, r->id);
    env.run(50);
  }
  env.home.acquire_hook = nullptr;
  if (!Log::failed) check_answered_once(env, b_base, r_base, writes, reads, "atomic_operand_full");
  printf("measure: atomic_operand_full: %d operand buffer entries held at most at the pins (the buffer has %d), "
         "full for %llu "
         "cycles, an AW waiting at the pins behind an atomic beyond it for %llu cycles\n",
         watch->operand_peak, kOperandEntries, (unsigned long long)watch->operand_full_cycles,
         (unsigned long long)watch->atomic_waits_operand);
  watch->report("atomic_operand_full");
  env.finish();
}

// Atomics that arrive while reads hold the R order table, with plain writes
// before and behind them and reads waiting behind on AR

TB_TEST(atomic_r_order_full, 1000000) {
  atomic_env(env);
  env.reset(4);
  auto cap = capture_r(env);
  auto watch = watch_admission(env);
  auto held = std::make_shared<std::set<uint64_t>>();
  const uint64_t kHold = 3000;
  hold_lines(env, held, kHold);
  uint64_t b_base = env.axi.b_count(), r_base = env.axi.r_count();
  std::vector<AxiWrite*> writes;
  std::vector<AxiRead*> reads;
  uint64_t plain_line = kAdmitBase + 0x1000;
  uint64_t read_line = kAdmitBase + 0x2000;

  for (int round = 0; round < 2 && !Log::failed; ++round) {
    info("round %d: reads fill the R order table", round);

    // Head each of eight IDs with a held read, and queue reads and refused ARs behind it
    held->clear();
    for (int k = 0; k < 8; ++k) {
      uint64_t anchor = kAdmitBase + 0x800 + 8 * uint64_t(round) + uint64_t(k);
      held->insert(anchor);
      AxiRead* r = env.axi.read_lines(0x40 + k, anchor * 64, 1);
      reads.push_back(r);
      watch->reads.push_back(r);
    }
    for (int k = 0; k < watch->r_order_entries - 8 + 4; ++k) {
      int id = 0x40 + k % 8;
      AxiRead* r;
      if (k % 2)
        r = env.axi.read(id, read_line * 64, int(env.rng.range(0, 3)), 6, 3, 0);
      else
        r = env.axi.read_lines(id, read_line * 64, 1);
      ++read_line;
      reads.push_back(r);
      watch->reads.push_back(r);
    }
    if (!env.run_until([&watch] { return watch->r_order >= watch->r_order_entries - 1; }, kHold / 2,
                       "the R order table to fill"))
      break;
    Cycle full_at = Log::cycle;

    // Queue plain writes ahead, then atomics (one refused) with plain writes behind each
    std::vector<AxiWrite*> ahead;
    for (int k = 0; k < 4; ++k) {
      ahead.push_back(env.axi.write(0x10 + k, plain_line * 64, int(env.rng.range(0, 1)), 6, BURST_INCR, 0,
                                    env.rng.chance(0.5) ? STROBE_RANDOM : STROBE_FULL));
      plain_line += 2;
    }
    std::vector<Atomic> waiting;
    std::vector<AxiWrite*> behind;
    AxiWrite* refused = nullptr;
    for (int k = 0; k < 4; ++k) {
      if (k == 2) {
        // Refuse a no-snoop fetch-add, which still needs its R order entry
        uint8_t user = uint8_t(USER_NOSNOOP | (ATOP_ADD << kUserAtopShift));
        refused = env.axi.write(0x70 + round, (kAdmitBase + 0x900 + uint64_t(round)) * 64 + 8, 0, 3, BURST_INCR, user,
                                STROBE_FULL);
        if (!refused->spec.refused) fail("harness: the no-snoop atomic does not count as refused");
        watch->add_atomic(refused);
      } else {
        waiting.push_back(queue_atomic(env, *watch, 0x68 + k + 4 * round, kAdmitBase + 0x880 + 8 * round + k,
                                       kOpCases[(k + 5 * round) % 8]));
      }
      for (int j = 0; j < 2; ++j) {
        behind.push_back(env.axi.write(0x14 + 2 * k + j, plain_line * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM));
        ++plain_line;
      }
    }

    // Queue reads behind the full table on other IDs
    std::vector<AxiRead*> late_reads;
    for (int k = 0; k < 4; ++k) {
      AxiRead* r = env.axi.read_lines(0x48 + k, read_line * 64, 2);
      read_line += 2;
      late_reads.push_back(r);
      reads.push_back(r);
      watch->reads.push_back(r);
    }

    bool early = env.run_until(
        [&] { return std::all_of(ahead.begin(), ahead.end(), [](AxiWrite* w) { return w->answered; }); }, kHold / 2,
        "the plain writes ahead of the waiting atomics");
    if (!early) break;
    uint64_t waited = watch->atomic_waits_r_order;
    env.run(100);
    if (watch->r_order < watch->r_order_entries - 1)
      fail("round %d: the R order table drained before the held reads were answered", round);
    if (watch->atomic_waits_r_order <= waited)
      fail("round %d: no AW waited at the pins behind an atomic accepted with the R order table full, the case was "
           "not reached",
           round);
    info("round %d: writes ahead answered within %llu cycles of the table filling", round,
         (unsigned long long)(Log::cycle - full_at));

    if (!env.wait_axi_idle(20000)) break;
    for (const Atomic& a : waiting) check_atomic(env, *cap, a, "atomic that waited");
    std::vector<AxiWrite*> after = behind;
    for (const Atomic& a : waiting) after.push_back(a.w);
    if (refused) after.push_back(refused);
    char label[64];
    snprintf(label, sizeof label, "round %d", round);
    check_waited(label, waiting.front().w->aw_cycle, first_release(*cap, {}, full_at), after, late_reads);
    if (refused) {
      const RBeat* beat = cap->nth(refused->spec.id, 0);
      if (!refused->answered || refused->bresp != RESP_SLVERR)
        fail("round %d: the refused atomic's B is not SLVERR", round);
      if (!beat || beat->resp != RESP_SLVERR || !beat->last || cap->count(refused->spec.id) != 1)
        fail("round %d: the refused atomic has no single SLVERR R beat with RLAST", round);
      writes.push_back(refused);
    }
    for (AxiWrite* w : ahead) writes.push_back(w);
    for (AxiWrite* w : behind) writes.push_back(w);
    for (const Atomic& a : waiting) writes.push_back(a.w);
    for (AxiWrite* w : ahead)
      if (w->bresp != RESP_OKAY) fail("round %d: a plain write was answered SLVERR", round);
    for (AxiWrite* w : behind)
      if (w->bresp != RESP_OKAY) fail("round %d: a plain write was answered SLVERR", round);
    for (AxiRead* r : late_reads)
      if (r->failed()) fail("round %d: a read behind the full table was answered SLVERR", round);
    env.run(50);
  }
  env.home.acquire_hook = nullptr;
  if (!Log::failed) {
    for (AxiRead* r : reads)
      if (!r->spec.refused && r->failed()) fail("a read on ID 0x%02x was answered SLVERR", r->id);
    check_answered_once(env, b_base, r_base, writes, reads, "atomic_r_order_full");
  }
  printf("measure: atomic_r_order_full: %d R order entries held at most at the pins (the table has %d), %d reads "
         "outstanding at most, table full for %llu cycles, an AW waiting at the pins behind an atomic accepted "
         "while it was full for %llu cycles, an AR for %llu\n",
         watch->r_order_peak, watch->r_order_entries, watch->reads_peak, (unsigned long long)watch->r_order_full_cycles,
         (unsigned long long)watch->atomic_waits_r_order, (unsigned long long)watch->ar_waits_r_order);
  watch->report("atomic_r_order_full");
  env.finish();
}

// Every refusal case while eight atomics hold the operand buffer: SLVERR on B
// and R before the buffer drains, no memory effect, logged as refused

TB_TEST(atomic_refused_when_full, 1000000) {
  atomic_env(env);
  env.home.config.cpus = 1;
  env.reset(4);
  auto cap = capture_r(env);
  auto watch = watch_admission(env);
  auto held = std::make_shared<std::set<uint64_t>>();
  const uint64_t kHold = 2500;
  hold_lines(env, held, kHold);
  uint64_t b_base = env.axi.b_count(), r_base = env.axi.r_count();

  struct Refusal {
    const char* name;
    int opcode;
    int size;
    int len;
    int offset;
    uint8_t user;
  };
  const Refusal cases[] = {
      {"no-snoop fetch-add", ATOP_ADD, 3, 0, 0x08, USER_NOSNOOP},
      {"no-snoop compare-and-swap", ATOP_CAS, 4, 0, 0x10, USER_NOSNOOP},
      {"misaligned swap of 4 bytes", ATOP_SWAP, 2, 0, 0x02, 0},
      {"misaligned compare-and-swap of 16 bytes", ATOP_CAS, 5, 0, 0x10, 0},
      {"fetch-add with AWLEN 1", ATOP_ADD, 2, 1, 0x00, 0},
      {"swap with AWLEN 3", ATOP_SWAP, 3, 3, 0x00, 0},
      {"fetch-add of 16 bytes", ATOP_ADD, 4, 0, 0x10, 0},
      {"swap of 2 bytes", ATOP_SWAP, 1, 0, 0x02, 0},
      {"compare-and-swap, AWSIZE 2", ATOP_CAS, 2, 0, 0x04, 0},
      {"reserved opcode 5", 5, 3, 0, 0x08, 0},
  };
  const int count = int(sizeof cases / sizeof cases[0]);

  std::vector<Atomic> holding = fill_operand_buffer(env, *watch, *held, 0xa0, kAdmitBase + 0x40);
  env.csr_write(TCB_ERR_TYPE, TCB_ERR_VALID);
  uint32_t errors = env.csr_read(TCB_CNT_ERRORS);
  if (watch->operand < kOperandEntries) fail("the operand buffer drained before the refused atomics were queued");

  // Queue refused atomics with plain writes between them, then a valid atomic and writes behind it
  std::vector<AxiWrite*> refused;
  std::vector<Line> refused_before;
  std::vector<AxiWrite*> plain;
  uint64_t plain_line = kAdmitBase + 0x3100;
  for (int k = 0; k < count; ++k) {
    const Refusal& r = cases[k];
    uint64_t line = kAdmitBase + 0x3000 + uint64_t(k);
    refused_before.push_back(env.ref.value(line));
    uint8_t user = uint8_t(r.user | ((r.opcode & 7) << kUserAtopShift));
    AxiWrite* w = env.axi.write(0x70 + k, line * 64 + uint64_t(r.offset), r.len, r.size, BURST_INCR, user, STROBE_FULL);
    if (!w->spec.refused) {
      fail("%s: the harness does not count it as refused", r.name);
      break;
    }
    watch->add_atomic(w);
    refused.push_back(w);
    plain.push_back(env.axi.write(0x10 + k % 4, plain_line * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM));
    ++plain_line;
  }
  Atomic late = queue_atomic(env, *watch, 0x68, kAdmitBase + 0x3080, kOpCases[2]);
  std::vector<AxiWrite*> behind;
  for (int k = 0; k < 4; ++k) {
    behind.push_back(env.axi.write(0x14 + k, plain_line * 64, 0, 6, BURST_INCR, 0, STROBE_FULL));
    ++plain_line;
  }

  // A refused atomic needs no operand entry, so all of them are answered while the buffer is full
  bool early = env.run_until(
      [&] {
        bool b = std::all_of(refused.begin(), refused.end(), [](AxiWrite* w) { return w->answered; }) &&
                 std::all_of(plain.begin(), plain.end(), [](AxiWrite* w) { return w->answered; });
        bool r = true;
        for (AxiWrite* w : refused) r = r && cap->count(w->spec.id) >= 1;
        return b && r;
      },
      kHold, "the refused atomics and the plain writes between them");
  if (early) {
    if (watch->operand < kOperandEntries)
      fail("the held atomics left the operand buffer before the refused atomics were answered");
    info("refused atomics answered with the operand buffer full, %d entries held", watch->operand);
  }

  for (int k = 0; k < count && early && !Log::failed; ++k) {
    AxiWrite* w = refused[k];
    const RBeat* beat = cap->nth(w->spec.id, 0);
    bool zero = beat && std::all_of(beat->data.begin(), beat->data.end(), [](uint8_t b) { return b == 0; });
    if (w->bresp != RESP_SLVERR) fail("%s: BRESP %d, expected SLVERR", cases[k].name, w->bresp);
    if (!beat || beat->resp != RESP_SLVERR || !beat->last || !zero)
      fail("%s: R beat has RRESP %d, RLAST %d, %s data; expected SLVERR, RLAST and zero data", cases[k].name,
           beat ? beat->resp : -1, beat ? beat->last : 0, zero ? "zero" : "nonzero");
    if (plain[k]->bresp != RESP_OKAY) fail("%s: the plain write behind it was answered SLVERR", cases[k].name);
  }

  // Check that the held and late atomics executed and the refused ones changed nothing
  if (!Log::failed && env.wait_axi_idle(20000)) {
    for (const Atomic& a : holding) check_atomic(env, *cap, a, "held atomic");
    check_atomic(env, *cap, late, "atomic behind the refused ones");
    std::vector<int> holding_ids;
    for (const Atomic& a : holding) holding_ids.push_back(a.w->spec.id);
    std::vector<AxiWrite*> after = behind;
    after.push_back(late.w);
    check_waited("late atomic", late.w->aw_cycle, first_release(*cap, holding_ids, 0), after, {});
    for (AxiWrite* w : behind)
      if (w->bresp != RESP_OKAY) fail("a plain write behind the valid atomic was answered SLVERR");
    for (int k = 0; k < count; ++k) {
      if (cap->count(refused[k]->spec.id) != 1)
        fail("%s: %zu R beats, expected exactly one", cases[k].name, cap->count(refused[k]->spec.id));
      Line seen = cpu_load(env, 0, line_of(refused[k]->spec.addr));
      if (seen != refused_before[k])
        fail("%s: the line changed:%s", cases[k].name, diff_lines(seen, refused_before[k]).c_str());
    }

    // Check that the first refused atomic is logged and every one is counted
    const Refusal& first = cases[0];
    uint64_t first_addr = refused[0]->spec.addr;
    expect_csr(env, TCB_ERR_TYPE, TCB_ERR_VALID | TCB_ERR_REFUSED, first.name);
    expect_csr(env, TCB_ERR_ID, uint32_t(refused[0]->spec.id), first.name);
    expect_csr(env, TCB_ERR_STREAM, uint32_t(env.ref.stream_of(refused[0]->spec.id)), first.name);
    expect_csr(env, TCB_ERR_ADDR_LO, uint32_t(first_addr), first.name);
    expect_csr(env, TCB_ERR_ADDR_HI, uint32_t(first_addr >> 32), first.name);
    expect_csr(env, TCB_CNT_ERRORS, errors + uint32_t(count), "CNT_ERRORS after the refused atomics");
    if (env.read_stream_errors() != 0) fail("a stream entered the error state");

    std::vector<AxiWrite*> writes = refused;
    writes.insert(writes.end(), plain.begin(), plain.end());
    writes.insert(writes.end(), behind.begin(), behind.end());
    for (const Atomic& a : holding) writes.push_back(a.w);
    writes.push_back(late.w);
    check_answered_once(env, b_base, r_base, writes, {}, "atomic_refused_when_full");
  }
  env.home.acquire_hook = nullptr;
  printf("measure: atomic_refused_when_full: %d refused atomics answered with %d operand buffer entries held at most "
         "(the buffer has %d), full for %llu cycles\n",
         count, watch->operand_peak, kOperandEntries, (unsigned long long)watch->operand_full_cycles);
  watch->report("atomic_refused_when_full");
  env.finish();
}

}  // namespace tb
