// tn_ram_fifo unit testbench, one configuration per build
#include <algorithm>

#include "Vtn_ram_fifo.h"
#include "tb.h"

#if !defined(TB_WIDTH) || !defined(TB_DEPTH) || !defined(TB_BYPASS)
#error "TB_WIDTH, TB_DEPTH and TB_BYPASS come from the unit Makefile"
#endif

static_assert(TB_WIDTH <= 32, "the bench drives the data port as one word");

constexpr unsigned DEPTH = TB_DEPTH;
constexpr bool BYPASS = TB_BYPASS;
constexpr uint32_t DATA_MASK = TB_WIDTH == 32 ? 0xffffffffu : (1u << TB_WIDTH) - 1;

// Output FIFO behind the RAM, which adds to the capacity
constexpr unsigned OUT_DEPTH = 2;

// A word written to an empty FIFO is presented this many cycles after its handshake. A word that
// goes through the RAM is presented as soon as it has been through it and the word before it has
// gone, which is exact without the bypass and the latest time with it.
constexpr uint64_t LATENCY = BYPASS ? 1 : 3;
constexpr uint64_t RAM_LATENCY = 3;

struct Word {
  uint32_t data = 0;
  uint64_t pushed = 0;
};

struct Bench {
  Run& run;
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vtn_ram_fifo> dut;

  std::deque<Word> queue;  // reference: words taken and not yet popped
  uint64_t front_since = 0;  // cycle after the pop of the word before the front, or after a reset or clear
  uint64_t pushed = 0, popped = 0;
  uint32_t next_data = 1;

  // Traffic
  unsigned to_send = 0;  // words still to write
  int push_percent = 100, pop_percent = 100;
  bool stall = false;  // output held not ready
  bool clear_now = false;

  // Output handshake rule
  bool out_held = false;
  uint32_t out_before = 0;

  // Results
  uint64_t first_push = 0, first_pop = 0, last_pop = 0;
  bool full_seen = false;

  // With gate set the FIFO is clocked only after a cycle with in_valid_i, out_valid_o or busy_o high
  bool gate = false;
  uint64_t gated_cycles = 0;

  Bench(Run& r, int argc, char** argv) : run(r) {
    ctx = make_context(run, argc, argv);
    dut = std::make_unique<Vtn_ram_fifo>(ctx.get());
    reset();
  }

  void reset() {
    dut->clr_i = 0;
    dut->ret_i = 0;
    dut->in_valid_i = 0;
    dut->in_data_i = 0;
    dut->out_ready_i = 0;
    pulse_reset(*dut);
    queue.clear();
    front_since = run.cycle;
    out_held = false;
  }

  // ----------------------------------------------------------------
  // Clock
  // ----------------------------------------------------------------
  void step() {
    dut->clr_i = clear_now;
    dut->out_ready_i = !stall && run.chance(pop_percent);
    dut->in_valid_i = 0;
    dut->clk_i = 0;
    dut->eval();

    // A writer raises its valid only with the ready up, as both users do
    bool in_ready = dut->in_ready_o;
    bool push = !clear_now && to_send > 0 && in_ready && run.chance(push_percent);
    uint32_t data = next_data & DATA_MASK;
    dut->in_valid_i = push;
    dut->in_data_i = data;
    dut->eval();

    bool out_valid = dut->out_valid_o;
    uint32_t out_data = dut->out_data_o;
    bool pop = out_valid && dut->out_ready_i && !clear_now;
    check_state(in_ready, out_valid, out_data);

    bool wake = push || out_valid || dut->busy_o || clear_now;
    if (gate && !wake) {
      gated_cycles++;
    } else {
      dut->clk_i = 1;
      dut->eval();
    }

    out_held = out_valid && !dut->out_ready_i && !clear_now;
    out_before = out_data;
    if (pop) on_pop(out_data);
    if (push) {
      if (pushed == 0) first_push = run.cycle;
      queue.push_back({data, run.cycle});
      pushed++;
      next_data++;
      to_send--;
      run.progress();
    }
    if (clear_now) {
      queue.clear();
      front_since = run.cycle + 1;
      clear_now = false;
    }
    run.cycle++;

    if (ctx->gotFinish()) {
      run.error("simulation stopped (assertion)");
      run.finish();
    }
    run.check_watchdog();
  }

