// tn_sqf unit testbench: SQE reads, hand-off to tn_cmd and failed reads
#include <algorithm>
#include <set>

#include "Vtn_sqf.h"
#include "tb.h"

static const Layout L_GRANT{{"qid", 8}, {"count", 4}};
static const Layout L_RSV{{"qid", 8}, {"fidx", 4}, {"max_count", 4}};
static const Layout L_RSP{{"qid", 8}, {"fidx", 4}, {"count", 4}, {"head", 16}, {"addr", 64}, {"cqid", 8}};
static const Layout L_FDONE{{"qid", 8}, {"count", 4}};
static const Layout L_HRD{{"addr", 64}, {"len", 4}, {"ctx", 16}};
static const Layout L_BEAT{{"data", 256}, {"ctx", 16}, {"last", 1}, {"resp", 2}};
static const Layout L_SQE{{"tag", 10}, {"sqid", 8}, {"seq", 16}, {"sqe", 512}};
static const Layout L_CINFO{{"tag", 10}, {"sqid", 8}, {"cqid", 8}, {"cid", 16}, {"seq", 16}};

constexpr unsigned NUM_TAGS = 1024;
constexpr unsigned ADMIN_TAGS = 16;
constexpr unsigned MAX_FETCH = 8;
constexpr int HRESP_OK = 0, HRESP_POISON = 1, HRESP_UR = 2, HRESP_CA = 3;

// Reply plan counts: REPLY_FULL takes the reserve's max_count, and REPLY_EMPTY answers with count 0
constexpr unsigned REPLY_FULL = 0, REPLY_EMPTY = 16;

// With tn_cmd ready, the first SQE of a read is presented this many cycles after its last
// beat is taken, as the design document of tn_sqf gives it
constexpr uint64_t FIRST_SQE_LATENCY = 3;

static uint32_t sqe_dword(unsigned serial, unsigned entry, unsigned dword) {
  uint64_t x = (uint64_t(serial) << 20 | entry << 8 | dword) * 0x9e3779b97f4a7c15ull;
  return uint32_t(x ^ (x >> 29));
}

// One fetch, from the reserve reply to its fetch-done
struct Fetch {
  unsigned serial = 0;
  unsigned qid = 0, cqid = 0, count = 0, fidx = 0;
  uint64_t addr = 0;
  std::vector<unsigned> cid;
  std::set<unsigned> bad_beats;
  std::vector<int> resp;  // per beat, from the test
  bool read_seen = false;
  unsigned beats_sent = 0, beats_taken = 0;
  bool arrived = false, failed = false, fdone = false;
  uint64_t last_beat_cycle = 0;
  unsigned handed = 0;
  uint64_t ready_at = 0;
};

// Plan for the next reserve replies, in reserve order
struct ReplyPlan {
  unsigned count = REPLY_FULL;
  std::vector<int> resp;
};

struct Bench {
  Run& run;
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vtn_sqf> dut;

  // Arbiter side
  std::deque<std::pair<unsigned, unsigned>> grants;  // qid, count
  bool grant_held = false;

  // Queue table side: reserves waiting for their reply
  struct Reserve {
    unsigned qid, fidx, max_count;
    uint64_t due;
  };
  std::deque<Reserve> reserves;
  std::deque<ReplyPlan> plans;
  std::map<unsigned, uint64_t> sq_next_addr;
  std::vector<unsigned> max_counts;  // max_count of every reserve, in order

  // Host side
  std::vector<Fetch> fetches;
  std::map<unsigned, int> by_fidx;  // fetch table entry to listed fetch
  std::deque<int> read_order;       // fetches whose read was taken, waiting for beats
  int beat_fetch = -1;              // fetch of the beat on offer
  bool interleave = false;
  int min_latency = 5, max_latency = 40;
  int first_serial = -1;

