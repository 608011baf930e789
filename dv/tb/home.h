// Fabric home: MESI directory, memory and CPU cache agents
#pragma once

#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <unordered_map>

#include "pins.h"
#include "ref_model.h"

namespace tb {

// Credit classes of the bridge's outbound channels
enum CreditClass { CC_ACQ = 0, CC_REL, CC_ACK, CC_SNPRSP, CC_DAT, CC_COUNT };

// Tick period of a request's age for a TIMEOUT value, and the first and last
// cycle after its first flit in which the request times out when no other
// timeout is handled ahead of it
inline uint64_t timeout_period(uint32_t timeout) { return (uint64_t(timeout) + 7) / 8; }
inline uint64_t timeout_earliest(uint64_t period) { return 8 * period + 2; }
inline uint64_t timeout_latest(uint64_t period) { return 9 * period + 1; }

// How the home answers one request
enum class Answer { NORMAL, RETRY, ERROR, ERROR_DATA, LATE };

struct Decision {
  Answer answer = Answer::NORMAL;
  // Latency override in cycles, 0 keeps the configured one
  uint64_t latency = 0;
  // For LATE: how long the answer is withheld (kNever: for good) and what it finally is
  uint64_t late_delay = 0;
  Answer late_answer = Answer::NORMAL;
};

struct RequestInfo {
  uint64_t line = 0;
  int txn = 0;
  int op = 0;
  int attempt = 0;
  // The reference knows which line op the acquire is for
  bool certain = true;
};

struct HomeConfig {
  int cpus = 2;
  Range grant_latency{4, 40};
  Range data_latency{6, 50};
  Range wback_latency{1, 20};
  Range nscomp_latency{1, 20};
  Range credit_latency{1, 4};
  // CompAck credits come back after this many cycles instead, when hi is not zero
  Range ack_credit_latency{0, 0};
  Range request_delay{0, 2};
  Range ack_delay{0, 2};
  Range cpu_latency{2, 12};
  int credits[CC_COUNT] = {16, 16, 16, 16, 16};
  double stall_prob = 0.0;
  Range stall_length{10, 60};
  double retry_prob = 0.0;
  double error_prob = 0.0;
  double error_data_prob = 0.0;

  // Random CPU traffic
  double cpu_op_prob = 0.0;
  double cpu_store_prob = 0.3;
  double cpu_evict_prob = 0.1;
  std::vector<uint64_t> cpu_lines;
  std::vector<uint64_t> cpu_uncached_lines;

  // Bridge sizes the home has to respect
  int num_wt = 128;
  int num_rt = 128;
  // Present random credit returns while rst_n is low (the bridge ignores them)
  bool junk_credits_in_reset = false;
};

struct CpuOp {
  enum Kind { LOAD, STORE, EVICT, UNCACHED_LOAD, ATOMIC } kind = LOAD;
  uint64_t line = 0;
  Mask mask = 0;
  std::function<void(const Line&)> on_done;
  // ATOMIC: the new line from the old one, written under mask
  std::function<Line(const Line&)> update;
};

struct HomeStats {
  uint64_t acquires = 0, grants = 0, data = 0, retries = 0, errors = 0, late = 0;
  uint64_t writebacks = 0, wb_dropped = 0, clean_evicts = 0, write_no_snoops = 0, compacks = 0;
  uint64_t snoops = 0, snoop_data = 0, losses = 0, shared_snoops = 0, read_data = 0;
  uint64_t cpu_loads = 0, cpu_stores = 0, cpu_misses = 0;
  // Subsets of the counts above: uncached loads, atomics among the stores, and error data among the errors
  uint64_t cpu_uncached_loads = 0, cpu_atomics = 0, error_data = 0;
  // Evictions that dropped a cached copy
  uint64_t cpu_evicts = 0;
  uint64_t max_snoop_latency = 0;
};

class Home {
 public:
  Home(RefModel& ref, Rng& rng, DataGen& gen);

  HomeConfig config;
  HomeStats stats;

  // Test hooks
  std::function<bool(const RequestInfo&, Decision&)> acquire_hook;
  std::function<bool(const RequestInfo&, Decision&)> release_hook;
  // While this returns true for the oldest request flit, the request channel stalls
  std::function<bool(const RequestInfo&, bool release)> hold_request;

