// Shared pieces of the unit testbenches
#pragma once

#include <verilated.h>

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <initializer_list>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

// Packed struct layout, fields listed MSB first as in tn_pkg
struct Layout {
  struct Field {
    std::string name;
    int width;
  };
  std::map<std::string, std::pair<int, int>> pos;
  int width = 0;

  Layout(std::initializer_list<Field> fields) {
    for (const auto& f : fields) width += f.width;
    int lsb = width;
    for (const auto& f : fields) {
      lsb -= f.width;
      pos[f.name] = {lsb, f.width};
    }
  }

  std::pair<int, int> at(const std::string& name) const {
    auto it = pos.find(name);
    if (it == pos.end()) {
      std::fprintf(stderr, "tb: no field %s\n", name.c_str());
      std::abort();
    }
    return it->second;
  }
};

// Bit vector that converts to and from Verilator port types
struct Bits {
  std::vector<uint32_t> word;
  int width;

  explicit Bits(int w) : word((w + 31) / 32, 0), width(w) {}

  void set(int lsb, int n, uint64_t value) {
    for (int i = 0; i < n; i++) {
      int b = lsb + i;
      uint32_t mask = 1u << (b % 32);
      if (i < 64 && ((value >> i) & 1)) {
        word[b / 32] |= mask;
      } else {
        word[b / 32] &= ~mask;
      }
    }
  }

  uint64_t get(int lsb, int n) const {
    uint64_t value = 0;
    for (int i = 0; i < n && i < 64; i++) {
      int b = lsb + i;
      if ((word[b / 32] >> (b % 32)) & 1) value |= uint64_t(1) << i;
    }
    return value;
  }

  bool bit(int b) const { return (word[b / 32] >> (b % 32)) & 1; }

  void set(const Layout& l, const std::string& name, uint64_t value) {
    auto p = l.at(name);
    set(p.first, p.second, value);
  }
  uint64_t get(const Layout& l, const std::string& name) const {
    auto p = l.at(name);
    return get(p.first, p.second);
  }
};

template <typename T>
inline void to_port(T& port, const Bits& b) {
  uint64_t v = b.word[0];
  if (b.word.size() > 1) v |= uint64_t(b.word[1]) << 32;
  port = static_cast<T>(v);
}

template <std::size_t N>
inline void to_port(VlWide<N>& port, const Bits& b) {
  for (std::size_t i = 0; i < N; i++) port[i] = i < b.word.size() ? b.word[i] : 0;
}

template <typename T>
inline Bits from_port(const T& port, int width) {
  Bits b(width);
  uint64_t v = static_cast<uint64_t>(port);
  b.word[0] = static_cast<uint32_t>(v);
  if (b.word.size() > 1) b.word[1] = static_cast<uint32_t>(v >> 32);
  return b;
}

template <std::size_t N>
inline Bits from_port(const VlWide<N>& port, int width) {
  Bits b(width);
  for (std::size_t i = 0; i < b.word.size() && i < N; i++) b.word[i] = port[i];
  return b;
}

// Status in the CQE DW3[31:17] layout
struct Status {
  unsigned dnr = 0, more = 0, crd = 0, sct = 0, sc = 0;
  static Status from(uint64_t v) {
    Status s;
    s.sc = v & 0xff;
    s.sct = (v >> 8) & 7;
    s.crd = (v >> 11) & 3;
    s.more = (v >> 13) & 1;
    s.dnr = (v >> 14) & 1;
    return s;
  }
  uint64_t raw() const { return (dnr << 14) | (more << 13) | (crd << 11) | (sct << 8) | sc; }
  bool same_code(const Status& o) const { return sct == o.sct && sc == o.sc; }
  bool ok() const { return sct == 0 && sc == 0; }
};

constexpr int SCT_GENERIC = 0;
constexpr int SCT_CMD_SPEC = 1;
constexpr int SC_SUCCESS = 0x00;
constexpr int SC_DATA_XFER_ERROR = 0x04;
constexpr int SC_PRP_OFFSET_INVALID = 0x13;
constexpr int SC_CQ_INVALID = 0x00;
constexpr int SC_INVALID_QID = 0x01;

inline Status mk_status(unsigned sct, unsigned sc) {
  Status s;
  s.sct = sct;
  s.sc = sc;
  return s;
}

// Test bookkeeping
struct Run {
  std::string test;
  uint64_t seed = 1;
  uint64_t cycle = 0;
  uint64_t last_progress = 0;
  uint64_t watchdog = 20000;
  int errors = 0;
  int max_errors = 10;
  std::mt19937_64 rng;

  uint64_t rand() { return rng(); }
  uint64_t range(uint64_t lo, uint64_t hi) { return lo + rng() % (hi - lo + 1); }
  bool chance(int percent) { return int(rng() % 100) < percent; }

  void progress() { last_progress = cycle; }

  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    va_list ap;
    va_start(ap, fmt);
    std::printf("ERROR [%s cycle %llu] ", test.c_str(), (unsigned long long)cycle);
    std::vprintf(fmt, ap);
    std::printf("\n");
    va_end(ap);
    errors++;
    if (errors >= max_errors) finish();
  }

  void note(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    va_list ap;
    va_start(ap, fmt);
    std::printf("[%s cycle %llu] ", test.c_str(), (unsigned long long)cycle);
    std::vprintf(fmt, ap);
    std::printf("\n");
    va_end(ap);
  }

  [[noreturn]] void finish() {
    if (errors == 0) {
      std::printf("PASS %s seed %llu cycles %llu\n", test.c_str(), (unsigned long long)seed,
                  (unsigned long long)cycle);
      std::fflush(stdout);
      std::exit(0);
    }
    std::printf("FAIL %s seed %llu errors %d\n", test.c_str(), (unsigned long long)seed, errors);
    std::fflush(stdout);
    std::exit(1);
  }

  // The cycle watchdog is what the mutant flow counts as a kill for a hang
  void check_watchdog() {
    if (cycle - last_progress > watchdog) {
      error("watchdog: no progress for %llu cycles", (unsigned long long)watchdog);
      finish();
    }
  }
};

#define CHECK(run, cond, ...)            \
  do {                                   \
    if (!(cond)) (run).error(__VA_ARGS__); \
  } while (0)

// Command line: +test=NAME +seed=N
inline void parse_args(Run& run, int argc, char** argv) {
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("+test=", 0) == 0) run.test = a.substr(6);
    if (a.rfind("+seed=", 0) == 0) run.seed = std::strtoull(a.c_str() + 6, nullptr, 0);
  }
  run.rng.seed(run.seed * 0x9e3779b97f4a7c15ull + 1);
}

// Give rst_ni a falling edge, so the asynchronous reset acts before the first clock
template <typename Dut>
inline void pulse_reset(Dut& dut, int cycles = 4) {
  dut.clk_i = 0;
  dut.rst_ni = 1;
  dut.eval();
  dut.rst_ni = 0;
  dut.eval();
  for (int i = 0; i < cycles; i++) {
    dut.clk_i = 1;
    dut.eval();
    dut.clk_i = 0;
    dut.eval();
  }
  dut.rst_ni = 1;
  dut.eval();
}

// Random initial state for every flop and RAM that reset leaves alone
inline std::unique_ptr<VerilatedContext> make_context(Run& run, int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->randReset(2);
  ctx->randSeed(int(run.seed % 1000000007u) + 1);
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(true);
  return ctx;
}
