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

// One-block reads kept at the given depth on each of SQs 1 to n
static std::vector<std::shared_ptr<Traffic>> reads_per_sq(Env& env, unsigned n, unsigned depth, unsigned count,
                                                          Traffic::Maker make) {
  std::vector<std::shared_ptr<Traffic>> all;
  auto pool = std::make_shared<LbaPool>(1ull << 24);
  for (unsigned q = 1; q <= n; q++) {
    auto t = std::make_shared<Traffic>();
    t->make = make;
    t->queues = {q};
    t->depth = depth;
    t->count = count;
    t->write_share = 0.0;
    t->min_blocks = t->max_blocks = 1;
    sched().spawn(run_traffic(env, t, pool));
    all.push_back(t);
  }
  return all;
}

static unsigned completed(const std::vector<std::shared_ptr<Traffic>>& all) {
  unsigned n = 0;
  for (auto& t : all) n += t->done;
  return n;
}

// Commands completed by each SQ between the 512th and the 3584th completion
struct RateWindow {
  double cycles_per_command;
  std::vector<unsigned> by_sq;
};

static Task<RateWindow> rate_window(Env& env, const std::vector<std::shared_ptr<Traffic>>& all) {
  co_await until([&all] { return completed(all) >= 512; });
  uint64_t t0 = env.now, n0 = completed(all);
  std::vector<unsigned> before;
  for (auto& t : all) before.push_back(t->done);
  co_await until([&all] { return completed(all) >= 3584; });
  RateWindow w{(double)(env.now - t0) / (completed(all) - n0), {}};
  for (size_t i = 0; i < all.size(); i++) w.by_sq.push_back(all[i]->done - before[i]);
  co_return w;
}

static Task<> random_512(Env& env, const char* name, Traffic::Maker make = nullptr) {
  if (!co_await many_queues(env, 64, 32)) co_return;
  // Each queue is kept 16 deep
  auto all = reads_per_sq(env, 64, 16, 64, make);
  RateWindow w = co_await rate_window(env, all);
  std::printf("FIGURE %s %.1f cycles per command over 64 queues (target 40)\n", name, w.cycles_per_command);
  TB_CHECK(w.cycles_per_command <= 40.0, "%s: one command every %.1f cycles", name, w.cycles_per_command);
  co_await until([&all] { return completed(all) == 64 * 64; });
  co_await env.drain();
}

TB_TEST(perf_rand_512) { co_await random_512(env, "random_512b_reads"); }

// The same reads under weighted round robin, with SQ q in class (q - 1) % 4.
// The host keeps every SQ at its depth until the window closes.
static Task<> weighted_random_512(Env& env, const char* name, unsigned sqs, unsigned depth, uint32_t arb) {
  co_await env.fw_init();
  co_await env.apb.write(F_ARB, arb);
  if (!co_await env.enable(64, 1)) co_return;
  for (unsigned q = 1; q <= sqs; q++) {
    co_await env.setup_msix(q);
    if (!co_await env.create_pair(q, 2 * depth, q, (q - 1) % 4)) co_return;
  }

  auto all = reads_per_sq(env, sqs, depth, 1000000, nullptr);
  RateWindow w = co_await rate_window(env, all);
  unsigned by_class[4]{};
  for (unsigned q = 1; q <= sqs; q++) by_class[(q - 1) % 4] += w.by_sq[q - 1];
  std::printf("FIGURE %s %.1f cycles per command over %u SQs of depth %u, ARB %08x, commands by class urgent=%u "
              "high=%u medium=%u low=%u (target 40)\n",
              name, w.cycles_per_command, sqs, depth, arb, by_class[0], by_class[1], by_class[2], by_class[3]);
  TB_CHECK(w.cycles_per_command <= 40.0, "%s: one command every %.1f cycles", name, w.cycles_per_command);

  for (auto& t : all) t->stop = true;
  co_await until([&all] {
    for (auto& t : all)
      if (t->inflight) return false;
    return true;
  });
  co_await env.drain();
}

// The 64 queues of perf_rand_512 at the reset value of ARB (bursts of 1,
// every weight 1). The 16 urgent SQs always hold rung entries here, so they
// take every fetch in the window.
TB_TEST(perf_wrr_rand_512) { co_await weighted_random_512(env, "wrr_random_512b_reads", 64, 16, 0); }

// Sixteen SQs 32 deep, bursts of 8 and weights 8, 4 and 2. Each command
// takes 18 host W beats (data, CQE and MSI-X), which sets the rate here.
TB_TEST(perf_wrr_rand_512_16sq) {
  co_await weighted_random_512(env, "wrr_16sq_random_512b_reads", 16, 32, 3 | 1 << 8 | 3 << 16 | 7 << 24);
}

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
