// tn_qtab unit testbench
#include <algorithm>
#include <set>

#include "Vtn_qtab.h"
#include "tb.h"

constexpr int NQ = 129;

// Message layouts from tn_pkg
static const Layout L_DB{{"cq", 1}, {"qid", 8}, {"value", 16}};
static const Layout L_DBERR{{"reason", 2}, {"cq", 1}, {"qid", 8}, {"value", 16}};
static const Layout L_RSV{{"qid", 8}, {"fidx", 4}, {"max_count", 4}};
static const Layout L_RSV_RSP{{"qid", 8},    {"fidx", 4},  {"count", 4},
                              {"head", 16},  {"addr", 64}, {"cqid", 8}};
static const Layout L_FDONE{{"qid", 8}, {"count", 4}};
static const Layout L_QOP{{"op", 2},     {"qid", 8},    {"base", 64}, {"size", 16},
                          {"cqid", 8},   {"vector", 8}, {"ien", 1},   {"prio", 2}};
static const Layout L_CQP{{"cqid", 8}, {"drain", 1}};
static const Layout L_CQP_RSP{{"cqid", 8},  {"ok", 1},     {"addr", 64},
                              {"phase", 1}, {"vector", 8}, {"ien", 1}};
static const Layout L_SQH{{"sqid", 8}, {"dec", 1}};
static const Layout L_SQH_RSP{{"sqid", 8}, {"head", 16}};
static const Layout L_RB{{"write", 1}, {"addr", 16}, {"wdata", 32}, {"strb", 4}};
static const Layout L_RB_RSP{{"rdata", 32}, {"err", 1}};

enum Chan { CH_DB, CH_GRANT, CH_RSV, CH_FDONE, CH_QOP, CH_CQP, CH_SQH, CH_RB, CH_COUNT };
static const char* const CHAN_NAME[] = {"db", "grant", "rsv", "fdone", "qop", "cqp", "sqh", "rb"};

constexpr uint64_t SEP = 8;     // cycles between operations of two channels on one queue
constexpr uint64_t LAG = 8;     // cycles the pending vector may trail the state
constexpr int PAGE_ENTRIES = 64;  // 64-byte SQEs in a 4 KiB page
constexpr int CQ_SLACK = 7;
constexpr unsigned MAX_FETCH = 8;
constexpr unsigned NO_RESERVE = 99;

enum DberrReason { NO_QUEUE = 0, RANGE = 1, CQ_HEAD = 2 };

struct Sq {
  bool exists = false;
  uint64_t base = 0;
  uint32_t size = 0;
  unsigned cqid = 0, prio = 0;
  uint32_t tail = 0, ihead = 0, chead = 0, outstanding = 0;
  bool granted = false;
  bool zero_while_blocked = false;
  uint32_t entries() const { return size + 1; }
};

struct Cq {
  bool exists = false;
  uint64_t base = 0;
  uint32_t size = 0;
  unsigned vector = 0;
  bool ien = false;
  uint32_t head = 0, tail = 0;
  bool phase = true, waiting = false;
  int inflight = 0;
  uint32_t entries() const { return size + 1; }
  uint32_t used() const { return (tail + entries() - head) % entries(); }
  uint32_t free_entries() const { return size - used(); }
};

// One request on an input channel and what it touches
struct Op {
  Chan chan;
  Bits payload{64};
  std::vector<int> keys;
  std::function<void()> on_accept;
};

static int sq_key(unsigned q) { return int(q); }
static int cq_key(unsigned q) { return 256 + int(q); }

struct Bench {
  Run& run;
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vtn_qtab> dut;

  Sq sq[NQ];
  Cq cq[NQ];

  // Inputs the harness owns
  bool rdy = true, fetch_en = true, admin_tag_avail = true, io_tag_avail = true, ret = false;
  bool parked_in[NQ] = {};
  uint64_t parked_change[NQ] = {};
  uint64_t global_change = 0;

  std::deque<Op> pending_ops[CH_COUNT];
  bool presenting[CH_COUNT] = {};
  Op current[CH_COUNT];
  int valid_percent = 80;

  std::map<int, std::pair<int, uint64_t>> touch;  // key -> channel, cycle

  // Expected responses in request order
  struct RsvExp {
    unsigned qid, fidx, cqid;
    uint32_t head, count_lo, count_hi;
    uint64_t addr;
    bool exists;
    uint64_t taken;
  };
  std::deque<RsvExp> rsv_exp;
  std::deque<Status> qop_exp;
  struct CqpExp {
    unsigned cqid;
    bool ok;
    uint64_t addr;
    bool phase;
    unsigned vector;
    bool ien;
  };
  std::deque<CqpExp> cqp_exp;
  struct SqhExp {
    unsigned sqid;
    bool dec;
    uint32_t head;
  };
  std::deque<SqhExp> sqh_exp;
  struct RbExp {
    bool check_data;
    uint32_t data, mask;
    int err;  // -1 means either
    std::string what;
  };
  std::deque<RbExp> rb_exp;
  std::deque<Bits> dberr_exp;
  std::deque<unsigned> drain_exp;

  // Observed results for directed tests
  std::deque<std::pair<RsvExp, unsigned>> rsv_seen;  // expectation, count seen
  std::deque<bool> cqp_ok_seen;
  std::deque<uint32_t> rb_data_seen;
  int dberr_count = 0, drain_count = 0;

  bool adm_load = false;
  bool adm_done_seen = false;
  uint32_t aqa = 0;
  uint64_t asq = 0, acq = 0;

  bool grant_now = false;
  unsigned grant_qid = 0;
  uint64_t grant_cycle[NQ] = {};
  bool grant_check[NQ] = {};

  int drain_ready_percent = 80;
  // With gate set the bench clocks the unit only as tn_top does: after a cycle with
  // busy_o or one of the unit's input valids high
  bool gate = false;
  bool check_pending = true;
  std::function<void()> each_cycle;

  Bench(Run& r, int argc, char** argv) : run(r) {
    ctx = make_context(run, argc, argv);
    dut = std::make_unique<Vtn_qtab>(ctx.get());
    reset();
  }

  // ----------------------------------------------------------------
  // Clock and reset
  // ----------------------------------------------------------------
  void drive_idle() {
    dut->clr_i = 0;
    dut->ret_i = 0;
    dut->db_valid_i = 0;
    dut->grant_set_i = 0;
    dut->rsv_valid_i = 0;
    dut->fdone_valid_i = 0;
    dut->qop_valid_i = 0;
    dut->cqp_valid_i = 0;
    dut->sqh_valid_i = 0;
    dut->rb_valid_i = 0;
    dut->adm_load_i = 0;
    dut->drain_ready_i = 0;
  }

  void reset() {
    drive_idle();
    pulse_reset(*dut);
    model_clear();
  }

  void model_clear() {
    for (int q = 0; q < NQ; q++) {
      sq[q] = Sq();
      cq[q] = Cq();
    }
    for (auto& d : pending_ops) d.clear();
    for (auto& p : presenting) p = false;
    rsv_exp.clear();
    qop_exp.clear();
    cqp_exp.clear();
    sqh_exp.clear();
    rb_exp.clear();
    dberr_exp.clear();
    drain_exp.clear();
    touch.clear();
    global_change = run.cycle;
  }

  bool touched_recently(const Op& op) const {
    for (int k : op.keys) {
      auto it = touch.find(k);
      if (it != touch.end() && it->second.first != op.chan && run.cycle - it->second.second < SEP)
        return true;
    }
    return false;
  }

  bool quiet() const {
    for (int c = 0; c < CH_COUNT; c++)
      if (presenting[c] || !pending_ops[c].empty()) return false;
    return rsv_exp.empty() && qop_exp.empty() && cqp_exp.empty() && sqh_exp.empty() &&
           rb_exp.empty() && dberr_exp.empty() && drain_exp.empty() && !adm_load;
  }

  void drive_channel(Chan c) {
    if (!presenting[c] && !pending_ops[c].empty() && run.chance(valid_percent) &&
        !touched_recently(pending_ops[c].front())) {
      current[c] = pending_ops[c].front();
      pending_ops[c].pop_front();
      presenting[c] = true;
    }
    if (presenting[c]) {
      for (int k : current[c].keys) touch[k] = {c, run.cycle};
    }
  }

  void drive_inputs() {
    for (int c = 0; c < CH_COUNT; c++) drive_channel(Chan(c));
    dut->rdy_i = rdy;
    dut->ret_i = ret;
    dut->fetch_en_i = fetch_en;
    dut->admin_tag_avail_i = admin_tag_avail;
    dut->io_tag_avail_i = io_tag_avail;
    dut->adm_load_i = adm_load;
    to_port(dut->aqa_i, bits_of(aqa, 24));
    dut->asq_i = asq;
    dut->acq_i = acq;

    dut->db_valid_i = presenting[CH_DB];
    if (presenting[CH_DB]) to_port(dut->db_i, current[CH_DB].payload);
    dut->rsv_valid_i = presenting[CH_RSV];
    if (presenting[CH_RSV]) to_port(dut->rsv_i, current[CH_RSV].payload);
    dut->fdone_valid_i = presenting[CH_FDONE];
    if (presenting[CH_FDONE]) to_port(dut->fdone_i, current[CH_FDONE].payload);
    dut->qop_valid_i = presenting[CH_QOP];
    if (presenting[CH_QOP]) to_port(dut->qop_i, current[CH_QOP].payload);
    dut->cqp_valid_i = presenting[CH_CQP];
    if (presenting[CH_CQP]) to_port(dut->cqp_i, current[CH_CQP].payload);
    dut->sqh_valid_i = presenting[CH_SQH];
    if (presenting[CH_SQH]) to_port(dut->sqh_i, current[CH_SQH].payload);
    dut->rb_valid_i = presenting[CH_RB];
    if (presenting[CH_RB]) to_port(dut->rb_req_i, current[CH_RB].payload);

    // The grant is a one-cycle strobe with no ready
    dut->grant_set_i = 0;
    if (presenting[CH_GRANT]) {
      dut->grant_set_i = 1;
      dut->grant_qid_i = uint8_t(current[CH_GRANT].payload.get(0, 8));
    }

    Bits parked(NQ);
    for (int q = 0; q < NQ; q++) parked.set(q, 1, parked_in[q]);
    to_port(dut->cq_parked_i, parked);
    dut->drain_ready_i = run.chance(drain_ready_percent);
  }

