// Top-level tests of the QoS arbiter and the latency-class target
#include <algorithm>
#include <deque>
#include <functional>
#include <memory>
#include <string>

#include "probes.h"

namespace tb {

namespace {

constexpr uint64_t kBulkLine = 0x70000000ull >> 6;
constexpr int kBulkLines = 4096;
constexpr uint64_t kLatencyLine = 0x71000000ull >> 6;
constexpr uint64_t kHeldLine = 0x72000000ull >> 6;
constexpr uint64_t kLatencyTarget = 120;
// A CompAck leaves at the earliest this many cycles after its Grant or data
constexpr Cycle kAckFirst = 3;
constexpr uint8_t kLatencyClass = uint8_t(TCB_CLASS_LATENCY << kUserClassShift);

// Bulk writes of classes 0 to 2 kept waiting at the AXI port
struct BulkLoad {
  std::vector<int> ids;
  double partial = 0.6;
  size_t queued = 24;
  int max_lines = 8;
  bool running = true;
  uint64_t lines = 0;
  std::deque<AxiWrite*> waiting;
  // Holds the load back while it returns true, so the load need not saturate the port
  std::function<bool()> full;

  void top_up(Env& env) {
    while (!waiting.empty() && waiting.front()->aw_done) waiting.pop_front();
    while (running && waiting.size() < queued && !(full && full())) {
      int id = env.rng.pick(ids);
      int n = int(env.rng.range(2, max_lines));
      uint64_t start = kBulkLine + env.rng.range(0, kBulkLines - n);
      uint8_t user = uint8_t(env.rng.range(0, 2) << kUserClassShift);
      StrobeMode mode = env.rng.chance(partial) ? STROBE_RANDOM : STROBE_FULL;
      waiting.push_back(env.axi.write(id, start * 64, n - 1, 6, BURST_INCR, user, mode));
      lines += uint64_t(n);
    }
  }
};

// AW backpressure while bulk waits, as evidence that the load saturates the bridge
struct PortLoad {
  uint64_t cycles = 0;
  uint64_t aw_stalled = 0;
};

std::shared_ptr<PortLoad> watch_port(Env& env) {
  auto load = std::make_shared<PortLoad>();
  auto previous = env.monitor;
  env.monitor = [load, previous](const BridgeIn& in, const BridgeOut& out) {
    if (previous) previous(in, out);
    if (!in.rst_n) return;
    ++load->cycles;
    load->aw_stalled += in.awvalid && !out.awready;
  };
  return load;
}

// Most acquires outstanding at once among those the filter selects
size_t peak_outstanding(const std::vector<AcquireRecord>& acquires,
                        const std::function<bool(const AcquireRecord&)>& select) {
  std::vector<std::pair<Cycle, int>> events;
  for (const AcquireRecord& a : acquires) {
    if (!select(a)) continue;
    events.push_back({a.sent, 1});
    events.push_back({a.answered == kNever ? kNever : a.answered, -1});
  }
  std::sort(events.begin(), events.end(),
            [](const std::pair<Cycle, int>& a, const std::pair<Cycle, int>& b) {
              return a.first != b.first ? a.first < b.first : a.second < b.second;
            });
  long now = 0, most = 0;
  for (const auto& e : events) {
    now += e.second;
    most = std::max(most, now);
  }
  return size_t(most);
}

struct LatencyFigure {
  uint64_t worst = 0;
  uint64_t worst_grant = 0;
  double sum = 0;
  size_t count = 0;
  AxiWrite* worst_write = nullptr;

