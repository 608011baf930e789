// Atomic operations of the device and the CPU agents
#pragma once

#include <memory>

#include "tests.h"

namespace tb {

enum AtomicOpcode { ATOP_NONE = 0, ATOP_ADD = 1, ATOP_SWAP = 2, ATOP_CAS = 3 };

// Little-endian field of a line, up to 8 bytes
uint64_t line_field(const Line& l, int offset, int bytes);
void set_line_field(Line& l, int offset, int bytes, uint64_t value);

const char* atomic_name(int opcode);
int atomic_size(int opcode, int bytes);
Mask atomic_location(int offset, int bytes);

// W lanes of an atomic: the operand, or the compare value then the swap value
Line atomic_wdata(int opcode, int offset, int bytes, uint64_t operand_lo, uint64_t operand_hi = 0,
                  uint64_t compare_lo = 0, uint64_t compare_hi = 0);

// Line after the atomic executes on old
Line atomic_apply(int opcode, int offset, int bytes, const Line& wdata, const Line& old);

// Device atomic through the AXI master, with the operand lanes set
AxiWrite* device_atomic(Env& env, int id, uint64_t addr, int opcode, int bytes, const Line& wdata,
                        uint8_t user = 0);

// CPU atomic through the home; the old line is kept for the test
struct CpuAtomicResult {
  bool done = false;
  Line old{};
  Line now{};
};
std::shared_ptr<CpuAtomicResult> cpu_atomic(Env& env, int cpu, uint64_t addr, int opcode, int bytes,
                                            const Line& wdata);

}  // namespace tb