  static Bits bits_of(uint64_t v, int w) {
    Bits b(w);
    b.set(0, w, v);
    return b;
  }

  bool fired(Chan c) {
    if (!presenting[c]) return false;
    switch (c) {
      case CH_DB: return dut->db_ready_o;
      case CH_GRANT: return true;
      case CH_RSV: return dut->rsv_ready_o;
      case CH_FDONE: return dut->fdone_ready_o;
      case CH_QOP: return dut->qop_ready_o;
      case CH_CQP: return dut->cqp_ready_o;
      case CH_SQH: return dut->sqh_ready_o;
      case CH_RB: return dut->rb_ready_o;
      default: return false;
    }
  }

  void step() {
    drive_inputs();
    dut->clk_i = 0;
    dut->eval();

    bool fire[CH_COUNT];
    for (int c = 0; c < CH_COUNT; c++) fire[c] = fired(Chan(c));
    sample_outputs();

    bool wake = dut->clr_i || dut->adm_load_i || dut->db_valid_i || dut->rsv_valid_i || dut->fdone_valid_i ||
                dut->qop_valid_i || dut->cqp_valid_i || dut->sqh_valid_i || dut->rb_valid_i || dut->grant_set_i;
    if (!gate || dut->busy_o || wake) {
      dut->clk_i = 1;
      dut->eval();
    }
    run.cycle++;

    for (int c = 0; c < CH_COUNT; c++) {
      if (fire[c]) {
        if (getenv("TB_TRACE"))
          run.note("%s %llx", CHAN_NAME[c], (unsigned long long)current[c].payload.get(0, 64));
        presenting[c] = false;
        run.progress();
        if (current[c].on_accept) current[c].on_accept();
      }
    }
    if (adm_load && adm_done_seen) {
      adm_load = false;
      adm_load_fell = run.cycle;
    }
    if (each_cycle) each_cycle();
    if (ctx->gotFinish()) {
      run.error("simulation stopped (assertion)");
      run.finish();
    }
    if (run.cycle - run.last_progress == run.watchdog)
      run.note("stalled: rsv %zu qop %zu cqp %zu sqh %zu rb %zu dberr %zu drain %zu to go", rsv_exp.size(),
               qop_exp.size(), cqp_exp.size(), sqh_exp.size(), rb_exp.size(), dberr_exp.size(),
               drain_exp.size());
    run.check_watchdog();
    if (quiet()) run.progress();
  }

  void cycles(int n) {
    for (int i = 0; i < n; i++) step();
  }

  void settle(int extra = 2 * LAG) {
    int guard = 0;
    while (!quiet()) {
      step();
      if (++guard > 100000) {
        run.error("settle: never quiet");
        run.finish();
      }
    }
    cycles(extra);
    if (extra >= int(LAG)) CHECK(run, !dut->busy_o, "busy_o high with nothing to do");
  }

  // ----------------------------------------------------------------
  // Output checks
  // ----------------------------------------------------------------
  uint64_t adm_load_fell = 0;

  void sample_outputs() {
    // A unit presenting a valid is busy, or a gated clock would leave the valid stuck
    bool presenting_valid = dut->dberr_valid_o || dut->rsv_rsp_valid_o || dut->qop_rsp_valid_o ||
                            dut->cqp_rsp_valid_o || dut->sqh_rsp_valid_o || dut->drain_valid_o ||
                            dut->rb_rsp_valid_o || dut->adm_load_done_o;
    CHECK(run, !presenting_valid || dut->busy_o, "an output valid is high while busy_o is low");

    if (dut->adm_load_done_o) adm_done_seen = true;
    if (!adm_load && run.cycle > adm_load_fell + 2)
      CHECK(run, !dut->adm_load_done_o, "adm_load_done_o high with no admin load requested");

    if (dut->dberr_valid_o) {
      Bits got = from_port(dut->dberr_o, L_DBERR.width);
      dberr_count++;
      if (dberr_exp.empty()) {
        run.error("dberr with nothing expected: reason %llu cq %llu qid %llu value %llu",
                  (unsigned long long)got.get(L_DBERR, "reason"),
                  (unsigned long long)got.get(L_DBERR, "cq"),
                  (unsigned long long)got.get(L_DBERR, "qid"),
                  (unsigned long long)got.get(L_DBERR, "value"));
      } else {
        Bits exp = dberr_exp.front();
        dberr_exp.pop_front();
        for (const char* f : {"reason", "cq", "qid", "value"})
          CHECK(run, got.get(L_DBERR, f) == exp.get(L_DBERR, f), "dberr %s: got %llu expected %llu",
                f, (unsigned long long)got.get(L_DBERR, f), (unsigned long long)exp.get(L_DBERR, f));
      }
    }

    // Drain events of different CQs may come in any order, and two of one CQ may merge
    if (dut->drain_valid_o && dut->drain_ready_i) {
      drain_count++;
      unsigned c = dut->drain_qid_o;
      auto it = std::find(drain_exp.begin(), drain_exp.end(), c);
      if (it == drain_exp.end()) {
        run.error("drain event for CQ %u with none expected", c);
      } else {
        drain_exp.erase(std::remove(drain_exp.begin(), drain_exp.end(), c), drain_exp.end());
      }
    }

    if (dut->rsv_rsp_valid_o) {
      Bits got = from_port(dut->rsv_rsp_o, L_RSV_RSP.width);
      if (rsv_exp.empty()) {
        run.error("rsv_rsp with no reserve outstanding");
      } else {
        RsvExp e = rsv_exp.front();
        rsv_exp.pop_front();
        unsigned count = unsigned(got.get(L_RSV_RSP, "count"));
        CHECK(run, got.get(L_RSV_RSP, "qid") == e.qid, "rsv_rsp qid %llu expected %u",
              (unsigned long long)got.get(L_RSV_RSP, "qid"), e.qid);
        CHECK(run, got.get(L_RSV_RSP, "fidx") == e.fidx, "rsv_rsp fidx %llu expected %u",
              (unsigned long long)got.get(L_RSV_RSP, "fidx"), e.fidx);
        CHECK(run, count >= e.count_lo && count <= e.count_hi,
              "rsv_rsp SQ %u count %u expected %u..%u", e.qid, count, e.count_lo, e.count_hi);
        if (count > 0) {
          CHECK(run, got.get(L_RSV_RSP, "head") == e.head, "rsv_rsp SQ %u head %llu expected %u",
                e.qid, (unsigned long long)got.get(L_RSV_RSP, "head"), e.head);
          CHECK(run, got.get(L_RSV_RSP, "addr") == e.addr,
                "rsv_rsp SQ %u addr %llx expected %llx", e.qid,
                (unsigned long long)got.get(L_RSV_RSP, "addr"), (unsigned long long)e.addr);
          CHECK(run, got.get(L_RSV_RSP, "cqid") == e.cqid, "rsv_rsp SQ %u cqid %llu expected %u",
                e.qid, (unsigned long long)got.get(L_RSV_RSP, "cqid"), e.cqid);
        }
        if (count > e.count_hi) count = e.count_hi;
        settle_reserve(e, count);
        rsv_seen.push_back({e, count});
      }
    }

    if (dut->qop_rsp_valid_o) {
      Status got = Status::from(dut->qop_rsp_o);
      if (qop_exp.empty()) {
        run.error("qop_rsp with no request outstanding");
      } else {
        Status e = qop_exp.front();
        qop_exp.pop_front();
        CHECK(run, got.same_code(e), "qop status sct %u sc %02x expected sct %u sc %02x", got.sct,
              got.sc, e.sct, e.sc);
      }
    }

    if (dut->cqp_rsp_valid_o) {
      Bits got = from_port(dut->cqp_rsp_o, L_CQP_RSP.width);
      if (cqp_exp.empty()) {
        run.error("cqp_rsp with no post outstanding");
      } else {
        CqpExp e = cqp_exp.front();
        cqp_exp.pop_front();
        bool ok = got.get(L_CQP_RSP, "ok");
        cqp_ok_seen.push_back(ok);
        CHECK(run, got.get(L_CQP_RSP, "cqid") == e.cqid, "cqp_rsp cqid %llu expected %u",
              (unsigned long long)got.get(L_CQP_RSP, "cqid"), e.cqid);
        CHECK(run, ok == e.ok, "cqp_rsp CQ %u ok %d expected %d", e.cqid, ok, e.ok);
        if (ok && e.ok) {
          CHECK(run, got.get(L_CQP_RSP, "addr") == e.addr, "cqp_rsp CQ %u addr %llx expected %llx",
                e.cqid, (unsigned long long)got.get(L_CQP_RSP, "addr"), (unsigned long long)e.addr);
          CHECK(run, got.get(L_CQP_RSP, "phase") == e.phase, "cqp_rsp CQ %u phase %llu expected %d",
                e.cqid, (unsigned long long)got.get(L_CQP_RSP, "phase"), e.phase);
          CHECK(run, got.get(L_CQP_RSP, "vector") == e.vector,
                "cqp_rsp CQ %u vector %llu expected %u", e.cqid,
                (unsigned long long)got.get(L_CQP_RSP, "vector"), e.vector);
          CHECK(run, got.get(L_CQP_RSP, "ien") == e.ien, "cqp_rsp CQ %u ien %llu expected %d",
                e.cqid, (unsigned long long)got.get(L_CQP_RSP, "ien"), e.ien);
        }
      }
    }

    if (dut->sqh_rsp_valid_o) {
      Bits got = from_port(dut->sqh_rsp_o, L_SQH_RSP.width);
      if (sqh_exp.empty()) {
        run.error("sqh_rsp with no request outstanding");
      } else {
        SqhExp e = sqh_exp.front();
        sqh_exp.pop_front();
        CHECK(run, got.get(L_SQH_RSP, "sqid") == e.sqid, "sqh_rsp sqid %llu expected %u",
              (unsigned long long)got.get(L_SQH_RSP, "sqid"), e.sqid);
        CHECK(run, got.get(L_SQH_RSP, "head") == e.head, "sqh_rsp SQ %u head %llu expected %u",
                e.sqid, (unsigned long long)got.get(L_SQH_RSP, "head"), e.head);
      }
    }

    if (dut->rb_rsp_valid_o) {
      Bits got = from_port(dut->rb_rsp_o, L_RB_RSP.width);
      if (rb_exp.empty()) {
        run.error("rb response with no access outstanding");
      } else {
        RbExp e = rb_exp.front();
        rb_exp.pop_front();
        uint32_t data = uint32_t(got.get(L_RB_RSP, "rdata"));
        unsigned err = unsigned(got.get(L_RB_RSP, "err"));
        rb_data_seen.push_back(data);
        if (e.err >= 0)
          CHECK(run, int(err) == e.err, "rb %s err %u expected %d", e.what.c_str(), err, e.err);
        if (e.check_data)
          CHECK(run, (data & e.mask) == (e.data & e.mask), "rb %s read %08x expected %08x",
                e.what.c_str(), data & e.mask, e.data & e.mask);
      }
    }

    check_pending_vector();
  }

