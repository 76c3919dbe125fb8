// tn_arb unit testbench
#include "Vtn_arb.h"
#include "tb.h"

constexpr unsigned NUM_Q = 129;
constexpr unsigned FETCH_ENTRIES = 16;
constexpr unsigned ADMIN_TAGS = 16;
constexpr unsigned IO_TAGS = 1008;
constexpr unsigned MAX_FETCH = 8;
constexpr unsigned SQ_ENTRIES = 32;

static const Layout L_CFG{{"wrr", 1}, {"hpw", 8}, {"mpw", 8}, {"lpw", 8}, {"ab", 3}};
static const Layout L_GRANT{{"qid", 8}, {"count", 4}};

enum Prio : unsigned { PRIO_URGENT = 0, PRIO_HIGH = 1, PRIO_MEDIUM = 2, PRIO_LOW = 3 };

// Classes as the checks see them. In round robin every SQ is in CLASS_ALL.
enum Class : unsigned { CLASS_ADMIN = 0, CLASS_URGENT, CLASS_HIGH, CLASS_MEDIUM, CLASS_LOW, CLASSES };
constexpr unsigned CLASS_ALL = CLASS_URGENT;

struct Config {
  bool wrr = false;
  unsigned burst_log2 = 0;
  unsigned weight[3] = {1, 1, 1};  // high, medium, low, in commands (one more than the field)

  unsigned burst() const { return burst_log2 >= 3 ? MAX_FETCH : 1u << burst_log2; }
};

struct Sq {
  bool exists = false;
  bool keep_full = false;
  bool granted = false;
  unsigned prio = PRIO_LOW;
  unsigned entries = 0;
};

// A rule broken over and over is reported for its first few cases and counted after that
#define EXPECT(bench, rule, cond, ...)                                   \
  do {                                                                   \
    if (!(cond) && (bench).report(rule)) (bench).run.error(__VA_ARGS__); \
  } while (0)

struct Bench {
  Run& run;
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vtn_arb> dut;

  Config cfg;
  Config cfg_prev;  // the settings of the pick, a cycle before the grant shows
  Sq sq[NUM_Q];
  bool fetch_en = true;
  int ready_percent = 100;

  // tn_sqf: fetch table, tag pools and the reserve waiting to go out
  unsigned avail[2] = {ADMIN_TAGS, IO_TAGS};
  unsigned fetches = 0;
  bool rsv_waiting = false;
  unsigned rsv_qid = 0, rsv_max = 0, rsv_asked = 0;
  // Entries granted and not fetched, returned the cycle after the reply
  bool refund_valid = false;
  unsigned refund_qid = 0, refund_count = 0;
  bool rsv_taken_last = false;
  unsigned host_lat_min = 20, host_lat_max = 60;
  unsigned backend_lat_min = 10, backend_lat_max = 40;
  std::multimap<uint64_t, std::function<void()>> events;

  // What the last cycle showed, for the checks of a newly presented grant
  std::vector<bool> pending_prev, pending_prev2;
  std::vector<bool> waiting_prev, waiting_prev2;
  bool valid_prev = false, taken_prev = false, taken_prev2 = false;
  unsigned taken_qid_prev = 0, taken_qid_prev2 = 0;

  // Round robin pointer of each class: the SQ of its last grant taken
  bool ptr_known[CLASSES] = {};
  unsigned ptr[CLASSES] = {};

  // Results
  uint64_t entries_of[CLASSES] = {};
  std::vector<uint64_t> turns_of = std::vector<uint64_t>(NUM_Q);
  std::vector<uint64_t> taken_of = std::vector<uint64_t>(NUM_Q);
  uint64_t fetched = 0;
  uint64_t grants = 0;

  std::map<std::string, uint64_t> broken;

  bool report(const std::string& rule) {
    if (++broken[rule] <= 3) return true;
    run.errors++;
    return false;
  }

  void summary() {
    for (const auto& [rule, times] : broken) {
      run.note("rule %s broken %llu times", rule.c_str(), (unsigned long long)times);
    }
  }