  // tn_cmd and tn_cq side
  std::map<unsigned, std::pair<int, unsigned>> by_cid;  // CID to fetch and entry
  std::map<unsigned, uint64_t> cinfo_of;                // tag to the cinfo word
  std::set<unsigned> tags_out;
  std::deque<std::pair<unsigned, uint64_t>> tag_returns;
  bool sqe_held = false;
  Bits sqe_before{L_SQE.width};
  uint64_t sqe_seen_from = 0;
  unsigned sqes_taken = 0, events = 0, fdones = 0;
  int sqe_ready_percent = 100, rsv_ready_percent = 100, hrd_ready_percent = 100,
      fdone_ready_percent = 100;
  int return_min = 1, return_max = 30;
  bool hold_returns = false;
  unsigned next_serial = 0, next_cid = 1;
  bool check_latency = true;
  bool trace = std::getenv("TB_TRACE") != nullptr;

  Bench(Run& r, int argc, char** argv) : run(r) {
    ctx = make_context(run, argc, argv);
    dut = std::make_unique<Vtn_sqf>(ctx.get());
    drive_idle();
    pulse_reset(*dut);
  }

  void drive_idle() {
    dut->clr_i = 0;
    dut->ret_i = 0;
    dut->fetch_en_i = 1;
    dut->grant_valid_i = 0;
    dut->grant_i = 0;
    dut->rsv_ready_i = 0;
    dut->rsv_rsp_valid_i = 0;
    dut->fdone_ready_i = 0;
    dut->hrd_ready_i = 0;
    dut->hrdb_valid_i = 0;
    dut->sqe_ready_i = 0;
    dut->tag_free_valid_i = 0;
    dut->tag_free_i = 0;
  }

  void grant(unsigned qid, unsigned count) { grants.emplace_back(qid, count); }

  void plan(unsigned count, std::vector<int> resp = {}) {
    ReplyPlan p;
    p.count = count;
    p.resp = std::move(resp);
    plans.push_back(p);
  }

  // ----------------------------------------------------------------
  // Inputs
  // ----------------------------------------------------------------
  // Like tn_arb, grant an SQ only while its pool has a tag
  void drive_grant() {
    bool valid = grant_held || !grants.empty();
    if (valid && !grant_held) valid = (grants.front().first == 0) ? dut->admin_tag_avail_o : dut->io_tag_avail_o;
    dut->grant_valid_i = valid;
    if (valid) {
      Bits g(L_GRANT.width);
      g.set(L_GRANT, "qid", grants.front().first);
      g.set(L_GRANT, "count", grants.front().second);
      to_port(dut->grant_i, g);
    }
  }

  void drive_reply() {
    dut->rsv_rsp_valid_i = 0;
    if (reserves.empty() || reserves.front().due > run.cycle) return;
    const Reserve& r = reserves.front();
    ReplyPlan p;
    if (!plans.empty()) {
      p = plans.front();
      plans.pop_front();
    }
    unsigned count = p.count ? std::min(p.count, r.max_count) : r.max_count;
    if (p.count == REPLY_EMPTY) count = 0;

    Fetch f;
    f.serial = next_serial++;
    f.qid = r.qid;
    f.cqid = (r.qid == 0) ? 0 : (r.qid % 7) + 1;
    f.count = count;
    f.fidx = r.fidx;
    f.addr = 0x100000000000ull + (uint64_t(r.qid) << 24) + sq_next_addr[r.qid];
    sq_next_addr[r.qid] = (sq_next_addr[r.qid] + 64ull * count) % (1u << 20);
    f.resp.assign(2 * count, HRESP_OK);
    for (unsigned b = 0; b < p.resp.size() && b < 2 * count; b++) f.resp[b] = p.resp[b];
    for (unsigned b = 0; b < 2 * count; b++) {
      if (f.resp[b] != HRESP_OK) f.failed = true;
    }
    for (unsigned e = 0; e < count; e++) {
      f.cid.push_back(next_cid);
      next_cid = (next_cid % 0xfffe) + 1;
    }

    Bits rsp(L_RSP.width);
    rsp.set(L_RSP, "qid", f.qid);
    rsp.set(L_RSP, "fidx", f.fidx);
    rsp.set(L_RSP, "count", count);
    rsp.set(L_RSP, "head", 0);
    rsp.set(L_RSP, "addr", f.addr);
    rsp.set(L_RSP, "cqid", f.cqid);
    to_port(dut->rsv_rsp_i, rsp);
    dut->rsv_rsp_valid_i = 1;
    reserves.pop_front();

    if (trace) run.note("reply fetch %u SQ %u entry %u count %u failed %d", f.serial, f.qid, f.fidx, count, f.failed);
    if (count != 0) {
      // An entry may be granted again once its fetch-done is loaded, before tn_qtab takes it
      auto prev = by_fidx.find(f.fidx);
      if (prev != by_fidx.end()) {
        const Fetch& p = fetches[prev->second];
        CHECK(run, p.arrived, "reserve names fetch entry %u while fetch %u on it has %u of its %u beats", f.fidx,
              p.serial, p.beats_taken, 2 * p.count);
      }
      by_fidx[f.fidx] = int(fetches.size());
      fetches.push_back(f);
      for (unsigned e = 0; e < count; e++) by_cid[f.cid[e]] = {int(fetches.size()) - 1, e};
    }
  }