  bool cq_blocked(unsigned c) const { return cq[c].waiting || parked_in[c]; }

  // Commands a CQ may still take: its free entries plus 7, less those in flight
  uint32_t cq_room(unsigned c) const {
    int room = int(cq[c].free_entries()) + CQ_SLACK - cq[c].inflight;
    return room < 0 ? 0 : uint32_t(room);
  }

  void set_parked(unsigned c, bool value) {
    if (parked_in[c] != value) parked_change[c] = run.cycle;
    if (parked_in[c] != value && getenv("TB_TRACE")) run.note("cq_parked_i[%u] = %d", c, value);
    // tn_qtab releases every blocked SQ when two parked bits fall in one cycle
    if (parked_in[c] && !value) {
      if (last_parked_fall == run.cycle) {
        for (unsigned q = 0; q < unsigned(NQ); q++) release_blocked(q);
      } else {
        release_blocked(c);
      }
      last_parked_fall = run.cycle;
    }
    parked_in[c] = value;
  }

  // Pending as the architecture defines it. -1 means either value is allowed. Waiting
  // is the same with the granted bit set instead of clear, except that the admin SQ
  // keeps waiting with its pool empty, because only its own grant can empty it then.
  int model_pending(unsigned q, bool waiting = false) const {
    const Sq& s = sq[q];
    if (!s.exists || s.tail == s.ihead || !fetch_en || s.granted != waiting) return 0;
    if (!(q == 0 ? admin_tag_avail || waiting : io_tag_avail)) return 0;
    if (s.cqid < unsigned(NQ) && cq_blocked(s.cqid)) return s.zero_while_blocked ? 0 : -1;

    // An SQ whose CQ has no room may stay out of the vector
    if (cq_room(s.cqid) == 0) return -1;
    return 1;
  }

  // An SQ turned away by a blocked CQ may come back once its own CQ unblocks, takes a
  // head doorbell or is created. It stays out of the vector while any other CQ does so.
  bool was_blocked[NQ] = {};

  uint64_t last_release[NQ] = {};
  uint64_t last_parked_fall = ~0ull;

  void release_blocked(unsigned c) {
    if (getenv("TB_TRACE")) run.note("release SQs blocked on CQ %u", c);
    for (int q = 0; q < NQ; q++)
      if (sq[q].cqid == c) sq[q].zero_while_blocked = false;
    global_change = run.cycle;
    last_release[c] = run.cycle;
  }

  void track_unblock() {
    for (int c = 0; c < NQ; c++) {
      bool now = cq_blocked(c);
      if (was_blocked[c] && !now) release_blocked(c);
      was_blocked[c] = now;
    }
  }

  void check_pending_vector() {
    track_unblock();
    Bits pend = from_port(dut->sq_pending_o, NQ);
    Bits wait = from_port(dut->sq_waiting_o, NQ);
    Bits prio = from_port(dut->sq_prio_o, 2 * NQ);
    for (int q = 0; q < NQ; q++) {
      // The arbiter relies on a granted SQ leaving the vector at once
      if (grant_check[q] && run.cycle == grant_cycle[q] + 1) {
        CHECK(run, !pend.bit(q), "SQ %d still pending in the cycle after its grant", q);
        grant_check[q] = false;
      }
      if (!check_pending) continue;
      uint64_t last = global_change;
      auto it = touch.find(sq_key(q));
      if (it != touch.end()) last = std::max(last, it->second.second);
      if (sq[q].exists) {
        unsigned c = sq[q].cqid;
        auto jt = touch.find(cq_key(c));
        if (jt != touch.end()) last = std::max(last, jt->second.second);
        if (c < unsigned(NQ)) last = std::max(last, parked_change[c]);
      }
      if (run.cycle < last + LAG) continue;
      if (presenting[CH_GRANT] && current[CH_GRANT].payload.get(0, 8) == unsigned(q)) continue;
      int m = model_pending(q);
      if (m >= 0)
        CHECK(run, pend.bit(q) == bool(m),
              "sq_pending[%d] is %d, expected %d (exists %d tail %u issue head %u granted %d "
              "CQ %u blocked %d fetch_en %d)",
              q, pend.bit(q), m, sq[q].exists, sq[q].tail, sq[q].ihead, sq[q].granted, sq[q].cqid,
              sq[q].exists ? cq_blocked(sq[q].cqid) : 0, fetch_en);
      int w = model_pending(q, true);
      if (w >= 0)
        CHECK(run, wait.bit(q) == bool(w),
              "sq_waiting[%d] is %d, expected %d (exists %d tail %u issue head %u granted %d fetch_en %d)", q,
              wait.bit(q), w, sq[q].exists, sq[q].tail, sq[q].ihead, sq[q].granted, fetch_en);
      if (sq[q].exists)
        CHECK(run, prio.get(2 * q, 2) == sq[q].prio, "sq_prio[%d] is %llu, expected %u", q,
              (unsigned long long)prio.get(2 * q, 2), sq[q].prio);
    }
  }

  // ----------------------------------------------------------------
  // Reference model of each operation, applied at its handshake
  // ----------------------------------------------------------------
  RsvExp expect_reserve(unsigned q, unsigned fidx, unsigned max_count) {
    RsvExp e{};
    e.qid = q;
    e.fidx = fidx;
    const Sq& s = sq[q];
    if (q >= unsigned(NQ) || !s.exists) {
      e.exists = false;
      return e;
    }
    e.exists = true;
    uint32_t avail = (s.tail + s.entries() - s.ihead) % s.entries();
    uint32_t wrap = s.entries() - s.ihead;
    uint32_t page = PAGE_ENTRIES - (s.ihead % PAGE_ENTRIES);
    uint32_t n = std::min<uint32_t>({max_count, avail, wrap, page, cq_room(s.cqid)});
    e.count_hi = n;
    e.count_lo = cq_blocked(s.cqid) ? 0 : n;
    e.head = s.ihead;
    e.addr = s.base + uint64_t(s.ihead) * 64;
    e.cqid = s.cqid;
    return e;
  }

  // Applied at the handshake with the largest count, and corrected by the reply, because
  // a reserve on an SQ whose CQ is blocked may legally return zero.
  void apply_reserve(const RsvExp& e, int count) {
    if (!e.exists) return;
    Sq& s = sq[e.qid];
    s.ihead = uint32_t((int(s.ihead) + count + int(s.entries())) % int(s.entries()));
    s.outstanding = uint32_t(int(s.outstanding) + count);
    cq[s.cqid].inflight += count;
  }

  void settle_reserve(const RsvExp& e, unsigned count) {
    if (!e.exists) return;
    Sq& s = sq[e.qid];
    s.granted = false;
    // A release while the reserve was in the pipeline keeps the SQ in the vector. The
    // doorbell behind a release may still be in its own pipeline at the reserve's handshake.
    if (count == 0 && cq_blocked(s.cqid) && last_release[s.cqid] + LAG < e.taken)
      s.zero_while_blocked = true;
    if (getenv("TB_TRACE"))
      run.note("reserve reply SQ %u count %u (expected %u..%u) CQ %u waiting %d parked %d room %u", e.qid,
               count, e.count_lo, e.count_hi, s.cqid, cq[s.cqid].waiting, parked_in[s.cqid], cq_room(s.cqid));
    apply_reserve(e, int(count) - int(e.count_hi));
  }

  Bits dberr_bits(DberrReason reason, bool is_cq, unsigned qid, uint32_t value) {
    Bits b(L_DBERR.width);
    b.set(L_DBERR, "reason", reason);
    b.set(L_DBERR, "cq", is_cq);
    b.set(L_DBERR, "qid", qid);
    b.set(L_DBERR, "value", value);
    return b;
  }

  void apply_doorbell(bool is_cq, unsigned qid, uint32_t value) {
    if (!rdy) return;
    if (!is_cq) {
      Sq& s = sq[qid];
      if (qid >= unsigned(NQ) || !s.exists) {
        dberr_exp.push_back(dberr_bits(NO_QUEUE, false, qid, value));
      } else if (value > s.size) {
        dberr_exp.push_back(dberr_bits(RANGE, false, qid, value));
      } else {
        s.tail = value;
      }
      return;
    }
    Cq& c = cq[qid];
    if (qid >= unsigned(NQ) || !c.exists) {
      dberr_exp.push_back(dberr_bits(NO_QUEUE, true, qid, value));
    } else if (value > c.size) {
      dberr_exp.push_back(dberr_bits(RANGE, true, qid, value));
    } else if ((value + c.entries() - c.head) % c.entries() > c.used()) {
      dberr_exp.push_back(dberr_bits(CQ_HEAD, true, qid, value));
    } else {
      c.head = value;
      release_blocked(qid);
      if (c.waiting) {
        c.waiting = false;
        drain_exp.push_back(qid);
      }
    }
  }

  // ----------------------------------------------------------------
  // Operation builders
  // ----------------------------------------------------------------
  void doorbell(bool is_cq, unsigned qid, uint32_t value) {
    Op op;
    op.chan = CH_DB;
    op.payload = Bits(L_DB.width);
    op.payload.set(L_DB, "cq", is_cq);
    op.payload.set(L_DB, "qid", qid);
    op.payload.set(L_DB, "value", value);
    op.keys = {is_cq ? cq_key(qid) : sq_key(qid)};
    op.on_accept = [this, is_cq, qid, value] { apply_doorbell(is_cq, qid, value); };
    pending_ops[CH_DB].push_back(op);
  }

  // The reserve that follows a grant is queued once the grant is out
  void grant(unsigned q, unsigned fidx, unsigned max_count) {
    Op op;
    op.chan = CH_GRANT;
    op.payload = bits_of(q, 8);
    op.keys = {sq_key(q)};
    op.on_accept = [this, q, fidx, max_count] {
      if (q < unsigned(NQ)) {
        sq[q].granted = true;
        grant_cycle[q] = run.cycle;
        grant_check[q] = true;
      }
      if (max_count <= MAX_FETCH) reserve(q, fidx, max_count);
    };
    pending_ops[CH_GRANT].push_back(op);
  }

