// Fabric port rules at the pins
#include <algorithm>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <unordered_map>
#include <vector>

#include "atomics.h"
#include "probes.h"

namespace tb {

namespace {

constexpr uint64_t kFabricLine = 0x7E000000ull >> 6;
constexpr uint8_t kLatencyUser = uint8_t(TCB_CLASS_LATENCY << kUserClassShift);

bool wait_done(Env& env, AxiRead* r, uint64_t max_cycles) {
  return env.run_until([r] { return r->done; }, max_cycles, "a read");
}

uint8_t bulk_user(Rng& rng) { return uint8_t(rng.range(0, 2) << kUserClassShift); }

void chain_monitor(Env& env, std::function<void(const BridgeIn&, const BridgeOut&)> fn) {
  auto previous = env.monitor;
  env.monitor = [previous, fn](const BridgeIn& in, const BridgeOut& out) {
    if (previous) previous(in, out);
    fn(in, out);
  };
}

// Count acquire credits at the pins and check each acquire flit against CREDIT_RESERVE
struct ReserveWatch {
  uint32_t reserve = TCB_CREDIT_RESERVE_RESET;
  int free = 0;
  std::unordered_map<uint64_t, bool> latency_line;
  uint64_t bulk = 0, latency = 0, bulk_at_edge = 0, latency_in_reserve = 0, two_bulk = 0;
  Findings* findings = nullptr;

  void sample(const BridgeIn& in, const BridgeOut& out) {
    if (!in.rst_n) {
      free = 0;
      return;
    }
    int bulk_now = 0, latency_now = 0;
    const AcqFlit* flits[2] = {&out.wacq, &out.racq};
    for (const AcqFlit* a : flits) {
      if (!a->valid) continue;
      auto it = latency_line.find(a->addr);
      if (it == latency_line.end()) {
        findings->add("cycle %llu: acquire of line 0x%llx (txn %d), which no burst of the test wrote or read",
                      (unsigned long long)Log::cycle, (unsigned long long)a->addr, a->txn);
        continue;
      }
      (it->second ? latency_now : bulk_now) += 1;
    }

    // Each bulk flit takes a credit and must leave CREDIT_RESERVE of them free
    if (bulk_now && free - bulk_now < int(reserve) && findings->lines.size() < 20)
      findings->add("cycle %llu: %d bulk acquire(s) sent with %d acquire credits free and CREDIT_RESERVE %u%s",
                    (unsigned long long)Log::cycle, bulk_now, free, reserve,
                    bulk_now == 2 && free - 1 >= int(reserve) ? " (two in one cycle, the second one on a reserved credit)"
                                                              : "");
    bulk += uint64_t(bulk_now);
    latency += uint64_t(latency_now);
    bulk_at_edge += bulk_now && free - bulk_now == int(reserve);
    two_bulk += bulk_now == 2;
    latency_in_reserve += latency_now && free - bulk_now <= int(reserve);
    free += in.acq_credit - bulk_now - latency_now;
  }
};

void reserve_registers(Env& env, uint32_t reserve) {
  env.csr_write(TCB_CREDIT_RESERVE, reserve);
  // Let class 3 hold 16 trackers of each side, enough for every latency acquire of the sweep
  env.csr_write(TCB_RESV_WR, 16u << TCB_RESV_SHIFT(TCB_CLASS_LATENCY));
  env.csr_write(TCB_RESV_RD, 16u << TCB_RESV_SHIFT(TCB_CLASS_LATENCY));
}

}  // namespace

// Send a bulk acquire only while more than CREDIT_RESERVE acquire credits are free
//
// Each point of the sweep resets the bridge with C acquire credits and then
// withholds every credit return. Bulk writes and reads must then send exactly
// C - CREDIT_RESERVE acquires (none when C is at most the reserve), and
// latency-class writes and reads queued after them must use the reserved
// credits. Every acquire flit is also checked against the credit count at the
// pins, here and in a random phase with credits returned at random.

TB_TEST(acquire_credit_reserve, 3000000) {
  env.axi.reads_built = true;
  env.home.config.cpus = 2;
  env.home.config.retry_prob = 0.0;
  env.home.config.request_delay = {0, 0};
  Findings findings;
  auto watch = std::make_shared<ReserveWatch>();
  watch->findings = &findings;
  chain_monitor(env, [watch](const BridgeIn& in, const BridgeOut& out) { watch->sample(in, out); });
  uint64_t next_line = kFabricLine;
  int points = 0, gated_points = 0;

  const std::vector<std::pair<uint32_t, int>> sweep = {
      {0, 1}, {0, 5}, {1, 1}, {1, 2}, {1, 6}, {2, 1}, {2, 2}, {2, 3}, {2, 8},
      {3, 3}, {3, 4}, {4, 9}, {7, 7}, {7, 12}, {15, 14}, {15, 16}, {15, 24}, {15, 63}};
  for (const auto& point : sweep) {
    if (Log::failed) break;
    uint32_t reserve = point.first;
    int credits = point.second;
    env.home.config.credits[CC_ACQ] = credits;
    env.reset(4);
    watch->reserve = reserve;
    reserve_registers(env, reserve);
    env.run(40);
    env.home.stall_credits(CC_ACQ, kNever);
    if (watch->free != credits) {
      fail("CREDIT_RESERVE %u: the pins returned %d acquire credits, the home was set to %d", reserve, watch->free,
           credits);
      break;
    }

    // Queue bulk writes and reads on fresh lines
    int bulk_writes = std::max(credits - int(reserve), 0) / 2 + 3;
    int bulk_reads = std::max(credits - int(reserve), 0) - bulk_writes + 6;
    std::vector<AxiWrite*> writes;
    std::vector<AxiRead*> reads;
    uint64_t bulk_before = watch->bulk, latency_before = watch->latency;
    for (int k = 0; k < std::max(bulk_writes, 2); ++k) {
      watch->latency_line[next_line] = false;
      StrobeMode mode = env.rng.chance(0.5) ? STROBE_FULL : STROBE_RANDOM;
      writes.push_back(env.axi.write(int(env.rng.range(0, 15)), next_line++ * 64, 0, 6, BURST_INCR,
                                     bulk_user(env.rng), mode));
    }
    for (int k = 0; k < std::max(bulk_reads, 2); ++k) {
      watch->latency_line[next_line] = false;
      reads.push_back(env.axi.read(int(env.rng.range(16, 31)), next_line++ * 64, 0, 6, BURST_INCR,
                                   bulk_user(env.rng)));
    }
    env.run(400);
    uint64_t bulk_sent = watch->bulk - bulk_before;
    uint64_t want_bulk = uint64_t(std::max(credits - int(reserve), 0));
    info("CREDIT_RESERVE %u, %d credits: %zu bulk writes and %zu bulk reads queued, %llu bulk acquires sent, "
         "%d credits left",
         reserve, credits, writes.size(), reads.size(), (unsigned long long)bulk_sent, watch->free);
    if (bulk_sent != want_bulk)
      findings.add("CREDIT_RESERVE %u, %d credits withheld after the first: %llu bulk acquires sent, expected %llu",
                   reserve, credits, (unsigned long long)bulk_sent, (unsigned long long)want_bulk);

    // Queue latency-class writes and reads, which may take the reserved credits
    int free_now = watch->free;
    int latency_count = int(reserve) + 2;
    for (int k = 0; k < latency_count; ++k) {
      watch->latency_line[next_line] = true;
      if (k % 2 == 0)
        writes.push_back(env.axi.write_lines(48 + k % 4, next_line++ * 64, 1, kLatencyUser));
      else
        reads.push_back(env.axi.read_lines(52 + k % 4, next_line++ * 64, 1, kLatencyUser));
    }
    env.run(400);
    uint64_t latency_sent = watch->latency - latency_before;
    uint64_t want_latency = uint64_t(std::min(free_now, latency_count));
    info("CREDIT_RESERVE %u, %d credits: %d latency bursts queued with %d credits free, %llu latency acquires sent",
         reserve, credits, latency_count, free_now, (unsigned long long)latency_sent);
    if (latency_sent != want_latency)
      findings.add("CREDIT_RESERVE %u, %d credits: %llu latency acquires sent on %d free credits, expected %llu",
                   reserve, credits, (unsigned long long)latency_sent, free_now, (unsigned long long)want_latency);
    if (watch->bulk - bulk_before != bulk_sent)
      findings.add("CREDIT_RESERVE %u, %d credits: a bulk acquire left after the latency bursts were queued",
                   reserve, credits);
    ++points;
    gated_points += bulk_sent == want_bulk && int(reserve) > 0;

    // Return the credits and let everything finish. With C at most the reserve the bulk
    // acquires could never leave, so the reserve is cleared first.
    env.csr_write(TCB_CREDIT_RESERVE, 0);
    watch->reserve = 0;
    env.home.stall_credits(CC_ACQ, 0);
    if (!env.wait_axi_idle(40000)) break;
    for (AxiWrite* w : writes)
      if (w->bresp != RESP_OKAY) findings.add("CREDIT_RESERVE %u: a write answered SLVERR", reserve);
    for (AxiRead* r : reads)
      if (r->failed()) findings.add("CREDIT_RESERVE %u: a read answered SLVERR", reserve);
  }

  // Return credits at random with every class mixed
  if (!Log::failed) {
    HomeConfig& c = env.home.config;
    c.credits[CC_ACQ] = int(env.rng.range(3, 12));
    c.credit_latency = {1, 12};
    c.stall_prob = 0.02;
    c.stall_length = {4, 40};
    c.grant_latency = {4, 30};
    c.data_latency = {6, 40};
    env.reset(4);
    uint32_t reserve = uint32_t(env.rng.range(1, std::min(c.credits[CC_ACQ] - 1, 6)));
    watch->reserve = reserve;
    reserve_registers(env, reserve);
    info("random phase: %d acquire credits, CREDIT_RESERVE %u", c.credits[CC_ACQ], reserve);
    std::vector<AxiWrite*> writes;
    std::vector<AxiRead*> reads;
    int bursts = int(args.get_int("bursts", 1500));
    for (int b = 0; b < bursts && !Log::failed; ++b) {
      bool latency = env.rng.chance(0.25);
      uint8_t user = latency ? kLatencyUser : bulk_user(env.rng);
      int id = latency ? int(env.rng.range(48, 51)) : int(env.rng.range(0, 31));
      int lines = int(env.rng.range(1, 3));
      for (int l = 0; l < lines; ++l) watch->latency_line[next_line + uint64_t(l)] = latency;
      if (env.rng.chance(0.6))
        writes.push_back(env.axi.write_lines(id, next_line * 64, lines, user));
      else
        reads.push_back(env.axi.read_lines(id, next_line * 64, lines, user));
      next_line += uint64_t(lines);
      if (b % 8 == 7) env.run(env.rng.range(0, 30));
      if (b % 300 == 299)
        info("random phase: %d bursts queued, %llu bulk acquires (%llu on the last free credit above the reserve), "
             "%llu latency acquires (%llu on a reserved credit)",
             b + 1, (unsigned long long)watch->bulk, (unsigned long long)watch->bulk_at_edge,
             (unsigned long long)watch->latency, (unsigned long long)watch->latency_in_reserve);
    }
    env.wait_axi_idle(400000);
    for (AxiWrite* w : writes)
      if (w->bresp != RESP_OKAY) findings.add("random phase: a write answered SLVERR");
    for (AxiRead* r : reads)
      if (r->failed()) findings.add("random phase: a read answered SLVERR");
  }
  env.finish();
  printf("measure: acquire_credit_reserve: %d sweep points (%d with a reserve that held bulk acquires back), %llu "
         "bulk acquires, %llu of them leaving exactly CREDIT_RESERVE credits, %llu cycles with two bulk acquires, "
         "%llu latency acquires on a reserved credit\n",
         points, gated_points, (unsigned long long)watch->bulk, (unsigned long long)watch->bulk_at_edge,
         (unsigned long long)watch->two_bulk, (unsigned long long)watch->latency_in_reserve);
  findings.report("acquire_credit_reserve");
  if (!Log::failed && (points < int(sweep.size()) || watch->bulk_at_edge < 20 || watch->latency_in_reserve < 20))
    fail("the case was not reached: %d of %zu sweep points, %llu bulk acquires at the reserve edge, %llu latency "
         "acquires on a reserved credit (20 of each needed)",
         points, sweep.size(), (unsigned long long)watch->bulk_at_edge,
         (unsigned long long)watch->latency_in_reserve);
}

namespace {

// Follow Retries and their resends per transaction ID
struct RetryWatch {
  uint32_t backoff = TCB_BACKOFF_RESET;
  int acq_op[256];
  uint64_t acq_line[256];
  Cycle retry_at[256];
  int retry_op[256];
  uint64_t retry_line[256];
  Cycle last_resend[2] = {0, 0};
  bool resent_once[2] = {false, false};
  Cycle last_retry_side[2] = {kNever, kNever};
  uint64_t retries = 0, resends = 0, close_retries = 0, spaced_two = 0;
  uint64_t least_gap = kNever;
  std::set<uint64_t> timed_out_lines;
  Findings* findings = nullptr;

