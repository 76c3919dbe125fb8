// Weighted round robin, urgent class and arbitration burst
#include "tests.h"

namespace tb {

enum Prio { URGENT, HIGH, MEDIUM, LOW };

// SQE reads as seen on the host AR channel
struct SqeRead {
  uint64_t cycle;
  unsigned sq, entries;
};

static std::shared_ptr<std::vector<SqeRead>> watch_sqe_reads(Env& env) {
  auto reads = std::make_shared<std::vector<SqeRead>>();
  env.on_sqe_read = [reads](unsigned q, unsigned n, uint64_t t) { reads->push_back({t, q, n}); };
  return reads;
}

static uint32_t arb_value(unsigned ab, unsigned lpw, unsigned mpw, unsigned hpw) {
  return ab | lpw << 8 | mpw << 16 | hpw << 24;
}

// Queue pairs 1 to n with the given classes, under CC.AMS = 1
static Task<bool> wrr_queues(Env& env, const std::vector<unsigned>& prio, unsigned size, uint32_t arb,
                             unsigned ams = 1) {
  co_await env.fw_init();
  co_await env.apb.write(F_ARB, arb);
  if (!co_await env.enable(32, ams)) co_return false;
  for (unsigned q = 1; q <= prio.size(); q++) {
    co_await env.setup_msix(q);
    if (!co_await env.create_pair(q, size, q, prio[q - 1])) co_return false;
    uint32_t cfg = co_await env.apb.read(f_sq(q, QF_CFG));
    TB_CHECK(((cfg >> 8) & 3) == prio[q - 1], "SQ %u CFG %08x, priority class %u expected", q, cfg, prio[q - 1]);
  }
  co_return true;
}

// Fills SQs with one-block reads while their doorbells are held
static void load(Env& env, unsigned first, unsigned last, unsigned per_sq, uint64_t& lba) {
  for (unsigned q = first; q <= last; q++) {
    env.sq[q].hold_doorbell = true;
    for (unsigned i = 0; i < per_sq; i++, lba += 8) env.submit(q, env.make_rw(false, 1, lba, 0));
  }
}

static void ring(Env& env, unsigned first, unsigned last) {
  for (unsigned q = first; q <= last; q++) {
    env.sq[q].hold_doorbell = false;
    env.ring_sq(q);
  }
}

static void check_burst(const std::vector<SqeRead>& reads, unsigned limit, const char* phase) {
  unsigned most = 0;
  for (auto& r : reads) most = std::max(most, r.entries);
  TB_CHECK(most <= limit, "%s: an SQE read of %u entries with a burst of %u", phase, most, limit);
}

TB_TEST(wrr_urgent_admin) {
  // SQs 1-8 urgent, 9-16 high, 17-24 medium, 25-32 low
  std::vector<unsigned> prio;
  for (unsigned q = 0; q < 32; q++) prio.push_back(q / 8);
  if (!co_await wrr_queues(env, prio, 64, arb_value(3, 0, 1, 3))) co_return;
  auto reads = watch_sqe_reads(env);
  uint64_t lba = 0;
  load(env, 1, 8, 24, lba);
  load(env, 9, 32, 16, lba);

  // Urgent doorbells first, the others once urgent fetches are under way
  ring(env, 1, 8);
  co_await until([reads = reads.get()] { return !reads->empty(); });
  ring(env, 9, 32);

  // An admin command while every class is backlogged
  env.sq[0].hold_doorbell = true;
  auto admin = env.new_cmd(0x0a);
  admin->dw[10] = 0x07;
  env.submit(0, admin);
  env.sq[0].hold_doorbell = false;
  co_await cycles(50);
  auto db = env.bar.post(0x1000, env.sq[0].tail);
  co_await until([db = db.get()] { return db->accepted != 0; });
  co_await env.wait_done(admin);
  co_await until([&env] { return !env.outstanding(); });

  uint64_t admin_read = 0, last_urgent = 0;
  for (auto& r : *reads) {
    if (r.sq == 0) admin_read = r.cycle;
    if (r.sq >= 1 && r.sq <= 8) last_urgent = r.cycle;
  }
  unsigned io_before_admin = 0, other_before_urgent = 0;
  for (auto& r : *reads) {
    if (r.sq != 0 && r.cycle > db->accepted && r.cycle < admin_read) io_before_admin++;
    if (r.sq > 8 && r.cycle < last_urgent) other_before_urgent++;
  }
  std::printf("FIGURE wrr admin_doorbell_to_sqe_read=%llu cycles, io_reads_before_it=%u, "
              "other_class_reads_before_last_urgent=%u\n",
              (unsigned long long)(admin_read - db->accepted), io_before_admin, other_before_urgent);
  TB_CHECK(io_before_admin <= 2, "%u I/O SQE reads went out between the admin doorbell and its fetch",
           io_before_admin);
  TB_CHECK(other_before_urgent <= 4, "%u high, medium or low SQE reads went out before the last urgent one",
           other_before_urgent);
  check_burst(*reads, 8, "AB 3");
  co_await env.drain();
}

TB_TEST(wrr_weights) {
  // SQs 1-8 high, 9-16 medium, 17-24 low; weights 8, 4 and 2 with bursts of 2
  std::vector<unsigned> prio;
  for (unsigned q = 0; q < 24; q++) prio.push_back(HIGH + q / 8);
  if (!co_await wrr_queues(env, prio, 128, arb_value(1, 1, 3, 7))) co_return;
  auto reads = watch_sqe_reads(env);
  uint64_t lba = 0;
  load(env, 1, 24, 64, lba);
  ring(env, 1, 24);

  // Shares over a window in which every class stays backlogged
  auto entries = [reads = reads.get()] {
    uint64_t n = 0;
    for (auto& r : *reads) n += r.entries;
    return n;
  };
  co_await until([&entries] { return entries() >= 200; });
  size_t from = reads->size();
  co_await until([&entries] { return entries() >= 760; });
  size_t to = reads->size();
  double share[3] = {0, 0, 0}, total = 0;
  for (size_t i = from; i < to; i++) {
    share[((*reads)[i].sq - 1) / 8] += (*reads)[i].entries;
    total += (*reads)[i].entries;
  }
  for (auto& x : share) x /= total;
  std::printf("FIGURE wrr shares high=%.3f medium=%.3f low=%.3f over %.0f entries (weights give 0.571 0.286 0.143)\n",
              share[0], share[1], share[2], total);
  const double want[3] = {8.0 / 14, 4.0 / 14, 2.0 / 14};
  for (int k = 0; k < 3; k++)
    TB_CHECK(share[k] > want[k] * 0.8 && share[k] < want[k] * 1.2, "class %d share %.3f, weights give %.3f", k + 1,
             share[k], want[k]);
  co_await until([&env] { return !env.outstanding(); });
  check_burst(*reads, 2, "AB 1");
  co_await env.drain();
}

TB_TEST(arb_burst) {
  std::vector<unsigned> prio(4, 0);
  if (!co_await wrr_queues(env, prio, 64, arb_value(0, 0, 0, 0), 0)) co_return;
  uint64_t lba = 0;
  for (unsigned ab : {0u, 2u, 7u}) {
    co_await env.apb.write(F_ARB, arb_value(ab, 0, 0, 0));
    auto reads = watch_sqe_reads(env);
    load(env, 1, 4, 40, lba);
    ring(env, 1, 4);
    co_await until([&env] { return !env.outstanding(); });
    unsigned limit = std::min(8u, 1u << ab), full = 0;
    for (auto& r : *reads) full += r.entries == limit;
    char phase[16];
    std::snprintf(phase, sizeof phase, "AB %u", ab);
    check_burst(*reads, limit, phase);
    TB_CHECK(full > 0, "%s: no SQE read of the full burst of %u from backlogged SQs", phase, limit);
    env.on_sqe_read = nullptr;
  }
  co_await env.drain();
}

}  // namespace tb