  Bits beat_bits(const Fetch& f, unsigned beat) const {
    Bits b(L_BEAT.width);
    int data_lsb = L_BEAT.at("data").first;
    unsigned entry = beat / 2, half = beat % 2;
    for (unsigned d = 0; d < 8; d++) {
      unsigned dword = half * 8 + d;
      uint32_t v = sqe_dword(f.serial, entry, dword);
      if (dword == 0) v = (f.cid[entry] << 16) | (v & 0xffff);
      b.set(data_lsb + 32 * int(d), 32, v);
    }
    b.set(L_BEAT, "ctx", f.fidx);
    b.set(L_BEAT, "last", beat + 1 == 2 * f.count);
    b.set(L_BEAT, "resp", unsigned(f.resp[beat]));
    return b;
  }

  // Beats come in order within a read, from one read at a time unless interleaved. With
  // first_serial set, that fetch's beats go before any other's.
  void drive_beat() {
    if (beat_fetch < 0) {
      std::vector<int> ready;
      bool first_waiting = false;
      for (int i : read_order) {
        if (fetches[i].serial == unsigned(first_serial)) first_waiting = true;
      }
      for (int i : read_order) {
        if (fetches[i].ready_at > run.cycle) continue;
        if (first_waiting && fetches[i].serial != unsigned(first_serial)) continue;
        ready.push_back(i);
      }
      if (!ready.empty()) {
        beat_fetch = interleave ? ready[run.range(0, ready.size() - 1)] : ready.front();
      }
    }
    dut->hrdb_valid_i = beat_fetch >= 0;
    if (beat_fetch >= 0) {
      const Fetch& f = fetches[beat_fetch];
      to_port(dut->hrdb_i, beat_bits(f, f.beats_sent));
    }
  }

  void drive_inputs() {
    drive_grant();
    dut->rsv_ready_i = run.chance(rsv_ready_percent);
    drive_reply();
    dut->hrd_ready_i = run.chance(hrd_ready_percent);
    drive_beat();
    dut->fdone_ready_i = run.chance(fdone_ready_percent);
    dut->sqe_ready_i = run.chance(sqe_ready_percent);

    dut->tag_free_valid_i = 0;
    if (!hold_returns && !tag_returns.empty() && tag_returns.front().second <= run.cycle) {
      dut->tag_free_valid_i = 1;
      dut->tag_free_i = tag_returns.front().first;
    }
  }

