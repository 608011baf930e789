// APB4 master
#include "apb_master.h"

namespace tb {

ApbOp* ApbMaster::read(uint16_t addr) {
  std::unique_ptr<ApbOp> op(new ApbOp);
  op->addr = addr;
  ApbOp* raw = op.get();
  queue_.push_back(std::move(op));
  return raw;
}

ApbOp* ApbMaster::write(uint16_t addr, uint32_t data, uint8_t strb) {
  std::unique_ptr<ApbOp> op(new ApbOp);
  op->write = true;
  op->strb = strb;
  op->addr = addr;
  op->wdata = data;
  ApbOp* raw = op.get();
  queue_.push_back(std::move(op));
  return raw;
}

void ApbMaster::drive(BridgeIn& in) {
  if (direct && direct(in)) return;
  if (queue_.empty()) return;
  if (!in.rst_n && !setup_now && !access_) return;
  const ApbOp& op = *queue_.front();
  active_ = true;
  in.psel = true;
  in.penable = access_;
  in.pwrite = op.write;
  in.paddr = op.addr;
  in.pwdata = op.wdata;
  in.pstrb = op.write ? op.strb : 0;
}

void ApbMaster::sample(const BridgeIn& in, const BridgeOut& out) {
  if (!active_) return;
  active_ = false;
  if (!in.penable) {
    access_ = true;
    setup_now = false;
    setup_in_reset_ = !in.rst_n;
    return;
  }
  // Allow one wait state for a read set up out of reset, and none otherwise
  if (!out.pready) {
    if (in.pwrite || setup_in_reset_ || waits_ > 0) {
      fail("apb: %s held by PREADY for %d cycles at offset 0x%03x", in.pwrite ? "write" : "read",
           waits_ + 1, in.paddr);
      return;
    }
    waits_++;
    return;
  }
  waits_ = 0;
  if (out.pslverr) fail("apb: PSLVERR at offset 0x%03x", in.paddr);
  std::unique_ptr<ApbOp> op = std::move(queue_.front());
  queue_.pop_front();
  access_ = false;
  op->rdata = out.prdata;
  op->done = true;
  op->done_cycle = Log::cycle;
  debug(2, "apb: %s 0x%03x = 0x%08x", op->write ? "write" : "read", op->addr, op->write ? op->wdata : op->rdata);
  if (op->on_done) op->on_done(*op);
  completed_.push_back(std::move(op));
}

void ApbMaster::reset() {
  queue_.clear();
  access_ = false;
  active_ = false;
  setup_in_reset_ = false;
  waits_ = 0;
}

}  // namespace tb
