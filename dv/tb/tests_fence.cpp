// Top-level tests of the read fence
#include <memory>
#include <string>
#include <vector>

#include "probes.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kFenceRegion = 0x54000000ull >> 6;
// Every access of these tests uses ID 61, so stream 61 under the reset stream map
constexpr int kFenceId = 61;
// The home's answer to the acquires the read depends on
constexpr uint64_t kAnswer = 10;

// Acquires of one line, and their answers, in the order they left
std::vector<const AcquireRecord*> acquires_of(const std::vector<AcquireRecord>& list, uint64_t line) {
  std::vector<const AcquireRecord*> found;
  for (const AcquireRecord& a : list)
    if (a.line == line) found.push_back(&a);
  return found;
}

Cycle first_sent(const std::vector<const AcquireRecord*>& list) { return list.empty() ? kNever : list.front()->sent; }

Cycle first_answer(const std::vector<const AcquireRecord*>& list) {
  return list.empty() ? kNever : list.front()->answered;
}

// A cycle relative to another, for the progress lines
std::string offset(Cycle at, Cycle from) {
  if (at == kNever) return "never";
  long long d = (long long)at - (long long)from;
  return (d < 0 ? "" : "+") + std::to_string(d);
}

// Read-side CompAcks and CleanEvicts, and the first RVALID of an ID
struct ReadSideProbe {
  int id = 0;
  std::vector<std::pair<int, Cycle>> compacks;
  std::vector<std::pair<uint64_t, Cycle>> clean_evicts;
  Cycle first_rvalid = kNever;
};

std::shared_ptr<ReadSideProbe> probe_read_side(Env& env, int id) {
  auto probe = std::make_shared<ReadSideProbe>();
  probe->id = id;
  auto previous = env.monitor;
  env.monitor = [probe, previous](const BridgeIn& in, const BridgeOut& out) {
    if (previous) previous(in, out);
    if (!in.rst_n) return;
    if (out.ack_valid[1]) probe->compacks.push_back({out.ack_txn[1], Log::cycle});
    if (out.rrel.valid && out.rrel.op == REL_CLEAN_EVICT) probe->clean_evicts.push_back({out.rrel.addr, Log::cycle});
    if (out.rvalid && out.rid == probe->id && probe->first_rvalid == kNever) probe->first_rvalid = Log::cycle;
  };
  return probe;
}

}  // namespace

// A read fences on the writes of its stream whose AW was accepted before it or
// in its cycle, and never on AWs accepted after it