  // ----------------------------------------------------------------
  // Clock
  // ----------------------------------------------------------------
  void step() {
    drive_inputs();
    dut->clk_i = 0;
    dut->eval();

    bool grant_fire = dut->grant_valid_i && dut->grant_ready_o;
    bool rsv_fire = dut->rsv_valid_o && dut->rsv_ready_i;
    bool hrd_fire = dut->hrd_valid_o && dut->hrd_ready_i;
    bool beat_fire = dut->hrdb_valid_i && dut->hrdb_ready_o;
    bool sqe_fire = dut->sqe_valid_o && dut->sqe_ready_i;
    bool fdone_fire = dut->fdone_valid_o && dut->fdone_ready_i;
    bool free_fire = dut->tag_free_valid_i && dut->tag_free_ready_o;

    bool presenting = dut->rsv_valid_o || dut->hrd_valid_o || dut->sqe_valid_o || dut->fdone_valid_o ||
                      dut->cinfo_valid_o;
    CHECK(run, !presenting || dut->busy_o, "a valid is up with busy_o low");

    if (dut->cinfo_valid_o) on_cinfo();
    if (dut->sqe_valid_o) on_sqe_valid(sqe_fire);
    sqe_held = dut->sqe_valid_o && !sqe_fire;
    if (dut->evt_sqe_rd_err_o) events++;

    if (grant_fire) {
      grants.pop_front();
      run.progress();
    }
    grant_held = dut->grant_valid_i && !grant_fire;
    if (trace && (rsv_fire || dut->rsv_rsp_valid_i || hrd_fire || fdone_fire)) {
      run.note("rsv %d rsp %d fidx %u hrd %d fdone %d %016llx", rsv_fire, dut->rsv_rsp_valid_i,
               unsigned(from_port(dut->rsv_rsp_i, L_RSP.width).get(L_RSP, "fidx")), hrd_fire, fdone_fire,
               (unsigned long long)dut->fdone_o);
    }
    if (rsv_fire) on_reserve();
    if (hrd_fire) on_read();
    if (beat_fire) on_beat();
    if (fdone_fire) on_fdone();
    if (free_fire) {
      tags_out.erase(tag_returns.front().first);
      tag_returns.pop_front();
      run.progress();
    }

    dut->clk_i = 1;
    dut->eval();
    run.cycle++;
    run.check_watchdog();
  }

  void on_reserve() {
    Bits r = from_port(dut->rsv_o, L_RSV.width);
    Reserve res;
    res.qid = unsigned(r.get(L_RSV, "qid"));
    res.fidx = unsigned(r.get(L_RSV, "fidx"));
    res.max_count = unsigned(r.get(L_RSV, "max_count"));
    res.due = run.cycle + run.range(3, 6);
    if (!reserves.empty()) res.due = std::max(res.due, reserves.back().due + 1);
    CHECK(run, res.max_count >= 1 && res.max_count <= MAX_FETCH, "reserve max_count %u", res.max_count);
    max_counts.push_back(res.max_count);
    reserves.push_back(res);
    run.progress();
  }

  void on_read() {
    Bits h = from_port(dut->hrd_o, L_HRD.width);
    unsigned fidx = unsigned(h.get(L_HRD, "ctx"));
    auto it = by_fidx.find(fidx);
    if (it == by_fidx.end()) {
      run.error("read for fetch entry %u, which has no listed fetch", fidx);
      return;
    }
    Fetch& f = fetches[it->second];
    CHECK(run, !f.read_seen, "second read for fetch %u", f.serial);
    CHECK(run, h.get(L_HRD, "addr") == f.addr && h.get(L_HRD, "len") == 2 * f.count - 1,
          "read of fetch %u: address 0x%llx len %llu, expected 0x%llx len %u", f.serial,
          (unsigned long long)h.get(L_HRD, "addr"), (unsigned long long)h.get(L_HRD, "len"),
          (unsigned long long)f.addr, 2 * f.count - 1);
    f.read_seen = true;
    f.ready_at = run.cycle + run.range(min_latency, max_latency);
    read_order.push_back(it->second);
    run.progress();
  }

  void on_beat() {
    Fetch& f = fetches[beat_fetch];
    f.beats_sent++;
    f.beats_taken++;
    if (f.beats_taken == 2 * f.count) {
      f.arrived = true;
      f.last_beat_cycle = run.cycle;
      if (trace) run.note("arrived fetch %u", f.serial);
      read_order.erase(std::find(read_order.begin(), read_order.end(), beat_fetch));
      beat_fetch = -1;
    } else if (interleave && run.chance(40)) {
      beat_fetch = -1;
    }
    run.progress();
  }

  // Completion info for a tag that is free, before or with its SQE
  void on_cinfo() {
    Bits c = from_port(dut->cinfo_o, L_CINFO.width);
    unsigned tag = unsigned(c.get(L_CINFO, "tag"));
    CHECK(run, tags_out.count(tag) == 0, "cinfo for tag %u, which is out", tag);
    CHECK(run, cinfo_of.count(tag) == 0, "second cinfo for tag %u before its SQE", tag);
    cinfo_of[tag] = c.get(0, L_CINFO.width);
  }