  void reserve(unsigned q, unsigned fidx, unsigned max_count) {
    Op op;
    op.chan = CH_RSV;
    op.payload = Bits(L_RSV.width);
    op.payload.set(L_RSV, "qid", q);
    op.payload.set(L_RSV, "fidx", fidx);
    op.payload.set(L_RSV, "max_count", max_count);
    op.keys = {sq_key(q)};
    if (q < unsigned(NQ) && sq[q].exists) op.keys.push_back(cq_key(sq[q].cqid));
    op.on_accept = [this, q, fidx, max_count] {
      RsvExp e = expect_reserve(q, fidx, max_count);
      e.taken = run.cycle;
      apply_reserve(e, int(e.count_hi));
      rsv_exp.push_back(e);
    };
    pending_ops[CH_RSV].push_back(op);
  }

  void fdone(unsigned q, unsigned count) {
    Op op;
    op.chan = CH_FDONE;
    op.payload = Bits(L_FDONE.width);
    op.payload.set(L_FDONE, "qid", q);
    op.payload.set(L_FDONE, "count", count);
    op.keys = {sq_key(q)};
    op.on_accept = [this, q, count] {
      Sq& s = sq[q];
      s.chead = (s.chead + count) % s.entries();
    };
    pending_ops[CH_FDONE].push_back(op);
  }

  void create_cq(unsigned qid, uint64_t base, uint32_t size, unsigned vector, bool ien) {
    Op op;
    op.chan = CH_QOP;
    op.payload = Bits(L_QOP.width);
    op.payload.set(L_QOP, "op", 1);
    op.payload.set(L_QOP, "qid", qid);
    op.payload.set(L_QOP, "base", base);
    op.payload.set(L_QOP, "size", size);
    op.payload.set(L_QOP, "vector", vector);
    op.payload.set(L_QOP, "ien", ien);
    op.keys = {cq_key(qid)};
    op.on_accept = [this, qid, base, size, vector, ien] {
      Cq& c = cq[qid];
      if (c.exists) {
        qop_exp.push_back(mk_status(SCT_CMD_SPEC, SC_INVALID_QID));
        return;
      }
      qop_exp.push_back(mk_status(SCT_GENERIC, SC_SUCCESS));
      release_blocked(qid);
      c = Cq();
      c.exists = true;
      c.base = base;
      c.size = size;
      c.vector = vector;
      c.ien = ien;
    };
    pending_ops[CH_QOP].push_back(op);
  }

  void create_sq(unsigned qid, uint64_t base, uint32_t size, unsigned cqid, unsigned prio) {
    Op op;
    op.chan = CH_QOP;
    op.payload = Bits(L_QOP.width);
    op.payload.set(L_QOP, "op", 0);
    op.payload.set(L_QOP, "qid", qid);
    op.payload.set(L_QOP, "base", base);
    op.payload.set(L_QOP, "size", size);
    op.payload.set(L_QOP, "cqid", cqid);
    op.payload.set(L_QOP, "prio", prio);
    op.keys = {sq_key(qid), cq_key(cqid)};
    op.on_accept = [this, qid, base, size, cqid, prio] {
      Sq& s = sq[qid];
      if (s.exists) {
        qop_exp.push_back(mk_status(SCT_CMD_SPEC, SC_INVALID_QID));
        return;
      }
      if (cqid >= unsigned(NQ) || !cq[cqid].exists || (qid != 0 && cqid == 0)) {
        qop_exp.push_back(mk_status(SCT_CMD_SPEC, SC_CQ_INVALID));
        return;
      }
      qop_exp.push_back(mk_status(SCT_GENERIC, SC_SUCCESS));
      s = Sq();
      s.exists = true;
      s.base = base;
      s.size = size;
      s.cqid = cqid;
      s.prio = prio;
    };
    pending_ops[CH_QOP].push_back(op);
  }

  void post(unsigned c, bool drain) {
    Op op;
    op.chan = CH_CQP;
    op.payload = Bits(L_CQP.width);
    op.payload.set(L_CQP, "cqid", c);
    op.payload.set(L_CQP, "drain", drain);
    op.keys = {cq_key(c)};
    op.on_accept = [this, c] {
      Cq& q = cq[c];
      CqpExp e{};
      e.cqid = c;
      e.ok = q.exists && q.used() < q.size;
      if (e.ok) {
        e.addr = q.base + uint64_t(q.tail) * 16;
        e.phase = q.phase;
        e.vector = q.vector;
        e.ien = q.ien;
        q.tail = (q.tail + 1) % q.entries();
        if (q.tail == 0) q.phase = !q.phase;
        q.inflight--;
      } else if (q.exists) {
        q.waiting = true;
      }
      cqp_exp.push_back(e);
    };
    pending_ops[CH_CQP].push_back(op);
  }

  void sqh(unsigned q, bool dec) {
    Op op;
    op.chan = CH_SQH;
    op.payload = Bits(L_SQH.width);
    op.payload.set(L_SQH, "sqid", q);
    op.payload.set(L_SQH, "dec", dec);
    op.keys = {sq_key(q)};
    // A decrement has no response
    op.on_accept = [this, q, dec] {
      if (!dec) sqh_exp.push_back({q, dec, sq[q].chead});
      if (dec && sq[q].outstanding > 0) sq[q].outstanding--;
    };
    pending_ops[CH_SQH].push_back(op);
  }

  static uint16_t table_addr(bool is_cq, unsigned q, unsigned field) {
    return uint16_t(0x4000 + 0x2000 * (is_cq ? 1 : 0) + 0x20 * q + 4 * field);
  }

  // Field value the model expects. Reserved bits read as zero.
  bool field_value(bool is_cq, unsigned q, unsigned f, uint32_t& value, uint32_t& mask) {
    mask = 0xffffffffu;
    if (!is_cq) {
      const Sq& s = sq[q];
      if (!s.exists) {
        value = 0;
        mask = f == 3 ? 0x10000u : 0;
        return f == 3;
      }
      switch (f) {
        case 0: value = uint32_t(s.base) & 0xfffff000u; break;
        case 1: value = uint32_t(s.base >> 32); break;
        case 2: value = s.size; break;
        case 3: value = s.cqid | (s.prio << 8) | (1u << 16); break;
        case 4: value = s.tail; break;
        case 5: value = s.ihead; break;
        case 6: value = s.chead; break;
        default: value = s.outstanding; break;
      }
      return true;
    }
    const Cq& c = cq[q];
    if (!c.exists) {
      value = 0;
      mask = f == 3 ? 0x10000u : 0;
      return f == 3;
    }
    switch (f) {
      case 0: value = uint32_t(c.base) & 0xfffff000u; break;
      case 1: value = uint32_t(c.base >> 32); break;
      case 2: value = c.size; break;
      case 3: value = c.vector | (uint32_t(c.ien) << 8) | (1u << 16); break;
      case 4: value = c.head; break;
      case 5: value = c.tail; break;
      case 6: value = uint32_t(c.phase) | (uint32_t(c.waiting) << 1); break;
      default: value = uint32_t(c.inflight); break;
    }
    return true;
  }

  void rb_read(bool is_cq, unsigned q, unsigned f) {
    Op op;
    op.chan = CH_RB;
    op.payload = Bits(L_RB.width);
    op.payload.set(L_RB, "write", 0);
    op.payload.set(L_RB, "addr", table_addr(is_cq, q, f));
    op.payload.set(L_RB, "strb", 0xf);
    op.keys = {is_cq ? cq_key(q) : sq_key(q)};
    op.on_accept = [this, is_cq, q, f] {
      RbExp e{};
      e.err = 0;
      e.check_data = field_value(is_cq, q, f, e.data, e.mask);
      char name[48];
      std::snprintf(name, sizeof name, "%s %u field %u", is_cq ? "CQ" : "SQ", q, f);
      e.what = name;
      rb_exp.push_back(e);
    };
    pending_ops[CH_RB].push_back(op);
  }

  void rb_write(bool is_cq, unsigned q, unsigned f, uint32_t data, int err) {
    Op op;
    op.chan = CH_RB;
    op.payload = Bits(L_RB.width);
    op.payload.set(L_RB, "write", 1);
    op.payload.set(L_RB, "addr", table_addr(is_cq, q, f));
    op.payload.set(L_RB, "wdata", data);
    op.payload.set(L_RB, "strb", 0xf);
    op.keys = {is_cq ? cq_key(q) : sq_key(q)};
    op.on_accept = [this, is_cq, q, f, data, err] {
      RbExp e{};
      e.err = err;
      char name[48];
      std::snprintf(name, sizeof name, "write %s %u field %u", is_cq ? "CQ" : "SQ", q, f);
      e.what = name;
      rb_exp.push_back(e);
      // Clearing exists deletes the queue
      if (f == 3 && !(data & 0x10000u)) {
        if (is_cq) {
          cq[q].exists = false;
        } else {
          sq[q].exists = false;
        }
      }
    };
    pending_ops[CH_RB].push_back(op);
  }

  void read_all_fields(bool is_cq, unsigned q) {
    for (unsigned f = 0; f < 8; f++) rb_read(is_cq, q, f);
  }

  // ----------------------------------------------------------------
  // Admin queue load at enable
  // ----------------------------------------------------------------
  void admin_load(uint32_t asqs, uint32_t acqs, uint64_t sq_base, uint64_t cq_base) {
    aqa = (acqs << 12) | asqs;
    asq = sq_base;
    acq = cq_base;
    adm_load = true;
    adm_done_seen = false;
    int guard = 0;
    while (adm_load) {
      step();
      if (++guard > 200) {
        run.error("adm_load_done_o never rose");
        run.finish();
      }
    }
    Sq& s = sq[0];
    s = Sq();
    s.exists = true;
    s.base = sq_base;
    s.size = asqs;
    s.cqid = 0;
    s.prio = 0;
    Cq& c = cq[0];
    c = Cq();
    c.exists = true;
    c.base = cq_base;
    c.size = acqs;
    c.vector = 0;
    c.ien = true;
    global_change = run.cycle;
    cycles(4);
  }

  uint64_t random_base() { return (run.rand() & 0x0000ffffffffffffull) & ~0xfffull; }

  void clear() {
    drive_idle();
    dut->clr_i = 1;
    dut->clk_i = 0;
    dut->eval();
    dut->clk_i = 1;
    dut->eval();
    dut->clr_i = 0;
    run.cycle++;
    model_clear();
  }
};

