// Fabric home: MESI directory, memory and CPU cache agents
#include "home.h"

#include <algorithm>

#include "tcb_regs.h"

namespace tb {

namespace {

const char* cpu_name(int cpu) {
  static const char* names[] = {"cpu0", "cpu1", "cpu2", "cpu3", "cpu4", "cpu5", "cpu6", "cpu7"};
  return names[cpu & 7];
}

const char* class_name(int cls) {
  static const char* names[] = {"acquire", "release", "CompAck", "snoop response", "data out"};
  return names[cls];
}

// A withheld answer must leave this long after the latest timeout of its
// request, because every timeout handled ahead of it delays a timeout by a
// cycle and the bridge takes a few cycles to see an answer
constexpr Cycle kTimeoutSlack = 32;

}  // namespace

Home::Home(RefModel& ref, Rng& rng, DataGen& gen) : ref_(ref), rng_(rng), gen_(gen) {}

Home::HomeLine& Home::home_line(uint64_t line) {
  HomeLine& l = lines_[line];
  if (!l.init) {
    l.init = true;
    l.mem = initial_line(line);
  }
  return l;
}

Line Home::coherent_value(uint64_t line) {
  HomeLine& l = home_line(line);
  if (l.owner >= 0) {
    auto it = cpus_[l.owner].cache.find(line);
    if (it != cpus_[l.owner].cache.end() && it->second.state == C_M) return it->second.data;
  }
  return l.mem;
}

bool Home::bridge_holds(uint64_t line) {
  auto it = lines_.find(line);
  return it != lines_.end() && it->second.bridge == B_UNIQUE;
}

// Directed CPU work

void Home::cpu_op(int cpu, CpuOp op) {
  if (int(cpus_.size()) < config.cpus) cpus_.resize(config.cpus);
  cpus_[cpu].ops.push_back(op);
}

bool Home::cpu_idle(int cpu) const {
  if (cpu >= int(cpus_.size())) return true;
  return !cpus_[cpu].busy && cpus_[cpu].ops.empty();
}

bool Home::cpus_idle() const {
  for (size_t c = 0; c < cpus_.size(); ++c)
    if (!cpu_idle(int(c))) return false;
  return true;
}

// Reset of the bridge and the link

void Home::bridge_reset() {
  request_fifo_.clear();
  release_data_order_.clear();
  release_data_.clear();
  ack_fifo_.clear();
  out_rsp_.clear();
  out_dat_.clear();

  // CPU transactions waiting on the bridge go on as if it answered SnpRespI
  std::vector<Txn*> resume;
  for (const OutSnp& s : out_snp_) resume.push_back(s.owner);
  for (const auto& s : snoops_out_) resume.push_back(s.second.owner);
  out_snp_.clear();
  snoops_out_.clear();

  // Bridge transactions are gone
  std::vector<Txn*> dead;
  for (Txn* t : live_)
    if (t->kind == Txn::BRIDGE_ACQ) dead.push_back(t);
  for (Txn* t : dead) {
    HomeLine& l = home_line(t->line);
    auto q = std::find(l.queue.begin(), l.queue.end(), t);
    if (q != l.queue.end()) l.queue.erase(q);
    if (l.active == t) l.active = nullptr;
    live_.erase(t);
    delete t;
  }
  for (auto& entry : lines_) {
    HomeLine& l = entry.second;
    l.bridge = B_NONE;
    l.snoop_data_since_grant = false;
    l.released_by_snoop = false;
  }
  for (Txn* t : resume) {
    if (!live_.count(t)) continue;
    cpu_side(t);
  }
  for (auto& entry : lines_)
    if (!entry.second.active && !entry.second.queue.empty()) {
      Txn* t = entry.second.queue.front();
      entry.second.queue.pop_front();
      begin(t);
    }

  // Both sides start from zero credits
  bridge_credit_snp_ = bridge_credit_rsp_ = bridge_credit_dat_ = 0;
  for (int cls = 0; cls < CC_COUNT; ++cls) {
    given_[cls] = used_[cls] = 0;
    credit_due_[cls].clear();
    stall_until_[cls] = 0;
    pace_interval_[cls] = 0;
    credit_now_[cls] = 0;
    if (config.credits[cls] > 63) fail("home: more than 63 %s credits configured", class_name(cls));
    for (int i = 0; i < config.credits[cls]; ++i) credit_due_[cls].insert(Log::cycle);
  }
  for (int t = 0; t < 256; ++t) {
    txn_busy_[t] = retried_[t] = false;
    ack_owed_[t] = 0;
    grant_cycles_[t].clear();
    last_ack_cycle_[t] = 0;
    attempts_[t] = 0;
  }
  line_acquiring_.clear();
  line_held_view_.clear();
  line_wb_out_.clear();
  wb_txn_line_.clear();
  ns_txn_line_.clear();
  acq_txn_.clear();
  shared_txn_.clear();
  for (ReqAge& a : req_age_) a = ReqAge();
  req_waiting_ = 0;
  req_withheld_ = 0;
  timeout_seen_ = TCB_TIMEOUT_RESET;
  backoff_seen_ = TCB_BACKOFF_RESET;
  apb_setup_seen_ = false;
}

// Outputs to the bridge

void Home::drive(BridgeIn& in, bool reset_active) {
  if (int(cpus_.size()) < config.cpus) cpus_.resize(config.cpus);
  if (reset_active) {
    if (config.junk_credits_in_reset) {
      in.acq_credit = uint8_t(rng_.next() & 3);
      in.rel_credit = uint8_t(rng_.next() & 3);
      in.ack_credit = uint8_t(rng_.next() & 3);
      in.snprsp_credit = uint8_t(rng_.next() & 1);
      in.dat_credit = uint8_t(rng_.next() & 1);
    }
    return;
  }

  // Credit returns, two per cycle on the classes with two slots
  for (int cls = 0; cls < CC_COUNT; ++cls) {
    int limit = cls <= CC_ACK ? 2 : 1;
    if (pace_interval_[cls]) limit = Log::cycle >= pace_next_[cls] ? 1 : 0;
    int n = 0;
    if (Log::cycle >= stall_until_[cls]) {
      while (n < limit && !credit_due_[cls].empty() && *credit_due_[cls].begin() <= Log::cycle) {
        credit_due_[cls].erase(credit_due_[cls].begin());
        ++n;
      }
      if (rng_.chance(config.stall_prob)) stall_until_[cls] = Log::cycle + config.stall_length.draw(rng_);
    }
    if (pace_interval_[cls] && n) pace_next_[cls] = Log::cycle + pace_interval_[cls];
    credit_now_[cls] = uint8_t(n);
  }
  in.acq_credit = credit_now_[CC_ACQ];
  in.rel_credit = credit_now_[CC_REL];
  in.ack_credit = credit_now_[CC_ACK];
  in.snprsp_credit = credit_now_[CC_SNPRSP];
  in.dat_credit = credit_now_[CC_DAT];

  // Snoop
  if (!out_snp_.empty() && bridge_credit_snp_ > 0) {
    int id = int(rng_.next() & 255);
    while (snoops_out_.count(id)) id = (id + 1) & 255;
    OutSnp s = out_snp_.front();
    out_snp_.pop_front();
    --bridge_credit_snp_;
    in.snp_valid = true;
    in.snp_op = 0;
    in.snp_id = uint8_t(id);
    in.snp_addr = s.line;
    snoops_out_[id] = {s.line, Log::cycle, s.owner};
    s.owner->phase = Txn::SNOOP_WAIT;
    ++stats.snoops;
    debug(2, "home: SnpInv id %d line 0x%llx", id, (unsigned long long)s.line);
  }

  // Responses, two per cycle
  int slot = 0;
  for (auto it = out_rsp_.begin(); it != out_rsp_.end() && slot < 2;) {
    if (it->ready > Log::cycle || bridge_credit_rsp_ == 0) {
      ++it;
      continue;
    }
    --bridge_credit_rsp_;
    in.rsp_valid[slot] = true;
    in.rsp_op[slot] = uint8_t(it->op);
    in.rsp_txn[slot] = uint8_t(it->txn);
    ++slot;
    OutRsp r = *it;
    it = out_rsp_.erase(it);
    rsp_sent(r);
  }

  // Data, one per cycle
  for (auto it = out_dat_.begin(); it != out_dat_.end(); ++it) {
    if (it->ready > Log::cycle || bridge_credit_dat_ == 0) continue;
    --bridge_credit_dat_;
    Txn* t = it->owner;
    in.dat_valid = true;
    in.dat_txn = uint8_t(it->txn);
    in.dat_status = it->error;
    in.dat_data = it->error ? gen_.fresh(~0ull, 0) : home_line(t->line).mem;
    bool error = it->error;
    debug(2, "home: %s data txn %d", error ? "Error" : "OK", it->txn);
    out_dat_.erase(it);
    dat_sent(t, error);
    break;
  }
}

void Home::queue_rsp(int op, int txn, Cycle ready, Txn* owner, uint64_t line) {
  OutRsp r;
  r.op = op;
  r.txn = txn;
  r.ready = ready;
  r.owner = owner;
  r.line = line;
  out_rsp_.push_back(r);
}

void Home::granted(Txn* t, uint64_t line, bool timed_out) {
  HomeLine& l = home_line(line);
  if (l.bridge != B_NONE) fail("home: grants line 0x%llx to the bridge twice", (unsigned long long)line);
  l.bridge = t->op == ACQ_READ_SHARED ? B_SHARED : B_UNIQUE;
  if (l.bridge == B_SHARED) shared_txn_[line] = t->txn;
  l.snoop_data_since_grant = false;
  l.released_by_snoop = false;
  line_held_view_.insert(line);
  // CompAcks of one ID are taken in grant order, since an ID may be reused before its CompAck leaves
  ++ack_owed_[t->txn];
  grant_cycles_[t->txn].push_back(Log::cycle);
  acq_txn_[t->txn].push_back(t);
  t->phase = Txn::WAIT_ACK;
  if (l.bridge == B_UNIQUE) ref_.bridge_granted(line, l.mem);
  if (timed_out) ref_.late_answer(t->txn, true);
  check_directory(line);
}

void Home::rsp_sent(const OutRsp& r) {
  debug(2, "home: %s txn %d", rsp_name(r.op), r.txn);
  bool timed_out = answered_after_timeout(r.txn);
  Txn* t = r.owner;
  if (t) {
    // Answer to an acquire
    txn_busy_[r.txn] = false;
    if (--line_acquiring_[t->line] <= 0) line_acquiring_.erase(t->line);
    switch (r.op) {
      case RSP_GRANT:
        ++stats.grants;
        granted(t, t->line, timed_out);
        break;
      case RSP_RETRY:
        ++stats.retries;
        retried_[r.txn] = true;
        retry_cycle_[r.txn] = Log::cycle;
        retry_backoff_[r.txn] = backoff_seen_;
        retry_line_[r.txn] = t->line;
        if (timed_out) ref_.late_answer(t->txn, false);
        finish_txn(t);
        break;
      default:
        ++stats.errors;
        if (timed_out)
          ref_.late_answer(t->txn, false);
        else
          ref_.acquire_failed(r.txn, "Error response");
        finish_txn(t);
        break;
    }
    return;
  }

  // Answer to a release
  txn_busy_[r.txn] = false;
  if (r.op == RSP_WB_ACK) {
    if (--line_wb_out_[r.line] <= 0) line_wb_out_.erase(r.line);
    if (timed_out) ref_.late_answer(r.txn, false);
  } else if (r.op == RSP_NS_COMP) {
    ref_.ns_complete(r.txn);
    if (timed_out) ref_.late_answer(r.txn, false);
  } else if (timed_out) {
    ref_.late_answer(r.txn, false);
  }
}

void Home::dat_sent(Txn* t, bool error) {
  bool timed_out = answered_after_timeout(t->txn);
  txn_busy_[t->txn] = false;
  if (--line_acquiring_[t->line] <= 0) line_acquiring_.erase(t->line);
  if (error) {
    ++stats.errors;
    ++stats.error_data;
    if (timed_out)
      ref_.late_answer(t->txn, false);
    else
      ref_.acquire_failed(t->txn, "Error data");
    finish_txn(t);
    return;
  }
  ++stats.data;
  if (t->txn >= kReadTxnBase) {
    ++stats.read_data;
    ref_.read_data(t->txn);
  }
  if (t->op == ACQ_READ_NO_SNOOP) {
    if (timed_out) ref_.late_answer(t->txn, false);
    finish_txn(t);
    return;
  }
  granted(t, t->line, timed_out);
}

// Inputs from the bridge

void Home::sample(const BridgeIn& in, const BridgeOut& out, bool reset_active) {
  (void)in;
  if (reset_active) return;

  // Every flit needs a credit handed out in an earlier cycle
  int flits[CC_COUNT] = {out.wacq.valid + out.racq.valid, out.wrel.valid + out.rrel.valid,
                         out.ack_valid[0] + out.ack_valid[1], int(out.snprsp_valid), int(out.mdat_valid)};
  for (int cls = 0; cls < CC_COUNT; ++cls) {
    if (used_[cls] + flits[cls] > given_[cls])
      fail("home: bridge sends %d %s flit(s) with %llu credit(s) left", flits[cls], class_name(cls),
           (unsigned long long)(given_[cls] - used_[cls]));
    used_[cls] += flits[cls];
    given_[cls] += credit_now_[cls];
    credit_now_[cls] = 0;
  }

  // Credits the bridge hands out
  bridge_credit_snp_ += out.snp_credit;
  bridge_credit_rsp_ += out.rsp_credit;
  bridge_credit_dat_ += out.datin_credit;
  if (bridge_credit_snp_ > kSnpCredits) fail("home: bridge handed out more than %d snoop credits", kSnpCredits);
  if (bridge_credit_rsp_ > kRspCredits) fail("home: bridge handed out more than %d response credits", kRspCredits);
  if (bridge_credit_dat_ > kDatInCredits) fail("home: bridge handed out more than %d data-in credits", kDatInCredits);

  // CompAcks, ahead of the releases of the same cycle
  for (int k = 0; k < 2; ++k) {
    if (!out.ack_valid[k]) continue;
    int txn = out.ack_txn[k];
    debug(2, "home: CompAck txn %d", txn);
    if ((txn >= kReadTxnBase) != (k == 1))
      fail("home: CompAck for txn %d on ack%d, write-side CompAcks use ack0 and read-side ack1", txn, k);
    if (!ack_owed_[txn]) fail("home: CompAck for txn %d, which has no Grant or data to acknowledge", txn);
    if (ack_owed_[txn]) {
      --ack_owed_[txn];
      Cycle granted = grant_cycles_[txn].front();
      grant_cycles_[txn].pop_front();
      if (Log::cycle - granted < 3)
        fail("home: CompAck for txn %d %llu cycles after its Grant or data, expected 3 or more", txn,
             (unsigned long long)(Log::cycle - granted));
    }
    last_ack_cycle_[txn] = Log::cycle;
    ack_fifo_.push_back({Log::cycle + config.ack_delay.draw(rng_), txn});
    ++stats.compacks;
  }

  // Snoop response and its data
  if (out.snprsp_valid) {
    take_snoop_response(out.snprsp_id, out.snprsp_op, out);
    schedule_credit(CC_SNPRSP);
    if (out.mdat_valid && out.mdat_kind == DAT_SNOOP) schedule_credit(CC_DAT);
  } else if (out.mdat_valid && out.mdat_kind == DAT_SNOOP) {
    fail("home: snoop data flit without a snoop response");
  }

  // Releases, then acquires
  Cycle due = request_fifo_.empty() ? 0 : request_fifo_.back().due;
  const RelFlit* rels[2] = {&out.wrel, &out.rrel};
  for (int k = 0; k < 2; ++k) {
    const RelFlit& r = *rels[k];
    if (!r.valid) continue;
    int txn = r.txn;
    bool write_side = k == 0;
    if (write_side ? txn >= config.num_wt : (txn < kReadTxnBase || txn >= kReadTxnBase + config.num_rt))
      fail("home: %s on the %s release slot has txn %d", rel_name(r.op), write_side ? "write" : "read", txn);
    if (r.op > REL_WRITE_NO_SNOOP || (!write_side && r.op != REL_CLEAN_EVICT))
      fail("home: release opcode %d on the %s slot", r.op, write_side ? "write" : "read");
    if (ack_owed_[txn]) fail("home: %s for txn %d before its CompAck", rel_name(r.op), txn);
    if (last_ack_cycle_[txn] == Log::cycle && Log::cycle)
      fail("home: %s for txn %d in the cycle of its CompAck, it must leave after it", rel_name(r.op), txn);
    if (r.op != REL_CLEAN_EVICT) {
      if (txn_busy_[txn]) fail("home: %s on txn %d, which has a request outstanding", rel_name(r.op), txn);
      txn_busy_[txn] = true;
    }
    if (r.op == REL_WRITE_BACK) {
      ++line_wb_out_[r.addr];
      ++stats.writebacks;
    }
    if (r.op == REL_WRITE_NO_SNOOP) ++stats.write_no_snoops;
    if (r.op == REL_CLEAN_EVICT) ++stats.clean_evicts;
    if (r.op == REL_CLEAN_EVICT && !write_side) ref_.read_released(txn);
    if (r.op == REL_CLEAN_EVICT) ref_.line_released(r.addr, txn);
    line_held_view_.erase(r.addr);

    ReqFlit f;
    f.release = true;
    f.op = r.op;
    f.txn = txn;
    f.line = r.addr;
    f.sent = Log::cycle;
    due = std::max(due, Log::cycle + config.request_delay.draw(rng_));
    f.due = due;
    f.seq = release_seq_++;
    f.needs_data = r.op != REL_CLEAN_EVICT;
    if (f.needs_data) {
      ReleaseData d;
      d.seq = f.seq;
      d.txn = txn;
      d.op = r.op;
      d.due = Log::cycle + 1;
      release_data_[f.seq] = d;
      release_data_order_.push_back(f.seq);
    }
    request_fifo_.push_back(f);
    debug(2, "home: %s txn %d line 0x%llx", rel_name(r.op), txn, (unsigned long long)r.addr);
  }

  // Age every request that can time out from its first flit through retries, until its answer.
  // A Retry after the timeout is taken as Error, so it ends the age too.
  for (int k = 0; k < 2; ++k)
    if (in.rsp_valid[k] && (in.rsp_op[k] != RSP_RETRY || req_age_[in.rsp_txn[k]].timed_out))
      end_age(in.rsp_txn[k]);
  if (in.dat_valid) end_age(in.dat_txn);
  if (out.wacq.valid) start_age(out.wacq.txn, out.wacq.addr);
  if (out.racq.valid) start_age(out.racq.txn, out.racq.addr);
  if (out.wrel.valid && out.wrel.op != REL_CLEAN_EVICT) start_age(out.wrel.txn, out.wrel.addr);

  // Follow TIMEOUT and BACKOFF through the APB writes the bridge performs
  if (in.psel && !in.penable) {
    apb_setup_seen_ = true;
  } else if (in.psel && in.penable && out.pready) {
    auto written = [&in](uint32_t old) {
      for (int b = 0; b < 4; ++b)
        if (in.pstrb >> b & 1) old = (old & ~(0xffu << 8 * b)) | (in.pwdata & (0xffu << 8 * b));
      return old;
    };
    if (apb_setup_seen_ && in.pwrite && (in.paddr & 0xffc) == TCB_TIMEOUT)
      timeout_written(written(timeout_seen_) & TCB_TIMEOUT_MASK);
    if (apb_setup_seen_ && in.pwrite && (in.paddr & 0xffc) == TCB_BACKOFF) {
      backoff_seen_ = written(backoff_seen_) & TCB_BACKOFF_MASK;
      for (int txn = 0; txn < 256; ++txn) retry_backoff_[txn] = std::min(retry_backoff_[txn], backoff_seen_);
    }
    apb_setup_seen_ = false;
  }

  const AcqFlit* acqs[2] = {&out.wacq, &out.racq};
  for (int k = 0; k < 2; ++k) {
    const AcqFlit& a = *acqs[k];
    if (!a.valid) continue;
    int txn = a.txn;
    bool write_side = k == 0;
    if (write_side ? txn >= config.num_wt : (txn < kReadTxnBase || txn >= kReadTxnBase + config.num_rt))
      fail("home: %s on the %s acquire slot has txn %d", acq_name(a.op), write_side ? "write" : "read", txn);
    if (write_side ? (a.op != ACQ_READ_UNIQUE && a.op != ACQ_CLAIM_UNIQUE)
                   : (a.op != ACQ_READ_SHARED && a.op != ACQ_READ_NO_SNOOP))
      fail("home: %s on the %s acquire slot", acq_name(a.op), write_side ? "write" : "read");
    if (txn_busy_[txn]) fail("home: %s on txn %d, which has a request outstanding", acq_name(a.op), txn);
    txn_busy_[txn] = true;
    if (ack_owed_[txn] && !noted_reuse_) {
      noted_reuse_ = true;
      info("note: %s on txn %d before the CompAck of its previous Grant", acq_name(a.op), txn);
    }
    if (line_acquiring_.count(a.addr) || line_held_view_.count(a.addr) || line_wb_out_.count(a.addr))
      fail("home: %s for line 0x%llx (txn %d) while the bridge already holds or requests it", acq_name(a.op),
           (unsigned long long)a.addr, txn);
    if (retried_[txn]) {
      if (retry_line_[txn] == a.addr) {
        uint64_t least = std::max<uint64_t>(retry_backoff_[txn], 1) + 5;
        if (Log::cycle - retry_cycle_[txn] < least)
          fail("home: txn %d resent %llu cycles after its Retry, expected %llu or more (BACKOFF %u)", txn,
               (unsigned long long)(Log::cycle - retry_cycle_[txn]), (unsigned long long)least,
               retry_backoff_[txn]);
        ++attempts_[txn];
      } else {
        attempts_[txn] = 0;
      }
      retried_[txn] = false;
    } else {
      attempts_[txn] = 0;
    }
    ++line_acquiring_[a.addr];
    ++stats.acquires;

    ReqFlit f;
    f.op = a.op;
    f.txn = txn;
    f.line = a.addr;
    f.sent = Log::cycle;
    due = std::max(due, Log::cycle + config.request_delay.draw(rng_));
    f.due = due;
    request_fifo_.push_back(f);
    debug(2, "home: %s txn %d line 0x%llx", acq_name(a.op), txn, (unsigned long long)a.addr);
  }

  // Release data, in release order
  if (out.mdat_valid && out.mdat_kind != DAT_SNOOP) {
    if (release_data_order_.empty()) {
      fail("home: data flit (kind %d, id %d) with no WriteBack or WriteNoSnoop waiting for data", out.mdat_kind,
           out.mdat_id);
    } else {
      ReleaseData& d = release_data_[release_data_order_.front()];
      release_data_order_.pop_front();
      if (Log::cycle != d.due)
        fail("home: data of %s txn %d arrives %lld cycles after its release flit, expected 1", rel_name(d.op), d.txn,
             (long long)(Log::cycle - d.due + 1));
      int want = d.op == REL_WRITE_BACK ? DAT_WRITE_BACK : DAT_WRITE_NO_SNOOP;
      if (out.mdat_kind != want || out.mdat_id != d.txn)
        fail("home: data flit kind %d id %d, the oldest release waiting for data is %s txn %d", out.mdat_kind,
             out.mdat_id, rel_name(d.op), d.txn);
      if (d.op == REL_WRITE_BACK && out.mdat_be != kFullMask)
        fail("home: WriteBack data for txn %d has byte enables %016llx", d.txn, (unsigned long long)out.mdat_be);
      d.arrived = true;
      d.data = out.mdat_data;
      d.be = out.mdat_be;
    }
    schedule_credit(CC_DAT);
  }

  // Release data leaves in the cycle after its release flit
  if (!release_data_order_.empty() && release_data_[release_data_order_.front()].due < Log::cycle) {
    const ReleaseData& d = release_data_[release_data_order_.front()];
    fail("home: no data flit in the cycle after %s txn %d", rel_name(d.op), d.txn);
  }

  // Take inbound flits whose channel delay has passed
  while (!ack_fifo_.empty() && ack_fifo_.front().first <= Log::cycle) {
    int txn = ack_fifo_.front().second;
    ack_fifo_.pop_front();
    schedule_credit(CC_ACK);
    take_ack(txn);
  }
  while (!request_fifo_.empty() && request_fifo_.front().due <= Log::cycle) {
    ReqFlit& f = request_fifo_.front();
    if (f.needs_data && !release_data_[f.seq].arrived) break;
    if (hold_request) {
      RequestInfo info;
      info.line = f.line;
      info.txn = f.txn;
      info.op = f.op;
      if (hold_request(info, f.release)) break;
    }
    ReqFlit taken = f;
    request_fifo_.pop_front();
    schedule_credit(taken.release ? CC_REL : CC_ACQ);
    take_request(taken);
  }

  // Advance transactions whose time has come
  std::vector<Txn*> due_now;
  for (Txn* t : live_)
    if ((t->phase == Txn::RESPOND || t->phase == Txn::LATE_WAIT || t->phase == Txn::CPU_FILL) &&
        t->ready <= Log::cycle)
      due_now.push_back(t);
  for (Txn* t : due_now) step_txn(t);

  // CPU agents
  for (int c = 0; c < int(cpus_.size()); ++c) cpu_step(c);

  predict_timeouts();
}

bool Home::age_expired(const ReqAge& a) const {
  if (!a.waiting) return false;
  return a.expired || (timeout_seen_ && Log::cycle - a.first_flit >= timeout_earliest(a.period));
}

// A read can be held by a quarantine when any request, on either side, may
// have timed out: a read fails behind a quarantined write as well
bool Home::quarantine_possible() const {
  if (!req_waiting_) return false;
  for (const ReqAge& a : req_age_)
    if (age_expired(a)) return true;
  return false;
}

void Home::start_age(int txn, uint64_t line) {
  ReqAge& a = req_age_[txn];
  if (a.waiting && a.line == line) return;
  req_waiting_ += !a.waiting;
  a.waiting = true;
  a.expired = false;
  a.timed_out = false;
  a.line = line;
  a.first_flit = Log::cycle;
  a.period = timeout_period(timeout_seen_);
  a.latest = timeout_seen_ ? Log::cycle + timeout_latest(a.period) : kNever;
}

void Home::end_age(int txn) {
  ReqAge& a = req_age_[txn];
  req_waiting_ -= a.waiting;
  a.waiting = a.expired = a.timed_out = false;
}

void Home::timeout_written(uint32_t value) {
  // Keep the shortest tick period each request has seen, so that its window never opens late.
  // Ages count on while TIMEOUT is 0 at a rate the pins do not show, so such a request may time out
  // as soon as TIMEOUT is set again.
  uint64_t period = timeout_period(value);
  uint64_t old_period = timeout_period(timeout_seen_);
  for (int txn = 0; txn < 256; ++txn) {
    ReqAge& a = req_age_[txn];
    if (!a.waiting) continue;
    a.expired = age_expired(a);
    a.period = std::min(a.period, period);

    // Close the window within nine new periods, because the ticks counted are
    // kept. A shorter period never closes it later than before.
    bool certain = a.latest != kNever && Log::cycle > a.latest + kTimeoutSlack;
    Cycle bound = Log::cycle + timeout_latest(period);
    if (!value)
      a.latest = kNever;
    else if (timeout_seen_ && period <= old_period)
      a.latest = std::min(a.latest, bound);
    else
      a.latest = bound;

    // Check that a timeout already predicted still comes ahead of its withheld answer
    if (!a.withheld || !a.timed_out || certain) continue;
    if (!value)
      fail("home: TIMEOUT written to 0 while txn %d may not have timed out yet, so its outcome is unknown", txn);
    else if (a.answer_at <= a.latest + kTimeoutSlack)
      fail("home: TIMEOUT written to %u moves the timeout of txn %d to cycle %llu, too close to its withheld answer "
           "at cycle %llu",
           value, txn, (unsigned long long)a.latest, (unsigned long long)a.answer_at);
  }
  timeout_seen_ = value;
}

void Home::withhold(int txn, Withheld kind, Cycle answer_at) {
  ReqAge& a = req_age_[txn];
  req_withheld_ += !a.withheld;
  a.withheld = true;
  a.timed_out = false;
  a.kind = kind;
  a.answer_at = answer_at;
  a.order_limit = ref_.next_order();
}

// Tell the reference that a withheld request times out as soon as the pins
// show that it may have, and check that its answer comes after the window
void Home::predict_timeouts() {
  if (!req_withheld_) return;
  for (int txn = 0; txn < 256; ++txn) {
    ReqAge& a = req_age_[txn];
    if (!a.withheld || a.timed_out || !age_expired(a)) continue;
    if (a.latest == kNever) {
      fail("home: txn %d may have timed out, but TIMEOUT is 0 now, so its outcome is unknown", txn);
      return;
    }
    if (a.answer_at <= a.latest + kTimeoutSlack) {
      fail("home: the answer withheld from txn %d is due at cycle %llu, within %llu cycles of its latest timeout at "
           "cycle %llu",
           txn, (unsigned long long)a.answer_at, (unsigned long long)kTimeoutSlack, (unsigned long long)a.latest);
      return;
    }
    a.timed_out = true;
    debug(1, "home: txn %d times out by cycle %llu", txn, (unsigned long long)a.latest);
    if (a.kind == Withheld::ACQUIRE)
      ref_.acquire_timed_out(txn);
    else if (a.kind == Withheld::WRITE_BACK)
      ref_.writeback_timed_out(a.line, txn, a.order_limit);
    else
      ref_.ns_timed_out(txn);
  }
}

// Whether the answer about to leave reaches a request that has timed out
bool Home::answered_after_timeout(int txn) {
  ReqAge& a = req_age_[txn];
  if (!a.withheld) return false;
  a.withheld = false;
  --req_withheld_;
  if (!a.timed_out && age_expired(a))
    fail("home: the answer withheld from txn %d leaves at cycle %llu, when the request may have timed out", txn,
         (unsigned long long)Log::cycle);
  return a.timed_out;
}

void Home::schedule_credit(int cls) {
  const Range& latency = cls == CC_ACK && config.ack_credit_latency.hi ? config.ack_credit_latency : config.credit_latency;
  credit_due_[cls].insert(Log::cycle + latency.draw(rng_));
}

void Home::take_ack(int txn) {
  auto it = acq_txn_.find(txn);
  if (it == acq_txn_.end() || it->second.empty()) return;
  Txn* t = it->second.front();
  it->second.pop_front();
  if (it->second.empty()) acq_txn_.erase(it);
  if (t->phase == Txn::WAIT_ACK) finish_txn(t);
}

void Home::take_request(ReqFlit& f) {
  if (f.release) {
    take_release(f);
    return;
  }
  Txn* t = new Txn;
  t->serial = next_serial_++;
  t->kind = Txn::BRIDGE_ACQ;
  t->line = f.line;
  t->txn = f.txn;
  t->op = f.op;
  t->sent = f.sent;
  live_.insert(t);
  enqueue(t);
}

void Home::take_release(ReqFlit& f) {
  HomeLine& l = home_line(f.line);
  RequestInfo info;
  info.line = f.line;
  info.txn = f.txn;
  info.op = f.op;
  Decision d;
  if (release_hook) release_hook(info, d);

  if (f.op == REL_CLEAN_EVICT) {
    if (l.bridge != B_NONE) {
      l.bridge = B_NONE;
      ref_.bridge_dropped(f.line, "CleanEvict");
    } else if (!l.released_by_snoop) {
      fail("home: CleanEvict (txn %d) for line 0x%llx, which the bridge does not hold", f.txn,
           (unsigned long long)f.line);
    }
    return;
  }

  ReleaseData data = release_data_[f.seq];
  release_data_.erase(f.seq);

  if (f.op == REL_WRITE_BACK) {
    if (l.bridge == B_UNIQUE) {
      l.mem = data.data;
      l.bridge = B_NONE;
      ref_.bridge_data(f.line, data.data, "WriteBack");
    } else if (l.snoop_data_since_grant) {
      ++stats.wb_dropped;
      if (data.data != l.snoop_data)
        fail("home: WriteBack (txn %d) of line 0x%llx differs from the snoop data taken from it:%s", f.txn,
             (unsigned long long)f.line, diff_lines(data.data, l.snoop_data).c_str());
    } else {
      fail("home: WriteBack (txn %d) for line 0x%llx, which the bridge does not hold%s", f.txn,
           (unsigned long long)f.line, l.released_by_snoop ? " (it answered SnpRespI for the line)" : "");
    }
    uint64_t latency = d.answer == Answer::LATE ? d.late_delay : (d.latency ? d.latency : config.wback_latency.draw(rng_));
    Cycle ready = latency == kNever ? kNever : Log::cycle + latency;
    if (d.answer == Answer::LATE) withhold(f.txn, Withheld::WRITE_BACK, ready);
    queue_rsp(RSP_WB_ACK, f.txn, ready, nullptr, f.line);
    check_directory(f.line);
    return;
  }

  // WriteNoSnoop
  if (l.bridge != B_NONE)
    fail("home: WriteNoSnoop (txn %d) for line 0x%llx, which the bridge holds", f.txn, (unsigned long long)f.line);
  if (d.answer == Answer::ERROR) {
    ref_.ns_data(f.line, f.txn, data.data, data.be, false);
    ref_.ns_failed(f.txn, "Error response");
    queue_rsp(RSP_ERROR, f.txn, Log::cycle + config.nscomp_latency.draw(rng_), nullptr, f.line);
    return;
  }
  invalidate_cpus(f.line, -1);
  l.mem = merge(l.mem, data.data, data.be);
  ref_.ns_data(f.line, f.txn, data.data, data.be, true);
  if (d.answer == Answer::LATE) {
    Cycle ready = d.late_delay == kNever ? kNever : Log::cycle + d.late_delay;
    withhold(f.txn, Withheld::WRITE_NO_SNOOP, ready);
    queue_rsp(RSP_NS_COMP, f.txn, ready, nullptr, f.line);
  } else {
    uint64_t latency = d.latency ? d.latency : config.nscomp_latency.draw(rng_);
    queue_rsp(RSP_NS_COMP, f.txn, Log::cycle + latency, nullptr, f.line);
  }
}

void Home::take_snoop_response(int id, int op, const BridgeOut& out) {
  auto it = snoops_out_.find(id);
  if (it == snoops_out_.end()) {
    fail("home: snoop response for id %d, which has no snoop outstanding", id);
    return;
  }
  Snoop s = it->second;
  for (const auto& other : snoops_out_)
    if (other.second.sent < s.sent) {
      fail("home: snoop %d answered ahead of snoop %d, which arrived earlier", id, other.first);
      break;
    }
  snoops_out_.erase(it);
  ref_.line_released(s.line, -1);
  uint64_t latency = Log::cycle - s.sent;
  stats.max_snoop_latency = std::max(stats.max_snoop_latency, latency);
  HomeLine& l = home_line(s.line);
  // A loss is a line the bridge still held when it answered, with no release on its way
  bool held = line_held_view_.count(s.line) != 0;
  line_held_view_.erase(s.line);

  if (op == SNPRSP_DATA) {
    if (!out.mdat_valid || out.mdat_kind != DAT_SNOOP || out.mdat_id != id || out.mdat_be != kFullMask) {
      fail("home: SnpRespData for snoop %d without its data flit (kind snoop, same id, all bytes) in the cycle", id);
    } else {
      ++stats.snoop_data;
      l.mem = out.mdat_data;
      l.bridge = B_NONE;
      l.snoop_data_since_grant = true;
      l.snoop_data = out.mdat_data;
      l.released_by_snoop = true;
      ref_.bridge_data(s.line, out.mdat_data, "SnpRespData");
    }
  } else {
    if (out.mdat_valid && out.mdat_kind == DAT_SNOOP) fail("home: snoop data flit with SnpRespI (snoop %d)", id);
    if (l.bridge == B_UNIQUE) {
      if (held) ++stats.losses;
      l.bridge = B_NONE;
      l.released_by_snoop = true;
      ref_.bridge_dropped(s.line, "SnpRespI");
    } else if (l.bridge == B_SHARED) {
      // The read replays or keeps its data; a CleanEvict may still cross this answer
      l.bridge = B_NONE;
      l.released_by_snoop = true;
      ++stats.shared_snoops;
      auto holder = shared_txn_.find(s.line);
      if (holder != shared_txn_.end()) ref_.read_snooped(holder->second);
    }
  }
  check_directory(s.line);
  debug(2, "home: snoop %d answered %s after %llu cycles", id, op == SNPRSP_DATA ? "SnpRespData" : "SnpRespI",
        (unsigned long long)latency);
  if (live_.count(s.owner)) cpu_side(s.owner);
}

// Transactions

void Home::enqueue(Txn* t) {
  HomeLine& l = home_line(t->line);
  if (l.active) {
    l.queue.push_back(t);
    return;
  }
  begin(t);
}

void Home::begin(Txn* t) {
  HomeLine& l = home_line(t->line);
  l.active = t;
  if (t->kind == Txn::BRIDGE_ACQ) {
    begin_bridge_acquire(t);
    return;
  }
  if (t->kind == Txn::CPU_UNCACHED) {
    t->phase = Txn::CPU_FILL;
    t->ready = Log::cycle + config.cpu_latency.draw(rng_);
    return;
  }

  // A CPU request first takes the line from the bridge
  bool need_snoop = l.bridge == B_UNIQUE || (t->kind == Txn::CPU_WRITE && l.bridge == B_SHARED);
  if (need_snoop) {
    t->phase = Txn::SNOOP;
    out_snp_.push_back({t->line, t});
    return;
  }
  cpu_side(t);
}

void Home::cpu_side(Txn* t) {
  HomeLine& l = home_line(t->line);
  if (t->kind == Txn::CPU_READ) {
    if (l.owner >= 0 && l.owner != t->cpu) {
      CacheLine& c = cpus_[l.owner].cache[t->line];
      if (c.state == C_M) l.mem = c.data;
      c.state = C_S;
      l.sharers |= 1u << l.owner;
      l.owner = -1;
    }
  } else if (t->kind == Txn::CPU_WRITE) {
    invalidate_cpus(t->line, t->cpu);
  }
  t->phase = Txn::CPU_FILL;
  t->ready = Log::cycle + config.cpu_latency.draw(rng_);
}

void Home::begin_bridge_acquire(Txn* t) {
  HomeLine& l = home_line(t->line);
  if (l.bridge != B_NONE && !(t->op == ACQ_READ_NO_SNOOP))
    fail("home: %s (txn %d) for line 0x%llx, which the bridge already holds", acq_name(t->op), t->txn,
         (unsigned long long)t->line);

  // Attribute the acquire now: every earlier answer for the line has been taken
  bool certain = true;
  if (t->txn < kReadTxnBase)
    certain = ref_.acquire_sent(t->line, t->txn, t->op, t->sent);
  else
    certain = ref_.read_acquire_sent(t->line, t->txn, t->op);

  // Dirty CPU copies go to memory before the grant
  uint64_t delay = 0;
  bool copies = l.owner >= 0 || l.sharers;
  if (t->op != ACQ_READ_NO_SNOOP && copies) {
    if (t->op == ACQ_READ_SHARED) {
      if (l.owner >= 0) {
        CacheLine& c = cpus_[l.owner].cache[t->line];
        if (c.state == C_M) l.mem = c.data;
        c.state = C_S;
        l.sharers |= 1u << l.owner;
        l.owner = -1;
      }
    } else {
      invalidate_cpus(t->line, -1);
    }
    delay = config.cpu_latency.draw(rng_);
  }

  // Decide the answer
  // Random errors only where the reference knows which write fails
  Decision d;
  if (rng_.chance(config.retry_prob))
    d.answer = Answer::RETRY;
  else if (certain && rng_.chance(config.error_prob))
    d.answer = Answer::ERROR;
  else if (certain && t->op != ACQ_CLAIM_UNIQUE && rng_.chance(config.error_data_prob))
    d.answer = Answer::ERROR_DATA;
  if (acquire_hook) {
    RequestInfo info;
    info.line = t->line;
    info.txn = t->txn;
    info.op = t->op;
    info.attempt = attempts_[t->txn];
    info.certain = certain;
    acquire_hook(info, d);
  }
  t->decision = d;

  if (d.answer == Answer::LATE) {
    ++stats.late;
    t->send = d.late_answer;
    t->phase = Txn::LATE_WAIT;
    t->ready = d.late_delay == kNever ? kNever : Log::cycle + d.late_delay;
    withhold(t->txn, Withheld::ACQUIRE, t->ready);
    return;
  }
  uint64_t latency = d.latency;
  if (!latency) latency = t->op == ACQ_CLAIM_UNIQUE ? config.grant_latency.draw(rng_) : config.data_latency.draw(rng_);
  if (d.answer == Answer::RETRY || d.answer == Answer::ERROR) latency = std::min<uint64_t>(latency, 8);
  t->send = d.answer;
  t->phase = Txn::RESPOND;
  t->ready = Log::cycle + delay + latency;
}

void Home::step_txn(Txn* t) {
  if (t->kind != Txn::BRIDGE_ACQ) {
    cpu_complete(t);
    return;
  }
  send_answer(t, t->send);
}

void Home::send_answer(Txn* t, Answer a) {
  t->phase = Txn::SENDING;
  switch (a) {
    case Answer::RETRY:
      queue_rsp(RSP_RETRY, t->txn, Log::cycle, t, t->line);
      return;
    case Answer::ERROR:
      queue_rsp(RSP_ERROR, t->txn, Log::cycle, t, t->line);
      return;
    case Answer::ERROR_DATA:
      if (t->op == ACQ_CLAIM_UNIQUE) {
        queue_rsp(RSP_ERROR, t->txn, Log::cycle, t, t->line);
        return;
      }
      out_dat_.push_back({t->txn, true, Log::cycle, t});
      return;
    default:
      if (t->op == ACQ_CLAIM_UNIQUE)
        queue_rsp(RSP_GRANT, t->txn, Log::cycle, t, t->line);
      else
        out_dat_.push_back({t->txn, false, Log::cycle, t});
      return;
  }
}

void Home::answer_withheld() {
  for (Txn* t : live_)
    if (t->phase == Txn::LATE_WAIT && t->ready == kNever) t->ready = Log::cycle;
  for (OutRsp& r : out_rsp_)
    if (r.ready == kNever && req_age_[r.txn].withheld) r.ready = Log::cycle;
}

void Home::finish_txn(Txn* t) {
  HomeLine& l = home_line(t->line);
  if (l.active == t) l.active = nullptr;
  live_.erase(t);
  if (t->kind == Txn::BRIDGE_ACQ) {
    auto it = acq_txn_.find(t->txn);
    if (it != acq_txn_.end()) {
      auto w = std::find(it->second.begin(), it->second.end(), t);
      if (w != it->second.end()) it->second.erase(w);
      if (it->second.empty()) acq_txn_.erase(it);
    }
  }
  delete t;
  if (!l.active && !l.queue.empty()) {
    Txn* next = l.queue.front();
    l.queue.pop_front();
    begin(next);
  }
}

void Home::invalidate_cpus(uint64_t line, int except) {
  HomeLine& l = home_line(line);
  for (int c = 0; c < int(cpus_.size()); ++c) {
    if (c == except) continue;
    auto it = cpus_[c].cache.find(line);
    if (it == cpus_[c].cache.end()) continue;
    if (it->second.state == C_M) l.mem = it->second.data;
    cpus_[c].cache.erase(it);
    l.sharers &= ~(1u << c);
    if (l.owner == c) l.owner = -1;
  }
}

void Home::cpu_complete(Txn* t) {
  HomeLine& l = home_line(t->line);
  Cpu& cpu = cpus_[t->cpu];
  CpuOp& op = t->cpu_op;
  Line seen{};
  switch (t->kind) {
    case Txn::CPU_READ: {
      CacheLine& c = cpu.cache[t->line];
      bool alone = l.owner < 0 && (l.sharers & ~(1u << t->cpu)) == 0 && l.bridge == B_NONE;
      c.data = l.mem;
      if (alone) {
        c.state = C_E;
        l.owner = t->cpu;
        l.sharers &= ~(1u << t->cpu);
      } else {
        c.state = C_S;
        l.sharers |= 1u << t->cpu;
      }
      seen = c.data;
      ++stats.cpu_loads;
      ref_.observe(cpu_name(t->cpu), t->line, seen);
      break;
    }
    case Txn::CPU_WRITE: {
      CacheLine& c = cpu.cache[t->line];
      c.state = C_M;
      c.data = l.mem;
      l.owner = t->cpu;
      l.sharers = 0;
      Line data = store_data(t->cpu, op, c.data);
      c.data = merge(c.data, data, op.mask);
      ref_.cpu_store(t->cpu, t->line, data, op.mask);
      seen = c.data;
      ++stats.cpu_stores;
      if (op.kind == CpuOp::ATOMIC) ++stats.cpu_atomics;
      break;
    }
    default: {
      seen = l.mem;
      ++stats.cpu_loads;
      ++stats.cpu_uncached_loads;
      std::string name = std::string(cpu_name(t->cpu)) + " uncached";
      ref_.observe(name.c_str(), t->line, seen);
      break;
    }
  }
  check_directory(t->line);
  cpu.busy = false;
  std::function<void(const Line&)> done = op.on_done;
  finish_txn(t);
  if (done) done(seen);
}

void Home::cpu_step(int index) {
  Cpu& cpu = cpus_[index];
  if (!cpu.busy && cpu.ops.empty() && rng_.chance(config.cpu_op_prob)) {
    CpuOp op;
    if (!config.cpu_uncached_lines.empty() && (config.cpu_lines.empty() || rng_.chance(0.15))) {
      op.kind = CpuOp::UNCACHED_LOAD;
      op.line = rng_.pick(config.cpu_uncached_lines);
    } else if (!config.cpu_lines.empty()) {
      op.line = rng_.pick(config.cpu_lines);
      if (rng_.chance(config.cpu_store_prob)) {
        op.kind = CpuOp::STORE;
        op.mask = rng_.chance(0.5) ? (0xffull << (8 * rng_.range(0, 7))) : (rng_.next() & rng_.next());
        if (!op.mask) op.mask = 1;
      } else if (rng_.chance(config.cpu_evict_prob)) {
        op.kind = CpuOp::EVICT;
      }
    } else {
      return;
    }
    cpu.ops.push_back(op);
  }
  if (cpu.busy || cpu.ops.empty()) return;

  CpuOp op = cpu.ops.front();
  cpu.ops.pop_front();
  auto it = cpu.cache.find(op.line);
  CacheState state = it == cpu.cache.end() ? C_I : it->second.state;
  HomeLine& l = home_line(op.line);

  // Hits complete at once
  if (op.kind == CpuOp::LOAD && state != C_I) {
    ++stats.cpu_loads;
    ref_.observe(cpu_name(index), op.line, it->second.data);
    if (op.on_done) op.on_done(it->second.data);
    return;
  }
  if ((op.kind == CpuOp::STORE || op.kind == CpuOp::ATOMIC) && (state == C_M || state == C_E)) {
    Line data = store_data(index, op, it->second.data);
    it->second.state = C_M;
    it->second.data = merge(it->second.data, data, op.mask);
    ref_.cpu_store(index, op.line, data, op.mask);
    ++stats.cpu_stores;
    if (op.kind == CpuOp::ATOMIC) ++stats.cpu_atomics;
    if (op.on_done) op.on_done(it->second.data);
    return;
  }
  if (op.kind == CpuOp::EVICT) {
    if (state == C_M) l.mem = it->second.data;
    if (state != C_I) {
      cpu.cache.erase(it);
      ++stats.cpu_evicts;
    }
    l.sharers &= ~(1u << index);
    if (l.owner == index) l.owner = -1;
    if (op.on_done) op.on_done(l.mem);
    return;
  }

  // Misses go through the home
  ++stats.cpu_misses;
  Txn* t = new Txn;
  t->serial = next_serial_++;
  bool writes = op.kind == CpuOp::STORE || op.kind == CpuOp::ATOMIC;
  t->kind = op.kind == CpuOp::LOAD ? Txn::CPU_READ : writes ? Txn::CPU_WRITE : Txn::CPU_UNCACHED;
  t->line = op.line;
  t->cpu = index;
  t->cpu_op = op;
  if (t->kind == Txn::CPU_WRITE && state == C_S) {
    cpu.cache.erase(op.line);
    l.sharers &= ~(1u << index);
  }
  cpu.busy = true;
  live_.insert(t);
  enqueue(t);
}

void Home::check_directory(uint64_t line) {
  HomeLine& l = home_line(line);
  unsigned holders = 0;
  int modified = 0;
  for (int c = 0; c < int(cpus_.size()); ++c) {
    auto it = cpus_[c].cache.find(line);
    if (it == cpus_[c].cache.end()) continue;
    holders |= 1u << c;
    if (it->second.state == C_M || it->second.state == C_E) {
      ++modified;
      if (l.owner != c) fail("home: %s holds line 0x%llx unique but is not its owner", cpu_name(c), (unsigned long long)line);
    }
  }
  if (modified > 1) fail("home: two CPUs own line 0x%llx", (unsigned long long)line);
  if (l.bridge == B_UNIQUE && holders)
    fail("home: the bridge and a CPU both hold line 0x%llx with the bridge unique", (unsigned long long)line);
  if (l.owner >= 0 && (holders & ~(1u << l.owner)))
    fail("home: line 0x%llx has a CPU owner and other sharers", (unsigned long long)line);
}

bool Home::quiet() const {
  if (!request_fifo_.empty() || !ack_fifo_.empty() || !out_rsp_.empty() || !out_dat_.empty() || !out_snp_.empty() ||
      !snoops_out_.empty())
    return false;
  for (Txn* t : live_)
    if (t->kind == Txn::BRIDGE_ACQ) return false;
  for (int t = 0; t < 256; ++t)
    if (txn_busy_[t] || ack_owed_[t]) return false;
  return true;
}

std::string Home::pending_summary() const {
  int bridge_txns = 0;
  for (Txn* t : live_)
    if (t->kind == Txn::BRIDGE_ACQ) ++bridge_txns;
  int busy = 0, owed = 0;
  for (int t = 0; t < 256; ++t) {
    busy += txn_busy_[t];
    owed += ack_owed_[t];
  }
  char buffer[256];
  snprintf(buffer, sizeof buffer,
           "home: %d acquires in progress, %d txns outstanding, %d CompAcks owed, %zu requests queued, %zu "
           "responses and %zu data to send, %zu snoops outstanding, credits held snp %d rsp %d dat %d",
           bridge_txns, busy, owed, request_fifo_.size(), out_rsp_.size(), out_dat_.size(), snoops_out_.size(),
           bridge_credit_snp_, bridge_credit_rsp_, bridge_credit_dat_);
  return buffer;
}

void Home::final_check() {
  if (!quiet()) fail("home: transactions left at the end: %s", pending_summary().c_str());
  // An idle bridge has handed back every response and data-in credit
  if (bridge_credit_rsp_ != kRspCredits || bridge_credit_dat_ != kDatInCredits)
    fail("home: an idle bridge has handed out %d response and %d data-in credits, expected %d and %d",
         bridge_credit_rsp_, bridge_credit_dat_, kRspCredits, kDatInCredits);
  for (auto& entry : lines_) {
    if (entry.second.bridge != B_NONE)
      fail("home: the bridge still holds line 0x%llx at the end", (unsigned long long)entry.first);
    check_directory(entry.first);
  }
}

}  // namespace tb