  RetryWatch() { clear(); }
  void clear() {
    for (int t = 0; t < 256; ++t) {
      acq_op[t] = -1;
      acq_line[t] = 0;
      retry_at[t] = kNever;
      retry_op[t] = -1;
      retry_line[t] = 0;
    }
    resent_once[0] = resent_once[1] = false;
    last_retry_side[0] = last_retry_side[1] = kNever;
  }

  void sample(const BridgeIn& in, const BridgeOut& out) {
    if (!in.rst_n) {
      clear();
      return;
    }
    const AcqFlit* flits[2] = {&out.wacq, &out.racq};
    for (int side = 0; side < 2; ++side) {
      const AcqFlit& a = *flits[side];
      if (!a.valid) continue;
      int txn = a.txn;
      if (retry_at[txn] != kNever) {
        uint64_t gap = Log::cycle - retry_at[txn];
        uint64_t least = std::max<uint64_t>(backoff, 1) + 5;
        least_gap = std::min(least_gap, gap);
        ++resends;
        if (gap < least)
          findings->add("cycle %llu: txn %d resent %llu cycles after its Retry, BACKOFF %u allows %llu at the earliest",
                        (unsigned long long)Log::cycle, txn, (unsigned long long)gap, backoff,
                        (unsigned long long)least);
        if (a.op != retry_op[txn] || a.addr != retry_line[txn])
          findings->add("cycle %llu: txn %d was retried as %s of line 0x%llx and sent %s of line 0x%llx next",
                        (unsigned long long)Log::cycle, txn, acq_name(retry_op[txn]),
                        (unsigned long long)retry_line[txn], acq_name(a.op), (unsigned long long)a.addr);
        if (resent_once[side] && Log::cycle - last_resend[side] < 2)
          findings->add("cycle %llu: %s-side resend %llu cycle(s) after the previous one, at most one every 2 cycles",
                        (unsigned long long)Log::cycle, side ? "read" : "write",
                        (unsigned long long)(Log::cycle - last_resend[side]));
        spaced_two += resent_once[side] && Log::cycle - last_resend[side] == 2;
        resent_once[side] = true;
        last_resend[side] = Log::cycle;
        retry_at[txn] = kNever;
      }
      acq_op[txn] = a.op;
      acq_line[txn] = a.addr;
    }
    for (int k = 0; k < 2; ++k) {
      if (!in.rsp_valid[k]) continue;
      int txn = in.rsp_txn[k];
      // A Retry after the timeout is not resent, which the late rounds check on their own
      if (in.rsp_op[k] == RSP_RETRY && acq_op[txn] >= 0 && !timed_out_lines.count(acq_line[txn])) {
        int side = txn >= kReadTxnBase;
        close_retries += last_retry_side[side] != kNever && Log::cycle - last_retry_side[side] <= 1;
        last_retry_side[side] = Log::cycle;
        retry_at[txn] = Log::cycle;
        retry_op[txn] = acq_op[txn];
        retry_line[txn] = acq_line[txn];
        ++retries;
      }
      if (in.rsp_op[k] != RSP_WB_ACK && in.rsp_op[k] != RSP_NS_COMP) acq_op[txn] = -1;
    }
    if (in.dat_valid) acq_op[in.dat_txn] = -1;
  }
};

}  // namespace

// Resend a retried acquire no earlier than max(BACKOFF, 1) + 5 cycles after its Retry
//
// BACKOFF is swept from 0 to 255. In each step writes and reads on fresh lines
// are answered Retry one to three times, 3 cycles after each flit, so that the
// Retries of one side arrive in adjacent cycles and their resends compete.
// Every resend must carry the opcode and line of its Retry, and resends of one
// side must be at least 2 cycles apart. The last rounds withhold the answer of
// an acquire past a TIMEOUT of 64 and then send Retry, which must be taken as
// Error, so the acquire is never resent.

TB_TEST(retry_backoff, 2000000) {
  env.axi.reads_built = true;
  env.home.config.cpus = 2;
  env.home.config.retry_prob = 0.0;
  env.home.config.request_delay = {0, 0};
  env.reset(4);
  Findings findings;
  auto watch = std::make_shared<RetryWatch>();
  watch->findings = &findings;
  chain_monitor(env, [watch](const BridgeIn& in, const BridgeOut& out) { watch->sample(in, out); });
  auto probe = probe_fabric(env);
  uint64_t next_line = kFabricLine;
  std::unordered_map<uint64_t, int> retries_left;
  env.home.acquire_hook = [&retries_left](const RequestInfo& r, Decision& d) {
    auto it = retries_left.find(r.line);
    if (it == retries_left.end() || it->second == 0) return false;
    --it->second;
    d.answer = Answer::RETRY;
    d.latency = 3;
    return true;
  };

  // Sweep BACKOFF
  const std::vector<uint32_t> backoffs = {0, 1, 2, 3, 4, 5, 6, 9, 16, 40, 255};
  int steps_resent = 0;
  int rounds = int(args.get_int("rounds", 3));
  for (uint32_t backoff : backoffs) {
    if (Log::failed) break;
    env.set_backoff(backoff);
    watch->backoff = backoff;
    env.run(4);
    watch->least_gap = kNever;
    uint64_t resends_before = watch->resends;
    std::vector<AxiWrite*> writes;
    std::vector<AxiRead*> reads;
    for (int round = 0; round < rounds; ++round) {
      for (int k = 0; k < 10; ++k) {
        retries_left[next_line] = int(env.rng.range(1, 3));
        StrobeMode mode = env.rng.chance(0.5) ? STROBE_FULL : STROBE_RANDOM;
        writes.push_back(env.axi.write(k, next_line++ * 64, 0, 6, BURST_INCR, 0, mode));
      }
      for (int k = 0; k < 8; ++k) {
        retries_left[next_line] = int(env.rng.range(1, 3));
        reads.push_back(env.axi.read(16 + k, next_line++ * 64, 0, 6, BURST_INCR, k < 2 ? USER_NOSNOOP : 0));
      }
      env.run(env.rng.range(0, 20));
    }
    if (!env.wait_axi_idle(60000)) break;
    for (AxiWrite* w : writes)
      if (w->bresp != RESP_OKAY) findings.add("BACKOFF %u: a retried write answered SLVERR", backoff);
    for (AxiRead* r : reads)
      if (r->failed()) findings.add("BACKOFF %u: a retried read answered SLVERR", backoff);
    uint64_t resends = watch->resends - resends_before;
    steps_resent += resends >= uint64_t(rounds) * 18;
    info("BACKOFF %u: %llu resends, the earliest %llu cycles after its Retry (%u allowed), %llu Retry pairs of one "
         "side within a cycle so far",
         backoff, (unsigned long long)resends, (unsigned long long)watch->least_gap,
         std::max<uint32_t>(backoff, 1) + 5, (unsigned long long)watch->close_retries);
  }

  // Send Retry after the timeout
  env.ref.faults_expected = true;
  env.set_backoff(1);
  watch->backoff = 1;
  env.set_timeout(64);
  int late_cases = 0;
  for (int round = 0; round < 6 && !Log::failed; ++round) {
    bool read = round % 2 == 1;
    uint64_t line = next_line++;
    bool decided = false;
    watch->timed_out_lines.insert(line);
    env.home.acquire_hook = [line, &decided](const RequestInfo& r, Decision& d) {
      if (r.line != line || decided) return false;
      decided = true;
      d.answer = Answer::LATE;
      d.late_delay = 400;
      d.late_answer = Answer::RETRY;
      return true;
    };
    int id = 40 + round;
    AxiWrite* w = nullptr;
    AxiRead* r = nullptr;
    if (read)
      r = env.axi.read_lines(id, line * 64, 1);
    else
      w = env.axi.write(id, line * 64, 0, 6, BURST_INCR, 0, round % 4 == 0 ? STROBE_FULL : STROBE_RANDOM);
    if (read ? !wait_done(env, r, 4000) : !wait_b(env, w, 4000)) break;
    if (read ? !r->failed() : w->bresp != RESP_SLVERR)
      findings.add("round %d: the timed-out %s was not answered SLVERR", round, read ? "read" : "write");

    // Find the late Retry, then look for a resend
    auto& records = read ? probe->read_acquires : probe->acquires;
    auto answered = [&] {
      for (const AcquireRecord& a : records)
        if (a.line == line && a.answered != kNever) return true;
      return false;
    };
    if (!env.run_until(answered, 2000, "the late Retry")) break;
    Cycle retry_cycle = kNever;
    for (const AcquireRecord& a : records)
      if (a.line == line) {
        retry_cycle = a.answered;
        if (a.answer != RSP_RETRY) findings.add("round %d: the late answer was %d, not Retry", round, a.answer);
      }
    env.run(600);
    size_t sent = std::count_if(records.begin(), records.end(), [line](const AcquireRecord& a) { return a.line == line; });
    info("round %d: %s timed out, Retry at cycle %llu, %zu acquire(s) of its line in all", round,
         read ? "ReadShared" : "write acquire", (unsigned long long)retry_cycle, sent);
    if (sent != 1)
      findings.add("round %d: a Retry after the timeout led to %zu resend(s) of the %s", round, sent - 1,
                   read ? "ReadShared" : "write acquire");
    late_cases += sent >= 1 && retry_cycle != kNever;
    if (!read) env.clear_stream_errors(1ull << env.ref.stream_of(id));
    env.csr_write(TCB_ERR_TYPE, TCB_ERR_VALID);
  }
  env.home.acquire_hook = nullptr;
  env.set_timeout(TCB_TIMEOUT_RESET);
  env.finish();
  printf("measure: retry_backoff: %llu Retries, %llu resends, %llu same-side Retry pairs within one cycle, %llu "
         "resends exactly 2 cycles after the previous one of their side, %d late Retries\n",
         (unsigned long long)watch->retries, (unsigned long long)watch->resends,
         (unsigned long long)watch->close_retries, (unsigned long long)watch->spaced_two, late_cases);
  findings.report("retry_backoff");
  if (!Log::failed && (steps_resent < int(backoffs.size()) || watch->close_retries < 30 || late_cases < 6))
    fail("the case was not reached: %d of %zu BACKOFF steps resent every retried acquire, %llu close Retry pairs "
         "(30 needed), %d of 6 late Retries",
         steps_resent, backoffs.size(), (unsigned long long)watch->close_retries, late_cases);
}

namespace {

// Follow the Grants and data flits that are owed a CompAck
struct CompAckWatch {
  struct Owed {
    Cycle at = 0;
    uint64_t line = 0;
  };
  int acq_op[256];
  uint64_t acq_line[256];
  std::deque<Owed> owed[256];
  Cycle last_ack[256];
  uint64_t ack_wait[256];
  std::unordered_map<uint64_t, std::vector<Cycle>> acks_of_line, evicts_of_line;
  uint64_t acks[2] = {0, 0}, grants = 0, ok_data = 0, rns_data = 0, error_data = 0, error_rsp = 0;
  uint64_t held_release = 0, held_acquire = 0, most_owed = 0;
  Findings* findings = nullptr;

