// AXI4 master
#pragma once

#include <deque>
#include <functional>
#include <memory>

#include "pins.h"
#include "ref_model.h"

namespace tb {

struct WriteBeat {
  Line data{};
  Mask strb = 0;
};

struct AxiWrite {
  uint64_t tag = 0;
  BurstSpec spec;
  std::vector<WriteBeat> beats;
  uint64_t ref_uid = 0;
  Cycle created = 0;
  Cycle aw_cycle = kNever;
  Cycle last_w_cycle = kNever;
  Cycle b_cycle = kNever;
  int beats_sent = 0;
  bool aw_done = false;
  bool answered = false;
  int bresp = -1;
  // AWLOCK, AWCACHE, AWPROT and AWQOS, which the bridge ignores
  bool lock = false;
  uint8_t cache = 0x3;
  uint8_t prot = 0;
  uint8_t qos = 0;
  std::function<void(AxiWrite&)> on_b;
};

// Beats of one line op of a read, as they arrive
struct ReadLineResult {
  Line data{};
  Mask mask = 0;
  int resp = -1;
  int beats = 0;
  Cycle first_beat = kNever;
};

struct AxiRead {
  uint64_t tag = 0;
  int id = 0;
  uint64_t addr = 0;
  int len = 0;
  int size = 6;
  int burst = BURST_INCR;
  uint8_t user = 0;
  // ARLOCK, ARCACHE, ARPROT and ARQOS, which the bridge ignores
  bool lock = false;
  uint8_t cache = 0;
  uint8_t prot = 0;
  uint8_t qos = 0;
  // An atomic's one R beat, which takes its place in the ID's R order at its AW
  bool atomic = false;
  BurstSpec spec;
  std::vector<int> beat_op;
  std::vector<int> op_beats;
  uint64_t ref_uid = 0;
  Cycle created = 0;
  Cycle ar_cycle = kNever;
  Cycle first_r_cycle = kNever;
  Cycle last_r_cycle = kNever;
  Cycle latest_r_cycle = kNever;
  int beats_received = 0;
  // Begun, and passed over on R by another ID since its latest beat
  bool paused = false;
  bool done = false;
  std::vector<Line> data;
  std::vector<int> resp;
  std::vector<ReadLineResult> lines;
  std::function<void(AxiRead&)> on_done;
  bool failed() const {
    for (int r : resp)
      if (r != RESP_OKAY) return true;
    return false;
  }
};

// How a write's strobes are drawn
enum StrobeMode { STROBE_FULL, STROBE_RANDOM, STROBE_SPARSE, STROBE_EMPTY };

class AxiMaster {
 public:
  AxiMaster(RefModel& ref, Rng& rng, DataGen& gen) : ref_(ref), rng_(rng), gen_(gen) {}

  // Beat addresses and byte lanes as AXI defines them
  static uint64_t beat_addr(uint64_t addr, int len, int size, int burst, int beat);
  static Mask beat_lanes(uint64_t addr, int len, int size, int burst, int beat);
  static std::vector<LineOpSpec> split(const BurstSpec& spec, const std::vector<WriteBeat>& beats);
  bool refused(const BurstSpec& spec) const;

  // Queue writes; data is drawn fresh at queue time, in AW order
  AxiWrite* write(int id, uint64_t addr, int len, int size, int burst, uint8_t user, StrobeMode mode,
                  double outside_lane_strobes = 0.0);
  AxiWrite* write_lines(int id, uint64_t addr, int lines, uint8_t user = 0);
  AxiWrite* atomic(int id, uint64_t addr, int size, int opcode, uint8_t user = 0, int len = 0);
  AxiRead* read(int id, uint64_t addr, int len, int size, int burst, uint8_t user);
  AxiRead* read_lines(int id, uint64_t addr, int lines, uint8_t user = 0);

  void drive(BridgeIn& in);
  void sample(const BridgeIn& in, const BridgeOut& out);
  void reset();

  bool idle() const;
  size_t outstanding_writes() const { return writes_outstanding_; }
  // Queued and not yet presented on AW or AR
  size_t queued_writes() const { return aw_queue_.size(); }
  size_t queued_reads() const { return ar_queue_.size(); }
  uint64_t aw_count() const { return aw_count_; }
  uint64_t b_count() const { return b_count_; }
  uint64_t b_slverr() const { return b_slverr_; }
  uint64_t w_count() const { return w_count_; }
  uint64_t ar_count() const { return ar_count_; }
  uint64_t r_count() const { return r_count_; }
  uint64_t r_slverr() const { return r_slverr_; }
  size_t outstanding_reads() const { return reads_outstanding_; }
  Cycle first_ar_cycle() const { return first_ar_cycle_; }
  Cycle last_r_cycle() const { return last_r_cycle_; }
  Cycle last_b_cycle() const { return last_b_cycle_; }
  Cycle first_aw_cycle() const { return first_aw_cycle_; }
  uint64_t r_pauses() const { return r_pauses_; }
  void final_check();

  // Whether a read may be held by a quarantine after a timeout, from the home's view of the pins
  std::function<bool()> quarantine_possible;

  // Backpressure and pacing
  double bready_prob = 1.0;
  double rready_prob = 1.0;
  double wvalid_prob = 1.0;
  double awvalid_prob = 1.0;
  double arvalid_prob = 1.0;
  size_t max_outstanding_reads = 1000;
  double early_w_prob = 0.0;
  size_t max_outstanding = 1000;
  bool atomics_built = false;
  bool reads_built = false;

 private:
  RefModel& ref_;
  Rng& rng_;
  DataGen& gen_;
  std::deque<std::unique_ptr<AxiWrite>> writes_;
  std::deque<AxiWrite*> aw_queue_;
  std::deque<AxiWrite*> w_queue_;
  std::deque<AxiWrite*> b_wait_[256];
  std::deque<std::unique_ptr<AxiRead>> reads_;
  std::deque<AxiRead*> ar_queue_;
  std::deque<AxiRead*> r_wait_[256];
  bool aw_presented_ = false;
  bool w_presented_ = false;
  bool ar_presented_ = false;
  bool b_waiting_ = false;
  uint8_t b_held_id_ = 0;
  uint8_t b_held_resp_ = 0;
  bool r_waiting_ = false;
  uint8_t r_held_id_ = 0;
  Line r_held_data_{};
  uint8_t r_held_resp_ = 0;
  bool r_held_last_ = false;
  // Bursts that have started on R and not ended
  std::vector<AxiRead*> r_open_;
  Cycle quarantine_seen_ = kNever;
  uint64_t r_pauses_ = 0;
  void pass_over(AxiRead* r, int rid);
  uint64_t ar_count_ = 0;
  uint64_t r_count_ = 0;
  uint64_t r_slverr_ = 0;
  size_t reads_outstanding_ = 0;
  Cycle first_ar_cycle_ = kNever;
  Cycle last_r_cycle_ = 0;
  void read_beat(AxiRead* r, const BridgeOut& out);
  uint64_t next_tag_ = 0;
  size_t writes_outstanding_ = 0;
  uint64_t aw_count_ = 0;
  uint64_t b_count_ = 0;
  uint64_t b_slverr_ = 0;
  uint64_t w_count_ = 0;
  Cycle last_b_cycle_ = 0;
  Cycle first_aw_cycle_ = kNever;
};

}  // namespace tb