  Bench(Run& r, int argc, char** argv) : run(r) {
    ctx = make_context(run, argc, argv);
    dut = std::make_unique<Vtn_arb>(ctx.get());
    pending_prev.assign(NUM_Q, false);
    pending_prev2.assign(NUM_Q, false);
    waiting_prev.assign(NUM_Q, false);
    waiting_prev2.assign(NUM_Q, false);
    reset();
  }

  unsigned class_of(unsigned q) const {
    if (!cfg.wrr) return CLASS_ALL;
    if (q == 0) return CLASS_ADMIN;
    return CLASS_URGENT + sq[q].prio;
  }

  static unsigned pool_of(unsigned q) { return q == 0 ? 0 : 1; }

  bool pending(unsigned q) const {
    const Sq& s = sq[q];
    return s.exists && s.entries && !s.granted && avail[pool_of(q)] && fetch_en;
  }

  // Holds entries and waits for its reserve reply, under the same gates. The admin SQ
  // ignores its empty pool here, because only its own grant can have emptied it.
  bool waiting(unsigned q) const {
    const Sq& s = sq[q];
    return s.exists && s.entries && s.granted && (avail[pool_of(q)] || q == 0) && fetch_en;
  }

  void configure(const Config& c) {
    cfg = c;
    Bits b(L_CFG.width);
    b.set(L_CFG, "wrr", c.wrr);
    b.set(L_CFG, "hpw", c.weight[0] - 1);
    b.set(L_CFG, "mpw", c.weight[1] - 1);
    b.set(L_CFG, "lpw", c.weight[2] - 1);
    b.set(L_CFG, "ab", c.burst_log2);
    to_port(dut->arb_cfg_i, b);
    Bits p(2 * NUM_Q);
    for (unsigned q = 0; q < NUM_Q; q++) p.set(2 * q, 2, sq[q].prio);
    to_port(dut->sq_prio_i, p);
  }

  void forget() {
    for (auto& k : ptr_known) k = false;
    valid_prev = taken_prev = taken_prev2 = false;
    pending_prev.assign(NUM_Q, false);
    pending_prev2.assign(NUM_Q, false);
    waiting_prev.assign(NUM_Q, false);
    waiting_prev2.assign(NUM_Q, false);
  }

  void reset() {
    dut->clr_i = 0;
    dut->grant_ready_i = 0;
    dut->refund_valid_i = 0;
    dut->refund_i = 0;
    to_port(dut->sq_pending_i, Bits(NUM_Q));
    to_port(dut->sq_waiting_i, Bits(NUM_Q));
    configure(cfg);
    pulse_reset(*dut);
    forget();
  }

  // Queues of a test: every SQ after 0 in the class the function gives
  template <typename F>
  void make_queues(unsigned count, bool full, F prio) {
    for (unsigned q = 1; q <= count; q++) {
      sq[q].exists = true;
      sq[q].keep_full = full;
      sq[q].prio = prio(q);
      sq[q].entries = full ? SQ_ENTRIES : 0;
    }
    configure(cfg);
  }

  // ----------------------------------------------------------------
  // Checks of a grant
  // ----------------------------------------------------------------
  // The first SQ of the class after its pointer among the candidates
  int expected_pick(unsigned cls, const std::vector<bool>& cand) const {
    for (unsigned i = 1; i <= NUM_Q; i++) {
      unsigned q = (ptr[cls] + i) % NUM_Q;
      if (cand[q] && class_of(q) == cls) return int(q);
    }
    return -1;
  }

