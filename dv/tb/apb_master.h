// APB4 master
#pragma once

#include <deque>
#include <functional>
#include <memory>

#include "pins.h"

namespace tb {

struct ApbOp {
  bool write = false;
  uint16_t addr = 0;
  uint32_t wdata = 0;
  uint8_t strb = 0xf;
  uint32_t rdata = 0;
  bool done = false;
  Cycle done_cycle = 0;
  std::function<void(ApbOp&)> on_done;
};

class ApbMaster {
 public:
  ApbOp* read(uint16_t addr);
  ApbOp* write(uint16_t addr, uint32_t data, uint8_t strb = 0xf);

  void drive(BridgeIn& in);
  void sample(const BridgeIn& in, const BridgeOut& out);
  void reset();
  bool idle() const { return queue_.empty(); }
  // Start the setup phase of the next access now, even with rst_n low
  bool setup_now = false;
  // While this returns true it has driven the pins itself, and the master neither drives nor samples
  std::function<bool(BridgeIn&)> direct;

 private:
  std::deque<std::unique_ptr<ApbOp>> queue_;
  std::deque<std::unique_ptr<ApbOp>> completed_;
  bool access_ = false;
  bool active_ = false;
  bool setup_in_reset_ = false;
  int waits_ = 0;
};

}  // namespace tb