  CompAckWatch() { clear(); }
  void clear() {
    for (int t = 0; t < 256; ++t) {
      acq_op[t] = -1;
      acq_line[t] = 0;
      owed[t].clear();
      last_ack[t] = kNever;
      ack_wait[t] = 0;
    }
  }
  void note(const char* fmt, int txn, int op) {
    if (findings->lines.size() < 30) findings->add(fmt, (unsigned long long)Log::cycle, txn, op);
  }
  // Check that a request flit on txn leaves after the cycle of its CompAck
  void request(int txn, int op, bool release) {
    if (!owed[txn].empty())
      note(release ? "cycle %llu: release on txn %d (op %d) while its CompAck is still owed"
                   : "cycle %llu: acquire on txn %d (op %d) while its CompAck is still owed",
           txn, op);
    else if (last_ack[txn] == Log::cycle)
      note(release ? "cycle %llu: release on txn %d (op %d) in the cycle of its CompAck"
                   : "cycle %llu: acquire on txn %d (op %d) in the cycle of its CompAck",
           txn, op);
    else if (last_ack[txn] != kNever && Log::cycle - last_ack[txn] <= 3 && ack_wait[txn] >= 8)
      (release ? held_release : held_acquire) += 1;
  }

  void sample(const BridgeIn& in, const BridgeOut& out) {
    if (!in.rst_n) {
      clear();
      return;
    }
    for (int k = 0; k < 2; ++k) {
      if (!out.ack_valid[k]) continue;
      int txn = out.ack_txn[k];
      ++acks[k];
      if ((txn >= kReadTxnBase) != (k == 1)) note("cycle %llu: CompAck for txn %d on ack%d", txn, k);
      if (owed[txn].empty()) {
        note("cycle %llu: CompAck for txn %d on ack%d with no Grant or OK coherent data to acknowledge", txn, k);
        continue;
      }
      Owed o = owed[txn].front();
      owed[txn].pop_front();
      uint64_t gap = Log::cycle - o.at;
      if (gap < 3)
        note("cycle %llu: CompAck for txn %d left %d cycle(s) after its Grant or data, 3 or more expected", txn,
             int(gap));
      last_ack[txn] = Log::cycle;
      ack_wait[txn] = gap < 3 ? 0 : gap - 3;
      acks_of_line[o.line].push_back(Log::cycle);
    }
    const RelFlit* rels[2] = {&out.wrel, &out.rrel};
    for (const RelFlit* r : rels) {
      if (!r->valid) continue;
      request(r->txn, r->op, true);
      if (r->op == REL_CLEAN_EVICT) evicts_of_line[r->addr].push_back(Log::cycle);
    }
    const AcqFlit* acqs[2] = {&out.wacq, &out.racq};
    for (const AcqFlit* a : acqs) {
      if (!a->valid) continue;
      request(a->txn, a->op, false);
      acq_op[a->txn] = a->op;
      acq_line[a->txn] = a->addr;
    }

    uint64_t outstanding = 0;
    for (int k = 0; k < 2; ++k) {
      if (!in.rsp_valid[k]) continue;
      int txn = in.rsp_txn[k];
      int op = in.rsp_op[k];
      if (op == RSP_WB_ACK || op == RSP_NS_COMP || acq_op[txn] < 0) continue;
      if (op == RSP_GRANT) {
        ++grants;
        owed[txn].push_back({Log::cycle, acq_line[txn]});
      }
      error_rsp += op == RSP_ERROR;
      acq_op[txn] = -1;
    }
    if (in.dat_valid) {
      int txn = in.dat_txn;
      if (acq_op[txn] < 0) {
        note("cycle %llu: data flit for txn %d (status %d), which has no acquire outstanding", txn, in.dat_status);
      } else if (in.dat_status) {
        ++error_data;
      } else if (acq_op[txn] == ACQ_READ_NO_SNOOP) {
        ++rns_data;
      } else {
        ++ok_data;
        owed[txn].push_back({Log::cycle, acq_line[txn]});
      }
      acq_op[txn] = -1;
    }
    for (int t = 0; t < 256; ++t) outstanding += owed[t].size();
    most_owed = std::max(most_owed, outstanding);
  }
  size_t owed_now() const {
    size_t n = 0;
    for (int t = 0; t < 256; ++t) n += owed[t].size();
    return n;
  }
};

}  // namespace

// Send CompAck for every Grant and OK coherent data, 3 or more cycles after it and before the ID's next flit
//
// Random writes, reads and no-snoop reads with CPU traffic, Retry, Error and
// error data run while the home gives the bridge one or two CompAck credits
// and returns each 20 to 200 cycles after its CompAck, so that releases and
// acquires of a transaction wait for its CompAck. WINDOW is 0. Every CompAck
// must match a Grant, or OK data of ReadShared or ReadUnique, on ack0 for a
// write-side ID and ack1 for a read-side one. The last rounds answer
// ClaimUnique, ReadUnique, ReadShared and ReadNoSnoop after a TIMEOUT of 200,
// and ReadUnique and ReadShared with late error data. Only the late Grant and
// the late OK data of ReadUnique and ReadShared may get a CompAck, each
// followed by a CleanEvict.

TB_TEST(compack_rules, 4000000) {
  env.axi.reads_built = true;
  HomeConfig& c = env.home.config;
  c.cpus = 2;
  c.retry_prob = 0.03;
  c.error_prob = 0.01;
  c.error_data_prob = 0.01;
  c.grant_latency = {2, 40};
  c.data_latency = {4, 50};
  c.ack_delay = {0, 2};
  c.credits[CC_ACK] = 1 + int(env.rng.range(0, 1));
  c.ack_credit_latency = {20, 200};
  env.reset(4);
  env.ref.faults_expected = true;
  env.set_window(0);
  Findings findings;
  auto watch = std::make_shared<CompAckWatch>();
  watch->findings = &findings;
  chain_monitor(env, [watch](const BridgeIn& in, const BridgeOut& out) { watch->sample(in, out); });
  info("%d CompAck credit(s), returned 20 to 200 cycles after each CompAck", c.credits[CC_ACK]);

  // Run random traffic in segments, clearing the stream errors between them
  Traffic t;
  t.ids = {0, 1, 2, 3, 4, 5, 6, 7, 64, 65, 130};
  t.region_line = kFabricLine;
  t.region_lines = 256;
  t.ns_line = kFabricLine + 0x400;
  t.ns_lines = 16;
  t.max_lines = 6;
  for (int l = 0; l < 64; ++l) c.cpu_lines.push_back(t.region_line + uint64_t(l) * 4);
  c.cpu_op_prob = 0.02;
  // Keep non-snooped reads on the lines of the non-snooped writes, which the CPU agents leave alone
  Traffic reads = t;
  reads.ids = {20, 21, 22, 23, 24, 25, 26, 27};
  reads.nosnoop = 0.3;
  int segments = int(args.get_int("segments", 4));
  for (int seg = 0; seg < segments && !Log::failed; ++seg) {
    for (int b = 0; b < 150; ++b) {
      if (env.rng.chance(0.6)) {
        random_write(env, t);
      } else {
        random_read(env, reads);
      }
      if (b % 10 == 9) env.run(env.rng.range(0, 40));
    }
    if (!env.wait_axi_idle(400000)) break;
    env.clear_stream_errors(~0ull);
    info("segment %d: %llu CompAcks on ack0, %llu on ack1, %llu Grants, %llu OK data, %llu ReadNoSnoop data, %llu "
         "error data, %llu Error; %llu releases and %llu acquires right after a held CompAck, up to %llu owed at once",
         seg, (unsigned long long)watch->acks[0], (unsigned long long)watch->acks[1],
         (unsigned long long)watch->grants, (unsigned long long)watch->ok_data, (unsigned long long)watch->rns_data,
         (unsigned long long)watch->error_data, (unsigned long long)watch->error_rsp,
         (unsigned long long)watch->held_release, (unsigned long long)watch->held_acquire,
         (unsigned long long)watch->most_owed);
  }
  c.cpu_op_prob = 0.0;
  c.retry_prob = 0.0;
  c.error_prob = 0.0;
  c.error_data_prob = 0.0;

  // Fill the write trackers with lines held in their window, free trackers
  // that handed their line to a younger write before their CompAck, and then
  // allocate new writes, which can only get trackers that still owe a CompAck
  env.run_until([&] { return env.home.cpus_idle(); }, 50000, "the CPU agents");
  c.ack_credit_latency = {300, 400};
  env.set_window(2000);
  uint64_t fill_line = kFabricLine + 0x600;
  for (int fill = 0; fill < 2 && !Log::failed; ++fill) {
    uint64_t held_before = watch->held_acquire;
    for (int k = 0; k < 96; ++k) env.axi.write_lines(k % 8, fill_line++ * 64, 1);
    for (int k = 0; k < 24; ++k) {
      env.axi.write_lines(8 + k % 8, fill_line * 64, 1);
      env.axi.write_lines(8 + k % 8, fill_line++ * 64, 1);
    }
    for (int k = 0; k < 48; ++k) env.axi.write_lines(16 + k % 8, fill_line++ * 64, 1);
    env.set_window(0);
    if (!env.wait_axi_idle(400000)) break;
    env.set_window(2000);
    info("tracker fill %d: %llu acquires right after a held CompAck of their ID", fill,
         (unsigned long long)(watch->held_acquire - held_before));
  }
  c.ack_credit_latency = {20, 200};
  env.set_window(0);

  // Answer late after a timeout
  struct Late {
    const char* what;
    bool read;
    bool partial;
    bool nosnoop;
    Answer answer;
    size_t acks;
  };
  const Late kinds[] = {
      {"late Grant of ClaimUnique", false, false, false, Answer::NORMAL, 1},
      {"late OK data of ReadUnique", false, true, false, Answer::NORMAL, 1},
      {"late OK data of ReadShared", true, false, false, Answer::NORMAL, 1},
      {"late data of ReadNoSnoop", true, false, true, Answer::NORMAL, 0},
      {"late error data of ReadUnique", false, true, false, Answer::ERROR_DATA, 0},
      {"late error data of ReadShared", true, false, false, Answer::ERROR_DATA, 0},
  };
  const uint32_t kTimeout = 200;
  env.run_until([&] { return env.home.cpus_idle() && env.home.quiet(); }, 100000, "the CompAcks owed by the fill");
  env.set_timeout(kTimeout);
  int late_reached = 0;
  uint64_t late_line = kFabricLine + 0x800;
  for (int round = 0; round < 2 && !Log::failed; ++round) {
    for (const Late& k : kinds) {
      if (Log::failed) break;
      uint64_t line = late_line++;
      bool decided = false;
      env.home.acquire_hook = [line, &decided, &k](const RequestInfo& r, Decision& d) {
        if (r.line != line || decided) return false;
        decided = true;
        d.answer = Answer::LATE;
        d.late_delay = 3 * kTimeout + 150;
        d.late_answer = k.answer;
        return true;
      };
      int id = 90 + round;
      AxiWrite* w = nullptr;
      AxiRead* r = nullptr;
      if (k.read)
        r = env.axi.read_lines(id, line * 64, 1, k.nosnoop ? USER_NOSNOOP : 0);
      else
        w = env.axi.write(id, line * 64, 0, 6, BURST_INCR, 0, k.partial ? STROBE_SPARSE : STROBE_FULL);
      if (k.read ? !wait_done(env, r, 4000) : !wait_b(env, w, 4000)) break;
      if (k.read ? !r->failed() : w->bresp != RESP_SLVERR)
        findings.add("%s: the timed-out request was not answered SLVERR", k.what);
      if (!env.run_until([&] { return decided && env.home.quiet(); }, 6000, "the late answer")) break;
      env.run(50);
      const std::vector<Cycle>& acks = watch->acks_of_line[line];
      const std::vector<Cycle>& evicts = watch->evicts_of_line[line];
      info("round %d: %s: %zu CompAck(s), %zu CleanEvict(s)", round, k.what, acks.size(), evicts.size());
      if (acks.size() != k.acks)
        findings.add("round %d: %s: %zu CompAck(s), expected %zu", round, k.what, acks.size(), k.acks);
      if (k.acks && acks.size() == 1) {
        if (evicts.size() != 1 || evicts[0] <= acks[0])
          findings.add("round %d: %s: %zu CleanEvict(s), the first at cycle %llu, expected one after the CompAck at "
                       "cycle %llu",
                       round, k.what, evicts.size(), (unsigned long long)(evicts.empty() ? 0 : evicts[0]),
                       (unsigned long long)acks[0]);
        else
          ++late_reached;
      } else if (!k.acks && acks.empty()) {
        ++late_reached;
      }
      if (!k.read) env.clear_stream_errors(1ull << env.ref.stream_of(id));
    }
  }
  env.home.acquire_hook = nullptr;
  env.set_timeout(TCB_TIMEOUT_RESET);
  env.finish();
  if (watch->owed_now())
    findings.add("%zu Grants or data flits never got their CompAck", watch->owed_now());
  printf("measure: compack_rules: %llu CompAcks on ack0 and %llu on ack1, %llu Grants, %llu OK data, %llu "
         "ReadNoSnoop data, %llu error data, %llu Error; %llu releases and %llu acquires within 3 cycles of a CompAck "
         "held 8 or more cycles, up to %llu owed at once; %d of 12 late cases\n",
         (unsigned long long)watch->acks[0], (unsigned long long)watch->acks[1], (unsigned long long)watch->grants,
         (unsigned long long)watch->ok_data, (unsigned long long)watch->rns_data,
         (unsigned long long)watch->error_data, (unsigned long long)watch->error_rsp,
         (unsigned long long)watch->held_release, (unsigned long long)watch->held_acquire,
         (unsigned long long)watch->most_owed, late_reached);
  findings.report("compack_rules");
  if (!Log::failed && (watch->acks[0] < 200 || watch->acks[1] < 100 || watch->rns_data < 20 ||
                       watch->error_data < 3 || watch->error_rsp < 3 || watch->held_release < 5 ||
                       watch->held_acquire < 1 || late_reached < 12))
    fail("the case was not reached: needs 200 CompAcks on ack0, 100 on ack1, 20 ReadNoSnoop data, 3 error data, 3 "
         "Error, 5 releases and 1 acquire right after a held CompAck, and all 12 late cases");
}

namespace {

// Check each snoop answer against the cycle of its snoop
struct SnoopWatch {
  struct Pending {
    int id = 0;
    uint64_t line = 0;
    Cycle at = 0;
    bool missed = false;
  };
  std::deque<Pending> pending;
  std::unordered_map<uint64_t, int> atomic_lines;
  Cycle last_snoop = kNever;
  bool stalled[CC_COUNT] = {};
  uint64_t total = 0, data = 0, inv = 0, back_to_back = 0, bready_low = 0, atomic_data = 0, atomic_inv = 0;
  uint64_t in_stall[CC_COUNT] = {};
  Findings* findings = nullptr;
  std::unordered_map<int, bool> atomic_snoop;

