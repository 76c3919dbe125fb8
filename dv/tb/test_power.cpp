// Q-channel, wake paths and clock-enable duty
#include "tests.h"

namespace tb {

TB_TEST(qchan_wake_latency) {
  if (!co_await bringup(env, 1, 64)) co_return;
  std::vector<uint64_t> lat;
  for (int i = 0; i < 6; i++) {
    {
      auto cmd = env.submit(1, env.make_rw(false, 1, 8 * i, 7));
      co_await env.wait_done(cmd);
    }
    co_await cycles(3000);
    if (!co_await quiesce(env)) {
      fail("idle instance denied quiescence");
      co_return;
    }
    co_await cycles(200);
    uint64_t t0 = env.now;
    auto c = env.submit(1, env.make_rw(false, 1, 100 + 8 * i, 7));
    co_await until([&env, t0] { return env.sq[1].last_sqe_ar > t0 || env.now - t0 > 5000; });
    lat.push_back(env.sq[1].last_sqe_ar - t0);
    co_await env.wait_done(c);
  }
  std::printf("FIGURE quiesced_doorbell_to_sqe_read mean=%.1f max=%llu cycles (target 48)\n", Env::mean(lat),
              (unsigned long long)Env::max_of(lat));
  TB_CHECK(Env::max_of(lat) <= 48, "doorbell to a quiesced instance took %llu cycles to its SQE read",
           (unsigned long long)Env::max_of(lat));
  co_await env.drain();
}

TB_TEST(qchan_race) {
  if (!co_await bringup(env, 1, 64)) co_return;
  for (int offset = -4; offset <= 4; offset++) {
    co_await cycles(3000);
    CmdP c;
    if (offset < 0) {
      c = env.submit(1, env.make_rw(false, 1, 16 * (offset + 8), 7));
      co_await cycles(-offset);
      env.qc.request();
    } else {
      env.qc.request();
      co_await cycles(offset);
      c = env.submit(1, env.make_rw(false, 1, 16 * (offset + 8), 7));
    }
    uint64_t t0 = env.now;
    co_await until([c = c.get(), &env, t0] { return c->done || env.now - t0 > 20000; });
    TB_CHECK(c->done, "command raced with a Q-channel request (offset %d) did not complete", offset);
    co_await until([&env] { return env.qc.state == QChan::RUN || env.qc.state == QChan::STOPPED; });
    if (env.qc.state == QChan::STOPPED) {
      env.submit(1, env.make_rw(false, 1, 4000, 0));
      co_await until([&env] { return env.qc.state == QChan::RUN; });
    }
  }
  std::printf("FIGURE qchan accepts=%llu denies=%llu wakes=%llu\n", (unsigned long long)env.qc.accepts,
              (unsigned long long)env.qc.denies, (unsigned long long)env.qc.wakes);
  co_await env.drain();
}

TB_TEST(review_aer_idle) {
  if (!co_await bringup(env, 1, 64)) co_return;
  auto aer = env.submit(0, env.new_cmd(0x0c));
  co_await until([&env] { return !env.held_tags.empty(); });
  {
    auto cmd = env.submit(1, env.make_rw(false, 1, 0, 7));
    co_await env.wait_done(cmd);
  }
  co_await cycles(3000);
  TB_CHECK(co_await quiesce(env), "quiescence denied with only an Asynchronous Event Request held");
  {
    auto cmd = env.submit(1, env.make_rw(false, 1, 64, 7));
    co_await env.wait_done(cmd);
  }
  if (!co_await env.shutdown(1)) co_return;
  TB_CHECK(!aer->done, "held Asynchronous Event Request completed");
  if (!co_await env.disable()) co_return;
  env.held_tags.clear();
  co_await env.drain();
}

TB_TEST(review_flr_wake) {
  if (!co_await bringup(env, 1, 64)) co_return;
  {
    auto cmd = env.submit(1, env.make_rw(false, 1, 0, 7));
    co_await env.wait_done(cmd);
  }
  co_await cycles(3000);
  if (!co_await quiesce(env)) {
    fail("idle instance denied quiescence");
    co_return;
  }
  co_await cycles(100);
  uint64_t wakes = env.qc.wakes;
  env.top->flr_req_i = 1;
  uint64_t t0 = env.now;
  co_await until([&env, t0] { return env.top->flr_done_o || env.now - t0 > 50000; });
  TB_CHECK(env.qc.wakes > wakes, "FLR did not wake the stopped instance");
  TB_CHECK(env.top->flr_done_o, "FLR on a stopped instance did not finish");
  env.forget_controller_state(true);
  env.top->flr_req_i = 0;
  co_await until([&env] { return !env.top->flr_done_o; });
  if (!co_await bringup(env, 1, 64)) co_return;

  // A function unmask releases a held message, so it must wake the instance
  co_await cycles(500);
  env.top->msix_fmask_i = 1;
  uint64_t sent = env.msix_count[1];
  {
    auto cmd = env.submit(1, env.make_rw(false, 1, 0, 7));
    co_await env.wait_done(cmd);
  }
  co_await cycles(3000);
  if (!co_await quiesce(env)) {
    fail("idle instance with a held message denied quiescence");
    co_return;
  }
  co_await cycles(100);
  wakes = env.qc.wakes;
  env.top->msix_fmask_i = 0;
  t0 = env.now;
  co_await until([&env, sent, t0] { return env.msix_count[1] > sent || env.now - t0 > 5000; });
  co_await cycles(20);
  TB_CHECK(env.qc.wakes > wakes, "function unmask did not wake the stopped instance");
  TB_CHECK(env.msix_count[1] > sent, "held message not sent after the function unmask");
  co_await env.drain();
}

TB_TEST(low_rate_power) {
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await cycles(5000);
  env.reset_figures();
  // 20,000 reads a second at 480 MHz is one every 24,000 cycles
  for (int i = 0; i < 12; i++) {
    uint64_t t0 = env.now;
    {
      auto cmd = env.submit(1, env.make_rw(false, 1, 8 * i, 7));
      co_await env.wait_done(cmd);
    }
    co_await until([&env, t0] { return env.now >= t0 + 24000; });
  }
  env.print_duty("duty_at_20000_reads_per_second");
  if (!env.have_unit_en()) {
    fail("clock-enable duty cannot be measured: tn_pwr unit_en not found");
    co_return;
  }
  for (unsigned u : {2u, 4u, 5u})
    TB_CHECK(env.duty(u) <= 2.0, "%s clock enable active %.2f%% of cycles at 20,000 reads a second", UNIT_NAMES[u],
             env.duty(u));
  co_await env.drain();
}

}  // namespace tb
