// Copy of Verilator's console output for the failure checks
#include "vl_print.h"

#include <cstdarg>
#include <cstdio>
#include <cstring>

namespace {
std::string partial;
std::vector<std::string> errors;
}  // namespace

int tb_vl_printf(const char* format, ...) {
  va_list ap, again;
  va_start(ap, format);
  va_copy(again, ap);
  int length = std::vsnprintf(nullptr, 0, format, ap);
  va_end(ap);
  if (length < 0) {
    va_end(again);
    return length;
  }
  std::string text(length, '\0');
  std::vsnprintf(text.data(), length + 1, format, again);
  va_end(again);
  std::fputs(text.c_str(), stdout);

  // Whole lines only
  partial += text;
  size_t start = 0, end;
  while ((end = partial.find('\n', start)) != std::string::npos) {
    std::string line = partial.substr(start, end - start);
    if (line.find("%Error") != std::string::npos) errors.push_back(line);
    start = end + 1;
  }
  partial.erase(0, start);
  return length;
}

namespace tb {

std::vector<std::string> take_design_errors() {
  std::vector<std::string> taken;
  taken.swap(errors);
  return taken;
}

}  // namespace tb