  void check_new_grant(unsigned qid, unsigned count) {
    unsigned cls = class_of(qid);
    EXPECT(*this, "count", count >= 1 && count <= cfg_prev.burst(), "grant of SQ %u with count %u, burst %u", qid,
           count, cfg_prev.burst());
    if (cfg.wrr && cls >= CLASS_HIGH) {
      unsigned weight = cfg_prev.weight[cls - CLASS_HIGH];
      EXPECT(*this, "weight", count <= weight, "grant of SQ %u with count %u, more than its class weight %u", qid, count,
            weight);
    }

    // The pick was made in the last cycle from that cycle's pending SQs, less the one taken
    std::vector<bool> cand = pending_prev;
    if (taken_prev) cand[taken_qid_prev] = false;
    EXPECT(*this, "candidate", cand[qid], "grant of SQ %u that was not a candidate in the cycle before", qid);
    if (ptr_known[cls]) {
      int want = expected_pick(cls, cand);
      EXPECT(*this, "order", want == int(qid), "class %u after SQ %u picked SQ %u, round robin gives SQ %d", cls, ptr[cls], qid,
            want);
    }

    // The class was chosen a cycle earlier, and the admin SQ and the urgent class go first.
    // An SQ that holds entries counts while it waits for its reserve reply, and so
    // does the one taken in that cycle.
    if (cfg.wrr && cls != CLASS_ADMIN) {
      bool admin = pending_prev2[0] || waiting_prev2[0], urgent = false;
      for (unsigned q = 1; q < NUM_Q; q++) {
        urgent |= (pending_prev2[q] || waiting_prev2[q]) && class_of(q) == CLASS_URGENT;
      }
      EXPECT(*this, "admin_first", !admin, "grant of SQ %u (class %u) while the admin SQ waited", qid, cls);
      EXPECT(*this, "urgent_first", cls == CLASS_URGENT || !urgent, "grant of SQ %u (class %u) while an urgent SQ waited", qid, cls);
    }
  }

  // ----------------------------------------------------------------
  // Clock
  // ----------------------------------------------------------------
  void take_grant(unsigned qid, unsigned count) {
    EXPECT(*this, "taken_pending", pending(qid), "grant of SQ %u taken while it is not pending", qid);
    unsigned cls = class_of(qid);
    ptr_known[cls] = true;
    ptr[cls] = qid;
    grants++;
    taken_of[qid]++;
    run.progress();
    if (!fetch_en) return;

    sq[qid].granted = true;
    unsigned pool = pool_of(qid);
    unsigned max = std::min(count, avail[pool]);
    avail[pool] -= max;
    fetches++;
    rsv_waiting = true;
    rsv_qid = qid;
    rsv_max = max;
    rsv_asked = count;
  }

  // tn_qtab takes a reserve every other cycle and answers it 3 cycles later
  void reserve() {
    if (!rsv_waiting || rsv_taken_last) {
      rsv_taken_last = false;
      return;
    }
    rsv_waiting = false;
    rsv_taken_last = true;
    unsigned qid = rsv_qid, max = rsv_max, asked = rsv_asked;
    events.emplace(run.cycle + 3, [this, qid, max, asked] { reply(qid, max, asked); });
  }

  void reply(unsigned qid, unsigned max, unsigned asked) {
    Sq& s = sq[qid];
    unsigned count = std::min(max, s.entries);
    if (count < asked) {
      events.emplace(run.cycle + 1, [this, qid, asked, count] {
        refund_valid = true;
        refund_qid = qid;
        refund_count = asked - count;
      });
    }
    s.granted = false;
    s.entries -= count;
    unsigned pool = pool_of(qid);
    avail[pool] += max - count;
    if (count == 0) {
      fetches--;
      return;
    }
    entries_of[class_of(qid)] += count;
    fetched += count;
    turns_of[qid]++;
    uint64_t arrive = run.cycle + run.range(host_lat_min, host_lat_max);
    events.emplace(arrive, [this] { fetches--; });
    for (unsigned i = 0; i < count; i++) {
      events.emplace(arrive + run.range(backend_lat_min, backend_lat_max), [this, pool] { avail[pool]++; });
    }
  }

