// Soak tests: long random traffic with resets, queue changes and power requests
#include "soak.h"

namespace tb {

// One long epoch: every kind of command on up to 16 queue pairs, with
// back-pressure, CQ pauses, queue churn, Abort, failing host reads and SGLs
TB_TEST(soak_mix) {
  Soak s(env, {.host_errors = 0.01, .power = true, .large_share = 0.2, .sgl_share = 0.3});
  plant_media_errors(env, 64);
  uint64_t length = 150000ull * env.length_scale;
  if (!co_await s.bring_up()) co_return;
  s.start_epoch_tasks();
  uint64_t end = env.now + length;
  co_await until([&env, end] { return env.now >= end; });
  co_await s.final_drain();
  s.report("soak_mix");
}

// Epochs ended by every kind of reset in the middle of traffic, each
// followed by a fresh bring-up whose traffic must be exact
TB_TEST(soak_reset) {
  Soak s(env, {.max_pairs = 12});
  // Every kind once in each group of five epochs, in random order
  std::vector<EndKind> kinds;
  for (unsigned r = 0; r < env.length_scale; r++) {
    std::vector<EndKind> group = {END_CC, END_FLR, END_SHUT_NORMAL, END_SHUT_ABRUPT, END_PIN};
    std::shuffle(group.begin(), group.end(), rng());
    kinds.insert(kinds.end(), group.begin(), group.end());
  }
  co_await s.epochs(kinds, 5000, 40000, 20000, "soak_reset");
}

// Twenty epochs, four of each kind
TB_TEST_SCALED(soak_reset_x4, soak_reset, 4);

// Bursts of traffic with idle gaps: the idle hint must come, quiescence is
// accepted between bursts and the next doorbell or a reset wakes the
// instance, while requests that land in a burst may be denied or accepted
TB_TEST(soak_power) {
  Soak s(env, {.max_pairs = 8, .churn = false, .power = true, .large_share = 0.1, .idle_thr = 32});
  if (!co_await s.bring_up()) co_return;
  unsigned bursts = 6 * env.length_scale;
  uint64_t accepted_between = 0;
  for (unsigned b = 0; b < bursts; b++) {
    s.running = true;
    s.check_idle = true;
    s.start_epoch_tasks();
    uint64_t end = env.now + urand(2000, 12000);
    co_await until([&env, end] { return env.now >= end; });
    s.running = false;
    s.resume_all_cqs();
    uint64_t t0 = env.now;
    uint64_t limit = s.bound_now();
    co_await until([&s, &env, t0, limit] { return s.busy_count() == 0 || env.now - t0 > limit; });
    if (s.busy_count()) {
      fail("burst %u: %zu commands still outstanding", b, s.busy_count());
      s.dump_outstanding();
      co_return;
    }
    t0 = env.now;
    co_await until([&env, t0] {
      return env.qc.state == QChan::RUN || env.qc.state == QChan::STOPPED || env.now - t0 > 20000;
    });
    if (env.qc.state != QChan::RUN && env.qc.state != QChan::STOPPED) {
      fail("burst %u: Q-channel request unanswered, qacceptn_o %u qdeny_o %u qactive_o %u, model state %d", b,
           env.top->qacceptn_o, env.top->qdeny_o, env.top->qactive_o, (int)env.qc.state);
      co_return;
    }
    if (env.qc.state == QChan::STOPPED) {
      // A request from the burst was accepted once it went quiet; a register
      // read wakes the instance
      auto op = env.bar.push(false, R_VS, 0);
      co_await until([op = op.get()] { return op->done; });
    }
    t0 = env.now;
    co_await until([&env, t0] { return env.top->aspm_idle_o || env.now - t0 > 20000; });
    TB_CHECK(env.top->aspm_idle_o, "burst %u: aspm_idle_o not raised %llu cycles after the last completion", b,
             (unsigned long long)(env.now - t0));
    if (log().failed) co_return;
    if (!co_await quiesce(env)) {
      fail("burst %u: idle instance denied quiescence", b);
      co_return;
    }
    accepted_between++;
    co_await cycles(urand(10, 3000));

    // Every third stop ends in a reset, which must wake the instance first
    if (b % 3 == 2) {
      EndKind kind = (EndKind)Soak::pick({END_CC, END_FLR, END_PIN});
      if (!co_await s.end_epoch(kind)) co_return;
      if (!co_await s.bring_up()) co_return;
    }
  }
  std::printf("FIGURE soak_power bursts=%u accepted_between=%llu\n", bursts, (unsigned long long)accepted_between);
  co_await s.final_drain();
  s.report("soak_power");
}

// A host that polls a CQ without IEN only now and then leaves it full, with
// completions parked behind its one entry, and the instance may sleep. A read
// that the back end still holds keeps it awake, on a CQ the host has stopped
// reaping and on the full CQ alike.
TB_TEST(idle_polled_cq) {
  Soak s(env, {});
  if (!co_await bringup(env, 0)) co_return;
  co_await env.apb.write(F_PWR, 2 | 32u << 16);
  co_await env.setup_msix(2);
  if (!co_await env.create_cq(1, 2, 1, false)) co_return;
  if (!co_await env.create_sq(1, 16, 1)) co_return;
  if (!co_await env.create_cq(2, 16, 2)) co_return;
  if (!co_await env.create_sq(2, 16, 2)) co_return;
  if (!co_await env.create_cq(3, 2, 1, false)) co_return;
  if (!co_await env.create_sq(3, 16, 3)) co_return;

  // Six reads on CQ 1, which the host does not poll for now
  env.reap_on_msix = true;
  env.reap_poll = UINT64_MAX;
  s.check_idle = true;
  std::vector<CmdP> parked;
  for (unsigned i = 0; i < 6; i++) parked.push_back(env.submit(1, env.make_rw(false, 1, 8 * i, 0)));
  uint64_t t0 = env.now;
  co_await until([&env, t0] { return env.top->aspm_idle_o || env.now - t0 > 20000; });
  TB_CHECK(env.top->aspm_idle_o, "aspm_idle_o stays low with only completions parked on CQ 1");
  TB_CHECK(env.cq[1].posted == 1 && env.sq[1].out.size() == 5,
           "CQ 1 has %llu entries posted and SQ 1 %zu commands outstanding, expected 1 and 5",
           (unsigned long long)env.cq[1].posted, env.sq[1].out.size());
  TB_CHECK(!s.busy_command(), "idle rule counts a command parked on full CQ 1");
  TB_CHECK(co_await quiesce(env), "quiescence denied with only completions parked on CQ 1");
  auto wake = env.bar.push(false, R_VS, 0);
  co_await until([op = wake.get()] { return op->done; });

  // A read on CQ 2 held by the back end, with reaping of CQ 2 paused
  env.cq[2].reap = false;
  env.be.hold_rsp = true;
  auto held = env.submit(2, env.make_rw(false, 1, 256, 7));
  t0 = env.now;
  co_await until([&env, t0] { return (env.be.outstanding() && env.bar.idle()) || env.now - t0 > 20000; });
  TB_CHECK(env.be.outstanding(), "read on SQ 2 never reached the back end");
  co_await cycles(2000);
  TB_CHECK(s.busy_command() == held.get(), "idle rule does not count SQ 2 CID %u, held by the back end with room in CQ 2",
           held->cid);
  TB_CHECK(!co_await quiesce(env), "quiescence accepted with a read held by the back end");

  // A read on a full CQ that the back end holds is in flight, not parked.
  // CQ 3 is filled by one read while nothing of it is refused yet.
  env.be.hold_rsp = false;
  co_await env.wait_done(held);
  co_await env.wait_done(env.submit(3, env.make_rw(false, 1, 512, 3)));
  env.be.hold_rsp = true;
  auto late = env.submit(3, env.make_rw(false, 1, 520, 3));
  t0 = env.now;
  co_await until([&env, t0] { return (env.be.outstanding() && env.bar.idle()) || env.now - t0 > 20000; });
  TB_CHECK(env.be.outstanding(), "read on SQ 3 never reached the back end");
  co_await cycles(2000);
  TB_CHECK(s.busy_command(), "idle rule counts nothing while the back end holds SQ 3 CID %u on full CQ 3", late->cid);
  TB_CHECK(!co_await quiesce(env), "quiescence accepted with a read of full CQ 3 held by the back end");

  // Everything completes once the host polls again
  env.be.hold_rsp = false;
  env.cq[2].reap = true;
  env.reap_poll = 2000;
  for (auto& c : parked) co_await env.wait_done(c);
  co_await env.wait_done(late);
  env.reap_on_msix = false;
  co_await env.drain();
}

// Traffic under a slow host, so that many host data reads are out when a
// controller reset or FLR begins. No new buffer burst or host data write
// may start once the reset has begun.
TB_TEST(reset_buffer_quiet) {
  Soak s(env, {.max_pairs = 4,
                .bad_commands = 0,
                .admin_rate = 0,
                .churn = false,
                .watch_late_data = true,
                .write_share = 0.5,
                .slow_host = true});
  std::vector<EndKind> kinds = {END_CC, END_FLR, END_CC, END_FLR};
  co_await s.epochs(kinds, 8000, 20000, 10000, "reset_buffer_quiet");
}

// Firmware reads the SQE window of its admin commands while deep I/O keeps
// the command path busy. Every APB access must end within 1,000 cycles.
TB_TEST(fw_window_under_load) {
  Soak s(env, {.max_pairs = 12, .admin_rate = 4, .churn = false, .large_share = 0.3, .apb_bound = 1000});
  if (!co_await s.bring_up()) co_return;
  s.depth = 128;
  s.start_epoch_tasks();
  co_await cycles(100000);
  co_await s.final_drain();
  s.report("fw_window_under_load");
}

// An SQE window read is on the bus
static bool window_read_on_bus(Env& e) {
  uint32_t a = e.apb.waiting_addr();
  return !e.apb.idle() && a >= F_SQE && a < F_SQE + 64;
}

// A controller reset or FLR begins while SQE window reads are on the APB
// bus under deep I/O. Every read must still be answered within the APB
// bound, or firmware can neither see the reset-quiet event nor acknowledge it.
TB_TEST(reset_during_window_read) {
  Soak s(env, {.max_pairs = 12, .admin_rate = 4, .churn = false, .large_share = 0.3, .apb_bound = 1000});
  for (EndKind kind : {END_CC, END_FLR, END_CC, END_FLR}) {
    if (!co_await s.bring_up()) co_return;
    s.depth = 128;
    s.start_epoch_tasks();
    co_await cycles(urand(5000, 20000));

    // Window reads back to back from now until well after the reset begins
    std::vector<RegOpP> reads;
    for (unsigned i = 0; i < 64; i++) reads.push_back(env.apb.push(false, F_SQE + 4 * (i % 16), 0));
    auto window_busy = std::make_shared<std::set<uint64_t>>();
    auto watching = std::make_shared<bool>(true);
    sched().spawn([](Env& e, std::shared_ptr<std::set<uint64_t>> seen, std::shared_ptr<bool> on) -> Task<> {
      while (*on) {
        if (window_read_on_bus(e)) seen->insert(e.now);
        co_await cycles(1);
      }
    }(env, window_busy, watching));
    co_await until([&env] { return window_read_on_bus(env) && !env.top->apb_pready_o; });
    if (!co_await s.end_epoch(kind)) co_return;
    *watching = false;

    uint64_t begin = s.stop_from;
    TB_CHECK(window_busy->count(begin), "%s began @%llu with no SQE window read on the APB bus", END_NAMES[kind],
             (unsigned long long)begin);
    for (auto& op : reads) TB_CHECK(op->done && !op->err, "SQE window read of %04x not answered", op->addr);
    if (log().failed) co_return;
    note("%s began @%llu with an SQE window read on the APB bus, the last of %zu reads ended @%llu", END_NAMES[kind],
         (unsigned long long)begin, reads.size(), (unsigned long long)reads.back()->finished);
  }
  if (!co_await s.bring_up()) co_return;
  s.start_epoch_tasks();
  co_await cycles(10000);
  co_await s.final_drain();
  s.report("reset_during_window_read");
}

// Short epochs of small reads, each ended by an FLR, so that back-end
// descriptors are being dispatched when it begins. None may be presented
// after the cycle the FLR begins.
TB_TEST(flr_dispatch_stop) {
  Soak s(env, {.bad_commands = 0,
               .admin_rate = 0,
               .churn = false,
               .pause_cqs = false,
               .write_share = 0,
               .large_share = 0,
               .aer = false});
  std::vector<EndKind> kinds(8, END_FLR);
  co_await s.epochs(kinds, 3000, 8000, 5000, "flr_dispatch_stop");
}

// A read of 4-byte blocks, four to a segment, chains 736 segments, and each
// segment read waits for the one before it. At a host latency of 500 to
// 3,000 cycles that takes about 1.3 million cycles, and the commands queued
// behind it on its SQ finish only after it. The soak's bounds must allow it.
TB_TEST(soak_long_chain) {
  Soak s(env, {.churn = false, .pause_cqs = false, .aer = false});
  if (!co_await bringup(env, 1, 64)) co_return;
  env.host.lat_min = 500;
  env.host.lat_max = 3000;

  // Soak checks as in an epoch
  s.cq_resumed.assign(NUM_QUEUES, 0);
  s.epoch_start = env.now;
  s.running = true;

  SglOpts o;
  o.layout = SglOpts::CHAIN;
  o.chain_every = 5;
  o.min_block = o.max_block = 4;
  CmdP chain = env.make_rw(false, 1, 0, 22, o);
  s.submit(1, chain);
  std::vector<CmdP> behind;
  for (unsigned i = 0; i < 4; i++) {
    behind.push_back(env.make_rw(i == 3, 1, 4096 * (i + 1), urand(0, 31)));
    s.submit(1, behind.back());
  }

  co_await env.wait_done(chain);
  for (auto& c : behind) co_await env.wait_done(c);
  uint64_t took = chain->completed - chain->submitted;
  std::printf("FIGURE soak_long_chain segments=%zu cycles=%llu per_segment=%.0f\n", chain->segments.size(),
              (unsigned long long)took, (double)took / (double)chain->segments.size());
  co_await s.final_drain();
}

// A read whose SGL is a chain of 4-byte blocks, one to a segment (two in the
// last), needs a host round trip for every block. At a host latency of 3,000
// cycles its 127 segments take about 390,000 cycles, and a PRP read rung
// behind it on the other SQ waits for that walk in dispatch. Both must be
// within the soak's completion bound, which holds for every command of the
// soak tests.
TB_TEST(soak_slow_sgl_walk) {
  Soak s(env, {.max_pairs = 2, .admin_rate = 0, .churn = false, .pause_cqs = false, .aer = false});
  if (!co_await s.bring_up()) co_return;
  env.host.lat_min = env.host.lat_max = 3000;
  env.host.bp = 0.0;

  SglOpts chain;
  chain.layout = SglOpts::CHAIN;
  chain.chain_every = 2;
  chain.min_block = chain.max_block = 4;
  auto walk = env.make_rw(false, 1, 0, 0, chain);
  s.submit(1, walk);
  co_await cycles(100);
  auto behind = env.make_rw(false, 1, 4096, 7);
  s.submit(2, behind);

  co_await until([&walk, &behind] { return walk->done && behind->done; });
  TB_CHECK(walk->segments.size() == 127, "test bug: the SGL has %zu segments", walk->segments.size());
  std::printf("FIGURE soak_slow_sgl_walk walk=%llu behind=%llu cycles\n",
              (unsigned long long)(walk->completed - walk->submitted),
              (unsigned long long)(behind->completed - behind->submitted));
  co_await s.final_drain();
}

}  // namespace tb
