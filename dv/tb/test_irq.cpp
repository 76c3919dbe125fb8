// Interrupt coalescing and MSI-X side-band masks
#include "soak.h"
#include "tests.h"

namespace tb {

// Coalescing settings of one phase
struct CoalCfg {
  unsigned thr = 0, time = 0, tick = 48000;
  uint32_t disabled = 0;  // VEC_CD bits of vectors 0 to 31
};

// CQE and message cycles per vector, as seen on the host AW channel
struct IrqLog {
  std::map<unsigned, std::vector<uint64_t>> cqe, msg;
};

static void watch_irq(Env& env, std::shared_ptr<IrqLog> log) {
  env.coalescing = true;
  env.coal_start();
  env.on_cqe_seen = [&env, log](unsigned q, const Cmd&, uint64_t aw) {
    if (env.cq[q].ien) log->cqe[env.cq[q].vector].push_back(aw);
  };
  env.on_msix = [log](unsigned v, uint64_t aw) { log->msg[v].push_back(aw); };
}

// Replays the CQEs of one vector through the coalescing rule and matches the
// messages against the windows it gives. A test keeps its CQE bursts well
// inside or well outside a timer window, so no CQE races an expiry.
static void check_coalescing(IrqLog& log, unsigned v, const CoalCfg& cfg, const char* phase) {
  const uint64_t at_once = 200, slack = 16;
  std::vector<std::pair<uint64_t, uint64_t>> want;
  unsigned count = 0;
  uint64_t first = 0;
  bool no_delay = v == 0 || (v < 32 && ((cfg.disabled >> v) & 1)) || cfg.time == 0;
  auto timer = [&] {
    want.push_back({first + (uint64_t)(cfg.time - 1) * cfg.tick + 1 - slack,
                    first + (uint64_t)cfg.time * cfg.tick + 139 + slack});
    count = 0;
  };
  for (uint64_t t : log.cqe[v]) {
    if (count && t > first + (uint64_t)cfg.time * cfg.tick + 139) timer();
    if (no_delay) {
      want.push_back({t + 1, t + at_once});
      continue;
    }
    if (!count++) first = t;
    if (count > cfg.thr) {
      want.push_back({t + 1, t + at_once});
      count = 0;
    }
  }
  if (count) timer();
  auto& got = log.msg[v];
  TB_CHECK(got.size() == want.size(), "%s: vector %u sent %zu messages for %zu CQEs, expected %zu", phase, v,
           got.size(), log.cqe[v].size(), want.size());
  for (size_t i = 0; i < std::min(got.size(), want.size()); i++)
    TB_CHECK(got[i] >= want[i].first && got[i] <= want[i].second,
             "%s: vector %u message %zu at %" PRIu64 ", expected from %" PRIu64 " to %" PRIu64, phase, v, i, got[i],
             want[i].first, want[i].second);
  std::printf("FIGURE coalescing %s: vector %u, %zu CQEs, %zu messages\n", phase, v, log.cqe[v].size(), got.size());
  log.cqe[v].clear();
  got.clear();
}

static Task<> set_coalescing(Env& env, const CoalCfg& cfg) {
  co_await env.apb.write(F_VEC_CD, cfg.disabled);
  co_await env.apb.write(F_COAL_TICK, cfg.tick);
  co_await env.apb.write(F_COAL, cfg.thr | cfg.time << 8);
}

// A burst of one-block reads on one SQ, all completed
static Task<> read_burst(Env& env, unsigned q, unsigned n, uint64_t lba) {
  std::vector<CmdP> cmds;
  for (unsigned i = 0; i < n; i++) cmds.push_back(env.submit(q, env.make_rw(false, 1, lba + 8 * i, 0)));
  for (auto& c : cmds) co_await env.wait_done(c);
}

TB_TEST(coal_threshold_time) {
  if (!co_await bringup(env, 2, 64)) co_return;
  co_await cycles(300);
  auto log = std::make_shared<IrqLog>();
  watch_irq(env, log);

  // Threshold of four with a long timer
  CoalCfg cfg;
  cfg.thr = 3;
  cfg.time = 20;
  cfg.tick = 200;
  cfg.disabled = 1u << 2;
  co_await set_coalescing(env, cfg);
  for (unsigned n : {4u, 8u, 6u}) {
    co_await read_burst(env, 1, n, 64 * n);
    co_await cycles(cfg.time * cfg.tick + 500);
  }
  check_coalescing(*log, 1, cfg, "threshold 4");

  // Admin vector and a vector with its disable bit set fire on every CQE
  for (int i = 0; i < 5; i++) {
    auto c = env.new_cmd(0x0a);
    c->dw[10] = 0x07;
    co_await env.run_admin(c);
  }
  co_await read_burst(env, 2, 5, 4096);
  co_await cycles(500);
  check_coalescing(*log, 0, cfg, "admin vector");
  check_coalescing(*log, 2, cfg, "VEC_CD set");

  // Timer alone: two CQEs, one message inside the window
  cfg.time = 5;
  co_await set_coalescing(env, cfg);
  for (int round = 0; round < 3; round++) {
    co_await read_burst(env, 1, 2, 8192 + 64 * round);
    co_await cycles(cfg.time * cfg.tick + 500);
  }
  check_coalescing(*log, 1, cfg, "time 5 ticks of 200");

  // THR 0 fires on every CQE, and TIME 0 asks for no delay
  cfg.thr = 0;
  co_await set_coalescing(env, cfg);
  co_await read_burst(env, 1, 3, 12288);
  co_await cycles(cfg.time * cfg.tick + 500);
  check_coalescing(*log, 1, cfg, "threshold 0");
  cfg.thr = 7;
  cfg.time = 0;
  co_await set_coalescing(env, cfg);
  co_await read_burst(env, 1, 5, 16384);
  co_await cycles(500);
  check_coalescing(*log, 1, cfg, "time 0");
  check_coalescing(*log, 0, cfg, "admin vector");
  co_await env.drain();
}

static Task<bool> pba_bit(Env& env, unsigned v) {
  uint32_t w = co_await env.bar.read(0x3000 + 4 * (v / 32));
  co_return (w >> (v % 32)) & 1;
}

// Waits out a quiet period and returns the messages vector v sent in it
static Task<uint64_t> messages_in(Env& env, unsigned v, uint64_t span) {
  uint64_t before = env.msix_count[v];
  co_await cycles(span);
  co_return env.msix_count[v] - before;
}

TB_TEST(msix_sideband_pending) {
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await cycles(300);
  env.coalescing = true;
  env.coal_start();
  CoalCfg cfg;
  cfg.thr = 3;
  cfg.time = 4;
  cfg.tick = 250;
  co_await set_coalescing(env, cfg);

  // Function mask raised while a timer is open, so the expiry is held
  uint64_t sent = env.msix_count[1];
  co_await read_burst(env, 1, 2, 0);
  env.top->msix_fmask_i = 1;
  co_await cycles(cfg.time * cfg.tick + 600);
  TB_CHECK(env.msix_count[1] == sent, "message sent under the function mask");
  TB_CHECK(co_await pba_bit(env, 1), "PBA bit 1 clear after an expiry under the function mask");
  env.top->msix_fmask_i = 0;
  uint64_t seen = co_await messages_in(env, 1, 300);
  TB_CHECK(seen == 1, "function unmask released %llu messages", (unsigned long long)seen);
  TB_CHECK(!co_await pba_bit(env, 1), "PBA bit 1 still set after the release");

  // MSI-X disabled over two threshold fires and an expiry
  env.top->msix_en_i = 0;
  co_await read_burst(env, 1, 10, 256);
  seen = co_await messages_in(env, 1, cfg.time * cfg.tick + 600);
  TB_CHECK(seen == 0, "%llu messages sent with MSI-X disabled", (unsigned long long)seen);
  TB_CHECK(co_await pba_bit(env, 1), "PBA bit 1 clear with messages held by MSI-X Enable");
  env.top->msix_en_i = 1;
  seen = co_await messages_in(env, 1, 300);
  TB_CHECK(seen == 1, "MSI-X enable released %llu messages", (unsigned long long)seen);

  // Vector and function both masked; only the last unmask releases
  co_await env.bar.write(0x200c + 16, 1);
  env.top->msix_fmask_i = 1;
  co_await read_burst(env, 1, 4, 512);
  co_await cycles(300);
  env.top->msix_fmask_i = 0;
  seen = co_await messages_in(env, 1, 300);
  TB_CHECK(seen == 0, "function unmask released a message of a masked vector");
  TB_CHECK(co_await pba_bit(env, 1), "PBA bit 1 clear with the vector still masked");
  co_await env.bar.write(0x200c + 16, 0);
  seen = co_await messages_in(env, 1, 300);
  TB_CHECK(seen == 1, "vector unmask released %llu messages", (unsigned long long)seen);
  co_await env.drain();
}

}  // namespace tb

