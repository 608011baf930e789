// Top-level tests of interface rules at the ports
#include <algorithm>
#include <cstdarg>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "atomics.h"
#include "probes.h"

namespace tb {

namespace {

constexpr uint64_t kSpecLine = 0x7A000000ull >> 6;

std::vector<int> distinct_ids(Rng& rng, int count, int except = -1) {
  std::vector<int> ids;
  while (int(ids.size()) < count) {
    int id = int(rng.range(0, 255));
    if (id != except && std::find(ids.begin(), ids.end(), id) == ids.end()) ids.push_back(id);
  }
  return ids;
}

std::string id_list(const std::vector<int>& order) {
  std::string text;
  char item[8];
  for (int id : order) {
    snprintf(item, sizeof item, " %02x", id);
    text += item;
  }
  return text;
}

// Every ID of the order was ready from the start, so between two turns of
// one ID each other ID that still has work is served exactly once
void check_turns(const std::vector<int>& order, const char* what, Findings& findings) {
  std::map<int, size_t> last;
  for (size_t k = 0; k < order.size(); ++k) last[order[k]] = k;
  size_t found = 0;
  for (size_t k = 0; k < order.size() && found < 8; ++k) {
    int id = order[k];
    size_t next = k + 1;
    while (next < order.size() && order[next] != id) ++next;
    if (next == order.size()) continue;
    std::map<int, int> served;
    for (size_t j = k + 1; j < next; ++j) ++served[order[j]];
    for (const auto& other : last) {
      if (other.first == id) continue;
      int times = served[other.first];
      if (times > 1) {
        findings.add("%s: ID 0x%02x served %d times between turns %zu and %zu of ID 0x%02x", what, other.first, times,
                     k, next, id);
        ++found;
      } else if (times == 0 && other.second > next) {
        findings.add("%s: ID 0x%02x, which had a response left, skipped between turns %zu and %zu of ID 0x%02x", what,
                     other.first, k, next, id);
        ++found;
      }
    }
  }
}

// Outputs that differ between two evaluations
std::string changed_outputs(const BridgeOut& a, const BridgeOut& b) {
  std::string names;
  auto add = [&names](bool differs, const char* name) {
    if (differs) names += std::string(names.empty() ? "" : " ") + name;
  };
  auto acq = [](const AcqFlit& x, const AcqFlit& y) {
    return x.valid != y.valid || x.op != y.op || x.txn != y.txn || x.addr != y.addr;
  };
  auto rel = [](const RelFlit& x, const RelFlit& y) {
    return x.valid != y.valid || x.op != y.op || x.txn != y.txn || x.addr != y.addr;
  };
  add(a.awready != b.awready, "s_axi_awready");
  add(a.wready != b.wready, "s_axi_wready");
  add(a.bvalid != b.bvalid, "s_axi_bvalid");
  add(a.bid != b.bid || a.bresp != b.bresp, "s_axi_bid/bresp");
  add(a.arready != b.arready, "s_axi_arready");
  add(a.rvalid != b.rvalid, "s_axi_rvalid");
  add(a.rid != b.rid || a.rresp != b.rresp || a.rlast != b.rlast, "s_axi_rid/rresp/rlast");
  add(a.rdata != b.rdata, "s_axi_rdata");
  add(a.pready != b.pready, "s_apb_pready");
  add(a.prdata != b.prdata, "s_apb_prdata");
  add(a.pslverr != b.pslverr, "s_apb_pslverr");
  add(acq(a.wacq, b.wacq), "m_req_wacq");
  add(acq(a.racq, b.racq), "m_req_racq");
  add(rel(a.wrel, b.wrel), "m_req_wrel");
  add(rel(a.rrel, b.rrel), "m_req_rrel");
  for (int k = 0; k < 2; ++k)
    add(a.ack_valid[k] != b.ack_valid[k] || a.ack_txn[k] != b.ack_txn[k], k ? "m_rsp_ack1" : "m_rsp_ack0");
  add(a.snprsp_valid != b.snprsp_valid || a.snprsp_op != b.snprsp_op || a.snprsp_id != b.snprsp_id, "m_rsp_snp");
  add(a.mdat_valid != b.mdat_valid || a.mdat_kind != b.mdat_kind || a.mdat_id != b.mdat_id ||
          a.mdat_data != b.mdat_data || a.mdat_be != b.mdat_be,
      "m_dat");
  add(a.snp_credit != b.snp_credit, "s_snp_credit");
  add(a.rsp_credit != b.rsp_credit, "s_rsp_credit");
  add(a.datin_credit != b.datin_credit, "s_dat_credit");
  add(a.irq != b.irq, "irq");
  return names;
}

// The same outputs with the ready, valid and credit outputs and irq forced low
BridgeOut gated(const BridgeOut& o) {
  BridgeOut g = o;
  g.awready = g.wready = g.bvalid = g.arready = g.rvalid = g.pready = false;
  g.wacq.valid = g.racq.valid = g.wrel.valid = g.rrel.valid = false;
  g.ack_valid[0] = g.ack_valid[1] = false;
  g.snprsp_valid = g.mdat_valid = false;
  g.snp_credit = g.rsp_credit = g.datin_credit = 0;
  g.irq = false;
  return g;
}

enum InputGroup { IN_AW, IN_W, IN_B, IN_AR, IN_R, IN_APB, IN_CREDIT, IN_SNOOP, IN_RSP, IN_DAT, IN_GROUPS };

const char* const kGroupNames[IN_GROUPS + 1] = {"AW",          "W",        "BREADY",      "AR",
                                                "RREADY",      "APB",      "credit returns", "snoop in",
                                                "response in", "data in",  "every input"};

Line random_line(Rng& rng) {
  Line l;
  for (int b = 0; b < kLineBytes; b += 8) {
    uint64_t v = rng.next();
    for (int k = 0; k < 8; ++k) l[b + k] = uint8_t(v >> (8 * k));
  }
  return l;
}

// New values for one group of inputs; every valid and ready input is inverted
void scramble(BridgeIn& in, int group, Rng& rng) {
  switch (group) {
    case IN_AW:
      in.awid = uint8_t(rng.next());
      in.awaddr = rng.next() & ((1ull << 48) - 1);
      in.awlen = uint8_t(rng.next());
      in.awsize = uint8_t(rng.range(0, 7));
      in.awburst = uint8_t(rng.range(0, 3));
      in.awlock = rng.chance(0.5);
      in.awcache = uint8_t(rng.range(0, 15));
      in.awprot = uint8_t(rng.range(0, 7));
      in.awqos = uint8_t(rng.range(0, 15));
      in.awuser = uint8_t(rng.next());
      in.awvalid = !in.awvalid;
      break;
    case IN_W:
      in.wdata = random_line(rng);
      in.wstrb = rng.next();
      in.wlast = !in.wlast;
      in.wvalid = !in.wvalid;
      break;
    case IN_B:
      in.bready = !in.bready;
      break;
    case IN_AR:
      in.arid = uint8_t(rng.next());
      in.araddr = rng.next() & ((1ull << 48) - 1);
      in.arlen = uint8_t(rng.next());
      in.arsize = uint8_t(rng.range(0, 7));
      in.arburst = uint8_t(rng.range(0, 3));
      in.arlock = rng.chance(0.5);
      in.arcache = uint8_t(rng.range(0, 15));
      in.arprot = uint8_t(rng.range(0, 7));
      in.arqos = uint8_t(rng.range(0, 15));
      in.aruser = uint8_t(rng.next());
      in.arvalid = !in.arvalid;
      break;
    case IN_R:
      in.rready = !in.rready;
      break;
    case IN_APB:
      in.psel = !in.psel;
      in.penable = !in.penable;
      in.pwrite = !in.pwrite;
      in.paddr = uint16_t(rng.range(0, 0xfff));
      in.pwdata = uint32_t(rng.next());
      in.pstrb = uint8_t(rng.range(0, 15));
      in.pprot = uint8_t(rng.range(0, 7));
      break;
    case IN_CREDIT:
      in.acq_credit = uint8_t(rng.range(0, 3));
      in.rel_credit = uint8_t(rng.range(0, 3));
      in.ack_credit = uint8_t(rng.range(0, 3));
      in.snprsp_credit = uint8_t(rng.range(0, 1));
      in.dat_credit = uint8_t(rng.range(0, 1));
      break;
    case IN_SNOOP:
      in.snp_valid = !in.snp_valid;
      in.snp_op = uint8_t(rng.range(0, 1));
      in.snp_id = uint8_t(rng.next());
      in.snp_addr = rng.next() & ((1ull << 42) - 1);
      break;
    case IN_RSP:
      for (int k = 0; k < 2; ++k) {
        in.rsp_valid[k] = !in.rsp_valid[k];
        in.rsp_op[k] = uint8_t(rng.range(0, 7));
        in.rsp_txn[k] = uint8_t(rng.next());
      }
      break;
    case IN_DAT:
      in.dat_valid = !in.dat_valid;
      in.dat_txn = uint8_t(rng.next());
      in.dat_status = !in.dat_status;
      in.dat_data = random_line(rng);
      break;
  }
}

// Step until no AW or AR has been accepted for quiet cycles
bool settle(Env& env, uint64_t quiet, uint64_t max_cycles, const char* what) {
  Cycle start = Log::cycle;
  Cycle changed = Log::cycle;
  uint64_t aw = env.axi.aw_count(), ar = env.axi.ar_count();
  while (Log::cycle - changed < quiet) {
    if (Log::cycle - start > max_cycles) {
      fail("timed out after %llu cycles waiting for %s to settle", (unsigned long long)max_cycles, what);
      return false;
    }
    env.step();
    if (env.axi.aw_count() != aw || env.axi.ar_count() != ar) {
      aw = env.axi.aw_count();
      ar = env.axi.ar_count();
      changed = Log::cycle;
    }
  }
  return true;
}

// Hold BREADY high for one cycle in which BVALID is high
bool take_one_b(Env& env) {
  if (!env.run_until([&env] { return env.last_out.bvalid; }, 5000, "BVALID")) return false;
  uint64_t before = env.axi.b_count();
  env.axi.bready_prob = 1.0;
  env.step();
  env.axi.bready_prob = 0.0;
  if (env.axi.b_count() != before + 1) fail("BREADY held high for one cycle took no B");
  return !Log::failed;
}

}  // namespace

// B of several IDs, every one ready before BREADY rises, leave round robin by
// ID and in AW order within an ID. Half the rounds pace BREADY.

TB_TEST(b_round_robin, 600000) {
  env.reset(4);
  env.set_window(4);
  Findings findings;
  std::vector<int> order;
  bool recording = false;
  env.monitor = [&](const BridgeIn& in, const BridgeOut& out) {
    if (recording && out.bvalid && in.bready) order.push_back(out.bid);
  };
  uint64_t line = kSpecLine;
  int rounds = int(args.get_int("rounds", 8));
  for (int round = 0; round < rounds && !Log::failed; ++round) {
    std::vector<int> ids = distinct_ids(env.rng, int(env.rng.range(3, 8)));
    std::map<int, int> count;
    int most = 0;
    for (int id : ids) most = std::max(most, count[id] = int(env.rng.range(1, 6)));

    // Queue the bursts with BREADY low, the IDs interleaved
    env.axi.bready_prob = 0.0;
    uint32_t commits = env.csr_read(TCB_CNT_COMMITS);
    uint64_t beats = env.axi.w_count();
    uint32_t ops = 0;
    std::map<int, std::vector<AxiWrite*>> bursts;
    for (int k = 0; k < most; ++k)
      for (int id : ids) {
        if (k >= count[id]) continue;
        int lines = int(env.rng.range(1, 3));
        bursts[id].push_back(env.axi.write_lines(id, line * 64, lines));
        line += uint64_t(lines);
        ops += uint32_t(lines);
      }

    // Wait until every line op is visible and every W beat taken
    Cycle start = Log::cycle;
    while (env.csr_read(TCB_CNT_COMMITS) - commits < ops || env.axi.w_count() - beats < ops) {
      if (Log::cycle - start > 20000) {
        fail("round %d: %u line ops not committed after 20000 cycles", round, ops);
        break;
      }
      env.run(16);
    }
    if (Log::failed) break;
    env.run(50);

    // Release B and record the order of IDs
    double pace = round % 2 ? 0.5 : 1.0;
    order.clear();
    recording = true;
    env.axi.bready_prob = pace;
    if (!env.wait_axi_idle(20000)) break;
    recording = false;
    info("round %d: %zu IDs, %zu B with BREADY %.1f, ID order%s", round, ids.size(), order.size(), pace,
         id_list(order).c_str());
    char what[32];
    snprintf(what, sizeof what, "round %d", round);
    check_turns(order, what, findings);
    for (auto& entry : bursts)
      for (size_t k = 0; k < entry.second.size(); ++k) {
        AxiWrite* w = entry.second[k];
        if (w->bresp != RESP_OKAY) findings.add("round %d: burst %zu of ID 0x%02x answered SLVERR", round, k, entry.first);
        if (k && w->b_cycle <= entry.second[k - 1]->b_cycle)
          findings.add("round %d: burst %zu of ID 0x%02x answered before burst %zu", round, k, entry.first, k - 1);
      }
  }
  env.monitor = nullptr;
  env.axi.bready_prob = 1.0;
  env.finish();
  findings.report("b_round_robin");
}

// Reads of several IDs, every one ready before RREADY rises. A 256-beat burst
// is returned first, so that R is busy with it while the other bursts become
// ready. The last two rounds use one-beat bursts only, and +ids=<n> sets the
// number of IDs besides the long burst's. With gaps set, RREADY stays high
// and every cycle without a beat is reported, else the order of IDs is
// checked and half the rounds pace RREADY.

static void r_turns_run(Env& env, const Args& args, bool gaps) {
  env.axi.reads_built = true;
  HomeConfig& c = env.home.config;
  c.data_latency = {20, 60};
  c.request_delay = {0, 2};
  env.reset(4);
  auto cap = capture_r(env);
  Findings findings;
  uint64_t line = kSpecLine + 0x4000;
  int rounds = int(args.get_int("rounds", 8));
  for (int round = 0; round < rounds && !Log::failed; ++round) {
    bool single = round >= rounds - 2;
    env.axi.rready_prob = 0.0;
    uint64_t data_before = env.home.stats.read_data;

    // Queue the long burst, 4 line ops of 64 one-byte beats, and wait for its data
    int lead = int(env.rng.range(0, 255));
    AxiRead* leader = env.axi.read(lead, line * 64, 255, 0, BURST_INCR, 0);
    line += 4;
    uint64_t ops = leader->spec.ops.size();
    if (!env.run_until([&] { return env.home.stats.read_data - data_before >= ops; }, 5000, "the long burst's data"))
      break;

    // Queue bursts of 1 to 8 beats on several IDs, interleaved
    int fixed_ids = int(args.get_int("ids", 0));
    std::vector<int> ids = distinct_ids(env.rng, fixed_ids ? fixed_ids : int(env.rng.range(3, 8)), lead);
    std::map<int, int> count;
    int most = 0;
    for (int id : ids) most = std::max(most, count[id] = int(env.rng.range(1, single ? 8 : 4)));
    std::vector<AxiRead*> reads;
    for (int k = 0; k < most; ++k)
      for (int id : ids) {
        if (k >= count[id]) continue;
        AxiRead* r;
        if (single) {
          r = env.axi.read(id, line * 64, 0, 6, BURST_INCR, 0);
          line += 1;
        } else if (env.rng.chance(0.5)) {
          r = env.axi.read_lines(id, line * 64, int(env.rng.range(1, 3)));
          line += 3;
        } else {
          r = env.axi.read(id, line * 64 + 16 * env.rng.range(0, 3), int(env.rng.range(0, 7)), 4, BURST_INCR, 0);
          line += 3;
        }
        reads.push_back(r);
        ops += r->spec.ops.size();
      }
    if (!env.run_until([&] { return env.home.stats.read_data - data_before >= ops; }, 20000, "every read's data"))
      break;
    env.run(50);

    // Release R
    double pace = round % 2 && !single && !gaps ? 0.6 : 1.0;
    env.axi.rready_prob = pace;
    size_t first_beat = cap->beats.size();
    if (!env.wait_axi_idle(20000)) break;

    // Bursts leave whole, so their first beats give the order
    reads.insert(reads.begin(), leader);
    std::stable_sort(reads.begin(), reads.end(),
                     [](const AxiRead* a, const AxiRead* b) { return a->first_r_cycle < b->first_r_cycle; });
    std::vector<int> order;
    uint64_t beats = 0;
    for (AxiRead* r : reads) {
      order.push_back(r->id);
      beats += uint64_t(r->len + 1);
      if (r->failed()) findings.add("round %d: read on ID 0x%02x answered SLVERR", round, r->id);
    }
    const std::vector<RBeat>& taken = cap->beats;
    Cycle first = taken[first_beat].cycle;
    Cycle last = taken.back().cycle;
    info("round %d: %zu IDs, %zu bursts, %llu beats in %llu cycles with RREADY %.1f, ID order%s", round, ids.size(),
         reads.size(), (unsigned long long)beats, (unsigned long long)(last - first + 1), pace,
         id_list(order).c_str());
    if (reads.front() != leader)
      findings.add("round %d: the long burst, ready first, did not leave first", round);
    if (!gaps) {
      char what[32];
      snprintf(what, sizeof what, "round %d", round);
      check_turns(order, what, findings);
      continue;
    }

    // Name every cycle without a beat, with the length of the burst before it
    int length = 0;
    for (size_t k = first_beat; k < taken.size(); ++k) {
      const RBeat& b = taken[k];
      if (k > first_beat && b.cycle != taken[k - 1].cycle + 1) {
        const RBeat& a = taken[k - 1];
        std::string ending = a.last ? " ending a burst of " + std::to_string(length) + " beat(s)" : "";
        findings.add("round %d: no R beat for %llu cycle(s) after cycle %llu, between a beat of ID 0x%02x%s and one "
                     "of ID 0x%02x, with every burst ready and RREADY high",
                     round, (unsigned long long)(b.cycle - a.cycle - 1), (unsigned long long)a.cycle, a.id,
                     ending.c_str(), b.id);
      }
      length = b.last ? 0 : length;
      ++length;
    }
  }
  env.axi.rready_prob = 1.0;
  env.finish();
  findings.report(gaps ? "r_beat_per_cycle" : "r_round_robin");
}

// R of several IDs served round robin at burst boundaries

TB_TEST(r_round_robin, 800000) { r_turns_run(env, args, false); }

// One R beat per cycle with RREADY high, also when every burst is one beat long

TB_TEST(r_beat_per_cycle, 800000) { r_turns_run(env, args, true); }

// No output depends combinationally on an input other than rst_n. In every
// cycle the inputs of one group, or of all groups, are replaced and the
// outputs must not move. With rst_n taken low instead, the ready, valid and
// credit outputs and irq must fall and every other output must hold.

TB_TEST(no_comb_path, 600000) {
  env.axi.reads_built = true;
  env.axi.atomics_built = true;
  randomize_fabric(env, false);
  env.reset(4);
  Rng scramble_rng(args.get_int("seed", 1) * 7919 + 13);
  std::map<std::string, std::pair<uint64_t, Cycle>> moved;
  uint64_t checks = 0, reset_checks = 0;
  auto note = [&moved](const std::string& what) {
    auto& entry = moved[what];
    if (entry.first++ == 0) {
      entry.second = Log::cycle;
      info("%s at cycle %llu", what.c_str(), (unsigned long long)Log::cycle);
    }
  };
  env.monitor = [&](const BridgeIn& in, const BridgeOut& out) {
    // Replace one group of inputs, or every group in one cycle of eight
    int group = scramble_rng.chance(0.125) ? IN_GROUPS : int(scramble_rng.range(0, IN_GROUPS - 1));
    BridgeIn other = in;
    for (int g = 0; g < IN_GROUPS; ++g)
      if (group == IN_GROUPS || g == group) scramble(other, g, scramble_rng);
    BridgeOut after;
    env.dut.evaluate(other, after);
    ++checks;
    std::string names = changed_outputs(out, after);
    if (!names.empty()) note(std::string(kGroupNames[group]) + " moves " + names);

    // Take rst_n low with the inputs of the cycle
    if (in.rst_n) {
      BridgeIn held = in;
      held.rst_n = false;
      env.dut.evaluate(held, after);
      ++reset_checks;
      names = changed_outputs(gated(out), after);
      if (!names.empty()) note("rst_n low gives " + names);
    }

    // Restore the inputs of the cycle
    env.dut.evaluate(in, after);
    if (!changed_outputs(out, after).empty()) fail("the outputs differ after the inputs of the cycle were restored");
  };

  // Writes, reads and atomics with CPU traffic and register accesses, then a reset and again
  Traffic t;
  t.ids = {0, 1, 2, 3, 9, 64, 65, 130, 200};
  t.region_line = kSpecLine + 0x8000;
  t.region_lines = 48;
  t.ns_line = kSpecLine + 0x8100;
  t.ns_lines = 8;
  env.home.config.cpus = 2;
  env.home.config.cpu_lines.clear();
  for (int l = 0; l < t.region_lines; ++l) env.home.config.cpu_lines.push_back(t.region_line + l);
  int bursts = int(args.get_int("bursts", 400));
  const uint16_t registers[] = {TCB_STATUS, TCB_CNT_COMMITS, TCB_CNT_SNOOPS, TCB_STREAM_ERR_LO, TCB_WINDOW};
  for (int phase = 0; phase < 2 && !Log::failed; ++phase) {
    randomize_axi(env);
    env.axi.rready_prob = 0.7;
    env.home.config.cpu_op_prob = 0.03;
    env.set_window(uint32_t(env.rng.range(0, 24)));
    for (int b = 0; b < bursts; ++b) {
      if (env.rng.chance(0.6))
        random_write(env, t);
      else
        random_read(env, t);
      if (b % 20 == 7) {
        uint64_t target = t.region_line + env.rng.range(0, t.region_lines - 1);
        int offset = 8 * int(env.rng.range(0, 7));
        device_atomic(env, t.ids[b % t.ids.size()], target * 64 + offset, ATOP_ADD, 8,
                      atomic_wdata(ATOP_ADD, offset, 8, env.rng.next()));
      }
    }
    while (!env.axi.idle() && !Log::failed) {
      if (env.apb.idle()) {
        if (env.rng.chance(0.3))
          env.apb.write(TCB_WINDOW, uint32_t(env.rng.range(0, 24)));
        else
          env.apb.read(registers[env.rng.range(0, 4)]);
      }
      env.run(int(env.rng.range(1, 40)));
    }
    env.home.config.cpu_op_prob = 0.0;
    env.run_until([&] { return env.home.cpus_idle() && env.apb.idle(); }, 50000, "the CPU agents and APB");
    info("phase %d: %llu cycles checked, %llu with rst_n low taken", phase, (unsigned long long)checks,
         (unsigned long long)reset_checks);
    if (phase == 0) {
      env.finish();
      env.reset(3);
    }
  }
  env.finish();
  env.monitor = nullptr;
  printf("measure: no_comb_path: %llu cycles with inputs replaced, %llu with rst_n taken low, %zu paths found\n",
         (unsigned long long)checks, (unsigned long long)reset_checks, moved.size());
  if (!moved.empty() && !Log::failed) {
    auto first = moved.begin();
    fail("%zu input-to-output paths, first: %s (%llu cycles, from cycle %llu)", moved.size(), first->first.c_str(),
         (unsigned long long)first->second.first, (unsigned long long)first->second.second);
  }
}

// With BREADY low, exactly NUM_WT + 3 bursts are accepted and not answered:
// the burst table, two in the AW skid buffer and one in the B register. Each
// B taken lets exactly one more AW in.

TB_TEST(aw_accept_limit, 400000) {
  env.reset(4);
  env.set_window(4);
  const uint64_t limit = uint64_t(env.dut.num_wt()) + 3;
  env.axi.bready_prob = 0.0;
  uint64_t line = kSpecLine + 0xC000;
  std::vector<AxiWrite*> writes;
  for (uint64_t k = 0; k < limit + 24; ++k) {
    int lines = int(env.rng.range(1, 2));
    writes.push_back(env.axi.write_lines(int(k % 64), line * 64, lines));
    line += uint64_t(lines);
  }
  if (!settle(env, 1500, 60000, "AW")) return;

  // The two bursts in the skid buffer are not split yet, so only their W beats may wait
  uint64_t beats = 0;
  uint64_t held = env.axi.aw_count() - env.axi.b_count();
  for (uint64_t k = 0; k + 2 < env.axi.aw_count(); ++k) beats += uint64_t(writes[k]->spec.len + 1);
  info("%llu bursts accepted with BREADY low, %llu W beats taken, %llu of them needed by the split bursts",
       (unsigned long long)held, (unsigned long long)env.axi.w_count(), (unsigned long long)beats);
  Findings findings;
  if (env.axi.w_count() < beats) findings.add("W beats of split bursts were not all taken");
  if (held != limit)
    findings.add("%llu bursts accepted and not answered with BREADY low, expected NUM_WT + 3 = %llu",
                 (unsigned long long)held, (unsigned long long)limit);

  // Take one B at a time
  for (int k = 0; k < 8 && !Log::failed; ++k) {
    if (!take_one_b(env) || !settle(env, 600, 20000, "AW")) return;
    held = env.axi.aw_count() - env.axi.b_count();
    if (held != limit)
      findings.add("after B %d, %llu bursts accepted and not answered, expected %llu", k + 1,
                   (unsigned long long)held, (unsigned long long)limit);
  }
  env.axi.bready_prob = 1.0;
  env.wait_axi_idle(50000);
  env.finish();
  findings.report("aw_accept_limit");
}

// With RREADY low, ARs stop once the R order table is down to one free entry:
// NUM_RT - 1 entries, and up to two ARs waiting in ingress. An entry is held
// until the last R beat of its read has been issued, and beats may wait in
// the R output stages, so every read has 64 one-byte beats and none can be
// issued whole while RREADY is low. RESV_RD is cleared so that every read
// finds a tracker. Each read taken lets ARs in again.

TB_TEST(ar_accept_limit, 400000) {
  env.axi.reads_built = true;
  env.reset(4);
  env.csr_write(TCB_RESV_RD, 0);
  const uint64_t entries = uint64_t(env.dut.num_rt()) - 1;
  Findings findings;
  env.axi.rready_prob = 0.0;
  uint64_t line = kSpecLine + 0x10000;
  std::vector<AxiRead*> reads;
  for (uint64_t k = 0; k < entries + 24; ++k)
    reads.push_back(env.axi.read(int(k % 64), (line + k) * 64, 63, 0, BURST_INCR, 0));
  if (!settle(env, 1500, 60000, "AR")) return;
  uint64_t accepted = env.axi.ar_count();
  info("%llu ARs accepted with RREADY low", (unsigned long long)accepted);
  if (accepted < entries || accepted > entries + 2)
    findings.add("%llu ARs accepted with RREADY low, expected NUM_RT - 1 = %llu with entries and at most two more "
                 "waiting",
                 (unsigned long long)accepted, (unsigned long long)entries);

  // Take one read at a time, whichever R serves
  std::string text;
  auto finished = [&reads] {
    return uint64_t(std::count_if(reads.begin(), reads.end(), [](const AxiRead* r) { return r->done; }));
  };
  for (uint64_t done = 1; done <= 8 && !Log::failed; ++done) {
    env.axi.rready_prob = 1.0;
    if (!env.run_until([&] { return finished() == done; }, 5000, "a read")) return;
    env.axi.rready_prob = 0.0;
    if (!settle(env, 600, 20000, "AR")) return;
    uint64_t held = env.axi.ar_count() - done;
    text += " " + std::to_string(held);
    if (held < entries || held > entries + 2)
      findings.add("after %llu reads, %llu ARs accepted and not answered, expected %llu to %llu", (unsigned long long)done,
                   (unsigned long long)held, (unsigned long long)entries, (unsigned long long)(entries + 2));
  }
  info("ARs accepted and not answered after each of 8 reads:%s", text.c_str());
  if (env.axi.ar_count() < accepted + 6)
    findings.add("only %llu more ARs accepted after 8 reads", (unsigned long long)(env.axi.ar_count() - accepted));
  env.axi.rready_prob = 1.0;
  env.wait_axi_idle(50000);
  env.finish();
  findings.report("ar_accept_limit");
}

// An AW and an AR accepted in one cycle: the AW is older for per-ID R order
// (an atomic and a read of its line on one ID), for chain order (a write and a
// read of one line on two streams) and for stream order (two IDs of one stream)

TB_TEST(aw_ar_same_cycle, 400000) {
  env.axi.reads_built = true;
  env.axi.atomics_built = true;
  env.reset(4);
  env.set_window(uint32_t(env.rng.range(0, 32)));
  auto cap = capture_r(env);
  std::map<uint64_t, Cycle> writeback, read_shared;
  auto previous = env.monitor;
  env.monitor = [&, previous](const BridgeIn& in, const BridgeOut& out) {
    if (previous) previous(in, out);
    if (out.wrel.valid && out.wrel.op == REL_WRITE_BACK && !writeback.count(out.wrel.addr))
      writeback[out.wrel.addr] = Log::cycle;
    if (out.racq.valid && out.racq.op == ACQ_READ_SHARED && !read_shared.count(out.racq.addr))
      read_shared[out.racq.addr] = Log::cycle;
  };
  Findings findings;
  const char* const kinds[] = {"atomic and read on one ID", "write and read on two streams",
                               "write and read on two IDs of one stream"};
  int reached[3] = {0, 0, 0};
  int missed = 0;
  int rounds = int(args.get_int("rounds", 30));
  for (int round = 0; round < rounds && !Log::failed; ++round) {
    int kind = round % 3;
    uint64_t line = kSpecLine + 0x14000 + uint64_t(round);
    Line before = env.ref.value(line);
    Line want{};
    AxiWrite* w = nullptr;
    AxiRead* r = nullptr;
    size_t atomic_beat = 0;
    int id = int(env.rng.range(0, 255));

    // Offer both in one cycle on idle ports
    if (kind == 0) {
      int offset = 8 * int(env.rng.range(0, 7));
      Line wdata = atomic_wdata(ATOP_ADD, offset, 8, env.rng.next());
      atomic_beat = cap->count(id);
      w = device_atomic(env, id, line * 64 + offset, ATOP_ADD, 8, wdata);
      r = env.axi.read(id, line * 64, 1, 5, BURST_INCR, 0);
      want = atomic_apply(ATOP_ADD, offset, 8, wdata, before);
    } else {
      int read_id = kind == 1 ? (id & ~63) | ((id + int(env.rng.range(1, 63))) & 63) : id ^ 64;
      w = env.axi.write(id, line * 64, 0, 6, BURST_INCR, 0, round % 2 ? STROBE_RANDOM : STROBE_FULL);
      r = env.axi.read(read_id, line * 64, 0, 6, BURST_INCR, 0);
      want = merge(before, w->spec.ops[0].data, w->spec.ops[0].mask);
    }
    if (!env.wait_axi_idle(20000)) break;
    if (w->aw_cycle != r->ar_cycle) {
      ++missed;
      info("round %d: AW at cycle %llu and AR at %llu, not one cycle", round, (unsigned long long)w->aw_cycle,
           (unsigned long long)r->ar_cycle);
      continue;
    }
    ++reached[kind];

    // The read sees the AW's write, and R keeps the atomic first
    if (w->bresp != RESP_OKAY || r->failed()) findings.add("round %d: %s answered SLVERR", round, kinds[kind]);
    if (r->lines[0].data != want)
      findings.add("round %d: %s, the read misses the write accepted with it:%s", round, kinds[kind],
                   diff_lines(r->lines[0].data, want).c_str());
    if (kind == 0) {
      const RBeat* beat = cap->nth(id, atomic_beat);
      if (!beat || beat->cycle > r->first_r_cycle || !beat->last)
        findings.add("round %d: the read on ID 0x%02x left on R ahead of the atomic accepted with it", round, id);
    } else {
      auto wb = writeback.find(line);
      auto rs = read_shared.find(line);
      if (wb == writeback.end() || rs == read_shared.end() || rs->second < wb->second)
        findings.add("round %d: %s, ReadShared at cycle %lld, the write's WriteBack at %lld", round, kinds[kind],
                     rs == read_shared.end() ? -1ll : (long long)rs->second,
                     wb == writeback.end() ? -1ll : (long long)wb->second);
    }
  }
  env.finish();
  printf("measure: aw_ar_same_cycle: %d, %d and %d rounds in one cycle, %d not\n", reached[0], reached[1], reached[2],
         missed);
  findings.report("aw_ar_same_cycle");
  for (int k = 0; k < 3 && !Log::failed; ++k)
    if (reached[k] < rounds / 6) fail("only %d rounds of %s had the AW and AR in one cycle", reached[k], kinds[k]);
}

// A STREAM_MAP write takes effect at the end of its access, so an AW in that
// cycle still uses the old stream. One ID is moved between a clean stream and
// one in the error state, with AWs from its setup cycle to two cycles after
// the access, and the stream of each AW is told by its BRESP.

TB_TEST(stream_map_same_cycle, 400000) {
  env.reset(4);
  env.ref.faults_expected = true;
  env.set_window(4);
  Findings findings;
  int in_access = 0, after_access = 0;
  uint64_t line = kSpecLine + 0x18000;
  int rounds = int(args.get_int("rounds", 6));
  for (int round = 0; round < rounds && !Log::failed; ++round) {
    int bad = int(env.rng.range(0, 63));
    int good = (bad + int(env.rng.range(1, 63))) % 64;
    std::vector<int> ids = distinct_ids(env.rng, 2);
    int id = ids[0], culprit = ids[1];
    env.set_stream(id, good);
    env.set_stream(culprit, bad);

    // Fail a write of the bad stream
    uint64_t failing = line++;
    env.home.acquire_hook = [failing](const RequestInfo& r, Decision& d) {
      if (r.line != failing) return false;
      d.answer = Answer::ERROR;
      return true;
    };
    AxiWrite* f = env.axi.write_lines(culprit, failing * 64, 1);
    if (!wait_b(env, f, 20000)) break;
    env.home.acquire_hook = nullptr;
    if (f->bresp != RESP_SLVERR) fail("round %d: the write whose acquire got Error answered OKAY", round);
    if (!(env.read_stream_errors() >> bad & 1)) fail("round %d: stream %d not in the error state", round, bad);

    // Move the ID to the bad stream and back, four AWs around each map write
    for (int step = 0; step < 2 && !Log::failed; ++step) {
      int from = step ? bad : good;
      int to = step ? good : bad;
      uint16_t addr = uint16_t(TCB_STREAM_MAP(id));
      int shift = int(TCB_STREAM_MAP_SHIFT(id));
      uint32_t word = env.csr_read(addr);
      word = (word & ~(0xffu << shift)) | (uint32_t(to) << shift);
      std::vector<AxiWrite*> around;
      for (int k = 0; k < 4; ++k) around.push_back(env.axi.write_lines(id, (line++) * 64, 1));
      ApbOp* op = env.apb.write(addr, word);
      op->on_done = [&env, id, to](ApbOp&) { env.ref.set_stream_map(id, to); };
      if (!env.wait_axi_idle(20000)) break;
      for (size_t k = 0; k < around.size(); ++k) {
        AxiWrite* w = around[k];
        long offset = long(w->aw_cycle) - long(op->done_cycle);
        int stream = offset <= 0 ? from : to;
        int want = stream == bad ? RESP_SLVERR : RESP_OKAY;
        in_access += offset == 0;
        after_access += offset == 1;
        if (w->bresp != want)
          findings.add("round %d: AW %ld cycles from the access that maps ID 0x%02x from stream %d to %d answered %s, "
                       "expected %s for stream %d",
                       round, offset, id, from, to, w->bresp == RESP_OKAY ? "OKAY" : "SLVERR",
                       want == RESP_OKAY ? "OKAY" : "SLVERR", stream);
      }
    }
    env.clear_stream_errors(1ull << bad);
  }
  env.finish();
  printf("measure: stream_map_same_cycle: %d AWs in the access cycle of a map write, %d in the cycle after\n",
         in_access, after_access);
  findings.report("stream_map_same_cycle");
  if (!Log::failed && (in_access < rounds || after_access < rounds))
    fail("only %d AWs fell in the access cycle and %d in the cycle after", in_access, after_access);
}

// No W beat is taken earlier than 3 cycles after the AW of its burst, with W
// offered ahead of AW, for the first burst after reset as well

TB_TEST(w_after_aw, 300000) {
  env.axi.reads_built = true;
  env.axi.atomics_built = true;
  env.reset(4);
  std::deque<std::pair<Cycle, int>> bursts;
  Findings findings;
  uint64_t checked = 0, first_after_reset = 0;
  Cycle least = kNever;
  env.monitor = [&](const BridgeIn& in, const BridgeOut& out) {
    if (!in.rst_n) {
      bursts.clear();
      return;
    }
    if (in.awvalid && out.awready) bursts.push_back({Log::cycle, int(in.awlen) + 1});
    if (!(in.wvalid && out.wready)) return;
    if (bursts.empty()) {
      findings.add("W beat taken at cycle %llu with no burst waiting for data", (unsigned long long)Log::cycle);
      return;
    }
    std::pair<Cycle, int>& b = bursts.front();
    Cycle gap = Log::cycle - b.first;
    least = std::min(least, gap);
    ++checked;
    first_after_reset += b.first == env.first_cycle;
    if (gap < 3)
      findings.add("W beat taken %llu cycles after the AW of its burst at cycle %llu", (unsigned long long)gap,
                   (unsigned long long)b.first);
    if (--b.second == 0) bursts.pop_front();
  };
  uint64_t base = kSpecLine + 0x1C000;
  int rounds = int(args.get_int("rounds", 12));
  for (int round = 0; round < rounds && !Log::failed; ++round) {
    env.reset(int(env.rng.range(1, 4)));
    env.axi.early_w_prob = 1.0;
    env.axi.wvalid_prob = round % 2 ? 0.7 : 1.0;
    uint64_t line = base + uint64_t(round) * 64;

    // Full lines, narrow beats, FIXED, a refused WRAP and an atomic, offered from the first cycle
    int id = int(env.rng.range(0, 252));
    env.axi.write_lines(id, line * 64, int(env.rng.range(1, 4)));
    env.axi.write(id + 1, (line + 8) * 64 + 4, int(env.rng.range(0, 15)), 2, BURST_INCR, 0, STROBE_RANDOM);
    env.axi.write(id, (line + 12) * 64, int(env.rng.range(0, 7)), 3, BURST_FIXED, 0, STROBE_FULL);
    env.axi.write(id + 2, (line + 16) * 64, 2, 4, BURST_WRAP, 0, STROBE_FULL);
    int offset = 8 * int(env.rng.range(0, 7));
    device_atomic(env, id, (line + 20) * 64 + offset, ATOP_ADD, 8, atomic_wdata(ATOP_ADD, offset, 8, env.rng.next()));
    env.axi.write_lines(id + 3, (line + 24) * 64, 2);
    env.wait_axi_idle(20000);
  }
  env.finish();
  printf("measure: w_after_aw: %llu W beats checked, %llu of them of the first burst after a reset, least %llu "
         "cycles after their AW\n",
         (unsigned long long)checked, (unsigned long long)first_after_reset, (unsigned long long)least);
  findings.report("w_after_aw");
  if (!Log::failed && first_after_reset < uint64_t(rounds)) fail("the first burst after a reset was not checked");
}

}  // namespace tb
