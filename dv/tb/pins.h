// Bridge pins and the device under test
#pragma once

#include "common.h"

namespace tb {

struct AcqFlit {
  bool valid = false;
  uint8_t op = 0;
  uint8_t txn = 0;
  uint64_t addr = 0;
};

struct RelFlit {
  bool valid = false;
  uint8_t op = 0;
  uint8_t txn = 0;
  uint64_t addr = 0;
};

// Inputs of tcb_iocb
struct BridgeIn {
  bool rst_n = false;

  // AXI write address
  uint8_t awid = 0;
  uint64_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 0;
  uint8_t awburst = 0;
  bool awlock = false;
  uint8_t awcache = 0;
  uint8_t awprot = 0;
  uint8_t awqos = 0;
  uint8_t awuser = 0;
  bool awvalid = false;

  // AXI write data and response
  Line wdata{};
  Mask wstrb = 0;
  bool wlast = false;
  bool wvalid = false;
  bool bready = false;

  // AXI read address and data
  uint8_t arid = 0;
  uint64_t araddr = 0;
  uint8_t arlen = 0;
  uint8_t arsize = 0;
  uint8_t arburst = 0;
  bool arlock = false;
  uint8_t arcache = 0;
  uint8_t arprot = 0;
  uint8_t arqos = 0;
  uint8_t aruser = 0;
  bool arvalid = false;
  bool rready = false;

  // APB
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;

  // Credits from the home
  uint8_t acq_credit = 0;
  uint8_t rel_credit = 0;
  uint8_t ack_credit = 0;
  uint8_t snprsp_credit = 0;
  uint8_t dat_credit = 0;

  // Snoop, response and data in
  bool snp_valid = false;
  uint8_t snp_op = 0;
  uint8_t snp_id = 0;
  uint64_t snp_addr = 0;
  bool rsp_valid[2] = {false, false};
  uint8_t rsp_op[2] = {0, 0};
  uint8_t rsp_txn[2] = {0, 0};
  bool dat_valid = false;
  uint8_t dat_txn = 0;
  bool dat_status = false;
  Line dat_data{};
};

// Outputs of tcb_iocb
struct BridgeOut {
  bool awready = false;
  bool wready = false;
  uint8_t bid = 0;
  uint8_t bresp = 0;
  bool bvalid = false;
  bool arready = false;
  uint8_t rid = 0;
  Line rdata{};
  uint8_t rresp = 0;
  bool rlast = false;
  bool rvalid = false;

  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;

  AcqFlit wacq, racq;
  RelFlit wrel, rrel;
  bool ack_valid[2] = {false, false};
  uint8_t ack_txn[2] = {0, 0};
  bool snprsp_valid = false;
  uint8_t snprsp_op = 0;
  uint8_t snprsp_id = 0;
  bool mdat_valid = false;
  uint8_t mdat_kind = 0;
  uint8_t mdat_id = 0;
  Line mdat_data{};
  Mask mdat_be = 0;

  // Credits to the home
  uint8_t snp_credit = 0;
  uint8_t rsp_credit = 0;
  uint8_t datin_credit = 0;

  bool irq = false;
};

// A model of the bridge at its pins: the Verilated RTL or the harness's own
// behavioral bridge
class Dut {
 public:
  virtual ~Dut() {}
  // Apply inputs with the clock low and return the settled outputs
  virtual void evaluate(const BridgeIn& in, BridgeOut& out) = 0;
  // Rising clock edge with the inputs last applied
  virtual void clock() = 0;
  virtual void finish() {}
  virtual bool error() { return false; }
  virtual int num_wt() const = 0;
  virtual int num_rt() const = 0;
  virtual const char* name() const = 0;
};

}  // namespace tb