namespace tb {

// THR and TIME at 255, VEC_CD above the first word, and a controller reset
// that clears an open timer and the aggregation count
TB_TEST(coal_limits) {
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;
  co_await env.setup_msix(1);
  if (!co_await env.create_cq(1, 512, 1)) co_return;
  if (!co_await env.create_sq(1, 512, 1)) co_return;
  for (unsigned v : {99u, 100u}) co_await env.setup_msix(v);
  if (!co_await env.create_pair(2, 64, 99)) co_return;
  if (!co_await env.create_pair(3, 64, 100)) co_return;
  co_await cycles(300);
  auto log = std::make_shared<IrqLog>();
  watch_irq(env, log);

  // Vector 100 is VEC_CD word 3 bit 4; vector 99 beside it coalesces
  for (unsigned k = 1; k < 5; k++) co_await env.apb.write(F_VEC_CD + 4 * k, k == 3 ? 1u << 4 : 0);
  CoalCfg cfg;
  cfg.thr = 255;
  cfg.time = 255;
  cfg.tick = 400;
  co_await set_coalescing(env, cfg);
  for (unsigned n : {256u, 300u}) {
    co_await read_burst(env, 1, n, 8192ull * n);
    co_await cycles(cfg.time * cfg.tick + 500);
  }
  check_coalescing(*log, 1, cfg, "THR 255, TIME 255");

  // Reads of one burst complete up to a host latency apart, so the tick is
  // long enough that the whole burst lands inside one timer window
  cfg.time = 2;
  cfg.tick = 3000;
  co_await set_coalescing(env, cfg);
  for (int round = 0; round < 2; round++) {
    co_await read_burst(env, 2, 5, 1ull << 20 | 64 * round);
    co_await read_burst(env, 3, 5, 1ull << 21 | 64 * round);
    co_await cycles(cfg.time * cfg.tick + 500);
  }
  CoalCfg at_once = cfg;
  at_once.time = 0;
  check_coalescing(*log, 99, cfg, "vector 99, TIME 2");
  check_coalescing(*log, 100, at_once, "vector 100, VEC_CD set");

  // An open timer and three aggregated CQEs are dropped by a controller reset
  cfg.thr = 3;
  cfg.time = 20;
  cfg.tick = 400;
  co_await set_coalescing(env, cfg);
  co_await read_burst(env, 1, 3, 1ull << 22);
  co_await cycles(200);
  TB_CHECK(log->msg[1].empty(), "message sent for three CQEs with THR 3");
  if (!co_await env.disable()) co_return;
  co_await cycles(cfg.time * cfg.tick + 500);
  TB_CHECK(log->msg[1].empty(), "message sent after a controller reset for CQEs before it");
  log->cqe[1].clear();
  log->msg[1].clear();
  if (!co_await env.enable()) co_return;
  if (!co_await env.create_cq(1, 512, 1)) co_return;
  if (!co_await env.create_sq(1, 512, 1)) co_return;
  co_await read_burst(env, 1, 3, 1ull << 22 | 512);
  co_await cycles(cfg.time * cfg.tick + 500);
  check_coalescing(*log, 1, cfg, "THR 3 after a controller reset");
  co_await read_burst(env, 1, 9, 1ull << 22 | 1024);
  co_await cycles(cfg.time * cfg.tick + 500);
  check_coalescing(*log, 1, cfg, "THR 3, nine CQEs");
  co_await env.drain();
}

}  // namespace tb