// ------------------------------------------------------------------
// Harness as tn_sqf, tn_cq and the host, for the random tests
// ------------------------------------------------------------------
struct Traffic {
  Bench& b;
  Run& run;
  struct Fetch {
    unsigned q, count;
    uint64_t ready_at;
  };
  std::deque<Fetch> fetches[NQ];  // per SQ, in reserve order
  int fetch_slots = 16;
  std::deque<unsigned> to_post[NQ];   // per CQ, SQs of fetched commands
  std::deque<unsigned> parked[NQ];    // per CQ
  bool drain_ready[NQ] = {};
  std::deque<std::pair<unsigned, bool>> post_wait;  // CQ, drain post in flight
  unsigned posts_ok = 0, posts_full = 0;
  bool grant_open[NQ] = {};
  int db_percent = 20, grant_percent = 30, post_percent = 30, head_percent = 10;
  int rb_percent = 5, bad_db_percent = 1;

  int queues = NQ;

  Traffic(Bench& bench, int used) : b(bench), run(bench.run), queues(std::min(used, NQ)) {}

  int outstanding_fetches() const {
    int n = 0;
    for (int q = 0; q < NQ; q++) n += int(fetches[q].size());
    return n;
  }

  void tick() {
    // Reserve replies become fetches
    while (!b.rsv_seen.empty()) {
      auto r = b.rsv_seen.front();
      b.rsv_seen.pop_front();
      grant_open[r.first.qid] = false;
      if (r.second > 0) fetches[r.first.qid].push_back({r.first.qid, r.second, run.cycle + run.range(4, 60)});
    }
    while (!b.cqp_ok_seen.empty()) {
      bool ok = b.cqp_ok_seen.front();
      b.cqp_ok_seen.pop_front();
      auto pw = post_wait.front();
      post_wait.pop_front();
      unsigned c = pw.first;
      unsigned s = pw.second ? parked[c].front() : to_post[c].front();
      if (pw.second) {
        parked[c].pop_front();
      } else {
        to_post[c].pop_front();
      }
      if (ok) {
        posts_ok++;
        b.sqh(s, false);
        b.sqh(s, true);
      } else {
        posts_full++;
        parked[c].push_back(s);
        drain_ready[c] = false;
      }
      b.set_parked(c, !parked[c].empty());
    }

    // Grant one pending SQ, as tn_arb would
    Bits pend = from_port(b.dut->sq_pending_o, NQ);
    if (run.chance(grant_percent) && b.pending_ops[CH_GRANT].empty() &&
        outstanding_fetches() < fetch_slots) {
      int start = int(run.range(0, NQ - 1));
      for (int i = 0; i < NQ; i++) {
        int q = (start + i) % NQ;
        if (pend.bit(q) && !grant_open[q] && b.sq[q].exists) {
          grant_open[q] = true;
          b.grant(q, unsigned(run.range(0, 15)), unsigned(run.range(1, MAX_FETCH)));
          break;
        }
      }
    }

    // Fetch done in fetch order per SQ
    for (int q = 0; q < NQ; q++) {
      if (!fetches[q].empty() && fetches[q].front().ready_at <= run.cycle &&
          b.pending_ops[CH_FDONE].size() < 2) {
        Fetch f = fetches[q].front();
        fetches[q].pop_front();
        b.fdone(q, f.count);
        for (unsigned i = 0; i < f.count; i++) to_post[b.sq[q].cqid].push_back(q);
      }
    }

    // Completions, parking and drain
    if (run.chance(post_percent) && b.pending_ops[CH_CQP].size() < 2) {
      int start = int(run.range(0, NQ - 1));
      for (int i = 0; i < NQ; i++) {
        int c = (start + i) % NQ;
        unsigned busy = 0;
        for (auto& pw : post_wait) busy += pw.first == unsigned(c);
        if (busy) continue;
        if (!parked[c].empty() && drain_ready[c]) {
          post_wait.push_back({unsigned(c), true});
          b.post(c, true);
          break;
        }
        if (parked[c].empty() && !to_post[c].empty()) {
          post_wait.push_back({unsigned(c), false});
          b.post(c, false);
          break;
        }
      }
    }

    // Host side
    if (run.chance(db_percent)) {
      int q = int(run.range(0, queues - 1));
      Sq& s = b.sq[q];
      if (s.exists) {
        uint32_t host_out = (s.tail + s.entries() - s.chead) % s.entries();
        uint32_t space = s.size - host_out;
        if (space > 0) b.doorbell(false, q, (s.tail + run.range(1, std::min<uint32_t>(space, 20))) % s.entries());
      }
    }
    if (run.chance(head_percent)) {
      int c = int(run.range(0, queues - 1));
      Cq& q = b.cq[c];
      if (q.exists && q.used() > 0) b.doorbell(true, c, (q.head + run.range(1, q.used())) % q.entries());
    }
    if (run.chance(bad_db_percent)) {
      int q = int(run.range(0, queues));
      bool is_cq = run.chance(50);
      uint32_t size = is_cq ? b.cq[q].size : b.sq[q].size;
      b.doorbell(is_cq, q, uint32_t(run.range(size + 1, 0xffff)));
    }
    if (run.chance(rb_percent)) b.rb_read(run.chance(50), unsigned(run.range(0, queues - 1)), unsigned(run.range(0, 7)));
  }
};

// ------------------------------------------------------------------
// Tests
// ------------------------------------------------------------------
static void setup_queues(Bench& b, int pairs, uint32_t sq_size, uint32_t cq_size) {
  b.admin_load(31, 31, b.random_base(), b.random_base());
  for (int q = 1; q <= pairs && q < NQ; q++) {
    b.create_cq(q, b.random_base(), cq_size, q % NQ, true);
    b.create_sq(q, b.random_base(), sq_size, q, unsigned(q % 4));
  }
  b.settle();
}

// Reserve one grant and return the count the DUT gave
static unsigned grant_and_reserve(Bench& b, unsigned q, unsigned max_count) {
  b.rsv_seen.clear();
  b.grant(q, q & 15, max_count);
  b.settle();
  if (b.rsv_seen.empty()) {
    b.run.error("no reserve reply");
    return 0;
  }
  return b.rsv_seen.back().second;
}

// Commands in flight on an SQ, so that posts have something to complete
static void reserve_n(Bench& b, unsigned q, unsigned n) {
  unsigned got = 0;
  for (int tries = 0; got < n && tries < 16; tries++)
    got += grant_and_reserve(b, q, std::min(8u, n - got));
  CHECK(b.run, got == n, "reserved %u of %u entries on SQ %u", got, n, q);
}

static void test_db_basic(Bench& b) {
  setup_queues(b, 4, 255, 63);
  b.read_all_fields(false, 0);
  b.read_all_fields(true, 0);
  for (int q = 1; q <= 4 && q < NQ; q++) {
    b.doorbell(false, q, uint32_t(q * 3));
    b.doorbell(false, q, uint32_t(q * 3));
  }
  b.settle();
  for (int q = 0; q <= 4 && q < NQ; q++) {
    b.read_all_fields(false, q);
    b.read_all_fields(true, q);
  }
  b.settle();

  // Doorbells are ignored while the controller is not ready
  b.rdy = false;
  b.doorbell(false, 1, 7);
  b.doorbell(true, 7, 7);
  b.settle();
  b.rdy = true;
  b.rb_read(false, 1, 4);
  b.settle();
  CHECK(b.run, b.dberr_count == 0, "unexpected dberr count %d", b.dberr_count);
}

static void test_db_errors(Bench& b) {
  setup_queues(b, 2, 15, 7);
  int unused = NQ > 5 ? 5 : NQ - 1;
  b.doorbell(false, unused, 1);
  b.doorbell(true, unused, 1);
  b.doorbell(false, 1, 16);
  b.doorbell(false, 1, 0xffff);
  b.doorbell(true, 1, 8);
  b.doorbell(true, 1, 3);  // head past the tail of an empty CQ
  b.settle();
  CHECK(b.run, b.dberr_count == 6, "dberr count %d expected 6", b.dberr_count);

  // Head within posted entries is valid, one past the tail is not
  b.doorbell(false, 1, 4);
  b.settle();
  reserve_n(b, 1, 4);
  for (int i = 0; i < 4; i++) b.post(1, false);
  b.settle();
  // Tail is 4: 5 is past it, 1 would pass the tail once the head is at 2, and 0 once it is at 4
  b.doorbell(true, 1, 5);
  b.doorbell(true, 1, 2);
  b.doorbell(true, 1, 1);
  b.doorbell(true, 1, 4);
  b.doorbell(true, 1, 0);
  b.settle();
  CHECK(b.run, b.dberr_count == 9, "dberr count %d expected 9", b.dberr_count);
  for (int q = 0; q <= 2; q++) {
    b.read_all_fields(false, q);
    b.read_all_fields(true, q);
  }
  b.settle();
}


