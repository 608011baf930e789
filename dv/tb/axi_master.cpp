// AXI4 master
#include "axi_master.h"

#include <algorithm>

namespace tb {

uint64_t AxiMaster::beat_addr(uint64_t addr, int len, int size, int burst, int beat) {
  const uint64_t space = (1ull << 48) - 1;
  uint64_t bytes = 1ull << std::min(size, 6);
  uint64_t aligned = addr & ~(bytes - 1);
  if (burst == BURST_FIXED || beat == 0) return addr & space;
  if (burst == BURST_WRAP) {
    // Beats after the first are aligned and wrap at the burst's boundary
    uint64_t wrap = bytes * uint64_t(len + 1);
    uint64_t lower = addr & ~(wrap - 1);
    uint64_t a = aligned + uint64_t(beat) * bytes;
    if (a >= lower + wrap) a -= wrap;
    return a & space;
  }
  return (aligned + uint64_t(beat) * bytes) & space;
}

Mask AxiMaster::beat_lanes(uint64_t addr, int len, int size, int burst, int beat) {
  uint64_t bytes = 1ull << std::min(size, 6);
  uint64_t a = beat_addr(addr, len, size, burst, beat);
  int low = int(a & 63);
  int high = int((a & ~(bytes - 1)) & 63) + int(bytes) - 1;
  Mask m = 0;
  for (int b = low; b <= high; ++b) m |= bit(b);
  return m;
}

std::vector<LineOpSpec> AxiMaster::split(const BurstSpec& spec, const std::vector<WriteBeat>& beats) {
  std::vector<LineOpSpec> ops;
  uint64_t current = ~0ull;
  for (int beat = 0; beat <= spec.len; ++beat) {
    uint64_t a = beat_addr(spec.addr, spec.len, spec.size, spec.burst, beat);
    uint64_t line = line_of(a);
    Mask m = beats[beat].strb & beat_lanes(spec.addr, spec.len, spec.size, spec.burst, beat);
    if (beat == 0 || line != current) {
      LineOpSpec op;
      op.line = line;
      ops.push_back(op);
      current = line;
    }
    ops.back().mask |= m;
    ops.back().data = merge(ops.back().data, beats[beat].data, m);
  }
  return ops;
}

bool AxiMaster::refused(const BurstSpec& spec) const {
  // Reserved burst type, a beat wider than the bus, or a WRAP of a length AXI does not allow
  if (spec.burst == 3 || spec.size > 6) return true;
  if (spec.burst == BURST_WRAP && spec.len != 1 && spec.len != 3 && spec.len != 7 && spec.len != 15) return true;
  int atop = (spec.user >> kUserAtopShift) & 7;
  if (atop == 0) return false;
  if (!atomics_built) return true;
  if (atop >= 4 || (spec.user & USER_NOSNOOP) || spec.len != 0) return true;
  bool size_ok = atop == 3 ? (spec.size >= 3 && spec.size <= 5) : (spec.size == 2 || spec.size == 3);
  if (!size_ok) return true;
  return (spec.addr & ((1ull << spec.size) - 1)) != 0;
}

AxiWrite* AxiMaster::write(int id, uint64_t addr, int len, int size, int burst, uint8_t user, StrobeMode mode,
                           double outside_lane_strobes) {
  std::unique_ptr<AxiWrite> w(new AxiWrite);
  w->tag = next_tag_++;
  w->created = Log::cycle;
  w->spec.id = id;
  w->spec.addr = addr;
  w->spec.len = len;
  w->spec.size = size;
  w->spec.burst = burst;
  w->spec.user = user;

  // Draw strobes and data beat by beat
  for (int beat = 0; beat <= len; ++beat) {
    Mask lanes = beat_lanes(addr, len, size, burst, beat);
    uint64_t line = line_of(beat_addr(addr, len, size, burst, beat));
    WriteBeat b;
    switch (mode) {
      case STROBE_FULL:
        b.strb = lanes;
        break;
      case STROBE_RANDOM:
        b.strb = lanes & rng_.next();
        break;
      case STROBE_SPARSE:
        b.strb = lanes & rng_.next() & rng_.next() & rng_.next();
        break;
      case STROBE_EMPTY:
        b.strb = 0;
        break;
    }
    b.data = gen_.fresh(line, b.strb);
    // Strobes outside the beat's lanes must be ignored
    if (rng_.chance(outside_lane_strobes)) b.strb |= ~lanes & rng_.next();
    w->beats.push_back(b);
  }
  w->spec.refused = refused(w->spec);
  if (!w->spec.refused) w->spec.ops = split(w->spec, w->beats);

  AxiWrite* raw = w.get();
  writes_.push_back(std::move(w));
  aw_queue_.push_back(raw);
  w_queue_.push_back(raw);
  return raw;
}

AxiWrite* AxiMaster::write_lines(int id, uint64_t addr, int lines, uint8_t user) {
  return write(id, addr & ~63ull, lines - 1, 6, BURST_INCR, user, STROBE_FULL);
}

AxiRead* AxiMaster::read_lines(int id, uint64_t addr, int lines, uint8_t user) {
  return read(id, addr & ~63ull, lines - 1, 6, BURST_INCR, user);
}

AxiWrite* AxiMaster::atomic(int id, uint64_t addr, int size, int opcode, uint8_t user, int len) {
  uint8_t u = uint8_t((user & 0x0f) | ((opcode & 7) << kUserAtopShift));
  AxiWrite* w = write(id, addr, len, size, BURST_INCR, u, STROBE_FULL);
  if (!w->spec.refused) fail("axi: atomics are not modelled by the reference yet");
  return w;
}

AxiRead* AxiMaster::read(int id, uint64_t addr, int len, int size, int burst, uint8_t user) {
  std::unique_ptr<AxiRead> r(new AxiRead);
  r->tag = next_tag_++;
  r->created = Log::cycle;
  r->id = id;
  r->addr = addr;
  r->len = len;
  r->size = size;
  r->burst = burst;
  r->user = user;
  r->spec.id = id;
  r->spec.addr = addr;
  r->spec.len = len;
  r->spec.size = size;
  r->spec.burst = burst;
  r->spec.user = user;

  // The atomic opcode is ignored on AR, so only the burst shape can refuse a read
  BurstSpec shape = r->spec;
  shape.user = 0;
  r->spec.refused = refused(shape);
  if (!r->spec.refused) {
    uint64_t current = ~0ull;
    for (int beat = 0; beat <= len; ++beat) {
      uint64_t line = line_of(beat_addr(addr, len, size, burst, beat));
      if (beat == 0 || line != current) {
        LineOpSpec op;
        op.line = line;
        r->spec.ops.push_back(op);
        r->op_beats.push_back(0);
        current = line;
      }
      r->spec.ops.back().mask |= beat_lanes(addr, len, size, burst, beat);
      r->beat_op.push_back(int(r->spec.ops.size()) - 1);
      ++r->op_beats.back();
    }
    r->lines.resize(r->spec.ops.size());
  }
  AxiRead* raw = r.get();
  reads_.push_back(std::move(r));
  ar_queue_.push_back(raw);
  return raw;
}

void AxiMaster::drive(BridgeIn& in) {
  // Write address
  if (!aw_presented_ && !aw_queue_.empty() && writes_outstanding_ < max_outstanding && rng_.chance(awvalid_prob))
    aw_presented_ = true;
  if (aw_presented_) {
    const AxiWrite* w = aw_queue_.front();
    const BurstSpec& s = w->spec;
    in.awvalid = true;
    in.awid = uint8_t(s.id);
    in.awaddr = s.addr;
    in.awlen = uint8_t(s.len);
    in.awsize = uint8_t(s.size);
    in.awburst = uint8_t(s.burst);
    in.awuser = s.user;
    in.awlock = w->lock;
    in.awcache = w->cache;
    in.awprot = w->prot;
    in.awqos = w->qos;
  }

  // Write data, in AW order, optionally ahead of its AW
  if (!w_presented_ && !w_queue_.empty()) {
    AxiWrite* w = w_queue_.front();
    bool address_seen = w->aw_done || (aw_presented_ && aw_queue_.front() == w);
    if ((address_seen || rng_.chance(early_w_prob)) && rng_.chance(wvalid_prob)) w_presented_ = true;
  }
  if (w_presented_) {
    AxiWrite* w = w_queue_.front();
    const WriteBeat& b = w->beats[w->beats_sent];
    in.wvalid = true;
    in.wdata = b.data;
    in.wstrb = b.strb;
    in.wlast = w->beats_sent == w->spec.len;
  }
  in.bready = rng_.chance(bready_prob);

  // Read address and data
  if (!ar_presented_ && !ar_queue_.empty() && reads_outstanding_ < max_outstanding_reads &&
      rng_.chance(arvalid_prob))
    ar_presented_ = true;
  if (ar_presented_) {
    const AxiRead* r = ar_queue_.front();
    in.arvalid = true;
    in.arid = uint8_t(r->id);
    in.araddr = r->addr;
    in.arlen = uint8_t(r->len);
    in.arsize = uint8_t(r->size);
    in.arburst = uint8_t(r->burst);
    in.aruser = r->user;
    in.arlock = r->lock;
    in.arcache = r->cache;
    in.arprot = r->prot;
    in.arqos = r->qos;
  }
  in.rready = rng_.chance(rready_prob);
}

void AxiMaster::sample(const BridgeIn& in, const BridgeOut& out) {
  // Address handshake
  if (in.awvalid && out.awready) {
    AxiWrite* w = aw_queue_.front();
    aw_queue_.pop_front();
    aw_presented_ = false;
    w->aw_done = true;
    w->aw_cycle = Log::cycle;
    w->ref_uid = ref_.aw_accepted(w->spec);
    b_wait_[w->spec.id].push_back(w);
    ++writes_outstanding_;
    if (atomics_built && ((w->spec.user >> kUserAtopShift) & 7) != 0) {
      std::unique_ptr<AxiRead> r(new AxiRead);
      r->tag = next_tag_++;
      r->atomic = true;
      r->id = w->spec.id;
      r->addr = w->spec.addr;
      r->size = w->spec.size;
      r->spec = w->spec;
      r->spec.ops.clear();
      r->ref_uid = w->ref_uid;
      r->ar_cycle = Log::cycle;
      r_wait_[r->id].push_back(r.get());
      ++reads_outstanding_;
      reads_.push_back(std::move(r));
    }
    ++aw_count_;
    if (first_aw_cycle_ == kNever) first_aw_cycle_ = Log::cycle;
    debug(2, "axi: AW id 0x%02x addr 0x%llx len %d size %d burst %d user 0x%02x", w->spec.id,
          (unsigned long long)w->spec.addr, w->spec.len, w->spec.size, w->spec.burst, w->spec.user);
  }

  // Data handshake
  if (in.wvalid && out.wready) {
    AxiWrite* w = w_queue_.front();
    if (!w->aw_done) fail("axi: W beat accepted ahead of its AW (ID 0x%02x)", w->spec.id);
    ++w->beats_sent;
    ++w_count_;
    w_presented_ = false;
    if (w->beats_sent == w->spec.len + 1) {
      w->last_w_cycle = Log::cycle;
      w_queue_.pop_front();
    }
  }

  // A response once valid stays valid and stable until taken
  if (b_waiting_ && (!out.bvalid || out.bid != b_held_id_ || out.bresp != b_held_resp_))
    fail("axi: BVALID or its payload changed before BREADY (ID 0x%02x)", b_held_id_);
  b_waiting_ = out.bvalid && !in.bready;
  b_held_id_ = out.bid;
  b_held_resp_ = out.bresp;
  if (r_waiting_ && !out.rvalid) fail("axi: RVALID dropped before RREADY (ID 0x%02x)", r_held_id_);
  if (r_waiting_ && out.rvalid &&
      (out.rid != r_held_id_ || out.rdata != r_held_data_ || out.rresp != r_held_resp_ || out.rlast != r_held_last_))
    fail("axi: R payload changed before RREADY (ID 0x%02x)", r_held_id_);
  r_waiting_ = out.rvalid && !in.rready;
  r_held_id_ = out.rid;
  r_held_data_ = out.rdata;
  r_held_resp_ = out.rresp;
  r_held_last_ = out.rlast;

  // Write response
  if (out.bvalid && in.bready) {
    std::deque<AxiWrite*>& wait = b_wait_[out.bid];
    if (wait.empty()) {
      fail("axi: B on ID 0x%02x with no write outstanding on that ID", out.bid);
    } else {
      AxiWrite* w = wait.front();
      wait.pop_front();
      if (w->beats_sent != w->spec.len + 1)
        fail("axi: B on ID 0x%02x before the last W beat of its burst", out.bid);
      w->answered = true;
      w->bresp = out.bresp;
      w->b_cycle = Log::cycle;
      --writes_outstanding_;
      ++b_count_;
      if (out.bresp != RESP_OKAY) ++b_slverr_;
      last_b_cycle_ = Log::cycle;
      debug(2, "axi: B id 0x%02x resp %d", out.bid, out.bresp);
      ref_.b_received(w->ref_uid, out.bresp);
      if (w->on_b) w->on_b(*w);
    }
  }

  // Read address handshake, after AW so that a same-cycle AW is older
  if (in.arvalid && out.arready) {
    if (!reads_built) fail("axi: AR accepted while the read path is not built");
    AxiRead* r = ar_queue_.front();
    ar_queue_.pop_front();
    ar_presented_ = false;
    r->ar_cycle = Log::cycle;
    r->ref_uid = ref_.ar_accepted(r->spec);
    r_wait_[r->id].push_back(r);
    ++reads_outstanding_;
    ++ar_count_;
    if (first_ar_cycle_ == kNever) first_ar_cycle_ = Log::cycle;
    debug(2, "axi: AR id 0x%02x addr 0x%llx len %d size %d burst %d user 0x%02x%s", r->id,
          (unsigned long long)r->addr, r->len, r->size, r->burst, r->user, r->spec.refused ? " (refused)" : "");
  }

  // Note the latest cycle in which a read may have been held by a quarantine
  if (reads_outstanding_ && quarantine_possible && quarantine_possible()) quarantine_seen_ = Log::cycle;

  // Read data, in per-ID order
  if (out.rvalid && in.rready) {
    for (AxiRead* open : r_open_)
      if (open->id != out.rid && !open->paused) pass_over(open, out.rid);
    std::deque<AxiRead*>& wait = r_wait_[out.rid];
    if (!reads_built || wait.empty())
      fail("axi: R beat on ID 0x%02x with no read outstanding on that ID (answered twice, or never asked)", out.rid);
    else
      read_beat(wait.front(), out);
  }
}

// A begun burst may give up R to other IDs only between two of its line ops,
// and only if a request may have timed out at some cycle since its latest beat.
// It then stays at the head of its ID until it ends.
void AxiMaster::pass_over(AxiRead* r, int rid) {
  int next = r->beats_received;
  r->paused = true;
  if (r->spec.refused || r->atomic || r->beat_op[next] == r->beat_op[next - 1]) {
    fail("axi: R beat on ID 0x%02x inside a line op of the burst of ID 0x%02x, after beat %d of %d", rid, r->id, next,
         r->len + 1);
  } else if (quarantine_seen_ == kNever || quarantine_seen_ < r->latest_r_cycle) {
    fail("axi: R beat on ID 0x%02x inside the burst of ID 0x%02x, after beat %d of %d, with no request that could "
         "have timed out since cycle %llu",
         rid, r->id, next, r->len + 1, (unsigned long long)r->latest_r_cycle);
  } else {
    ++r_pauses_;
    debug(1, "axi: burst of ID 0x%02x gives up R to ID 0x%02x after beat %d of %d", r->id, rid, next, r->len + 1);
  }
}

void AxiMaster::read_beat(AxiRead* r, const BridgeOut& out) {
  int beat = r->beats_received++;
  r->data.push_back(out.rdata);
  r->resp.push_back(out.rresp);
  ++r_count_;
  last_r_cycle_ = Log::cycle;
  if (r->first_r_cycle == kNever) r->first_r_cycle = Log::cycle;
  r->latest_r_cycle = Log::cycle;
  bool last = r->beats_received == r->len + 1;
  if (r->paused) debug(1, "axi: burst of ID 0x%02x takes R back at beat %d of %d", r->id, beat + 1, r->len + 1);
  r->paused = false;
  if (last && beat > 0)
    r_open_.erase(std::find(r_open_.begin(), r_open_.end(), r));
  else if (!last && beat == 0)
    r_open_.push_back(r);
  if (out.rlast != last) fail("axi: RLAST %d on beat %d of a %d-beat read on ID 0x%02x", out.rlast, beat + 1, r->len + 1, r->id);
  if (out.rresp != RESP_OKAY) ++r_slverr_;
  bool zero = std::all_of(out.rdata.begin(), out.rdata.end(), [](uint8_t b) { return b == 0; });
  if (out.rresp == RESP_SLVERR && !zero)
    fail("axi: SLVERR beat %d on ID 0x%02x carries nonzero data", beat + 1, r->id);

  if (r->atomic) {
    // A refused atomic answers SLVERR; the reference checks the old value
    if (r->spec.refused && out.rresp != RESP_SLVERR) fail("axi: R of a refused atomic on ID 0x%02x is not SLVERR", r->id);
    ref_.atomic_returned(r->ref_uid, out.rresp, out.rdata);
  } else if (r->spec.refused) {
    if (out.rresp != RESP_SLVERR) fail("axi: beat %d of a refused read on ID 0x%02x is not SLVERR", beat + 1, r->id);
  } else {
    // Gather the beat into its line op; one line op returns one value
    int op = r->beat_op[beat];
    ReadLineResult& l = r->lines[op];
    Mask lanes = beat_lanes(r->addr, r->len, r->size, r->burst, beat);
    if (l.beats == 0) {
      l.first_beat = Log::cycle;
      l.resp = out.rresp;
    } else if (l.resp != out.rresp) {
      fail("axi: beats of one line op on ID 0x%02x answered %d and %d", r->id, l.resp, out.rresp);
    } else if (out.rresp == RESP_OKAY && !equal_under(l.data, out.rdata, lanes & l.mask)) {
      fail("axi: beats of one line op on ID 0x%02x disagree on the same bytes", r->id);
    }
    l.data = merge(l.data, out.rdata, lanes);
    l.mask |= lanes;
    if (++l.beats == r->op_beats[op])
      ref_.read_returned(ref_.read_burst(r->ref_uid).ops[op], l.resp, l.data, l.mask, l.first_beat);
  }

  if (last) {
    r_wait_[r->id].pop_front();
    --reads_outstanding_;
    r->done = true;
    r->last_r_cycle = Log::cycle;
    if (r->on_done) r->on_done(*r);
  }
}

void AxiMaster::reset() {
  aw_queue_.clear();
  w_queue_.clear();
  for (auto& q : b_wait_) q.clear();
  ar_queue_.clear();
  for (auto& q : r_wait_) q.clear();
  reads_outstanding_ = 0;
  r_open_.clear();
  quarantine_seen_ = kNever;
  aw_presented_ = false;
  w_presented_ = false;
  ar_presented_ = false;
  writes_outstanding_ = 0;
  b_waiting_ = false;
  r_waiting_ = false;
}

bool AxiMaster::idle() const {
  if (!aw_queue_.empty() || !w_queue_.empty() || !ar_queue_.empty() || writes_outstanding_) return false;
  for (const auto& q : r_wait_)
    if (!q.empty()) return false;
  return true;
}

void AxiMaster::final_check() {
  if (!aw_queue_.empty()) fail("axi: %zu writes never had their AW accepted", aw_queue_.size());
  if (!w_queue_.empty()) fail("axi: %zu writes never had all W beats accepted", w_queue_.size());
  for (int id = 0; id < 256; ++id)
    if (!b_wait_[id].empty()) fail("axi: %zu writes on ID 0x%02x never answered", b_wait_[id].size(), id);
  for (int id = 0; id < 256; ++id)
    if (!r_wait_[id].empty()) fail("axi: %zu reads on ID 0x%02x never answered", r_wait_[id].size(), id);
}

}  // namespace tb
