// Test environment: clock, reset, agents and checks
#pragma once

#include <chrono>
#include <functional>
#include <memory>
#include <string>

#include "apb_master.h"
#include "axi_master.h"
#include "home.h"
#include "pins.h"
#include "ref_model.h"
#include "tcb_regs.h"

namespace tb {

// Thrown at the first failure, so that a test stops at the cycle it failed
struct TestAbort {};

class Env {
 public:
  Env(Dut& dut, uint64_t seed);

  Dut& dut;
  Rng rng;
  DataGen gen;
  RefModel ref;
  AxiMaster axi;
  ApbMaster apb;
  Home home;

  // Power-on or mid-run reset, held for the given cycles
  void reset(int cycles, const std::function<void()>& last_cycle = nullptr);
  // One clock cycle
  void step();
  // Run until the predicate holds; fail after max_cycles
  bool run_until(const std::function<bool()>& done, uint64_t max_cycles, const char* what);
  void run(uint64_t cycles);

  // Register access through APB
  uint32_t csr_read(uint16_t addr);
  void csr_write(uint16_t addr, uint32_t data, uint8_t strb = 0xf);
  void set_window(uint32_t cycles);
  void set_timeout(uint32_t cycles);
  void set_backoff(uint32_t cycles);
  void set_stream(int id, int stream);
  void set_ring(int stream, int base, int size_log2);
  void clear_stream_errors(uint64_t bits);
  uint64_t read_stream_errors();

  // Wait for every AXI write to be answered
  bool wait_axi_idle(uint64_t max_cycles);
  // Drain the bridge, then run the end-of-test checks
  void finish(bool check_counters = true);

  // Test knobs
  uint64_t watchdog = 2000000;
  uint64_t progress_every = 5000;
  double wall_limit = 120.0;
  uint64_t stall_limit = 20000;
  // Report RTL assertions without failing, to look past them while debugging
  bool rtl_errors_warn = false;
  bool in_reset = false;
  Cycle reset_end = 0;
  // The first cycle after the last reset (rst_n high at its rising edge)
  Cycle first_cycle = 0;
  std::function<void(const BridgeIn&, const BridgeOut&)> monitor;
  BridgeIn last_in;
  BridgeOut last_out;

  void print_summary();

 private:
  void check_reset_outputs(const BridgeOut& out);
  void progress();
  HomeStats stats_base_;
  uint64_t ops_base_ = 0;
  Cycle reset_start_ = 0;
  bool rtl_error_seen_ = false;
  Cycle last_activity_ = 0;
  std::chrono::steady_clock::time_point wall_start_;
};

}  // namespace tb