  void step() {
    Bits p(NUM_Q), w(NUM_Q);
    std::vector<bool> now(NUM_Q), now_waiting(NUM_Q);
    for (unsigned q = 0; q < NUM_Q; q++) {
      now[q] = pending(q);
      now_waiting[q] = waiting(q);
      p.set(q, 1, now[q]);
      w.set(q, 1, now_waiting[q]);
    }
    to_port(dut->sq_pending_i, p);
    to_port(dut->sq_waiting_i, w);
    dut->refund_valid_i = refund_valid;
    Bits r(L_GRANT.width);
    r.set(L_GRANT, "qid", refund_qid);
    r.set(L_GRANT, "count", refund_count);
    to_port(dut->refund_i, r);
    refund_valid = false;
    bool ready = !fetch_en || (fetches < FETCH_ENTRIES && !rsv_waiting);
    dut->grant_ready_i = ready && run.chance(ready_percent);
    dut->eval();

    bool valid = dut->grant_valid_o;
    Bits g = from_port(dut->grant_o, L_GRANT.width);
    unsigned qid = unsigned(g.get(L_GRANT, "qid")), count = unsigned(g.get(L_GRANT, "count"));
    EXPECT(*this, "range", !valid || qid < NUM_Q, "grant of SQ %u, beyond the last SQ", qid);
    qid %= NUM_Q;
    if (valid && (!valid_prev || taken_prev)) check_new_grant(qid, count);
    bool taken = valid && dut->grant_ready_i;
    if (std::getenv("TB_TRACE") && valid) {
      run.note("grant SQ %u count %u class %u ready %d", qid, count, class_of(qid), int(dut->grant_ready_i));
    }
    if (taken) take_grant(qid, count);
    reserve();

    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();
    run.cycle++;

    cfg_prev = cfg;
    pending_prev2 = pending_prev;
    pending_prev = now;
    waiting_prev2 = waiting_prev;
    waiting_prev = now_waiting;
    taken_prev2 = taken_prev;
    taken_qid_prev2 = taken_qid_prev;
    valid_prev = valid;
    taken_prev = taken;
    taken_qid_prev = qid;

    while (!events.empty() && events.begin()->first <= run.cycle) {
      auto f = events.begin()->second;
      events.erase(events.begin());
      f();
    }
    for (auto& s : sq) {
      if (s.keep_full) s.entries = SQ_ENTRIES;
    }
    run.check_watchdog();
  }

  void steps(unsigned n) {
    for (unsigned i = 0; i < n; i++) step();
  }

  // Let every fetch finish and every tag come back
  void settle() {
    for (auto& s : sq) {
      s.keep_full = false;
      s.entries = 0;
    }
    while (!events.empty() || rsv_waiting) step();
    steps(8);
  }

  // ----------------------------------------------------------------
  // Results
  // ----------------------------------------------------------------
  void clear_counts() {
    for (auto& e : entries_of) e = 0;
    std::fill(turns_of.begin(), turns_of.end(), 0);
    std::fill(taken_of.begin(), taken_of.end(), 0);
  }

  // Shares of the fetched entries against the weights, within a tolerance
  void check_shares(double tolerance) {
    double total = double(entries_of[CLASS_HIGH] + entries_of[CLASS_MEDIUM] + entries_of[CLASS_LOW]);
    double sum = cfg.weight[0] + cfg.weight[1] + cfg.weight[2];
    for (unsigned k = 0; k < 3; k++) {
      double got = entries_of[CLASS_HIGH + k] / total, want = cfg.weight[k] / sum;
      run.note("burst %u weights %u/%u/%u class %u share %.3f, weights give %.3f", cfg.burst(), cfg.weight[0],
               cfg.weight[1], cfg.weight[2], CLASS_HIGH + k, got, want);
      CHECK(run, got > want * (1 - tolerance) && got < want * (1 + tolerance),
            "class %u share %.3f of %.0f entries, weights give %.3f", CLASS_HIGH + k, got, total, want);
    }
  }

