// Read routing, blocked SQ release and CQ drain order
#include "tests.h"

namespace tb {

// Decode and dispatch of a Flush after its SQE arrives
constexpr uint64_t DISPATCH_MARGIN = 64;

// A Flush rung during the hold and what became of its SQE read
struct Probe {
  unsigned sq = 0;
  CmdP flush;
  uint64_t issued = 0, due = 0, returned = 0, dispatched = 0;
  size_t reads_at_doorbell = 0;
};

static void check_probe(Env& env, const Probe& p, bool data_done) {
  HostSq& sq = env.sq[p.sq];
  uint64_t db = sq.db_cycle;
  if (!p.dispatched) {
    fail("Flush on SQ %u not dispatched %llu cycles after its doorbell with buffer writes held and %zu data reads "
         "out: SQE read %s, %s",
         p.sq, (unsigned long long)(env.now - db), p.reads_at_doorbell, p.issued ? "issued" : "not issued",
         p.returned ? "returned" : "not returned");
    return;
  }
  // With RREADY held high the host alone decides when the SQE read returns.
  // While data beats still compete for R that is later than the read's
  // latency, so the first probe is bounded from the return instead.
  uint64_t host_time = data_done ? p.due - p.issued : p.returned - p.issued;
  uint64_t bound = 20 + host_time + DISPATCH_MARGIN;
  std::printf("FIGURE read_isolation SQ %u doorbell to descriptor %llu cycles, bound %llu (host %s %llu), %zu host "
              "reads out at the doorbell\n",
              p.sq, (unsigned long long)(p.dispatched - db), (unsigned long long)bound,
              data_done ? "read latency" : "read return", (unsigned long long)host_time, p.reads_at_doorbell);
  TB_CHECK(!sq.db_latency.empty() && sq.db_latency.back() <= 20, "SQ %u doorbell to SQE read took %llu cycles", p.sq,
           (unsigned long long)(sq.db_latency.empty() ? 0 : sq.db_latency.back()));
  TB_CHECK(p.dispatched - db <= bound, "Flush on SQ %u dispatched %llu cycles after its doorbell, bound %llu", p.sq,
           (unsigned long long)(p.dispatched - db), (unsigned long long)bound);
}

// Flushes on SQs 2 and 3 while host data beats wait for a held buffer write
// channel, the first while data beats still arrive and the second once the
// host has sent them all. tn_cmd dispatches in order, so the writes are kept
// to 8 KiB at depth 4: no PRP list read, and 64 reads of 512 bytes, which
// tn_dma plans in full. A Flush then never waits behind a write chunk.
TB_TEST(review_read_isolation) {
  if (!co_await bringup(env, 3, 64)) co_return;
  Traffic t;
  t.queues = {1};
  t.depth = 4;
  t.count = 32;
  t.write_share = 1.0;
  t.min_blocks = t.max_blocks = 16;
  auto tr = start_traffic(env, t);

  // SQE read of each probe
  auto probes = std::make_shared<std::array<Probe, 2>>();
  (*probes)[0].sq = 2;
  (*probes)[1].sq = 3;
  auto prev_ar = env.host.on_ar;
  auto prev_rdone = env.host.on_rdone;
  env.host.on_ar = [&env, prev_ar, probes](const HostRead& r) {
    prev_ar(r);
    for (auto& p : *probes)
      if (env.sq_of_addr(r.addr) == (int)p.sq && !p.issued) {
        p.issued = r.issued;
        p.due = r.due;
      }
  };
  env.host.on_rdone = [&env, prev_rdone, probes](const HostRead& r) {
    prev_rdone(r);
    for (auto& p : *probes)
      if (env.sq_of_addr(r.addr) == (int)p.sq && !p.returned) p.returned = env.now;
  };

  uint64_t t0 = env.now;
  co_await until([&env, t0] { return env.host.reads_outstanding() >= 40 || env.now - t0 > 100000; });
  size_t reads_at_hold = env.host.reads_outstanding();
  TB_CHECK(reads_at_hold >= 40, "8 KiB writes keep only %zu host reads outstanding", reads_at_hold);
  tr->stop = true;

  // Buffer AW and W held. The ready for the next edge is already driven, so
  // the write count is taken one cycle later.
  env.buf.hold_write = true;
  uint64_t hold_start = env.now, hold_end = hold_start + 5000;
  co_await cycles(1);
  uint64_t buf_writes = env.buf.writes;
  auto rready_low = std::make_shared<uint64_t>(0);
  env.each_cycle = [&env, rready_low, probes] {
    *rready_low += !env.top->m_host_rready_o;
    for (auto& p : *probes)
      if (p.flush && p.flush->descs && !p.dispatched) p.dispatched = env.now;
  };

  // First probe among the data beats, the second after them
  co_await cycles(99);
  (*probes)[0].reads_at_doorbell = env.host.reads_outstanding();
  (*probes)[0].flush = env.submit(2, env.make_flush(1));
  co_await until([&env, hold_start] { return env.host.reads_outstanding() == 0 || env.now >= hold_start + 2000; });
  (*probes)[1].reads_at_doorbell = env.host.reads_outstanding();
  (*probes)[1].flush = env.submit(3, env.make_flush(2));
  co_await until([&env, hold_end, p = probes.get()] {
    return ((*p)[0].dispatched && (*p)[1].dispatched) || env.now >= hold_end;
  });

  TB_CHECK((*probes)[0].reads_at_doorbell > 0, "no data read left at the host for the first probe");
  check_probe(env, (*probes)[0], false);
  check_probe(env, (*probes)[1], (*probes)[1].reads_at_doorbell == 0);
  co_await until([&env, hold_end] { return env.now >= hold_end; });
  TB_CHECK(env.buf.writes == buf_writes, "buffer write accepted while AWREADY was held low");
  TB_CHECK(*rready_low == 0, "host RREADY low in %llu cycles of the buffer write hold",
           (unsigned long long)*rready_low);

  // Release and finish
  env.buf.hold_write = false;
  env.each_cycle = nullptr;
  env.host.on_ar = prev_ar;
  env.host.on_rdone = prev_rdone;
  for (auto& p : *probes) co_await env.wait_done(p.flush);
  for (auto& c : tr->cmds) co_await env.wait_done(c);
  co_await env.drain();
}

static Task<> create_sqs(Env& env, unsigned first, unsigned last, unsigned size, unsigned cqid,
                         std::shared_ptr<unsigned> done) {
  for (unsigned q = first; q <= last; q++) {
    if (!co_await env.create_sq(q, size, cqid)) fail("creating SQ %u on CQ %u failed", q, cqid);
    (*done)++;
  }
}

// SQs 1 to 100 wait on a full CQ 1 that the host does not reap, while CQ 2
// with SQ 101 fills and drains again and again. Every drain of CQ 2 must not
// bring the 100 SQs back into arbitration ahead of SQ 101.
TB_TEST(review_cq_release_own) {
  const unsigned blocked = 100, other = 101, rounds = 12;
  co_await env.fw_init();
  if (!co_await env.enable(64)) co_return;
  co_await env.setup_msix(1);
  co_await env.setup_msix(2);
  if (!co_await env.create_cq(1, 16, 1)) co_return;
  if (!co_await env.create_cq(2, 4, 2)) co_return;
  auto created = std::make_shared<unsigned>(0);
  for (unsigned k = 0; k < blocked / 10; k++) sched().spawn(create_sqs(env, 1 + 10 * k, 10 + 10 * k, 8, 1, created));
  co_await until([c = created.get(), blocked] { return *c == blocked; });
  if (!co_await env.create_sq(other, 16, 2)) co_return;

  // Fill CQ 1 and leave one command on every one of its SQs
  env.cq[1].reap = false;
  std::vector<CmdP> stuck;
  for (unsigned q = 1; q <= blocked; q++) stuck.push_back(env.submit(q, env.make_rw(false, 1, 8 * q, 0)));
  co_await until([&env] { return env.cq[1].posted == 15; });
  co_await cycles(3000);
  uint64_t fetched_a = 0;
  for (unsigned q = 1; q <= blocked; q++) fetched_a += env.sq[q].fetched;
  auto reads_a = std::make_shared<uint64_t>(0);
  env.on_sqe_read = [blocked, reads_a](unsigned q, unsigned, uint64_t) {
    if (q >= 1 && q <= blocked) (*reads_a)++;
  };

  // CQ 2 full with two parked, reaped, then a doorbell on SQ 101
  uint64_t lba = 1ull << 20;
  size_t probes_from = env.sq[other].db_latency.size();
  std::vector<uint64_t> probe_latency;
  for (unsigned r = 0; r < rounds; r++) {
    env.cq[2].reap = false;
    uint64_t posted = env.cq[2].posted;
    std::vector<CmdP> fill;
    for (int i = 0; i < 5; i++, lba += 8) fill.push_back(env.submit(other, env.make_rw(false, 1, lba, 0)));
    co_await until([&env, posted] { return env.cq[2].posted == posted + 3; });
    co_await cycles(1500);
    TB_CHECK(env.cq[2].posted == posted + 3, "CQ 2 of 4 entries holds %llu entries in round %u",
             (unsigned long long)(env.cq[2].posted - posted), r);
    env.cq[2].reap = true;
    for (auto& c : fill) co_await env.wait_done(c);

    co_await cycles(urand(0, 40));
    size_t before = env.sq[other].db_latency.size();
    auto c = env.submit(other, env.make_rw(false, 1, lba, 0));
    lba += 8;
    co_await env.wait_done(c);
    if (env.sq[other].db_latency.size() > before) probe_latency.push_back(env.sq[other].db_latency[before]);
  }

  auto& lat = env.sq[other].db_latency;
  std::vector<uint64_t> all(lat.begin() + probes_from, lat.end());
  std::printf("FIGURE cq_release_own SQ %u doorbell to SQE read: after a drain max=%llu, all max=%llu mean=%.1f "
              "over %zu doorbells (target 20), SQE reads of CQ 1's SQs %llu\n",
              other, (unsigned long long)Env::max_of(probe_latency), (unsigned long long)Env::max_of(all),
              Env::mean(all), all.size(), (unsigned long long)*reads_a);
  TB_CHECK(probe_latency.size() == rounds, "%zu of %u doorbells after a drain reached an SQE read",
           probe_latency.size(), rounds);
  TB_CHECK(Env::max_of(all) <= 20, "SQ %u doorbell to SQE read took %llu cycles with CQ 1's SQs blocked", other,
           (unsigned long long)Env::max_of(all));
  TB_CHECK(*reads_a == 0, "%llu SQE reads of SQs on the full CQ 1", (unsigned long long)*reads_a);
  TB_CHECK(env.cq[1].posted == 15, "CQ 1 of 16 entries holds %llu", (unsigned long long)env.cq[1].posted);
  uint64_t fetched_now = 0;
  for (unsigned q = 1; q <= blocked; q++) fetched_now += env.sq[q].fetched;
  TB_CHECK(fetched_now == fetched_a, "SQs on the full CQ 1 fetched %llu entries more",
           (unsigned long long)(fetched_now - fetched_a));

  env.on_sqe_read = nullptr;
  env.cq[1].reap = true;
  for (auto& c : stuck) co_await env.wait_done(c);
  co_await env.drain();
}

// CQs 1 and 2 full with completions parked behind each, reaped in the same
// cycle. The drains must take turns.
TB_TEST(review_drain_round_robin) {
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;
  for (unsigned q = 1; q <= 2; q++) {
    co_await env.setup_msix(q);
    if (!co_await env.create_cq(q, 16, q)) co_return;
    if (!co_await env.create_sq(q, 32, q)) co_return;
    env.cq[q].reap = false;
  }
  std::vector<CmdP> cmds;
  for (unsigned i = 0; i < 24; i++)
    for (unsigned q = 1; q <= 2; q++) cmds.push_back(env.submit(q, env.make_rw(false, 1, 16 * (2 * i + q), 0)));
  co_await until([&env] { return env.cq[1].posted == 15 && env.cq[2].posted == 15 && env.be.idle(); });
  co_await cycles(1000);

  unsigned parked[3] = {0, 0, 0};
  for (unsigned q = 1; q <= 2; q++) {
    parked[q] = env.sq[q].fetched - env.cq[q].posted;
    TB_CHECK(parked[q] >= 4, "only %u completions parked on CQ %u", parked[q], q);
  }

  // Both head doorbells go out back to back from the reaper
  auto order = std::make_shared<std::vector<unsigned>>();
  env.on_cqe_seen = [order](unsigned q, const Cmd&, uint64_t) { order->push_back(q); };
  env.cq[1].reap = env.cq[2].reap = true;
  co_await until([&env, &parked] {
    return env.cq[1].posted >= 15 + parked[1] && env.cq[2].posted >= 15 + parked[2];
  });
  env.on_cqe_seen = nullptr;

  // Longest run of one CQ while the other still has parked entries
  unsigned left[3] = {0, parked[1], parked[2]};
  unsigned run = 0, longest = 0, last = 0;
  std::string seq;
  for (unsigned q : *order) {
    seq += std::to_string(q);
    unsigned other = 3 - q;
    run = (q == last) ? run + 1 : 1;
    last = q;
    if (left[other] > 0) longest = std::max(longest, run);
    if (left[q] > 0) left[q]--;
  }
  std::printf("FIGURE drain_round_robin parked %u and %u, CQE order %s, longest run %u\n", parked[1], parked[2],
              seq.c_str(), longest);
  TB_CHECK(longest <= 3, "one CQ wrote %u CQEs in a row while the other had parked entries (order %s)", longest,
           seq.c_str());
  for (auto& c : cmds) co_await env.wait_done(c);
  co_await env.drain();
}

// Mixed reads and writes against a back end that takes no descriptor while
// one of its responses waits. A read response needs a dgo, and a write chunk's
// data event needs the descriptor port, so every command must still complete.
TB_TEST(review_desc_waits_rsp) {
  if (!co_await bringup(env, 2, 64)) co_return;
  env.be.desc_waits_rsp = true;
  env.be.lat_min = 5;
  env.be.lat_max = 40;
  Traffic t;
  t.queues = {1, 2};
  t.depth = 32;
  t.count = 400;
  t.min_blocks = 8;
  t.max_blocks = 64;
  t.random_offset = true;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

}  // namespace tb
