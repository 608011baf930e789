// Ordering reference model and observer
#pragma once

#include <deque>
#include <functional>
#include <map>
#include <set>
#include <unordered_map>

#include "common.h"

namespace tb {

struct OpRecord {
  uint64_t uid = 0;
  uint64_t burst = 0;
  int stream = 0;
  uint64_t seq = 0;
  uint64_t line = 0;
  Mask mask = 0;
  Line data{};
  bool relaxed = false;
  bool nosnoop = false;
  Cycle alloc_cycle = 0;
  uint64_t order = 0;
  // Lower bound of the cycle it became visible, and the history entry that first holds it
  Cycle earliest_visible = 0;
  uint64_t hist_index = kNever;

  // Outcome
  bool applied = false;
  Cycle applied_cycle = 0;
  bool maybe_applied = false;
  bool abandoned = false;
  bool must_fail = false;
  bool may_fail = false;
  // Linked while failed trackers may still have held the line's chain
  bool chain_may_fail = false;
  bool nscomp = false;
  bool ns_sent = false;
  bool obligated = false;
  int acquires = 0;
  uint64_t doomed_by = kNever;
  // Failed behind a quarantine, and the stream's error state before its own failure
  bool quarantine_failed = false;
  bool error_before = false;
  uint64_t cause_before = kNever;

  // Atomic: opcode and location, the old values the reference allows, and R
  int atop = 0;
  int atomic_offset = 0;
  int atomic_bytes = 0;
  std::vector<Line> atomic_old;
  bool atomic_r = false;
  bool atomic_checked = false;
  Line atomic_rdata{};
};

// One line op of an AR
struct ReadOpRecord {
  uint64_t uid = 0;
  uint64_t burst = 0;
  int id = 0;
  int stream = 0;
  uint64_t line = 0;
  uint64_t order = 0;
  uint64_t write_bound = 0;
  Cycle ar_cycle = 0;
  bool nosnoop = false;
  bool must_fail = false;
  bool may_fail = false;
  int acquires = 0;
  int txn = -1;
  bool left = false;
  bool maybe_left = false;
  bool answered = false;
  bool abandoned = false;
  bool quarantine_failed = false;
};

struct ReadBurstRecord {
  uint64_t uid = 0;
  int id = 0;
  int stream = 0;
  bool refused = false;
  std::vector<uint64_t> ops;
  Cycle ar_cycle = 0;
};

struct BurstRecord {
  uint64_t uid = 0;
  int id = 0;
  int stream = 0;
  bool refused = false;
  bool abandoned = false;
  std::vector<uint64_t> ops;
  Cycle aw_cycle = 0;
  bool answered = false;
  int resp = 0;
  Cycle b_cycle = 0;
};

// One line op as the master splits it
struct LineOpSpec {
  uint64_t line = 0;
  Mask mask = 0;
  Line data{};
};

// Everything the checker needs about an accepted AW
struct BurstSpec {
  int id = 0;
  uint64_t addr = 0;
  int len = 0;
  int size = 6;
  int burst = BURST_INCR;
  uint8_t user = 0;
  bool refused = false;
  std::vector<LineOpSpec> ops;
};

class RefModel {
 public:
  RefModel();

  // Whether the home's directory has the bridge holding the line
  std::function<bool(uint64_t line)> bridge_holds;
  // Current coherent value outside the bridge, from the home model
  std::function<Line(uint64_t line)> home_value;

  // Software-visible configuration
  void set_trackers(int write_trackers, int read_trackers) {
    write_trackers_ = uint64_t(write_trackers);
    read_trackers_ = uint64_t(read_trackers);
  }
  void set_stream_map(int id, int stream) { stream_map_[id & 255] = stream & 63; }
  int stream_of(int id) const { return stream_map_[id & 255]; }
  void stream_error_cleared(uint64_t streams_lo, uint64_t streams_hi);
  bool stream_error(int stream) const { return streams_[stream].error; }
  uint64_t stream_error_bits() const;

  // AXI side
  uint64_t aw_accepted(const BurstSpec& spec);
  void b_received(uint64_t burst_uid, int resp);
  const BurstRecord& burst(uint64_t uid) const { return bursts_[uid]; }
  const OpRecord& op(uint64_t uid) const { return ops_[uid]; }
  size_t op_count() const { return ops_.size(); }
  // Allocation order that the next line op or read line op will take
  uint64_t next_order() const { return next_order_; }

  // AXI reads; the spec's ops give the line of each line op
  uint64_t ar_accepted(const BurstSpec& spec);
  const ReadBurstRecord& read_burst(uint64_t uid) const { return read_bursts_[uid]; }
  const ReadOpRecord& read_op(uint64_t uid) const { return reads_[uid]; }
  void read_returned(uint64_t read_uid, int resp, const Line& value, Mask mask, Cycle first_beat);

  // The R beat of an atomic, by its AW burst
  void atomic_returned(uint64_t burst_uid, int resp, const Line& rdata);

