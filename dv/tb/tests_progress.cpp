// Top-level tests of the progress monitor and ordered mode
#include <algorithm>
#include <deque>
#include <memory>
#include <set>

#include "probes.h"

namespace tb {

namespace {

constexpr uint64_t kBusyLine = 0x74000000ull >> 6;
constexpr uint64_t kCornerLine = 0x75000000ull >> 6;

uint64_t read_ordered(Env& env) {
  uint64_t lo = env.csr_read(TCB_ORDERED_LO);
  uint64_t hi = env.csr_read(TCB_ORDERED_HI);
  return lo | (hi << 32);
}

// Lines committed per cycle in [from, to), counted at B
double b_rate(const std::vector<AxiWrite*>& writes, Cycle from, Cycle to) {
  uint64_t lines = 0;
  for (AxiWrite* w : writes)
    if (w->answered && w->b_cycle >= from && w->b_cycle < to) lines += w->spec.ops.size();
  return to > from ? double(lines) / double(to - from) : 0.0;
}

}  // namespace

// A busy stream loses lines to CPU stores until it enters ordered mode, while
// the device keeps writing; it leaves the mode at its mark and its throughput
// comes back

TB_TEST(progress_ordered_mode, 1500000) {
  HomeConfig& c = env.home.config;
  c.cpus = 3;
  c.grant_latency = {30, 30};
  c.data_latency = {30, 30};
  c.wback_latency = {5, 5};
  c.cpu_latency = {2, 4};
  c.retry_prob = 0.0;
  env.reset(4);
  env.set_window(8);
  auto probe = probe_fabric(env);
  const int id = 10;
  const int stream = env.ref.stream_of(id);
  const uint64_t bit_of_stream = 1ull << stream;
  const uint32_t threshold = env.csr_read(TCB_LOSS_THRESHOLD);
  expect(threshold == TCB_LOSS_THRESHOLD_RESET, "LOSS_THRESHOLD at its reset value");
  const uint32_t ordered_before = env.csr_read(TCB_CNT_ORDERED);

  // The device keeps six one-line writes of the stream waiting at the port
  std::vector<AxiWrite*> writes;
  std::set<uint64_t> stream_lines;
  uint64_t next_line = kBusyLine;
  auto top_up = [&] {
    size_t waiting = 0;
    for (auto it = writes.rbegin(); it != writes.rend() && !(*it)->aw_done; ++it) ++waiting;
    for (; waiting < 6; ++waiting) {
      stream_lines.insert(next_line);
      writes.push_back(env.axi.write_lines(id, (next_line++) * 64, 1));
    }
  };
  auto run_for = [&](uint64_t cycles) {
    Cycle end = Log::cycle + cycles;
    while (Log::cycle < end) {
      top_up();
      env.step();
    }
  };

  // Baseline throughput
  run_for(400);
  Cycle base_from = Log::cycle;
  run_for(2000);
  double baseline = b_rate(writes, base_from, Log::cycle);
  info("baseline: %.3f lines per cycle", baseline);
  expect_csr(env, TCB_ORDERED_LO, 0, "no stream in ordered mode before any loss");

  // Hold the acquire of the next write, so the younger ones hold lines uncommitted
  uint64_t held_line = next_line;
  Cycle held_from = kNever;
  const uint64_t kHeld = 800;
  env.home.acquire_hook = [&](const RequestInfo& r, Decision& d) {
    if (r.line != held_line) return false;
    if (held_from == kNever) held_from = Log::cycle;
    d.latency = kHeld;
    return true;
  };
  top_up();

  // CPUs store to lines the younger writes hold, until the stream is in ordered mode
  // A poll samples the bit between its start and its return, so the entry lies
  // after the start of the last poll that read zero
  Cycle entry_before = Log::cycle, entry_seen = kNever, contention_start = Log::cycle;
  uint64_t losses_before = env.home.stats.losses;
  std::set<uint64_t> storing;
  int next_cpu = 0;
  while (!Log::failed) {
    Cycle poll_start = Log::cycle;
    if (read_ordered(env) & bit_of_stream) {
      entry_seen = Log::cycle;
      break;
    }
    entry_before = poll_start;
    top_up();
    for (AxiWrite* w : writes) {
      uint64_t line = line_of(w->spec.addr);
      if (line <= held_line || w->answered || storing.count(line) || !env.home.bridge_holds(line)) continue;
      if (!env.home.cpu_idle(next_cpu)) continue;
      storing.insert(line);
      CpuOp store;
      store.kind = CpuOp::STORE;
      store.line = line;
      store.mask = 0xffull << (8 * (line % 8));
      store.on_done = [&storing, line](const Line&) { storing.erase(line); };
      env.home.cpu_op(next_cpu, store);
      next_cpu = (next_cpu + 1) % 3;
    }
    if ((held_from != kNever && Log::cycle > held_from + kHeld) || Log::cycle > contention_start + 10000) {
      fail("the stream did not enter ordered mode while its oldest write was held (%llu losses, threshold %u)",
           (unsigned long long)(env.home.stats.losses - losses_before), threshold);
      break;
    }
  }
  if (Log::failed) return;
  uint64_t losses = env.home.stats.losses - losses_before;
  info("ordered mode seen at cycle %llu after %llu losses (threshold %u)", (unsigned long long)entry_seen,
       (unsigned long long)losses, threshold);
  if (losses < threshold) fail("ordered mode after %llu losses, below LOSS_THRESHOLD %u", (unsigned long long)losses, threshold);
  expect_csr(env, TCB_CNT_ORDERED, ordered_before + 1, "CNT_ORDERED counts the entry");
  env.run_until([&] { return env.home.cpus_idle(); }, 5000, "the last CPU stores");

  // Poll until the stream leaves ordered mode while the device keeps writing
  Cycle exit_seen = kNever, last_set = entry_seen;
  while (!Log::failed) {
    Cycle poll_start = Log::cycle;
    if (!(read_ordered(env) & bit_of_stream)) {
      exit_seen = Log::cycle;
      break;
    }
    last_set = poll_start;
    top_up();
    if (Log::cycle - entry_seen > 20000) {
      fail("the stream is still in ordered mode 20000 cycles after it entered");
      break;
    }
  }
  if (Log::failed) return;
  info("ordered mode left at cycle %llu", (unsigned long long)exit_seen);

  // Only one acquire of the stream at a time while the mode was seen set
  std::vector<const AcquireRecord*> ordered;
  for (const AcquireRecord& a : probe->acquires)
    if (stream_lines.count(a.line) && a.sent >= entry_seen && a.sent < last_set) ordered.push_back(&a);
  for (size_t k = 1; k < ordered.size(); ++k)
    if (ordered[k - 1]->answered == kNever || ordered[k - 1]->answered > ordered[k]->sent)
      fail("in ordered mode, the acquire of line 0x%llx at cycle %llu was sent while line 0x%llx's acquire from "
           "cycle %llu was unanswered",
           (unsigned long long)ordered[k]->line, (unsigned long long)ordered[k]->sent,
           (unsigned long long)ordered[k - 1]->line, (unsigned long long)ordered[k - 1]->sent);
  info("%zu acquires of the stream while the mode was seen set, one at a time", ordered.size());

  // Exit at the mark: every write that had a tracker before the entry has its
  // grant, and the bit is clear within 16 cycles of the B of the last write
  // accepted before the entry was seen. B never precedes the commit.
  bool busy_at_exit = false;
  for (AxiWrite* w : writes)
    if (w->aw_done && w->aw_cycle > entry_seen && (!w->answered || w->b_cycle > exit_seen)) busy_at_exit = true;
  auto pre_entry_answered = [&] {
    for (AxiWrite* w : writes)
      if (w->aw_done && w->aw_cycle <= entry_seen && !w->answered) return false;
    return true;
  };
  while (!Log::failed && !pre_entry_answered()) {
    top_up();
    env.step();
  }
  Cycle last_pre_b = 0;
  for (AxiWrite* w : writes) {
    if (w->aw_done && w->aw_cycle <= entry_seen) last_pre_b = std::max(last_pre_b, w->b_cycle);
    if (w->last_w_cycle != kNever && w->last_w_cycle < entry_before) {
      Cycle granted = probe->granted(line_of(w->spec.addr));
      if (granted == kNever || granted >= exit_seen)
        fail("the stream left ordered mode at cycle %llu before line 0x%llx, allocated before the entry, was granted",
             (unsigned long long)exit_seen, (unsigned long long)line_of(w->spec.addr));
    }
  }
  if (last_set > last_pre_b + 16)
    fail("the stream was still in ordered mode at cycle %llu, more than 16 cycles after the last write accepted "
         "before the entry was answered (cycle %llu)",
         (unsigned long long)last_set, (unsigned long long)last_pre_b);
  expect(busy_at_exit, "the stream still had writes in flight when it left ordered mode");

  // Throughput afterwards, over as long as the baseline
  Cycle after_from = Log::cycle + 200;
  run_for(2200);
  double after = b_rate(writes, after_from, Log::cycle);
  size_t pipelined = 0;
  {
    std::vector<AcquireRecord> late;
    for (const AcquireRecord& a : probe->acquires)
      if (stream_lines.count(a.line) && a.sent >= after_from) late.push_back(a);
    for (size_t k = 0; k < late.size(); ++k) {
      size_t open = 0;
      for (size_t j = 0; j < late.size(); ++j) open += late[j].sent <= late[k].sent && late[j].answered > late[k].sent;
      pipelined = std::max(pipelined, open);
    }
  }
  printf("measure: progress_ordered_mode: %.3f lines per cycle before, %.3f after ordered mode (%.0f%%), %zu "
         "acquires in flight at most afterwards\n",
         baseline, after, baseline > 0 ? 100.0 * after / baseline : 0.0, pipelined);
  if (after < 0.9 * baseline)
    fail("throughput after ordered mode is %.3f lines per cycle, below 90%% of the %.3f before", after, baseline);
  if (pipelined < 2) fail("after ordered mode the stream still sends one acquire at a time");
  expect_csr(env, TCB_CNT_ORDERED, ordered_before + 1, "CNT_ORDERED counts one entry");
  env.home.acquire_hook = nullptr;
  env.wait_axi_idle(50000);
  env.finish();
}

// A snoop takes a younger uncommitted line while the oldest write awaits
// ownership, with LOSS_THRESHOLD 1 (ordered mode) and 255 (normal mode)

TB_TEST(progress_younger_loss, 600000) {
  env.home.config.cpus = 2;
  env.home.config.retry_prob = 0.0;
  env.reset(4);
  env.set_window(8);
  auto probe = probe_fabric(env);
  const int id = 40;
  const int stream = env.ref.stream_of(id);
  const uint64_t kHeld = 300;

  for (int round = 0; round < 8 && !Log::failed; ++round) {
    bool ordered_mode = round % 2 == 1;
    bool partial = (round / 2) % 2 == 1;
    env.csr_write(TCB_LOSS_THRESHOLD, ordered_mode ? 1 : 255);
    uint32_t entries = env.csr_read(TCB_CNT_ORDERED);
    uint64_t line_a = kCornerLine + 8 * round;
    uint64_t line_b = line_a + 1;
    uint64_t line_c = line_a + 2;
    info("round %d: %s, oldest write %s", round, ordered_mode ? "LOSS_THRESHOLD 1" : "LOSS_THRESHOLD 255",
         partial ? "partial (awaits data)" : "full (awaits Grant)");

    // W0 to A waits for ownership; W1 to B is granted at once
    Cycle held_from = kNever;
    env.home.acquire_hook = [&, line_a](const RequestInfo& r, Decision& d) {
      if (r.line == line_a) {
        if (held_from == kNever) held_from = Log::cycle;
        d.latency = kHeld;
      } else {
        d.latency = 4;
      }
      return true;
    };
    Line before_b = env.ref.value(line_b);
    AxiWrite* w0 = env.axi.write(id, line_a * 64, 0, 6, BURST_INCR, 0, partial ? STROBE_RANDOM : STROBE_FULL);
    AxiWrite* w1 = env.axi.write(id, line_b * 64, 0, 6, BURST_INCR, 0, STROBE_RANDOM);
    if (!env.run_until([&] { return env.home.bridge_holds(line_b); }, 2000, "W1's data")) break;
    env.run(10);

    // A CPU store takes B from the uncommitted W1
    const Mask store_mask = 0x00ff00ff00ff00ffull;
    Line after_store;
    if (!cpu_store(env, 0, line_b, store_mask, &after_store, 2000)) break;
    Cycle loss_cycle = Log::cycle;
    expect(equal_under(after_store, before_b, ~store_mask), "the store took B without W1's bytes");

    // A younger write of the stream, allocated after the loss
    env.run(4);
    AxiWrite* w2 = env.axi.write_lines(id, line_c * 64, 1);
    uint64_t seen_mode = read_ordered(env) & (1ull << stream);
    if (ordered_mode && !seen_mode) fail("round %d: the stream is not in ordered mode after a loss at threshold 1", round);
    if (!ordered_mode && seen_mode) fail("round %d: the stream entered ordered mode at threshold 255", round);

    if (!wait_b(env, w0, 4000) || !wait_b(env, w1, 4000) || !wait_b(env, w2, 4000)) break;
    Cycle a_granted = probe->granted(line_a);

    // Acquires of B: the first grant and one re-acquire after the loss
    std::vector<const AcquireRecord*> acq_b, acq_c;
    for (const AcquireRecord& a : probe->acquires) {
      if (a.line == line_b) acq_b.push_back(&a);
      if (a.line == line_c) acq_c.push_back(&a);
    }
    if (acq_b.size() != 2) {
      fail("round %d: %zu acquires of B, expected 2", round, acq_b.size());
      break;
    }
    if (ordered_mode) {
      // Only the write at the commit pointer acquires, so W1 waits for W0's ownership
      if (acq_b[1]->sent < a_granted)
        fail("round %d: in ordered mode W1 re-acquired B at cycle %llu, before W0 was granted A at %llu", round,
             (unsigned long long)acq_b[1]->sent, (unsigned long long)a_granted);
      if (acq_c.empty() || acq_c[0]->sent < acq_b[1]->answered)
        fail("round %d: in ordered mode W2 acquired C before W1 had B again", round);
      expect_csr(env, TCB_CNT_ORDERED, entries + 1, "CNT_ORDERED counts the entry");
    } else {
      info("round %d: W1 re-acquired B %lld cycles after the loss, W0 granted %lld cycles after it", round,
           (long long)(acq_b[1]->sent - loss_cycle), (long long)(a_granted - loss_cycle));
      expect_csr(env, TCB_CNT_ORDERED, entries, "CNT_ORDERED unchanged in normal mode");
    }

    // Mode left once W1, the last write allocated before the entry, has passed
    env.run(16);
    expect((read_ordered(env) & (1ull << stream)) == 0, "the stream is back in normal mode after its writes passed");

    // B holds the store, then W1's bytes; A holds W0
    const LineOpSpec& op1 = w1->spec.ops[0];
    Line want_b = merge(after_store, op1.data, op1.mask);
    Line seen_b = cpu_load(env, 1, line_b);
    if (seen_b != want_b) fail("round %d: B afterwards is wrong:%s", round, diff_lines(seen_b, want_b).c_str());
    env.home.acquire_hook = nullptr;
  }
  env.home.acquire_hook = nullptr;
  env.csr_write(TCB_LOSS_THRESHOLD, TCB_LOSS_THRESHOLD_RESET);
  env.finish();
}

}  // namespace tb