  void sample(const BridgeIn& in, const BridgeOut& out) {
    if (!in.rst_n) {
      pending.clear();
      return;
    }
    bool room = findings->lines.size() < 30;
    if (out.snprsp_valid) {
      if (pending.empty()) {
        if (room)
          findings->add("cycle %llu: snoop response for id %d with no snoop outstanding", (unsigned long long)Log::cycle,
                        out.snprsp_id);
      } else {
        Pending p = pending.front();
        pending.pop_front();
        if (p.id != out.snprsp_id && room)
          findings->add("cycle %llu: snoop response for id %d, the oldest snoop is id %d",
                        (unsigned long long)Log::cycle, out.snprsp_id, p.id);
        if (Log::cycle != p.at + 7 && room)
          findings->add("cycle %llu: snoop id %d presented in cycle %llu answered %llu cycles later, expected 7",
                        (unsigned long long)Log::cycle, p.id, (unsigned long long)p.at,
                        (unsigned long long)(Log::cycle - p.at));
        bool with_data = out.snprsp_op == SNPRSP_DATA;
        (with_data ? data : inv) += 1;
        if (with_data && room &&
            (!out.mdat_valid || out.mdat_kind != DAT_SNOOP || out.mdat_id != out.snprsp_id || out.mdat_be != kFullMask))
          findings->add("cycle %llu: SnpRespData for id %d without its data flit (kind snoop, same id, all bytes)",
                        (unsigned long long)Log::cycle, out.snprsp_id);
        auto a = atomic_snoop.find(p.id);
        if (a != atomic_snoop.end()) {
          if (a->second) (with_data ? atomic_data : atomic_inv) += 1;
          atomic_snoop.erase(a);
        }
      }
    } else if (out.mdat_valid && out.mdat_kind == DAT_SNOOP && room) {
      findings->add("cycle %llu: snoop data flit for id %d without a snoop response", (unsigned long long)Log::cycle,
                    out.mdat_id);
    }
    if (!pending.empty() && !pending.front().missed && Log::cycle >= pending.front().at + 7 && !out.snprsp_valid) {
      pending.front().missed = true;
      if (room)
        findings->add("cycle %llu: snoop id %d presented in cycle %llu is not answered 7 cycles later",
                      (unsigned long long)Log::cycle, pending.front().id, (unsigned long long)pending.front().at);
    }
    if (in.snp_valid) {
      ++total;
      back_to_back += last_snoop != kNever && last_snoop + 1 == Log::cycle;
      last_snoop = Log::cycle;
      bready_low += out.bvalid && !in.bready;
      for (int cls = 0; cls < CC_COUNT; ++cls) in_stall[cls] += stalled[cls];
      atomic_snoop[in.snp_id] = atomic_lines.count(in.snp_addr) && atomic_lines[in.snp_addr] > 0;
      pending.push_back({in.snp_id, in.snp_addr, Log::cycle, false});
    }
  }
};

}  // namespace

// Answer a snoop presented in cycle t in cycle t + 7, whatever the backpressure elsewhere
//
// Writes with a WINDOW of 1500 keep lines held while CPU agents load and store
// them, and reads of the same lines give shared copies to take. The home
// withholds acquire, release, CompAck and data-out credits in random stretches,
// and BREADY and RREADY are mostly low. Then atomics meet CPU stores to their
// line, half of them behind an older write of their stream that holds them
// uncommitted, with the store started 0 to 15 cycles after the atomic's
// acquire. Every snoop must be answered exactly 7 cycles after it is
// presented, in arrival order, with the data flit beside SnpRespData.

TB_TEST(snoop_answer_cycle, 3000000) {
  env.axi.reads_built = true;
  env.axi.atomics_built = true;
  HomeConfig& c = env.home.config;
  c.cpus = 4;
  c.cpu_latency = {1, 4};
  c.retry_prob = 0.0;
  c.grant_latency = {4, 30};
  c.data_latency = {6, 40};
  env.reset(4);
  env.set_window(1500);
  Findings findings;
  auto watch = std::make_shared<SnoopWatch>();
  watch->findings = &findings;
  chain_monitor(env, [watch](const BridgeIn& in, const BridgeOut& out) { watch->sample(in, out); });
  auto probe = probe_fabric(env);

  // Run traffic under backpressure
  Traffic t;
  t.ids = {0, 1, 2, 3, 64, 65, 130, 200};
  t.region_line = kFabricLine;
  t.region_lines = 96;
  t.ns_line = kFabricLine + 0x200;
  t.ns_lines = 8;
  t.max_lines = 4;
  for (int l = 0; l < t.region_lines; ++l) c.cpu_lines.push_back(t.region_line + uint64_t(l));
  c.cpu_op_prob = 0.05;
  c.cpu_store_prob = 0.6;
  env.axi.bready_prob = 0.15;
  env.axi.rready_prob = 0.3;
  const int classes[] = {CC_ACQ, CC_REL, CC_ACK, CC_DAT};
  Cycle next_toggle[CC_COUNT] = {};
  int bursts = int(args.get_int("bursts", 800));
  for (int b = 0; b < bursts && !Log::failed; ++b) {
    if (env.rng.chance(0.65))
      random_write(env, t);
    else
      random_read(env, t);

    // Store from every idle CPU at once to lines the bridge holds, so that snoops come back to back
    if (b % 10 == 9) {
      std::vector<uint64_t> held;
      for (int l = 0; l < t.region_lines; ++l)
        if (env.home.bridge_holds(t.region_line + uint64_t(l))) held.push_back(t.region_line + uint64_t(l));
      for (int cpu = 0; cpu < c.cpus && !held.empty(); ++cpu) {
        if (!env.home.cpu_idle(cpu)) continue;
        size_t pick = env.rng.range(0, held.size() - 1);
        CpuOp store;
        store.kind = CpuOp::STORE;
        store.line = held[pick];
        store.mask = env.rng.next() | 1;
        env.home.cpu_op(cpu, store);
        held.erase(held.begin() + long(pick));
      }
    }
    for (int step = int(env.rng.range(2, 12)); step > 0 && !Log::failed; --step) {
      for (int cls : classes) {
        if (Log::cycle < next_toggle[cls]) continue;
        watch->stalled[cls] = !watch->stalled[cls];
        next_toggle[cls] = Log::cycle + (watch->stalled[cls] ? env.rng.range(20, 300) : env.rng.range(20, 200));
        env.home.stall_credits(cls, watch->stalled[cls] ? next_toggle[cls] : 0);
      }
      env.step();
    }
    if (b % 200 == 199)
      info("%d bursts: %llu snoops (%llu SnpRespData, %llu SnpRespI), %llu back to back, %llu with B held, %llu "
           "with acquire and %llu with release credits withheld",
           b + 1, (unsigned long long)watch->total, (unsigned long long)watch->data, (unsigned long long)watch->inv,
           (unsigned long long)watch->back_to_back, (unsigned long long)watch->bready_low,
           (unsigned long long)watch->in_stall[CC_ACQ], (unsigned long long)watch->in_stall[CC_REL]);
  }
  for (int cls : classes) {
    env.home.stall_credits(cls, 0);
    watch->stalled[cls] = false;
  }
  env.axi.bready_prob = 1.0;
  env.axi.rready_prob = 1.0;
  c.cpu_op_prob = 0.0;
  env.wait_axi_idle(400000);
  env.run_until([&] { return env.home.cpus_idle(); }, 50000, "the CPU agents");

  // Meet atomics with the snoops of CPU stores
  env.set_window(4);
  uint64_t line = kFabricLine + 0x400;
  int rounds = int(args.get_int("rounds", 32));
  for (int round = 0; round < rounds && !Log::failed; ++round) {
    bool behind = round % 2 == 1;
    int offset = (round / 2) % 16;
    uint64_t atomic_line = line++;
    uint64_t older_line = line++;
    const int id = 0x30;
    env.home.acquire_hook = [atomic_line, older_line](const RequestInfo& r, Decision& d) {
      if (r.line == atomic_line && r.attempt == 0) {
        d.latency = 10;
        return true;
      }
      if (r.line == older_line) {
        d.latency = 250;
        return true;
      }
      return false;
    };
    AxiWrite* older = behind ? env.axi.write_lines(id, older_line * 64, 1) : nullptr;
    int bytes = 8;
    int line_offset = 8 * int(env.rng.range(0, 7));
    Line wdata = atomic_wdata(ATOP_ADD, line_offset, bytes, env.rng.next());
    watch->atomic_lines[atomic_line] = 1;
    size_t acq_before = probe->acquires.size();
    AxiWrite* atomic = device_atomic(env, id, atomic_line * 64 + uint64_t(line_offset), ATOP_ADD, bytes, wdata);
    auto acquired = [&] {
      for (size_t k = acq_before; k < probe->acquires.size(); ++k)
        if (probe->acquires[k].line == atomic_line) return true;
      return false;
    };
    if (!env.run_until(acquired, 4000, "the atomic's acquire")) break;
    env.run(uint64_t(offset));
    CpuOp store;
    store.kind = CpuOp::STORE;
    store.line = atomic_line;
    store.mask = 0xffull << (8 * env.rng.range(0, 7));
    env.home.cpu_op(int(round % 4), store);
    if (!wait_b(env, atomic, 20000)) break;
    if (older && !wait_b(env, older, 20000)) break;
    if (!env.wait_axi_idle(20000)) break;
    if (!env.run_until([&] { return env.home.cpus_idle(); }, 20000, "the CPU store")) break;
    watch->atomic_lines[atomic_line] = 0;
    if (atomic->bresp != RESP_OKAY) findings.add("round %d: the atomic answered SLVERR", round);
    if (round % 8 == 7)
      info("atomic round %d: snoops that met an atomic answered %llu with data and %llu with SnpRespI", round,
           (unsigned long long)watch->atomic_data, (unsigned long long)watch->atomic_inv);
  }
  env.home.acquire_hook = nullptr;
  env.finish();
  printf("snoop_bound: snoop_answer_cycle: %llu snoops, %llu SnpRespData and %llu SnpRespI, %llu back to back, %llu "
         "with B held, %llu with acquire, %llu release, %llu CompAck and %llu data-out credits withheld; %llu met an "
         "atomic with data and %llu with SnpRespI\n",
         (unsigned long long)watch->total, (unsigned long long)watch->data, (unsigned long long)watch->inv,
         (unsigned long long)watch->back_to_back, (unsigned long long)watch->bready_low,
         (unsigned long long)watch->in_stall[CC_ACQ], (unsigned long long)watch->in_stall[CC_REL],
         (unsigned long long)watch->in_stall[CC_ACK], (unsigned long long)watch->in_stall[CC_DAT],
         (unsigned long long)watch->atomic_data, (unsigned long long)watch->atomic_inv);
  findings.report("snoop_answer_cycle");
  if (!Log::failed && (watch->data < 50 || watch->inv < 30 || watch->back_to_back < 10 || watch->bready_low < 20 ||
                       watch->in_stall[CC_ACQ] < 20 || watch->in_stall[CC_REL] < 20 || watch->in_stall[CC_DAT] < 20 ||
                       watch->atomic_data < 4 || watch->atomic_inv < 4))
    fail("the case was not reached: needs 50 SnpRespData, 30 SnpRespI, 10 back-to-back snoops, 20 with B held, 20 "
         "each with acquire, release and data-out credits withheld, and 4 of each answer to a snoop meeting an "
         "atomic");
}

namespace {

// Acquire flits in send order, with the credits free at the pins before each
struct TurnWatch {
  struct Send {
    Cycle cycle = 0;
    int port = 0;
    int op = 0;
    int txn = 0;
    uint64_t line = 0;
    int free = 0;
  };
  std::vector<Send> sends;
  int free = 0;