namespace tb {

// Two CQs on one vector aggregate into one count and one timer
TB_TEST(coal_shared_vector) {
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;
  co_await env.setup_msix(1);
  for (unsigned q : {1u, 2u}) {
    if (!co_await env.create_cq(q, 64, 1)) co_return;
    if (!co_await env.create_sq(q, 64, q)) co_return;
  }
  co_await cycles(300);
  auto log = std::make_shared<IrqLog>();
  watch_irq(env, log);
  CoalCfg cfg;
  cfg.thr = 3;
  cfg.time = 20;
  cfg.tick = 200;
  co_await set_coalescing(env, cfg);
  uint64_t lba = 0;
  for (unsigned n : {2u, 3u, 1u, 5u}) {
    std::vector<CmdP> cmds;
    for (unsigned i = 0; i < n; i++)
      for (unsigned q : {1u, 2u}) {
        cmds.push_back(env.submit(q, env.make_rw(false, 1, lba, 0)));
        lba += 8;
      }
    for (auto& c : cmds) co_await env.wait_done(c);
    co_await cycles(cfg.time * cfg.tick + 500);
  }
  check_coalescing(*log, 1, cfg, "two CQs on vector 1");
  co_await env.drain();
}

// A coalescing timer opened by a CQE just before a controller reset or FLR
// would end while the reset waits for firmware's acknowledge. No message
// may be built once the reset has begun.
TB_TEST(reset_coal_timer) {
  if (!co_await bringup(env, 1, 64)) co_return;
  env.fw_auto_ack_reset = false;
  co_await cycles(300);
  auto log = std::make_shared<IrqLog>();
  watch_irq(env, log);
  CoalCfg cfg;
  cfg.thr = 7;
  cfg.time = 2;
  cfg.tick = 200;
  for (bool flr : {false, true}) {
    const char* what = flr ? "FLR" : "controller reset";
    co_await set_coalescing(env, cfg);
    auto c = env.submit(1, env.make_rw(false, 1, flr ? 4096 : 0, 0));
    co_await env.wait_done(c);
    uint64_t cqe = env.now;

    // The reset begins well inside the first tick of the timer
    uint64_t begin;
    if (flr) {
      env.top->flr_req_i = 1;
      begin = env.now + 1;
    } else {
      auto op = env.bar.post(R_CC, co_await env.bar.read(R_CC) & ~1u);
      co_await until([op = op.get()] { return op->done; });
      begin = op->finished;
    }
    TB_CHECK(begin < cqe + 150, "%s began %llu cycles after the CQE", what, (unsigned long long)(begin - cqe));
    note("%s began @%llu, CQE seen @%llu", what, (unsigned long long)begin, (unsigned long long)cqe);
    uint64_t quiet = env.evt_count[EV_RESET_QUIET];
    co_await until([&env, quiet] { return env.evt_count[EV_RESET_QUIET] > quiet; });
    co_await cycles(cfg.time * cfg.tick + 500);
    for (uint64_t t : log->msg[1])
      TB_CHECK(t < begin, "%s: message for vector 1 @%llu, %llu cycles after the reset began and %llu after the CQE",
               what, (unsigned long long)t, (unsigned long long)(t - begin), (unsigned long long)(t - cqe));
    log->msg[1].clear();
    log->cqe[1].clear();

    // Acknowledge, then bring the pair up again
    co_await env.apb.write(F_CTL_ACK, 1);
    if (flr) {
      co_await until([&env] { return env.top->flr_done_o; });
      env.forget_controller_state(true);
      env.top->flr_req_i = 0;
      co_await until([&env] { return !env.top->flr_done_o; });
    } else {
      for (;;) {
        uint32_t v = co_await env.bar.read(R_CSTS);
        if (!(v & 1)) break;
        co_await cycles(10);
      }
      env.forget_controller_state(false);
    }
    co_await env.fw_init();
    if (!co_await env.enable()) co_return;
    co_await env.setup_msix(1);
    if (!co_await env.create_pair(1, 64)) co_return;
  }
  co_await env.drain();
}

}  // namespace tb