  // Fabric events seen by the home
  // Returns whether the acquire names one write for certain
  bool acquire_sent(uint64_t line, int txn, int acq_op, Cycle sent);
  void bridge_granted(uint64_t line, const Line& base);
  void bridge_data(uint64_t line, const Line& value, const char* source);
  void bridge_dropped(uint64_t line, const char* source);
  void acquire_failed(int txn, const char* why);
  void acquire_timed_out(int txn);
  // A Grant or OK data of ReadShared or ReadUnique leaves the line held until its release
  void late_answer(int txn, bool holds_line);
  // A CleanEvict flit of txn, or a snoop answer (txn -1), for the line
  void line_released(uint64_t line, int txn);
  // The WriteBack carries a write allocated before order_limit
  void writeback_timed_out(uint64_t line, int txn, uint64_t order_limit = kNever);
  void ns_data(uint64_t line, int txn, const Line& data, Mask be, bool performed);
  void ns_complete(int txn);
  void ns_failed(int txn, const char* why);
  void ns_timed_out(int txn);
  // Read side: returns whether the acquire names one read for certain
  bool read_acquire_sent(uint64_t line, int txn, int acq_op);
  void read_data(int txn);
  void read_released(int txn);
  void read_snooped(int txn);

  // CPU agents
  void cpu_store(int cpu, uint64_t line, const Line& data, Mask mask);
  void observe(const char* agent, uint64_t line, const Line& value);

  // Reset of the bridge and the fabric link
  void reset();

  // End of test: every write that did not fail reached the home
  void final_check();

  Line value(uint64_t line);
  uint64_t observations() const { return observations_; }
  uint64_t applied_ops() const { return applied_count_; }
  uint64_t failed_bursts() const { return failed_bursts_; }

  // Tests that inject no fault expect every burst to succeed
  bool faults_expected = false;

 private:
  // Failed trackers that may still be in a line's chain after its late answer
  struct ChainDrain {
    bool open = false;
    int txn = -1;
    // Leave of the quarantined tracker before any delay, kNever until a held line is released
    Cycle base = kNever;
    uint64_t failed = 0;
    bool writes = false;
    bool reads = false;
    // Trackers that may be held at the answer, line ops that may still be allocated then, and the count of
    // line ops accepted by then
    uint64_t write_held = 0;
    uint64_t read_held = 0;
    uint64_t write_pending = 0;
    uint64_t read_pending = 0;
    uint64_t writes_accepted = 0;
    uint64_t reads_accepted = 0;
  };
  struct LineRecord {
    Line value{};
    std::deque<uint64_t> pending;
    bool epoch = false;
    Line base{};
    std::set<uint64_t> obligations;
    std::vector<std::pair<Cycle, Line>> history;
    std::vector<uint64_t> all_ops;
    std::map<int, uint64_t> newest;
    bool quarantined = false;
    int quarantine_txn = -1;
    uint64_t quarantine_order = 0;
    ChainDrain drain;
    std::vector<uint64_t> reads;
  };
  struct StreamRecord {
    uint64_t next_seq = 0;
    std::map<uint64_t, uint64_t> invisible;
    bool error = false;
    uint64_t cause = kNever;
    // Visibility lower bounds by write sequence, with a maximum per block of 256
    std::vector<Cycle> visible_from;
    std::vector<uint64_t> seq_uid;
    std::vector<Cycle> block_max;
    std::vector<bool> block_dirty;
  };

  LineRecord& line_record(uint64_t line);
  bool visible(const OpRecord& o) const;
  bool may_be_invisible(const OpRecord& o) const;
  void set_applied(OpRecord& o);
  void promote(uint64_t uid);
  void check_older_visible(const OpRecord& w, const char* where);
  void resolve_obligations(uint64_t line, const char* source);
  void fail_op(OpRecord& o, const char* why);
  bool failed_already(const OpRecord& o) const;
  void fail_behind(OpRecord& o, const char* why);
  void reopen_behind(LineRecord& r);
  void enter_error(int stream, uint64_t after_seq, uint64_t cause);
  void enter_error_late(int stream, uint64_t after_seq, uint64_t cause);
  void quarantine(LineRecord& r, int txn, uint64_t order);
  bool behind_drain(LineRecord& r, bool write);
  Cycle drain_tail(const ChainDrain& d) const;
  bool may_still_acquire(const OpRecord& o, Cycle sent) const;
  void set_value(LineRecord& r, const Line& v);
  void raise_visible(OpRecord& o, Cycle at);
  void fence_changed(const OpRecord& o);
  Cycle fence_bound(int stream, uint64_t seq_bound);
  void fail_reads_behind(LineRecord& r, uint64_t order, bool cross, const char* why);
  void read_failed(int txn, const char* why);
  void read_timed_out(int txn);
  void setup_atomic(OpRecord& o, const BurstSpec& spec);
  Line apply_op(const OpRecord& o, const Line& cur) const;
  void note_atomic_olds(const Line& base, const std::vector<std::vector<uint64_t>>& matches);
  void check_atomic(OpRecord& o);
  void check_atomics_final();

  int stream_map_[256];
  std::vector<OpRecord> ops_;
  std::vector<BurstRecord> bursts_;
  std::unordered_map<uint64_t, LineRecord> lines_;
  StreamRecord streams_[64];
  std::unordered_map<int, uint64_t> txn_op_;
  std::vector<ReadOpRecord> reads_;
  std::vector<ReadBurstRecord> read_bursts_;
  std::unordered_map<int, uint64_t> read_txn_op_;
  std::unordered_map<int, std::vector<uint64_t>> read_txn_candidates_;
  uint64_t next_order_ = 0;
  std::set<uint64_t> suspects_;
  uint64_t observations_ = 0;
  uint64_t applied_count_ = 0;
  uint64_t failed_bursts_ = 0;
  bool noted_failed_acquire_ = false;
  uint64_t write_trackers_ = 128;
  uint64_t read_trackers_ = 128;
  uint64_t writes_accepted_ = 0;
  uint64_t reads_accepted_ = 0;
  uint64_t writes_at_reset_ = 0;
  uint64_t reads_at_reset_ = 0;
};

}  // namespace tb