static void test_reserve_limits(Bench& b) {
  setup_queues(b, 3, 255, 255);

  // Grant count, then entries available
  b.doorbell(false, 1, 20);
  b.settle();
  CHECK(b.run, grant_and_reserve(b, 1, 8) == 8, "grant limit");
  CHECK(b.run, grant_and_reserve(b, 1, 3) == 3, "grant limit 3");
  CHECK(b.run, grant_and_reserve(b, 1, 8) == 8, "grant limit again");
  CHECK(b.run, grant_and_reserve(b, 1, 8) == 1, "entries available");
  CHECK(b.run, grant_and_reserve(b, 1, 8) == 0, "nothing available");

  // Issue head 60 leaves 4 entries in the 4 KiB page
  b.fdone(1, 8);
  b.fdone(1, 3);
  b.fdone(1, 8);
  b.fdone(1, 1);
  b.doorbell(false, 1, 70);
  b.settle();
  for (int i = 0; i < 5; i++) CHECK(b.run, grant_and_reserve(b, 1, 8) == 8, "page step %d", i);
  CHECK(b.run, grant_and_reserve(b, 1, 8) == 4, "page end");
  CHECK(b.run, grant_and_reserve(b, 1, 8) == 6, "after page end");

  // Wrap point on a 12-entry SQ
  b.create_cq(4 % NQ, b.random_base(), 255, 4 % NQ, true);
  b.create_sq(4 % NQ, b.random_base(), 11, 4 % NQ, 2);
  b.settle();
  unsigned q = 4 % NQ;
  b.doorbell(false, q, 10);
  b.settle();
  CHECK(b.run, grant_and_reserve(b, q, 8) == 8, "wrap prep");
  b.fdone(q, 8);
  b.doorbell(false, q, 3);
  b.settle();
  CHECK(b.run, grant_and_reserve(b, q, 8) == 4, "wrap point");
  CHECK(b.run, grant_and_reserve(b, q, 8) == 3, "after wrap");

  // CQ 5 has 4 entries (3 usable), so at most 10 commands in flight
  b.create_cq(5 % NQ, b.random_base(), 3, 5 % NQ, false);
  b.create_sq(6 % NQ, b.random_base(), 255, 5 % NQ, 1);
  b.settle();
  q = 6 % NQ;
  unsigned c = 5 % NQ;
  b.doorbell(false, q, 100);
  b.settle();
  CHECK(b.run, grant_and_reserve(b, q, 8) == 8, "room prep");
  CHECK(b.run, grant_and_reserve(b, q, 8) == 2, "room limit");
  CHECK(b.run, grant_and_reserve(b, q, 8) == 0, "room exhausted");
  b.post(c, false);
  b.post(c, false);
  b.settle();
  CHECK(b.run, grant_and_reserve(b, q, 8) == 0, "posts do not add room");
  b.doorbell(true, c, 2);
  b.settle();
  CHECK(b.run, grant_and_reserve(b, q, 8) == 2, "head doorbell adds room");
  b.rb_read(true, c, 7);
  b.settle();
  b.read_all_fields(false, 1);
  b.read_all_fields(false, q);
  b.settle();
}

static void set_gates(Bench& b, bool fetch, bool admin_tags, bool io_tags) {
  b.fetch_en = fetch;
  b.admin_tag_avail = admin_tags;
  b.io_tag_avail = io_tags;
  b.global_change = b.run.cycle;
}

// Settle after a change of the gates, which the vectors follow
static void regate(Bench& b, bool fetch, bool admin_tags, bool io_tags) {
  set_gates(b, fetch, admin_tags, io_tags);
  b.settle();
}

static void test_granted_bit(Bench& b) {
  setup_queues(b, 2, 63, 63);
  b.doorbell(false, 1, 5);
  b.settle();
  Bits pend = from_port(b.dut->sq_pending_o, NQ);
  CHECK(b.run, pend.bit(1), "SQ 1 not pending after doorbell");
  b.grant(1, 0, NO_RESERVE);
  b.cycles(int(LAG) * 2);
  pend = from_port(b.dut->sq_pending_o, NQ);
  CHECK(b.run, !pend.bit(1), "SQ 1 pending while granted");
  CHECK(b.run, from_port(b.dut->sq_waiting_o, NQ).bit(1), "SQ 1 not waiting while granted");

  // Fetch stop and an empty pool also end the wait
  regate(b, false, true, true);
  regate(b, true, true, false);
  regate(b, true, true, true);

  // A zero-count reply still clears the granted bit
  b.reserve(1, 2, 0);
  b.settle();
  pend = from_port(b.dut->sq_pending_o, NQ);
  CHECK(b.run, pend.bit(1), "SQ 1 not pending after zero-count reserve reply");
  CHECK(b.run, !from_port(b.dut->sq_waiting_o, NQ).bit(1), "SQ 1 still waiting after its reserve reply");
  regate(b, false, true, true);
  b.fetch_en = true;
  b.admin_tag_avail = false;
  b.io_tag_avail = false;
  b.global_change = b.run.cycle;
  b.doorbell(false, 0, 3);
  b.settle();
  regate(b, true, true, false);
  regate(b, true, true, true);
}

// The admin SQ and SQ 1 each hold a grant with no reserve sent yet
static void test_admin_wait_tags(Bench& b) {
  auto expect = [&b](bool pend0, bool wait0, bool wait1, const char* when) {
    Bits pend = from_port(b.dut->sq_pending_o, NQ);
    Bits wait = from_port(b.dut->sq_waiting_o, NQ);
    CHECK(b.run, pend.bit(0) == pend0, "sq_pending[0] is %d %s", int(pend.bit(0)), when);
    CHECK(b.run, wait.bit(0) == wait0, "sq_waiting[0] is %d %s", int(wait.bit(0)), when);
    CHECK(b.run, wait.bit(1) == wait1, "sq_waiting[1] is %d %s", int(wait.bit(1)), when);
  };

  setup_queues(b, 1, 63, 63);
  b.doorbell(false, 0, 5);
  b.doorbell(false, 1, 5);
  b.settle();
  b.grant(0, 0, NO_RESERVE);
  b.grant(1, 1, NO_RESERVE);
  b.settle();
  expect(false, true, true, "with both grants out");

  // An empty admin pool leaves the admin SQ waiting, an empty I/O pool does not
  regate(b, true, false, true);
  expect(false, true, true, "with the admin pool empty");
  regate(b, true, true, false);
  expect(false, true, false, "with the I/O pool empty");
  regate(b, true, false, false);
  expect(false, true, false, "with both pools empty");

  // Fetch stop still ends the wait
  regate(b, false, false, true);
  expect(false, false, false, "with fetch stopped");
  regate(b, true, false, true);
  expect(false, true, true, "after fetch restarts");

  // The reply ends the wait, and a pool still empty keeps the SQ out of the pending vector
  b.reserve(0, 0, 2);
  b.settle();
  expect(false, false, true, "after a reply that left the admin pool empty");
  regate(b, true, true, true);
  expect(true, false, true, "once an admin tag is free");
  b.reserve(1, 1, 0);
  b.settle();
  expect(true, false, false, "after both replies");
}

// Both vector bits of one SQ, checked in every cycle for a while
static void watch_bits(Bench& b, unsigned q, bool pending, bool waiting, int cycles, const char* what) {
  for (int i = 0; i < cycles; i++) {
    bool pend = from_port(b.dut->sq_pending_o, NQ).bit(q);
    bool wait = from_port(b.dut->sq_waiting_o, NQ).bit(q);
    CHECK(b.run, pend == pending && wait == waiting, "%s: SQ %u pending %d waiting %d, expected %d and %d", what, q,
          pend, wait, pending, waiting);
    if (pend != pending || wait != waiting) return;
    b.step();
  }
}

// The admin pool serves only the admin SQ, so while its grant waits an empty pool
// means that grant holds the last admin tags. The admin SQ must stay in the waiting
// vector then, or a weighted round robin arbiter moves on to an I/O class. Fetch stop
// still ends its wait, and the I/O SQs still leave with their own pool.
static void test_admin_wait(Bench& b) {
  constexpr int HOLD = 4 * int(LAG);

  setup_queues(b, 2, 63, 63);
  b.doorbell(false, 0, 6);
  b.doorbell(false, 1, 6);
  b.settle();
  watch_bits(b, 0, true, false, 1, "admin SQ rung");
  b.grant(0, 0, NO_RESERVE);
  b.grant(1, 1, NO_RESERVE);
  b.settle();
  watch_bits(b, 0, false, true, 1, "admin SQ granted");
  watch_bits(b, 1, false, true, 1, "SQ 1 granted");

  // Admin pool empty, from its first cycle
  set_gates(b, true, false, true);
  watch_bits(b, 0, false, true, HOLD, "admin pool empty while its grant waits");
  watch_bits(b, 1, false, true, 1, "admin pool empty, SQ 1 granted");

  // I/O pool empty as well
  set_gates(b, true, false, false);
  b.settle();
  watch_bits(b, 1, false, false, 1, "I/O pool empty while SQ 1 waits");
  watch_bits(b, 0, false, true, HOLD, "both pools empty while the admin grant waits");

  // Fetch stop ends the wait, and the admin SQ returns with fetch
  set_gates(b, false, false, false);
  b.settle();
  watch_bits(b, 0, false, false, HOLD, "fetch stopped while the admin grant waits");
  set_gates(b, true, false, false);
  b.settle();
  watch_bits(b, 0, false, true, HOLD, "fetch back while the admin grant waits");

  // The reply ends the wait, and with the pool still empty the SQ is not pending
  b.reserve(0, 0, 4);
  b.settle();
  CHECK(b.run, !b.rsv_seen.empty() && b.rsv_seen.back().second == 4, "admin reserve did not give 4 entries");
  watch_bits(b, 0, false, false, HOLD, "admin reply with the pool empty");
  set_gates(b, true, true, false);
  b.settle();
  watch_bits(b, 0, true, false, 1, "admin pool refilled");

  // SQ 1 waits again once its pool is back, and its reply ends that
  set_gates(b, true, true, true);
  b.settle();
  watch_bits(b, 1, false, true, 1, "I/O pool refilled while SQ 1 waits");
  b.reserve(1, 1, 8);
  b.settle();
  watch_bits(b, 1, false, false, 1, "SQ 1 reply took its last entries");
  CHECK(b.run, grant_and_reserve(b, 0, 8) == 2, "admin SQ did not give its last 2 entries");
}

static void test_fdone_sqh(Bench& b) {
  setup_queues(b, 2, 127, 127);
  b.doorbell(false, 1, 30);
  b.settle();
  unsigned a = grant_and_reserve(b, 1, 8);
  unsigned c = grant_and_reserve(b, 1, 8);
  b.sqh(1, false);
  b.settle();
  b.fdone(1, a);
  b.sqh(1, false);
  b.fdone(1, c);
  b.sqh(1, false);
  b.settle();
  b.read_all_fields(false, 1);
  b.settle();

  // Outstanding drops by one per decrement, and a read leaves it alone
  for (unsigned i = 0; i < a; i++) {
    b.post(1, false);
    b.sqh(1, false);
    b.sqh(1, true);
  }
  b.settle();
  b.read_all_fields(false, 1);
  b.read_all_fields(true, 1);
  b.settle();
}