  void check_state(bool in_ready, bool out_valid, uint32_t out_data) {
    uint64_t now = run.cycle;
    size_t held = queue.size();
    if (!in_ready) full_seen = true;

    CHECK(run, dut->count_o == held, "count_o %u with %zu words held", unsigned(dut->count_o), held);
    CHECK(run, bool(dut->empty_o) == (held == 0), "empty_o %d with %zu words held", dut->empty_o, held);
    CHECK(run, in_ready || held >= DEPTH, "in_ready_o low with %zu words held, below the depth of %u", held,
          DEPTH);
    CHECK(run, held <= DEPTH + OUT_DEPTH, "%zu words held, beyond %u", held, DEPTH + OUT_DEPTH);
    CHECK(run, held == 0 || out_valid || dut->busy_o, "words held with out_valid_o and busy_o low");

    if (out_held) {
      CHECK(run, out_valid && out_data == out_before, "output changed before its handshake: %08x then %d/%08x",
            out_before, out_valid, out_data);
    }

    if (queue.empty()) {
      CHECK(run, !out_valid, "out_valid_o with nothing written");
      return;
    }
    const Word& front = queue.front();
    if (out_valid) {
      CHECK(run, out_data == front.data, "output %08x, expected %08x", out_data, front.data);
    }

    // Output timing of the front word
    uint64_t earliest = std::max(front.pushed + LATENCY, front_since);
    uint64_t due = std::max(front.pushed + RAM_LATENCY, front_since);
    CHECK(run, !out_valid || now >= earliest, "word %08x written in cycle %llu presented in cycle %llu, before %llu",
          front.data, (unsigned long long)front.pushed, (unsigned long long)now, (unsigned long long)earliest);
    CHECK(run, out_valid || now < due, "word %08x written in cycle %llu not presented by cycle %llu", front.data,
          (unsigned long long)front.pushed, (unsigned long long)now);
  }

  void on_pop(uint32_t data) {
    if (queue.empty()) {
      run.error("word %08x popped with nothing written", data);
      return;
    }
    if (popped == 0) first_pop = run.cycle;
    last_pop = run.cycle;
    queue.pop_front();
    front_since = run.cycle + 1;
    popped++;
    run.progress();
  }

  void send(unsigned words) { to_send += words; }