  void add(AxiWrite* w, const FabricProbe& probe) {
    uint64_t figure = w->b_cycle - w->last_w_cycle;
    Cycle granted = probe.granted(line_of(w->spec.addr));
    if (granted != kNever && granted > w->last_w_cycle)
      worst_grant = std::max<uint64_t>(worst_grant, granted - w->last_w_cycle);
    sum += double(figure);
    ++count;
    if (figure >= worst) {
      worst = figure;
      worst_write = w;
    }
  }
};

// Latency writes of one line while bulk load runs; a stream's next write waits
// for the B of its previous one, and then for a gap, unless burst is above 1
LatencyFigure latency_run(Env& env, BulkLoad& bulk, const std::vector<int>& latency_ids, int writes_per_id,
                          int burst, const char* name, Range gap = Range{20, 160}) {
  auto saved_monitor = env.monitor;
  auto probe = probe_fabric(env);
  auto load = watch_port(env);
  LatencyFigure figure;
  struct Stream {
    int id;
    std::vector<AxiWrite*> open;
    Cycle next = 0;
    int issued = 0;
  };
  std::vector<Stream> streams;
  for (int id : latency_ids) streams.push_back({id, {}, Log::cycle + env.rng.range(200, 400), 0});
  std::vector<AxiWrite*> all;
  uint64_t line = kLatencyLine + uint64_t(latency_ids.front()) * 0x1000;

  Cycle start = Log::cycle;
  uint64_t stalled_base = load->aw_stalled, cycles_base = load->cycles;
  for (;;) {
    bulk.top_up(env);
    bool done = true;
    for (Stream& s : streams) {
      bool answered = std::all_of(s.open.begin(), s.open.end(), [](AxiWrite* w) { return w->answered; });
      if (answered && !s.open.empty()) {
        for (AxiWrite* w : s.open) figure.add(w, *probe);
        s.open.clear();
        s.next = Log::cycle + gap.draw(env.rng);
      }
      if (s.issued < writes_per_id) done = false;
      if (s.open.empty() && s.issued < writes_per_id && Log::cycle >= s.next) {
        for (int k = 0; k < burst; ++k) {
          AxiWrite* w = env.axi.write_lines(s.id, (line++) * 64, 1, kLatencyClass);
          s.open.push_back(w);
          all.push_back(w);
        }
        ++s.issued;
      }
      if (!s.open.empty()) done = false;
    }
    if (done || Log::failed) break;
    if (Log::cycle - start > 400000) {
      fail("%s: the latency writes did not finish in 400000 cycles", name);
      break;
    }
    env.step();
  }
  bulk.running = false;
  double stalled = double(load->aw_stalled - stalled_base) / double(std::max<uint64_t>(1, load->cycles - cycles_base));
  size_t peak = peak_outstanding(probe->acquires, [](const AcquireRecord&) { return true; });
  printf("measure: %s: latency write committed %llu cycles at most after its last W beat (target %llu), mean %.1f, "
         "%zu writes; grant %llu cycles at most after the last W beat; bulk %llu lines, AW stalled %.0f%% of cycles, "
         "%zu acquires outstanding at most\n",
         name, (unsigned long long)figure.worst, (unsigned long long)kLatencyTarget,
         figure.count ? figure.sum / double(figure.count) : 0.0, figure.count, (unsigned long long)figure.worst_grant,
         (unsigned long long)bulk.lines, 100.0 * stalled, peak);
  fflush(stdout);
  if (figure.worst_write)
    info("%s: worst write ID 0x%02x line 0x%llx: AW at %llu, last W beat at %llu, B at %llu", name,
         figure.worst_write->spec.id, (unsigned long long)line_of(figure.worst_write->spec.addr),
         (unsigned long long)figure.worst_write->aw_cycle, (unsigned long long)figure.worst_write->last_w_cycle,
         (unsigned long long)figure.worst_write->b_cycle);
  if (!Log::failed && !bulk.full && stalled < 0.2)
    fail("%s: AWREADY was low for only %.0f%% of the cycles, the bulk load did not saturate the bridge", name,
         100.0 * stalled);
  for (AxiWrite* w : all)
    if (w->answered && w->bresp != RESP_OKAY) fail("%s: a latency write was answered SLVERR", name);
  env.monitor = saved_monitor;
  return figure;
}

void check_figure(const LatencyFigure& f, const char* name) {
  if (f.count == 0) {
    fail("%s: no latency write was measured", name);
    return;
  }
  if (f.worst > kLatencyTarget)
    fail("%s: a latency write committed %llu cycles after its last W beat, the target is %llu (ID 0x%02x, last W "
         "beat at cycle %llu, B at %llu)",
         name, (unsigned long long)f.worst, (unsigned long long)kLatencyTarget, f.worst_write->spec.id,
         (unsigned long long)f.worst_write->last_w_cycle, (unsigned long long)f.worst_write->b_cycle);
}

std::vector<int> bulk_ids() {
  std::vector<int> ids;
  for (int id = 0; id < 20; ++id) ids.push_back(id);
  return ids;
}

// Write-side CompAck sends that each CompAck waited for, from 3 cycles after its
// Grant or data and before its own send
struct CompAckFigure {
  size_t bulk = 0;
  size_t latency = 0;
  uint64_t worst_bulk = 0;
  uint64_t worst_bulk_owed = 0;
  uint64_t worst_bulk_cycles = 0;
  uint64_t worst_latency = 0;
  uint64_t worst_latency_cycles = 0;
  uint64_t turns = 0;
  size_t over_first_owed = 0;
  std::string first_over;
  size_t missed = 0;
  std::vector<std::string> misses;
};

bool latency_line(uint64_t line) { return line >= kLatencyLine && line < kHeldLine; }

CompAckFigure compack_waits(const FabricProbe& probe) {
  CompAckFigure f;
  const std::vector<Cycle>& sends = probe.compack_sends;
  auto sends_between = [&sends](Cycle after, Cycle before) {
    auto first = std::upper_bound(sends.begin(), sends.end(), after);
    auto last = std::lower_bound(sends.begin(), sends.end(), before);
    return last > first ? uint64_t(last - first) : 0;
  };
  auto miss = [&f](const char* fmt, auto... values) {
    char text[256];
    snprintf(text, sizeof text, fmt, values...);
    ++f.missed;
    if (f.misses.size() < 8) f.misses.push_back(text);
    else if (f.misses.size() == 8) f.misses.push_back("...");
  };

  std::vector<const FabricProbe::CompAck*> bulk;
  std::vector<Cycle> bulk_sends;
  for (const FabricProbe::CompAck& c : probe.compacks) {
    if (latency_line(c.line)) continue;
    bulk.push_back(&c);
    if (c.sent != kNever) bulk_sends.push_back(c.sent);
  }
  std::sort(bulk_sends.begin(), bulk_sends.end());

  for (const FabricProbe::CompAck& c : probe.compacks) {
    if (c.sent == kNever) {
      miss("txn %d line 0x%llx: CompAck owed from cycle %llu never sent", c.txn, (unsigned long long)c.line,
           (unsigned long long)c.owed);
      continue;
    }
    // Count the sends from its earliest send cycle on. The sends of the two
    // cycles after its Grant were picked before the CompAck was owed.
    Cycle waits_from = c.owed + kAckFirst - 1;
    uint64_t waited = sends_between(waits_from, c.sent);
    if (latency_line(c.line)) {
      ++f.latency;
      f.worst_latency = std::max(f.worst_latency, waited);
      f.worst_latency_cycles = std::max<uint64_t>(f.worst_latency_cycles, c.sent - c.owed);
      if (waited > 4)
        miss("latency txn %d line 0x%llx: owed at %llu, sent at %llu after %llu sends (bound 4)", c.txn,
             (unsigned long long)c.line, (unsigned long long)c.owed, (unsigned long long)c.sent,
             (unsigned long long)waited);
      continue;
    }

    // B counts this CompAck and the bulk ones sent while it waited, all of them
    // owed in that time; the count owed when it became owed is only reported,
    // because round robin lets a bulk CompAck owed later go first
    ++f.bulk;
    auto first = std::upper_bound(bulk_sends.begin(), bulk_sends.end(), waits_from);
    auto last = std::lower_bound(bulk_sends.begin(), bulk_sends.end(), c.sent);
    uint64_t owed = 1 + uint64_t(last > first ? last - first : 0);
    uint64_t owed_first = 0;
    for (const FabricProbe::CompAck* q : bulk)
      owed_first += q->owed <= c.owed && (q->sent == kNever || q->sent >= c.owed);
    if (waited > 5 * owed_first - 1 && f.over_first_owed++ == 0) {
      char text[200];
      snprintf(text, sizeof text, "bulk txn %d owed at %llu with B = %llu, sent at %llu after %llu sends", c.txn,
               (unsigned long long)c.owed, (unsigned long long)owed_first, (unsigned long long)c.sent,
               (unsigned long long)waited);
      f.first_over = text;
    }
    if (waited >= f.worst_bulk) {
      f.worst_bulk = waited;
      f.worst_bulk_owed = owed;
    }
    f.worst_bulk_cycles = std::max<uint64_t>(f.worst_bulk_cycles, c.sent - c.owed);
    if (waited > 5 * owed - 1)
      miss("bulk txn %d line 0x%llx: owed at %llu, sent at %llu after %llu sends with B = %llu (bound %llu)", c.txn,
           (unsigned long long)c.line, (unsigned long long)c.owed, (unsigned long long)c.sent,
           (unsigned long long)waited, (unsigned long long)owed, (unsigned long long)(5 * owed - 1));
  }

  // Count the bulk sends that end a run of 4 latency sends
  std::vector<std::pair<Cycle, bool>> order;
  for (const FabricProbe::CompAck& c : probe.compacks)
    if (c.sent != kNever) order.push_back({c.sent, latency_line(c.line)});
  std::sort(order.begin(), order.end());
  int run = 0;
  for (const auto& send : order) {
    if (!send.second && run >= 4) ++f.turns;
    run = send.second ? run + 1 : 0;
  }
  return f;
}

}  // namespace

// Latency-class target: commit within 120 cycles of the last W beat, under
// saturating bulk load, for writes that meet the bound's conditions, as the
// maximum over eight seeds. B is the observation point, because the interface
// document lets B leave only once the write is visible, so B never comes
// before the commit.

TB_TEST(qos_latency, 6000000) {
  target_home(env);
  uint64_t base_seed = args.get_int("seed", 1);
  int seeds = int(args.get_int("seeds", 8));
  int writes = int(args.get_int("writes", 16));
  uint64_t worst = 0;
  uint64_t worst_seed = 0;
  size_t measured = 0;
  for (int k = 0; k < seeds && !Log::failed; ++k) {
    uint64_t seed = base_seed * 100 + uint64_t(k);
    env.rng.seed(seed);
    env.reset(4);
    program_slots(env, {48, 49});
    BulkLoad bulk;
    bulk.ids = bulk_ids();
    char name[48];
    snprintf(name, sizeof name, "qos_latency seed %llu", (unsigned long long)seed);
    LatencyFigure f = latency_run(env, bulk, {48, 49}, writes, 1, name);
    env.wait_axi_idle(200000);
    env.finish();
    check_figure(f, name);
    measured += f.count;
    if (f.worst >= worst) {
      worst = f.worst;
      worst_seed = seed;
    }
  }
  printf("measure: qos_latency: %llu cycles at most over %d seeds and %zu latency writes (target %llu, worst seed "
         "%llu)\n",
         (unsigned long long)worst, seeds, measured, (unsigned long long)kLatencyTarget,
         (unsigned long long)worst_seed);
  if (seeds < 8) fail("the target is taken over at least 8 seeds, %d were run", seeds);
}

// CompAck credits held at one while latency writes keep latency CompAcks owed:
// every bulk CompAck within 5 B - 1 sends, every latency CompAck within 4
// sends, and the latency target, which does not wait for the CompAck

TB_TEST(compack_credit_one, 3000000) {
  target_home(env);
  env.home.config.credits[CC_ACK] = 1;
  env.home.config.ack_credit_latency = Range{40, 60};
  env.reset(4);
  const std::vector<int> latency_ids = {48, 49, 50, 51};
  program_slots(env, latency_ids);
  auto probe = probe_fabric(env);

  // Latency writes back to back on four streams. Bulk lines are held to 32
  // without a CompAck, because a full tracker pool would stop the latency AWs
  // behind bulk ones at the AXI port and leave no latency CompAck owed.
  BulkLoad bulk;
  bulk.ids = bulk_ids();
  bulk.queued = 4;
  bulk.max_lines = 4;
  bulk.full = [&bulk, probe] {
    uint64_t acked = 0;
    for (const FabricProbe::CompAck& c : probe->compacks) acked += c.sent != kNever && !latency_line(c.line);
    return bulk.lines >= acked + 32;
  };
  int writes = int(args.get_int("writes", 24));
  LatencyFigure latency = latency_run(env, bulk, latency_ids, writes, 1, "compack_credit_one", Range{0, 4});
  env.wait_axi_idle(400000);
  env.finish();
  if (Log::failed) return;

  // Count the sends each CompAck waited for
  CompAckFigure f = compack_waits(*probe);
  size_t sent = probe->compack_sends.size();
  printf("measure: compack_credit_one: bulk CompAck waited %llu sends at most (B = %llu there, bound 5 B - 1), %llu "
         "cycles at most, %zu bulk CompAcks, %zu over 5 B - 1 with B taken when owed; latency CompAck waited %llu "
         "sends (bound 4) and %llu cycles at most, %zu latency CompAcks; %zu sends, %llu bulk after 4 latency in a "
         "row; latency write committed %llu cycles at most after its last W beat (target %llu)\n",
         (unsigned long long)f.worst_bulk, (unsigned long long)f.worst_bulk_owed,
         (unsigned long long)f.worst_bulk_cycles, f.bulk, f.over_first_owed, (unsigned long long)f.worst_latency,
         (unsigned long long)f.worst_latency_cycles, f.latency, sent, (unsigned long long)f.turns, (unsigned long long)latency.worst,
         (unsigned long long)kLatencyTarget);
  fflush(stdout);
  if (f.over_first_owed) info("over 5 B - 1 with B taken when owed, first: %s", f.first_over.c_str());
  for (const std::string& m : f.misses) info("%s", m.c_str());
  if (f.missed)
    fail("compack_credit_one: %zu CompAck(s) missed a bound or were never sent, first: %s", f.missed,
         f.misses.front().c_str());
  if (f.turns == 0)
    fail("compack_credit_one: no bulk CompAck was sent after 4 latency CompAcks in a row, so the bulk bound was not "
         "reached");
  check_figure(latency, "compack_credit_one");
}

// Latency writes given write trackers that handed their line to a younger
// write and were freed with their bulk CompAck still owed, while one CompAck
// credit comes back 150 to 250 cycles after each send. Each round, bulk writes
// acquire a few lines, younger bulk writes to the same lines take them over,
// and then latency writes run one at a time on lines of their own.

TB_TEST(compack_inherited_latency, 1000000) {
  target_home(env);
  env.home.config.credits[CC_ACK] = 1;
  env.home.config.ack_credit_latency = Range{150, 250};
  env.reset(4);

  // Disable TIMEOUT. A bulk CompAck can wait 5 B - 1 sends at one credit per
  // 150 to 250 cycles, and the home holds the next acquire of its line until
  // that CompAck arrives, so the acquire may time out legally at 4096 cycles.
  env.set_timeout(0);
  const std::vector<int> latency_ids = {48, 49};
  program_slots(env, latency_ids);
  env.set_window(2000);
  auto probe = probe_fabric(env);

  // Hold the owed CompAcks to a quarter of the trackers, so that clean ones stay free
  const int trackers = env.dut.num_wt();
  const int lines = std::max(2, trackers / 8);
  const size_t owed_limit = size_t(trackers / 4);
  const int rounds = int(args.get_int("rounds", 6));
  const int writes = int(args.get_int("writes", 4));
  const size_t least_handovers = size_t(rounds * lines / 2);
  auto owed_now = [probe] {
    size_t owed = 0;
    for (const FabricProbe::CompAck& c : probe->compacks) owed += c.sent == kNever;
    return owed;
  };

  std::vector<AxiWrite*> bulk;
  std::vector<AxiWrite*> latency;
  LatencyFigure figure;
  uint64_t next_line = kLatencyLine;
  for (int round = 0; round < rounds && !Log::failed; ++round) {
    env.run_until([&] { return owed_now() + size_t(lines) <= owed_limit; }, 200000, "the owed CompAcks to drain");

    // Acquire each bulk line
    Cycle start = Log::cycle;
    std::vector<int> ids;
    for (int k = 0; k < lines; ++k) {
      ids.push_back(env.rng.pick(bulk_ids()));
      bulk.push_back(env.axi.write_lines(ids.back(), (kBulkLine + uint64_t(k)) * 64, 1));
    }

    // Wait for the Grants as long as for the owed CompAcks. The home holds an
    // acquire until the CompAck of the line's last Grant arrives, and that
    // CompAck can wait 5 B - 1 sends.
    env.run_until(
        [&] {
          for (int k = 0; k < lines; ++k) {
            Cycle granted = probe->granted(kBulkLine + uint64_t(k));
            if (granted == kNever || granted < start) return false;
          }
          return true;
        },
        200000, "the Grants of the bulk lines");

    // Take every line over with a younger write of the same ID
    std::vector<AxiWrite*> takers;
    for (int k = 0; k < lines; ++k) {
      takers.push_back(env.axi.write_lines(ids[size_t(k)], (kBulkLine + uint64_t(k)) * 64, 1));
      bulk.push_back(takers.back());
    }
    for (AxiWrite* w : takers) wait_b(env, w, 5000);
    info("round %d: %d younger bulk writes answered by cycle %llu, %zu CompAcks owed", round, lines,
         (unsigned long long)Log::cycle, owed_now());

    // Latency writes, each after the B of the one before
    for (int n = 0; n < writes && !Log::failed; ++n) {
      int id = latency_ids[size_t(n) % latency_ids.size()];
      AxiWrite* w = env.axi.write_lines(id, (next_line++) * 64, 1, kLatencyClass);
      latency.push_back(w);
      wait_b(env, w, 200000);
      figure.add(w, *probe);
      env.run(Range{20, 160}.draw(env.rng));
    }

    // Write every line back before the next round acquires it again
    env.csr_write(TCB_CTRL, TCB_CTRL_DRAIN);
    env.run_until(
        [&] {
          for (int k = 0; k < lines; ++k)
            if (env.home.bridge_holds(kBulkLine + uint64_t(k))) return false;
          return true;
        },
        200000, "the bulk lines to be written back");
    env.csr_write(TCB_CTRL, 0);
  }
  env.wait_axi_idle(400000);
  env.finish();
  if (Log::failed) return;

  // Count the Grants whose line a younger write committed before the CompAck left
  auto compack_of = [probe](int txn, Cycle owed) -> const FabricProbe::CompAck* {
    for (const FabricProbe::CompAck& c : probe->compacks)
      if (c.txn == txn && c.owed == owed) return &c;
    return nullptr;
  };
  size_t handovers = 0;
  for (const AcquireRecord& a : probe->acquires) {
    const FabricProbe::CompAck* c = a.answered == kNever ? nullptr : compack_of(a.txn, a.answered);
    if (!c || latency_line(a.line)) continue;
    handovers += std::any_of(bulk.begin(), bulk.end(), [&](AxiWrite* w) {
      return line_of(w->spec.addr) == a.line && w->aw_cycle > c->owed && w->b_cycle < c->sent;
    });
  }

  // Check that no acquire left while its ID still owed a CompAck
  size_t early = 0;
  for (const AcquireRecord& a : probe->acquires)
    for (const FabricProbe::CompAck& c : probe->compacks)
      early += c.txn == a.txn && c.owed < a.sent && c.sent >= a.sent;

  // Count the latency acquires whose ID still owed a CompAck at the last W beat
  size_t reused = 0;
  for (AxiWrite* w : latency) {
    uint64_t line = line_of(w->spec.addr);
    auto a = std::find_if(probe->acquires.begin(), probe->acquires.end(),
                          [line](const AcquireRecord& r) { return r.line == line; });
    if (a == probe->acquires.end()) {
      fail("compack_inherited_latency: no acquire was seen for the latency write to line 0x%llx",
           (unsigned long long)line);
      continue;
    }
    bool owed = std::any_of(probe->compacks.begin(), probe->compacks.end(), [&](const FabricProbe::CompAck& c) {
      return c.txn == a->txn && c.owed < w->last_w_cycle && c.sent > w->last_w_cycle;
    });
    reused += owed;
    info("latency write to line 0x%llx: txn %d%s, acquire %llu and B %llu cycles after the last W beat",
         (unsigned long long)line, a->txn, owed ? " with a CompAck owed" : "",
         (unsigned long long)(a->sent - w->last_w_cycle), (unsigned long long)(w->b_cycle - w->last_w_cycle));
  }

  // Find the most CompAcks owed at once
  std::vector<std::pair<Cycle, int>> events;
  for (const FabricProbe::CompAck& c : probe->compacks) {
    events.push_back({c.owed, 1});
    events.push_back({c.sent, -1});
  }
  std::sort(events.begin(), events.end());
  long owed = 0, most_owed = 0;
  for (const auto& e : events) {
    owed += e.second;
    most_owed = std::max(most_owed, owed);
  }

  printf("measure: compack_inherited_latency: latency write committed %llu cycles at most after its last W beat "
         "(target %llu), mean %.1f, %zu writes; %zu bulk Grants handed over with the CompAck owed (at least %zu "
         "required); %zu latency acquires reused a transaction ID that owed a CompAck at the last W beat; %ld "
         "CompAcks owed at most, %d write trackers\n",
         (unsigned long long)figure.worst, (unsigned long long)kLatencyTarget,
         figure.count ? figure.sum / double(figure.count) : 0.0, figure.count, handovers, least_handovers, reused,
         most_owed, trackers);
  fflush(stdout);
  if (early) fail("compack_inherited_latency: %zu acquire(s) left before the CompAck that their ID still owed", early);
  if (handovers < least_handovers)
    fail("compack_inherited_latency: only %zu bulk lines were taken over while their CompAck was owed, at least %zu "
         "are needed to reach the case",
         handovers, least_handovers);
  check_figure(figure, "compack_inherited_latency");
}

// DR-9: latency W beats behind a flood of fills from bulk partial writes

TB_TEST(dr9_latency_behind_fills, 2000000) {
  target_home(env);
  env.home.config.data_latency = {8, 24};
  env.reset(4);
  program_slots(env, {50});
  BulkLoad bulk;
  bulk.ids = bulk_ids();
  bulk.partial = 1.0;
  LatencyFigure f = latency_run(env, bulk, {50}, 32, 1, "dr9_latency_behind_fills");
  env.wait_axi_idle(200000);
  env.finish();
  check_figure(f, "dr9_latency_behind_fills");
}

// DR-10: bursts of five latency writes of one stream under bulk load

TB_TEST(dr10_latency_bursts, 2000000) {
  target_home(env);
  env.reset(4);
  program_slots(env, {51, 52});
  BulkLoad bulk;
  bulk.ids = bulk_ids();
  LatencyFigure f = latency_run(env, bulk, {51, 52}, 10, 5, "dr10_latency_bursts");
  env.wait_axi_idle(200000);
  env.finish();
  check_figure(f, "dr10_latency_bursts");
}

// DR-16: a latency write to a line that another stream's uncommitted write
// holds waits for that stream and a CPU store, and is outside the bound; a
// second latency stream meets the bound meanwhile

TB_TEST(dr16_latency_line_held, 1000000) {
  target_home(env);
  env.home.config.cpus = 2;
  env.reset(4);
  program_slots(env, {53, 54});
  const uint64_t kHeld = 400;

  for (int round = 0; round < 4 && !Log::failed; ++round) {
    uint64_t line_y = kHeldLine + 8 * round;
    uint64_t line_x = line_y + 1;
    uint64_t line_free = line_y + 2;

    // The bulk stream's older write to Y is held, so its write to X holds X uncommitted
    Cycle held_from = kNever;
    env.home.acquire_hook = [&, line_y](const RequestInfo& r, Decision& d) {
      if (r.line != line_y) return false;
      if (held_from == kNever) held_from = Log::cycle;
      d.latency = kHeld;
      return true;
    };
    Line before_x = env.ref.value(line_x);
    AxiWrite* bulk_y = env.axi.write_lines(5, line_y * 64, 1);
    AxiWrite* bulk_x = env.axi.write(5, line_x * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM);
    if (!env.run_until([&] { return env.home.bridge_holds(line_x); }, 2000, "the bulk write's grant of X")) break;

    // A CPU store takes X, then the latency write to X arrives behind the bulk write
    Mask store_mask = env.rng.next() | 0xffull;
    auto stored = std::make_shared<std::pair<bool, Line>>();
    CpuOp store;
    store.kind = CpuOp::STORE;
    store.line = line_x;
    store.mask = store_mask;
    store.on_done = [stored](const Line& v) {
      stored->first = true;
      stored->second = v;
    };
    env.home.cpu_op(0, store);
    if (!env.run_until([stored] { return stored->first; }, 2000, "the CPU store")) break;
    AxiWrite* held = env.axi.write(53, line_x * 64, 0, 6, BURST_INCR, kLatencyClass, STROBE_RANDOM);
    AxiWrite* free_write = env.axi.write_lines(54, line_free * 64, 1, kLatencyClass);

    if (!wait_b(env, free_write, 2000) || !wait_b(env, bulk_x, 2000) || !wait_b(env, held, 2000)) break;
    if (!wait_b(env, bulk_y, 2000)) break;
    uint64_t free_figure = free_write->b_cycle - free_write->last_w_cycle;
    uint64_t held_figure = held->b_cycle - held->last_w_cycle;
    printf("measure: dr16_latency_line_held round %d: write to the held line %llu cycles (no bound), write to a free "
           "line %llu cycles (target %llu)\n",
           round, (unsigned long long)held_figure, (unsigned long long)free_figure, (unsigned long long)kLatencyTarget);
    if (free_figure > kLatencyTarget)
      fail("round %d: the latency write to a free line took %llu cycles after its last W beat while another latency "
           "write waited, the target is %llu",
           round, (unsigned long long)free_figure, (unsigned long long)kLatencyTarget);
    if (held_from == kNever || held->b_cycle < held_from + kHeld)
      fail("round %d: the latency write to X was answered before the held bulk stream could commit", round);

    // X holds the store, then the bulk bytes, then the latency bytes
    const LineOpSpec& bx = bulk_x->spec.ops[0];
    const LineOpSpec& lx = held->spec.ops[0];
    Line want = merge(merge(merge(before_x, stored->second, store_mask), bx.data, bx.mask), lx.data, lx.mask);
    Line seen = cpu_load(env, 1, line_x);
    if (seen != want) fail("round %d: X afterwards is wrong:%s", round, diff_lines(seen, want).c_str());
    env.home.acquire_hook = nullptr;
  }
  env.home.acquire_hook = nullptr;
  env.finish();
}

// Tracker reservations: class 3 holds at most its reservation, and bulk
// classes leave the other classes' reservations free

TB_TEST(qos_reservations, 1500000) {
  env.axi.reads_built = true;
  for (int cls = 0; cls < CC_COUNT; ++cls) env.home.config.credits[cls] = 16;
  env.reset(4);
  auto probe = probe_fabric(env);
  const uint64_t kHold = 1500;
  env.home.acquire_hook = [&](const RequestInfo&, Decision& d) {
    d.latency = kHold;
    return true;
  };
  uint64_t next_line = kBulkLine + 0x8000;

  struct Phase {
    const char* name;
    uint32_t resv;
    bool read;
    int cls;
    int lines;
    size_t want;
  };
  const int wt = env.dut.num_wt();
  const int rt = env.dut.num_rt();
  const Phase phases[] = {
      {"writes of class 3, reset reservations", TCB_RESV_RESET, false, 3, 12, 4},
      {"writes of class 3, class 3 reserves 2", 0x02000000u, false, 3, 12, 2},
      {"writes of class 0, reset reservations", TCB_RESV_RESET, false, 0, 160, size_t(wt - 4)},
      {"writes of class 0, class 1 reserves 8", 0x04000800u, false, 0, 160, size_t(wt - 12)},
      {"reads of class 3, reset reservations", TCB_RESV_RESET, true, 3, 12, 4},
      {"reads of class 0, reset reservations", TCB_RESV_RESET, true, 0, 160, size_t(rt - 4)},
      {"reads of class 0, class 2 reserves 6", 0x04060000u, true, 0, 160, size_t(rt - 10)},
  };
  // +phase=N starts at phase N, to look past an earlier failing phase
  size_t first = size_t(args.get_int("phase", 0));
  for (size_t n = first; n < sizeof phases / sizeof phases[0]; ++n) {
    const Phase& p = phases[n];
    if (Log::failed) break;
    env.csr_write(p.read ? TCB_RESV_RD : TCB_RESV_WR, p.resv);
    uint64_t first = next_line;
    uint8_t user = uint8_t(p.cls << kUserClassShift);
    for (int k = 0; k < p.lines; k += 4) {
      int id = p.cls == 3 ? 48 + (k / 4) % 3 : (k / 4) % 20;
      int n = std::min(4, p.lines - k);
      if (p.read)
        env.axi.read_lines(id, next_line * 64, n, user);
      else
        env.axi.write_lines(id, next_line * 64, n, user);
      next_line += uint64_t(n);
    }
    uint64_t last = next_line;
    env.wait_axi_idle(kHold * 4 + 20000);
    env.run(200);
    auto mine = [first, last](const AcquireRecord& a) { return a.line >= first && a.line < last; };
    size_t peak = peak_outstanding(p.read ? probe->read_acquires : probe->acquires, mine);
    info("%s: %zu acquires outstanding at most, expected %zu", p.name, peak, p.want);
    if (peak != p.want) fail("%s: %zu trackers in use at most, expected %zu", p.name, peak, p.want);
    next_line += 64;
  }
  env.home.acquire_hook = nullptr;
  env.csr_write(TCB_RESV_WR, TCB_RESV_RESET);
  env.csr_write(TCB_RESV_RD, TCB_RESV_RESET);
  env.finish();
}

}  // namespace tb