static void test_cq_post(Bench& b) {
  setup_queues(b, 2, 127, 3);
  b.doorbell(false, 1, 60);
  b.settle();
  reserve_n(b, 1, 6);
  for (unsigned i = 0; i < 6; i++) b.fdone(1, 1);

  // Three posts fill a four-entry CQ, the fourth sets waiting
  for (int i = 0; i < 4; i++) b.post(1, false);
  b.settle();
  b.read_all_fields(true, 1);
  b.settle();
  CHECK(b.run, b.cq[1].waiting, "model did not see the CQ full");

  // The head doorbell clears waiting and sends one drain event
  b.set_parked(1, true);
  b.doorbell(true, 1, 2);
  b.settle();
  CHECK(b.run, b.drain_count == 1, "drain events %d expected 1", b.drain_count);
  b.post(1, true);
  b.set_parked(1, false);
  b.post(1, false);
  b.post(1, false);
  b.settle();
  b.read_all_fields(true, 1);
  b.settle();
  b.doorbell(true, 1, 3);
  b.settle();
  CHECK(b.run, b.drain_count == 2, "drain events %d expected 2", b.drain_count);
  b.post(1, true);
  b.settle();

  // Phase flips at each wrap
  b.doorbell(true, 1, b.cq[1].tail);
  b.settle();
  reserve_n(b, 1, 9);
  for (int round = 0; round < 3; round++) {
    for (int i = 0; i < 3; i++) b.post(1, false);
    b.settle();
    b.doorbell(true, 1, b.cq[1].tail);
    b.settle();
  }
  b.read_all_fields(true, 1);
  b.settle();

  // Drain events wait for drain_ready
  reserve_n(b, 1, 4);
  b.drain_ready_percent = 0;
  for (int i = 0; i < 4; i++) b.post(1, false);
  b.settle();
  b.doorbell(true, 1, b.cq[1].tail);
  for (int i = 0; i < 40; i++) b.step();
  CHECK(b.run, b.drain_count == 2, "drain taken without drain_ready");
  b.drain_ready_percent = 60;
  b.settle();
  CHECK(b.run, b.drain_count == 3, "drain events %d expected 3", b.drain_count);
  b.post(1, true);
  b.settle();
  b.read_all_fields(true, 1);
  b.read_all_fields(false, 1);
  b.settle();
}

// A full CQ takes its own SQs out of the pending vector and leaves the others alone
// SQs blocked on a full CQ stay out of the vector while another CQ is freed
static void test_release_own_cq(Bench& b) {
  const unsigned on_a[] = {1, 2}, on_b[] = {3, 4};
  b.admin_load(15, 15, b.random_base(), b.random_base());
  b.create_cq(1, b.random_base(), 3, 1, true);
  b.create_cq(2, b.random_base(), 3, 2, true);
  for (unsigned q : on_a) b.create_sq(q, b.random_base(), 63, 1, 0);
  for (unsigned q : on_b) b.create_sq(q, b.random_base(), 63, 2, 0);
  b.settle();

  // Fill both CQs, then one more post each sets the waiting bit
  b.doorbell(false, 1, 3);
  b.doorbell(false, 3, 3);
  b.settle();
  reserve_n(b, 1, 3);
  reserve_n(b, 3, 3);
  for (int i = 0; i < 3; i++) {
    b.post(1, false);
    b.post(2, false);
  }
  b.settle();
  b.post(1, false);
  b.post(2, false);
  b.settle();

  // Each SQ gets work, and its first reserve comes back empty
  for (unsigned q = 1; q <= 4; q++) b.doorbell(false, q, 8);
  b.settle();
  for (unsigned q = 1; q <= 4; q++) {
    if (from_port(b.dut->sq_pending_o, NQ).bit(q)) {
      unsigned n = grant_and_reserve(b, q, 8);
      CHECK(b.run, n == 0, "SQ %u reserved %u entries on a full CQ", q, n);
    }
  }
  Bits pend = from_port(b.dut->sq_pending_o, NQ);
  for (unsigned q = 1; q <= 4; q++) CHECK(b.run, !pend.bit(q), "SQ %u pending on a full CQ", q);

  // The host frees CQ 2. SQs 3 and 4 come back, and SQs 1 and 2 stay out.
  b.doorbell(true, 2, 3);
  b.settle();
  for (int i = 0; i < 60; i++) {
    b.step();
    pend = from_port(b.dut->sq_pending_o, NQ);
    for (unsigned q : on_a)
      CHECK(b.run, !pend.bit(q), "SQ %u on full CQ 1 pending again after CQ 2 was freed", q);
    for (unsigned q : on_b) CHECK(b.run, pend.bit(q), "SQ %u not pending after CQ 2 was freed", q);
  }
  CHECK(b.run, grant_and_reserve(b, 3, 8) == 5, "SQ 3 not served after CQ 2 was freed");

  // Two parked lists empty in one cycle, and the SQs of both CQs return
  b.create_cq(3, b.random_base(), 15, 3, true);
  b.create_cq(4, b.random_base(), 15, 4, true);
  b.create_sq(5, b.random_base(), 63, 3, 0);
  b.create_sq(6, b.random_base(), 63, 4, 0);
  b.settle();
  b.set_parked(3, true);
  b.set_parked(4, true);
  b.doorbell(false, 5, 2);
  b.doorbell(false, 6, 2);
  b.settle();
  for (unsigned q = 5; q <= 6; q++)
    if (from_port(b.dut->sq_pending_o, NQ).bit(q))
      CHECK(b.run, grant_and_reserve(b, q, 8) == 0, "SQ %u reserved entries on a parked CQ", q);
  b.set_parked(3, false);
  b.set_parked(4, false);
  b.settle();
  pend = from_port(b.dut->sq_pending_o, NQ);
  for (unsigned q = 5; q <= 6; q++) CHECK(b.run, pend.bit(q), "SQ %u not pending after its CQ drained", q);

  // Then CQ 1, and its SQs return
  b.doorbell(true, 1, 3);
  b.settle();
  pend = from_port(b.dut->sq_pending_o, NQ);
  for (unsigned q : on_a) CHECK(b.run, pend.bit(q), "SQ %u not pending after CQ 1 was freed", q);
}

static void test_cq_blocked(Bench& b) {
  b.admin_load(15, 15, b.random_base(), b.random_base());
  b.create_cq(1, b.random_base(), 3, 1, true);
  b.create_cq(2, b.random_base(), 63, 2, true);
  b.create_sq(1, b.random_base(), 63, 1, 0);
  b.create_sq(2, b.random_base(), 63, 1, 0);
  b.create_sq(3, b.random_base(), 63, 2, 0);
  b.settle();
  b.doorbell(false, 1, 4);
  b.settle();
  reserve_n(b, 1, 4);
  for (int i = 0; i < 4; i++) b.post(1, false);
  b.settle();
  b.set_parked(1, true);

  b.doorbell(false, 2, 5);
  b.doorbell(false, 3, 5);
  b.settle();
  Bits pend = from_port(b.dut->sq_pending_o, NQ);
  if (pend.bit(2)) {
    unsigned n = grant_and_reserve(b, 2, 8);
    CHECK(b.run, n == 0, "SQ 2 fetched %u entries while its CQ is full", n);
  }
  for (int i = 0; i < 60; i++) {
    b.step();
    pend = from_port(b.dut->sq_pending_o, NQ);
    CHECK(b.run, !pend.bit(2), "SQ 2 pending again while CQ 1 is still full");
    if (pend.bit(2)) break;
  }
  CHECK(b.run, grant_and_reserve(b, 3, 8) == 5, "SQ 3 on another CQ not served");

  // The host frees the CQ, the parked entry drains and SQ 2 comes back
  b.doorbell(true, 1, 3);
  b.settle();
  b.post(1, true);
  b.set_parked(1, false);
  b.settle();
  pend = from_port(b.dut->sq_pending_o, NQ);
  CHECK(b.run, pend.bit(2), "SQ 2 not pending after CQ 1 drained");
  CHECK(b.run, grant_and_reserve(b, 2, 8) == 5, "SQ 2 not served after CQ 1 drained");
}

// Queues of 65,536 entries, where every doorbell value is in range and the
// issue head wraps from 65,535 to 0
static void test_max_size(Bench& b) {
  b.admin_load(15, 15, b.random_base(), b.random_base());
  b.create_cq(1, b.random_base(), 0xffff, 1, true);
  b.create_sq(1, b.random_base(), 0xffff, 1, 2);
  b.settle();
  b.valid_percent = 100;
  uint64_t total = 0;
  unsigned fidx = 0;
  while (total < 65536 + 100) {
    const Sq& s = b.sq[1];
    if ((s.tail + 65536 - s.ihead) % 65536 < 8) b.doorbell(false, 1, (s.ihead + 3000) % 65536);
    b.rsv_seen.clear();
    b.grant(1, fidx++ & 15, 8);
    for (int guard = 0; b.rsv_seen.empty(); guard++) {
      b.step();
      if (guard > 2000) {
        b.run.error("no reserve reply");
        b.run.finish();
      }
    }
    unsigned n = b.rsv_seen.front().second;
    if (n > 0) b.fdone(1, n);
    for (unsigned i = 0; i < n; i++) {
      b.post(1, false);
      b.sqh(1, true);
    }
    total += n;
    if (b.cq[1].used() > 60000) b.doorbell(true, 1, b.cq[1].tail);

    // Let the decrements through now and then, as a command holds a tag until it is posted
    if (fidx % 32 == 0) b.settle(0);
  }
  b.doorbell(true, 1, 0xffff);
  b.settle();
  b.read_all_fields(false, 1);
  b.read_all_fields(true, 1);
  b.settle();
  CHECK(b.run, b.dberr_count <= 1, "%d doorbells refused on 65,536-entry queues", b.dberr_count);
}

// The tables keep their contents through RAM retention while the unit is idle
static void test_retention(Bench& b) {
  setup_queues(b, 3, 63, 7);
  b.doorbell(false, 1, 20);
  b.doorbell(false, 2, 9);
  b.settle();
  reserve_n(b, 1, 8);
  for (int i = 0; i < 7; i++) b.post(1, false);
  b.settle();
  b.ret = true;
  b.cycles(100);
  b.ret = false;
  b.cycles(2);
  for (int q = 0; q <= 3; q++) {
    b.read_all_fields(false, q);
    b.read_all_fields(true, q);
  }
  b.settle();
  CHECK(b.run, grant_and_reserve(b, 2, 8) == 8, "SQ 2 lost its doorbell in retention");
  b.post(1, false);
  b.settle();
  b.doorbell(true, 1, 5);
  b.settle();
  CHECK(b.run, b.drain_count == 1, "drain events %d expected 1", b.drain_count);
}