TB_TEST(read_fence_older_only, 400000) {
  env.axi.reads_built = true;
  HomeConfig& home = env.home.config;
  home.request_delay = {0, 0};
  home.ack_delay = {0, 0};
  home.wback_latency = {kAnswer, kAnswer};
  env.reset(4);
  auto fabric = probe_fabric(env);

  // Hold the Grants of Y, Y+1 and Y+2 far longer than any bound below
  const uint64_t kHeld = 400;

  // W0's ClaimUnique and L's ReadShared are offered 2 cycles after their
  // requests and answered in 10, and W0's beat is taken 3 cycles after its AW
  // at the earliest, so both answers are in about 15 cycles after the AR and R
  // is due at about 30. The bound allows three times that and is a quarter of
  // kHeld, so a read that waits for Y cannot meet it.
  const uint64_t kBound = 100;
  // With L equal to W0 the read also waits for W0's WriteBack and WbAck and
  // sends its ReadShared only then, which adds two answers and their pipelines.
  const uint64_t kSameLineBound = kBound + 5 * kAnswer;

  struct Variant {
    const char* name;
    bool older;
    int lead;
    bool same_line;
  };
  const Variant variants[] = {
      {"W0 with the AR", true, 0, false},
      {"W0 one cycle ahead", true, 1, false},
      {"W0 two cycles ahead", true, 2, false},
      {"no older AW", false, 0, false},
      {"W0 with the AR, L equal to W0", true, 0, true},
  };

  Findings findings;
  int round = 0;
  for (const Variant& v : variants) {
    const uint64_t w0_line = kFenceRegion + 16 * uint64_t(round);
    const uint64_t read_line = v.same_line ? w0_line : w0_line + 1;
    const uint64_t y_line = w0_line + 4;
    env.home.acquire_hook = [w0_line, read_line, y_line, kHeld](const RequestInfo& r, Decision& d) {
      if (r.line >= y_line && r.line < y_line + 3)
        d.latency = kHeld;
      else if (r.line == w0_line || r.line == read_line)
        d.latency = kAnswer;
      else
        return false;
      return true;
    };
    Line before = env.ref.value(read_line);

    // Offer W0 with the AR, or the given cycles ahead of it
    AxiWrite* w0 = v.older ? env.axi.write_lines(kFenceId, w0_line * 64, 1) : nullptr;
    if (w0 && v.lead > 0) {
      env.run_until([w0] { return w0->aw_done; }, 100, "the AW of W0");
      env.run(uint64_t(v.lead - 1));
    }
    AxiRead* read = env.axi.read_lines(kFenceId, read_line * 64, 1);
    env.run_until([read] { return read->ar_cycle != kNever; }, 100, "the AR of L");
    const Cycle ar = read->ar_cycle;

    // Offer Y, Y+1 and Y+2 from the cycle after the AR
    std::vector<AxiWrite*> younger;
    for (int k = 0; k < 3; ++k) younger.push_back(env.axi.write_lines(kFenceId, (y_line + uint64_t(k)) * 64, 1));
    env.wait_axi_idle(kHeld + 4000);

    // Check that the AWs fall where the variant puts them
    std::string aws;
    for (AxiWrite* w : younger) aws += " " + offset(w->aw_cycle, ar);
    bool lead_ok = !w0 || (long long)ar - (long long)w0->aw_cycle == v.lead;
    bool younger_ok = younger.front()->aw_cycle > ar && younger.back()->aw_cycle <= ar + 8;
    if (!lead_ok || !younger_ok) {
      fail("round %d (%s): the stimulus missed the case: AR at cycle %llu, W0's AW at %s, AWs of Y to Y+2 at%s, "
           "expected W0 %d cycles ahead and Y to Y+2 within 8 cycles after the AR",
           round, v.name, (unsigned long long)ar, w0 ? offset(w0->aw_cycle, ar).c_str() : "none", aws.c_str(),
           v.lead);
      return;
    }

    Cycle first_r = read->first_r_cycle;
    Cycle w0_grant = w0 ? first_answer(acquires_of(fabric->acquires, w0_line)) : kNever;
    Cycle read_data = first_answer(acquires_of(fabric->read_acquires, read_line));
    Cycle y_grant = first_answer(acquires_of(fabric->acquires, y_line));
    uint64_t bound = v.same_line ? kSameLineBound : kBound;
    info("round %d (%s): AR at cycle %llu, W0's AW at %s, AWs of Y to Y+2 at%s; W0 granted at %s, L's data at %s, "
         "R at %s (bound +%llu), Y granted at %s",
         round, v.name, (unsigned long long)ar, w0 ? offset(w0->aw_cycle, ar).c_str() : "none", aws.c_str(),
         offset(w0_grant, ar).c_str(), offset(read_data, ar).c_str(), offset(first_r, ar).c_str(),
         (unsigned long long)bound, offset(y_grant, ar).c_str());

    // Check R against the bound, whatever happens to Y
    if (first_r - ar > bound)
      findings.add("round %d (%s): AR of line 0x%llx at cycle %llu, AWs of Y to Y+2 accepted after it and held %llu "
                   "cycles: expected R within %llu cycles of the AR, observed R at %s with Y granted at %s",
                   round, v.name, (unsigned long long)read_line, (unsigned long long)ar, (unsigned long long)kHeld,
                   (unsigned long long)bound, offset(first_r, ar).c_str(), offset(y_grant, ar).c_str());

    // Check that W0 had its Grant and its beat before R, since it must be visible by then
    if (w0 && (w0_grant == kNever || w0_grant >= first_r || w0->last_w_cycle >= first_r))
      findings.add("round %d (%s): expected W0's Grant and W beat before R, observed Grant at %s, W beat at %s, "
                   "R at %s",
                   round, v.name, offset(w0_grant, ar).c_str(), offset(w0->last_w_cycle, ar).c_str(),
                   offset(first_r, ar).c_str());

    // Check the data, L as it was or W0's data on W0's line
    Line want = v.same_line ? w0->spec.ops[0].data : before;
    if (read->failed() || read->lines[0].data != want)
      findings.add("round %d (%s): expected OKAY and %s on R, observed %s:%s", round, v.name,
                   v.same_line ? "W0's data" : "the line's value", read->failed() ? "SLVERR" : "OKAY",
                   diff_lines(read->lines[0].data, want).c_str());
    for (AxiWrite* w : younger)
      if (w->bresp != RESP_OKAY) findings.add("round %d (%s): a write of Y to Y+2 answered SLVERR", round, v.name);
    ++round;
  }

  env.home.acquire_hook = nullptr;
  env.finish();
  findings.report("read_fence_older_only");
}