  void sample(const BridgeIn& in, const BridgeOut& out) {
    if (!in.rst_n) {
      free = 0;
      return;
    }
    int before = free;
    const AcqFlit* flits[2] = {&out.wacq, &out.racq};
    for (int port = 0; port < 2; ++port) {
      const AcqFlit& a = *flits[port];
      if (!a.valid) continue;
      sends.push_back({Log::cycle, port, a.op, a.txn, a.addr, before});
      --free;
    }
    free += in.acq_credit;
  }
};

bool write_side(int op) { return op == ACQ_CLAIM_UNIQUE || op == ACQ_READ_UNIQUE; }

// Check that every write answered OKAY and every read returned the reference's value of its line
void check_answers(Env& env, Findings& findings, const char* what, const std::vector<AxiWrite*>& writes,
                   const std::vector<std::pair<AxiRead*, uint64_t>>& reads) {
  for (AxiWrite* w : writes)
    if (w->bresp != RESP_OKAY)
      findings.add("%s: write of line 0x%llx answered SLVERR", what, (unsigned long long)(w->spec.addr >> 6));
  for (auto& r : reads) {
    if (r.first->failed())
      findings.add("%s: read of line 0x%llx answered SLVERR", what, (unsigned long long)r.second);
    else if (r.first->lines.empty() || r.first->lines[0].data != env.ref.value(r.second))
      findings.add("%s: read of line 0x%llx returned data the reference does not hold for it", what,
                   (unsigned long long)r.second);
  }
}

}  // namespace

// Let the write and read acquire slots take turns for the last acquire credit
//
// With CREDIT_RESERVE 0, ten full-line writes and ten reads of class 0, each
// on a stream and line of its own, queue while the home withholds every
// acquire credit. The home then returns one credit every 12 cycles, once from
// an even and once from an odd cycle after reset, and in a third run every 13
// cycles. The same runs follow with four writes and four reads of class 3.
// Each credit must be taken before the next one comes, and while both slots
// still have acquires waiting, consecutive sends must come from different
// slots. Sides are told apart by opcode, ClaimUnique and ReadUnique for the
// write slot and ReadShared and ReadNoSnoop for the read slot. Every write
// must then answer OKAY and every read must return the value the reference
// holds for its line.

TB_TEST(acquire_slot_turns, 600000) {
  env.axi.reads_built = true;
  HomeConfig& c = env.home.config;
  c.cpus = 2;
  c.retry_prob = 0.0;
  c.request_delay = {0, 0};
  c.credits[CC_ACQ] = 4;
  Findings findings;
  auto watch = std::make_shared<TurnWatch>();
  chain_monitor(env, [watch](const BridgeIn& in, const BridgeOut& out) { watch->sample(in, out); });

  struct Run {
    int cls;
    int count;
    uint64_t interval;
    int parity;
  };
  const Run runs[] = {{0, 10, 12, 0}, {0, 10, 12, 1}, {0, 10, 13, 0}, {TCB_CLASS_LATENCY, 4, 12, 0},
                      {TCB_CLASS_LATENCY, 4, 12, 1}, {TCB_CLASS_LATENCY, 4, 13, 0}};
  uint64_t next_line = kFabricLine;
  int alternated = 0;
  uint64_t contested = 0;
  for (const Run& run : runs) {
    if (Log::failed) break;
    char what[128];
    snprintf(what, sizeof what,
             "class %d, %d writes and %d reads, one credit every %llu cycles from an %s cycle after reset", run.cls,
             run.count, run.count, (unsigned long long)run.interval, run.parity ? "odd" : "even");

    // Queue the accesses with every acquire credit withheld
    env.reset(4);
    env.home.stall_credits(CC_ACQ, kNever);
    env.csr_write(TCB_CREDIT_RESERVE, 0);
    watch->sends.clear();
    uint8_t user = uint8_t(run.cls << kUserClassShift);
    std::map<uint64_t, int> want_op;
    std::vector<AxiWrite*> writes;
    std::vector<std::pair<AxiRead*, uint64_t>> reads;
    for (int k = 0; k < run.count; ++k) {
      want_op[next_line] = ACQ_CLAIM_UNIQUE;
      writes.push_back(env.axi.write_lines(k, next_line++ * 64, 1, user));
    }
    for (int k = 0; k < run.count; ++k) {
      want_op[next_line] = ACQ_READ_SHARED;
      reads.push_back({env.axi.read_lines(16 + k, next_line * 64, 1, user), next_line});
      ++next_line;
    }
    auto queued = [&] {
      for (AxiWrite* w : writes)
        if (w->last_w_cycle == kNever) return false;
      for (auto& r : reads)
        if (r.first->ar_cycle == kNever) return false;
      return true;
    };
    if (!env.run_until(queued, 5000, "every AW, W beat and AR to be taken")) break;
    env.run(100);
    info("%s: every burst taken, %zu acquires sent with no credit returned", what, watch->sends.size());
    if (!watch->sends.empty())
      findings.add("%s: %zu acquires sent while the home withheld every acquire credit", what, watch->sends.size());

    // Return one credit per interval until every acquire has left
    size_t total = size_t(2 * run.count);
    if (int((Log::cycle - env.first_cycle) & 1) != run.parity) env.step();
    env.home.stall_credits(CC_ACQ, 0);
    env.home.pace_credits(CC_ACQ, run.interval);
    if (!env.run_until([&] { return watch->sends.size() >= total; }, total * run.interval + 2000,
                       "every acquire to be sent"))
      break;
    env.run(4 * run.interval);
    env.home.pace_credits(CC_ACQ, 0);

    // Check the flits against the stimulus
    std::string order;
    std::map<uint64_t, int> sent_of_line;
    bool reached = watch->sends.size() == total;
    for (size_t i = 0; i < watch->sends.size(); ++i) {
      const TurnWatch::Send& s = watch->sends[i];
      bool write = write_side(s.op);
      order += write ? 'W' : 'R';
      auto it = want_op.find(s.line);
      if (it == want_op.end()) {
        findings.add("%s: cycle %llu: %s of line 0x%llx, which no burst of the run accessed", what,
                     (unsigned long long)s.cycle, acq_name(s.op), (unsigned long long)s.line);
      } else if (s.op != it->second) {
        findings.add("%s: cycle %llu: %s of line 0x%llx, expected %s", what, (unsigned long long)s.cycle,
                     acq_name(s.op), (unsigned long long)s.line, acq_name(it->second));
      }
      if (++sent_of_line[s.line] == 2)
        findings.add("%s: line 0x%llx acquired more than once", what, (unsigned long long)s.line);
      if (write != (s.port == 0) || write != (s.txn < kReadTxnBase))
        findings.add("%s: cycle %llu: %s on m_req_%s with txn %d", what, (unsigned long long)s.cycle,
                     acq_name(s.op), s.port ? "racq" : "wacq", s.txn);
      if (s.free != 1 || (i > 0 && watch->sends[i - 1].cycle == s.cycle)) {
        reached = false;
        findings.add("%s: the case was not reached: acquire %zu left at cycle %llu with %d credits free, expected "
                     "exactly one",
                     what, i, (unsigned long long)s.cycle, s.free);
      }
    }
    if (watch->sends.size() != total)
      findings.add("%s: %zu acquires sent, expected %zu", what, watch->sends.size(), total);

    // Compare consecutive sends while both slots wait
    int waiting[2] = {run.count, run.count};
    size_t first_repeat = 0, pairs = 0, repeats = 0;
    for (size_t i = 0; i < order.size(); ++i) {
      int side = order[i] == 'R';
      if (i > 0 && waiting[0] > 0 && waiting[1] > 0) {
        ++pairs;
        if (order[i] == order[i - 1] && !repeats++) first_repeat = i;
      }
      --waiting[side];
    }
    std::string cycles;
    for (const TurnWatch::Send& s : watch->sends) cycles += " " + std::to_string(s.cycle);
    info("%s: acquire order %s, at cycles%s", what, order.c_str(), cycles.c_str());
    if (repeats)
      findings.add("%s: acquires sent in the order %s, expected the write (W) and read (R) slots to alternate while "
                   "both wait (WRWR... or RWRW...); %zu of %zu consecutive pairs came from one slot, the first at "
                   "sends %zu and %zu (%c)",
                   what, order.c_str(), repeats, pairs, first_repeat - 1, first_repeat, order[first_repeat]);
    alternated += reached && !repeats;
    contested += pairs;

    // Let every access finish and compare it with the reference
    if (!env.wait_axi_idle(40000)) break;
    check_answers(env, findings, what, writes, reads);
    env.finish();
  }
  printf("measure: acquire_slot_turns: %d of %zu runs alternated, %llu send pairs with both slots waiting\n",
         alternated, sizeof runs / sizeof runs[0], (unsigned long long)contested);
  findings.report("acquire_slot_turns");
}

namespace {

enum SlotChannel { SLOT_RELEASE, SLOT_COMPACK };

// Release or CompAck flits in send order, with the credits free at the pins before each
struct SlotWatch {
  struct Send {
    Cycle cycle = 0;
    int port = 0;
    int op = 0;
    int txn = 0;
    uint64_t line = 0;
    int free = 0;
  };
  struct Return {
    Cycle cycle = 0;
    // Data-out credits free beyond the snoop reserve in the cycle of the return
    int data_free = 0;
  };
  SlotChannel channel = SLOT_RELEASE;
  std::vector<Send> sends;
  std::vector<Return> returns;
  int free = 0;
  int data_credits = 0, snoop_reserve = 0;
  // Write-side Grants and read-side OK data, each owing a CompAck
  std::set<int> owing;

