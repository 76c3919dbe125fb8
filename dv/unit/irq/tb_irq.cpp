// tn_irq unit testbench: message hand-off around resets
#include "Vtn_irq.h"
#include "tb.h"

constexpr unsigned NUM_VEC = 129;
constexpr uint64_t MSG_BASE = 0xfee00000;
constexpr uint32_t TABLE = 0x2000, PBA = 0x3000;

static const Layout L_RB{{"write", 1}, {"addr", 16}, {"wdata", 32}, {"strb", 4}};
static const Layout L_RSP{{"rdata", 32}, {"err", 1}};
static const Layout L_HWR{{"addr", 64}, {"len", 4}};
static const Layout L_HWRB{{"data", 256}, {"strb", 32}, {"last", 1}};

uint64_t message_addr(unsigned v) { return MSG_BASE + 4 * v; }
uint32_t message_data(unsigned v, unsigned round) { return 0x10000u * round + 0x1000 + v; }

struct Message {
  unsigned vector;
  uint64_t cycle;
};

// The host and firmware on the register bus, tn_cq on irq, and tn_hif on
// hwr. The expected messages and PBA bits come from the MSI-X rules of the
// interface specification, kept per vector below.
struct Bench {
  Run& run;
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vtn_irq> dut;

  // Host write side
  int hwr_ready_percent = 100;
  bool hwr_hold = false;
  std::deque<Message> beats_due;
  std::vector<Message> sent;
  bool hwr_valid_before = false;
  uint64_t hwr_addr_before = 0;

  // Vector state as the host programmed it
  bool masked[NUM_VEC];
  uint32_t data[NUM_VEC] = {};
  unsigned round = 0;

  Bench(Run& r, int argc, char** argv) : run(r) {
    ctx = make_context(run, argc, argv);
    dut = std::make_unique<Vtn_irq>(ctx.get());
    reset();
  }

  void drive_idle() {
    dut->clr_i = 0;
    dut->flr_clr_i = 0;
    dut->stop_i = 0;
    dut->ret_i = 0;
    dut->msix_en_i = 1;
    dut->msix_fmask_i = 0;
    dut->coal_cfg_i = 0;
    dut->irq_valid_i = 0;
    dut->irq_i = 0;
    dut->hwr_ready_i = 0;
    dut->hwrb_ready_i = 1;
    dut->rb_valid_i = 0;
    dut->rb_req_i = 0;
  }

  void forget() {
    for (unsigned v = 0; v < NUM_VEC; v++) masked[v] = true;
    beats_due.clear();
    hwr_valid_before = false;
  }

  void reset() {
    drive_idle();
    pulse_reset(*dut);
    forget();
  }

  // ----------------------------------------------------------------
  // Clock
  // ----------------------------------------------------------------
  void step() {
    dut->hwr_ready_i = !hwr_hold && run.chance(hwr_ready_percent);
    dut->clk_i = 0;
    dut->eval();

    bool in_reset = !dut->rst_ni;
    bool hwr_fire = dut->hwr_valid_o && dut->hwr_ready_i;
    Bits hwr = from_port(dut->hwr_o, L_HWR.width);
    uint64_t addr = hwr.get(L_HWR, "addr");

    if (in_reset) CHECK(run, !dut->hwr_valid_o && !dut->hwrb_valid_o, "hwr or hwrb valid while rst_ni is low");
    if (dut->stop_i) CHECK(run, !hwr_fire, "message to %llx handed to tn_hif while stop_i is high",
                           (unsigned long long)addr);
    // A request may be withdrawn by a mask or a reset, but not changed
    if (hwr_valid_before && dut->hwr_valid_o)
      CHECK(run, addr == hwr_addr_before, "hwr_o changed from %llx to %llx before its handshake",
            (unsigned long long)hwr_addr_before, (unsigned long long)addr);
    hwr_valid_before = dut->hwr_valid_o && !hwr_fire && !dut->clr_i;
    hwr_addr_before = addr;

    if (hwr_fire) on_message(addr, hwr.get(L_HWR, "len"));
    if (dut->hwrb_valid_o && dut->hwrb_ready_i) on_beat(from_port(dut->hwrb_o, L_HWRB.width));

    dut->clk_i = 1;
    dut->eval();
    run.cycle++;
    if (dut->clr_i) beats_due.clear();
    run.check_watchdog();
  }

