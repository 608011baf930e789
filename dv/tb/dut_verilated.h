// Verilated device under test
#pragma once

#include "pins.h"

namespace tb {

Dut* make_verilated_dut(int argc, char** argv, uint64_t seed);

}  // namespace tb