  // Withhold the credit returns of one class until the given cycle
  void stall_credits(int cls, Cycle until) { stall_until_[cls] = until; }
  // Return at most one credit of a class every interval cycles, the first from this cycle on (0 ends it)
  void pace_credits(int cls, uint64_t interval) {
    pace_interval_[cls] = interval;
    pace_next_[cls] = Log::cycle;
  }
  // Send every answer withheld for good (late_delay kNever) now
  void answer_withheld();

  // Directed CPU work
  void cpu_op(int cpu, CpuOp op);
  bool cpu_idle(int cpu) const;
  bool cpus_idle() const;

  void drive(BridgeIn& in, bool reset_active);
  void sample(const BridgeIn& in, const BridgeOut& out, bool reset_active);
  void bridge_reset();

  // Coherent value (memory or the dirty CPU copy) and directory queries
  Line coherent_value(uint64_t line);
  bool bridge_holds(uint64_t line);
  bool quiet() const;
  void final_check();
  std::string pending_summary() const;
  uint64_t snoops_outstanding() const { return snoops_out_.size(); }
  // A request of either side has had no answer and is old enough to have timed out, as the pins show it
  bool quarantine_possible() const;

  // Sent by the bridge and not yet credited, for the credit checks
  int credits_held(int cls) const { return int(given_[cls] - used_[cls]); }

 private:
  enum BridgeState { B_NONE, B_UNIQUE, B_SHARED };
  enum CacheState { C_I, C_S, C_E, C_M };

  struct Txn;
  struct HomeLine {
    bool init = false;
    Line mem{};
    int owner = -1;
    unsigned sharers = 0;
    BridgeState bridge = B_NONE;
    bool snoop_data_since_grant = false;
    bool released_by_snoop = false;
    Line snoop_data{};
    Txn* active = nullptr;
    std::deque<Txn*> queue;
  };

  struct Txn {
    enum Kind { BRIDGE_ACQ, CPU_READ, CPU_WRITE, CPU_EVICT, CPU_UNCACHED } kind = BRIDGE_ACQ;
    enum Phase { QUEUED, PREPARE, RESPOND, SENDING, WAIT_ACK, LATE_WAIT, SNOOP, SNOOP_WAIT, CPU_FILL, DONE } phase =
        QUEUED;
    uint64_t line = 0;
    int txn = 0;
    int op = 0;
    int cpu = -1;
    Cycle ready = 0;
    Decision decision;
    Answer send = Answer::NORMAL;
    uint64_t serial = 0;
    Cycle sent = 0;
    CpuOp cpu_op;
  };
  struct BySerial {
    bool operator()(const Txn* a, const Txn* b) const { return a->serial < b->serial; }
  };

  struct ReqFlit {
    bool release = false;
    int op = 0;
    int txn = 0;
    uint64_t line = 0;
    Cycle due = 0;
    Cycle sent = 0;
    bool needs_data = false;
    uint64_t seq = 0;
  };
  struct ReleaseData {
    uint64_t seq = 0;
    int txn = 0;
    int op = 0;
    Cycle due = 0;
    bool arrived = false;
    Line data{};
    Mask be = 0;
  };

  struct OutRsp {
    int op = 0;
    int txn = 0;
    Cycle ready = 0;
    Txn* owner = nullptr;
    uint64_t line = 0;
  };
  void rsp_sent(const OutRsp& r);
  void dat_sent(Txn* t, bool error);
  struct OutDat {
    int txn = 0;
    bool error = false;
    Cycle ready = 0;
    Txn* owner = nullptr;
  };
  struct OutSnp {
    uint64_t line = 0;
    Txn* owner = nullptr;
  };
  struct Snoop {
    uint64_t line = 0;
    Cycle sent = 0;
    Txn* owner = nullptr;
  };
  struct CacheLine {
    CacheState state = C_I;
    Line data{};
  };
  struct Cpu {
    std::deque<CpuOp> ops;
    bool busy = false;
    std::unordered_map<uint64_t, CacheLine> cache;
  };

