// Ordering reference model and observer
#include "ref_model.h"

#include <algorithm>

namespace tb {

namespace {

std::string op_text(const OpRecord& o) {
  char buffer[160];
  snprintf(buffer, sizeof buffer, "#%llu(stream %d seq %llu line 0x%llx%s%s)", (unsigned long long)o.uid,
           o.stream, (unsigned long long)o.seq, (unsigned long long)o.line, o.relaxed ? " relaxed" : "",
           o.nosnoop ? " no-snoop" : "");
  return buffer;
}

}  // namespace

RefModel::RefModel() {
  for (int id = 0; id < 256; ++id) stream_map_[id] = id & 63;
}

RefModel::LineRecord& RefModel::line_record(uint64_t line) {
  auto it = lines_.find(line);
  if (it != lines_.end()) return it->second;
  LineRecord& r = lines_[line];
  r.value = initial_line(line);
  r.history.push_back({0, r.value});
  return r;
}

Line RefModel::value(uint64_t line) { return line_record(line).value; }

void RefModel::set_value(LineRecord& r, const Line& v) {
  if (v == r.value) return;
  r.value = v;
  r.history.push_back({Log::cycle, v});
}

bool RefModel::visible(const OpRecord& o) const {
  if (o.abandoned) return true;
  if (o.nosnoop) return o.nscomp;
  return o.applied || o.maybe_applied;
}

bool RefModel::may_be_invisible(const OpRecord& o) const {
  if (o.must_fail || o.may_fail || o.abandoned) return true;
  const BurstRecord& b = bursts_[o.burst];
  return b.answered && b.resp != RESP_OKAY;
}

uint64_t RefModel::stream_error_bits() const {
  uint64_t bits = 0;
  for (int s = 0; s < 64; ++s)
    if (streams_[s].error) bits |= 1ull << s;
  return bits;
}

void RefModel::stream_error_cleared(uint64_t lo, uint64_t hi) {
  uint64_t bits = (lo & 0xffffffffull) | (hi << 32);
  for (int s = 0; s < 64; ++s)
    if (bits & (1ull << s)) streams_[s].error = false;
}

void RefModel::enter_error(int stream, uint64_t after_seq, uint64_t cause) {
  StreamRecord& s = streams_[stream];
  s.error = true;
  s.cause = cause;
  for (auto it = s.invisible.upper_bound(after_seq); it != s.invisible.end(); ++it) {
    OpRecord& o = ops_[it->second];
    if (o.applied || o.must_fail) continue;
    // A relaxed write may have committed before the failure retired, a WriteNoSnoop included
    if (o.relaxed) {
      o.may_fail = true;
    } else {
      o.must_fail = true;
      o.doomed_by = cause;
    }
    fence_changed(o);
  }
}

// The stream entered the error state when a write retired that failed behind
// failed trackers of its line. It is seen only at its B, so the younger writes
// may have failed or not.
void RefModel::enter_error_late(int stream, uint64_t after_seq, uint64_t cause) {
  StreamRecord& s = streams_[stream];
  s.error = true;
  s.cause = cause;
  for (auto it = s.invisible.upper_bound(after_seq); it != s.invisible.end(); ++it) {
    OpRecord& o = ops_[it->second];
    if (o.applied || o.must_fail) continue;
    o.may_fail = true;
    fence_changed(o);
  }
}

void RefModel::quarantine(LineRecord& r, int txn, uint64_t order) {
  r.quarantined = true;
  r.quarantine_txn = txn;
  r.quarantine_order = order;
  r.drain = ChainDrain();
}

// Whether an op that links now may find failed trackers left in the chain. If
// so, it may fail and lengthen the chain itself. Once the bound has passed with
// the delays counted so far, the chain has drained for good.
bool RefModel::behind_drain(LineRecord& r, bool write) {
  ChainDrain& d = r.drain;
  if (r.quarantined || !d.open) return false;
  if (Log::cycle > drain_tail(d)) {
    d.open = false;
    debug(1, "ref: failed trackers have left the chain by cycle %llu", (unsigned long long)Log::cycle);
    return false;
  }
  ++d.failed;
  (write ? d.writes : d.reads) = true;
  return true;
}

// Latest cycle in which the last failed tracker may leave, with the delays
// that the AXI acceptances so far allow (interface specification, Timeout and
// quarantine). The trackers of a chain wait to leave in turn, each from the
// cycle it becomes head, so every delay is counted once. A tracker is held by
// at most one line op at a time, so it leaves and sends a failure at most once
// for each op held at the answer or allocated since.
Cycle RefModel::drain_tail(const ChainDrain& d) const {
  if (d.base == kNever) return kNever;
  uint64_t write_allocs = d.write_pending + writes_accepted_ - d.writes_accepted;
  uint64_t read_allocs = d.read_pending + reads_accepted_ - d.reads_accepted;
  uint64_t write_trackers = d.write_held + write_allocs;
  uint64_t read_trackers = d.read_held + read_allocs;

  // Each failed op, 2 after the op ahead
  Cycle tail = d.base + 2 * d.failed;

  // Allocation while it has no successor, 2
  tail += 2 * (write_allocs + read_allocs);

  // Other leave of its side 1, landing 2
  if (d.writes) tail += 2 * write_trackers;
  if (d.reads) tail += read_trackers;

  // Failure sent ahead of its own, 1
  if (d.writes) tail += write_trackers;
  if (d.reads) tail += read_trackers;
  return tail;
}

bool RefModel::may_still_acquire(const OpRecord& o, Cycle sent) const {
  if (!o.must_fail) return true;
  if (o.doomed_by == o.uid || o.doomed_by == kNever) return false;
  // Until the failing write's burst is answered its failure may not have retired
  const BurstRecord& b = bursts_[ops_[o.doomed_by].burst];
  return !b.answered || b.b_cycle >= sent;
}

void RefModel::fail_op(OpRecord& o, const char* why) {
  debug(1, "ref: line op %s fails (%s)", op_text(o).c_str(), why);
  o.error_before = streams_[o.stream].error;
  o.cause_before = streams_[o.stream].cause;
  o.must_fail = true;
  o.doomed_by = o.uid;
  fence_changed(o);
  enter_error(o.stream, o.seq, o.uid);
}

// Whether a line op whose request times out has already failed. One answered
// on B with its request still outstanding cannot have committed, so it failed
// and retired, even a relaxed write that the reference only knew might fail.
bool RefModel::failed_already(const OpRecord& o) const {
  return o.must_fail || (o.burst < bursts_.size() && bursts_[o.burst].answered);
}

void RefModel::fail_behind(OpRecord& o, const char* why) {
  // An op already answered has become visible or failed and retired, perhaps long ago.
  // The burst of an op being accepted is not recorded yet.
  if (o.burst < bursts_.size() && bursts_[o.burst].answered) return;
  o.quarantine_failed = true;
  if (!o.must_fail) fail_op(o, why);
}

// A line op links at its allocation, which can come well after its AXI
// handshake, so one failed behind a quarantine and not yet answered may link
// only after the late answer, once the chain has drained, and then acquire as
// usual. It may fail or not, and so may the writes its failure doomed.
void RefModel::reopen_behind(LineRecord& r) {
  std::vector<uint64_t> reopened;
  for (uint64_t uid : r.all_ops) {
    OpRecord& o = ops_[uid];
    if (!o.quarantine_failed) continue;
    o.quarantine_failed = false;
    const BurstRecord& b = bursts_[o.burst];
    if (b.answered || b.abandoned || (o.must_fail && o.doomed_by != o.uid)) continue;
    debug(1, "ref: line op %s may link after the late answer", op_text(o).c_str());
    o.must_fail = false;
    o.may_fail = true;
    o.chain_may_fail = true;
    o.doomed_by = kNever;
    fence_changed(o);
    for (auto& entry : streams_[o.stream].invisible) {
      OpRecord& younger = ops_[entry.second];
      if (younger.doomed_by != uid) continue;
      younger.must_fail = false;
      younger.may_fail = true;
      younger.doomed_by = kNever;
      fence_changed(younger);
    }
    reopened.push_back(uid);
  }

  // Undo the error states the reopened ops entered, newest first
  for (auto it = reopened.rbegin(); it != reopened.rend(); ++it) {
    const OpRecord& o = ops_[*it];
    StreamRecord& s = streams_[o.stream];
    if (s.cause != o.uid) continue;
    s.error = o.error_before;
    s.cause = o.cause_before;
  }

  for (uint64_t uid : r.reads) {
    ReadOpRecord& o = reads_[uid];
    if (!o.quarantine_failed) continue;
    o.quarantine_failed = false;
    if (o.answered || o.abandoned) continue;
    o.must_fail = false;
    o.may_fail = true;
    o.left = false;
  }
}

uint64_t RefModel::aw_accepted(const BurstSpec& spec) {
  BurstRecord b;
  b.uid = bursts_.size();
  b.id = spec.id;
  b.stream = stream_of(spec.id);
  b.refused = spec.refused;
  b.aw_cycle = Log::cycle;
  if (!spec.refused) {
    StreamRecord& s = streams_[b.stream];
    for (const LineOpSpec& l : spec.ops) {
      ++writes_accepted_;
      OpRecord o;
      o.uid = ops_.size();
      o.burst = b.uid;
      o.stream = b.stream;
      o.seq = s.next_seq++;
      o.line = l.line;
      o.mask = l.mask;
      o.data = l.data;
      o.relaxed = spec.user & USER_RELAXED;
      o.nosnoop = spec.user & USER_NOSNOOP;
      setup_atomic(o, spec);
      o.alloc_cycle = Log::cycle;
      o.order = next_order_++;
      o.earliest_visible = Log::cycle;
      s.visible_from.push_back(Log::cycle);
      s.seq_uid.push_back(o.uid);
      if (s.block_max.size() * 256 < s.visible_from.size()) {
        s.block_max.push_back(0);
        s.block_dirty.push_back(false);
      }
      s.block_max.back() = std::max(s.block_max.back(), Log::cycle);
      LineRecord& r = line_record(l.line);
      // The bridge enters the error state when the failed write retires, so a
      // relaxed write that arrives before that may still commit
      if (s.error) {
        if (o.relaxed) {
          o.may_fail = true;
        } else {
          o.must_fail = true;
          o.doomed_by = s.cause;
        }
        s.block_dirty[o.seq / 256] = true;
      }
      bool behind_quarantine = r.quarantined;
      if (behind_drain(r, true) && !o.may_fail && !o.must_fail) {
        o.may_fail = true;
        o.chain_may_fail = true;
      }
      r.pending.push_back(o.uid);
      r.all_ops.push_back(o.uid);
      s.invisible[o.seq] = o.uid;
      b.ops.push_back(o.uid);
      ops_.push_back(o);
      debug(3, "ref: line op %s mask %016llx%s", op_text(o).c_str(), (unsigned long long)o.mask,
            o.must_fail ? " (fails)" : "");
      if (behind_quarantine) {
        fail_behind(ops_.back(), "behind a quarantined head");
        fail_reads_behind(r, ops_.back().order, false, "behind a write that failed behind a quarantined head");
      }
    }
  }
  bursts_.push_back(b);
  return b.uid;
}

void RefModel::b_received(uint64_t burst_uid, int resp) {
  BurstRecord& b = bursts_[burst_uid];
  if (b.answered) {
    fail("ref: burst %llu answered twice", (unsigned long long)burst_uid);
    return;
  }
  b.answered = true;
  b.resp = resp;
  b.b_cycle = Log::cycle;
  if (resp != RESP_OKAY && resp != RESP_SLVERR) {
    fail("ref: BRESP %d for ID 0x%02x (only OKAY and SLVERR are allowed)", resp, b.id);
    return;
  }
  if (b.refused) {
    if (resp != RESP_SLVERR) fail("ref: refused burst on ID 0x%02x answered OKAY", b.id);
    return;
  }

  bool any_must = false;
  bool any_may = false;
  for (uint64_t uid : b.ops) {
    any_must |= ops_[uid].must_fail;
    any_may |= ops_[uid].may_fail;
  }

  if (resp == RESP_OKAY) {
    if (any_must) fail("ref: burst on ID 0x%02x stream %d answered OKAY, a line op of it must fail", b.id, b.stream);
    for (uint64_t uid : b.ops) {
      OpRecord& o = ops_[uid];
      if (o.maybe_applied && !o.applied) promote(uid);
      if (visible(o)) continue;
      if (o.nosnoop) {
        fail("ref: B on ID 0x%02x before the NsComp of its line op %s", b.id, op_text(o).c_str());
      } else if (bridge_holds && bridge_holds(o.line)) {
        o.obligated = true;
        line_record(o.line).obligations.insert(uid);
      } else {
        fail("ref: B on ID 0x%02x before its line op %s is visible", b.id, op_text(o).c_str());
      }
    }
  } else {
    ++failed_bursts_;
    for (uint64_t uid : b.ops) fence_changed(ops_[uid]);
    if (!any_must && !any_may)
      fail("ref: burst on ID 0x%02x stream %d answered SLVERR, none of its line ops can fail", b.id, b.stream);

    // A failed write puts its stream in the error state when it retires, which is before its B
    uint64_t cause = kNever;
    for (uint64_t uid : b.ops)
      if (ops_[uid].may_fail && cause == kNever) cause = uid;
    if (!any_must && cause != kNever) {
      debug(1, "ref: line op %s or a younger one of its burst failed", op_text(ops_[cause]).c_str());
      enter_error_late(b.stream, ops_[cause].seq, cause);
    }

    // Drop the no-snoop line ops that sent no WriteNoSnoop, because they can only
    // have failed. Left pending, an empty one would match a younger empty
    // WriteNoSnoop of its line.
    for (uint64_t uid : b.ops) {
      const OpRecord& o = ops_[uid];
      if (!o.nosnoop || o.ns_sent) continue;
      LineRecord& r = line_record(o.line);
      auto p = std::find(r.pending.begin(), r.pending.end(), uid);
      if (p != r.pending.end()) r.pending.erase(p);
    }
  }

  // Settle ops that were missing from a release
  for (auto it = suspects_.begin(); it != suspects_.end();) {
    const OpRecord& o = ops_[*it];
    if (o.burst != burst_uid) {
      ++it;
      continue;
    }
    if (resp == RESP_OKAY)
      fail("ref: line op %s was not visible when a younger write of its stream was seen, and its B is OKAY",
           op_text(o).c_str());
    it = suspects_.erase(it);
  }
}

bool RefModel::acquire_sent(uint64_t line, int txn, int acq_op, Cycle sent) {
  // Candidates: the oldest pending writes that may already be done or failed,
  // and the first that is neither. A failing write may still acquire before
  // its stream's failure retires.
  LineRecord& r = line_record(line);
  std::vector<uint64_t> candidates;
  for (uint64_t p : r.pending) {
    const OpRecord& o = ops_[p];
    if (o.nosnoop) continue;
    candidates.push_back(p);
    if (!o.maybe_applied && !o.may_fail && !o.must_fail) break;
  }
  if (candidates.empty()) {
    fail("ref: %s for line 0x%llx (txn %d) with no write to that line pending", acq_name(acq_op),
         (unsigned long long)line, txn);
    return false;
  }

  // The opcode tells a full mask from a partial one
  int uid = -1;
  int matching = 0;
  for (uint64_t c : candidates) {
    int want = ops_[c].mask == kFullMask ? ACQ_CLAIM_UNIQUE : ACQ_READ_UNIQUE;
    if (want != acq_op) continue;
    if (uid < 0) uid = int(c);
    ++matching;
  }
  if (uid < 0) {
    const OpRecord& o = ops_[candidates.back()];
    if (candidates.size() == 1)
      fail("ref: %s for line op %s with mask %016llx, expected %s for the oldest pending write of the line",
           acq_name(acq_op), op_text(o).c_str(), (unsigned long long)o.mask,
           acq_name(o.mask == kFullMask ? ACQ_CLAIM_UNIQUE : ACQ_READ_UNIQUE));
    uid = int(candidates.back());
  }
  ++ops_[uid].acquires;
  txn_op_[txn] = uid;

  // A write whose failure has retired may still acquire and then release with CleanEvict
  const OpRecord& chosen = ops_[uid];
  if (!may_still_acquire(chosen, sent) && !noted_failed_acquire_) {
    noted_failed_acquire_ = true;
    info("note: %s for line op %s after its failure retired (it must release with CleanEvict)", acq_name(acq_op),
         op_text(chosen).c_str());
  }
  return matching == 1 && may_still_acquire(chosen, sent);
}

// An op known to be visible whose data is in the value: it and every older
// write of the line are applied (writes to one line take effect in order)
void RefModel::promote(uint64_t uid) {
  OpRecord& target = ops_[uid];
  LineRecord& r = line_record(target.line);
  if (target.applied || r.epoch) return;
  auto end = std::find(r.pending.begin(), r.pending.end(), uid);
  if (end == r.pending.end()) return;
  std::vector<uint64_t> done;
  for (auto it = r.pending.begin(); it != end + 1; ++it)
    if (!ops_[*it].must_fail && !ops_[*it].nosnoop) done.push_back(*it);
  for (uint64_t d : done) {
    set_applied(ops_[d]);
    if (ops_[d].hist_index == kNever) ops_[d].hist_index = target.hist_index;
    r.pending.erase(std::find(r.pending.begin(), r.pending.end(), d));
  }
}

void RefModel::bridge_granted(uint64_t line, const Line& base) {
  LineRecord& r = line_record(line);
  if (base != r.value)
    fail("ref: home grants line 0x%llx with a value the reference does not hold:%s", (unsigned long long)line,
         diff_lines(base, r.value).c_str());
  r.epoch = true;
  r.base = base;
  for (uint64_t uid : r.pending) {
    OpRecord& o = ops_[uid];
    if (!o.applied && !o.maybe_applied) raise_visible(o, Log::cycle);
  }
}

void RefModel::set_applied(OpRecord& o) {
  o.applied = true;
  o.applied_cycle = Log::cycle;
  ++applied_count_;
  if (!o.nosnoop) streams_[o.stream].invisible.erase(o.seq);
  if (!o.relaxed) {
    std::map<int, uint64_t>& newest = line_record(o.line).newest;
    auto it = newest.find(o.stream);
    if (it == newest.end())
      newest[o.stream] = o.uid;
    else if (ops_[it->second].seq < o.seq)
      it->second = o.uid;
  }
}

void RefModel::bridge_data(uint64_t line, const Line& value, const char* source) {
  LineRecord& r = line_record(line);
  if (!r.epoch) {
    // A second copy of data already returned, from a crossing
    if (value != r.value)
      fail("ref: %s for line 0x%llx outside a grant carries a new value:%s", source, (unsigned long long)line,
           diff_lines(value, r.value).c_str());
    resolve_obligations(line, source);
    return;
  }

  // Find every prefix of the pending writes, failed ones skipped, that gives the value
  std::vector<uint64_t> pending(r.pending.begin(), r.pending.end());
  std::vector<std::vector<uint64_t>> matches;
  std::vector<uint64_t> chosen;
  long budget = 20000;
  bool allow_failed = false;
  std::function<void(size_t, const Line&)> search = [&](size_t i, const Line& cur) {
    if (--budget < 0) return;
    if (cur == value) matches.push_back(chosen);
    if (i == pending.size()) return;
    OpRecord& o = ops_[pending[i]];
    if (o.nosnoop) return;
    if (o.must_fail && !allow_failed) {
      search(i + 1, cur);
      return;
    }
    if (o.may_fail || o.must_fail) search(i + 1, cur);
    chosen.push_back(o.uid);
    search(i + 1, apply_op(o, cur));
    chosen.pop_back();
  };
  search(0, r.base);

  if (matches.empty()) {
    Line all = r.base;
    std::string list;
    for (uint64_t uid : pending) {
      const OpRecord& o = ops_[uid];
      if (o.nosnoop) continue;
      if (!o.must_fail) all = apply_op(o, all);
      list += " " + op_text(o) + (o.must_fail ? "(fails)" : "");
    }

    // Name the failed writes that would explain the value
    allow_failed = true;
    budget = 20000;
    search(0, r.base);
    std::string failed;
    if (!matches.empty())
      for (uint64_t uid : matches.front())
        if (ops_[uid].must_fail) failed += " " + op_text(ops_[uid]);
    fail("ref: %s for line 0x%llx matches no prefix of its writes in allocation order%s%s; against all pending:%s;"
         " pending:%s",
         source, (unsigned long long)line, failed.empty() ? "" : "; it holds failed write", failed.c_str(),
         diff_lines(value, all).c_str(), list.c_str());
    r.epoch = false;
    set_value(r, value);
    return;
  }

  // Take the shortest prefix as applied and mark the rest as possibly applied
  size_t best = 0;
  for (size_t m = 1; m < matches.size(); ++m)
    if (matches[m].size() < matches[best].size()) best = m;
  std::vector<uint64_t> newly = matches[best];
  for (const auto& m : matches)
    for (uint64_t uid : m) ops_[uid].maybe_applied = true;
  for (uint64_t uid : newly) {
    OpRecord& o = ops_[uid];
    set_applied(o);
    r.pending.erase(std::find(r.pending.begin(), r.pending.end(), uid));
  }
  note_atomic_olds(r.base, matches);
  r.epoch = false;
  set_value(r, value);
  for (const auto& m : matches)
    for (uint64_t uid : m)
      if (ops_[uid].hist_index == kNever) ops_[uid].hist_index = r.history.size() - 1;
  debug(2, "ref: %s line 0x%llx applies %zu writes", source, (unsigned long long)line, newly.size());

  for (uint64_t uid : newly)
    if (!ops_[uid].relaxed) check_older_visible(ops_[uid], source);
  resolve_obligations(line, source);
}

void RefModel::bridge_dropped(uint64_t line, const char* source) {
  LineRecord& r = line_record(line);
  r.epoch = false;
  resolve_obligations(line, source);
}

void RefModel::resolve_obligations(uint64_t line, const char* source) {
  LineRecord& r = line_record(line);
  std::vector<uint64_t> obligations(r.obligations.begin(), r.obligations.end());
  r.obligations.clear();
  for (uint64_t uid : obligations) {
    OpRecord& o = ops_[uid];
    o.obligated = false;
    if (o.maybe_applied && !o.applied) promote(uid);
    if (visible(o) || may_be_invisible(o)) continue;
    const BurstRecord& b = bursts_[o.burst];
    if (b.answered && b.resp == RESP_OKAY) {
      fail("ref: %s for line 0x%llx lacks line op %s, which was visible already (B OKAY or a younger write "
           "seen)",
           source, (unsigned long long)line, op_text(o).c_str());
    } else if (!b.answered) {
      suspects_.insert(uid);
    }
  }
}

void RefModel::check_older_visible(const OpRecord& w, const char* where) {
  StreamRecord& s = streams_[w.stream];
  for (auto it = s.invisible.begin(); it != s.invisible.end() && it->first < w.seq;) {
    OpRecord& o = ops_[it->second];
    if (visible(o)) {
      it = s.invisible.erase(it);
      continue;
    }
    ++it;
    if (may_be_invisible(o)) continue;
    if (o.nosnoop) {
      fail("ref: %s: write %s is visible before the NsComp of older no-snoop write %s", where, op_text(w).c_str(),
           op_text(o).c_str());
    } else if (bridge_holds && bridge_holds(o.line)) {
      if (!o.obligated) {
        o.obligated = true;
        line_record(o.line).obligations.insert(o.uid);
      }
    } else {
      fail("ref: %s: write %s is visible while older write %s of its stream is not", where, op_text(w).c_str(),
           op_text(o).c_str());
    }
  }
}

void RefModel::acquire_failed(int txn, const char* why) {
  if (txn >= kReadTxnBase) {
    read_failed(txn, why);
    return;
  }
  auto it = txn_op_.find(txn);
  if (it == txn_op_.end()) {
    fail("ref: failure of txn %d that has no acquire", txn);
    return;
  }
  fail_op(ops_[it->second], why);
}

void RefModel::acquire_timed_out(int txn) {
  if (txn >= kReadTxnBase) {
    read_timed_out(txn);
    return;
  }
  auto it = txn_op_.find(txn);
  if (it == txn_op_.end()) {
    fail("ref: timeout of txn %d that has no acquire", txn);
    return;
  }
  // A line op that has already failed leaves its stream's error state alone
  OpRecord& head = ops_[it->second];
  if (failed_already(head))
    debug(1, "ref: line op %s times out after its failure", op_text(head).c_str());
  else
    fail_op(head, "timeout");
  LineRecord& r = line_record(head.line);
  quarantine(r, txn, head.order);

  // Every op linked behind the quarantined head fails
  bool behind = false;
  for (uint64_t uid : r.pending) {
    if (uid == head.uid) {
      behind = true;
      continue;
    }
    if (behind && !ops_[uid].must_fail) fail_behind(ops_[uid], "behind a quarantined head");
  }
  fail_reads_behind(r, head.order, true, "behind a quarantined head");
}

void RefModel::writeback_timed_out(uint64_t line, int txn, uint64_t order_limit) {
  LineRecord& r = line_record(line);

  // The WriteBack carries the newest write of the line that can have committed
  // when it left. Writes allocated since then wait behind it.
  int uid = -1;
  for (auto it = r.pending.rbegin(); it != r.pending.rend() && uid < 0; ++it)
    if (!ops_[*it].must_fail && ops_[*it].order < order_limit) uid = int(*it);
  for (auto it = r.all_ops.rbegin(); it != r.all_ops.rend() && uid < 0; ++it)
    if (ops_[*it].applied && ops_[*it].order < order_limit) uid = int(*it);
  if (uid < 0) {
    fail("ref: WriteBack timeout on line 0x%llx, which has no write", (unsigned long long)line);
    return;
  }
  OpRecord& head = ops_[uid];
  debug(1, "ref: WriteBack of %s times out", op_text(head).c_str());
  enter_error(head.stream, head.seq, head.uid);
  quarantine(r, txn, head.order);
  bool behind = false;
  for (uint64_t p : r.pending) {
    if (p == head.uid) {
      behind = true;
      continue;
    }
    if (behind && !ops_[p].must_fail) fail_behind(ops_[p], "behind a quarantined head");
  }
  fail_reads_behind(r, head.order, true, "behind a quarantined WriteBack");
}

void RefModel::late_answer(int txn, bool holds_line) {
  // The quarantined tracker and those failed behind it leave the chain one by
  // one after the answer, and an op that links behind any of them still fails
  for (auto& entry : lines_) {
    LineRecord& r = entry.second;
    if (!r.quarantined || r.quarantine_txn != txn) continue;
    ChainDrain& d = r.drain;
    d = ChainDrain();
    d.open = true;
    d.txn = txn;
    // Answer with no fabric message, 4
    d.base = holds_line ? kNever : Log::cycle + 4;
    (txn < kReadTxnBase ? d.writes : d.reads) = true;

    // Count every op behind the quarantined tracker
    for (uint64_t uid : r.all_ops)
      if (ops_[uid].order > r.quarantine_order) {
        ++d.failed;
        d.writes = true;
      }
    for (uint64_t uid : r.reads)
      if (reads_[uid].order > r.quarantine_order) {
        ++d.failed;
        d.reads = true;
      }

    // Bound the trackers held now and the line ops not yet allocated
    d.write_held = std::min(write_trackers_, writes_accepted_ - writes_at_reset_);
    d.read_held = std::min(read_trackers_, reads_accepted_ - reads_at_reset_);
    for (const BurstRecord& b : bursts_)
      if (!b.refused && !b.answered && !b.abandoned) d.write_pending += b.ops.size();
    for (const ReadOpRecord& o : reads_) d.read_pending += !o.answered && !o.abandoned;
    d.writes_accepted = writes_accepted_;
    d.reads_accepted = reads_accepted_;
    r.quarantined = false;
    debug(1, "ref: late answer on txn %d, %llu ops behind it, %llu write and %llu read line ops unanswered%s", txn,
          (unsigned long long)d.failed, (unsigned long long)d.write_pending, (unsigned long long)d.read_pending,
          holds_line ? ", the line is held until its release" : "");
    reopen_behind(r);
  }
}

// The quarantined tracker leaves within a cycle of the CleanEvict or snoop
// answer that releases the line after its late answer
void RefModel::line_released(uint64_t line, int txn) {
  auto it = lines_.find(line);
  if (it == lines_.end()) return;
  ChainDrain& d = it->second.drain;
  if (!d.open || d.base != kNever || (txn >= 0 && txn != d.txn)) return;
  // CleanEvict flit or snoop answer, 1
  d.base = Log::cycle + 1;
  debug(1, "ref: line 0x%llx released after the late answer on txn %d", (unsigned long long)line, d.txn);
}

void RefModel::ns_data(uint64_t line, int txn, const Line& data, Mask be, bool performed) {
  LineRecord& r = line_record(line);
  int uid = -1;
  for (uint64_t p : r.pending) {
    const OpRecord& o = ops_[p];
    // A write that may have failed and does not match has failed
    bool matches = be == o.mask && equal_under(data, o.data, o.mask);
    if (o.nosnoop && !o.ns_sent && o.may_fail && !matches) continue;
    if (o.nosnoop && !o.ns_sent && (!o.must_fail || o.may_fail)) {
      uid = int(p);
      break;
    }
    if (o.nosnoop) continue;
    if (!o.must_fail && !o.may_fail) {
      fail("ref: WriteNoSnoop to line 0x%llx ahead of older write %s to the line", (unsigned long long)line,
           op_text(o).c_str());
      return;
    }
  }
  if (uid < 0) {
    fail("ref: WriteNoSnoop (txn %d) for line 0x%llx with no no-snoop write pending", txn, (unsigned long long)line);
    return;
  }
  OpRecord& o = ops_[uid];
  txn_op_[txn] = uid;
  o.ns_sent = true;
  if (be != o.mask)
    fail("ref: WriteNoSnoop for %s has byte enables %016llx, the write's mask is %016llx", op_text(o).c_str(),
         (unsigned long long)be, (unsigned long long)o.mask);
  else if (!equal_under(data, o.data, o.mask))
    fail("ref: WriteNoSnoop for %s carries wrong data:%s", op_text(o).c_str(),
         diff_lines(merge(data, o.data, ~o.mask), o.data).c_str());
  if (!performed) return;
  if (o.must_fail && !o.may_fail) fail("ref: failed line op %s reached memory", op_text(o).c_str());
  r.pending.erase(std::find(r.pending.begin(), r.pending.end(), o.uid));
  set_applied(o);
  set_value(r, merge(r.value, data, be));
  o.hist_index = r.history.size() - 1;
  if (!o.relaxed) check_older_visible(o, "WriteNoSnoop");
}

void RefModel::ns_complete(int txn) {
  auto it = txn_op_.find(txn);
  if (it == txn_op_.end()) return;
  OpRecord& o = ops_[it->second];
  o.nscomp = true;
  raise_visible(o, Log::cycle);
  streams_[o.stream].invisible.erase(o.seq);
}

void RefModel::ns_failed(int txn, const char* why) {
  auto it = txn_op_.find(txn);
  if (it == txn_op_.end()) return;
  OpRecord& o = ops_[it->second];
  LineRecord& r = line_record(o.line);
  auto p = std::find(r.pending.begin(), r.pending.end(), o.uid);
  if (p != r.pending.end()) r.pending.erase(p);
  fail_op(o, why);
}

void RefModel::ns_timed_out(int txn) {
  auto it = txn_op_.find(txn);
  if (it == txn_op_.end()) return;
  OpRecord& o = ops_[it->second];
  // The data already reached memory, but the bridge answers SLVERR
  bool failed = failed_already(o);
  o.may_fail = true;
  if (failed)
    fence_changed(o);
  else
    fail_op(o, "WriteNoSnoop timeout");
  LineRecord& r = line_record(o.line);
  quarantine(r, txn, o.order);

  // Every op linked behind the quarantined WriteNoSnoop fails
  for (uint64_t uid : r.pending)
    if (ops_[uid].order > o.order && !ops_[uid].must_fail) fail_behind(ops_[uid], "behind a quarantined WriteNoSnoop");
  fail_reads_behind(r, o.order, true, "behind a quarantined WriteNoSnoop");
}

void RefModel::cpu_store(int cpu, uint64_t line, const Line& data, Mask mask) {
  LineRecord& r = line_record(line);
  if (r.epoch) fail("ref: CPU %d stores to line 0x%llx while the bridge holds it", cpu, (unsigned long long)line);
  set_value(r, merge(r.value, data, mask));
}

void RefModel::observe(const char* agent, uint64_t line, const Line& v) {
  ++observations_;
  LineRecord& r = line_record(line);
  if (v != r.value) {
    fail("ref: %s sees line 0x%llx with a value the reference does not hold:%s", agent, (unsigned long long)line,
         diff_lines(v, r.value).c_str());
    return;
  }

  // Every non-relaxed write in the value needs its older writes visible
  for (const auto& entry : r.newest) check_older_visible(ops_[entry.second], agent);
}

void RefModel::reset() {
  for (OpRecord& o : ops_)
    if ((!o.applied || (o.nosnoop && !o.nscomp)) && !o.must_fail) o.abandoned = true;
  for (BurstRecord& b : bursts_)
    if (!b.answered) b.abandoned = true;
  for (auto& entry : lines_) {
    LineRecord& r = entry.second;
    r.pending.clear();
    r.epoch = false;
    r.obligations.clear();
    r.quarantined = false;
    r.drain = ChainDrain();
  }
  for (StreamRecord& s : streams_) {
    s.invisible.clear();
    s.error = false;
  }
  for (int id = 0; id < 256; ++id) stream_map_[id] = id & 63;
  writes_at_reset_ = writes_accepted_;
  reads_at_reset_ = reads_accepted_;
  txn_op_.clear();
  suspects_.clear();
  // Reset empties every chain, answered or not
  for (ReadOpRecord& o : reads_) {
    if (!o.answered) o.abandoned = true;
    o.left = true;
  }
  read_txn_op_.clear();
  read_txn_candidates_.clear();
}

void RefModel::final_check() {
  for (auto& entry : lines_) {
    uint64_t line = entry.first;
    LineRecord& r = entry.second;
    if (r.epoch) fail("ref: the bridge still holds line 0x%llx at the end", (unsigned long long)line);

    // Writes never seen must change nothing, or have failed
    Line cur = r.value;
    for (uint64_t uid : r.pending) {
      OpRecord& o = ops_[uid];
      if (may_be_invisible(o)) continue;
      if (o.nosnoop) {
        fail("ref: no-snoop line op %s never reached memory", op_text(o).c_str());
        continue;
      }
      cur = apply_op(o, cur);
      if (cur != r.value) {
        fail("ref: line op %s never became visible", op_text(o).c_str());
        break;
      }
    }
    if (home_value) {
      Line home = home_value(line);
      if (home != r.value)
        fail("ref: home holds line 0x%llx with a value that differs from the reference:%s",
             (unsigned long long)line, diff_lines(home, r.value).c_str());
    }
  }
  for (const OpRecord& o : ops_)
    if (o.nosnoop && o.ns_sent && !o.nscomp && !o.must_fail && !o.abandoned)
      fail("ref: no-snoop line op %s never completed", op_text(o).c_str());
  for (const BurstRecord& b : bursts_)
    if (!b.answered && !b.abandoned) fail("ref: burst on ID 0x%02x was never answered", b.id);
  check_atomics_final();
  for (const ReadOpRecord& o : reads_)
    if (!o.answered && !o.abandoned)
      fail("ref: read line op of ID 0x%02x for line 0x%llx was never answered", o.id, (unsigned long long)o.line);
}

// Read fences: per stream, the latest cycle at which each write can have become visible

void RefModel::raise_visible(OpRecord& o, Cycle at) {
  if (at <= o.earliest_visible) return;
  o.earliest_visible = at;
  StreamRecord& s = streams_[o.stream];
  if (o.seq >= s.visible_from.size()) return;
  s.visible_from[o.seq] = at;
  if (!may_be_invisible(o)) s.block_max[o.seq / 256] = std::max(s.block_max[o.seq / 256], at);
}

void RefModel::fence_changed(const OpRecord& o) {
  StreamRecord& s = streams_[o.stream];
  if (o.seq / 256 < s.block_dirty.size()) s.block_dirty[o.seq / 256] = true;
}

Cycle RefModel::fence_bound(int stream, uint64_t seq_bound) {
  // Failed or abandoned writes never become visible, so they set no bound
  StreamRecord& s = streams_[stream];
  auto counts = [this, &s](uint64_t seq) { return !may_be_invisible(ops_[s.seq_uid[seq]]); };
  Cycle bound = 0;
  uint64_t full = seq_bound / 256;
  for (uint64_t b = 0; b < full; ++b) {
    if (s.block_dirty[b]) {
      Cycle m = 0;
      for (uint64_t q = b * 256; q < (b + 1) * 256; ++q)
        if (counts(q)) m = std::max(m, s.visible_from[q]);
      s.block_max[b] = m;
      s.block_dirty[b] = false;
    }
    bound = std::max(bound, s.block_max[b]);
  }
  for (uint64_t q = full * 256; q < seq_bound; ++q)
    if (counts(q)) bound = std::max(bound, s.visible_from[q]);
  return bound;
}

// Reads

uint64_t RefModel::ar_accepted(const BurstSpec& spec) {
  ReadBurstRecord b;
  b.uid = read_bursts_.size();
  b.id = spec.id;
  b.stream = stream_of(spec.id);
  b.refused = spec.refused;
  b.ar_cycle = Log::cycle;
  if (!spec.refused) {
    for (const LineOpSpec& l : spec.ops) {
      ++reads_accepted_;
      ReadOpRecord o;
      o.uid = reads_.size();
      o.burst = b.uid;
      o.id = spec.id;
      o.stream = b.stream;
      o.line = l.line;
      o.order = next_order_++;
      o.write_bound = streams_[b.stream].next_seq;
      o.ar_cycle = Log::cycle;
      o.nosnoop = spec.user & USER_NOSNOOP;
      LineRecord& r = line_record(l.line);
      if (r.quarantined)
        o.must_fail = o.quarantine_failed = true;
      else if (behind_drain(r, false))
        o.may_fail = true;
      r.reads.push_back(o.uid);
      b.ops.push_back(o.uid);
      reads_.push_back(o);
      debug(3, "ref: read line op %llu, ID 0x%02x stream %d line 0x%llx%s", (unsigned long long)o.uid, o.id,
            o.stream, (unsigned long long)o.line, o.must_fail ? " (fails)" : "");
    }
  }
  read_bursts_.push_back(b);
  return b.uid;
}

void RefModel::fail_reads_behind(LineRecord& r, uint64_t order, bool cross, const char* why) {
  for (uint64_t uid : r.reads) {
    ReadOpRecord& o = reads_[uid];
    if (o.answered || o.abandoned || o.must_fail) continue;
    // Reads are allocated apart from writes, so a read accepted on either side
    // of a write may have linked behind it, unless it has left the chain
    if (cross) {
      if (o.left) continue;
      debug(1, "ref: read line op %llu of line 0x%llx may fail (%s)", (unsigned long long)uid,
            (unsigned long long)o.line, why);
      o.may_fail = true;
      continue;
    }
    if (o.order <= order) continue;
    debug(1, "ref: read line op %llu of line 0x%llx fails (%s)", (unsigned long long)uid, (unsigned long long)o.line,
          why);
    o.must_fail = true;
    o.left = true;
    o.quarantine_failed = true;
  }
}

bool RefModel::read_acquire_sent(uint64_t line, int txn, int acq_op) {
  // The acquirer heads the line's chain: either the read that used this
  // transaction ID before (a retry or replay), or the oldest read that never
  // acquired once every older read may have left
  LineRecord& r = line_record(line);
  std::vector<uint64_t> candidates;
  bool certain = false;
  auto it = read_txn_op_.find(txn);
  if (it != read_txn_op_.end()) {
    ReadOpRecord& previous = reads_[it->second];
    if (previous.line == line && !previous.left && !previous.abandoned) {
      candidates.push_back(previous.uid);
      certain = !previous.maybe_left;
    }
  }
  if (!certain) {
    for (uint64_t uid : r.reads) {
      ReadOpRecord& o = reads_[uid];
      if (o.left || o.abandoned) continue;
      if (o.acquires == 0 && !o.must_fail) {
        candidates.push_back(uid);
        break;
      }
      if (o.must_fail) continue;
      if (o.maybe_left && o.txn != txn) {
        // Another tracker acquires, so this read kept its data and left
        o.left = true;
        continue;
      }
      if (o.maybe_left) continue;
      break;
    }
  }

  // The opcode tells a coherent read from a no-snoop one
  std::vector<uint64_t> fitting;
  for (uint64_t c : candidates)
    if ((reads_[c].nosnoop ? ACQ_READ_NO_SNOOP : ACQ_READ_SHARED) == acq_op) fitting.push_back(c);
  if (fitting.empty()) {
    if (candidates.empty())
      fail("ref: %s for line 0x%llx (txn %d) with no read of that line waiting to acquire", acq_name(acq_op),
           (unsigned long long)line, txn);
    else
      fail("ref: %s for line 0x%llx (txn %d), expected %s for the read at the head of the line", acq_name(acq_op),
           (unsigned long long)line, txn, acq_name(reads_[candidates.front()].nosnoop ? ACQ_READ_NO_SNOOP : ACQ_READ_SHARED));
    return false;
  }
  ReadOpRecord& chosen = reads_[fitting.front()];
  ++chosen.acquires;
  chosen.txn = txn;
  chosen.maybe_left = false;
  read_txn_op_[txn] = chosen.uid;
  read_txn_candidates_[txn] = fitting;
  return fitting.size() == 1;
}

void RefModel::read_data(int txn) {
  auto it = read_txn_op_.find(txn);
  if (it == read_txn_op_.end()) return;
  ReadOpRecord& o = reads_[it->second];
  if (o.nosnoop) o.left = true;
}

void RefModel::read_released(int txn) {
  auto it = read_txn_op_.find(txn);
  if (it != read_txn_op_.end()) reads_[it->second].left = true;
}

void RefModel::read_snooped(int txn) {
  auto it = read_txn_op_.find(txn);
  if (it != read_txn_op_.end() && !reads_[it->second].left) reads_[it->second].maybe_left = true;
}

void RefModel::read_failed(int txn, const char* why) {
  auto it = read_txn_candidates_.find(txn);
  if (it == read_txn_candidates_.end()) {
    fail("ref: failure of read txn %d that has no acquire", txn);
    return;
  }
  for (uint64_t uid : it->second) {
    ReadOpRecord& o = reads_[uid];
    debug(1, "ref: read line op %llu of line 0x%llx %s (%s)", (unsigned long long)uid, (unsigned long long)o.line,
          it->second.size() == 1 ? "fails" : "may fail", why);
    if (it->second.size() == 1) {
      o.must_fail = true;
      o.left = true;
    } else {
      o.may_fail = true;
    }
  }
}

void RefModel::read_timed_out(int txn) {
  auto it = read_txn_candidates_.find(txn);
  if (it == read_txn_candidates_.end()) {
    fail("ref: timeout of read txn %d that has no acquire", txn);
    return;
  }
  read_failed(txn, "timeout");
  ReadOpRecord& head = reads_[it->second.front()];
  LineRecord& r = line_record(head.line);
  quarantine(r, txn, head.order);
  // Writes are allocated apart from reads, so a write accepted on either side of
  // the read may be ahead of it or behind it. Every op ahead of the read left the
  // chain before the read acquired, so a write that no release has shown is behind it.
  for (uint64_t uid : r.pending) {
    OpRecord& o = ops_[uid];
    if (o.must_fail || o.ns_sent) continue;
    if (!o.maybe_applied) {
      fail_behind(o, "behind a quarantined read");
      continue;
    }
    debug(1, "ref: line op %s may fail behind a quarantined read", op_text(o).c_str());
    o.may_fail = true;
    o.chain_may_fail = true;
    fence_changed(o);
  }
  fail_reads_behind(r, head.order, false, "behind a quarantined read");
}

void RefModel::read_returned(uint64_t read_uid, int resp, const Line& v, Mask mask, Cycle first_beat) {
  ReadOpRecord& o = reads_[read_uid];
  ++observations_;
  if (o.answered) {
    fail("ref: read line op of ID 0x%02x for line 0x%llx answered twice", o.id, (unsigned long long)o.line);
    return;
  }
  o.answered = true;
  if (resp != RESP_OKAY && resp != RESP_SLVERR) {
    fail("ref: RRESP %d on ID 0x%02x (only OKAY and SLVERR are allowed)", resp, o.id);
    return;
  }
  if (resp == RESP_SLVERR) {
    if (!o.must_fail && !o.may_fail)
      fail("ref: read of line 0x%llx on ID 0x%02x answered SLVERR, but no Error, timeout or quarantine hit it",
           (unsigned long long)o.line, o.id);
    // A failed read never acquires again
    o.left = true;
    return;
  }
  if (o.must_fail) {
    fail("ref: read of line 0x%llx on ID 0x%02x answered OKAY, but its acquire failed or it linked behind a "
         "quarantined head",
         (unsigned long long)o.line, o.id);
    return;
  }

  // Bound the instant from below by the AR and the older writes of the stream
  LineRecord& r = line_record(o.line);
  Cycle lower = std::max(o.ar_cycle, fence_bound(o.stream, o.write_bound));

  // Require every older write of the stream to this line in the value
  uint64_t need = 0;
  const OpRecord* newest = nullptr;
  for (uint64_t uid : r.all_ops) {
    const OpRecord& w = ops_[uid];
    if (w.stream != o.stream || w.order > o.order || may_be_invisible(w)) continue;
    if (w.hist_index == kNever) {
      fail("ref: read of line 0x%llx on ID 0x%02x returned before older write %s of its stream reached the home",
           (unsigned long long)o.line, o.id, op_text(w).c_str());
      return;
    }
    if (w.hist_index >= need) {
      need = w.hist_index;
      newest = &w;
    }
  }

  // Find the value in the line's history between that bound and the first beat
  bool held = false, too_old = false, too_early = false, too_late = false;
  for (size_t h = 0; h < r.history.size() && !held; ++h) {
    if (!equal_under(r.history[h].second, v, mask)) continue;
    Cycle start = r.history[h].first;
    Cycle end = h + 1 < r.history.size() ? r.history[h + 1].first : kNever;
    if (h < need)
      too_old = true;
    else if (end <= lower)
      too_early = true;
    else if (start >= first_beat)
      too_late = true;
    else
      held = true;
  }
  if (held) return;
  if (too_early)
    fail("ref: read of line 0x%llx on ID 0x%02x returns a value the line last held before cycle %llu, when its "
         "older writes could first be visible (AR at %llu)",
         (unsigned long long)o.line, o.id, (unsigned long long)lower, (unsigned long long)o.ar_cycle);
  else if (too_old)
    fail("ref: read of line 0x%llx on ID 0x%02x returns a value older than write %s of its stream",
         (unsigned long long)o.line, o.id, newest ? op_text(*newest).c_str() : "?");
  else if (too_late)
    fail("ref: read of line 0x%llx on ID 0x%02x returns a value the line took only after its first R beat",
         (unsigned long long)o.line, o.id);
  else
    fail("ref: read of line 0x%llx on ID 0x%02x returns a value the line never held:%s", (unsigned long long)o.line,
         o.id, diff_lines(merge(r.value, v, mask), r.value).c_str());
}

}  // namespace tb
