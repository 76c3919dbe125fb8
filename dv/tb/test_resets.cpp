// Register accesses at the edges of each reset, and APB against a Q-channel request
#include "tests.h"

namespace tb {

enum ResetKind { RESET_PIN, RESET_CC, RESET_FLR };
static const char* const RESET_NAMES[] = {"rst_ni", "CC.EN", "FLR"};

// Runs one reset, idle or under traffic, and presents a BAR0 and an APB
// write and read `delay` cycles after its end. For rst_ni the end is the
// pin rising, for the other two it is the firmware acknowledge, which the
// clear follows within two cycles.
static Task<> reset_with_access(Env& env, ResetKind kind, bool busy, unsigned delay) {
  if (!co_await bringup(env, 1, 64)) co_return;
  if (busy) {
    Traffic t;
    t.depth = 16;
    t.count = 100000;
    t.max_blocks = 32;
    auto tr = start_traffic(env, t);
    co_await cycles(3000);
    tr->stop = true;
    for (unsigned q = 0; q < NUM_QUEUES; q++)
      for (auto& [cid, c] : env.sq[q].out) c->any_status = true;
  }

  uint64_t flr_seen = 0;
  env.each_cycle = [&env, &flr_seen] {
    if (!flr_seen && env.top->flr_done_o) flr_seen = env.now;
  };
  if (kind == RESET_PIN) {
    env.hard_reset(6);
  } else {
    env.fw_auto_ack_reset = false;
    uint64_t quiet = env.evt_count[EV_RESET_QUIET];
    if (kind == RESET_CC)
      env.bar.post(R_CC, 6 << 16 | 4 << 20);
    else
      env.top->flr_req_i = 1;
    uint64_t t0 = env.now;
    co_await until([&env, quiet, t0] { return env.evt_count[EV_RESET_QUIET] > quiet || env.now - t0 > 400000; });
    if (env.evt_count[EV_RESET_QUIET] == quiet) {
      fail("%s reset never went quiet", RESET_NAMES[kind]);
      co_return;
    }
    co_await env.apb.write(F_CTL_ACK, 1);
    env.fw_auto_ack_reset = true;
  }
  co_await cycles(delay);

  // Values no reset would leave behind
  uint32_t aqa = 0x00050003 + (delay << 8) + (kind << 24);
  uint32_t tick = 1000 + 8 * delay + kind;
  auto bar_w = env.bar.push(true, R_AQA, aqa);
  auto apb_w = env.apb.push(true, F_COAL_TICK, tick);
  auto bar_r = env.bar.push(false, R_VS, 0);
  auto bar_a = env.bar.push(false, R_AQA, 0);
  auto apb_r = env.apb.push(false, F_COAL_TICK, 0);
  if (kind == RESET_FLR) co_await until([&env] { return env.top->flr_done_o; });
  env.each_cycle = nullptr;
  co_await until([bar_a = bar_a.get(), apb_r = apb_r.get()] { return bar_a->done && apb_r->done; });
  TB_CHECK(bar_r->rdata == 0x00020000, "%s, delay %u: VS reads %08x", RESET_NAMES[kind], delay, bar_r->rdata);
  TB_CHECK(apb_r->rdata == tick && !apb_w->err, "%s, delay %u: COAL_TICK reads %u after writing %u",
           RESET_NAMES[kind], delay, apb_r->rdata, tick);
  // An AQA write taken before the FLR clear is cleared by it
  bool either = kind == RESET_FLR && bar_w->accepted < flr_seen;
  TB_CHECK(bar_a->rdata == aqa || (either && bar_a->rdata == 0), "%s, delay %u: AQA reads %08x after writing %08x",
           RESET_NAMES[kind], delay, bar_a->rdata, aqa);

  // Back to a clean state for the next round
  if (kind == RESET_FLR) {
    env.top->flr_req_i = 0;
    co_await until([&env] { return !env.top->flr_done_o; });
  }
  if (kind != RESET_PIN) {
    for (;;) {
      uint32_t csts = co_await env.bar.read(R_CSTS);
      if (!(csts & 1)) break;
      co_await cycles(20);
    }
    co_await until([&env] { return env.be.idle() && env.host.idle(); });
    env.forget_controller_state(kind == RESET_FLR);
  }
}

TB_TEST(reset_first_access) {
  for (ResetKind kind : {RESET_PIN, RESET_CC, RESET_FLR})
    for (bool busy : {false, true})
      for (unsigned delay = 0; delay < 4; delay++) {
        co_await reset_with_access(env, kind, busy, delay);
        if (log().failed) co_return;
      }
  if (!co_await bringup(env, 1, 64)) co_return;
  Traffic t;
  t.count = 30;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

// Port levels while rst_ni is low, from random initial state, on an idle
// instance and under traffic. The environment checks every cycle in reset.
TB_TEST(reset_ports_quiet) {
  for (int round = 0; round < 4; round++) {
    if (!co_await bringup(env, 2, 64)) co_return;
    Traffic t;
    t.queues = {1, 2};
    t.depth = 16;
    t.count = 100000;
    t.max_blocks = 32;
    if (round & 1) start_traffic(env, t);
    co_await cycles(urand(2000, 4000));
    env.hard_reset(urand(2, 10));
  }
  TB_CHECK(env.reset_cycles_checked >= 8, "only %llu cycles in reset were checked",
           (unsigned long long)env.reset_cycles_checked);
  if (!co_await bringup(env, 1, 64)) co_return;
  {
    auto c = env.submit(1, env.make_rw(false, 1, 0, 7));
    co_await env.wait_done(c);
  }
  co_await env.drain();
}

// Firmware acts only on the events it enables
static Task<> set_events(Env& env, uint32_t mask) {
  env.fw_evt_mask = mask;
  co_await env.apb.write(F_EVT_ENABLE, mask);
}

// Pops from a firmware queue while the Q-channel request is in flight; each
// pop must remove exactly one entry
TB_TEST(qchan_apb_race) {
  if (!co_await bringup(env, 1, 64)) co_return;
  const uint32_t all = (1u << EV_COUNT) - 1;

  // Mailbox pops, with admin commands waiting, so requests are denied
  {
    auto mask = all & ~(1u << EV_ADMIN);
    co_await set_events(env, mask);
  }
  std::vector<CmdP> admin;
  for (int i = 0; i < 9; i++) {
    auto c = env.new_cmd(0x0a);
    c->dw[10] = 0x07;
    admin.push_back(env.submit(0, c));
  }
  for (;;) {
    uint32_t st = co_await env.apb.read(F_MB_STATUS);
    if ((st & 0x7ff) == 9) break;
    co_await cycles(50);
  }
  std::set<unsigned> tags;
  for (int offset = -4; offset <= 4; offset++) {
    co_await cycles(300);
    uint32_t before = (co_await env.apb.read(F_MB_STATUS)) & 0x7ff;
    RegOpP pop;
    if (offset < 0) {
      pop = env.apb.push(false, F_MB_POP, 0);
      co_await cycles(-offset);
      env.qc.request();
    } else {
      env.qc.request();
      co_await cycles(offset);
      pop = env.apb.push(false, F_MB_POP, 0);
    }
    co_await until([pop = pop.get()] { return pop->done; });
    co_await until([&env] { return env.qc.state == QChan::RUN; });
    uint32_t after = (co_await env.apb.read(F_MB_STATUS)) & 0x7ff;
    unsigned tag = pop->rdata & 1023;
    TB_CHECK(pop->rdata >> 31, "offset %d: MB_POP read not valid with %u queued", offset, before);
    TB_CHECK(!tags.count(tag), "offset %d: tag %u popped twice", offset, tag);
    TB_CHECK(after == before - 1, "offset %d: one pop took the queue from %u to %u", offset, before, after);
    tags.insert(tag);
    sched().spawn(env.fw_admin(tag));
  }
  co_await set_events(env, all);
  for (auto& c : admin) co_await env.wait_done(c);

  // Done-event pops on an idle instance, so requests can be accepted
  {
    auto mask = all & ~(1u << EV_XFER_DONE);
    co_await set_events(env, mask);
  }
  std::vector<CmdP> ids;
  for (int i = 0; i < 4; i++) {
    auto c = env.new_cmd(0x06);
    c->c2h = true;
    c->dw[10] = 1;
    env.build_prp(*c, 4096, PrpOpts{});
    co_await env.run_admin(c);
  }
  uint64_t accepts = env.qc.accepts;
  for (int offset : {-2, 1, 3, 40}) {
    co_await cycles(3000);
    RegOpP pop;
    if (offset < 0) {
      pop = env.apb.push(false, F_XFER_DONE, 0);
      co_await cycles(-offset);
      env.qc.request();
    } else {
      env.qc.request();
      co_await cycles(offset);
      pop = env.apb.push(false, F_XFER_DONE, 0);
    }
    co_await until([pop = pop.get()] { return pop->done; });
    co_await until([&env] { return env.qc.state == QChan::RUN; });
    TB_CHECK(pop->rdata >> 31, "offset %d: XFER_DONE pop found no event", offset);
    env.xfer_done.push_back(pop->rdata);
  }
  uint32_t extra = co_await env.apb.read(F_XFER_DONE);
  TB_CHECK(!(extra >> 31), "a fifth done event after four transfers");
  std::printf("FIGURE qchan_apb_race accepts=%llu denies=%llu\n", (unsigned long long)env.qc.accepts,
              (unsigned long long)env.qc.denies);
  TB_CHECK(env.qc.accepts > accepts, "no request accepted while done events waited, so no pop raced a stop");
  co_await set_events(env, all);
  co_await env.drain();
}

}  // namespace tb