  int data_free() const { return data_credits - snoop_reserve; }
  void clear() {
    sends.clear();
    returns.clear();
    owing.clear();
  }

  void sample(const BridgeIn& in, const BridgeOut& out) {
    if (!in.rst_n) {
      free = data_credits = snoop_reserve = 0;
      return;
    }

    // Record the flits of the watched channel
    int before = free;
    int credit = channel == SLOT_RELEASE ? in.rel_credit : in.ack_credit;
    if (credit) returns.push_back({Log::cycle, data_free()});
    for (int port = 0; port < 2; ++port) {
      if (channel == SLOT_RELEASE) {
        const RelFlit& r = port ? out.rrel : out.wrel;
        if (!r.valid) continue;
        sends.push_back({Log::cycle, port, r.op, r.txn, r.addr, before});
      } else {
        if (!out.ack_valid[port]) continue;
        sends.push_back({Log::cycle, port, 0, out.ack_txn[port], 0, before});
      }
      --free;
    }
    free += credit;

    // Count data-out credits and the snoop reserve
    data_credits += in.dat_credit - int(out.mdat_valid);
    snoop_reserve += int(out.snp_credit) - int(out.snprsp_valid);

    // Note the answers that owe a CompAck
    for (int k = 0; k < 2; ++k)
      if (in.rsp_valid[k] && in.rsp_op[k] == RSP_GRANT) owing.insert(in.rsp_txn[k]);
    if (in.dat_valid && !in.dat_status && in.dat_txn >= kReadTxnBase) owing.insert(in.dat_txn);
  }
};

struct TurnTally {
  std::string order;
  size_t contests = 0, repeats = 0, first_repeat = 0;
  size_t blocked = 0, after_blocked = 0;
};

// Compare the slot of each contested send with the slot of the contest before it
//
// A send is contested while both slots still have flits to send, unless the
// write release could not take the credit for want of a data-out credit
// beyond the snoop reserve. Such a send is shown as a lower-case r and keeps
// the turn where it was.
TurnTally tally_turns(const SlotWatch& watch, int writes, int reads, bool blocking, Findings& findings,
                      const char* what) {
  TurnTally tally;
  int waiting[2] = {writes, reads};
  int last_winner = -1, blocked_run = 0;
  for (size_t i = 0; i < watch.sends.size(); ++i) {
    const SlotWatch::Send& s = watch.sends[i];
    bool both = waiting[0] > 0 && waiting[1] > 0;
    bool blocked = blocking && i < watch.returns.size() && watch.returns[i].data_free <= 0;
    if (both && blocked) {
      tally.order += s.port ? 'r' : 'w';
      ++tally.blocked;
      ++blocked_run;
      if (!s.port)
        findings.add("%s: cycle %llu: the write release took a release credit that came while it lacked a data-out "
                     "credit beyond the snoop reserve, expected the waiting read release to take it",
                     what, (unsigned long long)s.cycle);
    } else {
      tally.order += s.port ? 'R' : 'W';
      if (both) {
        if (last_winner == s.port && !tally.repeats++) tally.first_repeat = i;
        tally.after_blocked += blocked_run & 1;
        last_winner = s.port;
        blocked_run = 0;
        ++tally.contests;
      }
    }
    if (waiting[s.port] > 0) --waiting[s.port];
  }
  return tally;
}

// Check that every credit was taken alone and before the next one came
bool credits_taken_singly(const SlotWatch& watch, Findings& findings, const char* what, const char* kind) {
  bool reached = true;
  for (size_t i = 0; i < watch.sends.size(); ++i) {
    const SlotWatch::Send& s = watch.sends[i];
    bool next_early = i + 1 < watch.returns.size() && watch.returns[i + 1].cycle <= s.cycle;
    if (s.free != 1 || (i > 0 && watch.sends[i - 1].cycle == s.cycle) || next_early) {
      if (reached)
        findings.add("%s: the case was not reached: %s %zu left at cycle %llu with %d credits free%s, expected "
                     "exactly one",
                     what, kind, i, (unsigned long long)s.cycle, s.free,
                     next_early ? " after the next credit came" : "");
      reached = false;
    }
  }
  return reached;
}

std::string send_cycles(const SlotWatch& watch) {
  std::string cycles;
  for (const SlotWatch::Send& s : watch.sends) cycles += " " + std::to_string(s.cycle);
  return cycles;
}

}  // namespace

// Let the write and read release slots take turns for the last release credit
//
// Full-line writes and reads of class 0, each on a stream and line of its
// own, complete with WINDOW 0 while the home withholds every release credit,
// so a WriteBack waits on the write slot for every written line and a
// CleanEvict on the read slot for every line read. The home then returns one
// release credit every 12 cycles, once from an even and once from an odd cycle
// after reset, and every 13 cycles in a third run. While both slots wait,
// consecutive releases must come from different slots.
//
// Four more runs give the bridge 9 data-out credits, so one is free beyond
// the snoop reserve, and hold the data-out credit of some WriteBacks across
// one or two release credits. Those credits must go to the read slot, and
// the turn must stay where it was, so the contested releases still alternate.
// Every line must be released once with the expected opcode, every write must
// answer OKAY and every read must return the value the reference holds.

TB_TEST(release_slot_turns, 800000) {
  env.axi.reads_built = true;
  HomeConfig& c = env.home.config;
  c.cpus = 2;
  c.retry_prob = 0.0;
  c.request_delay = {0, 0};
  c.credit_latency = {1, 2};
  c.credits[CC_REL] = 4;
  Findings findings;
  auto watch = std::make_shared<SlotWatch>();
  watch->channel = SLOT_RELEASE;
  chain_monitor(env, [watch](const BridgeIn& in, const BridgeOut& out) { watch->sample(in, out); });

  struct Run {
    int writes;
    int reads;
    uint64_t interval;
    int parity;
    bool blocking;
  };
  const Run runs[] = {{10, 10, 12, 0, false}, {10, 10, 12, 1, false}, {10, 10, 13, 0, false},
                      {10, 18, 12, 0, true},  {10, 18, 12, 1, true},  {10, 18, 13, 0, true},
                      {10, 18, 13, 1, true}};
  // Release credits each held-back data-out credit spans, in WriteBack order
  const int holds[] = {1, 0, 2, 0};
  uint64_t next_line = kFabricLine + 0x1000;
  int alternated = 0;
  uint64_t contested = 0, blocked = 0, after_blocked = 0;
  for (const Run& run : runs) {
    if (Log::failed) break;
    char what[160];
    snprintf(what, sizeof what, "%d writes and %d reads, one credit every %llu cycles from an %s cycle after reset%s",
             run.writes, run.reads, (unsigned long long)run.interval, run.parity ? "odd" : "even",
             run.blocking ? ", data-out credits held" : "");

    // Complete the accesses with every release credit withheld
    c.credits[CC_DAT] = run.blocking ? 9 : 16;
    env.reset(4);
    env.home.stall_credits(CC_REL, kNever);
    env.set_window(0);
    watch->clear();
    std::map<uint64_t, int> want_op;
    std::vector<AxiWrite*> writes;
    std::vector<std::pair<AxiRead*, uint64_t>> reads;
    for (int k = 0; k < run.writes; ++k) {
      want_op[next_line] = REL_WRITE_BACK;
      writes.push_back(env.axi.write_lines(k, next_line++ * 64, 1));
    }
    for (int k = 0; k < run.reads; ++k) {
      want_op[next_line] = REL_CLEAN_EVICT;
      reads.push_back({env.axi.read_lines(16 + k, next_line * 64, 1), next_line});
      ++next_line;
    }
    auto answered = [&] {
      for (AxiWrite* w : writes)
        if (!w->answered) return false;
      for (auto& r : reads)
        if (!r.first->done) return false;
      return true;
    };
    if (!env.run_until(answered, 20000, "every write and read to be answered")) break;
    env.run(100);
    info("%s: every access answered, %zu releases sent with no credit returned, %d data-out credits free beyond "
         "the snoop reserve",
         what, watch->sends.size(), watch->data_free());
    if (!watch->sends.empty())
      findings.add("%s: %zu releases sent while the home withheld every release credit", what, watch->sends.size());
    if (run.blocking && watch->data_free() != 1)
      findings.add("%s: the case was not reached: %d data-out credits free beyond the snoop reserve, expected 1", what,
                   watch->data_free());

    // Return one release credit per interval, holding data-out credits back where the run asks for it
    size_t total = size_t(run.writes + run.reads);
    if (int((Log::cycle - env.first_cycle) & 1) != run.parity) env.step();
    if (run.blocking) env.home.stall_credits(CC_DAT, kNever);
    env.home.stall_credits(CC_REL, 0);
    env.home.pace_credits(CC_REL, run.interval);
    Cycle limit = Log::cycle + total * run.interval + 2000;
    size_t seen_sends = 0, seen_returns = 0, writebacks = 0;
    int spans_left = 0;
    Cycle give_data_at = kNever;
    bool giving = false;
    while (watch->sends.size() < total && Log::cycle < limit && !Log::failed) {
      if (give_data_at <= Log::cycle) {
        env.home.stall_credits(CC_DAT, 0);
        give_data_at = kNever;
        giving = true;
      }
      env.step();
      if (giving && env.last_in.dat_credit) {
        env.home.stall_credits(CC_DAT, kNever);
        giving = false;
      }
      if (!run.blocking) continue;

      // Hand the data-out credit back halfway to the next release credit
      for (; seen_returns < watch->returns.size(); ++seen_returns)
        if (spans_left > 0 && --spans_left == 0)
          give_data_at = watch->returns[seen_returns].cycle + run.interval / 2;
      for (; seen_sends < watch->sends.size(); ++seen_sends) {
        if (watch->sends[seen_sends].port) continue;
        int reads_sent = 0;
        for (const SlotWatch::Send& s : watch->sends) reads_sent += s.port;
        int span = holds[writebacks++ % (sizeof holds / sizeof holds[0])];
        if (run.reads - reads_sent <= run.writes - int(writebacks) + span) span = 0;
        spans_left = span;
        if (!span) give_data_at = watch->returns.empty() ? Log::cycle : watch->returns.back().cycle + run.interval / 2;
      }
    }
    if (watch->sends.size() < total)
      findings.add("%s: %zu of %zu releases sent by cycle %llu", what, watch->sends.size(), total,
                   (unsigned long long)Log::cycle);
    env.run(4 * run.interval);
    env.home.pace_credits(CC_REL, 0);
    env.home.stall_credits(CC_DAT, 0);

    // Check the flits against the stimulus
    bool reached = credits_taken_singly(*watch, findings, what, "release") && watch->sends.size() == total;
    std::map<uint64_t, int> sent_of_line;
    for (const SlotWatch::Send& s : watch->sends) {
      bool write = s.txn < kReadTxnBase;
      auto it = want_op.find(s.line);
      if (it == want_op.end()) {
        findings.add("%s: cycle %llu: %s of line 0x%llx, which no burst of the run accessed", what,
                     (unsigned long long)s.cycle, rel_name(s.op), (unsigned long long)s.line);
      } else if (s.op != it->second) {
        findings.add("%s: cycle %llu: %s of line 0x%llx, expected %s", what, (unsigned long long)s.cycle,
                     rel_name(s.op), (unsigned long long)s.line, rel_name(it->second));
      } else if (write != (it->second == REL_WRITE_BACK)) {
        findings.add("%s: cycle %llu: %s of line 0x%llx with txn %d, from the wrong side", what,
                     (unsigned long long)s.cycle, rel_name(s.op), (unsigned long long)s.line, s.txn);
      }
      if (++sent_of_line[s.line] == 2)
        findings.add("%s: line 0x%llx released more than once", what, (unsigned long long)s.line);
      if (write != (s.port == 0))
        findings.add("%s: cycle %llu: %s with txn %d on m_req_%s", what, (unsigned long long)s.cycle, rel_name(s.op),
                     s.txn, s.port ? "rrel" : "wrel");
    }
    if (watch->sends.size() != total)
      findings.add("%s: %zu releases sent, expected %zu", what, watch->sends.size(), total);

    // Compare consecutive contested releases
    TurnTally tally = tally_turns(*watch, run.writes, run.reads, run.blocking, findings, what);
    info("%s: release order %s, at cycles%s", what, tally.order.c_str(), send_cycles(*watch).c_str());
    if (tally.repeats)
      findings.add("%s: releases sent in the order %s, expected the write (W) and read (R) slots to alternate on "
                   "every contested credit (WRWR... or RWRW..., with read releases taken while the write release "
                   "lacked a data-out credit shown as r); %zu of %zu contested releases came from the slot of the "
                   "contest before, the first at release %zu",
                   what, tally.order.c_str(), tally.repeats, tally.contests, tally.first_repeat);
    if (run.blocking && (tally.blocked < 3 || tally.after_blocked < 2)) {
      reached = false;
      findings.add("%s: the case was not reached: %zu read releases while the write release lacked a data-out "
                   "credit and %zu contests right after an odd number of them, expected 3 and 2 or more",
                   what, tally.blocked, tally.after_blocked);
    }
    alternated += reached && !tally.repeats;
    contested += tally.contests;
    blocked += tally.blocked;
    after_blocked += tally.after_blocked;

    // Let every access finish and compare it with the reference
    if (!env.wait_axi_idle(40000)) break;
    check_answers(env, findings, what, writes, reads);
    env.finish();
  }
  printf("measure: release_slot_turns: %d of %zu runs alternated, %llu contested releases, %llu read releases "
         "while the write release lacked a data-out credit, %llu contests right after an odd number of those\n",
         alternated, sizeof runs / sizeof runs[0], (unsigned long long)contested, (unsigned long long)blocked,
         (unsigned long long)after_blocked);
  findings.report("release_slot_turns");
}

// Let the write and read CompAck slots take turns for the last CompAck credit
//
// Full-line writes and reads of class 0, each on a stream and line of its
// own, are granted while the home withholds every CompAck credit, so a
// CompAck waits on ack0 for every Grant and on ack1 for every read's data. The
// home then returns one CompAck credit every 12 cycles, once from an even and
// once from an odd cycle after reset, and every 13 cycles from both. While
// both slots wait, consecutive CompAcks must come from different slots. Every
// Grant and every read's data must get exactly one CompAck, every write must
// answer OKAY and every read must return the value the reference holds.

TB_TEST(compack_slot_turns, 600000) {
  env.axi.reads_built = true;
  HomeConfig& c = env.home.config;
  c.cpus = 2;
  c.retry_prob = 0.0;
  c.request_delay = {0, 0};
  c.credits[CC_ACK] = 4;
  Findings findings;
  auto watch = std::make_shared<SlotWatch>();
  watch->channel = SLOT_COMPACK;
  chain_monitor(env, [watch](const BridgeIn& in, const BridgeOut& out) { watch->sample(in, out); });

  struct Run {
    uint64_t interval;
    int parity;
  };
  const Run runs[] = {{12, 0}, {12, 1}, {13, 0}, {13, 1}};
  const int count = 10;
  uint64_t next_line = kFabricLine + 0x2000;
  int alternated = 0;
  uint64_t contested = 0;
  for (const Run& run : runs) {
    if (Log::failed) break;
    char what[128];
    snprintf(what, sizeof what, "%d writes and %d reads, one credit every %llu cycles from an %s cycle after reset",
             count, count, (unsigned long long)run.interval, run.parity ? "odd" : "even");

    // Take every Grant and read data with every CompAck credit withheld
    env.reset(4);
    env.home.stall_credits(CC_ACK, kNever);
    env.set_window(0);
    watch->clear();
    std::vector<AxiWrite*> writes;
    std::vector<std::pair<AxiRead*, uint64_t>> reads;
    for (int k = 0; k < count; ++k) writes.push_back(env.axi.write_lines(k, next_line++ * 64, 1));
    for (int k = 0; k < count; ++k) {
      reads.push_back({env.axi.read_lines(16 + k, next_line * 64, 1), next_line});
      ++next_line;
    }
    size_t total = size_t(2 * count);
    if (!env.run_until([&] { return watch->owing.size() >= total; }, 20000, "every Grant and read data")) break;
    env.run(100);
    info("%s: %zu Grants and read data taken, %zu CompAcks sent with no credit returned", what,
         watch->owing.size(), watch->sends.size());
    if (!watch->sends.empty())
      findings.add("%s: %zu CompAcks sent while the home withheld every CompAck credit", what, watch->sends.size());
    if (watch->owing.size() != total)
      findings.add("%s: %zu transactions owe a CompAck, expected %zu", what, watch->owing.size(), total);

    // Return one credit per interval until every CompAck has left
    if (int((Log::cycle - env.first_cycle) & 1) != run.parity) env.step();
    env.home.stall_credits(CC_ACK, 0);
    env.home.pace_credits(CC_ACK, run.interval);
    if (!env.run_until([&] { return watch->sends.size() >= total; }, total * run.interval + 2000,
                       "every CompAck to be sent"))
      break;
    env.run(4 * run.interval);
    env.home.pace_credits(CC_ACK, 0);

    // Check the flits against the Grants and data taken
    bool reached = credits_taken_singly(*watch, findings, what, "CompAck") && watch->sends.size() == total;
    std::set<int> acked;
    for (const SlotWatch::Send& s : watch->sends) {
      if (!watch->owing.count(s.txn))
        findings.add("%s: cycle %llu: CompAck for txn %d, which owes none", what, (unsigned long long)s.cycle, s.txn);
      if (!acked.insert(s.txn).second)
        findings.add("%s: cycle %llu: second CompAck for txn %d", what, (unsigned long long)s.cycle, s.txn);
      if ((s.txn < kReadTxnBase) != (s.port == 0))
        findings.add("%s: cycle %llu: CompAck for txn %d on ack%d", what, (unsigned long long)s.cycle, s.txn, s.port);
    }
    if (watch->sends.size() != total)
      findings.add("%s: %zu CompAcks sent, expected %zu", what, watch->sends.size(), total);

    // Compare consecutive CompAcks while both slots wait
    TurnTally tally = tally_turns(*watch, count, count, false, findings, what);
    info("%s: CompAck order %s, at cycles%s", what, tally.order.c_str(), send_cycles(*watch).c_str());
    if (tally.repeats)
      findings.add("%s: CompAcks sent in the order %s, expected the write (W, ack0) and read (R, ack1) slots to "
                   "alternate while both wait (WRWR... or RWRW...); %zu of %zu consecutive CompAcks came from the "
                   "slot of the one before, the first at CompAck %zu",
                   what, tally.order.c_str(), tally.repeats, tally.contests, tally.first_repeat);
    alternated += reached && !tally.repeats;
    contested += tally.contests;

    // Let every access finish and compare it with the reference
    if (!env.wait_axi_idle(40000)) break;
    check_answers(env, findings, what, writes, reads);
    env.finish();
  }
  printf("measure: compack_slot_turns: %d of %zu runs alternated, %llu CompAcks with both slots waiting\n",
         alternated, sizeof runs / sizeof runs[0], (unsigned long long)contested);
  findings.report("compack_slot_turns");
}

}  // namespace tb
