// Requests that meet on one queue, vector, slot or register
#include "tests.h"

namespace tb {

// Runs first, then second d cycles later, or second first when d is negative
static Task<> at_offset(int d, std::function<void()>& first, std::function<void()>& second) {
  if (d < 0) {
    second();
    co_await cycles(-d);
    first();
  } else {
    first();
    co_await cycles(d);
    second();
  }
}

static Task<bool> done_within(CmdP c, uint64_t limit) {
  uint64_t t0 = log().cycle;
  co_await until([c = c.get(), t0, limit] { return c->done || c->dropped || log().cycle - t0 > limit; });
  co_return c->done;
}

static Task<> op_done(RegOpP op) {
  co_await until([op = op.get()] { return op->done; });
}

// Submits a command and holds every back-end answer until the test lets go,
// so the answer can be placed on a chosen cycle
static Task<> held_answer(Env& env, unsigned q, CmdP c) {
  env.be.hold_rsp = true;
  uint64_t descs = env.be.descs;
  env.submit(q, c);
  co_await until([&env, descs] { return env.be.descs > descs; });
  co_await cycles(20);
}

// Lets a held answer go, and runs the other request d cycles after it
static Task<> release_at(Env& env, int d, std::function<void()>& other) {
  std::function<void()> release = [&env] { env.be.hold_rsp = false; };
  co_await at_offset(d, release, other);
}

// One round: the answer of a new command is held, then let go d cycles
// before the other request, and both are waited for
static Task<bool> race_answer(Env& env, unsigned q, CmdP c, int d, std::function<void()>& other, RegOpP& op) {
  co_await held_answer(env, q, c);
  co_await release_at(env, d, other);
  if (op) co_await op_done(op);
  if (co_await done_within(c, 5000)) co_return true;
  fail("offset %d: command not completed", d);
  co_return false;
}

// Consumes every entry posted to a CQ on the host side, without a doorbell
static unsigned host_reap(Env& env, unsigned q) {
  HostCq& h = env.cq[q];
  while (h.reaped < h.posted) {
    uint32_t dw3 = env.host.mem.rd32(h.base + 16ull * h.head + 12);
    TB_CHECK(((dw3 >> 16) & 1) == h.phase, "CQ %u entry %u phase %u, host expects %u", q, h.head, (dw3 >> 16) & 1,
             h.phase);
    h.head = (h.head + 1) % h.size;
    if (h.head == 0) h.phase = !h.phase;
    h.reaped++;
  }
  return h.head;
}

// Short host and back-end latencies, so a round of a sweep is short
static void fast_peers(Env& env) {
  env.host.lat_min = 20;
  env.host.lat_max = 60;
  env.be.lat_min = env.be.lat_max = 2;
}

// Vector 1 and a pair whose CQ of four entries the test reaps itself
static Task<bool> small_cq_pair(Env& env) {
  co_await env.fw_init();
  if (!co_await env.enable()) co_return false;
  co_await env.setup_msix(1);
  if (!co_await env.create_cq(1, 4, 1)) co_return false;
  if (!co_await env.create_sq(1, 16, 1)) co_return false;
  fast_peers(env);
  env.cq[1].reap = false;
  co_return true;
}

// One outcome per offset, in sweep order. Once the later request is seen
// taken first, every later offset must show the same.
using Sweep = std::vector<std::pair<int, bool>>;

static void check_one_switch(const char* what, const Sweep& seen) {
  std::string line;
  for (size_t i = 0; i < seen.size(); i++) {
    line += seen[i].second ? '1' : '0';
    if (i && seen[i - 1].second && !seen[i].second)
      fail("%s: offset %d showed the second order, offset %d the first", what, seen[i - 1].first, seen[i].first);
  }
  std::printf("FIGURE %s offsets %d..%d orders %s\n", what, seen.front().first, seen.back().first, line.c_str());
}

static uint32_t dberr(unsigned value, unsigned qid, bool cq, unsigned reason) {
  return value | qid << 16 | (cq ? 1u : 0u) << 24 | reason << 25;
}

// CQ head doorbell against a post on that CQ. A full CQ of four entries
// frees its slots in the cycles around the answer of a held completion, and
// the completion is written once whichever the queue table takes first.
// Then a doorbell that releases exactly the slot being posted is valid only
// when the post was taken first, and is otherwise dropped with reason 2.
TB_TEST(collide_cq_head_post) {
  if (!co_await small_cq_pair(env)) co_return;
  if (!co_await env.create_cq(2, 8, 1)) co_return;
  if (!co_await env.create_sq(2, 16, 2)) co_return;
  env.cq[2].reap = false;
  auto cqe_aw = record_cqe_times(env);

  // Full CQ
  for (int d = -8; d <= 12 && !log().failed; d++) {
    std::vector<CmdP> fill;
    for (int i = 0; i < 3; i++) fill.push_back(env.submit(1, env.make_flush(1)));
    for (auto& c : fill) co_await env.wait_done(c);
    auto x = env.make_flush(1);
    unsigned head = host_reap(env, 1);
    RegOpP db;
    std::function<void()> ring = [&env, &db, head] { db = env.bar.post(0x1004 + 8, head); };
    if (!co_await race_answer(env, 1, x, d, ring, db)) break;
    co_await cycles(50);
    uint32_t phase = co_await env.apb.read(f_cq(1, QF_HEAD));
    uint32_t shadow = co_await env.apb.read(f_cq(1, QF_DB));
    TB_CHECK(!(phase & 2), "offset %d: CQ 1 waiting bit still set after its drain, PHASE %x", d, phase);
    TB_CHECK(shadow == head, "offset %d: CQ 1 head shadow %u, doorbell wrote %u", d, shadow, head);
    unsigned after = host_reap(env, 1);
    co_await env.bar.write(0x1004 + 8, after);
  }

  // Doorbell one past the tail while the tail slot is posted
  Sweep seen;
  for (int d = -8; d <= 12 && !log().failed; d++) {
    HostCq& h = env.cq[2];
    unsigned tail = h.head;
    unsigned value = (tail + 1) % h.size;
    uint64_t events = env.evt_count[EV_INV_DB];
    auto x = env.make_flush(1);
    RegOpP db;
    std::function<void()> ring = [&env, &db, value] { db = env.bar.post(0x1004 + 16, value); };
    if (!co_await race_answer(env, 2, x, d, ring, db)) break;
    co_await cycles(300);
    bool invalid = env.evt_count[EV_INV_DB] > events;
    uint32_t shadow = co_await env.apb.read(f_cq(2, QF_DB));
    if (invalid) {
      uint32_t want = dberr(value, 2, true, 2);
      TB_CHECK(!env.dberr_info.empty() && env.dberr_info.back() == want, "offset %d: DBERR_INFO %08x, expected %08x",
               d, env.dberr_info.empty() ? 0 : env.dberr_info.back(), want);
      TB_CHECK(shadow == tail, "offset %d: dropped head doorbell moved the head shadow to %u from %u", d, shadow, tail);
      TB_CHECK(db->accepted <= (*cqe_aw)[x.get()],
               "offset %d: head doorbell taken after the CQE was issued was still dropped as past the tail", d);
    } else {
      TB_CHECK(shadow == value, "offset %d: head shadow %u after a valid doorbell of %u", d, shadow, value);
    }
    seen.push_back({d, !invalid});
    unsigned after = host_reap(env, 2);
    co_await env.bar.write(0x1004 + 16, after);
  }
  check_one_switch("collide_head_past_tail", seen);
  env.on_cqe_seen = nullptr;
  co_await env.drain();
}

// Message Data rewritten in the cycles around the CQE of a held completion.
// The message carries the old or the new data, and the new data whenever the
// table write was answered before the CQE was issued.
TB_TEST(collide_msix_rewrite) {
  if (!co_await bringup(env, 1, 64)) co_return;
  fast_peers(env);
  auto allowed = std::make_shared<std::set<uint32_t>>();
  auto msgs = std::make_shared<std::vector<std::pair<uint32_t, uint64_t>>>();
  env.msix_data_ok = [&env, allowed, msgs](unsigned v, uint32_t data) {
    if (v != 1) return data == env.msix_data[v];
    msgs->push_back({data, 0});
    return allowed->count(data) > 0;
  };
  env.on_msix = [msgs](unsigned v, uint64_t aw) {
    if (v == 1) msgs->back().second = aw;
  };
  auto cqe_aw = record_cqe_times(env);

  Sweep seen;
  for (int d = -10; d <= 16 && !log().failed; d++) {
    uint32_t old_data = env.msix_data[1], new_data = 0x5000 + (uint32_t)(d + 10);
    *allowed = {old_data, new_data};
    size_t before = msgs->size();
    auto x = env.make_flush(1);
    RegOpP w;
    std::function<void()> rewrite = [&env, &w, new_data] { w = env.bar.post(0x2008 + 16, new_data); };
    if (!co_await race_answer(env, 1, x, d, rewrite, w)) break;
    co_await cycles(300);
    TB_CHECK(msgs->size() == before + 1, "offset %d: %zu messages for one CQE", d, msgs->size() - before);
    if (msgs->size() != before + 1) break;
    auto [data, aw] = msgs->back();
    uint64_t cqe = (*cqe_aw)[x.get()];
    if (w->finished < cqe)
      TB_CHECK(data == new_data, "offset %d: table write answered @%llu before the CQE @%llu, message data %x", d,
               (unsigned long long)w->finished, (unsigned long long)cqe, data);
    if (data == new_data)
      TB_CHECK(w->accepted <= aw, "offset %d: message @%llu carries data written @%llu", d, (unsigned long long)aw,
               (unsigned long long)w->accepted);
    seen.push_back({d, data == old_data});
    env.msix_data[1] = new_data;
    *allowed = {new_data};
  }
  check_one_switch("collide_msix_rewrite", seen);
  env.msix_data_ok = nullptr;
  env.on_msix = nullptr;
  env.on_cqe_seen = nullptr;
  co_await env.drain();
}

// Vector mask, function mask and MSI-X disable, each raised in the cycles
// around the CQE of a held completion on vector 1, while the data of a 16 KiB
// read on vector 2 goes out at the same time. In some rounds AWREADY is held across
// the mask so that the messages wait in the controller. A message goes out
// before the mask, as a late message within the specification's limits, or is
// held in the PBA, never both and never neither. The entry is rewritten under
// the mask, and a held message is sent once at unmask with the new data.
TB_TEST(collide_msix_mask) {
  if (!co_await bringup(env, 2, 64)) co_return;
  fast_peers(env);
  env.msix_mask_race = true;
  env.msix_ref_checks = true;
  env.strict_msix = false;

  // Vector and AW handshake cycle of every message
  auto sent_at = std::make_shared<std::vector<std::pair<unsigned, uint64_t>>>();
  env.on_msix_write = [sent_at](unsigned v, const HostWrite& w, uint64_t, uint32_t) {
    sent_at->push_back({v, w.aw_cycle});
  };
  auto from = [sent_at](uint64_t start, int vector) {
    unsigned n = 0;
    for (auto& [v, aw] : *sent_at)
      if (aw >= start && (vector < 0 || v == (unsigned)vector)) n++;
    return n;
  };
  static const char* const names[] = {"vector", "function", "enable"};
  unsigned late_most = 0, all_most = 0;
  uint32_t data = 0x6000;

  for (int cause = 0; cause < 3 && !log().failed; cause++) {
    for (bool hold : {false, true}) {
      Sweep seen;
      for (int d = -10; d <= 24 && !log().failed; d += hold ? 2 : 1) {
        uint64_t before = env.msix_count[1];
        auto x = env.make_flush(1);
        RegOpP w;
        uint64_t start = 0;
        std::function<void()> mask = [&env, &w, &start, cause] {
          if (cause == 1) env.top->msix_fmask_i = 1;
          if (cause == 2) env.top->msix_en_i = 0;
          if (cause) start = env.now + 1;
          if (!cause) w = env.bar.post(0x200c + 16, 1);
        };
        co_await held_answer(env, 1, x);
        // A read on vector 2 whose data bursts meet the CQE at the write port
        auto y = env.make_rw(false, 2, 64 * (d + 10), 3);
        uint64_t descs = env.be.descs;
        env.submit(2, y);
        co_await until([&env, descs] { return env.be.descs > descs; });
        // The port is held from before the answer so both CQEs and messages wait
        if (hold) env.host.hold_aw = true;
        co_await release_at(env, d, mask);
        if (w) {
          co_await op_done(w);
          start = w->b_valid;
        }
        if (hold) {
          co_await cycles(30);
          env.host.hold_aw = false;
        }
        bool x_done = co_await done_within(x, 5000);
        bool y_done = co_await done_within(y, 5000);
        if (!x_done || !y_done) {
          fail("%s mask offset %d: command not completed", names[cause], d);
          break;
        }
        co_await cycles(400);

        // Late messages against the limits, from cycle S of the mask
        unsigned late = from(start, 1), all = from(start, -1);
        late_most = std::max(late_most, late);
        all_most = std::max(all_most, all);
        TB_CHECK(late <= MSIX_LATE_MESSAGES, "%s mask offset %d: %u messages of vector 1 from S @%llu, limit %u",
                 names[cause], d, late, (unsigned long long)start, MSIX_LATE_MESSAGES);
        if (cause)
          TB_CHECK(all <= MSIX_LATE_MESSAGES, "%s mask offset %d: %u messages in all from S @%llu, limit %u",
                   names[cause], d, all, (unsigned long long)start, MSIX_LATE_MESSAGES);
        bool open = env.awready_through(start, start + MSIX_LATE_CYCLES);
        for (auto& [v, aw] : *sent_at) {
          if (aw < start || (v != 1 && !cause)) continue;
          unsigned rank = env.aw_rank(start, aw);
          TB_CHECK(rank <= MSIX_LATE_HANDSHAKES,
                   "%s mask offset %d: vector %u message is AW handshake %u from S, limit %u",
                   names[cause], d, v, rank, MSIX_LATE_HANDSHAKES);
          TB_CHECK(!open || aw <= start + MSIX_LATE_CYCLES,
                   "%s mask offset %d: vector %u message in cycle S + %llu with AWREADY high from S, limit %llu",
                   names[cause], d, v, (unsigned long long)(aw - start), (unsigned long long)MSIX_LATE_CYCLES);
        }

        // Sent or pending, exactly one of them
        uint64_t sent = env.msix_count[1] - before;
        uint32_t pba = co_await env.bar.read(0x3000);
        bool pending = (pba >> 1) & 1;
        TB_CHECK(sent + pending == 1, "%s mask offset %d: %llu messages sent and PBA bit %u for one CQE", names[cause],
                 d, (unsigned long long)sent, pending);
        TB_CHECK(pending == env.ref.msix.pba(1), "%s mask offset %d: PBA bit 1 reads %u, the model gives %u",
                 names[cause], d, pending, env.ref.msix.pba(1));
        if (cause)
          TB_CHECK(((pba >> 2) & 1) == env.ref.msix.pba(2), "%s mask offset %d: PBA bit 2 reads %u, the model gives %u",
                   names[cause], d, (pba >> 2) & 1, env.ref.msix.pba(2));
        if (!hold) seen.push_back({d, !pending});

        // New data under the mask, then the release
        data++;
        co_await env.bar.write(0x2008 + 16, data);
        uint64_t unmask = env.now;
        if (cause == 1) env.top->msix_fmask_i = 0;
        if (cause == 2) env.top->msix_en_i = 1;
        if (!cause) co_await env.bar.write(0x200c + 16, 0);
        co_await cycles(400);
        TB_CHECK(env.msix_count[1] - before == 1, "%s mask offset %d: %llu messages in all for one CQE", names[cause],
                 d, (unsigned long long)(env.msix_count[1] - before));
        TB_CHECK(from(unmask, 1) == (pending ? 1u : 0u), "%s mask offset %d: unmask sent %u messages with PBA bit %u",
                 names[cause], d, from(unmask, 1), pending);
        pba = co_await env.bar.read(0x3000);
        TB_CHECK(!(pba & 6), "%s mask offset %d: PBA %x after unmask", names[cause], d, pba);
      }
      if (!hold) check_one_switch((std::string("collide_") + names[cause] + "_mask").c_str(), seen);
    }
  }
  std::printf("FIGURE collide_msix_mask most messages of vector 1 from S: %u, most in all from S: %u, limit %u\n",
              late_most, all_most, MSIX_LATE_MESSAGES);
  env.on_msix_write = nullptr;
  env.msix_mask_race = false;
  env.msix_ref_checks = false;
  co_await env.drain();
}

// NS_CFG of NSID 2 toggled in the cycles around the doorbell of a Flush on
// it. Decode sees the entry as before or after the write, and always after
// it when the write was answered before the doorbell was accepted.
TB_TEST(collide_ns_decode) {
  if (!co_await bringup(env, 1, 64)) co_return;
  fast_peers(env);
  // A fixed SQE read latency puts decode at one distance from the doorbell
  env.host.lat_min = env.host.lat_max = 40;
  Sweep seen;
  unsigned bound = 0;
  for (int d = -70; d <= 8 && !log().failed; d++) {
    bool active = env.ns[1].active;
    uint32_t cfg = (active ? 0u : 1u) | (env.ns[1].blk4k ? 2u : 0u);
    auto c = env.make_flush(2);
    c->any_status = true;
    env.submit(1, c, false);
    unsigned tail = env.sq[1].tail;
    RegOpP w, db;
    std::function<void()> write = [&env, &w, cfg] { w = env.apb.push(true, F_NS + 16 + 8, cfg); };
    std::function<void()> ring = [&env, &db, tail] { db = env.bar.post(0x1008, tail); };
    co_await at_offset(d, write, ring);
    co_await op_done(w);
    co_await op_done(db);
    co_await env.wait_done(c);
    unsigned now_status = active ? 0x0b : 0, old_status = active ? 0 : 0x0b;
    TB_CHECK(c->status == now_status || c->status == old_status, "offset %d: Flush status %03x", d, c->status);
    if (w->finished < db->accepted) {
      bound++;
      TB_CHECK(c->status == now_status, "offset %d: NS_CFG answered @%llu before the doorbell @%llu, status %03x", d,
               (unsigned long long)w->finished, (unsigned long long)db->accepted, c->status);
    }
    seen.push_back({d, c->status == now_status});
    env.ns[1].active = !active;
  }
  check_one_switch("collide_ns_decode", seen);
  std::printf("FIGURE collide_ns_decode rounds bound to see the write: %u\n", bound);
  if (!env.ns[1].active) {
    env.ns[1].active = true;
    co_await env.apb.write(F_NS + 16 + 8, env.ns[1].blk4k ? 3u : 1u);
  }
  co_await env.drain();
}

using MsgTimes = std::shared_ptr<std::vector<uint64_t>>;

static Task<> flush_done(Env& env) { co_await env.wait_done(env.submit(1, env.make_flush(1))); }

// Vector 1 with a timer of 200 ticks of 1,000 cycles, opened by n CQEs
static Task<bool> open_timer(Env& env, MsgTimes msgs, unsigned cqes) {
  co_await env.apb.write(F_VEC_CD, 0);
  co_await env.apb.write(F_COAL_TICK, 1000);
  co_await env.apb.write(F_COAL, 7 | 200u << 8);
  for (unsigned i = 0; i < cqes; i++) co_await flush_done(env);
  co_await cycles(500);
  TB_CHECK(msgs->empty(), "message before the timer could end");
  co_return msgs->empty();
}

// One message due within limit cycles of from, and none after it
static Task<> one_message(Env& env, MsgTimes msgs, const char* what, uint64_t from, uint64_t limit) {
  uint64_t until_cycle = from + limit + 100;
  co_await until([&env, m = msgs.get(), &until_cycle] { return !m->empty() || env.now > until_cycle; });
  co_await cycles(1000);
  TB_CHECK(msgs->size() == 1, "%s: %zu messages", what, msgs->size());
  if (msgs->size() == 1)
    TB_CHECK(msgs->front() <= from + limit, "%s: message @%llu, due by @%llu", what, (unsigned long long)msgs->front(),
             (unsigned long long)(from + limit));
  msgs->clear();
}

// COAL, COAL_TICK and VEC_CD rewritten while vector 1 has an open timer.
// The change applies to the open timer, and every CQE is covered by exactly
// one message.
TB_TEST(collide_coal_settings) {
  if (!co_await bringup(env, 1, 64)) co_return;
  fast_peers(env);
  co_await cycles(300);
  env.coalescing = true;
  env.coal_start();
  auto msgs = std::make_shared<std::vector<uint64_t>>();
  env.on_msix = [msgs](unsigned v, uint64_t aw) {
    if (v == 1) msgs->push_back(aw);
  };

  // TIME written 0 closes the open timer within 132 cycles
  if (!co_await open_timer(env, msgs, 2)) co_return;
  uint64_t pushed = env.now;
  co_await env.apb.write(F_COAL, 7);
  co_await one_message(env, msgs, "TIME written 0", pushed, 134);

  // VEC_CD set, or THR lowered below the count. The timer stays open and
  // the next CQE fires for all of them.
  struct Change {
    const char* what;
    unsigned cqes;
    uint32_t addr, value;
  };
  const Change changes[] = {{"VEC_CD set", 1, F_VEC_CD, 1u << 1}, {"THR lowered", 2, F_COAL, 1 | 200u << 8}};
  for (const Change& c : changes) {
    if (!co_await open_timer(env, msgs, c.cqes)) co_return;
    co_await env.apb.write(c.addr, c.value);
    co_await cycles(500);
    TB_CHECK(msgs->empty(), "%s: message without a CQE", c.what);
    pushed = env.now;
    co_await flush_done(env);
    co_await one_message(env, msgs, c.what, pushed, 400);
  }

  // COAL_TICK shortened: the remaining ticks run at the new length
  if (!co_await open_timer(env, msgs, 1)) co_return;
  co_await env.apb.write(F_COAL, 7 | 4u << 8);
  pushed = env.now;
  co_await env.apb.write(F_COAL_TICK, 100);
  co_await one_message(env, msgs, "COAL_TICK shortened", pushed, 4 * 100 + 139 + 16);

  co_await env.apb.write(F_COAL, 0);
  co_await env.apb.write(F_COAL_TICK, 48000);
  co_await env.apb.write(F_VEC_CD, 0xffffffffu);
  env.on_msix = nullptr;
  co_await env.drain();
}

// Waits for Abort slot 0 to close, then releases it
static Task<uint32_t> close_abort_slot(Env& env, int d) {
  uint64_t t0 = env.now;
  uint32_t st = 0;
  for (;;) {
    st = co_await env.apb.read(f_abort_ctrl(0));
    if ((st & 2) || env.now - t0 > 20000) break;
    co_await cycles(8);
  }
  TB_CHECK(st & 2, "offset %d: Abort slot never closed, ABORT_CTRL %x", d, st);
  co_await env.apb.write(f_abort_ctrl(0), 2);
  uint32_t idle = co_await env.apb.read(f_abort_ctrl(0));
  TB_CHECK(idle == 0, "offset %d: Abort slot reads %x after release", d, idle);
  co_return st;
}

// Abort slot armed in the cycles around its target's own progress. A
// one-chunk read whose only chunk is out has nothing left to check, so it
// completes and the slot closes as not aborted. A two-chunk read armed around
// the take of its first chunk may go either way, and the slot, the CQE and
// the cancel-one must agree.
TB_TEST(collide_abort_completion) {
  if (!co_await bringup(env, 1, 64)) co_return;
  fast_peers(env);

  // One chunk, answered around the arm. ABORT_ID goes on the bus just
  // ahead of the arm, so the arm ends about five cycles after its push.
  for (int d = -12; d <= 6 && !log().failed; d++) {
    uint64_t closed = env.evt_count[EV_ABORT_CLOSED];
    auto x = env.make_rw(false, 1, 64 * (d + 12), 7);
    RegOpP arm;
    std::function<void()> arm_slot = [&env, &arm, x] {
      env.apb.push(true, f_abort_id(0), x->cid | 1u << 16);
      arm = env.apb.push(true, f_abort_ctrl(0), 1);
    };
    if (!co_await race_answer(env, 1, x, d, arm_slot, arm)) break;
    uint32_t st = co_await close_abort_slot(env, d);
    TB_CHECK(!(st & 4), "offset %d: slot closed as aborted for a command with no chunk left", d);
    co_await cycles(100);
    TB_CHECK(env.evt_count[EV_ABORT_CLOSED] > closed, "offset %d: no Abort slot closed event", d);
  }

  // Two chunks, the first one's descriptor taken around the arm
  Sweep seen;
  for (int d : {-400, -40, -8, -6, -4, -3, -2, -1, 0, 1, 2, 3, 4, 6, 8, 40}) {
    if (log().failed) break;
    uint64_t cancels = env.be.cancels;
    auto x = env.make_rw(false, 1, 2048 + 64 * (d + 400), 15);
    x->any_status = true;
    env.be.hold_desc = true;
    env.submit(1, x);
    co_await until([&env] { return (bool)env.top->be_desc_valid_o; });
    co_await env.apb.write(f_abort_id(0), x->cid | 1u << 16);
    co_await cycles(20);
    RegOpP arm;
    std::function<void()> release = [&env] { env.be.hold_desc = false; };
    std::function<void()> arm_slot = [&env, &arm] { arm = env.apb.push(true, f_abort_ctrl(0), 1); };
    co_await at_offset(d, release, arm_slot);
    co_await op_done(arm);
    if (!co_await done_within(x, 20000)) {
      fail("offset %d: two-chunk read not completed", d);
      break;
    }
    uint32_t st = co_await close_abort_slot(env, d);
    bool aborted = st & 4;
    TB_CHECK(x->status == (aborted ? ST_ABORT_REQ : ST_OK), "offset %d: slot %s, CQE status %03x", d,
             aborted ? "aborted" : "not aborted", x->status);
    TB_CHECK(env.be.cancels - cancels == (aborted ? 1u : 0u), "offset %d: %llu cancels for a slot %s", d,
             (unsigned long long)(env.be.cancels - cancels), aborted ? "aborted" : "not aborted");
    if (!aborted) TB_CHECK(x->descs == 2, "offset %d: completed read sent %u descriptors", d, x->descs);
    seen.push_back({d, !aborted});
  }
  check_one_switch("collide_abort_dispatch", seen);
  co_await env.drain();
}

static Task<bool> wait_not_ready(Env& env) {
  uint64_t t0 = env.now;
  for (;;) {
    uint32_t csts = co_await env.bar.read(R_CSTS);
    if (!(csts & 1)) co_return true;
    if (env.now - t0 > 200000) {
      fail("CSTS.RDY still set long after CC.EN was cleared");
      co_return false;
    }
    co_await cycles(20);
  }
}

// After a reset the recreated queue starts from zero, so no doorbell of the
// old epoch reached it, and a command runs through it
static Task<bool> fresh_queue(Env& env, int d) {
  if (!co_await env.enable()) co_return false;
  if (!co_await env.create_pair(1, 64)) co_return false;
  for (unsigned f : {QF_DB, QF_ISSUE_HEAD, QF_HEAD}) {
    uint32_t v = co_await env.apb.read(f_sq(1, f));
    TB_CHECK(v == 0, "offset %d: recreated SQ 1 field %u reads %u", d, f, v);
  }
  auto c = env.make_flush(1);
  env.submit(1, c);
  co_return co_await done_within(c, 20000);
}

// SQ tail doorbell against the CC.EN write that starts a controller reset,
// and against the controller clear that ends it, with an MB_POP read behind
// the acknowledge. No doorbell of the old epoch raises an event or survives
// the clear, and the mailbox is empty after it.
TB_TEST(collide_doorbell_reset) {
  if (!co_await bringup(env, 1, 64)) co_return;
  uint32_t cc = co_await env.bar.read(R_CC);

  // CC.EN cleared next to a doorbell
  for (int d = -3; d <= 3 && !log().failed; d++) {
    uint64_t events = env.evt_count[EV_INV_DB];
    auto x = env.submit(1, env.make_flush(1), false);
    unsigned tail = env.sq[1].tail;
    env.bar.pipelined = true;
    RegOpP off, db;
    std::function<void()> disable = [&env, &off, cc] { off = env.bar.post(R_CC, cc & ~1u); };
    std::function<void()> ring = [&env, &db, tail] { db = env.bar.post(0x1008, tail); };
    co_await at_offset(d, disable, ring);
    co_await op_done(off);
    co_await op_done(db);
    env.bar.pipelined = false;
    if (!co_await wait_not_ready(env)) co_return;
    TB_CHECK(!x->done, "offset %d: command completed though the reset began by its doorbell", d);
    TB_CHECK(env.evt_count[EV_INV_DB] == events, "offset %d: doorbell next to CC.EN clear raised an event", d);
    co_await until([&env] { return env.be.idle() && env.host.idle(); });
    env.forget_controller_state(false);
    if (!co_await fresh_queue(env, d)) {
      fail("offset %d: queue after the reset did not run", d);
      co_return;
    }
  }

  // Controller clear next to a doorbell and a mailbox pop
  std::string gaps, pops;
  for (int d = -3; d <= 8 && !log().failed; d++) {
    uint64_t events = env.evt_count[EV_INV_DB], quiet = env.evt_count[EV_RESET_QUIET];
    uint32_t mask = (1u << EV_COUNT) - 1 - (1u << EV_ADMIN);
    co_await env.apb.write(F_EVT_ENABLE, mask);
    env.fw_evt_mask = mask;
    auto waiting = env.new_cmd(0x0a);
    waiting->dw[10] = 0x07;
    env.submit(0, waiting);
    co_await cycles(2000);
    uint32_t queued = co_await env.apb.read(F_MB_STATUS);
    TB_CHECK((queued & 0x7ff) == 1, "offset %d: MB_STATUS %x with one admin command waiting", d, queued);
    auto x = env.submit(1, env.make_flush(1), false);
    unsigned tail = env.sq[1].tail;
    env.fw_auto_ack_reset = false;
    co_await env.bar.write(R_CC, cc & ~1u);
    co_await until([&env, quiet] { return env.evt_count[EV_RESET_QUIET] > quiet; });
    uint32_t state = co_await env.apb.read(F_CTL_STATUS);
    TB_CHECK((state & 0x1f) == 0x19, "offset %d: CTL_STATUS %x at reset quiet", d, state);
    RegOpP ack, pop, db;
    std::function<void()> acknowledge = [&env, &ack, &pop] {
      ack = env.apb.push(true, F_CTL_ACK, 1);
      pop = env.apb.push(false, F_MB_POP, 0);
    };
    std::function<void()> ring = [&env, &db, tail] { db = env.bar.post(0x1008, tail); };
    co_await at_offset(d, acknowledge, ring);
    co_await op_done(pop);
    co_await op_done(db);
    gaps += " " + std::to_string((long long)db->accepted - (long long)ack->finished);
    env.fw_auto_ack_reset = true;
    TB_CHECK(!(pop->rdata >> 31) || (pop->rdata & 0x3ff) < 16, "offset %d: MB_POP %08x names a non-admin tag", d,
             pop->rdata);
    pops += pop->rdata >> 31 ? " tag" : " empty";
    if (!co_await wait_not_ready(env)) co_return;
    uint32_t left = co_await env.apb.read(F_MB_STATUS);
    TB_CHECK((left & 0x7ff) == 0, "offset %d: MB_STATUS %x after the clear", d, left);
    co_await cycles(200);
    TB_CHECK(env.evt_count[EV_INV_DB] == events, "offset %d: doorbell next to the clear raised an event", d);
    TB_CHECK(!x->done, "offset %d: command rung during the reset completed", d);
    co_await until([&env] { return env.be.idle() && env.host.idle(); });
    env.forget_controller_state(false);
    env.fw_evt_mask = (1u << EV_COUNT) - 1;
    co_await env.apb.write(F_EVT_ENABLE, env.fw_evt_mask);
    if (!co_await fresh_queue(env, d)) {
      fail("offset %d: queue after the clear did not run", d);
      co_return;
    }
  }
  std::printf("FIGURE collide_doorbell_clear doorbell minus acknowledge cycles:%s\n", gaps.c_str());
  std::printf("FIGURE collide_doorbell_clear MB_POP behind the acknowledge:%s\n", pops.c_str());
  co_await env.drain();
}

// Firmware deletes a queue through its CFG word in the cycles around a
// doorbell to it that changes nothing. The doorbell is valid when taken
// first and invalid with reason 0 when taken after the delete.
TB_TEST(collide_delete_doorbell) {
  if (!co_await bringup(env, 1, 16)) co_return;
  env.host.lat_min = 20;
  env.host.lat_max = 60;
  // Setup cycle of the delete and the doorbell's BVALID rise
  struct Edges {
    uint32_t addr = 0;
    uint64_t setup = 0, b_rise = 0;
    bool b_last = false;
  };
  auto edges = std::make_shared<Edges>();
  env.each_cycle = [&env, edges] {
    if (env.top->apb_psel_i && !env.top->apb_penable_i && env.top->apb_pwrite_i && env.top->apb_paddr_i == edges->addr)
      edges->setup = env.now;
    bool b = env.top->s_axil_bvalid_o;
    if (b && !edges->b_last) edges->b_rise = env.now;
    edges->b_last = b;
  };

  unsigned bound_first = 0, bound_after = 0;
  for (int kind = 0; kind < 2 && !log().failed; kind++) {
    bool cq = kind == 1;
    Sweep seen;
    for (int d = -8; d <= 8 && !log().failed; d++) {
      auto c = env.make_flush(1);
      env.submit(1, c);
      co_await env.wait_done(c);
      co_await until([&env] { return env.cq[1].reaped == env.cq[1].posted; });
      co_await cycles(100);
      if (cq) {
        uint32_t cfg = co_await env.apb.read(f_sq(1, QF_CFG));
        co_await env.apb.write(f_sq(1, QF_CFG), cfg & ~(1u << 16));
        env.sq[1].exists = env.ref.sq[1].exists = false;
      }
      uint32_t addr = cq ? f_cq(1, QF_CFG) : f_sq(1, QF_CFG);
      uint32_t cfg = co_await env.apb.read(addr);
      edges->addr = addr;
      unsigned value = cq ? env.cq[1].head : env.sq[1].tail;
      uint64_t events = env.evt_count[EV_INV_DB];
      env.cq[1].reap = false;
      RegOpP del, db;
      std::function<void()> remove = [&env, &del, addr, cfg] { del = env.apb.push(true, addr, cfg & ~(1u << 16)); };
      std::function<void()> ring = [&env, &db, value, cq] { db = env.bar.post(cq ? 0x100c : 0x1008, value); };
      co_await at_offset(d, remove, ring);
      co_await op_done(del);
      co_await op_done(db);
      TB_CHECK(!del->err, "offset %d: deleting %s 1 answered PSLVERR", d, cq ? "CQ" : "SQ");
      co_await cycles(300);
      bool invalid = env.evt_count[EV_INV_DB] > events;
      if (edges->b_rise <= edges->setup) bound_first++;
      if (db->accepted >= del->finished) bound_after++;
      if (edges->b_rise <= edges->setup)
        TB_CHECK(!invalid, "offset %d: doorbell B @%llu by the delete's setup @%llu, yet taken after the delete", d,
                 (unsigned long long)edges->b_rise, (unsigned long long)edges->setup);
      if (db->accepted >= del->finished)
        TB_CHECK(invalid, "offset %d: doorbell accepted @%llu after the delete's PREADY @%llu, yet valid", d,
                 (unsigned long long)db->accepted, (unsigned long long)del->finished);
      if (invalid) {
        uint32_t want = dberr(value, 1, cq, 0);
        TB_CHECK(env.dberr_info.back() == want, "offset %d: DBERR_INFO %08x, expected %08x", d, env.dberr_info.back(),
                 want);
      }
      seen.push_back({d, !invalid});
      uint32_t now_cfg = co_await env.apb.read(addr);
      TB_CHECK(!(now_cfg & 1u << 16), "offset %d: %s 1 still exists after the delete", d, cq ? "CQ" : "SQ");
      env.sq[1].exists = env.ref.sq[1].exists = false;
      if (cq) {
        env.cq[1].exists = env.ref.cq[1].exists = false;
        if (!co_await env.create_cq(1, 16, 1)) {
          fail("offset %d: CQ 1 not recreated", d);
          break;
        }
      }
      if (!co_await env.create_sq(1, 16, 1)) {
        fail("offset %d: SQ 1 not recreated", d);
        break;
      }
      env.cq[1].reap = true;
    }
    // Late doorbells are the invalid ones, so the sweep reads the other way
    for (auto& s : seen) s.second = !s.second;
    check_one_switch(cq ? "collide_cq_delete_doorbell" : "collide_sq_delete_doorbell", seen);
  }
  std::printf("FIGURE collide_delete_doorbell rounds bound to go first %u, bound to go after %u\n", bound_first,
              bound_after);
  env.each_cycle = nullptr;
  co_await env.drain();
}

// Entries rung on an SQ whose CQ of four entries is full wait unfetched.
// Firmware deletes the SQ, then the host frees the CQ. The commands fetched
// before the delete complete and OUTSTANDING drains to zero, and the other
// entries are never read.
TB_TEST(collide_delete_unfetched) {
  if (!co_await small_cq_pair(env)) co_return;
  auto entries = std::make_shared<uint64_t>(0);
  env.on_sqe_read = [entries](unsigned q, unsigned n, uint64_t) {
    if (q == 1) *entries += n;
  };
  std::vector<CmdP> cmds;
  for (int i = 0; i < 14; i++) cmds.push_back(env.submit(1, env.make_flush(1)));
  co_await cycles(3000);
  uint64_t fetched = *entries;
  TB_CHECK(fetched < cmds.size(), "all %zu entries fetched into a full CQ", cmds.size());

  uint32_t cfg = co_await env.apb.read(f_sq(1, QF_CFG));
  co_await env.apb.write(f_sq(1, QF_CFG), cfg & ~(1u << 16));
  env.sq[1].exists = env.ref.sq[1].exists = false;
  uint64_t t0 = env.now;
  for (;;) {
    size_t done = std::count_if(cmds.begin(), cmds.end(), [](const CmdP& c) { return c->done; });
    if (done >= fetched || env.now - t0 > 20000) break;
    co_await env.bar.write(0x1004 + 8, host_reap(env, 1));
    co_await cycles(200);
  }
  co_await cycles(3000);
  co_await env.bar.write(0x1004 + 8, host_reap(env, 1));
  co_await cycles(500);

  TB_CHECK(*entries == fetched, "%llu entries read after the delete", (unsigned long long)(*entries - fetched));
  for (size_t i = 0; i < cmds.size(); i++)
    TB_CHECK(cmds[i]->done == (i < fetched), "command %zu of %zu, %llu fetched: completed %d", i, cmds.size(),
             (unsigned long long)fetched, cmds[i]->done);
  uint32_t outstanding = co_await env.apb.read(f_sq(1, QF_OUTSTANDING));
  TB_CHECK(outstanding == 0, "OUTSTANDING %u after the fetched commands completed", outstanding);
  std::printf("FIGURE collide_delete_unfetched entries fetched before the delete: %llu of %zu\n",
              (unsigned long long)fetched, cmds.size());

  // The unfetched commands are gone with the queue
  for (auto& c : cmds)
    if (!c->done) {
      c->dropped = true;
      env.ref.drop_io(*c);
      env.sq[1].out.erase(c->cid);
    }
  env.on_sqe_read = nullptr;
  co_await env.drain();
}

// Two SQs share a CQ and a vector. SQ 1 is deleted in the cycles around the
// back-end answer of its last command while SQ 2 streams. The last command
// completes once, OUTSTANDING drains to zero, and SQ 2 loses nothing.
TB_TEST(collide_shared_cq_delete) {
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;
  co_await env.setup_msix(1);
  if (!co_await env.create_cq(1, 64, 1)) co_return;
  if (!co_await env.create_sq(2, 64, 1)) co_return;
  env.host.lat_min = 20;
  env.host.lat_max = 100;
  env.be.lat_min = env.be.lat_max = 60;

  // Tag and answer cycle of the command the test follows
  struct Watch {
    Cmd* cmd = nullptr;
    unsigned descs = 0, tag = ~0u;
    uint64_t taken = 0, answered = 0;
  };
  auto watch = std::make_shared<Watch>();
  auto desc_prev = env.be.on_desc;
  env.be.on_desc = [&env, desc_prev, watch](const BeDesc& d) {
    desc_prev(d);
    if (watch->cmd && watch->cmd->descs != watch->descs) {
      watch->descs = watch->cmd->descs;
      watch->tag = d.tag;
      watch->taken = env.now;
    }
  };
  auto rsp_prev = env.be.on_rsp;
  env.be.on_rsp = [&env, rsp_prev, watch](const BeDesc& d, unsigned s) {
    rsp_prev(d, s);
    if (d.tag == watch->tag && !watch->answered) watch->answered = env.now;
  };

  Traffic t;
  t.queues = {2};
  t.depth = 8;
  t.count = 100000;
  t.max_blocks = 8;
  auto tr = start_traffic(env, t);
  std::vector<long long> gaps;
  for (int d = -6; d <= 6 && !log().failed; d++) {
    if (!co_await env.create_sq(1, 64, 1)) {
      fail("offset %d: SQ 1 not created", d);
      break;
    }
    uint32_t cfg = co_await env.apb.read(f_sq(1, QF_CFG));
    auto x = env.make_rw(false, 1, (1ull << 23) + 64 * (d + 6), 7);
    *watch = Watch{};
    watch->cmd = x.get();
    env.submit(1, x);
    co_await until([w = watch.get()] { return w->taken != 0; });
    // Lead chosen so that the delete ends next to the answer when no other
    // answer is due at the same time
    uint64_t due = watch->taken + 53 + d;
    co_await until([&env, due] { return env.now >= due; });
    auto del = env.apb.push(true, f_sq(1, QF_CFG), cfg & ~(1u << 16));
    co_await op_done(del);
    TB_CHECK(!del->err, "offset %d: delete of SQ 1 answered PSLVERR", d);
    uint64_t t0 = env.now;
    for (;;) {
      uint32_t left = co_await env.apb.read(f_sq(1, QF_OUTSTANDING));
      if (!left) break;
      if (env.now - t0 > 20000) {
        fail("offset %d: SQ 1 OUTSTANDING stays %u after its delete", d, left);
        co_return;
      }
      co_await cycles(16);
    }
    if (!co_await done_within(x, 2000)) {
      fail("offset %d: last command of the deleted SQ not completed after OUTSTANDING read 0", d);
      break;
    }
    gaps.push_back((long long)del->finished - (long long)watch->answered);
    uint64_t events = env.evt_count[EV_INV_DB];
    env.sq[1].exists = env.ref.sq[1].exists = false;
    co_await env.bar.write(0x1008, 1);
    co_await cycles(300);
    TB_CHECK(env.evt_count[EV_INV_DB] == events + 1 && env.dberr_info.back() == dberr(1, 1, false, 0),
             "offset %d: doorbell of the deleted SQ not reported as reason 0", d);
  }
  std::string line;
  for (auto g : gaps) line += " " + std::to_string(g);
  std::printf("FIGURE collide_shared_cq_delete delete minus answer cycles:%s\n", line.c_str());
  tr->stop = true;
  co_await until([tr = tr.get()] { return tr->inflight == 0; });
  co_await cycles(500);
  uint32_t inflight = co_await env.apb.read(f_cq(1, QF_OUTSTANDING));
  uint32_t outstanding = co_await env.apb.read(f_sq(2, QF_OUTSTANDING));
  TB_CHECK(inflight == 0 && outstanding == 0, "CQ 1 INFLIGHT %u and SQ 2 OUTSTANDING %u at rest", inflight,
           outstanding);
  env.be.on_desc = desc_prev;
  env.be.on_rsp = rsp_prev;
  co_await env.drain();
}

// SQ 1 shares CQ 1 with SQs 2 and 3 and is deleted while the CQEs of its
// last commands are still inside the block, and firmware polls OUTSTANDING.
// Every CQE of SQ 1 must have its AW before the read that returned 0 or
// among the first four AW handshakes from it. In even rounds the held
// answers of SQ 1 and SQ 2 come back together while the host raises AWREADY
// for one cycle in 20 to 80, so the last CQE of SQ 1 sits in the host write
// queue for many cycles after the count falls. In odd rounds SQs 2 and 3
// and pair 4 stream reads and writes to a host that stalls AW.
TB_TEST(collide_delete_outstanding) {
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;
  co_await env.setup_msix(1);
  co_await env.setup_msix(4);
  if (!co_await env.create_cq(1, 64, 1)) co_return;
  for (unsigned q = 1; q <= 3; q++)
    if (!co_await env.create_sq(q, 64, 1)) co_return;
  if (!co_await env.create_pair(4, 64)) co_return;
  env.host.lat_min = 20;
  env.host.lat_max = 200;
  env.be.lat_min = 20;
  env.be.lat_max = 200;

  // Commands on namespace 3 are held at the back end until the test lets go
  const unsigned HELD_NS = 3;
  auto held = std::make_shared<bool>(false);
  auto held_descs = std::make_shared<unsigned>(0);
  env.be.hold_if = [held](const BeDesc& d) { return *held && d.ns == HELD_NS - 1; };
  auto desc_prev = env.be.on_desc;
  env.be.on_desc = [desc_prev, held_descs](const BeDesc& d) {
    desc_prev(d);
    if (d.ns == HELD_NS - 1) ++*held_descs;
  };
  auto times = record_cqe_times(env);

  // AWREADY high in one cycle of each period while trickle is set
  bool trickle = false;
  unsigned period = 1;
  env.each_cycle = [&env, &trickle, &period] { env.host.hold_aw = trickle && env.now % period; };

  unsigned judged = 0, highest = 0, rounds_judged = 0;
  uint64_t write_lba = 2048;
  char what[96];
  for (unsigned r = 0; r < 12 && !log().failed; r++) {
    bool slow = r % 2 == 0;
    bool delete_first = chance(0.5);
    unsigned lead = urand(0, 40);
    period = urand(20, 80);
    std::snprintf(what, sizeof what, "round %u, %s, delete %s the answers by %u", r,
                  slow ? "AWREADY one cycle in each period" : "streaming", delete_first ? "ahead of" : "behind",
                  lead);
    if (r && !co_await env.create_sq(1, 64, 1)) {
      fail("%s: SQ 1 not created again", what);
      break;
    }

    // Background load
    std::shared_ptr<Traffic> tr;
    if (!slow) {
      Traffic t;
      t.queues = {2, 3, 4};
      t.depth = 24;
      t.count = 100000;
      t.max_blocks = 16;
      t.write_share = 0.3;
      t.random_offset = true;
      tr = start_traffic(env, t);
      env.host.aw_stall = {0.01, 300};
      co_await cycles(3000);
    }

    // Commands of SQ 1, and in slow rounds of SQ 2, wait at the back end
    *held = true;
    unsigned descs = *held_descs;
    std::vector<CmdP> last, others;
    unsigned n = urand(1, 12);
    for (unsigned i = 0; i < n; i++) {
      unsigned kind = urand(0, 3);
      if (kind == 0) {
        last.push_back(env.submit(1, env.make_flush(HELD_NS)));
      } else if (kind == 1) {
        last.push_back(env.submit(1, env.make_rw(true, HELD_NS, write_lba, 7)));
        write_lba = write_lba + 8 < 4096 ? write_lba + 8 : 2048;
      } else {
        PrpOpts o;
        o.offset = 4 * urand(0, 1023);
        last.push_back(env.submit(1, env.make_rw(false, HELD_NS, urand(0, 2040), urand(0, 7), o)));
      }
    }
    if (slow)
      for (unsigned i = urand(1, 6); i > 0; i--) others.push_back(env.submit(2, env.make_flush(HELD_NS)));
    unsigned want = descs + last.size() + others.size();
    uint64_t t0 = env.now;
    co_await until([&env, count = held_descs.get(), want, t0] { return *count >= want || env.now - t0 > 20000; });
    if (*held_descs < want) {
      fail("%s: %u of %u held descriptors reached the back end", what, *held_descs - descs, want - descs);
      break;
    }

    // Delete SQ 1 next to the answers of its commands
    uint32_t cfg = co_await env.apb.read(f_sq(1, QF_CFG));
    trickle = slow;
    if (!delete_first) {
      *held = false;
      co_await cycles(lead);
    }
    auto del = env.apb.push(true, f_sq(1, QF_CFG), cfg & ~(1u << 16));
    co_await until([del = del.get()] { return del->done; });
    TB_CHECK(!del->err, "%s: delete of SQ 1 answered PSLVERR", what);
    if (delete_first) {
      co_await cycles(lead);
      *held = false;
    }

    // Every fetched command completes, then the order is judged
    uint64_t zero = co_await outstanding_zero(env, 1, 100000, what);
    if (!zero) break;
    t0 = env.now;
    co_await until([&env, &last, t0] {
      return std::all_of(last.begin(), last.end(), [](const CmdP& c) { return c->done; }) || env.now - t0 > 20000;
    });
    trickle = false;
    for (auto& c : last) TB_CHECK(c->done, "%s: SQ 1 CID %u not completed after OUTSTANDING read 0", what, c->cid);
    auto [count, rank] = judge_after_zero(env, times, last, zero, what);
    judged += count;
    highest = std::max(highest, rank);
    rounds_judged += count > 0;
    note("%s: %u of %zu CQEs of SQ 1 issued from the OUTSTANDING read that returned 0, the last as handshake %u",
         what, count, last.size(), rank);
    env.sq[1].exists = env.ref.sq[1].exists = false;
    for (auto& c : others) co_await env.wait_done(c);
    if (tr) {
      tr->stop = true;
      co_await until([tr = tr.get()] { return tr->inflight == 0; });
      env.host.aw_stall = {};
    }
  }

  env.each_cycle = nullptr;
  env.host.hold_aw = false;

  // A check that never judged a CQE has not run
  TB_CHECK(judged > 0, "no CQE of a deleted SQ was issued after its OUTSTANDING read returned 0");
  std::printf("FIGURE collide_delete_outstanding %u CQEs in %u rounds judged after the 0 read, highest handshake %u\n",
              judged, rounds_judged, highest);
  env.on_cqe_seen = nullptr;
  env.be.hold_if = nullptr;
  env.be.on_desc = desc_prev;
  co_await env.drain();
}

// A register seen from both buses, read on one while the other writes it:
// CC_VIEW on APB against a CC write on BAR0, and the SQ tail shadow on APB
// against the tail doorbell
TB_TEST(collide_shared_register) {
  co_await env.fw_init();
  Sweep seen;
  uint32_t cc = 0;
  // Last APB setup cycle and last BVALID rise
  struct Edges {
    uint32_t addr = F_CC_VIEW;
    uint64_t setup = 0, b_rise = 0;
    bool b_last = false;
  };
  auto edges = std::make_shared<Edges>();
  env.each_cycle = [&env, edges] {
    if (env.top->apb_psel_i && !env.top->apb_penable_i && env.top->apb_paddr_i == edges->addr)
      edges->setup = env.now;
    bool b = env.top->s_axil_bvalid_o;
    if (b && !edges->b_last) edges->b_rise = env.now;
    edges->b_last = b;
  };
  for (int d = -4; d <= 4 && !log().failed; d++) {
    uint32_t next = ((d & 1) ? 7u : 6u) << 16 | 4u << 20;
    RegOpP w, r;
    std::function<void()> write = [&env, &w, next] { w = env.bar.post(R_CC, next); };
    std::function<void()> read = [&env, &r] { r = env.apb.push(false, F_CC_VIEW, 0); };
    co_await at_offset(d, write, read);
    co_await op_done(w);
    co_await op_done(r);
    uint32_t want = edges->setup >= edges->b_rise ? next : cc;
    TB_CHECK(r->rdata == want, "offset %d: CC_VIEW %08x with setup @%llu and B @%llu, expected %08x", d, r->rdata,
             (unsigned long long)edges->setup, (unsigned long long)edges->b_rise, want);
    seen.push_back({d, r->rdata == next});
    cc = next;
    uint32_t settled = co_await env.apb.read(F_CC_VIEW);
    TB_CHECK(settled == cc, "CC_VIEW %08x after CC %08x", settled, cc);
  }
  check_one_switch("collide_cc_view", seen);

  if (!co_await env.enable()) co_return;
  co_await env.setup_msix(1);
  if (!co_await env.create_pair(1, 64)) co_return;
  seen.clear();
  edges->addr = f_sq(1, QF_DB);
  unsigned bound_new = 0;
  for (int d = -6; d <= 6 && !log().failed; d++) {
    unsigned old_tail = env.sq[1].tail;
    auto x = env.submit(1, env.make_flush(1), false);
    unsigned tail = env.sq[1].tail;
    RegOpP w, r;
    std::function<void()> ring = [&env, &w, tail] { w = env.bar.post(0x1008, tail); };
    std::function<void()> read = [&env, &r] { r = env.apb.push(false, f_sq(1, QF_DB), 0); };
    co_await at_offset(d, ring, read);
    co_await op_done(w);
    co_await op_done(r);
    TB_CHECK(r->rdata == old_tail || r->rdata == tail, "offset %d: SQ 1 tail shadow %u, doorbell moved %u to %u", d,
             r->rdata, old_tail, tail);
    if (edges->setup >= edges->b_rise) bound_new++;
    if (edges->setup >= edges->b_rise)
      TB_CHECK(r->rdata == tail, "offset %d: tail shadow %u read with setup @%llu after the doorbell's B @%llu", d,
               r->rdata, (unsigned long long)edges->setup, (unsigned long long)edges->b_rise);
    seen.push_back({d, r->rdata == tail});
    co_await env.wait_done(x);
  }
  check_one_switch("collide_tail_shadow", seen);
  std::printf("FIGURE collide_tail_shadow reads bound to see the doorbell: %u\n", bound_new);
  env.each_cycle = nullptr;
  co_await env.drain();
}

// An invalid-doorbell event meeting the EVT_STATUS write that clears its
// bit. fw_irq_o shows the bit, and its fall after a plain clear gives the
// distance from a register edge to the pin. An event set on the clear's edge
// or later must stay set, and one set before it is cleared.
TB_TEST(collide_event_clear) {
  if (!co_await bringup(env, 1, 16)) co_return;
  struct Pin {
    bool last = false;
    uint64_t rise = 0, fall = 0;
  };
  auto pin = std::make_shared<Pin>();
  env.each_cycle = [&env, pin] {
    bool v = env.top->fw_irq_o;
    if (v && !pin->last) pin->rise = env.now;
    if (!v && pin->last) pin->fall = env.now;
    pin->last = v;
  };
  env.fw_evt_mask = 0;
  co_await env.apb.write(F_EVT_ENABLE, 1);
  co_await env.apb.write(F_EVT_STATUS, ~0u);
  co_await cycles(20);

  // Calibration: doorbell to pin, and clear to pin
  uint64_t pushed = env.now;
  auto db = env.bar.post(0x1000 + 8 * 100, 0);
  co_await until([pin = pin.get(), pushed] { return pin->rise > pushed; });
  uint64_t to_event = pin->rise - pushed;
  co_await cycles(50);
  uint64_t clear_pushed = env.now;
  auto clear = env.apb.push(true, F_EVT_STATUS, 1);
  co_await op_done(clear);
  co_await until([pin = pin.get(), clear_pushed] { return pin->fall > clear_pushed; });
  uint64_t pin_lag = pin->fall - clear->finished, clear_time = clear->finished - clear_pushed;
  note("invalid doorbell to fw_irq_o %llu cycles, clear to pin %llu, clear push to answer %llu",
       (unsigned long long)to_event, (unsigned long long)pin_lag, (unsigned long long)clear_time);

  // In the first pass bit 0 is clear before each round, so the pin shows
  // the event. In the second an older invalid doorbell has set it already,
  // and the event's edge is taken from the first pass's latency, which the
  // first pass checks. DBERR_INFO must then name the newer doorbell exactly
  // when the clear came first. The pin is masked in the second pass, so the
  // firmware model does not poll the bus while the bit is set.
  for (int preset = 0; preset < 2 && !log().failed; preset++) {
    if (preset) co_await env.apb.write(F_EVT_ENABLE, 0);
    std::map<long long, unsigned> covered;
    std::string same_cycle_info;
    for (int target = -4; target <= 4 && !log().failed; target++) {
      co_await cycles(50);
      unsigned value = 10 + target + 4 * preset;
      if (preset) {
        co_await env.bar.write(0x1000 + 8 * 101, 1);
        co_await cycles(to_event + 20);
      }
      long long lead = (long long)to_event - (long long)pin_lag - (long long)clear_time - target;
      RegOpP ring, w1c;
      uint64_t start = env.now, ring_pushed = 0;
      std::function<void()> doorbell = [&env, &ring, &ring_pushed, value] {
        ring = env.bar.post(0x1000 + 8 * 100, value);
        ring_pushed = env.now;
      };
      std::function<void()> write = [&env, &w1c] { w1c = env.apb.push(true, F_EVT_STATUS, 1); };
      co_await at_offset((int)lead, doorbell, write);
      co_await op_done(ring);
      co_await op_done(w1c);
      long long predicted = (long long)(ring_pushed + to_event) - (long long)pin_lag;
      if (!preset) {
        co_await until([pin = pin.get(), start, &env] { return pin->rise > start || env.now > start + 500; });
        TB_CHECK(pin->rise > start, "target %d: invalid doorbell never raised fw_irq_o", target);
        if (log().failed) break;
        long long seen_edge = (long long)pin->rise - (long long)pin_lag;
        TB_CHECK(seen_edge == predicted, "target %d: event edge @%lld, the calibration gave @%lld", target, seen_edge,
                 predicted);
      }
      long long delta = predicted - (long long)w1c->finished;
      co_await cycles(20);
      uint32_t status = co_await env.apb.read(F_EVT_STATUS);
      uint32_t info = co_await env.apb.read(F_DBERR_INFO);
      bool set = status & 1;
      covered[delta]++;
      TB_CHECK(set == (delta >= 0), "%s event %lld cycles after the clearing write's edge: EVT_STATUS bit 0 is %u",
               preset ? "second" : "first", delta, set);
      // The event on the clear's edge counts as after the clear
      uint32_t want = (delta >= 0 || !preset) ? dberr(value, 100, false, 0) : dberr(1, 101, false, 0);
      TB_CHECK(info == want, "%s event %lld cycles after the clear: DBERR_INFO %08x, expected %08x",
               preset ? "second" : "first", delta, info, want);
      if (delta == 0 && preset) same_cycle_info = info == dberr(value, 100, false, 0) ? "newer" : "older";
      co_await env.apb.write(F_EVT_STATUS, 1);
      co_await until([pin = pin.get()] { return !pin->last; });
    }
    if (preset) co_await env.apb.write(F_EVT_ENABLE, 1);
    std::string line;
    for (auto& [delta, n] : covered) line += " " + std::to_string(delta);
    std::printf("FIGURE collide_event_clear %s, event minus clear edges:%s\n", preset ? "bit set" : "bit clear",
                line.c_str());
    if (preset) std::printf("FIGURE collide_event_clear same-cycle DBERR_INFO names the %s doorbell\n",
                            same_cycle_info.c_str());
    TB_CHECK(covered.count(0) && covered.count(-1) && covered.count(1), "sweep missed the cycles next to the clear");
  }
  env.each_cycle = nullptr;
  env.fw_evt_mask = (1u << EV_COUNT) - 1;
  co_await env.apb.write(F_EVT_ENABLE, env.fw_evt_mask);
  co_await env.drain();
}

// A second SQ tail doorbell 1 to 10 cycles behind the first, landing while
// the first one's fetch is reserved. Each entry is read exactly once.
TB_TEST(collide_doorbell_fetch) {
  if (!co_await bringup(env, 1, 64)) co_return;
  env.host.lat_min = 20;
  env.host.lat_max = 60;
  auto entries = std::make_shared<uint64_t>(0);
  env.on_sqe_read = [entries](unsigned q, unsigned n, uint64_t) {
    if (q == 1) *entries += n;
  };
  env.bar.pipelined = true;
  for (int d = 1; d <= 10 && !log().failed; d++) {
    uint64_t before = *entries;
    auto a = env.submit(1, env.make_flush(1), false);
    unsigned first = env.sq[1].tail;
    auto b = env.submit(1, env.make_flush(1), false);
    unsigned second = env.sq[1].tail;
    env.bar.post(0x1008, first);
    co_await cycles(d);
    env.bar.post(0x1008, second);
    co_await env.wait_done(a);
    co_await env.wait_done(b);
    co_await cycles(100);
    TB_CHECK(*entries - before == 2, "offset %d: %llu SQ entries read for two commands", d,
             (unsigned long long)(*entries - before));
  }
  env.bar.pipelined = false;
  env.on_sqe_read = nullptr;
  co_await env.drain();
}

// Completions parked on a full CQ of four entries are written in park order,
// which is the order of their back-end answers, also when those are taken in
// consecutive cycles.
// A fresh completion answered in the cycles around the head doorbell that
// starts the drain is parked behind them, even when the doorbell freed room
// for it, and a doorbell that frees one slot lets only the oldest out. All
// three are fetched before the CQ fills, because an SQ whose CQ has parked
// completions is not fetched from. They are Flushes of NSIDs 1 to 3, so the
// back end can hold each answer on its own.
TB_TEST(collide_park_order) {
  if (!co_await small_cq_pair(env)) co_return;
  auto cqe_aw = record_cqe_times(env);
  auto held = std::make_shared<std::set<unsigned>>();
  env.be.hold_if = [held](const BeDesc& d) { return d.op == BE_FLUSH && held->count(d.ns) > 0; };
  auto answered = std::make_shared<std::map<unsigned, uint64_t>>();
  auto rsp_prev = env.be.on_rsp;
  env.be.on_rsp = [&env, rsp_prev, answered](const BeDesc& d, unsigned s) {
    if (rsp_prev) rsp_prev(d, s);
    if (d.op == BE_FLUSH) (*answered)[d.ns] = env.now;
  };

  unsigned swapped = 0;
  for (int release_all = 1; release_all >= 0 && !log().failed; release_all--) {
    for (int d = -6; d <= 6 && !log().failed; d++) {
      std::vector<CmdP> fill;
      for (int i = 0; i < 3; i++) fill.push_back(env.submit(1, env.make_flush(1)));
      for (auto& c : fill) co_await env.wait_done(c);
      *held = {0, 1, 2};
      uint64_t descs = env.be.descs;
      auto first = env.submit(1, env.make_flush(1));
      auto second = env.submit(1, env.make_flush(2));
      auto fresh = env.submit(1, env.make_flush(3));
      co_await until([&env, descs] { return env.be.descs >= descs + 3; });
      co_await cycles(400);
      // On odd offsets both answers go together and the back end picks
      // their order, so they are taken in consecutive cycles
      held->erase(0);
      if (d & 1) held->erase(1);
      co_await cycles(400);
      held->erase(1);
      co_await cycles(400);
      TB_CHECK(!first->done && !second->done, "offset %d: completion written into a full CQ", d);
      unsigned first_ns = 0, second_ns = 1;
      if (answered->at(1) < answered->at(0)) {
        std::swap(first, second);
        std::swap(first_ns, second_ns);
        swapped++;
      }
      uint32_t phase = co_await env.apb.read(f_cq(1, QF_HEAD));
      TB_CHECK(phase & 2, "offset %d: waiting bit clear with two completions parked", d);

      HostCq& h = env.cq[1];
      unsigned oldest = h.head;
      unsigned head = host_reap(env, 1);
      if (!release_all) head = (oldest + 1) % h.size;
      RegOpP db;
      std::function<void()> release = [held] { held->clear(); };
      std::function<void()> ring = [&env, &db, head] { db = env.bar.post(0x1004 + 8, head); };
      co_await at_offset(d, release, ring);
      co_await op_done(db);
      if (!release_all) {
        co_await env.wait_done(first);
        co_await cycles(400);
        TB_CHECK(!second->done && !fresh->done, "offset %d: one freed slot let more than the oldest out", d);
        head = host_reap(env, 1);
        co_await env.bar.write(0x1004 + 8, head);
      }
      std::vector<CmdP> parked = {first, second, fresh};
      for (auto& c : parked) co_await done_within(c, 5000);
      if (!first->done || !second->done || !fresh->done) {
        std::vector<uint32_t> words = co_await queue_words(env, 1);
        fail("offset %d, %s released: CQEs written first %d second %d fresh %d; CQ head %u tail %u phase %x", d,
             release_all ? "all" : "one slot", first->done, second->done, fresh->done, words[3], words[4], words[5]);
        break;
      }
      uint64_t a = (*cqe_aw)[first.get()], b = (*cqe_aw)[second.get()], f = (*cqe_aw)[fresh.get()];
      TB_CHECK(a < b && b < f,
               "offset %d: answers @%llu and @%llu, CQEs issued @%llu, @%llu and fresh @%llu, expected in answer order",
               d, (unsigned long long)answered->at(first_ns), (unsigned long long)answered->at(second_ns),
               (unsigned long long)a, (unsigned long long)b, (unsigned long long)f);
      head = host_reap(env, 1);
      co_await env.bar.write(0x1004 + 8, head);
    }
  }
  std::printf("FIGURE collide_park_order rounds answered second first: %u\n", swapped);
  env.be.hold_if = nullptr;
  env.be.on_rsp = rsp_prev;
  env.on_cqe_seen = nullptr;
  co_await env.drain();
}

// CC.EN cleared 1 to 40 cycles after it was set, while the admin queues
// load. The load finishes, a controller reset follows and ends with
// CSTS.RDY 0, and the next enable brings the controller up as usual. Event
// 6 is set exactly when CC.EN read 1 for six cycles or more.
TB_TEST(collide_enable_clear) {
  co_await env.fw_init();
  std::string events;
  // Cycles in which BVALID rises, so CC.EN is seen to change there
  auto b_rises = std::make_shared<std::vector<uint64_t>>();
  env.each_cycle = [&env, b_rises, last = false]() mutable {
    bool b = env.top->s_axil_bvalid_o;
    if (b && !last) b_rises->push_back(env.now);
    last = b;
  };
  for (unsigned gap : {1u, 2u, 3u, 4u, 5u, 6u, 7u, 8u, 12u, 20u, 40u}) {
    if (log().failed) break;
    uint64_t quiet = env.evt_count[EV_RESET_QUIET], enabled = env.evt_count[EV_ENABLED];
    co_await env.bar.write(R_AQA, 31 | 31 << 16);
    co_await env.bar.write(R_ASQ, (uint32_t)SQ_REGION);
    co_await env.bar.write(R_ASQ + 4, (uint32_t)(SQ_REGION >> 32));
    co_await env.bar.write(R_ACQ, (uint32_t)CQ_REGION);
    co_await env.bar.write(R_ACQ + 4, (uint32_t)(CQ_REGION >> 32));
    uint32_t cc = 1 | 6u << 16 | 4u << 20;
    env.bar.pipelined = true;
    auto on = env.bar.post(R_CC, cc);
    co_await cycles(gap);
    auto off = env.bar.post(R_CC, cc & ~1u);
    co_await op_done(on);
    co_await op_done(off);
    env.bar.pipelined = false;
    uint64_t en_cycles = b_rises->back() - (*b_rises)[b_rises->size() - 2];
    uint64_t t0 = env.now;
    co_await until([&env, quiet, t0] { return env.evt_count[EV_RESET_QUIET] > quiet || env.now - t0 > 20000; });
    TB_CHECK(env.evt_count[EV_RESET_QUIET] > quiet, "gap %u: no reset followed the load", gap);
    uint32_t state = 0, csts = 0;
    for (;;) {
      state = co_await env.apb.read(F_CTL_STATUS);
      csts = co_await env.bar.read(R_CSTS);
      if ((state & 15) == 0 || env.now - t0 > 20000) break;
      co_await cycles(20);
    }
    TB_CHECK((state & 15) == 0 && !(csts & 1), "gap %u: CTL_STATUS %x and CSTS %x after the reset", gap, state, csts);
    co_await cycles(200);
    csts = co_await env.bar.read(R_CSTS);
    TB_CHECK(!(csts & 1), "gap %u: CSTS.RDY %x rose after the reset", gap, csts);
    env.forget_controller_state(false);
    uint64_t seen = env.evt_count[EV_ENABLED] - enabled;
    events += " " + std::to_string(en_cycles) + ":" + std::to_string(seen);
    // The load ends in the sixth cycle of CC.EN at 1
    TB_CHECK(seen == (en_cycles >= 6 ? 1u : 0u), "gap %u: CC.EN at 1 for %llu cycles gave %llu enabled events", gap,
             (unsigned long long)en_cycles, (unsigned long long)seen);
  }
  env.each_cycle = nullptr;
  std::printf("FIGURE collide_enable_clear CC.EN cycles at 1:enabled events:%s\n", events.c_str());
  if (!co_await env.enable()) co_return;
  co_await admin_rounds(env, 4);
  co_await env.setup_msix(1);
  if (!co_await env.create_pair(1, 64)) co_return;
  auto c = env.submit(1, env.make_rw(false, 1, 0, 7));
  co_await env.wait_done(c);
  co_await env.drain();
}

// An Abort match and a controller reset both want the cancel port, which the
// back end holds for 40 cycles. The arm and the CC.EN clear are swept across
// each other: exactly one cancel-all goes out, at most one cancel-one names
// the target's tag, the reset completes and leaves the slot idle.
TB_TEST(collide_cancel_reset) {
  if (!co_await bringup(env, 1, 64)) co_return;
  uint32_t cc = co_await env.bar.read(R_CC);
  struct Cancels {
    int tag = -1;
    std::string order;
    unsigned others = 0;
  };
  auto log_cancels = std::make_shared<Cancels>();
  bool hold_second = false;
  env.be.on_cancel = [&env, log_cancels, &hold_second](bool all, unsigned tag) {
    if (all)
      log_cancels->order += 'A';
    else if ((int)tag == log_cancels->tag)
      log_cancels->order += 'O';
    else
      log_cancels->others++;
    if (hold_second) env.be.hold_cancel = true;
  };
  auto scoreboard_desc = env.be.on_desc;
  env.be.on_desc = [scoreboard_desc, log_cancels](const BeDesc& d) {
    scoreboard_desc(d);
    log_cancels->tag = d.tag;
  };

  // In the second pass the back end takes the first cancel and then holds
  // the port for 3,000 cycles. A cancel-one of the old epoch that waited
  // that long must not reach the tag of the first command after the reset.
  std::string orders, pending_at_clear;
  for (int pass = 0; pass < 2 && !log().failed; pass++) {
    hold_second = pass == 1;
    std::vector<int> offsets;
    for (int d = -6; d <= 6; d++)
      if (!pass || (d <= 0 && !(d & 1))) offsets.push_back(d);
    for (int d : offsets) {
      if (log().failed) break;
      *log_cancels = Cancels{};
      env.be.lat_min = env.be.lat_max = 60000;
      auto x = env.submit(1, env.make_rw(false, 1, 8192 * (d + 6), 4095));
      uint64_t seen = 0;
      for (;;) {
        co_await cycles(2000);
        if (env.be.descs == seen) break;
        seen = env.be.descs;
      }
      co_await env.apb.write(f_abort_id(0), x->cid | 1u << 16);
      env.be.hold_cancel = true;
      RegOpP arm, off;
      std::function<void()> arm_slot = [&env, &arm] { arm = env.apb.push(true, f_abort_ctrl(0), 1); };
      std::function<void()> disable = [&env, &off, cc] { off = env.bar.post(R_CC, cc & ~1u); };
      co_await at_offset(d, arm_slot, disable);
      co_await op_done(arm);
      co_await op_done(off);
      co_await cycles(40);
      env.be.hold_cancel = false;
      env.be.lat_min = 20;
      env.be.lat_max = 300;
      if (pass) {
        co_await cycles(3000);
        bool waiting = env.top->be_cancel_valid_o;
        uint32_t csts = co_await env.bar.read(R_CSTS);
        pending_at_clear += waiting ? ((csts & 1) ? " held-ready" : " held-cleared") : " none";
        TB_CHECK(!waiting || (csts & 1), "offset %d: CSTS.RDY fell with a cancel still on the port", d);
        hold_second = false;
        env.be.hold_cancel = false;
      }
      if (!co_await wait_not_ready(env)) co_return;
      TB_CHECK(!x->done, "offset %d: the target completed though the reset began", d);
      uint32_t slot = co_await env.apb.read(f_abort_ctrl(0));
      TB_CHECK(slot == 0, "offset %d: Abort slot reads %x after the reset", d, slot);
      co_await until([&env] { return env.be.idle() && env.host.idle(); });
      env.forget_controller_state(false);
      if (!co_await env.enable() || !co_await env.create_pair(1, 64)) {
        fail("offset %d: no queue after the reset", d);
        co_return;
      }
      auto y = env.submit(1, env.make_rw(false, 1, 8192 * (d + 6) + 4096, 7));
      if (!co_await done_within(y, 20000)) {
        fail("offset %d: first command after the reset not completed", d);
        co_return;
      }
      hold_second = pass == 1;
      const std::string& o = log_cancels->order;
      TB_CHECK(std::count(o.begin(), o.end(), 'A') == 1 && std::count(o.begin(), o.end(), 'O') <= 1 &&
                   !log_cancels->others,
               "offset %d: cancels %s and %u of other tags", d, o.c_str(), log_cancels->others);
      orders += " " + o;
    }
  }
  std::printf("FIGURE collide_cancel_reset cancels by offset:%s\n", orders.c_str());
  std::printf("FIGURE collide_cancel_reset second cancel held 3,000 cycles, with CSTS.RDY:%s\n",
              pending_at_clear.c_str());
  env.be.on_desc = scoreboard_desc;
  env.be.on_cancel = nullptr;
  co_await env.drain();
}

// flr_req_i raised in the cycles around the acknowledge that ends a
// controller reset. Seen before the clear, the clear is an FLR clear as well
// and flr_done_o rises with it. Seen after, a second sequence runs and asks
// for its own acknowledge. Either way the FLR's effects are in place.
TB_TEST(collide_flr_clear) {
  Sweep seen;
  for (int d = -4; d <= 6 && !log().failed; d++) {
    if (!co_await bringup(env, 1, 64)) co_return;
    auto c = env.submit(1, env.make_rw(false, 1, 64 * (d + 4), 7));
    co_await env.wait_done(c);
    uint64_t quiet = env.evt_count[EV_RESET_QUIET];
    env.fw_auto_ack_reset = false;
    uint32_t cc = co_await env.bar.read(R_CC);
    co_await env.bar.write(R_CC, cc & ~1u);
    co_await until([&env, quiet] { return env.evt_count[EV_RESET_QUIET] > quiet; });
    std::function<void()> acknowledge = [&env] { env.apb.push(true, F_CTL_ACK, 1); };
    std::function<void()> flr = [&env] { env.top->flr_req_i = 1; };
    co_await at_offset(d, acknowledge, flr);
    uint64_t t0 = env.now;
    co_await until([&env, quiet, t0] {
      return env.top->flr_done_o || env.evt_count[EV_RESET_QUIET] > quiet + 1 || env.now - t0 > 20000;
    });
    bool second = !env.top->flr_done_o && env.evt_count[EV_RESET_QUIET] > quiet + 1;
    if (second) {
      uint32_t state = co_await env.apb.read(F_CTL_STATUS);
      TB_CHECK((state & 0x1f) == 0x19, "offset %d: CTL_STATUS %x at the second reset quiet", d, state);
      co_await env.apb.write(F_CTL_ACK, 1);
      co_await until([&env, t0] { return env.top->flr_done_o || env.now - t0 > 20000; });
    }
    TB_CHECK(env.top->flr_done_o, "offset %d: flr_done_o never rose", d);
    seen.push_back({d, second});
    uint32_t csts = co_await env.bar.read(R_CSTS);
    uint32_t mask = co_await env.bar.read(0x200c + 16);
    uint32_t ns = co_await env.apb.read(F_NS + 8);
    uint32_t state = co_await env.apb.read(F_CTL_STATUS);
    TB_CHECK(csts == 0 && (mask & 1) && !(ns & 1) && (state & 15) == 11,
             "offset %d: after the FLR CSTS %x, vector 1 control %x, NSID 1 config %x, CTL_STATUS %x", d, csts, mask,
             ns, state);
    env.top->flr_req_i = 0;
    co_await until([&env] { return !env.top->flr_done_o; });
    env.fw_auto_ack_reset = true;
    env.forget_controller_state(true);
  }
  check_one_switch("collide_flr_clear", seen);
  if (!co_await bringup(env, 1, 64)) co_return;
  auto c = env.submit(1, env.make_rw(false, 1, 0, 7));
  co_await env.wait_done(c);
  co_await env.drain();
}

// A normal shutdown and an SQ tail doorbell up to 24 cycles ahead of it.
// An entry whose SQE read was issued completes, one that was not is never
// read, and the shutdown completes either way.
TB_TEST(collide_shutdown_doorbell) {
  if (!co_await bringup(env, 1, 64)) co_return;
  uint32_t cc = co_await env.bar.read(R_CC);
  Sweep seen;
  for (int d = -24; d <= 4 && !log().failed; d++) {
    uint64_t start = env.now;
    auto x = env.submit(1, env.make_flush(1), false);
    unsigned tail = env.sq[1].tail;
    env.bar.pipelined = true;
    RegOpP shut, db;
    std::function<void()> shutdown = [&env, &shut, cc] { shut = env.bar.post(R_CC, cc | 1u << 14); };
    std::function<void()> ring = [&env, &db, tail] { db = env.bar.post(0x1008, tail); };
    co_await at_offset(d, shutdown, ring);
    co_await op_done(shut);
    co_await op_done(db);
    env.bar.pipelined = false;
    uint64_t t0 = env.now;
    for (;;) {
      uint32_t csts = co_await env.bar.read(R_CSTS);
      if (((csts >> 2) & 3) == 2) break;
      if (env.now - t0 > 50000) {
        fail("offset %d: shutdown never completed", d);
        co_return;
      }
      co_await cycles(20);
    }
    bool read = env.sq[1].last_sqe_ar > start;
    if (read)
      TB_CHECK(co_await done_within(x, 20000), "offset %d: entry read at the shutdown never completed", d);
    co_await cycles(2000);
    TB_CHECK(env.sq[1].last_sqe_ar > start == read && x->done == read,
             "offset %d: entry read %d and completed %d after the shutdown was complete", d,
             env.sq[1].last_sqe_ar > start, x->done);
    seen.push_back({d, !read});
    if (!co_await env.disable()) co_return;
    if (!co_await fresh_queue(env, d)) {
      fail("offset %d: queue after the shutdown did not run", d);
      co_return;
    }
  }
  check_one_switch("collide_shutdown_doorbell", seen);
  co_await env.drain();
}

// Masks that meet a message at the head of the tn_irq message queue. First
// the CQE of a Flush on vector 1 goes into the host write queue among the
// data bursts of a read, so its message can be left waiting for room when
// vector 1 is masked. Then the release of vector 5 and the message of a CQE
// on it wait behind the release of vector 4, a short mask marks both held,
// and AWREADY comes back around the unmask. The reference model judges every
// message.
TB_TEST(collide_msix_head) {
  if (!co_await bringup(env, 5, 64)) co_return;
  fast_peers(env);
  env.msix_mask_race = true;
  env.msix_ref_checks = true;
  env.strict_msix = false;

  struct Sent {
    unsigned vector;
    uint64_t aw;
    uint32_t data;
  };
  auto sent = std::make_shared<std::vector<Sent>>();
  env.on_msix_write = [sent](unsigned v, const HostWrite& w, uint64_t, uint32_t data) {
    sent->push_back({v, w.aw_cycle, data});
  };
  auto from = [sent](uint64_t start, int vector) {
    unsigned n = 0;
    for (auto& m : *sent)
      if (m.aw >= start && (vector < 0 || m.vector == (unsigned)vector)) n++;
    return n;
  };
  auto pba_matches = [&env](uint32_t word, const char* what) {
    for (unsigned v = 1; v <= 5; v++)
      TB_CHECK(((word >> v) & 1) == env.ref.msix.pba(v), "%s: PBA bit %u reads %u, the model gives %u", what, v,
               (word >> v) & 1, env.ref.msix.pba(v));
  };
  auto mask_vectors = [&env](std::vector<unsigned> vectors, uint32_t value) -> Task<> {
    for (unsigned v : vectors) co_await env.bar.write(0x200c + 16 * v, value);
  };
  auto hold_flush = std::make_shared<bool>(false);
  env.be.hold_if = [hold_flush](const BeDesc& d) { return *hold_flush && d.op == BE_FLUSH; };
  static const char* const names[] = {"vector", "function", "enable"};
  uint32_t data = 0x7000;
  uint64_t lba = 0;
  char what[96];
  unsigned went_late = 0, held_back = 0;

  // Message withdrawn while presented
  for (int cause = 0; cause < 3 && !log().failed; cause++) {
    for (bool ahead : {false, true}) {
      for (int d = 24; d <= 47 && !log().failed; d++) {
        std::snprintf(what, sizeof what, "%s mask%s, offset %d", names[cause], ahead ? " behind a release" : "", d);
        uint64_t before = env.msix_count[1];
        if (ahead) {
          co_await mask_vectors({2}, 1);
          co_await env.wait_done(env.submit(2, env.make_flush(1)));
          co_await cycles(100);
        }
        env.host.hold_aw = true;
        if (ahead) {
          co_await mask_vectors({2}, 0);
          co_await cycles(20);
        }

        // The offsets put the Flush CQE ahead of, among and behind the first
        // bursts of the read, whose timing varies from round to round
        *hold_flush = true;
        uint64_t descs = env.be.descs;
        auto x = env.submit(1, env.make_flush(1));
        co_await until([&env, descs] { return env.be.descs > descs; });
        descs = env.be.descs;
        auto y = env.submit(3, env.make_rw(false, 1, lba, 7));
        lba += 8;
        co_await until([&env, descs] { return env.be.descs > descs; });
        co_await cycles(d);
        *hold_flush = false;
        co_await cycles(30);

        uint64_t start = env.now + 1;
        if (cause == 1) env.top->msix_fmask_i = 1;
        if (cause == 2) env.top->msix_en_i = 0;
        if (!cause) {
          auto w = env.bar.post(0x200c + 16, 1);
          co_await op_done(w);
          start = w->b_valid;
        }
        co_await cycles(40);
        env.host.hold_aw = false;
        if (!co_await done_within(x, 5000) || !co_await done_within(y, 5000)) {
          fail("%s: command not completed", what);
          break;
        }
        co_await cycles(200);

        // Late messages from cycle S
        unsigned late = from(start, cause ? -1 : 1);
        TB_CHECK(late <= MSIX_LATE_MESSAGES, "%s: %u messages from S @%llu, limit %u", what, late,
                 (unsigned long long)start, MSIX_LATE_MESSAGES);
        for (auto& m : *sent) {
          if (m.aw < start || (m.vector != 1 && !cause)) continue;
          TB_CHECK(env.aw_rank(start, m.aw) <= MSIX_LATE_HANDSHAKES,
                   "%s: vector %u message is AW handshake %u from S, limit %u", what, m.vector,
                   env.aw_rank(start, m.aw), MSIX_LATE_HANDSHAKES);
        }

        // Sent or pending, never both
        uint64_t count = env.msix_count[1] - before;
        uint32_t pba = co_await env.bar.read(0x3000);
        bool pending = (pba >> 1) & 1;
        TB_CHECK(count + pending == 1, "%s: %llu messages sent and PBA bit %u for one CQE", what,
                 (unsigned long long)count, pending);
        (pending ? held_back : went_late)++;
        pba_matches(pba, what);

        // New data under the mask, then one release carrying it
        data++;
        co_await env.bar.write(0x2008 + 16, data);
        uint64_t unmask = env.now;
        if (cause == 1) env.top->msix_fmask_i = 0;
        if (cause == 2) env.top->msix_en_i = 1;
        if (!cause) co_await mask_vectors({1}, 0);
        co_await cycles(200);
        TB_CHECK(from(unmask, 1) == (pending ? 1u : 0u), "%s: unmask sent %u messages with PBA bit %u", what,
                 from(unmask, 1), pending);
        for (auto& m : *sent)
          if (m.vector == 1 && m.aw >= unmask)
            TB_CHECK(m.data == data, "%s: release of vector 1 carries data %x, the entry holds %x", what, m.data, data);
        TB_CHECK(env.msix_count[1] - before == 1, "%s: %llu messages in all for one CQE", what,
                 (unsigned long long)(env.msix_count[1] - before));
        pba = co_await env.bar.read(0x3000);
        TB_CHECK(!(pba & 2), "%s: PBA %x after the unmask", what, pba);
        pba_matches(pba, what);
      }
    }
  }

  std::printf("FIGURE collide_msix_head vector 1 messages sent late in %u rounds, held in the PBA in %u\n", went_late,
              held_back);

  // Held messages dropped as their vector is released
  const unsigned v = 5;
  for (unsigned pulse : {0u, 2u}) {
    for (int d = -4; d <= 4 && !log().failed; d++) {
      std::snprintf(what, sizeof what, "mask pulse %u, AWREADY offset %d", pulse, d);
      uint64_t round = env.now;
      co_await mask_vectors({2, 3, 4, 5}, 1);
      std::vector<CmdP> cmds;
      for (unsigned q = 2; q <= 5; q++) cmds.push_back(env.submit(q, env.make_flush(1)));
      for (auto& c : cmds) co_await env.wait_done(c);
      co_await cycles(100);
      uint32_t pba = co_await env.bar.read(0x3000);
      TB_CHECK((pba & 0x3e) == 0x3c, "%s: PBA %x before the releases", what, pba);

      // Releases of 2 and 3 fill the beat buffer, 4 and 5 wait behind them
      env.host.hold_aw = true;
      co_await mask_vectors({2, 3, 4, 5}, 0);
      co_await cycles(30);
      auto y = env.submit(v, env.make_flush(1));
      co_await until([&env] { return env.be.idle(); });
      co_await cycles(100);

      auto w = env.bar.post(0x200c + 16 * v, 1);
      co_await op_done(w);
      uint64_t start = w->b_valid;
      co_await cycles(pulse);
      RegOpP u;
      std::function<void()> unmask = [&env, &u, v] { u = env.bar.post(0x200c + 16 * v, 0); };
      std::function<void()> let_go = [&env] { env.host.hold_aw = false; };
      co_await at_offset(d, unmask, let_go);
      co_await op_done(u);
      if (!co_await done_within(y, 5000)) {
        fail("%s: command not completed", what);
        break;
      }
      co_await cycles(200);

      for (unsigned a = 2; a <= 4; a++)
        TB_CHECK(from(round, a) == 1, "%s: vector %u sent %u messages for its pending bit", what, a, from(round, a));
      unsigned late = from(start, v);
      TB_CHECK(late <= MSIX_LATE_MESSAGES, "%s: %u messages of vector %u from S @%llu, limit %u", what, late, v,
               (unsigned long long)start, MSIX_LATE_MESSAGES);
      TB_CHECK(from(round, v) >= 1 && from(round, v) <= 2,
               "%s: %u messages of vector %u for its pending bit and one CQE", what, from(round, v), v);
      pba = co_await env.bar.read(0x3000);
      TB_CHECK(!(pba & 0x3e), "%s: PBA %x after every vector was unmasked", what, pba);
      pba_matches(pba, what);
    }
  }
  env.be.hold_if = nullptr;
  env.on_msix_write = nullptr;
  env.msix_mask_race = false;
  env.msix_ref_checks = false;
  co_await env.drain();
}

}  // namespace tb
