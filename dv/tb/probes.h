// Port probes and checks shared by the atomic, QoS, progress and register tests
#pragma once

#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "tests.h"

namespace tb {

void expect(bool ok, const char* what);

// Failures gathered over a run, reported together at the end
struct Findings {
  std::vector<std::string> lines;
  void add(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void report(const char* what) const;
};
void expect_csr(Env& env, uint16_t addr, uint32_t want, const char* what);

// Home of the target runs: grant in 80 cycles, data in 100, 16 credits per class
void target_home(Env& env);

// Latency streams in every slot of the slot table, in turn
void program_slots(Env& env, const std::vector<int>& streams);

// R beats as they are taken
struct RBeat {
  Cycle cycle = 0;
  int id = 0;
  Line data{};
  int resp = 0;
  bool last = false;
};

struct RCapture {
  std::vector<RBeat> beats;
  size_t count(int id) const;
  // The n-th beat on an ID, or null
  const RBeat* nth(int id, size_t n) const;
};

std::shared_ptr<RCapture> capture_r(Env& env);

// Write-side acquires and their answers, as seen on the fabric pins
struct AcquireRecord {
  Cycle sent = 0;
  int txn = 0;
  int op = 0;
  uint64_t line = 0;
  Cycle answered = kNever;
  // Response opcode, or -1 for OK data and -2 for Error data
  int answer = -3;
};

struct FabricProbe {
  std::vector<AcquireRecord> acquires;
  std::unordered_map<int, size_t> open;
  // Read-side acquires, answered by data
  std::vector<AcquireRecord> read_acquires;
  std::unordered_map<int, size_t> read_open;
  // Snoop answers: line, cycle and whether data came back
  struct SnoopAnswer {
    uint64_t line = 0;
    Cycle asked = 0;
    Cycle answered = 0;
    bool data = false;
  };
  std::vector<SnoopAnswer> snoops;
  std::unordered_map<int, std::pair<uint64_t, Cycle>> snoops_open;
  // Write-side CompAcks: owed from the Grant or OK data of an acquire, sent on ack0
  struct CompAck {
    int txn = 0;
    uint64_t line = 0;
    Cycle owed = 0;
    Cycle sent = kNever;
  };
  std::vector<CompAck> compacks;
  std::unordered_map<int, size_t> compacks_open;
  std::vector<Cycle> compack_sends;
  // Grant or OK data of the newest acquire of a line
  Cycle granted(uint64_t line) const;
};

std::shared_ptr<FabricProbe> probe_fabric(Env& env);

}  // namespace tb
