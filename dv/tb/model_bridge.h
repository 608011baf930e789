// Behavioral bridge for the harness self-test
#pragma once

#include <string>

#include "pins.h"

namespace tb {

// A plain C++ bridge that follows the port contract, one write per line at a
// time and no inheritance. A fault name makes it break one rule on purpose.
Dut* make_model_bridge(const std::string& fault);

}  // namespace tb