  void on_sqe_valid(bool fire) {
    Bits s = from_port(dut->sqe_o, L_SQE.width);
    if (sqe_held) {
      CHECK(run, std::equal(s.word.begin(), s.word.end(), sqe_before.word.begin()),
            "sqe_o changed before its handshake");
    }
    sqe_before = s;
    if (!sqe_held) check_sqe(s);
    if (!fire) return;

    unsigned tag = unsigned(s.get(L_SQE, "tag"));
    unsigned cid = unsigned(s.get(L_SQE, "sqe") & 0xffffffff) >> 16;
    auto it = by_cid.find(cid);
    if (it != by_cid.end()) {
      const Fetch& f = fetches[it->second.first];
      if (trace) {
        run.note("SQE %u of fetch %u taken %llu cycles after the last beat", it->second.second, f.serial,
                 (unsigned long long)(run.cycle - f.last_beat_cycle));
      }
      fetches[it->second.first].handed++;
      by_cid.erase(it);
    }
    cinfo_of.erase(tag);
    tags_out.insert(tag);
    tag_returns.emplace_back(tag, run.cycle + run.range(return_min, return_max));
    sqes_taken++;
    run.progress();
  }

  // The SQE of an entry whose read has fully arrived without error, presented once
  void check_sqe(const Bits& s) {
    unsigned tag = unsigned(s.get(L_SQE, "tag")), sqid = unsigned(s.get(L_SQE, "sqid"));
    unsigned seq = unsigned(s.get(L_SQE, "seq"));
    Bits sqe(512);
    for (int w = 0; w < 16; w++) sqe.set(32 * w, 32, s.get(L_SQE.at("sqe").first + 32 * w, 32));
    unsigned cid = unsigned(sqe.get(16, 16));
    auto it = by_cid.find(cid);
    if (it == by_cid.end()) {
      run.error("SQE with CID %u matches no entry waiting for hand-off", cid);
      return;
    }
    const Fetch& f = fetches[it->second.first];
    unsigned entry = it->second.second;
    CHECK(run, f.arrived, "SQE %u of fetch %u handed over with %u of its %u beats taken", entry, f.serial,
          f.beats_taken, 2 * f.count);
    CHECK(run, !f.failed, "SQE %u of fetch %u handed over, and beat %d of that read failed", entry, f.serial,
          int(std::find_if(f.resp.begin(), f.resp.end(), [](int r) { return r != HRESP_OK; }) - f.resp.begin()));
    CHECK(run, sqid == f.qid, "SQE of fetch %u with SQID %u, expected %u", f.serial, sqid, f.qid);
    CHECK(run, seq == (sqes_taken & 0xffff), "SQE with seq %u, expected %u", seq, sqes_taken & 0xffff);
    bool in_pool = (f.qid == 0) ? tag < ADMIN_TAGS : (tag >= ADMIN_TAGS && tag < NUM_TAGS);
    CHECK(run, in_pool, "SQE of SQ %u with tag %u from the wrong pool", f.qid, tag);
    CHECK(run, tags_out.count(tag) == 0, "SQE with tag %u, which is out", tag);
    for (unsigned d = 0; d < 16; d++) {
      uint32_t want = sqe_dword(f.serial, entry, d);
      if (d == 0) want = (cid << 16) | (want & 0xffff);
      CHECK(run, uint32_t(sqe.get(32 * d, 32)) == want, "SQE %u of fetch %u: dword %u is %08x, expected %08x",
            entry, f.serial, d, unsigned(sqe.get(32 * d, 32)), want);
    }
    auto ci = cinfo_of.find(tag);
    if (ci == cinfo_of.end()) {
      run.error("SQE with tag %u presented before its completion info", tag);
    } else {
      Bits c(L_CINFO.width);
      c.set(0, L_CINFO.width, ci->second);
      CHECK(run,
            c.get(L_CINFO, "sqid") == f.qid && c.get(L_CINFO, "cqid") == f.cqid && c.get(L_CINFO, "cid") == cid &&
                c.get(L_CINFO, "seq") == seq,
            "cinfo of tag %u does not match its SQE (SQ %u CQ %u CID %u seq %u)", tag, f.qid, f.cqid, cid, seq);
    }

    // First SQE of a read, with tn_cmd taking every SQE and nothing else in the way
    if (entry == 0 && check_latency && f.arrived) {
      CHECK(run, run.cycle - f.last_beat_cycle <= FIRST_SQE_LATENCY,
            "first SQE of fetch %u presented %llu cycles after its last beat", f.serial,
            (unsigned long long)(run.cycle - f.last_beat_cycle));
    }
  }

