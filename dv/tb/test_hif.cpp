// Host read isolation under 128 KiB writes with the buffer write channel held
#include "tests.h"

namespace tb {

// The host model picks each R beat at random among the reads that are due,
// and up to 64 data reads can be due together, so the two beats of an SQE
// read may each wait that long for the bus.
constexpr uint64_t R_SHARE_MARGIN = 2 * 64 + 16;
constexpr uint64_t DISPATCH_MARGIN = 64;

struct Probe {
  uint64_t issued = 0, due = 0, returned = 0;
};

// SQ 1 streams 128 KiB writes until 60 host data reads are out, then the
// buffer write channel is held for 5,000 cycles, so tn_dma stops taking data
// beats. 300 cycles into the hold a Flush is rung on SQ 2. Its SQE read must
// come back within its own host latency and the R share, while data beats
// still wait. With dispatch set, the Flush must also reach the back end
// within 20 cycles plus that latency plus the dispatch margin.
static Task<> sqe_under_write_hold(Env& env, bool dispatch) {
  if (!co_await bringup(env, 2, 64)) co_return;
  Traffic t;
  t.queues = {1};
  t.depth = 8;
  t.count = 24;
  t.write_share = 1.0;
  t.min_blocks = t.max_blocks = 256;
  auto tr = start_traffic(env, t);

  auto probe = std::make_shared<Probe>();
  auto prev_ar = env.host.on_ar;
  auto prev_rdone = env.host.on_rdone;
  env.host.on_ar = [&env, prev_ar, probe](const HostRead& r) {
    prev_ar(r);
    if (env.sq_of_addr(r.addr) == 2 && !probe->issued) {
      probe->issued = r.issued;
      probe->due = r.due;
    }
  };
  env.host.on_rdone = [&env, prev_rdone, probe](const HostRead& r) {
    prev_rdone(r);
    if (env.sq_of_addr(r.addr) == 2 && !probe->returned) probe->returned = env.now;
  };

  uint64_t t0 = env.now;
  co_await until([&env, t0] { return env.host.reads_outstanding() >= 60 || env.now - t0 > 100000; });
  TB_CHECK(env.host.reads_outstanding() >= 60, "128 KiB writes keep only %zu host reads outstanding",
           env.host.reads_outstanding());
  tr->stop = true;

  env.buf.hold_write = true;
  uint64_t hold_end = env.now + 5000;
  co_await cycles(300);
  size_t reads_at_probe = env.host.reads_outstanding();
  auto flush = env.submit(2, env.make_flush(1));
  co_await until([&env, f = flush.get(), p = probe.get(), dispatch, hold_end] {
    return (dispatch ? f->descs > 0 : p->returned != 0) || env.now >= hold_end;
  });
  uint64_t seen = env.now;
  HostSq& sq = env.sq[2];
  TB_CHECK(!sq.db_latency.empty() && sq.db_latency.back() <= 20, "doorbell to SQE read took %llu cycles",
           (unsigned long long)(sq.db_latency.empty() ? 0 : sq.db_latency.back()));

  if (!probe->returned) {
    fail("SQE read of SQ 2 %s and not returned %llu cycles after its doorbell, with %zu host reads out",
         probe->issued ? "issued" : "not issued", (unsigned long long)(seen - sq.db_cycle), reads_at_probe);
  } else {
    uint64_t host_latency = probe->due - probe->issued;
    uint64_t r_wait = probe->returned - probe->due;
    std::printf("FIGURE sqe_under_write_hold SQE read returned %llu cycles after it was due (bound %llu), host "
                "latency %llu, %zu host reads out at the doorbell\n",
                (unsigned long long)r_wait, (unsigned long long)R_SHARE_MARGIN, (unsigned long long)host_latency,
                reads_at_probe);
    TB_CHECK(r_wait <= R_SHARE_MARGIN, "SQE read of SQ 2 returned %llu cycles after it was due",
             (unsigned long long)r_wait);
    if (dispatch) {
      uint64_t bound = 20 + host_latency + R_SHARE_MARGIN + DISPATCH_MARGIN;
      bool dispatched = flush->descs > 0;
      std::printf("FIGURE dispatch_under_write_hold doorbell to descriptor %s%llu cycles, bound %llu, "
                  "%llu after the SQE read returned\n",
                  dispatched ? "" : "more than ", (unsigned long long)(seen - sq.db_cycle),
                  (unsigned long long)bound, (unsigned long long)(seen - probe->returned));
      TB_CHECK(dispatched && seen - sq.db_cycle <= bound,
               "Flush on SQ 2 not dispatched within %llu cycles of its doorbell while buffer writes were held",
               (unsigned long long)bound);
    }
  }

  // Release and finish
  co_await until([&env, hold_end] { return env.now >= hold_end; });
  env.buf.hold_write = false;
  env.host.on_ar = prev_ar;
  env.host.on_rdone = prev_rdone;
  co_await env.wait_done(flush);
  for (auto& c : tr->cmds) co_await env.wait_done(c);
  co_await env.drain();
}

TB_TEST(sqe_under_write_hold) { co_await sqe_under_write_hold(env, false); }

TB_TEST(dispatch_under_write_hold) { co_await sqe_under_write_hold(env, true); }

}  // namespace tb