  void run_for(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  void drain() {
    stall = false;
    pop_percent = 100;
    while (to_send > 0 || !queue.empty()) step();
    run_for(4);
  }
};

// ------------------------------------------------------------------
// Tests
// ------------------------------------------------------------------

// Single words into an empty FIFO with the output always ready, at every gap
void test_basic(Bench& b) {
  for (int gap = 0; gap < 8; gap++) {
    for (int i = 0; i < 5; i++) {
      b.send(1);
      b.drain();
      b.run_for(gap);
    }
  }
  CHECK(b.run, b.popped == 40, "%llu words read, expected 40", (unsigned long long)b.popped);
}

// Fill with the output stalled until in_ready_o falls, hold, then drain
void test_fill_drain(Bench& b) {
  for (int round = 0; round < 4; round++) {
    b.stall = true;
    b.full_seen = false;
    b.send(4 * DEPTH);
    while (b.dut->in_ready_o) b.step();
    size_t held = b.queue.size();
    CHECK(b.run, held == DEPTH + OUT_DEPTH, "full at %zu words, expected %u", held, DEPTH + OUT_DEPTH);
    b.run_for(20);
    CHECK(b.run, b.queue.size() == held, "%zu words held after a stall, %zu when it became full", b.queue.size(),
          held);

    // A few at a time, so the FIFO fills again behind each pop
    for (int i = 0; i < 5; i++) {
      b.stall = false;
      b.step();
      b.stall = true;
      b.run_for(int(b.run.range(0, 4)));
    }
    b.to_send = 0;
    b.drain();
  }
  CHECK(b.run, b.dut->empty_o && b.popped == b.pushed, "%llu written and %llu read",
        (unsigned long long)b.pushed, (unsigned long long)b.popped);
}

// A write and a read in every cycle: after the first word, one word leaves per cycle
void test_back_to_back(Bench& b) {
  const unsigned words = 2000;
  b.send(words);
  b.drain();
  CHECK(b.run, b.popped == words, "%llu words read", (unsigned long long)b.popped);
  CHECK(b.run, b.last_pop - b.first_pop + 1 == words, "%u words took %llu cycles from the first read",
        words, (unsigned long long)(b.last_pop - b.first_pop + 1));
  CHECK(b.run, b.first_pop == b.first_push + LATENCY, "first word written in cycle %llu and read in cycle %llu",
        (unsigned long long)b.first_push, (unsigned long long)b.first_pop);
}

// A stream of one word a cycle whose output stalls for one cycle. With the bypass, the words behind
// the stall go through the RAM, and the output idles for one more cycle on the way.
void test_one_stall(Bench& b) {
  const unsigned words = 100;
  b.send(words);
  while (b.popped < words / 2) b.step();
  b.stall = true;
  b.step();
  b.stall = false;
  b.drain();
  uint64_t cycles = b.last_pop - b.first_pop + 1;
  uint64_t expected = words + (BYPASS ? 2 : 1);
  CHECK(b.run, cycles == expected, "%u words took %llu cycles from the first read, expected %llu", words,
        (unsigned long long)cycles, (unsigned long long)expected);
}

// Long and short output stalls with writes at random rates
void test_stalls(Bench& b) {
  b.send(6000);
  while (b.to_send > 0) {
    b.push_percent = int(b.run.range(30, 100));
    b.stall = b.run.chance(50);
    int length = b.run.chance(20) ? int(b.run.range(10, 60)) : int(b.run.range(1, 5));
    b.run_for(length);
  }
  b.drain();
  CHECK(b.run, b.full_seen, "the FIFO never became full");
}

// clr_i or rst_ni in the middle of traffic, then a write in the first cycle after it
void test_restart(Bench& b, bool hard) {
  const char* what = hard ? "rst_ni" : "clr_i";
  b.push_percent = 70;
  b.pop_percent = 40;
  for (int round = 0; round < 20; round++) {
    b.send(unsigned(b.run.range(1, 3 * DEPTH)));
    b.run_for(int(b.run.range(1, 4 * DEPTH)));
    b.to_send = 0;
    if (hard) {
      b.reset();
    } else {
      b.clear_now = true;
      b.step();
    }
    CHECK(b.run, b.dut->empty_o && b.dut->count_o == 0 && !b.dut->out_valid_o, "not empty after %s", what);

    uint64_t before = b.pushed;
    b.push_percent = 100;
    b.to_send = 1;
    b.step();
    CHECK(b.run, b.pushed == before + 1, "no write in the first cycle after %s", what);
    b.push_percent = 70;
  }
  b.drain();
}

// Random rates and stalls, optionally with the clock gated
void test_random(Bench& b, bool gate) {
  b.gate = gate;
  for (int phase = 0; phase < 40; phase++) {
    b.send(unsigned(b.run.range(1, 200)));
    b.push_percent = int(b.run.range(5, 100));
    b.pop_percent = int(b.run.range(5, 100));
    int cycles = int(b.run.range(50, 400));
    for (int i = 0; i < cycles; i++) {
      if (b.run.chance(2)) b.stall = !b.stall;
      b.step();
    }
    b.stall = false;
    if (b.run.chance(30)) b.drain();
    if (gate && b.run.chance(30)) b.run_for(int(b.run.range(1, 30)));
  }
  b.drain();
  CHECK(b.run, b.full_seen, "the FIFO never became full");
  if (gate) CHECK(b.run, b.gated_cycles > 0, "the clock was never gated");
}

int main(int argc, char** argv) {
  Run run;
  run.test = "random";
  parse_args(run, argc, argv);
  run.watchdog = 2000;
  Bench b(run, argc, argv);
  const std::string& t = run.test;
  if (t == "basic") {
    test_basic(b);
  } else if (t == "fill_drain") {
    test_fill_drain(b);
  } else if (t == "back_to_back") {
    test_back_to_back(b);
  } else if (t == "one_stall") {
    test_one_stall(b);
  } else if (t == "stalls") {
    test_stalls(b);
  } else if (t == "clear") {
    test_restart(b, false);
  } else if (t == "hard_reset") {
    test_restart(b, true);
  } else if (t == "random") {
    test_random(b, false);
  } else if (t == "random_gated") {
    test_random(b, true);
  } else {
    run.error("unknown test %s", t.c_str());
  }
  run.finish();
}