  // Fetches with entries per SQ of one class: none far below the mean
  void check_turns(unsigned cls) {
    unsigned members = 0, lo_q = 0;
    uint64_t sum = 0, lo = UINT64_MAX, hi = 0, starved = 0;
    for (unsigned q = 0; q < NUM_Q; q++) {
      if (!sq[q].exists || class_of(q) != cls) continue;
      members++;
      sum += turns_of[q];
      if (turns_of[q] < lo) lo_q = q;
      lo = std::min(lo, turns_of[q]);
      hi = std::max(hi, turns_of[q]);
    }
    if (!members) return;
    double mean = double(sum) / members;
    for (unsigned q = 0; q < NUM_Q; q++) {
      starved += sq[q].exists && class_of(q) == cls && turns_of[q] + 1 < mean * 0.5;
    }
    run.note("class %u fetches per SQ min %llu (SQ %u) max %llu mean %.1f", cls, (unsigned long long)lo, lo_q,
             (unsigned long long)hi, mean);
    CHECK(run, lo + 1 >= mean * 0.5 && hi <= mean * 1.5 + 1,
          "class %u fetches per SQ from %llu (SQ %u) to %llu, mean %.1f, %llu of %u SQs below half", cls,
          (unsigned long long)lo, lo_q, (unsigned long long)hi, mean, (unsigned long long)starved, members);
  }
};

static unsigned three_classes(unsigned q) { return PRIO_HIGH + (q - 1) % 3; }

// ------------------------------------------------------------------
// Tests
// ------------------------------------------------------------------
// Weights below the burst: 128 full SQs, high, medium and low in turn
void test_low_weight(Bench& b) {
  Config c;
  c.wrr = true;
  c.burst_log2 = 3;
  c.weight[0] = 8;
  c.weight[1] = 4;
  c.weight[2] = 2;
  b.cfg = c;
  b.make_queues(128, true, three_classes);
  b.steps(2000);
  b.clear_counts();
  b.steps(20000);
  b.check_shares(0.05);
  for (unsigned k = CLASS_HIGH; k <= CLASS_LOW; k++) b.check_turns(k);
  b.settle();
}

// SQs that hold 1 to 3 entries at a time, so most grants come back short
void test_short_sqs(Bench& b) {
  Config c;
  c.wrr = true;
  c.burst_log2 = 3;
  c.weight[0] = 8;
  c.weight[1] = 4;
  c.weight[2] = 2;
  b.cfg = c;
  b.make_queues(96, false, three_classes);
  auto refill = [&b] {
    for (unsigned q = 1; q <= 96; q++) {
      if (!b.sq[q].entries && b.run.chance(20)) b.sq[q].entries = unsigned(b.run.range(1, 3));
    }
  };
  for (unsigned i = 0; i < 2000; i++) {
    refill();
    b.step();
  }
  b.clear_counts();
  for (unsigned i = 0; i < 30000; i++) {
    refill();
    b.step();
  }
  b.check_shares(0.1);
  b.settle();
}

// Every burst against weights above, at and below it
void test_burst_weights(Bench& b) {
  static const unsigned weights[][3] = {{8, 4, 2}, {3, 2, 1}, {1, 1, 1}, {16, 2, 1}, {32, 16, 8}, {5, 7, 3}};
  b.make_queues(24, true, three_classes);
  for (unsigned ab = 0; ab < 8; ab++) {
    for (const auto& w : weights) {
      Config c;
      c.wrr = true;
      c.burst_log2 = ab;
      for (int k = 0; k < 3; k++) c.weight[k] = w[k];
      b.configure(c);
      b.steps(500);
      b.clear_counts();
      b.steps(6000);
      b.check_shares(0.05);
    }
  }
  b.settle();
}

// Tags so few and a back end so slow that freed tags pace the grants
void test_tag_starved(Bench& b) {
  Config c;
  c.wrr = true;
  c.burst_log2 = 1;
  c.weight[0] = 8;
  c.weight[1] = 4;
  c.weight[2] = 2;
  b.cfg = c;
  b.avail[1] = 64;
  b.backend_lat_min = 3000;
  b.backend_lat_max = 3750;
  b.make_queues(128, true, three_classes);
  b.steps(8000);
  b.clear_counts();
  b.steps(80000);
  b.check_shares(0.1);
  for (unsigned k = CLASS_HIGH; k <= CLASS_LOW; k++) b.check_turns(k);
  b.settle();
}

