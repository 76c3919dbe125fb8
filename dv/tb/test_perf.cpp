// Throughput targets and arbitration fairness
#include "sgl_shapes.h"

namespace tb {

// Runs 128 KiB transfers at depth 64 and measures host channel use over the
// middle of the run
static Task<> bulk(Env& env, bool write, const char* name, Traffic::Maker make = nullptr) {
  if (!co_await bringup(env, 1, 128)) co_return;
  Traffic t;
  t.make = make;
  t.depth = 64;
  t.count = 112;
  t.write_share = write ? 1.0 : 0.0;
  t.min_blocks = t.max_blocks = 256;
  auto tr = start_traffic(env, t, 1ull << 23);
  co_await until([tr = tr.get()] { return tr->done >= 16; });
  env.reset_figures();
  co_await until([tr = tr.get()] { return tr->done >= 80; });
  uint64_t cycles_in = env.clock_cycles;
  double use, share;
  if (write) {
    use = (double)env.host.r_payload_beats / cycles_in;
    share = env.host.r_beats ? (double)env.host.r_payload_beats / env.host.r_beats : 0;
    std::printf("FIGURE %s R payload beats per cycle %.3f, payload share of R beats %.3f (target 0.85)\n", name, use,
                share);
    TB_CHECK(use >= 0.85, "%s: %.3f host R payload beats per cycle", name, use);
  } else {
    use = (double)env.host.w_payload_beats / cycles_in;
    share = env.host.w_beats ? (double)env.host.w_payload_beats / env.host.w_beats : 0;
    std::printf("FIGURE %s W payload beats per cycle %.3f, payload share of W beats %.3f (target 0.88)\n", name, use,
                share);
    TB_CHECK(use >= 0.88, "%s: %.3f host W payload beats per cycle", name, use);
  }
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

TB_TEST(perf_read_128k) { co_await bulk(env, false, "read_128k"); }
TB_TEST(perf_write_128k) { co_await bulk(env, true, "write_128k"); }

// Creates queue pairs 1 to n without MSI-X set up beyond the vector
static Task<bool> many_queues(Env& env, unsigned n, unsigned size) {
  co_await env.fw_init();
  if (!co_await env.enable(64)) co_return false;
  for (unsigned q = 1; q <= n; q++) {
    co_await env.setup_msix(q);
    if (!co_await env.create_pair(q, size)) co_return false;
  }
  co_return true;
}

static Task<> random_512(Env& env, const char* name, Traffic::Maker make = nullptr) {
  if (!co_await many_queues(env, 64, 32)) co_return;
  // Each queue is kept 16 deep
  std::vector<std::shared_ptr<Traffic>> all;
  auto pool = std::make_shared<LbaPool>(1ull << 24);
  for (unsigned q = 1; q <= 64; q++) {
    auto t = std::make_shared<Traffic>();
    t->make = make;
    t->queues = {q};
    t->depth = 16;
    t->count = 64;
    t->write_share = 0.0;
    t->min_blocks = t->max_blocks = 1;
    sched().spawn(run_traffic(env, t, pool));
    all.push_back(t);
  }
  auto done = [all] {
    unsigned n = 0;
    for (auto& t : all) n += t->done;
    return n;
  };
  co_await until([&done] { return done() >= 512; });
  uint64_t t0 = env.now, n0 = done();
  co_await until([&done] { return done() >= 3584; });
  double per = (double)(env.now - t0) / (done() - n0);
  std::printf("FIGURE %s %.1f cycles per command over 64 queues (target 40)\n", name, per);
  TB_CHECK(per <= 40.0, "%s: one command every %.1f cycles", name, per);
  co_await until([&done] { return done() == 64 * 64; });
  co_await env.drain();
}

TB_TEST(perf_rand_512) { co_await random_512(env, "random_512b_reads"); }

// Depth-24 mixed reads and writes of 1 to 64 blocks. Reads load the host W
// channel and writes the R channel, so at 32 bytes a cycle each way the
// command rate is bounded by 2 * 32 * cycles / mean command size.
TB_TEST(perf_mixed_depth24) {
  if (!co_await bringup(env, 2, 64)) co_return;
  Traffic t;
  t.queues = {1, 2};
  t.depth = 24;
  t.count = 100000;
  t.min_blocks = 1;
  t.max_blocks = 64;
  auto tr = start_traffic(env, t, 1ull << 23);
  co_await cycles(6000);
  unsigned early = tr->done;

  co_await until([tr = tr.get()] { return tr->done >= 48; });
  env.reset_figures();
  uint64_t t0 = env.now;
  unsigned n0 = tr->done;
  co_await cycles(40000);
  uint64_t span = env.now - t0;
  unsigned n = tr->done - n0;
  double bytes = 0;
  for (auto& c : tr->cmds)
    if (c->done && c->completed > t0) bytes += c->len;
  double mean = n ? bytes / n : 0;
  double rate = 10000.0 * n / span, bound = mean > 0 ? 10000.0 * 2 * 32 / mean : 0;
  std::printf("FIGURE mixed_depth24 %.1f commands per 10000 cycles (first 6000 cycles: %u), mean %.0f bytes, "
              "bandwidth bound %.1f, host R payload %.3f W payload %.3f beats per cycle\n",
              rate, early, mean, bound, (double)env.host.r_payload_beats / env.clock_cycles,
              (double)env.host.w_payload_beats / env.clock_cycles);
  TB_CHECK(n > 0 && rate >= 0.5 * bound, "mixed depth-24 traffic completes %.1f commands per 10000 cycles, bound %.1f", rate,
           bound);
  tr->stop = true;
  co_await until([tr = tr.get()] { return tr->inflight == 0; });
  co_await env.drain();
}

// SGL layouts of a host driver: one segment of page-sized data blocks,
// chained every 256 descriptors, and SGL1 a single data block for 512 bytes
static CmdP page_sgl(Env& env, bool write, unsigned nsid, uint64_t slba, unsigned nlb) {
  size_t len = (size_t)(nlb + 1) * env.ns[nsid - 1].bs();
  return sgl_rw(env, write, nsid, slba, nlb, len <= 4096 ? single_block(len) : page_blocks(len));
}

TB_TEST(perf_sgl_read_128k) { co_await bulk(env, false, "sgl_read_128k", page_sgl); }
TB_TEST(perf_sgl_write_128k) { co_await bulk(env, true, "sgl_write_128k", page_sgl); }
TB_TEST(perf_sgl_rand_512) { co_await random_512(env, "sgl_random_512b_reads", page_sgl); }

// 4 KiB reads, each of sixty-four 64-byte data blocks apart from each other,
// at depth 32. The rate has no target.
TB_TEST(perf_sgl_small_blocks) {
  if (!co_await bringup(env, 1, 64)) co_return;
  Traffic t;
  t.make = [](Env& e, bool write, unsigned nsid, uint64_t slba, unsigned nlb) {
    SglShape s = even_blocks((size_t)(nlb + 1) * e.ns[nsid - 1].bs(), 64);
    s.gap = 64;
    return sgl_rw(e, write, nsid, slba, nlb, s);
  };
  t.depth = 32;
  t.count = 400;
  t.write_share = 0.0;
  t.min_blocks = t.max_blocks = 8;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done >= 50; });
  env.reset_figures();
  uint64_t t0 = env.now;
  unsigned n0 = tr->done;
  co_await until([tr = tr.get()] { return tr->done >= 350; });
  double span = (double)(env.now - t0), chunks = tr->done - n0;
  std::printf("FIGURE sgl_small_blocks %.1f chunks of 64 data blocks per 10000 cycles, %.3f host W payload beats "
              "per cycle (no target)\n",
              10000.0 * chunks / span, (double)env.host.w_payload_beats / env.clock_cycles);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

TB_TEST(review_rr_fairness) {
  if (!co_await many_queues(env, 64, 64)) co_return;
  // Doorbells held until every queue is loaded, so all start backlogged
  for (unsigned q = 1; q <= 64; q++) env.sq[q].hold_doorbell = true;
  uint64_t lba = 0;
  for (unsigned q = 1; q <= 64; q++)
    for (int i = 0; i < 60; i++, lba += 8) env.submit(q, env.make_rw(false, 1, lba, 0));
  std::vector<uint64_t> base(65);
  for (unsigned q = 1; q <= 64; q++) {
    env.sq[q].hold_doorbell = false;
    env.ring_sq(q);
  }
  co_await until([&env] {
    uint64_t n = 0;
    for (unsigned q = 1; q <= 64; q++) n += env.sq[q].fetched;
    return n >= 1280;
  });
  for (unsigned q = 1; q <= 64; q++) base[q] = env.sq[q].fetched;
  co_await until([&env] {
    uint64_t n = 0;
    for (unsigned q = 1; q <= 64; q++) n += env.sq[q].fetched;
    return n >= 1280 + 1920;
  });
  uint64_t lo = UINT64_MAX, hi = 0;
  for (unsigned q = 1; q <= 64; q++) {
    uint64_t n = env.sq[q].fetched - base[q];
    lo = std::min(lo, n);
    hi = std::max(hi, n);
  }
  std::printf("FIGURE round_robin fetched per queue min=%llu max=%llu mean=30.0 over 64 queues\n",
              (unsigned long long)lo, (unsigned long long)hi);
  TB_CHECK(lo >= 15 && hi <= 45, "round robin uneven: %llu to %llu commands per queue where 30 is fair",
           (unsigned long long)lo, (unsigned long long)hi);
  co_await env.drain();
}

}  // namespace tb