namespace tb {

// Distinct vectors drawn from a pool that spans several PBA words
static std::vector<unsigned> pick_vectors(size_t count) {
  const unsigned pool[] = {1, 2, 31, 32, 77, 128};
  std::vector<unsigned> vectors;
  while (vectors.size() < count) {
    unsigned v = pool[urand(0, std::size(pool) - 1)];
    if (std::find(vectors.begin(), vectors.end(), v) == vectors.end()) vectors.push_back(v);
  }
  return vectors;
}

// Random coalescing settings on queue pairs that share a few vectors, under
// random host latency and AW back-pressure, with every CQE and message
// judged by the reference model's coalescing rules
TB_TEST(coal_exact_random) {
  env.host.lat_min = urand(20, 300);
  env.host.lat_max = env.host.lat_min + urand(0, 900);
  env.host.wlat_min = urand(10, 60);
  env.host.wlat_max = env.host.wlat_min + urand(0, 200);
  env.host.bp = chance(0.5) ? 0.0 : 0.2;
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;

  // Five pairs on three vectors, one CQ at times without IEN
  const std::vector<unsigned> vectors = pick_vectors(3);
  for (unsigned v : vectors) co_await env.setup_msix(v);
  const unsigned queues = 5;
  for (unsigned q = 1; q <= queues; q++) {
    unsigned v = vectors[urand(0, vectors.size() - 1)];
    bool ien = q != queues || chance(0.5);
    if (!co_await env.create_cq(q, 64, v, ien)) co_return;
    if (!co_await env.create_sq(q, 64, q)) co_return;
    note("CQ %u on vector %u%s", q, v, ien ? "" : " without IEN");
  }
  co_await cycles(300);
  env.coalescing = true;
  env.coal_start();
  auto pool_lba = std::make_shared<LbaPool>(1ull << 22);

  for (unsigned phase = 0; phase < 5 && !log().failed; phase++) {
    // Settings of the phase
    unsigned thr = Soak::pick({0, 1, 2, 3, 7}), time = Soak::pick({0, 1, 2, 3, 5});
    if (chance(0.1)) thr = 255;
    unsigned tick = Soak::pick({0, 1, 2}) == 0 ? urand(2, 12) : chance(0.5) ? urand(40, 300) : urand(500, 1500);
    uint32_t cd[5]{};
    for (unsigned v : vectors)
      if (chance(0.25)) cd[v / 32] |= 1u << (v % 32);
    for (unsigned k = 0; k < 5; k++) co_await env.apb.write(F_VEC_CD + 4 * k, cd[k]);
    co_await env.apb.write(F_COAL_TICK, tick);
    co_await env.apb.write(F_COAL, thr | time << 8);
    note("phase %u: THR %u TIME %u COAL_TICK %u, VEC_CD %08x %08x %08x %08x %08x", phase, thr, time, tick, cd[0],
         cd[1], cd[2], cd[3], cd[4]);
    uint64_t span = (uint64_t)std::max(time, 1u) * tick;

    // Bursts with gaps around the timer length
    for (unsigned burst = 0; burst < 6 && !log().failed; burst++) {
      std::vector<CmdP> cmds;
      std::vector<uint64_t> lbas;
      unsigned n = urand(1, 10);
      for (unsigned i = 0; i < n; i++) {
        unsigned q = urand(1, queues);
        if (env.sq_full(q)) continue;
        unsigned blocks = urand(1, 8);
        uint64_t lba = pool_lba->take(blocks);
        unsigned kind = urand(0, 9);
        CmdP c = kind < 5 ? env.make_rw(false, 1, lba, blocks - 1)
                 : kind < 9 ? env.make_rw(true, 1, lba, blocks - 1)
                            : env.make_flush(1);
        cmds.push_back(env.submit(q, c));
        lbas.push_back(lba);
        if (chance(0.3)) co_await cycles(urand(1, 200));
      }

      // A setting changed under open timers
      if (chance(0.15)) {
        unsigned pick = urand(0, 2);
        if (pick == 0) {
          time = Soak::pick({0, 1, 4});
          co_await env.apb.write(F_COAL, thr | time << 8);
        } else if (pick == 1) {
          tick = std::max(2u, (unsigned)urand(tick / 2, tick * 2));
          co_await env.apb.write(F_COAL_TICK, tick);
        } else {
          unsigned v = vectors[urand(0, vectors.size() - 1)];
          cd[v / 32] ^= 1u << (v % 32);
          co_await env.apb.write(F_VEC_CD + 4 * (v / 32), cd[v / 32]);
        }
        note("phase %u burst %u: THR %u TIME %u COAL_TICK %u written under open timers", phase, burst, thr, time,
             tick);
        span = (uint64_t)std::max(time, 1u) * tick;
      }

      // The host holds AWREADY low for a while
      if (chance(0.15)) {
        co_await cycles(urand(0, 300));
        env.host.hold_aw = true;
        co_await cycles(urand(200, 3000));
        env.host.hold_aw = false;
      }
      for (auto& c : cmds) co_await env.wait_done(c);
      for (uint64_t l : lbas) pool_lba->give(l);
      co_await cycles(urand(0, std::min<uint64_t>(2 * span + 300, 12000)));
    }
  }
  co_await env.drain();
}

}  // namespace tb