// Strict priority: one SQ of each class from the admin SQ down, all rung together. A
// lower class may take no grant while an SQ above it holds entries, also while that
// SQ waits for its reserve reply. The admin SQ has a pool of its own, so its test
// keeps the pool from running dry, which would rightly let the I/O SQs go ahead.
void strict_order(Bench& b, bool admin) {
  Config c;
  c.wrr = true;
  c.burst_log2 = admin ? 0 : 7;
  c.weight[0] = 7;
  b.cfg = c;
  if (admin) {
    b.host_lat_min = 5;
    b.host_lat_max = 20;
    b.backend_lat_max = 20;
  } else {
    b.backend_lat_max = 40;
  }
  b.backend_lat_min = 1;
  b.sq[0].exists = admin;
  b.make_queues(2, false, [](unsigned q) { return q == 1 ? PRIO_URGENT : PRIO_HIGH; });
  b.sq[0].entries = admin ? 200 : 0;
  b.sq[1].entries = 200;
  b.sq[2].entries = 200;
  b.clear_counts();

  // Grants of each lower SQ taken while an SQ above it still held entries
  uint64_t early[3] = {};
  bool admin_dry = false;
  while (b.sq[0].entries || b.sq[1].entries || b.sq[2].entries) {
    bool above_urgent = b.sq[0].entries, above_high = above_urgent || b.sq[1].entries;
    uint64_t urgent = b.taken_of[1], high = b.taken_of[2];
    admin_dry |= above_urgent && !b.avail[0];
    b.step();
    if (above_urgent) early[1] += b.taken_of[1] - urgent;
    if (above_high) early[2] += b.taken_of[2] - high;
  }
  b.run.note("grants taken: admin %llu, SQ 1 %llu, SQ 2 %llu", (unsigned long long)b.taken_of[0],
             (unsigned long long)b.taken_of[1], (unsigned long long)b.taken_of[2]);
  CHECK(b.run, !admin_dry, "the admin tag pool ran dry, so the test proves nothing");
  if (admin) {
    CHECK(b.run, early[1] == 0, "urgent SQ 1 took %llu grants while the admin SQ held entries",
          (unsigned long long)early[1]);
  }
  CHECK(b.run, early[2] == 0, "high SQ 2 took %llu grants while an SQ above it held entries",
        (unsigned long long)early[2]);
  b.settle();
}

// One SQ in each weighted class, all rung together, shares counted from the first
// entry given until one SQ runs dry
void weighted_one_each(Bench& b, unsigned burst_log2, unsigned high, unsigned medium, unsigned low, unsigned entries,
                       uint64_t skip) {
  Config c;
  c.wrr = true;
  c.burst_log2 = burst_log2;
  c.weight[0] = high;
  c.weight[1] = medium;
  c.weight[2] = low;
  b.configure(c);
  b.make_queues(3, false, three_classes);
  for (unsigned q = 1; q <= 3; q++) b.sq[q].entries = entries;
  b.fetched = 0;
  while (b.fetched < skip) b.step();
  b.clear_counts();
  while (b.sq[1].entries && b.sq[2].entries && b.sq[3].entries) b.step();
  b.check_shares(0.05);
  b.settle();
}

// Tags so few and a back end so slow that every grant waits for a freed tag
void test_weighted_waits(Bench& b) {
  b.backend_lat_min = 1500;
  b.backend_lat_max = 3000;
  weighted_one_each(b, 0, 4, 2, 2, 1000, IO_TAGS);
}

// Tags to spare, so the only gaps are the reserve replies
void test_weighted_waits_fast(Bench& b) {
  b.backend_lat_min = 1;
  b.backend_lat_max = 40;
  weighted_one_each(b, 0, 4, 2, 2, 1000, 0);
  weighted_one_each(b, 7, 1, 5, 1, 1000, 0);
}