  HomeLine& home_line(uint64_t line);
  void start_ready();
  void step_txn(Txn* t);
  void finish_txn(Txn* t);
  void begin_bridge_acquire(Txn* t);
  void send_answer(Txn* t, Answer a);
  void granted(Txn* t, uint64_t line, bool timed_out);
  void take_request(ReqFlit& f);
  void take_release(ReqFlit& f);
  void take_ack(int txn);
  void take_snoop_response(int id, int op, const BridgeOut& out);
  void invalidate_cpus(uint64_t line, int except);
  void cpu_step(int cpu);
  void cpu_complete(Txn* t);
  void check_directory(uint64_t line);
  void schedule_credit(int cls);
  void queue_rsp(int op, int txn, Cycle ready, Txn* owner, uint64_t line);
  void enqueue(Txn* t);
  void begin(Txn* t);
  void cpu_side(Txn* t);
  Line store_data(int cpu, const CpuOp& op, const Line& current);

  RefModel& ref_;
  Rng& rng_;
  DataGen& gen_;
  std::unordered_map<uint64_t, HomeLine> lines_;
  std::vector<std::unique_ptr<Txn>> txn_pool_;
  std::set<Txn*, BySerial> live_;
  uint64_t next_serial_ = 0;
  std::vector<Cpu> cpus_;

  // Inbound channels
  std::deque<ReqFlit> request_fifo_;
  std::deque<uint64_t> release_data_order_;
  std::unordered_map<uint64_t, ReleaseData> release_data_;
  std::deque<std::pair<Cycle, int>> ack_fifo_;
  uint64_t release_seq_ = 0;

  // Outbound traffic to the bridge
  std::deque<OutRsp> out_rsp_;
  std::deque<OutDat> out_dat_;
  std::deque<OutSnp> out_snp_;
  std::map<int, Snoop> snoops_out_;
  int bridge_credit_snp_ = 0;
  int bridge_credit_rsp_ = 0;
  int bridge_credit_dat_ = 0;

  // Credits handed to the bridge
  uint64_t given_[CC_COUNT] = {};
  uint64_t used_[CC_COUNT] = {};
  std::multiset<Cycle> credit_due_[CC_COUNT];
  Cycle stall_until_[CC_COUNT] = {};
  uint64_t pace_interval_[CC_COUNT] = {};
  Cycle pace_next_[CC_COUNT] = {};
  uint8_t credit_now_[CC_COUNT] = {};

  // Send-time view of the bridge's transactions
  bool txn_busy_[256] = {};
  int ack_owed_[256] = {};
  std::deque<Cycle> grant_cycles_[256];
  Cycle last_ack_cycle_[256] = {};
  bool noted_reuse_ = false;
  Cycle retry_cycle_[256] = {};
  // Least BACKOFF in force since the Retry
  uint32_t retry_backoff_[256] = {};
  uint64_t retry_line_[256] = {};
  bool retried_[256] = {};
  int attempts_[256] = {};
  std::unordered_map<uint64_t, int> line_acquiring_;
  std::set<uint64_t> line_held_view_;
  std::unordered_map<uint64_t, int> line_wb_out_;
  std::unordered_map<int, uint64_t> wb_txn_line_;
  std::unordered_map<int, uint64_t> ns_txn_line_;
  std::unordered_map<int, std::deque<Txn*>> acq_txn_;
  std::unordered_map<uint64_t, int> shared_txn_;

  // Requests and TIMEOUT as the pins show them, for the timeout window
  enum class Withheld { ACQUIRE, WRITE_BACK, WRITE_NO_SNOOP };
  struct ReqAge {
    bool waiting = false;
    bool expired = false;
    uint64_t line = 0;
    Cycle first_flit = 0;
    uint64_t period = 0;
    // By this cycle the request has timed out for certain (kNever while TIMEOUT is 0)
    Cycle latest = kNever;
    // Answer held back by the home until answer_at, and whether the reference knows of the timeout
    bool withheld = false;
    bool timed_out = false;
    Withheld kind = Withheld::ACQUIRE;
    Cycle answer_at = kNever;
    uint64_t order_limit = 0;
  };
  ReqAge req_age_[256];
  int req_waiting_ = 0;
  int req_withheld_ = 0;
  uint32_t timeout_seen_ = 0;
  uint32_t backoff_seen_ = 0;
  bool apb_setup_seen_ = false;
  void timeout_written(uint32_t value);
  bool age_expired(const ReqAge& a) const;
  void start_age(int txn, uint64_t line);
  void end_age(int txn);
  void withhold(int txn, Withheld kind, Cycle answer_at);
  void predict_timeouts();
  bool answered_after_timeout(int txn);
};

}  // namespace tb
