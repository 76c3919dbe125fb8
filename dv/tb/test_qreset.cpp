// Q-channel exits after rst_ni and after quiescence, with accesses in the first run cycle
#include "tests.h"

namespace tb {

// A BAR0 write and an APB write, and the first Q_RUN cycle they meet
struct FirstRun {
  RegOpP bar, apb, wake;
  bool at_edge = false;
  uint64_t run = 0;
};

// Presents both accesses now, so that they wait through the exit, or only
// once qacceptn_o shows that the next cycle is the first in Q_RUN, so that
// AWVALID and PSEL rise in exactly that cycle
static void present_at_exit(Env& env, FirstRun& f, uint32_t bar_addr, uint32_t bar_data, bool at_edge) {
  f.at_edge = at_edge;
  uint32_t tick = 3000 + (uint32_t)urand(0, 999);
  if (!at_edge) {
    f.apb = env.apb.push(true, F_COAL_TICK, tick);
    f.bar = env.bar.post(bar_addr, bar_data);
    return;
  }
  env.after_edge = [&env, &f, bar_addr, bar_data, tick] {
    if (f.bar || env.qc.state == QChan::RUN || !env.top->qacceptn_o) return;
    f.apb = env.apb.push(true, F_COAL_TICK, tick);
    f.bar = env.bar.post(bar_addr, bar_data);
  };
}

static Task<bool> taken_in_first_run(Env& env, FirstRun& f, const char* what) {
  uint64_t t0 = env.now;
  co_await until([&env, t0] { return env.qc.state == QChan::RUN || env.now - t0 > 2000; });
  env.after_edge = nullptr;
  if (env.qc.state != QChan::RUN) {
    fail("%s: Q-channel never returned to Q_RUN", what);
    co_return false;
  }
  f.run = env.qc.run_again;
  co_await until([&f, &env, t0] { return (f.bar && f.bar->done && f.apb->done) || env.now - t0 > 4000; });
  TB_CHECK(!f.wake || f.wake->accepted == f.run, "%s: BAR0 read taken @%llu, first Q_RUN cycle @%llu", what,
           (unsigned long long)(f.wake ? f.wake->accepted : 0), (unsigned long long)f.run);
  if (!f.bar) {
    fail("%s: Q_RUN began @%llu, before the BAR0 write could rise with it", what, (unsigned long long)f.run);
    co_return false;
  }
  if (!f.bar->done || !f.apb->done) {
    fail("%s: register accesses never finished", what);
    co_return false;
  }
  TB_CHECK(f.bar->accepted == f.run, "%s: BAR0 write taken @%llu, first Q_RUN cycle @%llu", what,
           (unsigned long long)f.bar->accepted, (unsigned long long)f.run);
  // An APB setup phase in the first Q_RUN cycle ends in the next, and an
  // access phase waiting through the exit ends in that cycle
  uint64_t apb_end = f.run + (f.at_edge ? 1 : 0);
  TB_CHECK(f.apb->finished == apb_end && !f.apb->err, "%s: APB access ended @%llu, first Q_RUN cycle @%llu", what,
           (unsigned long long)f.apb->finished, (unsigned long long)f.run);
  uint32_t tick = co_await env.apb.read(F_COAL_TICK);
  TB_CHECK(tick == f.apb->data, "%s: COAL_TICK reads %u after writing %u", what, tick, f.apb->data);
  co_return !log().failed;
}

// After rst_ni the device starts in Q_STOPPED. With qreqn_i high it exits at
// once; with qreqn_i low it stays stopped, without a deny, until qreqn_i rises.
// The doorbell lands while the controller is off, so it is ignored without an
// event.
TB_TEST(qchan_reset_exit) {
  for (unsigned round = 0; round < 6; round++) {
    bool held = round >= 2 && round < 4;
    bool at_edge = round & 1;
    const char* what = held ? (at_edge ? "qreqn_i low at reset, accesses raised in the first Q_RUN cycle"
                                       : "qreqn_i low at reset, accesses waiting")
                            : (at_edge ? "qreqn_i high at reset, accesses raised in the first Q_RUN cycle"
                                       : "qreqn_i high at reset, accesses waiting");
    if (round >= 4) {
      if (!co_await bringup(env, 1, 64)) co_return;
      Traffic t;
      t.depth = 16;
      t.count = 100000;
      start_traffic(env, t);
      co_await cycles(urand(1000, 3000));
    }
    env.qc.hold_at_reset = held;
    env.hard_reset(urand(2, 8));
    FirstRun f;
    if (held) {
      if (!at_edge) present_at_exit(env, f, 0x1000, 1, false);
      co_await cycles(urand(50, 300));
      TB_CHECK(env.qc.state == QChan::HELD, "%s: Q-channel left the stopped state with qreqn_i low", what);
      TB_CHECK(!f.bar || !f.bar->accepted, "%s: BAR0 write taken in Q_STOPPED", what);
      TB_CHECK(!f.apb || !f.apb->done, "%s: APB access ended in Q_STOPPED", what);
      if (log().failed) co_return;
      if (at_edge) present_at_exit(env, f, 0x1000, 1, true);
      env.qc.release();
    } else {
      present_at_exit(env, f, 0x1000, 1, at_edge);
    }
    uint64_t released = env.now;
    if (!co_await taken_in_first_run(env, f, what)) co_return;
    if (held) {
      std::printf("FIGURE %s: Q_RUN %llu cycles after qreqn_i rose\n", what, (unsigned long long)(f.run - released));
      TB_CHECK(f.run - released == 4, "%s: Q_RUN %llu cycles after qreqn_i rose, not 4", what,
               (unsigned long long)(f.run - released));
    }
    uint32_t evt = co_await env.apb.read(F_EVT_STATUS);
    TB_CHECK(!(evt & 1), "%s: doorbell while the controller is off raised event 0", what);
  }
  if (!co_await bringup(env, 1, 64)) co_return;
  {
    auto c = env.submit(1, env.make_rw(false, 1, 0, 7));
    co_await env.wait_done(c);
  }
  co_await env.drain();
}

// Exit from an accepted quiescence: the doorbell and an APB access meet the
// first Q_RUN cycle, and the doorbell reaches its SQE read within 20 cycles
TB_TEST(qchan_exit_first_cycle) {
  if (!co_await bringup(env, 1, 64)) co_return;
  std::vector<uint64_t> latency;
  for (unsigned round = 0; round < 6; round++) {
    {
      auto c = env.submit(1, env.make_rw(false, 1, 16 * round, 7));
      co_await env.wait_done(c);
    }
    co_await cycles(3000);
    if (!co_await quiesce(env)) {
      fail("idle instance denied quiescence");
      co_return;
    }
    co_await cycles(100);
    bool at_edge = round & 1;
    auto c = env.submit(1, env.make_rw(false, 1, 4096 + 16 * round, 7), false);
    FirstRun f;
    HostSq& s = env.sq[1];
    // With both accesses held back for the first Q_RUN cycle, a BAR0 read
    // wakes the instance
    if (at_edge) f.wake = env.bar.push(false, R_VS, 0);
    present_at_exit(env, f, 0x1008, s.tail, at_edge);
    uint64_t ar0 = s.last_sqe_ar;
    if (!co_await taken_in_first_run(env, f, at_edge ? "doorbell raised in the first Q_RUN cycle"
                                                     : "doorbell waiting through the exit"))
      co_return;
    co_await until([&s, ar0] { return s.last_sqe_ar != ar0; });
    latency.push_back(s.last_sqe_ar - f.bar->accepted);
    co_await env.wait_done(c);
  }
  std::printf("FIGURE first_run_doorbell_to_sqe_read max=%llu cycles (target 20)\n",
              (unsigned long long)Env::max_of(latency));
  TB_CHECK(Env::max_of(latency) <= 20, "doorbell taken in the first Q_RUN cycle reached its SQE read after %llu cycles",
           (unsigned long long)Env::max_of(latency));
  co_await env.drain();
}

}  // namespace tb
