// Resets, shutdown and Abort
#include "tests.h"

namespace tb {

// Commands cut short by a reset may complete before it with any status
static void report_outstanding(Env& env) {
  uint64_t oldest = env.now;
  for (unsigned q = 0; q < NUM_QUEUES; q++)
    for (auto& [cid, c] : env.sq[q].out) oldest = std::min(oldest, c->submitted);
  note("%zu commands outstanding, the oldest submitted %llu cycles ago; %llu CQEs and %llu descriptors so far",
       env.outstanding_count(), (unsigned long long)(env.now - oldest), (unsigned long long)env.cqe_count,
       (unsigned long long)env.be.descs);
}

static void loosen_outstanding(Env& env) {
  report_outstanding(env);
  for (unsigned q = 0; q < NUM_QUEUES; q++)
    for (auto& [cid, c] : env.sq[q].out) c->any_status = true;
}

static Task<> more_traffic(Env& env, unsigned queues) {
  Traffic t;
  for (unsigned q = 1; q <= queues; q++) t.queues.push_back(q);
  t.depth = 8;
  t.count = 40;
  t.max_blocks = 32;
  auto tr = start_traffic(env, t, 1ull << 22);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
}

TB_TEST(reset_assertions) {
  // The first reset has already run from random initial state
  for (int i = 0; i < 4; i++) {
    if (!co_await bringup(env, 1, 16)) co_return;
    env.submit(1, env.make_rw(false, 1, 8 * i, 7));
    co_await cycles(urand(0, 3000));
    env.hard_reset(urand(1, 12));
  }
  TB_CHECK(env.reset_assert_errors == 0, "%llu design assertion failures while rst_ni was asserted",
           (unsigned long long)env.reset_assert_errors);
  if (!co_await bringup(env, 1, 16)) co_return;
  co_await more_traffic(env, 1);
  co_await env.drain();
}

TB_TEST(cc_en_toggle) {
  if (!co_await bringup(env, 2, 64)) co_return;
  Traffic t;
  t.queues = {1, 2};
  t.depth = 24;
  t.count = 100000;
  t.max_blocks = 64;
  auto tr = start_traffic(env, t);
  co_await cycles(6000);
  tr->stop = true;
  loosen_outstanding(env);
  uint32_t cc = co_await env.bar.read(R_CC);
  auto op = env.bar.post(R_CC, cc & ~1u);
  co_await until([op = op.get()] { return op->accepted != 0; });
  for (;;) {
    uint32_t csts = co_await env.bar.read(R_CSTS);
    if (!(csts & 1)) break;
    TB_CHECK(env.now - op->accepted < 400000, "CSTS.RDY still set long after CC.EN cleared");
    if (log().failed) co_return;
  }
  // Accesses in the first cycle after the reset finished
  auto vs = env.bar.push(false, R_VS, 0);
  auto id = env.apb.push(false, F_ID, 0);
  co_await until([vs = vs.get(), id = id.get()] { return vs->done && id->done; });
  TB_CHECK(vs->rdata == 0x00020000 && id->rdata == 0x544e0100, "VS %08x, ID %08x right after the reset", vs->rdata,
           id->rdata);
  TB_CHECK(env.be.cancels > 0, "no cancel sent to the back end");
  co_await until([&env] { return env.be.idle() && env.host.idle(); });
  env.forget_controller_state(false);
  if (!co_await env.enable()) co_return;
  for (unsigned q = 1; q <= 2; q++)
    if (!co_await env.create_pair(q, 64)) co_return;
  co_await more_traffic(env, 2);
  co_await env.drain();
}

TB_TEST(rst_mid_traffic) {
  if (!co_await bringup(env, 2, 64)) co_return;
  Traffic t;
  t.queues = {1, 2};
  t.depth = 24;
  t.count = 100000;
  t.max_blocks = 64;
  auto tr = start_traffic(env, t);
  co_await cycles(8000);
  env.hard_reset(6);
  // Driven in the first cycle after rst_ni rises
  auto vs = env.bar.push(false, R_VS, 0);
  auto id = env.apb.push(false, F_ID, 0);
  auto ns = env.apb.push(false, F_NS + 8, 0);
  co_await until([vs = vs.get(), id = id.get(), ns = ns.get()] { return vs->done && id->done && ns->done; });
  TB_CHECK(vs->rdata == 0x00020000 && id->rdata == 0x544e0100, "VS %08x, ID %08x right after rst_ni", vs->rdata,
           id->rdata);
  TB_CHECK(ns->rdata == 0, "namespace 1 still active after rst_ni");
  if (!co_await bringup(env, 2, 64)) co_return;
  co_await more_traffic(env, 2);
  co_await env.drain();
}

TB_TEST(flr_mid_traffic) {
  if (!co_await bringup(env, 2, 64)) co_return;
  Traffic t;
  t.queues = {1, 2};
  t.depth = 24;
  t.count = 100000;
  t.max_blocks = 64;
  auto tr = start_traffic(env, t);
  co_await cycles(8000);
  tr->stop = true;
  loosen_outstanding(env);
  env.top->flr_req_i = 1;
  uint64_t t0 = env.now;
  co_await until([&env, t0] { return env.top->flr_done_o || env.now - t0 > 400000; });
  if (!env.top->flr_done_o) {
    fail("flr_done_o did not rise");
    co_return;
  }
  TB_CHECK(env.be.cancels > 0, "no cancel sent to the back end");
  env.forget_controller_state(true);
  uint32_t csts = co_await env.bar.read(R_CSTS);
  uint32_t vctl = co_await env.bar.read(0x200c + 16);
  uint32_t nscfg = co_await env.apb.read(F_NS + 8);
  TB_CHECK(csts == 0, "CSTS reads %08x after FLR", csts);
  TB_CHECK(vctl & 1, "vector 1 unmasked after FLR");
  TB_CHECK(nscfg == 0, "namespace 1 still active after FLR");
  env.top->flr_req_i = 0;
  co_await until([&env] { return !env.top->flr_done_o; });
  auto vs = env.bar.push(false, R_VS, 0);
  co_await until([vs = vs.get()] { return vs->done; });
  TB_CHECK(vs->rdata == 0x00020000, "VS reads %08x right after FLR", vs->rdata);
  co_await until([&env] { return env.be.idle() && env.host.idle(); });
  if (!co_await bringup(env, 2, 64)) co_return;
  co_await more_traffic(env, 2);
  co_await env.drain();
}

// A controller reset and an FLR while AWREADY is held low and host data
// writes wait inside the block. The data writes taken from the cycle the
// reset began are counted by the port rules, so this only sets the scene.
TB_TEST(reset_write_queue) {
  for (bool flr : {false, true}) {
    const char* what = flr ? "FLR" : "CC.EN";
    if (!co_await bringup(env, 2, 64)) co_return;
    Traffic t;
    t.queues = {1, 2};
    t.depth = 24;
    t.count = 100000;
    t.min_blocks = 32;
    t.max_blocks = 64;
    t.write_share = 0.0;
    auto tr = start_traffic(env, t);
    co_await cycles(urand(3000, 5000));

    // Hold AWREADY with a data write on the port
    co_await until([&env] { return env.top->m_host_awvalid_o && env.host.is_data_addr(env.top->m_host_awaddr_o); });
    env.host.hold_aw = true;
    co_await cycles(urand(50, 300));
    tr->stop = true;
    loosen_outstanding(env);

    uint64_t begin = 0, taken = 0;
    bool seen = false, data_waiting = false;
    if (flr) {
      env.top->flr_req_i = 1;
      begin = env.now + 1;
    } else {
      uint32_t cc = co_await env.bar.read(R_CC);
      auto op = env.bar.post(R_CC, cc & ~1u);
      co_await until([op = op.get()] { return op->b_valid != 0; });
      begin = op->b_valid;
    }
    // AWREADY is still held here, so the write waiting now was waiting when
    // the reset began
    env.each_cycle = [&env, begin, &taken, &seen, &data_waiting] {
      Vtn_top* top = env.top;
      bool data = top->m_host_awvalid_o && env.host.is_data_addr(top->m_host_awaddr_o);
      if (!seen && env.now >= begin) {
        seen = true;
        data_waiting = data;
      }
      if (env.now >= begin && data && top->m_host_awready_i) taken++;
    };
    co_await cycles(urand(20, 200));
    TB_CHECK(data_waiting, "%s: no host data write waiting on AW when the reset began", what);
    env.host.hold_aw = false;

    uint64_t quiet = env.evt_count[EV_RESET_QUIET];
    co_await until([&env, quiet] { return env.evt_count[EV_RESET_QUIET] > quiet; });
    env.each_cycle = nullptr;
    std::printf("FIGURE %s host data writes taken from the cycle the reset began: %llu\n", what,
                (unsigned long long)taken);
    if (flr) {
      co_await until([&env] { return env.top->flr_done_o; });
      env.forget_controller_state(true);
      env.top->flr_req_i = 0;
      co_await until([&env] { return !env.top->flr_done_o; });
    } else {
      co_await until([&env] { return env.be.idle() && env.host.idle(); });
      for (;;) {
        uint32_t csts = co_await env.bar.read(R_CSTS);
        if (!(csts & 1)) break;
      }
      env.forget_controller_state(false);
    }
    co_await until([&env] { return env.be.idle() && env.host.idle(); });
    if (log().failed) co_return;
  }
  if (!co_await bringup(env, 2, 64)) co_return;
  co_await more_traffic(env, 2);
  co_await env.drain();
}

// Cycles of the first cancel-all and of each descriptor the back end takes
struct CancelWatch {
  uint64_t cancel_all = 0;
  std::vector<uint64_t> descs;
};

// Raises flr_req_i, lets the back end take descriptors `release_after`
// cycles later and waits for the FLR to finish. The back end takes every
// cancel in the cycle it is presented, so the first cancel-all handshake is
// in the cycle it was first valid.
static Task<std::shared_ptr<CancelWatch>> flr_watch(Env& env, unsigned release_after) {
  auto w = std::make_shared<CancelWatch>();
  CancelWatch* wp = w.get();
  auto scoreboard_desc = env.be.on_desc;
  env.be.on_desc = [scoreboard_desc, &env, wp](const BeDesc& d) {
    wp->descs.push_back(env.now);
    scoreboard_desc(d);
  };
  env.be.on_cancel = [&env, wp](bool all, unsigned) {
    if (all && !wp->cancel_all) wp->cancel_all = env.now;
  };
  env.be.bp = 0.0;
  loosen_outstanding(env);
  env.top->flr_req_i = 1;
  co_await cycles(release_after);
  env.be.hold_desc = false;
  co_await until([&env] { return env.top->flr_done_o; });
  env.forget_controller_state(true);
  env.top->flr_req_i = 0;
  co_await until([&env] { return !env.top->flr_done_o; });
  env.be.on_desc = scoreboard_desc;
  env.be.on_cancel = nullptr;
  co_return w;
}

// The FLR begins in the cycle after flr_req_i rises, and its cancel-all is
// valid in that same cycle unless a descriptor is still waiting on the port.
// Then it is valid in the cycle after that descriptor is taken.
TB_TEST(flr_cancel_timing) {
  // Disabled and enabled with nothing in flight
  co_await env.fw_init();
  for (bool enabled : {false, true}) {
    if (enabled && !co_await bringup(env, 1, 64)) co_return;
    uint64_t raise = env.now;
    auto w = co_await flr_watch(env, 0);
    TB_CHECK(w->cancel_all == raise + 1, "%s: flr_req_i rose in cycle %llu, cancel-all in cycle %llu",
             enabled ? "enabled" : "disabled", (unsigned long long)raise, (unsigned long long)w->cancel_all);
    TB_CHECK(w->descs.empty(), "%zu descriptors taken with nothing submitted", w->descs.size());
  }

  // A descriptor waits on the port when flr_req_i rises
  for (unsigned hold = 0; hold < 6; hold++) {
    if (!co_await bringup(env, 1, 64)) co_return;
    env.be.hold_desc = true;
    env.submit(1, env.make_rw(false, 1, 8 * hold, 7));
    co_await until([&env] { return env.top->be_desc_valid_o; });
    co_await cycles(urand(1, 20));
    uint64_t raise = env.now;
    auto w = co_await flr_watch(env, hold);
    if (w->descs.size() != 1) {
      fail("hold %u: %zu descriptors taken, one was waiting", hold, w->descs.size());
      co_return;
    }
    uint64_t taken = w->descs[0];
    TB_CHECK(taken > raise, "hold %u: descriptor taken in cycle %llu, flr_req_i rose in %llu", hold,
             (unsigned long long)taken, (unsigned long long)raise);
    TB_CHECK(w->cancel_all == taken + 1, "hold %u: descriptor taken in cycle %llu, cancel-all in cycle %llu", hold,
             (unsigned long long)taken, (unsigned long long)w->cancel_all);
  }

  env.be.bp = 0.0;
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await more_traffic(env, 1);
  co_await env.drain();
}

// An abrupt shutdown's cancel-all is still waiting on the port, beside a
// descriptor, when a reset begins. The back end then takes the cancel first
// and the descriptor after it, so the reset's own cancel-all must follow.
TB_TEST(reset_cancel_behind_shutdown) {
  for (bool flr : {false, true}) {
    if (!co_await bringup(env, 1, 64)) co_return;
    env.be.bp = 1.0;
    env.submit(1, env.make_rw(false, 1, 0, 7));
    co_await until([&env] { return env.top->be_desc_valid_o; });
    uint32_t cc = co_await env.bar.read(R_CC);
    co_await env.bar.write(R_CC, cc | 2u << 14);
    co_await until([&env] { return env.top->be_cancel_valid_o && (env.top->be_cancel_o >> 10 & 1); });
    loosen_outstanding(env);
    if (flr)
      env.top->flr_req_i = 1;
    else
      env.bar.post(R_CC, (cc | 2u << 14) & ~1u);
    co_await cycles(20);
    TB_CHECK(env.top->be_desc_valid_o, "%s: the descriptor left the port while the back end held it",
             flr ? "FLR" : "CC.EN");

    // Cancel port first, descriptor port ten cycles later
    uint64_t desc = 0, last_all = 0;
    auto scoreboard_desc = env.be.on_desc;
    env.be.on_desc = [scoreboard_desc, &env, &desc](const BeDesc& d) {
      desc = env.now;
      scoreboard_desc(d);
    };
    env.be.on_cancel = [&env, &last_all](bool all, unsigned) {
      if (all) last_all = env.now;
    };
    env.be.hold_desc = true;
    env.be.bp = 0.0;
    co_await cycles(10);
    env.be.hold_desc = false;
    if (flr) {
      co_await until([&env] { return env.top->flr_done_o; });
      env.forget_controller_state(true);
      env.top->flr_req_i = 0;
      co_await until([&env] { return !env.top->flr_done_o; });
    } else {
      for (;;) {
        uint32_t csts = co_await env.bar.read(R_CSTS);
        if (!(csts & 1)) break;
        co_await cycles(20);
      }
      env.forget_controller_state(false);
    }
    env.be.on_desc = scoreboard_desc;
    env.be.on_cancel = nullptr;
    TB_CHECK(desc != 0 && last_all > desc, "%s: descriptor taken in cycle %llu, last cancel-all in cycle %llu",
             flr ? "FLR" : "CC.EN", (unsigned long long)desc, (unsigned long long)last_all);
    co_await until([&env] { return env.be.idle() && env.host.idle(); });
    if (log().failed) co_return;
  }
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await more_traffic(env, 1);
  co_await env.drain();
}

// Shutdown with traffic running; every fetched command must be done
static Task<> shutdown_case(Env& env, unsigned shn) {
  if (!co_await bringup(env, 2, 64)) co_return;
  Traffic t;
  t.queues = {1, 2};
  t.depth = 24;
  t.count = 100000;
  t.max_blocks = 64;
  auto tr = start_traffic(env, t);
  co_await cycles(8000);
  tr->stop = true;
  if (shn == 2)
    loosen_outstanding(env);
  else
    report_outstanding(env);
  if (!co_await env.shutdown(shn)) co_return;
  co_await cycles(100);
  for (unsigned q = 1; q <= 2; q++)
    TB_CHECK(env.sq[q].fetched == env.sq[q].completed, "SQ %u: %llu fetched, %llu completed at shutdown", q,
             (unsigned long long)env.sq[q].fetched, (unsigned long long)env.sq[q].completed);
  if (shn == 2) TB_CHECK(env.be.cancels > 0, "abrupt shutdown sent no cancel");
  if (!co_await env.disable()) co_return;
  if (!co_await env.enable()) co_return;
  for (unsigned q = 1; q <= 2; q++)
    if (!co_await env.create_pair(q, 64)) co_return;
  co_await more_traffic(env, 2);
  co_await env.drain();
}

TB_TEST(shutdown_normal) { co_await shutdown_case(env, 1); }
TB_TEST(shutdown_abrupt) { co_await shutdown_case(env, 2); }

TB_TEST(shutdown_parked) {
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;
  co_await env.setup_msix(1);
  if (!co_await env.create_cq(1, 8, 1)) co_return;
  if (!co_await env.create_sq(1, 64, 1)) co_return;
  env.cq[1].reap = false;
  for (int i = 0; i < 30; i++) env.submit(1, env.make_rw(false, 1, 8 * i, 0));
  co_await until([&env] { return env.cq[1].posted == 7; });
  co_await cycles(3000);
  if (!co_await env.shutdown(1)) co_return;
  if (!co_await env.disable()) co_return;
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await more_traffic(env, 1);
  co_await env.drain();
}

static CmdP abort_cmd(Env& env, const CmdP& target) {
  auto c = env.new_cmd(0x08);
  c->dw[10] = target->sqid | (uint32_t)target->cid << 16;
  c->check_dw0 = true;
  return c;
}

TB_TEST(abort_hit) {
  if (!co_await bringup(env, 1, 64)) co_return;
  // A 2 MiB read needs more slots than there are, so chunks wait to dispatch
  env.be.hold_rsp = true;
  auto target = env.submit(1, env.make_rw(false, 1, 0, 4095));
  co_await until([&env] { return env.be.outstanding() > 0; });
  co_await cycles(500);
  auto a = abort_cmd(env, target);
  a->exp_dw0 = 0;
  target->exp_status = ST_ABORT_REQ;
  target->expect.clear();
  env.submit(0, a);
  co_await cycles(3000);
  env.be.hold_rsp = false;
  co_await env.wait_done(a);
  co_await env.wait_done(target);
  TB_CHECK(env.evt_count[EV_ABORT_CLOSED] >= 1, "no Abort slot closed event");
  {
    auto cmd = env.submit(1, env.make_rw(false, 1, 8, 7));
    co_await env.wait_done(cmd);
  }
  co_await env.drain();
}

// Flushes and a Write Zeroes wait in the direct queue while the back end
// holds its descriptor ready low, and an Abort is armed for a Flush other
// than the one whose descriptor is presented. It completes with Command
// Abort Requested and no descriptor, and the others are each sent once.
// Every Flush names another namespace, so the testbench can tell their
// descriptors apart.
TB_TEST(abort_direct) {
  if (!co_await bringup(env, 1, 64)) co_return;
  env.be.hold_desc = true;
  std::vector<CmdP> cmds = {env.make_flush(1), env.make_write_zeroes(1, 4096, 15), env.make_flush(2),
                            env.make_flush(3), env.make_flush(0xffffffffu)};
  for (auto& c : cmds) env.submit(1, c);
  co_await cycles(2000);
  TB_CHECK(env.top->be_desc_valid_o, "no descriptor presented while descriptors are held");
  bool second_shown = bits(env.top->be_desc_o, 87, 3) == BE_FLUSH && !bits(env.top->be_desc_o, 86, 1) &&
                      bits(env.top->be_desc_o, 81, 5) == 1;
  auto target = second_shown ? cmds[3] : cmds[2];
  auto a = abort_cmd(env, target);
  a->exp_dw0 = 0;
  target->exp_status = ST_ABORT_REQ;
  env.submit(0, a);
  co_await cycles(3000);
  TB_CHECK(!target->done, "the aborted Flush completed before the back end took a descriptor");
  env.be.hold_desc = false;
  co_await env.wait_done(a);
  for (auto& c : cmds) co_await env.wait_done(c);
  for (auto& c : cmds)
    TB_CHECK(c->descs == (c == target ? 0u : 1u), "CID %u sent %u descriptors", c->cid, c->descs);
  TB_CHECK(env.evt_count[EV_ABORT_CLOSED] >= 1, "no Abort slot closed event");
  co_await env.drain();
}

TB_TEST(abort_miss) {
  if (!co_await bringup(env, 1, 64)) co_return;
  Traffic t;
  t.depth = 8;
  t.count = 40;
  auto tr = start_traffic(env, t);
  co_await cycles(1000);
  auto ghost = std::make_shared<Cmd>();
  ghost->sqid = 1;
  ghost->cid = 0xbeef;
  auto a = abort_cmd(env, ghost);
  a->exp_dw0 = 1;
  co_await env.run_admin(a);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

TB_TEST(review_abort_completed) {
  if (!co_await bringup(env, 1, 64)) co_return;
  auto first = env.submit(1, env.make_rw(false, 1, 0, 7));
  co_await env.wait_done(first);

  // A slow command keeps the Abort slot open after it is armed
  env.be.lat_min = env.be.lat_max = 20000;
  uint64_t descs = env.be.descs;
  auto slow = env.submit(1, env.make_rw(false, 1, 512, 127));
  co_await until([&env, descs] { return env.be.descs > descs; });
  co_await cycles(100);
  env.be.lat_min = 20;
  env.be.lat_max = 300;
  auto a = abort_cmd(env, first);
  a->exp_dw0 = 1;
  env.submit(0, a);
  co_await cycles(3000);
  TB_CHECK(!a->done, "Abort closed while an earlier command was still in flight");

  // The host reuses the CID after the slot was armed
  env.sq[1].next_cid = first->cid - 1;
  auto reuse = env.submit(1, env.make_rw(false, 1, 64, 7));
  TB_CHECK(reuse->cid == first->cid, "test could not reuse CID %u", first->cid);
  co_await env.wait_done(reuse);
  co_await env.wait_done(slow);
  co_await env.wait_done(a);
  co_await env.drain();
}

static size_t in_flight(Env& env) {
  size_t n = 0;
  for (unsigned q = 0; q < NUM_QUEUES; q++) n += env.sq[q].fetched - env.sq[q].completed;
  return n;
}

TB_TEST(reset_full_load) {
  co_await env.fw_init();
  if (!co_await env.enable(32)) co_return;
  for (unsigned q = 1; q <= 8; q++) {
    co_await env.setup_msix(q);
    if (!co_await env.create_pair(q, 128)) co_return;
  }
  // Data reads and back-end answers are held until the reset is under way
  env.host.hold_read = [](uint64_t a) { return a >= DATA_REGION && a < DATA_REGION + REGION_SIZE; };
  env.be.hold_rsp = true;
  for (int i = 0; i < 16; i++) env.submit(0, env.new_cmd(0x0c));
  for (unsigned i = 0; i < 126; i++) env.submit(1, env.make_rw(true, 1, 4096ull * i, 255));
  uint64_t t0 = env.now;
  co_await until([&env, t0] { return env.host.reads_outstanding() >= 64 || env.now - t0 > 100000; });
  for (unsigned q = 2; q <= 8; q++)
    for (unsigned i = 0; i < 126; i++) env.submit(q, env.make_rw(false, 1, (1ull << 22) + 4096ull * (126 * q + i), 7));
  t0 = env.now;
  co_await until([&env, t0] { return in_flight(env) >= 1024 || env.now - t0 > 300000; });
  std::printf("FIGURE at_reset commands_in_flight=%zu host_reads=%zu backend_open=%zu\n", in_flight(env),
              env.host.reads_outstanding(), env.be.outstanding());
  TB_CHECK(in_flight(env) >= 1024, "only %zu commands in flight before the reset", in_flight(env));
  TB_CHECK(env.host.reads_outstanding() >= 64, "only %zu host reads outstanding at the reset",
           env.host.reads_outstanding());
  loosen_outstanding(env);
  uint32_t cc = co_await env.bar.read(R_CC);
  auto op = env.bar.post(R_CC, cc & ~1u);
  co_await until([op = op.get()] { return op->accepted != 0; });
  co_await cycles(2000);
  env.host.hold_read = nullptr;
  env.be.hold_rsp = false;
  for (;;) {
    uint32_t csts = co_await env.bar.read(R_CSTS);
    if (!(csts & 1)) break;
    if (env.now - op->accepted > 600000) {
      fail("CSTS.RDY still set long after CC.EN cleared under load");
      co_return;
    }
    co_await cycles(100);
  }
  TB_CHECK(env.be.cancels > 0, "no cancel sent to the back end");
  co_await until([&env] { return env.be.idle() && env.host.idle(); });
  env.forget_controller_state(false);
  env.held_tags.clear();
  if (!co_await bringup(env, 2, 64)) co_return;
  co_await more_traffic(env, 2);
  co_await env.drain();
}

}  // namespace tb