  // Per SQ in reply order, after this fetch and every older one of its SQ arrived
  void on_fdone() {
    Bits d = from_port(dut->fdone_o, L_FDONE.width);
    unsigned qid = unsigned(d.get(L_FDONE, "qid")), count = unsigned(d.get(L_FDONE, "count"));
    Fetch* oldest = nullptr;
    for (auto& f : fetches) {
      if (f.qid == qid && !f.fdone) {
        oldest = &f;
        break;
      }
    }
    if (!oldest) {
      run.error("fdone for SQ %u with no fetch open", qid);
      return;
    }
    CHECK(run, oldest->arrived, "fdone for SQ %u before fetch %u has arrived", qid, oldest->serial);
    CHECK(run, count == oldest->count, "fdone for fetch %u with count %u, expected %u", oldest->serial, count,
          oldest->count);
    if (trace) run.note("fdone fetch %u SQ %u", oldest->serial, qid);
    oldest->fdone = true;
    auto entry = by_fidx.find(oldest->fidx);
    if (entry != by_fidx.end() && &fetches[entry->second] == oldest) by_fidx.erase(entry);
    fdones++;
    run.progress();
  }

  // ----------------------------------------------------------------
  // Helpers
  // ----------------------------------------------------------------
  bool quiet() const {
    if (!grants.empty() || grant_held || !reserves.empty() || !read_order.empty() || beat_fetch >= 0) return false;
    for (const auto& f : fetches) {
      if (!f.fdone || (!f.failed && f.handed != f.count)) return false;
    }
    return tag_returns.empty() && !dut->sqe_valid_o;
  }

  void drain() {
    while (!quiet()) step();
    for (int i = 0; i < 10; i++) step();
  }

  // Everything went out or came back, and every reserved tag is in its pool again
  void check_end() {
    unsigned failed = 0;
    for (const auto& f : fetches) {
      if (f.failed) failed++;
      CHECK(run, f.handed == (f.failed ? 0 : f.count), "fetch %u handed %u of %u SQEs over%s", f.serial, f.handed,
            f.count, f.failed ? " after a failed read" : "");
    }
    CHECK(run, events == failed, "%u read error events for %u failed reads", events, failed);
    CHECK(run, dut->idle_o && !dut->busy_o, "unit not idle at the end");
    CHECK(run, dut->tags_inflight_o == 0, "tags_inflight_o is %u with every tag returned",
          unsigned(dut->tags_inflight_o));
  }

  // With every admin tag free, two grants of 8 on SQ 0 reserve 8 each
  void check_admin_pool() {
    size_t first = max_counts.size();
    hold_returns = true;
    plan(REPLY_FULL);
    plan(REPLY_FULL);
    grant(0, 8);
    grant(0, 8);
    while (max_counts.size() < first + 2) step();
    CHECK(run, max_counts[first] == 8 && max_counts[first + 1] == 8,
          "two grants of 8 on the admin SQ reserved %u and %u, so admin tags were lost", max_counts[first],
          max_counts[first + 1]);
    hold_returns = false;
    drain();
  }
};

// ------------------------------------------------------------------
// Tests
// ------------------------------------------------------------------

std::vector<int> bad_at(unsigned beats, std::initializer_list<unsigned> bad, int resp = HRESP_UR) {
  std::vector<int> r(beats, HRESP_OK);
  for (unsigned b : bad) r[b] = resp;
  return r;
}

// Good reads of 1 to 8 entries on the admin and an I/O SQ, one at a time and then together
void test_basic(Bench& b) {
  for (unsigned n = 1; n <= MAX_FETCH; n++) {
    b.grant(0, n);
    b.drain();
    b.grant(3, n);
    b.drain();
  }
  b.check_latency = false;
  for (unsigned n = 1; n <= MAX_FETCH; n++) {
    b.grant(0, n);
    b.grant(3, n);
  }
  b.drain();
  b.check_end();
}

