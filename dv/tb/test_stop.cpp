// Host reads at a reset, Abort by cancel-one, SQHD of a fast completion and resets during shutdown
#include "tests.h"

namespace tb {

static bool is_list(uint64_t a) { return a >= LIST_REGION && a < LIST_REGION + REGION_SIZE; }

// Reset kinds that stop host reads
enum StopKind { STOP_CC, STOP_FLR, STOP_ABRUPT };
static const char* const STOP_NAMES[] = {"CC.EN", "FLR", "abrupt shutdown"};

// 2 MiB reads and writes with chained PRP lists are in flight under a slow
// host, and the reset lands while list pages are being read
static Task<> list_walk_round(Env& env, StopKind kind, unsigned round) {
  if (!co_await bringup(env, 2, 64)) co_return;
  env.host.lat_min = 1500;
  env.host.lat_max = 3000;
  env.fw_auto_ack_reset = false;

  uint64_t list_reads = 0;
  auto scoreboard_ar = env.host.on_ar;
  env.host.on_ar = [scoreboard_ar, &list_reads](const HostRead& r) {
    if (is_list(r.addr)) list_reads++;
    scoreboard_ar(r);
  };
  for (unsigned i = 0; i < 6; i++) {
    PrpOpts o;
    o.offset = 4 * urand(0, 1023);
    o.list_offset = 8 * urand(400, 511);
    env.submit(1 + i % 2, env.make_rw(i % 3 == 2, 1, 4096ull * (i + 8 * round), 4095, o));
  }
  co_await until([&list_reads] { return list_reads >= 2; });
  co_await cycles(urand(0, 2500));
  unsigned before = list_reads;
  any_status_all(env);

  uint64_t start = 0;
  if (kind == STOP_FLR) {
    env.top->flr_req_i = 1;
    start = env.now + 1;
    env.host.stop_reads_from(start);
  } else {
    uint32_t cc = 1 | 6 << 16 | 4 << 20;
    start = co_await write_cc(env, kind == STOP_CC ? cc & ~1u : cc | 2u << 14);
    env.host.stop_reads_from(start);
  }
  note("%s at round %u: %u list reads before, %zu host reads outstanding", STOP_NAMES[kind], round, before,
       env.host.reads_outstanding());

  if (kind == STOP_ABRUPT) {
    // No read may follow an abrupt shutdown either, and the reset after it
    // must still complete
    if (!co_await shutdown_complete(env, 100000, "abrupt shutdown")) co_return;
    co_await cycles(500);
    uint32_t cc = co_await env.bar.read(R_CC);
    env.bar.post(R_CC, cc & ~1u);
  }
  if (!co_await reset_quiet(env, STOP_NAMES[kind])) co_return;
  co_await reset_done(env, kind == STOP_FLR);
  env.host.on_ar = scoreboard_ar;
  env.host.allow_reads();
  env.fw_auto_ack_reset = true;
  env.host.lat_min = 200;
  env.host.lat_max = 1000;

  // The controller comes back and runs a command
  if (!co_await bringup(env, 1, 64)) co_return;
  {
    auto c = env.submit(1, env.make_rw(false, 1, 64, 15));
    co_await env.wait_done(c);
  }
  co_await env.disable();
}

static Task<> list_walk_case(Env& env, StopKind kind) {
  for (unsigned round = 0; round < 3 && !log().failed; round++) co_await list_walk_round(env, kind, round);
  if (log().failed) co_return;
  if (!co_await bringup(env, 1, 64)) co_return;
  Traffic t;
  t.count = 20;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

TB_TEST(reset_list_walk_cc) { co_await list_walk_case(env, STOP_CC); }
TB_TEST(reset_list_walk_flr) { co_await list_walk_case(env, STOP_FLR); }
TB_TEST(reset_list_walk_abrupt) { co_await list_walk_case(env, STOP_ABRUPT); }

// A reset lands while ARREADY is held, so the host interface's AR buffer is
// full and the next SQE read waits at its ready. That read must stay up.
static Task<> held_read_round(Env& env, StopKind kind) {
  if (!co_await bringup(env, 4, 64)) co_return;
  env.fw_auto_ack_reset = false;
  env.host.hold_ar = true;
  for (unsigned q = 1; q <= 4; q++) env.submit(q, env.make_rw(false, 1, 64ull * q, 7));
  co_await until([&env] { return env.top->m_host_arvalid_o; });
  co_await cycles(urand(20, 60));
  TB_CHECK(env.host.reads_outstanding() == 0, "an AR was taken while ARREADY was held");
  any_status_all(env);

  uint64_t start = 0;
  if (kind == STOP_FLR) {
    env.top->flr_req_i = 1;
    start = env.now + 1;
  } else {
    uint32_t cc = 1 | 6 << 16 | 4 << 20;
    start = co_await write_cc(env, cc & ~1u);
  }
  env.host.stop_reads_from(start);
  co_await cycles(urand(1, 50));
  env.host.hold_ar = false;
  if (!co_await reset_quiet(env, STOP_NAMES[kind])) co_return;
  co_await reset_done(env, kind == STOP_FLR);
  env.host.allow_reads();
  env.fw_auto_ack_reset = true;

  if (!co_await bringup(env, 1, 64)) co_return;
  auto c = env.submit(1, env.make_rw(false, 1, 64, 15));
  co_await env.wait_done(c);
  co_await env.disable();
}

TB_TEST(reset_fetch_held_read) {
  co_await held_read_round(env, STOP_CC);
  if (!log().failed) co_await held_read_round(env, STOP_FLR);
}

// What the back end saw of the command being aborted
struct AbortWatch {
  int tag = -1;
  uint64_t lba_end = 0;
  unsigned descs = 0, answered = 0, answered_at_cqe = 0, descs_at_cqe = 0, late_descs = 0;
  uint64_t cancel_one = 0, cancel_all = 0, other_cancel = 0, cqe = 0;
};

// Abort of a 2 MiB command whose dispatched chunks the back end holds long
static Task<> abort_cancel_round(Env& env, bool write, uint64_t lba) {
  auto w = std::make_shared<AbortWatch>();
  AbortWatch* wp = w.get();
  w->lba_end = lba + 4096;
  auto mine = [wp, lba](const BeDesc& d) { return d.ns == 0 && d.lba >= lba && d.lba < wp->lba_end; };
  env.be.lat_min = env.be.lat_max = 60000;
  auto scoreboard_desc = env.be.on_desc;
  auto scoreboard_rsp = env.be.on_rsp;
  env.be.on_desc = [scoreboard_desc, wp, mine](const BeDesc& d) {
    scoreboard_desc(d);
    if (!mine(d)) return;
    wp->tag = d.tag;
    wp->descs++;
    if (wp->cancel_one || wp->cancel_all) wp->late_descs++;
  };
  env.be.on_rsp = [scoreboard_rsp, wp, mine](const BeDesc& d, unsigned status) {
    scoreboard_rsp(d, status);
    if (mine(d)) wp->answered++;
  };
  env.be.on_cancel = [&env, wp](bool all, unsigned tag) {
    if (all)
      wp->cancel_all = env.now;
    else if ((int)tag == wp->tag && !wp->cancel_one)
      wp->cancel_one = env.now;
    else
      wp->other_cancel = env.now;
  };

  auto target = env.submit(1, env.make_rw(write, 1, lba, 4095));
  target->on_done = [&env, wp](Cmd&) {
    wp->cqe = env.now;
    wp->answered_at_cqe = wp->answered;
    wp->descs_at_cqe = wp->descs;
  };
  // Every chunk the command can dispatch is at the back end once the count
  // stops growing
  unsigned seen = 0;
  for (;;) {
    co_await cycles(4000);
    if (w->descs == seen && seen > 0) break;
    seen = w->descs;
  }
  note("%s: %u chunks at the back end with tag %d", write ? "write" : "read", w->descs, w->tag);

  auto a = submit_abort(env, target);
  co_await env.wait_done(target);
  co_await env.wait_done(a);

  const char* what = write ? "2 MiB write" : "2 MiB read";
  TB_CHECK(w->cancel_one != 0, "%s: no cancel-one for tag %d on be_cancel_o", what, w->tag);
  TB_CHECK(!w->cancel_all && !w->other_cancel, "%s: a cancel other than cancel-one of tag %d", what, w->tag);
  TB_CHECK(!w->cancel_one || w->cancel_one < w->cqe, "%s: CQE @%llu before the cancel-one @%llu", what,
           (unsigned long long)w->cqe, (unsigned long long)w->cancel_one);
  TB_CHECK(w->answered_at_cqe == w->descs_at_cqe, "%s: CQE with %u of %u descriptors answered", what,
           w->answered_at_cqe, w->descs_at_cqe);
  TB_CHECK(w->late_descs == 0, "%s: %u descriptors of tag %d after the cancel", what, w->late_descs, w->tag);
  std::printf("FIGURE abort_cancel_one %s chunks=%u cancel_to_cqe=%lld cycles\n", write ? "write" : "read", w->descs,
              w->cancel_one ? (long long)(w->cqe - w->cancel_one) : -1ll);

  // Let any answer still held come back before the next round
  env.be.lat_min = 20;
  env.be.lat_max = 300;
  env.be.on_desc = scoreboard_desc;
  env.be.on_rsp = scoreboard_rsp;
  env.be.on_cancel = nullptr;
}

TB_TEST(abort_cancel_one) {
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await abort_cancel_round(env, false, 0);
  if (log().failed) co_return;
  co_await abort_cancel_round(env, true, 8192);
  if (log().failed) co_return;
  {
    auto c = env.submit(1, env.make_rw(false, 1, 65536, 7));
    co_await env.wait_done(c);
  }
  co_await env.drain(200000);
}

// Two one-entry fetches of one SQ: the older SQE read (a one-block Read) is
// held while the newer one (a Flush answered in one cycle) returns on
// another ID. The older read is then let go 0 to 400 cycles later. When it
// is back before the Flush's back-end answer, the Flush's CQE must report an
// SQHD past its own entry, and the tightest of these rounds is the closest
// case the Ordering rule allows. When it is back only after the Flush's CQE,
// the rule lets that SQHD lag and the Read's CQE must then cover both
// entries. Rounds in between may go either way.
TB_TEST(sqhd_own_entry) {
  const unsigned size = 8;
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;
  co_await env.setup_msix(1);
  if (!co_await env.create_pair(1, size)) co_return;
  env.host.lat_min = env.host.lat_max = 200;
  env.be.lat_min = env.be.lat_max = 1;
  HostSq& s = env.sq[1];

  uint64_t held = 0, older_addr = 0, newer_addr = 0, older_back = 0, newer_back = 0, flush_rsp = 0;
  unsigned ids[2] = {0, 0};
  env.host.hold_read = [&held](uint64_t a) { return a == held; };
  auto scoreboard_ar = env.host.on_ar;
  auto scoreboard_rdone = env.host.on_rdone;
  auto scoreboard_rsp = env.be.on_rsp;
  env.host.on_ar = [scoreboard_ar, &older_addr, &newer_addr, &ids](const HostRead& r) {
    if (r.addr == older_addr) ids[0] = r.id;
    if (r.addr == newer_addr) ids[1] = r.id;
    scoreboard_ar(r);
  };
  env.host.on_rdone = [scoreboard_rdone, &env, &older_addr, &newer_addr, &older_back,
                       &newer_back](const HostRead& r) {
    if (r.addr == older_addr) older_back = env.now;
    if (r.addr == newer_addr) newer_back = env.now;
    scoreboard_rdone(r);
  };
  env.be.on_rsp = [scoreboard_rsp, &env, &flush_rsp](const BeDesc& d, unsigned status) {
    if (d.op == BE_FLUSH) flush_rsp = env.now;
    scoreboard_rsp(d, status);
  };

  std::vector<unsigned> delays;
  for (unsigned d = 0; d <= 30; d++) delays.push_back(d);
  for (unsigned d : {40u, 60u, 100u, 400u}) delays.push_back(d);
  unsigned out_of_order = 0, strict = 0, closest = 0, lagged = 0, either = 0;
  uint64_t closest_gap = UINT64_MAX;
  for (unsigned d : delays) {
    co_await cycles(200);
    unsigned older_idx = s.tail, newer_idx = (s.tail + 1) % size;
    older_addr = held = s.base + 64ull * older_idx;
    newer_addr = s.base + 64ull * newer_idx;
    older_back = newer_back = flush_rsp = 0;
    uint64_t ar0 = s.last_sqe_ar;
    auto older = env.submit(1, env.make_rw(false, 1, 8 * d, 0));
    co_await until([&s, ar0] { return s.last_sqe_ar != ar0; });
    auto newer = env.submit(1, env.make_flush(1));
    uint64_t t0 = env.now;
    co_await until([&newer_back, &env, t0] { return newer_back != 0 || env.now - t0 > 5000; });
    if (!newer_back) {
      fail("delay %u: the newer SQE read did not return", d);
      co_return;
    }
    if (ids[0] != ids[1]) out_of_order++;
    co_await cycles(d);
    held = 0;
    co_await env.wait_done(older);
    co_await env.wait_done(newer);

    unsigned newer_pass = Env::dist(newer_idx, newer->sqhd, size);
    unsigned older_pass = Env::dist(older_idx, older->sqhd, size);
    bool newer_ok = newer_pass >= 1 && newer_pass <= Env::dist(newer_idx, s.tail, size);
    TB_CHECK(older_pass >= 1 && older_pass <= Env::dist(older_idx, s.tail, size),
             "delay %u: CQE of SQ entry %u reports SQHD %u, not past its own entry", d, older_idx, older->sqhd);
    if (older_back < flush_rsp) {
      strict++;
      if (flush_rsp - older_back < closest_gap) closest_gap = flush_rsp - older_back;
      if (flush_rsp - older_back <= 4) closest++;
      TB_CHECK(newer_ok,
               "delay %u: Flush at SQ entry %u reports SQHD %u, though the older entry was back @%llu, before its "
               "back-end answer @%llu",
               d, newer_idx, newer->sqhd, (unsigned long long)older_back, (unsigned long long)flush_rsp);
    } else if (older_back > newer->completed) {
      lagged += !newer_ok;
    } else {
      either++;
    }
    // A lagging SQHD is made up by the next CQE of the SQ
    if (!newer_ok)
      TB_CHECK(older_pass >= 2, "delay %u: the Read's CQE (SQHD %u) does not cover the Flush at entry %u", d,
               older->sqhd, newer_idx);
  }
  std::printf("FIGURE sqhd_own_entry rounds=%zu another_id=%u strict=%u closest=%u (gap %llu cycles) lagged=%u "
              "either=%u\n",
              delays.size(), out_of_order, strict, closest, (unsigned long long)closest_gap, lagged, either);
  TB_CHECK(out_of_order > 0, "the two SQE reads always shared an ID, so the newer never returned first");
  TB_CHECK(closest > 0, "no round had the older entry back within 4 cycles before the Flush's back-end answer");
  env.host.hold_read = nullptr;
  env.host.on_ar = scoreboard_ar;
  env.host.on_rdone = scoreboard_rdone;
  env.be.on_rsp = scoreboard_rsp;
  co_await env.drain();
}

// A controller reset or FLR arrives while a normal shutdown is draining
TB_TEST(reset_during_shutdown) {
  for (bool flr : {false, true}) {
    if (!co_await bringup(env, 2, 64)) co_return;
    env.be.lat_min = 3000;
    env.be.lat_max = 8000;
    Traffic t;
    t.queues = {1, 2};
    t.depth = 16;
    t.count = 100000;
    t.max_blocks = 32;
    auto tr = start_traffic(env, t);
    co_await cycles(6000);
    tr->stop = true;
    any_status_all(env);
    co_await write_cc(env, 1 | 6 << 16 | 4 << 20 | 1 << 14);
    co_await cycles(urand(5, 400));
    uint32_t state = (co_await env.apb.read(F_CTL_STATUS)) & 15;
    size_t open = env.be.outstanding(), out = env.outstanding_count();
    TB_CHECK(state == 4, "%s: CTL_STATUS state %u, not SHUT_DRAIN, when the reset came", flr ? "FLR" : "CC.EN",
             state);
    TB_CHECK(open > 0 && out > 0, "shutdown not draining: %zu descriptors open, %zu commands outstanding", open, out);
    any_status_all(env);
    uint64_t cancels = env.be.cancels;
    env.fw_auto_ack_reset = false;
    if (flr)
      env.top->flr_req_i = 1;
    else
      co_await write_cc(env, 6 << 16 | 4 << 20 | 1 << 14);
    if (!co_await reset_quiet(env, flr ? "FLR in shutdown" : "CC.EN in shutdown")) co_return;
    env.fw_auto_ack_reset = true;
    TB_CHECK(env.be.cancels > cancels, "no cancel-all for a reset during a normal shutdown");
    co_await reset_done(env, flr);
    uint32_t csts = co_await env.bar.read(R_CSTS);
    uint32_t ctl = co_await env.apb.read(F_CTL_STATUS);
    TB_CHECK(csts == 0, "CSTS reads %08x after a reset during shutdown", csts);
    TB_CHECK((ctl & 15) == 0, "CTL_STATUS state %u after the reset", ctl & 15);
    env.be.lat_min = 20;
    env.be.lat_max = 300;
    co_await until([&env] { return env.be.idle() && env.host.idle(); });
    if (!co_await bringup(env, 2, 64)) co_return;
    Traffic more;
    more.queues = {1, 2};
    more.count = 30;
    auto m = start_traffic(env, more);
    co_await until([m = m.get()] { return m->done == m->count; });
    co_await env.drain();
    if (!co_await env.disable()) co_return;
  }
}

}  // namespace tb