// A read with no older write keeps its data when a CPU store snoops its
// shared copy, also when a younger AW of its ID was allocated while the read
// waited for a read tracker

TB_TEST(read_no_fence_snooped, 600000) {
  env.axi.reads_built = true;
  HomeConfig& home = env.home.config;
  home.request_delay = {0, 0};
  home.ack_delay = {0, 0};
  home.cpu_latency = {4, 4};
  home.cpus = 2;
  env.reset(4);
  auto fabric = probe_fabric(env);
  auto side = probe_read_side(env, kFenceId);

  // Hold the younger write's Grant long past the case, within the reset TIMEOUT
  const uint64_t kWriteHeld = 3000;
  const uint32_t resv_reset = 4u << TCB_RESV_SHIFT(TCB_CLASS_LATENCY);
  const uint32_t resv_all = uint32_t(env.dut.num_rt()) << TCB_RESV_SHIFT(TCB_CLASS_LATENCY);

  Findings findings;
  for (int round = 0; round < 2; ++round) {
    const bool with_write = round == 1;
    const char* stimulus = with_write ? "AR of L with no older write, a younger AW of its ID allocated while it "
                                        "waited for a tracker, a CPU store to L with R stalled"
                                      : "AR of L with no write of its ID, a CPU store to L with R stalled";
    const uint64_t read_line = kFenceRegion + 0x2000 + 16 * uint64_t(round);
    const uint64_t write_line = read_line + 1;
    env.home.acquire_hook = [=](const RequestInfo& r, Decision& d) {
      if (r.line == write_line)
        d.latency = kWriteHeld;
      else if (r.line == read_line)
        d.latency = kAnswer;
      else
        return false;
      return true;
    };
    side->first_rvalid = kNever;
    env.axi.rready_prob = 0.0;

    // Reserve every read tracker for class 3, so that the bulk read waits for one
    env.csr_write(TCB_RESV_RD, resv_all);

    // Offer the AR of L, and in round 1 a younger AW of its ID 2 cycles later
    AxiRead* read = env.axi.read_lines(kFenceId, read_line * 64, 1);
    env.run_until([read] { return read->ar_cycle != kNever; }, 100, "the AR of L");
    const Cycle ar = read->ar_cycle;
    AxiWrite* write = nullptr;
    if (with_write) {
      env.run(1);
      write = env.axi.write_lines(kFenceId, write_line * 64, 1);
      env.run_until([write] { return write->aw_done; }, 100, "the younger AW");
      env.run_until([&] { return !acquires_of(fabric->acquires, write_line).empty(); }, 100,
                    "the ClaimUnique of the younger write");
    }
    env.run(4);
    uint32_t replays = env.csr_read(TCB_CNT_REPLAYS);
    uint64_t shared_snoops = env.home.stats.shared_snoops;

    // Give the read its tracker
    const Cycle restored = Log::cycle;
    env.csr_write(TCB_RESV_RD, resv_reset);
    env.run_until([&] { return !acquires_of(fabric->read_acquires, read_line).empty(); }, 200, "the ReadShared of L");
    const AcquireRecord first_read = *acquires_of(fabric->read_acquires, read_line).front();

    // Queue a CPU store to L behind the ReadShared. The home then snoops L in
    // the cycle after it takes the read's CompAck, the earliest it may.
    Line kept = env.ref.value(read_line);
    size_t snoops = fabric->snoops.size();
    cpu_store(env, 1, read_line, 0xffull);
    Cycle acked = kNever;
    for (const auto& a : side->compacks)
      if (a.first == first_read.txn && a.second > first_read.sent && acked == kNever) acked = a.second;
    const FabricProbe::SnoopAnswer* snoop = nullptr;
    for (size_t k = snoops; k < fabric->snoops.size(); ++k)
      if (fabric->snoops[k].line == read_line && !snoop) snoop = &fabric->snoops[k];

    // Check that the case was reached
    Cycle claim = first_sent(acquires_of(fabric->acquires, write_line));
    info("round %d: AR of L at cycle %llu, AW of line 0x%llx at %s, its ClaimUnique at %s; RESV_RD restored at %s, "
         "ReadShared of L at %s, CompAck at %s, RVALID %s",
         round, (unsigned long long)ar, (unsigned long long)write_line,
         write ? offset(write->aw_cycle, ar).c_str() : "none", offset(claim, ar).c_str(),
         offset(restored, ar).c_str(), offset(first_read.sent, ar).c_str(), offset(acked, ar).c_str(),
         offset(side->first_rvalid, ar).c_str());
    bool write_ok = !write || (write->aw_cycle == ar + 2 && claim != kNever && claim < restored);
    if (!write_ok || first_read.sent <= restored || acked == kNever || !snoop || snoop->asked <= acked ||
        read->done) {
      fail("round %d: the stimulus missed the case: expected %sL's ReadShared after RESV_RD was restored, and the "
           "store's snoop after the read's CompAck with R stalled",
           round, write ? "the younger AW 2 cycles after the AR, its ClaimUnique before RESV_RD was restored, " : "");
      return;
    }
    const Cycle asked = snoop->asked;
    const Cycle snooped = snoop->answered;
    const bool answered_data = snoop->data;
    const bool met_copy = env.home.stats.shared_snoops > shared_snoops;
    uint32_t replays_after = env.csr_read(TCB_CNT_REPLAYS);

    // Raise RREADY and wait for R, then for everything else
    env.axi.rready_prob = 1.0;
    const Cycle raised = Log::cycle;
    info("round %d: snoop of L at %s answered %s at %s, %s; CNT_REPLAYS %u then %u, RREADY raised at %s", round,
         offset(asked, ar).c_str(), answered_data ? "SnpRespData" : "SnpRespI", offset(snooped, ar).c_str(),
         met_copy ? "before the read's CleanEvict" : "after the read's CleanEvict", replays, replays_after,
         offset(raised, ar).c_str());
    env.run_until([read] { return read->done; }, kWriteHeld + 2000, "R of L");
    env.wait_axi_idle(kWriteHeld + 2000);

    // Count the ReadShareds of L, and the CleanEvicts of its first copy after the snoop
    std::vector<const AcquireRecord*> reads_of_line = acquires_of(fabric->read_acquires, read_line);
    Cycle second_read = reads_of_line.size() > 1 ? reads_of_line[1]->sent : kNever;
    int evicts = 0;
    for (const auto& e : side->clean_evicts)
      evicts += e.first == read_line && e.second > snooped && e.second < second_read;
    Cycle granted = first_answer(acquires_of(fabric->acquires, write_line));
    info("round %d: R of L at %s, younger write granted at %s; %zu ReadShared of L, %d CleanEvict of its first copy "
         "after the snoop",
         round, offset(read->first_r_cycle, ar).c_str(), offset(granted, ar).c_str(), reads_of_line.size(), evicts);

    // Check that the read kept its data, since it has no older write
    if (answered_data) findings.add("round %d, %s: expected SnpRespI, observed SnpRespData", round, stimulus);
    if (replays_after != replays)
      findings.add("round %d, %s: expected CNT_REPLAYS to stay %u, observed %u", round, stimulus, replays,
                   replays_after);
    if (reads_of_line.size() != 1)
      findings.add("round %d, %s: expected one ReadShared of L, observed %zu", round, stimulus, reads_of_line.size());
    if (evicts)
      findings.add("round %d, %s: expected no CleanEvict of L after the snoop, observed %d", round, stimulus, evicts);

    // Allow R 8 cycles after RREADY rises, since its data is in and no other read is outstanding
    const uint64_t kRBound = 8;
    std::string grant_text = write ? " and before the younger write's Grant at " + offset(granted, ar) : "";
    if (read->first_r_cycle - raised > kRBound || (write && read->last_r_cycle >= granted))
      findings.add("round %d, %s: expected R within %llu cycles of RREADY at %s%s, observed R at %s", round, stimulus,
                   (unsigned long long)kRBound, offset(raised, ar).c_str(), grant_text.c_str(),
                   offset(read->first_r_cycle, ar).c_str());
    if (read->failed() || read->lines[0].data != kept)
      findings.add("round %d, %s: expected OKAY and the data of L before the store, observed %s:%s", round, stimulus,
                   read->failed() ? "SLVERR" : "OKAY", diff_lines(read->lines[0].data, kept).c_str());
    if (write && write->bresp != RESP_OKAY) findings.add("round %d: the younger write answered SLVERR", round);
  }

  env.home.acquire_hook = nullptr;
  env.finish();
  findings.report("read_no_fence_snooped");
}

}  // namespace tb