// Every unit is cleared together, so the SQs and tn_sqf start afresh with it
void restart(Bench& b, bool hard) {
  if (hard) {
    b.reset();
  } else {
    b.dut->clr_i = 1;
    b.step();
    b.dut->clr_i = 0;
    b.forget();
  }
  b.events.clear();
  b.refund_valid = false;
  b.rsv_waiting = false;
  b.rsv_taken_last = false;
  b.fetches = 0;
  b.avail[0] = ADMIN_TAGS;
  b.avail[1] = IO_TAGS;
  for (auto& s : b.sq) s.granted = false;
  b.dut->eval();
  CHECK(b.run, !b.dut->grant_valid_o, "grant presented in the first cycle after %s", hard ? "reset" : "clr_i");
}

// Doorbells, fetch and back-pressure at random, in either mode
void test_random(Bench& b, bool wrr, unsigned cycles, unsigned restarts = 0, bool hard = false) {
  Config c;
  c.wrr = wrr;
  c.burst_log2 = unsigned(b.run.range(0, 7));
  for (auto& w : c.weight) w = unsigned(b.run.range(1, 12));
  b.cfg = c;
  b.sq[0].exists = true;
  b.make_queues(unsigned(b.run.range(3, 128)), false, [&b](unsigned) { return unsigned(b.run.range(0, 3)); });
  b.avail[1] = unsigned(b.run.range(4, 200));
  b.backend_lat_min = 10;
  b.backend_lat_max = 400;
  for (unsigned i = 0; i < cycles; i++) {
    if (b.run.chance(wrr ? 2 : 5)) b.sq[0].entries += unsigned(b.run.range(1, 3));
    if (b.run.chance(30)) {
      unsigned q = unsigned(b.run.range(1, NUM_Q - 1));
      if (b.sq[q].exists) b.sq[q].entries += unsigned(b.run.range(1, 12));
    }
    if (b.run.chance(1)) b.ready_percent = int(b.run.range(20, 100));

    // Fetch stops now and then, which takes every SQ out of the pending vector
    if (b.fetch_en ? b.run.range(0, 1999) == 0 : b.run.chance(1)) b.fetch_en = !b.fetch_en;
    b.step();
    if (b.run.cycle % 997 == 0) b.run.progress();
    if (restarts && (i + 1) % (cycles / (restarts + 1)) == 0) restart(b, hard);
  }
  b.ready_percent = 100;
  b.fetch_en = true;
  b.settle();
  CHECK(b.run, b.grants > cycles / 50, "only %llu grants in %u cycles", (unsigned long long)b.grants, cycles);
}

int main(int argc, char** argv) {
  Run run;
  run.test = "low_weight";
  parse_args(run, argc, argv);
  run.watchdog = 5000;
  run.max_errors = 1 << 30;
  Bench b(run, argc, argv);
  const std::string& t = run.test;
  if (t == "low_weight") {
    test_low_weight(b);
  } else if (t == "short_sqs") {
    test_short_sqs(b);
  } else if (t == "burst_weights") {
    test_burst_weights(b);
  } else if (t == "tag_starved") {
    test_tag_starved(b);
  } else if (t == "urgent_waits") {
    strict_order(b, false);
  } else if (t == "admin_waits") {
    strict_order(b, true);
  } else if (t == "weighted_waits") {
    test_weighted_waits(b);
  } else if (t == "weighted_waits_fast") {
    test_weighted_waits_fast(b);
  } else if (t == "random_rr") {
    test_random(b, false, 60000);
  } else if (t == "random_wrr") {
    test_random(b, true, 60000);
  } else if (t == "clear") {
    test_random(b, true, 20000, 4, false);
  } else if (t == "hard_reset") {
    test_random(b, true, 20000, 4, true);
  } else {
    run.error("unknown test %s", t.c_str());
  }
  b.summary();
  run.finish();
}