// rst_ni in mid-traffic, then a doorbell in the first cycle after it
static void test_hard_reset(Bench& b) {
  setup_queues(b, 3, 63, 7);
  b.doorbell(false, 1, 20);
  b.doorbell(false, 2, 9);
  b.settle();
  b.grant(1, 0, 8);
  b.doorbell(false, 3, 9);
  b.rb_read(false, 2, 4);
  b.cycles(3);
  int before = b.dberr_count;
  b.reset();
  for (int c = 0; c < NQ; c++) b.parked_in[c] = false;
  b.valid_percent = 100;
  b.doorbell(false, 1, 3);
  b.settle();
  CHECK(b.run, b.dberr_count == before + 1, "doorbell after reset: %d dberr, expected 1",
        b.dberr_count - before);
  Bits pend = from_port(b.dut->sq_pending_o, NQ);
  for (int q = 0; q < NQ; q++) CHECK(b.run, !pend.bit(q), "SQ %d pending after reset", q);
  setup_queues(b, 2, 31, 31);
  b.doorbell(false, 2, 3);
  b.settle();
  CHECK(b.run, grant_and_reserve(b, 2, 8) == 3, "reserve after reset");
}

static void test_qop_status(Bench& b) {
  b.admin_load(15, 15, b.random_base(), b.random_base());
  unsigned c = 1, s = 2 % NQ;
  b.create_sq(s, b.random_base(), 31, c, 0);  // CQ missing
  b.create_cq(c, b.random_base(), 31, 1, true);
  b.create_cq(c, b.random_base(), 15, 2, false);  // exists
  b.create_sq(s, b.random_base(), 31, c, 3);
  b.create_sq(s, b.random_base(), 31, c, 1);  // exists
  b.create_sq(0, b.random_base(), 31, 0, 0);
  b.create_cq(0, b.random_base(), 31, 0, true);
  b.settle();
  b.read_all_fields(false, s);
  b.read_all_fields(true, c);
  b.settle();

  // Firmware delete, then the same queue again
  b.rb_write(false, s, 3, 0, 0);
  b.settle();
  b.doorbell(false, s, 1);
  b.settle();
  b.create_sq(s, b.random_base(), 7, c, 2);
  b.settle();
  b.read_all_fields(false, s);
  b.settle();
  CHECK(b.run, b.dberr_count == 1, "doorbell to a deleted SQ not reported");
}

static void test_rb_access(Bench& b) {
  setup_queues(b, 3, 63, 63);

  // Existing queues refuse BASE, SIZE and CFG writes
  for (unsigned f = 0; f < 3; f++) {
    b.rb_write(false, 1, f, 0x12345000u, 1);
    b.rb_write(true, 2, f, 0x12345000u, 1);
  }
  b.rb_write(false, 1, 3, (1u << 16) | 3, 1);
  b.settle();
  b.read_all_fields(false, 1);
  b.read_all_fields(true, 2);
  b.settle();

  // Read-only fields ignore writes without an error
  for (unsigned f = 4; f < 8; f++) {
    b.rb_write(false, 1, f, 0x55, 0);
    b.rb_write(true, 1, f, 0x55, 0);
  }
  b.settle();
  b.read_all_fields(false, 1);
  b.read_all_fields(true, 1);
  b.settle();

  // A queue that does not exist takes BASE and SIZE
  unsigned q = NQ > 7 ? 7 : 3;
  b.rb_write(false, q, 3, 0, -1);
  b.rb_write(false, q, 0, 0xabcde000u, 0);
  b.rb_write(false, q, 1, 0x00000012u, 0);
  b.rb_write(false, q, 2, 0x3f, 0);
  b.settle();
  b.rb_data_seen.clear();
  b.rb_read(false, q, 0);
  b.rb_read(false, q, 1);
  b.rb_read(false, q, 2);
  b.settle();
  if (b.rb_data_seen.size() == 3) {
    CHECK(b.run, (b.rb_data_seen[0] & 0xfffff000u) == 0xabcde000u, "BASE_LO of a free SQ not kept");
    CHECK(b.run, b.rb_data_seen[1] == 0x12u, "BASE_HI of a free SQ not kept");
    CHECK(b.run, (b.rb_data_seen[2] & 0xffff) == 0x3fu, "SIZE of a free SQ not kept");
  }

  // Delete a CQ and an SQ, then their doorbells are dropped
  b.rb_write(true, 3, 3, 0, 0);
  b.rb_write(false, 3, 3, 0, 0);
  b.settle();
  b.doorbell(false, 3, 1);
  b.doorbell(true, 3, 0);
  b.settle();
  CHECK(b.run, b.dberr_count == 2, "dberr count %d expected 2", b.dberr_count);
}

// Back-to-back operations of one channel on one queue
static void test_back_to_back(Bench& b) {
  setup_queues(b, 2, 255, 15);
  b.valid_percent = 100;
  for (int i = 1; i <= 6; i++) b.doorbell(false, 1, uint32_t(i * 5));
  b.doorbell(false, 1, 250);
  b.doorbell(false, 1, 40);
  b.settle();
  // A reserve needs a grant, so reserves of one SQ are one reply apart
  b.rsv_seen.clear();
  for (int i = 0; i < 5; i++) {
    b.grant(1, unsigned(i), 8);
    b.settle(0);
  }
  for (auto& r : b.rsv_seen)
    if (r.second > 0) b.fdone(1, r.second);
  for (int i = 0; i < 16; i++) b.post(1, false);
  b.settle();
  for (int i = 0; i < 8; i++) b.sqh(1, i & 1);
  b.doorbell(true, 1, 4);
  b.doorbell(true, 1, 9);
  b.doorbell(true, 1, 15);
  b.settle();
  for (int i = 0; i < 6; i++) b.post(1, true);
  b.settle();
  b.read_all_fields(false, 1);
  b.read_all_fields(true, 1);
  b.settle();
}

static void test_clear(Bench& b) {
  setup_queues(b, 3, 63, 63);
  b.doorbell(false, 1, 9);
  b.doorbell(false, 2, 9);
  b.settle();
  b.grant(1, 0, NO_RESERVE);
  b.cycles(3);
  b.clear();
  b.cycles(4);
  Bits pend = from_port(b.dut->sq_pending_o, NQ);
  for (int q = 0; q < NQ; q++) CHECK(b.run, !pend.bit(q), "SQ %d pending after clear", q);
  b.doorbell(false, 1, 2);
  b.doorbell(true, 0, 0);
  b.settle();
  CHECK(b.run, b.dberr_count == 2, "doorbells after clear: dberr count %d expected 2", b.dberr_count);
  b.read_all_fields(false, 1);
  b.read_all_fields(true, 0);
  b.settle();
  setup_queues(b, 2, 31, 31);
  b.doorbell(false, 2, 3);
  b.settle();
  CHECK(b.run, grant_and_reserve(b, 2, 8) == 3, "reserve after clear and reload");
}

static void test_random(Bench& b, int cycles, int pairs, uint32_t max_sq, uint32_t max_cq) {
  b.admin_load(unsigned(b.run.range(1, 63)), unsigned(b.run.range(1, 63)), b.random_base(), b.random_base());
  for (int q = 1; q <= pairs && q < NQ; q++) {
    b.create_cq(q, b.random_base(), uint32_t(b.run.range(1, max_cq)), unsigned(b.run.range(0, NQ - 1)),
                b.run.chance(70));
  }
  for (int q = 1; q <= pairs && q < NQ; q++) {
    unsigned cqid = unsigned(b.run.range(1, std::min(pairs, NQ - 1)));
    b.create_sq(q, b.random_base(), uint32_t(b.run.range(1, max_sq)), cqid, unsigned(b.run.range(0, 3)));
  }
  b.settle();
  b.valid_percent = int(b.run.range(40, 100));
  b.drain_ready_percent = int(b.run.range(30, 100));
  Traffic t(b, pairs + 1);
  b.each_cycle = [&t] { t.tick(); };
  int drains_before = 0;
  for (int i = 0; i < cycles; i++) {
    b.step();

    // A drain event lets the harness repost that CQ's parked entries
    if (b.drain_count != drains_before) {
      drains_before = b.drain_count;
      for (int c = 0; c < NQ; c++)
        if (!b.cq[c].waiting && !t.parked[c].empty()) t.drain_ready[c] = true;
    }
    if (b.run.chance(1) && b.run.chance(20)) {
      b.fetch_en = !b.fetch_en;
      b.global_change = b.run.cycle;
    }
    if (!b.fetch_en && b.run.chance(5)) {
      b.fetch_en = true;
      b.global_change = b.run.cycle;
    }
  }
  b.each_cycle = nullptr;
  b.fetch_en = true;
  b.settle();
  b.run.note("posts ok %u full %u drains %d dberr %d", t.posts_ok, t.posts_full, b.drain_count,
             b.dberr_count);
  for (int q = 0; q <= pairs && q < NQ; q++) {
    b.read_all_fields(false, q);
    b.read_all_fields(true, q);
  }
  b.settle();
  CHECK(b.run, t.posts_ok > 20, "random test made too little progress (%u posts)", t.posts_ok);
}

int main(int argc, char** argv) {
  Run run;
  run.test = "random_small";
  parse_args(run, argc, argv);
  Bench b(run, argc, argv);
  const std::string& t = run.test;
  if (t == "db_basic") {
    test_db_basic(b);
  } else if (t == "db_errors") {
    test_db_errors(b);
  } else if (t == "reserve_limits") {
    test_reserve_limits(b);
  } else if (t == "granted_bit") {
    test_granted_bit(b);
  } else if (t == "admin_wait_tags") {
    test_admin_wait_tags(b);
  } else if (t == "admin_wait") {
    test_admin_wait(b);
  } else if (t == "fdone_sqh") {
    test_fdone_sqh(b);
  } else if (t == "cq_post") {
    test_cq_post(b);
  } else if (t == "release_own_cq") {
    test_release_own_cq(b);
  } else if (t == "cq_blocked") {
    test_cq_blocked(b);
  } else if (t == "max_size") {
    test_max_size(b);
  } else if (t == "retention") {
    test_retention(b);
  } else if (t == "hard_reset") {
    test_hard_reset(b);
  } else if (t == "qop_status") {
    test_qop_status(b);
  } else if (t == "rb_access") {
    test_rb_access(b);
  } else if (t == "back_to_back") {
    test_back_to_back(b);
  } else if (t == "clear") {
    test_clear(b);
  } else if (t == "random_small") {
    test_random(b, 20000, 3, 15, 3);
  } else if (t == "random_wide") {
    test_random(b, 30000, std::min(NQ - 1, 40), 300, 40);
  } else if (t == "random_gated") {
    b.gate = true;
    test_random(b, 30000, 12, 100, 12);
  } else {
    run.error("unknown test %s", t.c_str());
  }
  run.finish();
}