  void run_for(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  void on_message(uint64_t addr, unsigned len) {
    run.progress();
    unsigned v = unsigned((addr - MSG_BASE) / 4);
    if (addr < MSG_BASE || (addr & 3) || v >= NUM_VEC) {
      run.error("message to %llx, which no vector was given", (unsigned long long)addr);
      return;
    }
    CHECK(run, len == 0, "message of vector %u with len %u", v, len);
    CHECK(run, !masked[v], "message of masked vector %u", v);
    sent.push_back({v, run.cycle});
    beats_due.push_back({v, run.cycle});
  }

  void on_beat(const Bits& beat) {
    if (beats_due.empty()) {
      run.error("message beat with no request taken for it");
      return;
    }
    unsigned v = beats_due.front().vector;
    beats_due.pop_front();
    unsigned lane = unsigned((message_addr(v) >> 2) & 7);
    uint64_t strb = beat.get(L_HWRB, "strb");
    uint32_t word = uint32_t(beat.get(L_HWRB.at("data").first + 32 * lane, 32));
    CHECK(run, strb == (0xfull << (4 * lane)), "vector %u beat strobes %08llx, expected lane %u", v,
          (unsigned long long)strb, lane);
    CHECK(run, word == data[v], "vector %u message data %08x, expected %08x", v, word, data[v]);
    CHECK(run, beat.get(L_HWRB, "last") == 1, "vector %u beat without last", v);
  }

  unsigned count(unsigned v, uint64_t from = 0) const {
    unsigned n = 0;
    for (auto& m : sent)
      if (m.vector == v && m.cycle >= from) n++;
    return n;
  }

  // ----------------------------------------------------------------
  // Register bus and events
  // ----------------------------------------------------------------
  uint32_t access(bool write, uint32_t addr, uint32_t wdata) {
    Bits req(L_RB.width);
    req.set(L_RB, "write", write);
    req.set(L_RB, "addr", addr);
    req.set(L_RB, "wdata", wdata);
    req.set(L_RB, "strb", 0xf);
    to_port(dut->rb_req_i, req);
    dut->rb_valid_i = 1;
    for (;;) {
      dut->clk_i = 0;
      dut->eval();
      bool taken = dut->rb_ready_o;
      step();
      if (taken) break;
    }
    dut->rb_valid_i = 0;
    while (!dut->rb_rsp_valid_o) step();
    Bits rsp = from_port(dut->rb_rsp_o, L_RSP.width);
    CHECK(run, rsp.get(L_RSP, "err") == 0, "register access at %04x answered with err", addr);
    step();
    run.progress();
    return uint32_t(rsp.get(L_RSP, "rdata"));
  }

  void write(uint32_t addr, uint32_t value) { access(true, addr, value); }
  uint32_t read(uint32_t addr) { return access(false, addr, 0); }

  void vector_control(unsigned v, bool mask) {
    write(TABLE + 16 * v + 12, mask);
    masked[v] = mask;
  }

  void program(unsigned v) {
    data[v] = message_data(v, round);
    write(TABLE + 16 * v, uint32_t(message_addr(v)));
    write(TABLE + 16 * v + 4, uint32_t(message_addr(v) >> 32));
    write(TABLE + 16 * v + 8, data[v]);
  }

  bool pba(unsigned v) { return (read(PBA + 4 * (v / 32)) >> (v % 32)) & 1; }

  // A CQE event, held until taken
  void cqe(unsigned v) {
    dut->irq_valid_i = 1;
    dut->irq_i = v;
    for (;;) {
      dut->clk_i = 0;
      dut->eval();
      bool taken = dut->irq_ready_o;
      step();
      if (taken) break;
    }
    dut->irq_valid_i = 0;
    run.progress();
  }

  // A controller reset as tn_ctl gives it: stop_i from its first cycle, one
  // cycle of clr_i while stop_i is still high, and stop_i low after it
  void clear(bool flr) {
    dut->clr_i = 1;
    dut->flr_clr_i = flr;
    step();
    dut->clr_i = 0;
    dut->flr_clr_i = 0;
    dut->stop_i = 0;
    if (flr)
      for (unsigned v = 0; v < NUM_VEC; v++) masked[v] = true;
  }
};

// ------------------------------------------------------------------
// Tests
// ------------------------------------------------------------------
constexpr unsigned FIRST = 1, SECOND = 2;

// Releases of two pending vectors are queued behind a busy tn_hif when the
// function mask falls, and a reset begins d cycles later. Nothing is handed
// over from the reset's first cycle. A release that was not handed over
// gives its PBA bit back, so the controller reset keeps it and the vector
// sends one message after the clear.
void test_stop_release(Bench& b) {
  for (int d = 0; d <= 8; d++) {
    b.reset();
    b.sent.clear();
    b.round++;
    b.dut->msix_fmask_i = 1;
    for (unsigned v : {FIRST, SECOND}) {
      b.program(v);
      b.vector_control(v, false);
    }
    for (unsigned v : {FIRST, SECOND, FIRST, SECOND}) b.cqe(v);
    b.run_for(10);
    CHECK(b.run, b.sent.empty(), "d = %d: %zu messages with the function masked", d, b.sent.size());
    CHECK(b.run, b.pba(FIRST) && b.pba(SECOND), "d = %d: PBA bits not set under the function mask", d);

    // tn_hif is busy, then takes every request once the reset has begun
    b.hwr_hold = d % 2 == 0;
    b.hwr_ready_percent = 30;
    b.dut->msix_fmask_i = 0;
    b.run_for(d);
    b.dut->stop_i = 1;
    uint64_t stop_at = b.run.cycle;
    b.hwr_hold = false;
    b.hwr_ready_percent = 100;
    b.run_for(20);

    for (unsigned v : {FIRST, SECOND}) {
      unsigned before = b.count(v);
      bool bit = b.pba(v);
      CHECK(b.run, before <= 1, "d = %d: vector %u sent %u messages for one pending bit", d, v, before);
      CHECK(b.run, bit == (before == 0), "d = %d: vector %u PBA bit %u during the reset with %u messages sent", d, v,
            bit, before);
    }

    b.clear(false);
    b.run_for(30);
    for (unsigned v : {FIRST, SECOND}) {
      CHECK(b.run, b.count(v) == 1, "d = %d: vector %u sent %u messages in all for one pending bit", d, v,
            b.count(v));
      CHECK(b.run, !b.pba(v), "d = %d: vector %u PBA bit still set after its release", d, v);
    }
    if (d == 8)
      CHECK(b.run, b.count(FIRST, stop_at) + b.count(SECOND, stop_at) == 2,
            "both releases were queued when the reset began, and %u went out after the clear",
            b.count(FIRST, stop_at) + b.count(SECOND, stop_at));
  }
}

// CQE messages queued when a reset begins are dropped and leave no PBA bit.
// One of a vector that was masked while it waited is held in its PBA bit as
// usual. A CQE event during the reset is taken and dropped.
void test_stop_cqe(Bench& b) {
  const unsigned MASKED = 3;
  for (int d = 0; d <= 4; d++) {
    b.reset();
    b.sent.clear();
    b.round++;
    for (unsigned v : {FIRST, SECOND, MASKED}) {
      b.program(v);
      b.vector_control(v, false);
    }
    b.hwr_hold = true;
    for (unsigned v : {FIRST, SECOND, MASKED, FIRST}) b.cqe(v);
    b.vector_control(MASKED, true);
    b.run_for(d);
    b.dut->stop_i = 1;
    b.hwr_hold = false;
    b.cqe(SECOND);
    b.run_for(20);
    CHECK(b.run, b.sent.empty(), "d = %d: %zu messages handed over", d, b.sent.size());
    CHECK(b.run, !b.pba(FIRST) && !b.pba(SECOND), "d = %d: a CQE message dropped by the reset set its PBA bit", d);
    CHECK(b.run, b.pba(MASKED), "d = %d: the message of masked vector %u left no PBA bit", d, MASKED);

    b.clear(false);
    b.run_for(30);
    CHECK(b.run, b.sent.empty(), "d = %d: %zu messages after the clear", d, b.sent.size());
    b.vector_control(MASKED, false);
    b.run_for(10);
    CHECK(b.run, b.count(MASKED) == 1, "d = %d: vector %u sent %u messages on its unmask after the reset", d, MASKED,
          b.count(MASKED));

    // The unit runs on as before
    b.cqe(FIRST);
    b.run_for(10);
    CHECK(b.run, b.count(FIRST) == 1, "d = %d: vector %u sent %u messages for a CQE after the reset", d, FIRST,
          b.count(FIRST));
  }
}

// An FLR clear drops the PBA bit that a dropped release gave back
void test_stop_flr(Bench& b) {
  b.round++;
  b.dut->msix_fmask_i = 1;
  b.program(FIRST);
  b.vector_control(FIRST, false);
  b.cqe(FIRST);
  b.run_for(5);
  b.hwr_hold = true;
  b.dut->msix_fmask_i = 0;
  b.run_for(6);
  b.dut->stop_i = 1;
  b.hwr_hold = false;
  b.run_for(20);
  CHECK(b.run, b.sent.empty(), "%zu messages handed over during the FLR", b.sent.size());
  CHECK(b.run, b.pba(FIRST), "the release dropped by the FLR left no PBA bit before the clear");
  b.clear(true);
  b.run_for(20);
  CHECK(b.run, !b.pba(FIRST), "PBA bit set after the FLR clear");
  CHECK(b.run, b.read(TABLE + 16 * FIRST + 12) == 1, "vector %u unmasked after the FLR clear", FIRST);
  b.program(FIRST);
  b.vector_control(FIRST, false);
  b.run_for(20);
  CHECK(b.run, b.sent.empty(), "%zu messages after the FLR", b.sent.size());
}

// rst_ni with messages queued: nothing valid in reset, every vector masked
// and the PBA clear after it, and an event in the first cycle after it is
// held for its masked vector
void test_hard_reset(Bench& b) {
  b.round++;
  for (unsigned v : {FIRST, SECOND}) {
    b.program(v);
    b.vector_control(v, false);
  }
  b.hwr_hold = true;
  for (unsigned v : {FIRST, SECOND, FIRST, SECOND}) b.cqe(v);
  b.dut->rst_ni = 0;
  b.dut->eval();
  b.hwr_hold = false;
  b.run_for(4);
  b.dut->rst_ni = 1;
  b.forget();
  b.cqe(FIRST);
  b.run_for(20);
  CHECK(b.run, b.sent.empty(), "%zu messages after rst_ni", b.sent.size());
  CHECK(b.run, b.pba(FIRST), "the event after rst_ni left no PBA bit for masked vector %u", FIRST);
  CHECK(b.run, !b.pba(SECOND), "PBA bit %u set after rst_ni", SECOND);
  b.program(FIRST);
  b.vector_control(FIRST, false);
  b.run_for(20);
  CHECK(b.run, b.count(FIRST) == 1, "vector %u sent %u messages on its unmask", FIRST, b.count(FIRST));
}

int main(int argc, char** argv) {
  Run run;
  run.test = "stop_release";
  parse_args(run, argc, argv);
  run.watchdog = 2000;
  Bench b(run, argc, argv);
  const std::string& t = run.test;
  if (t == "stop_release") {
    test_stop_release(b);
  } else if (t == "stop_cqe") {
    test_stop_cqe(b);
  } else if (t == "stop_flr") {
    test_stop_flr(b);
  } else if (t == "hard_reset") {
    test_hard_reset(b);
  } else {
    run.error("unknown test %s", t.c_str());
  }
  run.finish();
}