// One read of 8 entries that fails on the given beat, on the admin SQ and on SQ 2,
// then a check that every admin tag came back
void test_error_beat(Bench& b, unsigned beat) {
  const int resp[] = {HRESP_UR, HRESP_CA, HRESP_POISON};
  for (int k = 0; k < 3; k++) {
    unsigned qid = (k == 1) ? 0 : 2;
    b.plan(8, bad_at(16, {beat}, resp[k]));
    b.grant(qid, 8);
    b.drain();
  }
  b.check_admin_pool();
  b.check_end();
}

// Two reads of SQ 2, one failing on its last beat. Their beats come interleaved, the younger
// read's first and the older read's first.
void test_two_reads(Bench& b, bool older_fails) {
  for (int order = 0; order < 3; order++) {
    unsigned base = b.next_serial;
    b.interleave = (order == 0);
    b.first_serial = (order == 1) ? int(base + 1) : (order == 2) ? int(base) : -1;
    b.min_latency = 20;
    b.max_latency = 20;
    b.plan(8, older_fails ? bad_at(16, {15}) : std::vector<int>{});
    b.plan(8, older_fails ? std::vector<int>{} : bad_at(16, {15}));
    b.grant(2, 8);
    b.grant(2, 8);
    b.drain();
  }
  b.interleave = false;
  b.min_latency = 5;
  b.max_latency = 40;
  for (int order = 0; order < 2; order++) {
    b.first_serial = int(b.next_serial) + 1 - order;
    b.plan(4, older_fails ? bad_at(8, {0}) : std::vector<int>{});
    b.plan(4, older_fails ? std::vector<int>{} : bad_at(8, {3}));
    b.grant(0, 4);
    b.grant(0, 4);
    b.drain();
  }
  b.first_serial = -1;
  b.check_admin_pool();
  b.check_end();
}

// Random reads on 5 SQs, interleaved, with random errors, replies, back-pressure and tag returns
void test_random(Bench& b, unsigned total) {
  b.check_latency = false;
  b.interleave = true;
  b.min_latency = 1;
  b.max_latency = 200;
  b.sqe_ready_percent = 70;
  b.rsv_ready_percent = 80;
  b.hrd_ready_percent = 70;
  b.fdone_ready_percent = 70;
  for (unsigned i = 0; i < total; i++) {
    unsigned qid = unsigned(b.run.range(0, 4));
    unsigned count = unsigned(b.run.range(1, 8));
    unsigned reply = b.run.chance(10)   ? REPLY_EMPTY
                     : b.run.chance(20) ? unsigned(b.run.range(1, 8))
                                        : REPLY_FULL;
    std::vector<int> resp;
    if (b.run.chance(25)) {
      resp.assign(16, HRESP_OK);
      unsigned bad = unsigned(b.run.range(1, 3));
      for (unsigned k = 0; k < bad; k++) resp[b.run.range(0, 15)] = int(b.run.range(1, 3));
    }
    b.plan(reply, resp);
    b.grant(qid, count);
    while (b.grants.size() > 2) b.step();
    if (b.run.chance(5)) {
      for (int k = 0; k < 300; k++) b.step();
    }
  }
  b.drain();
  b.check_end();
}

int main(int argc, char** argv) {
  Run run;
  run.test = "basic";
  parse_args(run, argc, argv);
  run.watchdog = 5000;
  Bench b(run, argc, argv);
  const std::string& t = run.test;
  if (t == "basic") {
    test_basic(b);
  } else if (t == "err_last_beat") {
    test_error_beat(b, 15);
  } else if (t == "err_mid_beat") {
    test_error_beat(b, 8);
    test_error_beat(b, 7);
  } else if (t == "err_first_beat") {
    test_error_beat(b, 0);
  } else if (t == "err_older_read") {
    test_two_reads(b, true);
  } else if (t == "err_younger_read") {
    test_two_reads(b, false);
  } else if (t == "random") {
    test_random(b, 600);
  } else {
    run.error("unknown test %s", t.c_str());
  }
  run.finish();
}
