// Behavioral bridge for the harness self-test
#include "model_bridge.h"

#include <algorithm>
#include <deque>
#include <map>
#include <unordered_map>
#include <vector>

#include "axi_master.h"
#include "tcb_regs.h"

namespace tb {

namespace {

constexpr int kTrackers = 128;
constexpr int kBursts = 128;
constexpr int kSnoopStages = 3;

struct Tracker {
  bool used = false;
  uint64_t burst = 0;
  int id = 0;
  int stream = 0;
  uint64_t line = 0;
  Mask mask = 0;
  Line data{};
  bool relaxed = false;
  bool nosnoop = false;
  bool latency = false;
  int beats_left = 0;
  bool in_chain = false;
  bool holding = false;
  bool committed = false;
  bool failed = false;
  bool passed = false;
  bool acq_out = false;
  bool ns_out = false;
  bool wb_out = false;
  bool quarantined = false;
  bool wb_timed_out = false;
  bool chain_failed = false;
  Cycle retry_at = 0;
  Cycle first_sent = kNever;
  Cycle window_end = 0;
};

struct Burst {
  uint64_t uid = 0;
  int id = 0;
  int stream = 0;
  bool refused = false;
  bool failed = false;
  int ops = 0;
  int ops_allocated = 0;
  int ops_passed = 0;
  int beats_total = 0;
  int beats_received = 0;
  std::vector<int> beat_op;
  std::vector<int> op_tracker;
  BurstSpec spec;
};

// Read trackers use transaction IDs from kReadBase, and so do their chain entries
constexpr int kReadBase = 128;

struct ReadTracker {
  bool used = false;
  uint64_t burst = 0;
  int op = 0;
  int id = 0;
  int stream = 0;
  uint64_t line = 0;
  bool nosnoop = false;
  uint64_t fence = 0;
  bool in_chain = false;
  bool acq_out = false;
  bool has_data = false;
  bool holding = false;
  bool done = false;
  bool failed = false;
  bool reported = false;
  bool quarantined = false;
  bool chain_failed = false;
  Cycle retry_at = 0;
  Cycle first_sent = kNever;
  Line data{};
};

struct ReadBurst {
  uint64_t uid = 0;
  int id = 0;
  int stream = 0;
  bool refused = false;
  int ops = 0;
  int ops_reported = 0;
  int beats_total = 0;
  int beats_sent = 0;
  std::vector<Line> op_data;
  std::vector<bool> op_failed;
  std::vector<int> beat_op;
  BurstSpec spec;
};

struct ReadAlloc {
  uint64_t burst = 0;
  int op = 0;
  uint64_t older_writes = 0;
  uint64_t fence = 0;
};

struct SnoopEntry {
  int id = 0;
  uint64_t line = 0;
  Cycle decide = 0;
  Cycle respond = 0;
  bool decided = false;
  bool data = false;
  Line value{};
};

struct ReleaseOut {
  int op = 0;
  int txn = 0;
  uint64_t line = 0;
};

struct DataOut {
  int kind = 0;
  int id = 0;
  Line data{};
  Mask be = 0;
  Cycle due = 0;
};

class ModelBridge : public Dut {
 public:
  explicit ModelBridge(const std::string& fault) : fault_(fault) { clear(); }

  int num_wt() const override { return kTrackers; }
  int num_rt() const override { return kTrackers; }
  const char* name() const override { return "behavioral bridge"; }

  void evaluate(const BridgeIn& in, BridgeOut& out) override;
  void clock() override;

 private:
  bool fault(const char* f) const { return fault_ == f; }
  int write_ack_pick() const;
  void clear();
  uint32_t csr_read(uint16_t addr);
  void csr_write(uint16_t addr, uint32_t data);
  void log_error(int type, int stream, int id, uint64_t addr);
  bool idle() const;
  void accept_aw(const BridgeIn& in);
  void accept_w(const BridgeIn& in);
  void allocate();
  void fail_tracker(int t);
  void take_response(int op, int txn);
  void take_data(int txn, bool error, const Line& data);
  void commit_streams();
  void decide_snoops();
  void retire(int t);
  void housekeeping();
  int head(uint64_t line) const;
  void leave_chain(int t);
  bool acquire_candidate(int t) const;
  bool ns_candidate(int t) const;
  bool wb_candidate(int t) const;
  bool ce_candidate(int t) const;
  int b_candidate() const;
  bool fails_successor(int e) const;
  void fail_entry(int e);
  void accept_ar(const BridgeIn& in);
  void allocate_read();
  bool read_acquire_candidate(int r) const;
  bool read_release_candidate(int r) const;
  bool fence_passed(const ReadTracker& k) const;
  void take_read_response(int op, int txn);
  void take_read_data(int txn, bool error, const Line& data);
  void read_progress();
  void report_read(int r);
  int r_candidate() const;
  bool read_quarantined() const;
  void read_housekeeping();

  std::string fault_;
  Cycle now_ = 0;
  bool in_reset_ = true;
  // An access phase in the first cycle after reset overlapped reset and is not performed
  bool apb_after_reset_ = false;
  // A read completes in its second access cycle
  bool apb_read_waited_ = false;
  // Planted APB faults: read data kept across reset, a setup in the first cycle after reset dropped, or a
  // read set up then without its wait state
  uint32_t apb_rdata_ = 0;
  bool apb_setup_lost_ = false;
  bool apb_read_fast_ = false;
  BridgeIn in_;
  BridgeOut out_;

  // Registers
  uint32_t ctrl_ = 0, window_ = 16, timeout_ = 4096, backoff_ = 16, loss_threshold_ = 8, credit_reserve_ = 2;
  uint32_t err_type_ = 0, err_stream_ = 0, err_id_ = 0;
  uint64_t err_addr_ = 0;
  Cycle tracker_error_cycle_ = kNever;
  uint32_t resv_wr_ = 0x04000000u, resv_rd_ = 0x04000000u, slot_lo_ = 0, slot_hi_ = 0;
  uint32_t cnt_commits_ = 0, cnt_writebacks_ = 0, cnt_snoops_ = 0, cnt_losses_ = 0, cnt_retries_ = 0,
           cnt_timeouts_ = 0, cnt_errors_ = 0, cnt_replays_ = 0;
  uint8_t stream_map_[256];
  uint32_t ring_ctx_[64];
  uint64_t stream_err_ = 0;

  // Credits
  int acq_credits_ = 0, rel_credits_ = 0, ack_credits_ = 0, snprsp_credits_ = 0, dat_credits_ = 0;
  int reserved_ = 0;
  int snoop_credits_out_ = 0;
  int rsp_credits_owed_ = 0, dat_credits_owed_ = 0;

  // Work
  Tracker trackers_[kTrackers];
  std::map<uint64_t, Burst> bursts_;
  uint64_t next_burst_ = 0;
  std::deque<std::pair<uint64_t, int>> alloc_queue_;
  std::unordered_map<uint64_t, std::deque<int>> chains_;
  std::deque<int> rings_[64];
  std::deque<std::pair<int, Cycle>> acks_;
  // Latency-class CompAcks go first, and a bulk one goes after 4 latency ones have passed it
  bool ack_latency_[kTrackers] = {};
  int ack_pick_ = -1;
  int acks_passed_ = 0;
  std::deque<DataOut> data_out_;
  std::deque<SnoopEntry> snoops_;
  int b_latched_ = -1;