namespace tb {

// PBA words of the vectors in use, each bit judged by the coalescing model
static Task<> judge_pba(Env& env, const std::vector<unsigned>& vectors, const char* what) {
  for (unsigned word = 0; word < 5; word++) {
    if (std::none_of(vectors.begin(), vectors.end(), [word](unsigned v) { return v / 32 == word; })) continue;
    auto op = env.bar.push(false, 0x3000 + 4 * word, 0);
    co_await until([op = op.get()] { return op->done; });
    for (unsigned v : vectors) {
      if (v / 32 != word) continue;
      std::string wrong = env.ref.coal.pba(v, (op->rdata >> (v % 32)) & 1, op->finished);
      TB_CHECK(wrong.empty(), "%s: %s", what, wrong.c_str());
    }
  }
}

struct MaskRun {
  bool stop = false;
  unsigned running = 0, masks = 0, pin_drops = 0, holds = 0, releases_timed = 0;
};

// Whether the model holds the pending bit of vector v set in every state
// (1), clear in every state (0), or cannot tell (-1)
static int model_pending(Env& env, unsigned v) {
  const CoalRef::Vec& x = env.ref.coal.vec[v];
  auto set = [](const CoalRef::State& s) { return s.pending; };
  if (x.loose) return -1;
  if (std::all_of(x.states.begin(), x.states.end(), set)) return 1;
  if (std::none_of(x.states.begin(), x.states.end(), set)) return 0;
  return -1;
}

// Releases with nothing else waiting and AWREADY high. A Vector Control
// write releases in cycle U + 1, and the side band in U + 3 with the other
// pending vectors behind it, lowest vector first.
static Task<> release_idle(Env& env, const std::vector<unsigned>& masked, bool side_band, MaskRun& run) {
  double bp = env.host.bp;
  env.host.bp = 0;
  co_await cycles(50);
  auto sent = std::make_shared<std::vector<std::pair<unsigned, uint64_t>>>();
  env.on_msix = [sent](unsigned v, uint64_t aw) { sent->push_back({v, aw}); };

  if (side_band) {
    std::vector<unsigned> due;
    bool known = true;
    for (unsigned v = 0; v < NUM_QUEUES; v++) {
      if (env.ref.msix.table[v].masked) continue;
      int p = model_pending(env, v);
      known &= p >= 0;
      if (p > 0) due.push_back(v);
    }
    env.top->msix_fmask_i = 0;
    uint64_t u = env.now + 1;
    co_await cycles(300);
    if (known) {
      TB_CHECK(sent->size() == due.size(), "side-band unmask sent %zu messages for %zu pending vectors", sent->size(),
               due.size());
      for (size_t i = 0; i < std::min(sent->size(), due.size()); i++)
        TB_CHECK((*sent)[i].first == due[i], "side-band release %zu is for vector %u, expected vector %u", i,
                 (*sent)[i].first, due[i]);
      if (!sent->empty()) {
        TB_CHECK(sent->front().second == u + 3, "first side-band release in cycle U + %llu, expected U + 3",
                 (unsigned long long)(sent->front().second - u));
        run.releases_timed++;
      }
    }
  } else {
    for (unsigned v : masked) {
      int p = model_pending(env, v);
      size_t before = sent->size();
      auto op = env.bar.post(0x200c + 16 * v, 0);
      co_await until([op = op.get()] { return op->done; });
      uint64_t u = op->b_valid;
      co_await cycles(300);
      if (p < 0) continue;
      TB_CHECK(sent->size() - before == (size_t)p, "unmask of vector %u sent %zu messages with its pending bit %d", v,
               sent->size() - before, p);
      if (sent->size() > before) {
        TB_CHECK((*sent)[before].second == u + 1, "release of vector %u in cycle U + %lld, expected U + 1", v,
                 (long long)((*sent)[before].second - u));
        run.releases_timed++;
      }
    }
  }
  env.on_msix = nullptr;
  env.host.bp = bp;
}

// Masks a random vector, or drops the side band, for a random time that
// may hold threshold fires and timer ends, at random points of the traffic
static Task<> mask_at_random(Env& env, std::shared_ptr<MaskRun> run, std::vector<unsigned> vectors,
                             uint64_t span) {
  run->running++;
  while (!run->stop) {
    co_await cycles(urand(20, 2 * span + 400));
    if (run->stop) break;
    double pick = std::uniform_real_distribution<double>(0, 1)(rng());
    uint64_t hold = urand(5, 3 * span + 600);
    bool stall = chance(0.25);
    if (pick < 0.75) {
      unsigned v = vectors[urand(0, vectors.size() - 1)];
      run->masks++;
      // Messages wait behind a held AWREADY when the mask lands
      if (stall) env.host.hold_aw = true;
      co_await env.bar.write(0x200c + 16 * v, 1);
      if (stall) {
        co_await cycles(urand(0, 40));
        env.host.hold_aw = false;
        run->holds++;
      }
      co_await cycles(hold);
      co_await env.bar.write(0x200c + 16 * v, 0);
    } else {
      run->pin_drops++;
      env.msix_pins_at = env.now;
      if (pick < 0.9)
        env.top->msix_fmask_i = 1;
      else
        env.top->msix_en_i = 0;
      co_await cycles(hold);
      env.top->msix_fmask_i = 0;
      env.top->msix_en_i = 1;
    }
  }
  run->running--;
}

// Vector masks, the function mask and MSI-X Enable dropped at random times
// under coalescing, on six CQs that share three vectors. The coalescing
// model judges every CQE, message and PBA read, masked or not. Where the
// specification leaves the outcome open, every allowed one is taken: a
// message fired before the mask goes out late or sets the pending bit, a
// fire that meets the unmask goes out on its own or merges into the release,
// a fire after the unmask may pass the release, and a PBA read while a late
// message may still be held reads either value. A timer open at the unmask
// is not closed by the release and must still send its own message. The
// specification gives no latest cycle for a release, so the model holds it
// to 139 cycles after U plus the same allowance as a coalesced message.
TB_TEST(coal_mask_random) {
  env.host.lat_min = urand(20, 200);
  env.host.lat_max = env.host.lat_min + urand(0, 400);
  env.host.bp = chance(0.5) ? 0.0 : 0.2;
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;

  // Six pairs, two on each vector
  const std::vector<unsigned> vectors = pick_vectors(3);
  for (unsigned v : vectors) co_await env.setup_msix(v);
  const unsigned queues = 6;
  for (unsigned q = 1; q <= queues; q++) {
    unsigned v = vectors[(q - 1) % vectors.size()];
    if (!co_await env.create_cq(q, 64, v)) co_return;
    if (!co_await env.create_sq(q, 64, q)) co_return;
    note("CQ %u on vector %u", q, v);
  }
  co_await cycles(300);
  env.coalescing = true;
  env.strict_msix = false;
  env.msix_mask_race = true;
  env.coal_start();
  auto run = std::make_shared<MaskRun>();
  unsigned held_rounds = 0;

  for (unsigned phase = 0; phase < 3 && !log().failed; phase++) {
    unsigned thr = Soak::pick({0, 1, 3, 7}), time = Soak::pick({1, 2, 3});
    unsigned tick = urand(30, 200);
    uint32_t cd[5]{};
    for (unsigned v : vectors)
      if (chance(0.2)) cd[v / 32] |= 1u << (v % 32);
    for (unsigned k = 0; k < 5; k++) co_await env.apb.write(F_VEC_CD + 4 * k, cd[k]);
    co_await env.apb.write(F_COAL_TICK, tick);
    co_await env.apb.write(F_COAL, thr | time << 8);
    note("phase %u: THR %u TIME %u COAL_TICK %u, VEC_CD %08x %08x %08x %08x %08x", phase, thr, time, tick, cd[0],
         cd[1], cd[2], cd[3], cd[4]);
    uint64_t span = (uint64_t)time * tick;

    // Traffic with two maskers running over it
    Traffic cfg;
    cfg.queues.clear();
    for (unsigned q = 1; q <= queues; q++) cfg.queues.push_back(q);
    cfg.depth = 8;
    cfg.count = 120;
    cfg.max_blocks = 8;
    cfg.other_share = 0.2;
    auto traffic = start_traffic(env, cfg);
    run->stop = false;
    for (int i = 0; i < 2; i++) sched().spawn(mask_at_random(env, run, vectors, span));
    co_await until([t = traffic.get()] { return t->done == t->issued && t->issued == t->count; });
    run->stop = true;
    co_await until([r = run.get()] { return !r->running; });

    // Some vectors masked, or all of them by the function mask, over a few
    // CQEs and every timer end, then the bits read, released and read again
    bool side_band = chance(0.3);
    std::vector<unsigned> masked;
    for (unsigned v : vectors)
      if (side_band || chance(0.5)) masked.push_back(v);
    if (side_band) env.top->msix_fmask_i = 1;
    if (!side_band)
      for (unsigned v : masked) co_await env.bar.write(0x200c + 16 * v, 1);
    std::vector<CmdP> cmds;
    for (unsigned i = 0; i < 6; i++) cmds.push_back(env.submit(urand(1, queues), env.make_flush(1)));
    for (auto& c : cmds) co_await env.wait_done(c);
    co_await cycles(2 * span + 1000);
    for (unsigned v : masked) held_rounds += env.ref.coal.vec[v].states.front().pending;
    co_await judge_pba(env, vectors, "masked");
    co_await release_idle(env, masked, side_band, *run);
    co_await cycles(span + 600);
    co_await judge_pba(env, vectors, "after the unmask");
  }
  std::printf("FIGURE coal_mask_random: %u vector masks (%u behind a held AWREADY), %u side-band drops, %u vectors "
              "pending at a PBA read, %u releases timed\n",
              run->masks, run->holds, run->pin_drops, held_rounds, run->releases_timed);
  co_await env.drain();
  env.msix_mask_race = false;
}

}  // namespace tb
