// Verilator console output, routed through the testbench
#pragma once

#include <string>
#include <vector>

// The build has verilated.h include this file (VL_VERILATED_INCLUDE), so
// verilated.cpp prints through here too. Only that output names a failed
// assertion, by its label and instance path.
int tb_vl_printf(const char* format, ...) __attribute__((format(printf, 1, 2)));
// verilated.h has already set it to printf where the build leaves this hook out
#undef VL_PRINTF
#define VL_PRINTF tb_vl_printf

namespace tb {

// Error lines Verilator printed since the last call
std::vector<std::string> take_design_errors();

}  // namespace tb