  // Read path
  ReadTracker readers_[kTrackers];
  std::map<uint64_t, ReadBurst> read_bursts_;
  uint64_t next_read_burst_ = 0;
  std::deque<ReadAlloc> read_alloc_queue_;
  std::deque<uint64_t> r_order_[256];
  std::deque<std::pair<int, Cycle>> read_acks_;
  uint64_t write_ops_queued_ = 0;
  uint64_t write_ops_allocated_ = 0;
  uint64_t stream_writes_queued_[64] = {};
  uint64_t stream_passed_[64] = {};
  uint64_t stream_writes_allocated_[64] = {};
  int last_r_id_ = -1;
  int r_current_ = -1;
  // The burst that gave up R under the r_yield fault
  int r_parked_ = -1;
  bool acq_turn_read_ = false;
  bool ack_turn_read_ = false;
  bool rel_turn_read_ = false;
  // Both release slots wanted the last release credit, and whether the write release could take it
  bool rel_both_ = false;
  bool rel_write_ready_ = false;
  bool answered_twice_ = false;
  // A line whose snoop answer has not left is still the bridge's in the home's records
  bool snoop_owed(uint64_t line) const {
    for (const SnoopEntry& s : snoops_)
      if (s.decided && s.line == line) return true;
    return false;
  }
  bool ack_pending(int t) const {
    for (const auto& a : t >= kReadBase ? read_acks_ : acks_)
      if (a.first == t) return true;
    return false;
  }
};

void ModelBridge::clear() {
  ctrl_ = 0;
  window_ = 16;
  timeout_ = 4096;
  backoff_ = 16;
  loss_threshold_ = 8;
  credit_reserve_ = 2;
  err_type_ = err_stream_ = err_id_ = 0;
  err_addr_ = 0;
  resv_wr_ = resv_rd_ = 0x04000000u;
  slot_lo_ = slot_hi_ = 0;
  cnt_commits_ = cnt_writebacks_ = cnt_snoops_ = cnt_losses_ = cnt_retries_ = cnt_timeouts_ = cnt_errors_ = 0;
  cnt_replays_ = 0;
  for (int id = 0; id < 256; ++id) stream_map_[id] = uint8_t(id & 63);
  for (int s = 0; s < 64; ++s) ring_ctx_[s] = uint32_t(8 * s) | (3u << 16);
  stream_err_ = 0;
  acq_credits_ = rel_credits_ = ack_credits_ = snprsp_credits_ = dat_credits_ = 0;
  reserved_ = 0;
  snoop_credits_out_ = 0;
  rsp_credits_owed_ = kRspCredits;
  dat_credits_owed_ = kDatInCredits;
  for (Tracker& t : trackers_) t = Tracker();
  for (auto& r : rings_) r.clear();
  bursts_.clear();
  alloc_queue_.clear();
  chains_.clear();
  for (auto& r : rings_) r.clear();
  acks_.clear();
  acks_passed_ = 0;
  data_out_.clear();
  snoops_.clear();
  b_latched_ = -1;
  for (ReadTracker& r : readers_) r = ReadTracker();
  read_bursts_.clear();
  read_alloc_queue_.clear();
  for (auto& q : r_order_) q.clear();
  read_acks_.clear();
  write_ops_queued_ = write_ops_allocated_ = 0;
  for (int st = 0; st < 64; ++st) stream_writes_queued_[st] = stream_passed_[st] = stream_writes_allocated_[st] = 0;
  last_r_id_ = -1;
  r_current_ = -1;
  r_parked_ = -1;
  acq_turn_read_ = ack_turn_read_ = rel_turn_read_ = false;
  rel_both_ = rel_write_ready_ = false;
}

// Registers

void ModelBridge::log_error(int type, int stream, int id, uint64_t addr) {
  // The tracker_error_lost fault keeps one tracker error per cycle, like a single report port
  bool tracker = type == TCB_ERR_FABRIC || type == TCB_ERR_DATA || type == TCB_ERR_TIMEOUT;
  if (tracker && fault("tracker_error_lost") && tracker_error_cycle_ == now_) return;
  if (tracker) tracker_error_cycle_ = now_;
  ++cnt_errors_;
  if (err_type_ & TCB_ERR_VALID) return;
  err_type_ = TCB_ERR_VALID | uint32_t(type);
  err_stream_ = uint32_t(stream);
  err_id_ = uint32_t(id);
  err_addr_ = addr;
}

bool ModelBridge::idle() const {
  if (!bursts_.empty() || !alloc_queue_.empty() || !read_bursts_.empty() || !read_alloc_queue_.empty()) return false;
  for (const Tracker& t : trackers_)
    if (t.used) return false;
  for (const ReadTracker& r : readers_)
    if (r.used) return false;
  return true;
}

uint32_t ModelBridge::csr_read(uint16_t addr) {
  addr &= 0xffc;
  if (addr >= 0x400 && addr < 0x500) {
    uint32_t v = 0;
    for (int k = 0; k < 4; ++k) v |= uint32_t(stream_map_[(addr - 0x400) + k]) << (8 * k);
    return v;
  }
  if (addr >= 0x600 && addr < 0x700) return ring_ctx_[(addr - 0x600) / 4];
  switch (addr) {
    case TCB_VERSION: return TCB_VERSION_VALUE;
    case TCB_CTRL: return ctrl_;
    case TCB_STATUS: return idle() ? TCB_STATUS_IDLE : 0;
    case TCB_STREAM_ERR_LO: return uint32_t(stream_err_);
    case TCB_STREAM_ERR_HI: return uint32_t(stream_err_ >> 32);
    case TCB_WINDOW: return window_;
    case TCB_TIMEOUT: return timeout_;
    case TCB_BACKOFF: return backoff_;
    case TCB_LOSS_THRESHOLD: return loss_threshold_;
    case TCB_CREDIT_RESERVE: return credit_reserve_;
    case TCB_ERR_TYPE: return err_type_;
    case TCB_ERR_STREAM: return err_stream_;
    case TCB_ERR_ID: return err_id_;
    case TCB_ERR_ADDR_LO: return uint32_t(err_addr_);
    case TCB_ERR_ADDR_HI: return uint32_t(err_addr_ >> 32) & 0xffff;
    case TCB_RESV_WR: return resv_wr_;
    case TCB_RESV_RD: return resv_rd_;
    case TCB_SLOT_TABLE_LO: return slot_lo_;
    case TCB_SLOT_TABLE_HI: return slot_hi_;
    case TCB_CNT_COMMITS: return cnt_commits_;
    case TCB_CNT_WRITEBACKS: return cnt_writebacks_;
    case TCB_CNT_SNOOPS: return cnt_snoops_;
    case TCB_CNT_LOSSES: return cnt_losses_;
    case TCB_CNT_REPLAYS: return cnt_replays_;
    case TCB_CNT_RETRIES: return cnt_retries_;
    case TCB_CNT_TIMEOUTS: return cnt_timeouts_;
    case TCB_CNT_ERRORS: return cnt_errors_;
    default: return 0;
  }
}

void ModelBridge::csr_write(uint16_t addr, uint32_t data) {
  addr &= 0xffc;
  if (addr >= 0x400 && addr < 0x500) {
    for (int k = 0; k < 4; ++k) stream_map_[(addr - 0x400) + k] = uint8_t((data >> (8 * k)) & 63);
    return;
  }
  if (addr >= 0x600 && addr < 0x700) {
    int s = (addr - 0x600) / 4;
    uint32_t size = (data >> 16) & 0xf;
    bool busy = !alloc_queue_.empty();
    for (const auto& r : rings_) busy |= !r.empty();
    if (busy) {
      log_error(TCB_ERR_CTX_IGNORED, s, 0, 0);
      return;
    }
    ring_ctx_[s] = (data & 0x1ff) | (std::min<uint32_t>(size, 8) << 16);
    return;
  }
  switch (addr) {
    case TCB_CTRL: ctrl_ = data & 3; break;
    case TCB_STREAM_ERR_LO: stream_err_ &= ~uint64_t(data); break;
    case TCB_STREAM_ERR_HI: stream_err_ &= ~(uint64_t(data) << 32); break;
    case TCB_WINDOW: window_ = data & 0xffff; break;
    case TCB_TIMEOUT: timeout_ = data & 0xffff; break;
    case TCB_BACKOFF: backoff_ = data & 0xff; break;
    case TCB_LOSS_THRESHOLD: loss_threshold_ = data & 0xff; break;
    case TCB_CREDIT_RESERVE: credit_reserve_ = data & 0xf; break;
    case TCB_ERR_TYPE:
      if (data & TCB_ERR_VALID) err_type_ = err_stream_ = err_id_ = 0, err_addr_ = 0;
      break;
    case TCB_RESV_WR: resv_wr_ = data; break;
    case TCB_RESV_RD: resv_rd_ = data; break;
    case TCB_SLOT_TABLE_LO: slot_lo_ = data & 0xbfbfbfbfu; break;
    case TCB_SLOT_TABLE_HI: slot_hi_ = data & 0xbfbfbfbfu; break;
    default: break;
  }
}

// Chains and candidates

int ModelBridge::head(uint64_t line) const {
  auto it = chains_.find(line);
  if (it == chains_.end() || it->second.empty()) return -1;
  return it->second.front();
}

void ModelBridge::leave_chain(int t) {
  bool& in_chain = t >= kReadBase ? readers_[t - kReadBase].in_chain : trackers_[t].in_chain;
  uint64_t line = t >= kReadBase ? readers_[t - kReadBase].line : trackers_[t].line;
  if (!in_chain) return;
  std::deque<int>& c = chains_[line];
  for (auto it = c.begin(); it != c.end(); ++it)
    if (*it == t) {
      c.erase(it);
      break;
    }
  if (c.empty()) chains_.erase(line);
  in_chain = false;
}

bool ModelBridge::acquire_candidate(int t) const {
  const Tracker& k = trackers_[t];
  // The write_passes_read fault lets a write acquire while a read still heads its line
  bool head_or_pass = head(k.line) == t;
  if (fault("write_passes_read") && !head_or_pass) {
    auto c = chains_.find(k.line);
    head_or_pass = c != chains_.end() && c->second.size() > 1 && c->second[0] >= kReadBase && c->second[1] == t;
  }
  // The acquire_reuses_owed fault sends an acquire while its ID still owes a CompAck
  bool acked = fault("acquire_reuses_owed") || !ack_pending(t);
  return k.used && k.in_chain && head_or_pass && !k.nosnoop && k.beats_left == 0 && !k.holding && !k.acq_out &&
         !k.failed && !k.committed && now_ >= k.retry_at && !snoop_owed(k.line) && acked;
}

bool ModelBridge::ns_candidate(int t) const {
  const Tracker& k = trackers_[t];
  if (!(k.used && k.nosnoop && k.in_chain && head(k.line) == t && k.beats_left == 0 && !k.ns_out && !k.failed &&
        !k.committed))
    return false;
  if (k.relaxed) return true;
  const std::deque<int>& r = rings_[k.stream];
  return !r.empty() && r.front() == t;
}

bool ModelBridge::wb_candidate(int t) const {
  const Tracker& k = trackers_[t];
  if (!(k.used && k.committed && k.holding && !k.wb_out && !k.nosnoop)) return false;
  // Only an op that cannot inherit ends the window early
  auto it = chains_.find(k.line);
  bool waiter = it != chains_.end() && it->second.size() > 1 &&
                (it->second[1] >= kReadBase || trackers_[it->second[1]].nosnoop);
  if (ack_pending(t)) return false;
  return now_ >= k.window_end || (ctrl_ & TCB_CTRL_DRAIN) || waiter;
}

bool ModelBridge::ce_candidate(int t) const {
  const Tracker& k = trackers_[t];
  return k.used && k.failed && k.holding && !k.acq_out && !ack_pending(t);
}

int ModelBridge::b_candidate() const {
  // Oldest burst, per ID in AW order, whose ops have all retired
  std::map<int, bool> seen;
  for (const auto& entry : bursts_) {
    const Burst& b = entry.second;
    if (seen.count(b.id)) continue;
    seen[b.id] = true;
    bool done = b.refused ? b.beats_received == b.beats_total
                          : (b.ops_allocated == b.ops && b.ops_passed == b.ops && b.beats_received == b.beats_total);
    if (fault("b_early")) done = b.refused ? done : (b.ops_allocated == b.ops && b.beats_received == b.beats_total);
    if (fault("drop_b") && b.uid == 9) continue;
    if (done) return int(b.uid);
  }
  return -1;
}

// Outputs

void ModelBridge::evaluate(const BridgeIn& in, BridgeOut& out) {
  in_ = in;
  out = BridgeOut();
  if (!in.rst_n) {
    if (fault("pready_in_reset")) out.pready = in.psel && in.penable;
    if (fault("irq_in_reset")) out.irq = (err_type_ & TCB_ERR_VALID) && (ctrl_ & TCB_CTRL_IRQ_EN);
    out_ = out;
    return;
  }
  in_reset_ = false;

  // AXI
  out.awready = bursts_.size() < size_t(kBursts) && alloc_queue_.size() < 16;
  for (auto& entry : bursts_) {
    Burst& b = entry.second;
    if (b.beats_received == b.beats_total) continue;
    out.wready = b.refused || b.op_tracker[b.beat_op[b.beats_received]] >= 0;
    break;
  }
  out.arready = read_bursts_.size() < size_t(kBursts) && read_alloc_queue_.size() < 16;
  if (r_current_ < 0) r_current_ = r_candidate();
  if (r_current_ >= 0 && r_current_ == r_parked_) r_parked_ = -1;
  if (r_current_ >= 0) {
    const ReadBurst& rb = read_bursts_[uint64_t(r_current_)];
    int op = rb.refused ? 0 : rb.beat_op[rb.beats_sent];
    bool failed = rb.refused || rb.op_failed[op];
    out.rvalid = true;
    out.rid = uint8_t(rb.id);
    out.rresp = failed ? RESP_SLVERR : RESP_OKAY;
    out.rlast = rb.beats_sent + 1 == rb.beats_total;
    if (!failed) out.rdata = rb.op_data[op];
    if (failed && fault("read_err_data")) out.rdata.fill(0x5a);
  }
  if (b_latched_ < 0) b_latched_ = b_candidate();
  int bc = b_latched_;
  if (bc >= 0) {
    out.bvalid = true;
    out.bid = uint8_t(bursts_[bc].id);
    out.bresp = bursts_[bc].refused || bursts_[bc].failed ? RESP_SLVERR : RESP_OKAY;
  }

  // APB
  if (in.psel && in.penable && (in.pwrite || apb_after_reset_ || apb_read_waited_ || apb_read_fast_)) {
    out.pready = true;
    out.prdata = in.pwrite || apb_after_reset_ || apb_setup_lost_ ? 0 : csr_read(in.paddr);
  } else if (fault("prdata_after_reset")) {
    out.prdata = apb_rdata_;
  }
  if (fault("pready_first_varies") && apb_after_reset_ && in.psel && !in.penable && in.pwrite) out.pready = true;
  out.irq = (err_type_ & TCB_ERR_VALID) && (ctrl_ & TCB_CTRL_IRQ_EN);

  // Snoop response with its data, from credits set aside
  // Release data owns the data channel in the cycle after its release
  bool release_data_now = !data_out_.empty() && data_out_.front().due <= now_;
  bool data_used = false;
  bool credits_ready = !fault("no_reserve") || (snprsp_credits_ > 0 && dat_credits_ > 0);
  bool snoop_ready = !snoops_.empty() && snoops_.front().decided && snoops_.front().respond <= now_;
  if (fault("snoop_waits_credit") && (acq_credits_ == 0 || rel_credits_ == 0)) snoop_ready = false;
  if (snoop_ready && snoops_.front().data && release_data_now) snoop_ready = false;
  if (snoop_ready && credits_ready) {
    const SnoopEntry& s = snoops_.front();
    out.snprsp_valid = true;
    out.snprsp_op = s.data ? SNPRSP_DATA : SNPRSP_I;
    out.snprsp_id = uint8_t(s.id);
    if (s.data) {
      out.mdat_valid = true;
      out.mdat_kind = DAT_SNOOP;
      out.mdat_id = uint8_t(s.id);
      out.mdat_data = s.value;
      out.mdat_be = kFullMask;
      data_used = true;
    }
  }

  // Release data in release order, its credit taken with the release
  int free_dat = dat_credits_ - reserved_;
  if (!data_used && release_data_now) {
    const DataOut& d = data_out_.front();
    out.mdat_valid = true;
    out.mdat_kind = uint8_t(d.kind);
    out.mdat_id = uint8_t(d.id);
    out.mdat_data = d.data;
    out.mdat_be = d.be;
  }

  // One release per cycle: CleanEvict, WriteNoSnoop, then WriteBack
  bool write_wants = false;
  if (rel_credits_ > 0) {
    int pick = -1, op = 0;
    for (int t = 0; t < kTrackers && pick < 0; ++t)
      if (ce_candidate(t)) pick = t, op = REL_CLEAN_EVICT;
    for (int t = 0; t < kTrackers && pick < 0; ++t)
      if (ns_candidate(t)) pick = t, op = REL_WRITE_NO_SNOOP;
    for (int t = 0; t < kTrackers && pick < 0; ++t)
      if (wb_candidate(t)) pick = t, op = REL_WRITE_BACK;
    // A release with data needs a free data-out credit and the data channel next cycle
    bool snoop_next = false;
    for (const SnoopEntry& s : snoops_) snoop_next |= s.decided && s.data && s.respond <= now_ + 1;
    // The data flit of an earlier release may leave in this cycle, freeing the channel for the next one
    bool channel_free = data_out_.empty() || (data_out_.size() == 1 && release_data_now && !data_used &&
                                              !fault("release_gap"));
    bool data_ok = free_dat > 0 && (!snoop_next || fault("no_reserve")) && channel_free;
    write_wants = pick >= 0;
    if (pick >= 0 && (op == REL_CLEAN_EVICT || data_ok)) {
      out.wrel = {true, uint8_t(op), uint8_t(pick), trackers_[pick].line};
    }
  }

  // CleanEvict of a read on the read-side slot, sharing the release credits
  int read_rel = -1;
  for (int r = 0; r < kTrackers && read_rel < 0; ++r)
    if (read_release_candidate(r)) read_rel = r;

  // Take turns on a last release credit that both slots could take
  rel_both_ = rel_credits_ == 1 && write_wants && read_rel >= 0;
  rel_write_ready_ = out.wrel.valid;
  if (rel_both_ && rel_write_ready_ && rel_turn_read_) out.wrel = RelFlit();
  if (read_rel >= 0 && rel_credits_ - int(out.wrel.valid) > 0)
    out.rrel = {true, uint8_t(REL_CLEAN_EVICT), uint8_t(kReadBase + read_rel), readers_[read_rel].line};

  // One acquire per side and cycle; the sides take turns on a last credit
  int write_pick = -1, read_pick = -1;
  for (int t = 0; t < kTrackers && write_pick < 0; ++t)
    if (acquire_candidate(t)) write_pick = t;
  for (int r = 0; r < kTrackers && read_pick < 0; ++r)
    if (read_acquire_candidate(r)) read_pick = r;
  if (acq_credits_ == 1 && write_pick >= 0 && read_pick >= 0) {
    if (acq_turn_read_)
      write_pick = -1;
    else
      read_pick = -1;
  }
  if (acq_credits_ > 0 && write_pick >= 0) {
    const Tracker& k = trackers_[write_pick];
    bool full = k.mask == kFullMask || fault("claim_partial");
    out.wacq = {true, uint8_t(full ? ACQ_CLAIM_UNIQUE : ACQ_READ_UNIQUE), uint8_t(write_pick), k.line};
  }
  if (acq_credits_ > 0 && read_pick >= 0) {
    const ReadTracker& k = readers_[read_pick];
    out.racq = {true, uint8_t(k.nosnoop ? ACQ_READ_NO_SNOOP : ACQ_READ_SHARED), uint8_t(kReadBase + read_pick),
                k.line};
  }

  // CompAcks, write side on ack0 and read side on ack1, three cycles after the Grant or data at the earliest
  ack_pick_ = write_ack_pick();
  bool ack_write = ack_pick_ >= 0;
  bool ack_read = !read_acks_.empty() && read_acks_.front().second <= now_;
  if (ack_credits_ == 1 && ack_write && ack_read) {
    if (ack_turn_read_)
      ack_write = false;
    else
      ack_read = false;
  }
  if (ack_write && ack_credits_ > 0) {
    out.ack_valid[0] = true;
    out.ack_txn[0] = uint8_t(acks_[size_t(ack_pick_)].first);
  }
  if (ack_read && ack_credits_ > 0) {
    out.ack_valid[1] = true;
    out.ack_txn[1] = uint8_t(read_acks_.front().first);
  }

  // Credits to the home
  int rsp = std::min(2, rsp_credits_owed_);
  out.rsp_credit = uint8_t(rsp);
  out.datin_credit = dat_credits_owed_ > 0;
  int pending_snoops = int(snoops_.size());
  if (snoop_credits_out_ + pending_snoops < kSnpCredits && dat_credits_ - reserved_ >= 2 &&
      snprsp_credits_ - reserved_ >= 1)
    out.snp_credit = 1;
  out_ = out;
}

// Clock edge

void ModelBridge::clock() {
  const BridgeIn& in = in_;
  const BridgeOut& out = out_;
  if (!in.rst_n) {
    clear();
    in_reset_ = true;
    apb_after_reset_ = true;
    if (fault("apb_write_in_reset") && in.psel && in.penable && in.pwrite) csr_write(in.paddr, in.pwdata);
    apb_read_waited_ = false;
    apb_setup_lost_ = false;
    apb_read_fast_ = false;
    ++now_;
    return;
  }

  // Effects of what was sent
  if (out.snp_credit) {
    ++snoop_credits_out_;
    if (!fault("no_reserve")) ++reserved_;
  }
  rsp_credits_owed_ -= out.rsp_credit;
  dat_credits_owed_ -= out.datin_credit;
  if (out.snprsp_valid) {
    --snprsp_credits_;
    if (!fault("no_reserve")) --reserved_;
    if (out.snprsp_op == SNPRSP_DATA) --dat_credits_;
    snoops_.pop_front();
  }
  if (out.mdat_valid && out.mdat_kind != DAT_SNOOP) data_out_.pop_front();
  if (out.ack_valid[0]) {
    --ack_credits_;
    bool latency = ack_latency_[acks_[size_t(ack_pick_)].first];
    acks_.erase(acks_.begin() + ack_pick_);
    bool bulk_owed = false;
    for (const auto& a : acks_) bulk_owed |= !ack_latency_[a.first] && a.second <= now_;
    acks_passed_ = latency && bulk_owed ? acks_passed_ + 1 : 0;
  }
  if (out.ack_valid[1]) {
    --ack_credits_;
    read_acks_.pop_front();
  }
  // The ack_turn_cycle fault flips the CompAck turn every cycle
  if (fault("ack_turn_cycle"))
    ack_turn_read_ = !ack_turn_read_;
  else if (out.ack_valid[0] != out.ack_valid[1])
    ack_turn_read_ = out.ack_valid[0];
  // The rel_turn_cycle fault flips the release turn every cycle, and rel_turn_blocked also passes it when the
  // write release could not take the credit
  if (fault("rel_turn_cycle"))
    rel_turn_read_ = !rel_turn_read_;
  else if (rel_both_ && (rel_write_ready_ || fault("rel_turn_blocked")))
    rel_turn_read_ = !rel_turn_read_;
  // The acq_turn_cycle fault flips the acquire turn every cycle instead of after each single send
  if (fault("acq_turn_cycle"))
    acq_turn_read_ = !acq_turn_read_;
  else if (out.wacq.valid != out.racq.valid)
    acq_turn_read_ = out.wacq.valid;
  if (out.racq.valid) {
    --acq_credits_;
    ReadTracker& k = readers_[out.racq.txn - kReadBase];
    k.acq_out = true;
    if (k.first_sent == kNever) k.first_sent = now_;
  }
  if (out.rrel.valid) {
    --rel_credits_;
    readers_[out.rrel.txn - kReadBase].holding = false;
  }
  if (out.rvalid && in.rready) {
    ReadBurst& rb = read_bursts_[uint64_t(r_current_)];
    last_r_id_ = rb.id;
    if (++rb.beats_sent == rb.beats_total) {
      r_order_[rb.id].erase(std::find(r_order_[rb.id].begin(), r_order_[rb.id].end(), rb.uid));
      // The r_twice fault answers one burst a second time
      if (fault("r_twice") && !answered_twice_ && rb.uid == 5) {
        answered_twice_ = true;
        rb.beats_sent = 0;
        r_order_[rb.id].push_back(rb.uid);
      } else {
        read_bursts_.erase(rb.uid);
      }
      r_current_ = r_parked_;
      r_parked_ = -1;
    } else if (fault("r_interleave") && !read_quarantined()) {
      r_current_ = -1;
    } else if (fault("r_yield") && r_parked_ < 0 && !rb.refused && read_quarantined() &&
               rb.beat_op[rb.beats_sent] != rb.beat_op[rb.beats_sent - 1]) {
      // Give up R between two line ops, and take it back when the next burst ends
      r_parked_ = r_current_;
      r_current_ = -1;
    }
  }
  if (out.wacq.valid) {
    --acq_credits_;
    Tracker& k = trackers_[out.wacq.txn];
    debug(3, "model: tracker %d acquires line 0x%llx, stream %d, mask %016llx", out.wacq.txn,
          (unsigned long long)k.line, k.stream, (unsigned long long)k.mask);
    k.acq_out = true;
    if (k.first_sent == kNever) k.first_sent = now_;
  }
  if (out.wrel.valid) {
    --rel_credits_;
    Tracker& k = trackers_[out.wrel.txn];
    if (out.wrel.op == REL_CLEAN_EVICT) {
      k.holding = false;
    } else if (out.wrel.op == REL_WRITE_NO_SNOOP) {
      k.ns_out = true;
      k.first_sent = now_;
      --dat_credits_;
      data_out_.push_back({DAT_WRITE_NO_SNOOP, out.wrel.txn, k.data, k.mask, now_ + 1});
    } else {
      k.wb_out = true;
      k.first_sent = now_;
      ++cnt_writebacks_;
      --dat_credits_;
      data_out_.push_back({DAT_WRITE_BACK, out.wrel.txn, k.data, kFullMask, now_ + 1});
      if (fault("free_at_wb")) {
        k.holding = false;
        k.wb_out = false;
        leave_chain(out.wrel.txn);
      }
    }
  }
  if (out.bvalid && in.bready) {
    bursts_.erase(uint64_t(b_latched_));
    b_latched_ = -1;
  }

  // Credits from the home
  acq_credits_ += in.acq_credit;
  rel_credits_ += in.rel_credit;
  ack_credits_ += in.ack_credit;
  snprsp_credits_ += in.snprsp_credit;
  dat_credits_ += in.dat_credit;

  // Responses and data
  for (int k = 0; k < 2; ++k)
    if (in.rsp_valid[k]) {
      ++rsp_credits_owed_;
      if (in.rsp_txn[k] >= kReadBase)
        take_read_response(in.rsp_op[k], in.rsp_txn[k]);
      else
        take_response(in.rsp_op[k], in.rsp_txn[k]);
    }
  if (in.dat_valid) {
    ++dat_credits_owed_;
    if (in.dat_txn >= kReadBase)
      take_read_data(in.dat_txn, in.dat_status, in.dat_data);
    else
      take_data(in.dat_txn, in.dat_status, in.dat_data);
  }

  // Snoop capture
  if (in.snp_valid) {
    --snoop_credits_out_;
    ++cnt_snoops_;
    SnoopEntry s;
    s.id = in.snp_id;
    s.line = in.snp_addr;
    s.decide = now_ + 1;
    s.respond = now_ + (fault("snoop_late") ? 9 : kSnoopStages);
    snoops_.push_back(s);
  }

  // Commits happen ahead of the snoop decision of the same cycle
  commit_streams();
  read_progress();
  decide_snoops();

  // AXI, with AW ahead of a same-cycle AR
  if (in.awvalid && out.awready) accept_aw(in);
  if (in.arvalid && out.arready) accept_ar(in);
  if (in.wvalid && out.wready) accept_w(in);
  allocate();
  allocate_read();

  // APB write at the end of its access phase, bytes without a strobe kept
  bool apb_skip = apb_after_reset_;
  bool apb_lost = apb_setup_lost_;
  if (out.pready && !in.pwrite) apb_rdata_ = out.prdata;
  if (out.pready) apb_setup_lost_ = false;
  apb_read_waited_ = in.psel && in.penable && !in.pwrite && !out.pready;
  if (apb_after_reset_ && in.psel && !in.penable && fault("apb_first_setup_lost")) apb_setup_lost_ = true;
  if (out.pready) apb_read_fast_ = false;
  if (apb_after_reset_ && in.psel && !in.penable && fault("apb_first_read_fast")) apb_read_fast_ = true;
  apb_after_reset_ = false;
  if (in.psel && in.penable && in.pwrite && in.pstrb && !apb_skip && !apb_lost) {
    uint32_t bytes = 0;
    for (int b = 0; b < 4; ++b)
      if (in.pstrb >> b & 1) bytes |= 0xffu << (8 * b);
    uint16_t a = in.paddr & 0xffc;
    bool w1c = a == TCB_STREAM_ERR_LO || a == TCB_STREAM_ERR_HI || a == TCB_ERR_TYPE;
    uint32_t data = w1c ? (in.pwdata & bytes) : ((csr_read(a) & ~bytes) | (in.pwdata & bytes));
    csr_write(in.paddr, data);
  }

  housekeeping();
  read_housekeeping();
  ++now_;
}

void ModelBridge::accept_aw(const BridgeIn& in) {
  Burst b;
  b.uid = next_burst_++;
  b.id = in.awid;
  b.stream = stream_map_[in.awid];
  b.spec.id = in.awid;
  b.spec.addr = in.awaddr;
  b.spec.len = in.awlen;
  b.spec.size = in.awsize;
  b.spec.burst = in.awburst;
  b.spec.user = in.awuser;
  b.beats_total = in.awlen + 1;
  bool bad_wrap = in.awburst == BURST_WRAP && in.awlen != 1 && in.awlen != 3 && in.awlen != 7 && in.awlen != 15;
  b.refused = ((in.awuser >> kUserAtopShift) & 7) != 0 || in.awburst == 3 || in.awsize > 6 || bad_wrap;
  if (b.refused) {
    log_error(TCB_ERR_REFUSED, b.stream, b.id, in.awaddr);

    // A refused atomic also gets one SLVERR beat in the R order of its ID
    if ((in.awuser >> kUserAtopShift) & 7) {
      ReadBurst r;
      r.uid = next_read_burst_++;
      r.id = in.awid;
      r.stream = b.stream;
      r.refused = true;
      r.beats_total = 1;
      r.spec = b.spec;
      r_order_[r.id].push_back(r.uid);
      read_bursts_[r.uid] = r;
    }
  } else {
    uint64_t current = ~0ull;
    for (int beat = 0; beat <= in.awlen; ++beat) {
      uint64_t line = line_of(AxiMaster::beat_addr(in.awaddr, in.awlen, in.awsize, in.awburst, beat));
      if (beat == 0 || line != current) {
        ++b.ops;
        current = line;
        alloc_queue_.push_back({b.uid, b.ops - 1});
        ++write_ops_queued_;
        ++stream_writes_queued_[b.stream];
      }
      b.beat_op.push_back(b.ops - 1);
    }
    b.op_tracker.assign(b.ops, -1);
  }
  bursts_[b.uid] = b;
}

void ModelBridge::accept_w(const BridgeIn& in) {
  for (auto& entry : bursts_) {
    Burst& b = entry.second;
    if (b.beats_received == b.beats_total) continue;
    int beat = b.beats_received++;
    if (b.refused) return;
    Tracker& k = trackers_[b.op_tracker[b.beat_op[beat]]];
    Mask m = in.wstrb & AxiMaster::beat_lanes(b.spec.addr, b.spec.len, b.spec.size, b.spec.burst, beat);
    k.mask |= m;
    k.data = merge(k.data, in.wdata, m);
    --k.beats_left;
    return;
  }
}

// Oldest due latency CompAck, unless 4 have passed a due bulk one. The planted
// faults let latency CompAcks always pass, or send bulk ones first.
int ModelBridge::write_ack_pick() const {
  int latency = -1, bulk = -1;
  for (size_t i = 0; i < acks_.size(); ++i) {
    if (acks_[i].second > now_) continue;
    int& pick = ack_latency_[acks_[i].first] ? latency : bulk;
    if (pick < 0) pick = int(i);
  }
  if (fault("compack_bulk_first") && bulk >= 0) return bulk;
  if (latency >= 0 && (bulk < 0 || acks_passed_ < 4 || fault("compack_latency_always"))) return latency;
  return bulk;
}

void ModelBridge::allocate() {
  if (alloc_queue_.empty()) return;
  uint64_t uid = alloc_queue_.front().first;
  int op = alloc_queue_.front().second;
  Burst& b = bursts_[uid];
  uint32_t ctx = ring_ctx_[b.stream];
  size_t ring_size = size_t(1) << ((ctx >> 16) & 0xf);
  if (rings_[b.stream].size() >= ring_size) return;
  bool latency = ((b.spec.user >> kUserClassShift) & 3) == TCB_CLASS_LATENCY;
  if (latency) {
    int held = 0;
    for (const Tracker& k : trackers_) held += k.used && k.latency;
    if (held >= int((resv_wr_ >> TCB_RESV_SHIFT(TCB_CLASS_LATENCY)) & TCB_RESV_MASK)) return;
  }
  // Prefer a tracker whose last transaction owes no CompAck, since a new acquire
  // on that ID waits for the CompAck. The alloc_owed_tracker and
  // acquire_reuses_owed faults take the lowest free tracker.
  bool any_free = fault("alloc_owed_tracker") || fault("acquire_reuses_owed");
  int t = -1;
  for (int i = 0; i < kTrackers && t < 0; ++i)
    if (!trackers_[i].used && (any_free || !ack_pending(i))) t = i;
  for (int i = 0; i < kTrackers && t < 0; ++i)
    if (!trackers_[i].used) t = i;
  if (t < 0) return;
  alloc_queue_.pop_front();
  ++write_ops_allocated_;
  ++stream_writes_allocated_[b.stream];

  Tracker& k = trackers_[t];
  k = Tracker();
  k.used = true;
  k.burst = uid;
  k.id = b.id;
  k.stream = b.stream;
  int beats = 0;
  uint64_t line = 0;
  for (int beat = 0; beat < b.beats_total; ++beat)
    if (b.beat_op[beat] == op) {
      ++beats;
      line = line_of(AxiMaster::beat_addr(b.spec.addr, b.spec.len, b.spec.size, b.spec.burst, beat));
    }
  k.line = line;
  k.beats_left = beats;
  k.relaxed = b.spec.user & USER_RELAXED;
  k.nosnoop = b.spec.user & USER_NOSNOOP;
  k.latency = latency;
  b.op_tracker[op] = t;
  ++b.ops_allocated;
  rings_[b.stream].push_back(t);

  // Link behind the chain. A timed-out or chain-failed tracker in it, or a stream in error, fails the op
  std::deque<int>& chain = chains_[line];
  bool doomed = false;
  for (int e : chain) doomed |= fails_successor(e);
  // The chain_lifo fault lets a younger write overtake an idle older one
  const Tracker* front = chain.empty() || chain.front() >= kReadBase ? nullptr : &trackers_[chain.front()];
  if (fault("chain_lifo") && front && !front->holding && !front->acq_out && !front->committed)
    chain.push_front(t);
  else
    chain.push_back(t);
  k.in_chain = true;
  if (doomed) fail_entry(t);
  if (stream_err_ >> b.stream & 1) fail_tracker(t);
}

void ModelBridge::fail_tracker(int t) {
  Tracker& k = trackers_[t];
  if (k.failed || k.committed) return;
  k.failed = true;
  auto it = bursts_.find(k.burst);
  if (it != bursts_.end()) it->second.failed = true;
}

void ModelBridge::take_response(int op, int txn) {
  Tracker& k = trackers_[txn];
  switch (op) {
    case RSP_GRANT:
      k.acq_out = false;
      k.holding = true;
      acks_.push_back({txn, now_ + 3});
      ack_latency_[txn] = k.latency;
      if (k.quarantined) k.quarantined = false;
      break;
    case RSP_RETRY:
      ++cnt_retries_;
      k.acq_out = false;
      if (k.quarantined) {
        k.quarantined = false;
        break;
      }
      k.retry_at = now_ + (fault("no_backoff") ? 1 : std::max<uint32_t>(backoff_, 1) + 5);
      break;
    case RSP_ERROR:
      k.acq_out = false;
      k.ns_out = false;
      if (k.quarantined) {
        k.quarantined = false;
        break;
      }
      log_error(TCB_ERR_FABRIC, k.stream, k.id, k.line * 64);
      fail_tracker(txn);
      break;
    case RSP_WB_ACK:
      k.wb_out = false;
      k.holding = false;
      k.wb_timed_out = false;
      leave_chain(txn);
      break;
    case RSP_NS_COMP:
      k.ns_out = false;
      if (k.quarantined) {
        k.quarantined = false;
        break;
      }
      k.committed = true;
      ++cnt_commits_;
      break;
    default:
      break;
  }
}

void ModelBridge::take_data(int txn, bool error, const Line& data) {
  Tracker& k = trackers_[txn];
  k.acq_out = false;
  if (error) {
    if (k.quarantined) {
      k.quarantined = false;
      return;
    }
    log_error(TCB_ERR_DATA, k.stream, k.id, k.line * 64);
    fail_tracker(txn);
    return;
  }
  k.data = merge(data, k.data, k.mask);
  k.holding = true;
  acks_.push_back({txn, now_ + 3});
  ack_latency_[txn] = k.latency;
  if (k.quarantined) k.quarantined = false;
}

void ModelBridge::commit_streams() {
  for (int s = 0; s < 64; ++s) {
    std::deque<int>& r = rings_[s];
    bool oldest = true;
    for (int t : r) {
      Tracker& k = trackers_[t];
      bool ready = k.beats_left == 0 && !k.failed && !k.committed && !k.nosnoop;
      bool turn = oldest || k.relaxed || fault("order");

      // Inherit the line from a committed predecessor that still holds it
      auto c = chains_.find(k.line);
      if (ready && turn && !k.holding && !k.acq_out && c != chains_.end() && c->second.size() > 1 &&
          c->second[1] == t && c->second.front() < kReadBase) {
        int h = c->second.front();
        Tracker& a = trackers_[h];
        // The handover_waits_compack fault keeps the line until the CompAck of its Grant has left
        bool acked = !fault("handover_waits_compack") || !ack_pending(h);
        if (a.committed && a.holding && !a.wb_out && !a.failed && !a.nosnoop && acked) {
          k.data = merge(a.data, k.data, k.mask);
          k.holding = true;
          a.holding = false;
          leave_chain(h);
        }
      }
      // The commit_waits_compack fault holds the commit until the CompAck has left
      bool acked = !fault("commit_waits_compack") || !ack_pending(t);
      if (ready && turn && k.holding && acked) {
        k.committed = true;
        k.window_end = now_ + window_;
        ++cnt_commits_;
      }
      if (!k.committed) oldest = false;
    }

    // The commit pointer passes one entry per cycle, which frees its ring entry
    if (!r.empty() && (trackers_[r.front()].committed || trackers_[r.front()].failed)) {
      int t = r.front();
      r.pop_front();
      retire(t);
    }
  }
}

void ModelBridge::retire(int t) {
  Tracker& k = trackers_[t];
  k.passed = true;
  Burst& b = bursts_[k.burst];
  ++b.ops_passed;
  ++stream_passed_[k.stream];
  if (k.failed && !fault("no_stream_error")) {
    stream_err_ |= 1ull << k.stream;
    for (int e : rings_[k.stream])
      if (!trackers_[e].passed) fail_tracker(e);
  }
}

void ModelBridge::decide_snoops() {
  for (SnoopEntry& s : snoops_) {
    if (s.decided || s.decide > now_) continue;
    s.decided = true;
    int h = head(s.line);
    if (h < 0) continue;
    if (h >= kReadBase) {
      // A read keeps its copy only once its older writes are visible; otherwise it replays
      ReadTracker& r = readers_[h - kReadBase];
      if (!r.holding || r.quarantined) continue;
      r.holding = false;
      if (r.done) {
        leave_chain(h);
      } else if (fault("no_replay")) {
        r.done = true;
        report_read(h - kReadBase);
        leave_chain(h);
      } else {
        r.has_data = false;
        ++cnt_replays_;
      }
      continue;
    }
    Tracker& k = trackers_[h];
    if (!k.holding || k.quarantined) continue;
    if (k.wb_out) {
      s.data = true;
      s.value = k.data;
      continue;
    }
    if (k.committed && !k.failed) {
      k.holding = false;
      if (fault("snoop_i")) {
        leave_chain(h);
        continue;
      }
      s.data = true;
      s.value = k.data;
      leave_chain(h);
      continue;
    }
    // Uncommitted holder gives the line up, and acquires again after the answer has left
    k.holding = false;
    if (!k.failed) ++cnt_losses_;
  }
}

void ModelBridge::housekeeping() {
  for (int t = 0; t < kTrackers; ++t) {
    Tracker& k = trackers_[t];
    if (!k.used) continue;

    // Timeouts: acquires and no-snoop writes fail and stay quarantined
    if (timeout_ && k.first_sent != kNever && now_ - k.first_sent > timeout_) {
      if ((k.acq_out || k.ns_out) && !k.quarantined && !k.failed) {
        ++cnt_timeouts_;
        log_error(TCB_ERR_TIMEOUT, k.stream, k.id, k.line * 64);
        fail_tracker(t);
        if (fault("no_quarantine")) {
          k.acq_out = false;
          k.ns_out = false;
          continue;
        }
        k.quarantined = true;
        k.chain_failed = true;
        std::deque<int>& chain = chains_[k.line];
        for (int e : chain)
          if (e != t) fail_entry(e);
      } else if (k.wb_out && !k.wb_timed_out) {
        ++cnt_timeouts_;
        k.wb_timed_out = true;
        k.chain_failed = true;
        log_error(TCB_ERR_TIMEOUT, k.stream, k.id, k.line * 64);
        stream_err_ |= 1ull << k.stream;
        for (int e : rings_[k.stream]) fail_tracker(e);
        for (int e : chains_[k.line])
          if (e != t) fail_entry(e);
      }
    }
    if (!k.acq_out && !k.ns_out && !k.wb_out) k.first_sent = kNever;

    // A failed head that holds nothing leaves its chain
    if (k.failed && k.in_chain && head(k.line) == t && !k.holding && !k.acq_out && !k.ns_out && !k.quarantined)
      leave_chain(t);
    // A committed no-snoop write is done
    if (k.nosnoop && k.committed && k.in_chain && head(k.line) == t) leave_chain(t);

    // Free once released and passed
    if (k.passed && !k.in_chain && !k.acq_out && !k.ns_out && !k.wb_out && !k.quarantined && !k.holding &&
        k.beats_left == 0)
      k.used = false;
  }
}

// Read path

// A timed-out tracker, and every op failed behind one, fails whatever links behind it
// until it leaves the chain, also after the late answer
bool ModelBridge::fails_successor(int e) const {
  if (e >= kReadBase) return readers_[e - kReadBase].quarantined || readers_[e - kReadBase].chain_failed;
  const Tracker& k = trackers_[e];
  return k.quarantined || k.wb_timed_out || k.chain_failed;
}

void ModelBridge::fail_entry(int e) {
  if (e < kReadBase) {
    Tracker& k = trackers_[e];
    if (k.committed) return;
    fail_tracker(e);
    k.chain_failed = true;
    return;
  }
  ReadTracker& r = readers_[e - kReadBase];
  if (r.done) return;
  if (!r.reported) r.failed = true;
  r.chain_failed = true;
}

bool ModelBridge::fence_passed(const ReadTracker& k) const {
  return stream_passed_[k.stream] >= k.fence || fault("read_no_fence");
}

void ModelBridge::accept_ar(const BridgeIn& in) {
  ReadBurst b;
  b.uid = next_read_burst_++;
  b.id = in.arid;
  b.stream = stream_map_[in.arid];
  b.spec.id = in.arid;
  b.spec.addr = in.araddr;
  b.spec.len = in.arlen;
  b.spec.size = in.arsize;
  b.spec.burst = in.arburst;
  b.spec.user = in.aruser;
  b.beats_total = in.arlen + 1;
  bool bad_wrap = in.arburst == BURST_WRAP && in.arlen != 1 && in.arlen != 3 && in.arlen != 7 && in.arlen != 15;
  b.refused = in.arburst == 3 || in.arsize > 6 || bad_wrap;
  if (b.refused && fault("refused_no_r")) return;
  if (!b.refused) {
    uint64_t current = ~0ull;
    for (int beat = 0; beat <= in.arlen; ++beat) {
      uint64_t line = line_of(AxiMaster::beat_addr(in.araddr, in.arlen, in.arsize, in.arburst, beat));
      if (beat == 0 || line != current) {
        ++b.ops;
        current = line;
        ReadAlloc a;
        a.burst = b.uid;
        a.op = b.ops - 1;
        a.older_writes = write_ops_queued_;
        a.fence = stream_writes_queued_[b.stream];
        read_alloc_queue_.push_back(a);
      }
      b.beat_op.push_back(b.ops - 1);
    }
    b.op_data.assign(b.ops, Line{});
    b.op_failed.assign(b.ops, false);
  }
  r_order_[b.id].push_back(b.uid);
  read_bursts_[b.uid] = b;
}

void ModelBridge::allocate_read() {
  if (read_alloc_queue_.empty()) return;
  ReadAlloc a = read_alloc_queue_.front();
  // DR-3: a read waits while an older AW still has line ops to allocate
  bool skip = fault("ar_skips_aw");
  if (!skip && write_ops_allocated_ < a.older_writes) return;
  int limit = fault("few_read_trackers") ? 8 : kTrackers;
  int r = -1;
  for (int i = 0; i < limit && r < 0; ++i)
    if (!readers_[i].used) r = i;
  if (r < 0) return;
  read_alloc_queue_.pop_front();

  ReadBurst& b = read_bursts_[a.burst];
  ReadTracker& k = readers_[r];
  k = ReadTracker();
  k.used = true;
  k.burst = a.burst;
  k.op = a.op;
  k.id = b.id;
  k.stream = b.stream;
  for (int beat = 0; beat < b.beats_total; ++beat)
    if (b.beat_op[beat] == a.op)
      k.line = line_of(AxiMaster::beat_addr(b.spec.addr, b.spec.len, b.spec.size, b.spec.burst, beat));
  k.nosnoop = b.spec.user & USER_NOSNOOP;
  k.fence = skip ? stream_writes_allocated_[b.stream] : a.fence;
  std::deque<int>& chain = chains_[k.line];
  bool doomed = false;
  for (int e : chain) doomed |= fails_successor(e);
  chain.push_back(kReadBase + r);
  k.in_chain = true;
  if (doomed) fail_entry(kReadBase + r);
}

bool ModelBridge::read_acquire_candidate(int r) const {
  const ReadTracker& k = readers_[r];
  if (!k.used || !k.in_chain || head(k.line) != kReadBase + r) return false;
  if (k.acq_out || k.has_data || k.done || k.failed || now_ < k.retry_at) return false;
  if (snoop_owed(k.line) || ack_pending(kReadBase + r)) return false;
  // A no-snoop read is not speculative
  return !k.nosnoop || fence_passed(k);
}

bool ModelBridge::read_release_candidate(int r) const {
  const ReadTracker& k = readers_[r];
  return k.used && (k.done || k.failed) && k.holding && !k.acq_out && !ack_pending(kReadBase + r);
}

void ModelBridge::take_read_response(int op, int txn) {
  ReadTracker& k = readers_[txn - kReadBase];
  k.acq_out = false;
  if (k.quarantined) {
    k.quarantined = false;
    return;
  }
  if (op == RSP_RETRY) {
    ++cnt_retries_;
    k.retry_at = now_ + std::max<uint32_t>(backoff_, 1) + 5;
  } else if (op == RSP_ERROR) {
    log_error(TCB_ERR_FABRIC, k.stream, k.id, k.line * 64);
    k.failed = true;
  }
}

void ModelBridge::take_read_data(int txn, bool error, const Line& data) {
  ReadTracker& k = readers_[txn - kReadBase];
  k.acq_out = false;
  if (error) {
    if (k.quarantined)
      k.quarantined = false;
    else
      log_error(TCB_ERR_DATA, k.stream, k.id, k.line * 64);
    k.failed = true;
    return;
  }
  if (!k.nosnoop) {
    k.holding = true;
    read_acks_.push_back({txn, now_ + 3});
  }
  if (k.quarantined) {
    k.quarantined = false;
    return;
  }
  k.data = data;
  k.has_data = true;
}

void ModelBridge::report_read(int r) {
  ReadTracker& k = readers_[r];
  if (k.reported) return;
  k.reported = true;
  ReadBurst& b = read_bursts_[k.burst];
  b.op_failed[k.op] = k.failed;
  b.op_data[k.op] = k.failed ? Line{} : k.data;
  ++b.ops_reported;
}

void ModelBridge::read_progress() {
  for (int r = 0; r < kTrackers; ++r) {
    ReadTracker& k = readers_[r];
    if (!k.used || k.reported) continue;
    if (k.failed) {
      report_read(r);
    } else if (k.has_data && fence_passed(k)) {
      k.done = true;
      report_read(r);
    }
  }
}

void ModelBridge::read_housekeeping() {
  for (int r = 0; r < kTrackers; ++r) {
    ReadTracker& k = readers_[r];
    if (!k.used) continue;
    int txn = kReadBase + r;

    // Timeout: the read fails and stays head, and every op behind it fails
    uint64_t limit = 16 * ((uint64_t(timeout_) + 15) / 16) + 2;
    if (timeout_ && k.acq_out && k.first_sent != kNever && now_ - k.first_sent >= limit && !k.quarantined &&
        !k.failed) {
      ++cnt_timeouts_;
      log_error(TCB_ERR_TIMEOUT, k.stream, k.id, k.line * 64);
      k.failed = true;
      k.quarantined = true;
      k.chain_failed = true;
      for (int e : chains_[k.line])
        if (e != txn) fail_entry(e);
      report_read(r);
    }
    if (!k.acq_out) k.first_sent = kNever;

    // Leave the chain once finished and holding nothing, a failed read only as head
    bool finished = k.reported && !k.holding && !k.acq_out && !k.quarantined && !ack_pending(txn);
    if (finished && k.in_chain && (!k.failed || head(k.line) == txn) && (k.done || k.failed)) leave_chain(txn);
    if (finished && !k.in_chain) k.used = false;
  }
}

int ModelBridge::r_candidate() const {
  // Oldest burst that is ready at the head of its ID; faults pick others
  int pick = -1;
  for (int id = 0; id < 256; ++id) {
    const std::deque<uint64_t>& q = r_order_[id];
    for (size_t n = 0; n < q.size(); ++n) {
      size_t index = fault("r_order") ? q.size() - 1 - n : n;
      const ReadBurst& b = read_bursts_.at(q[index]);
      bool ready = b.refused || b.ops_reported == b.ops;
      if (ready) {
        bool better = pick < 0 || b.uid < uint64_t(pick);
        bool other_id = (fault("r_interleave") && !read_quarantined()) || r_parked_ >= 0;
        if (other_id && pick >= 0) better = better ? id != last_r_id_ : read_bursts_.at(uint64_t(pick)).id == last_r_id_;
        if (better) pick = int(b.uid);
      }
      if (!fault("r_order") || ready) break;
    }
  }
  return pick;
}

bool ModelBridge::read_quarantined() const {
  for (const ReadTracker& k : readers_)
    if (k.used && k.quarantined) return true;
  return false;
}

}  // namespace

Dut* make_model_bridge(const std::string& fault) { return new ModelBridge(fault); }

}  // namespace tb
