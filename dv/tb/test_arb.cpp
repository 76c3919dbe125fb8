// Weighted round robin, urgent class and arbitration burst
#include "arb.h"

namespace tb {

// SQE reads that can be in flight
constexpr unsigned FETCHES = 16;

// Rung entries wait behind a held ARREADY, which is released 20 cycles after
// the last doorbell's B response
static Task<> ring_behind_ar(Env& env, std::vector<unsigned> sqs) {
  env.host.hold_ar = true;
  uint64_t rung = co_await ring_in_order(env, sqs);
  co_await until([&env, rung] { return env.now >= rung + 20; });
  env.host.hold_ar = false;
}

// SQE reads of the SQs that later() names taken on AR while SQ earlier still
// had some of its rung entries unread
static unsigned reads_passing(const std::vector<SqeRead>& reads, unsigned earlier, unsigned rung,
                              const std::function<bool(unsigned)>& later) {
  unsigned read = 0, passing = 0;
  for (auto& r : reads) {
    if (r.sq == earlier)
      read += r.entries;
    else if (later(r.sq) && read < rung)
      passing++;
  }
  return passing;
}

// Order of the first reads as runs, for example "1x8 2x7 1x8"
static std::string read_runs(const std::vector<SqeRead>& reads, unsigned most) {
  std::string text;
  unsigned runs = 0;
  for (size_t i = 0; i < reads.size() && runs < most;) {
    size_t j = i;
    while (j < reads.size() && reads[j].sq == reads[i].sq) j++;
    text += (text.empty() ? "" : " ") + std::to_string(reads[i].sq) + "x" + std::to_string(j - i);
    runs++;
    i = j;
  }
  return text;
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

// Urgent SQ 1 and high SQ 2 on one CQ
TB_TEST(wrr_urgent_first) {
  if (!co_await wrr_queues(env, {URGENT, HIGH}, 256, arb_value(7, 0, 0, 6), 1, 2048)) co_return;
  env.be.lat_min = 1;
  env.be.lat_max = 40;
  auto reads = watch_sqe_reads(env);
  load_flushes(env, 1, 200);
  load_flushes(env, 2, 200);
  co_await ring_behind_ar(env, {1, 2});
  co_await until([&env] { return !env.outstanding(); });

  // Doorbells take effect in BAR0 order, so every grant of SQ 2 comes after
  // the entries of SQ 1 and no read of SQ 2 is excused
  unsigned passing = reads_passing(*reads, 1, 200, [](unsigned q) { return q == 2; });
  std::printf("FIGURE wrr_urgent_first high_reads_before_last_urgent=%u, order %s\n", passing,
              read_runs(*reads, 8).c_str());
  TB_CHECK(passing == 0, "%u SQE reads of high SQ 2 while urgent SQ 1 had rung entries unread", passing);
  check_burst(*reads, 8, "AB 7");
  co_await env.drain();
}

// The admin SQ ahead of both I/O classes, and urgent ahead of high, with
// grants of 2 so each SQ takes several turns
TB_TEST(wrr_admin_first) {
  if (!co_await wrr_queues(env, {URGENT, HIGH}, 64, arb_value(1, 0, 0, 0), 1, 256)) co_return;
  env.be.lat_min = 1;
  env.be.lat_max = 40;
  auto reads = watch_sqe_reads(env);
  const unsigned admin_count = 12, io_count = 32;
  env.sq[0].hold_doorbell = true;
  for (unsigned i = 0; i < admin_count; i++) {
    auto c = env.new_cmd(0x0a);
    c->dw[10] = 0x07;
    env.submit(0, c);
  }
  load_flushes(env, 1, io_count);
  load_flushes(env, 2, io_count);
  co_await ring_behind_ar(env, {0, 1, 2});
  co_await until([&env] { return !env.outstanding(); });

  unsigned io_passing = reads_passing(*reads, 0, admin_count, [](unsigned q) { return q != 0; });
  unsigned high_passing = reads_passing(*reads, 1, io_count, [](unsigned q) { return q == 2; });
  std::printf("FIGURE wrr_admin_first io_reads_before_last_admin=%u, high_reads_before_last_urgent=%u, order %s\n",
              io_passing, high_passing, read_runs(*reads, 12).c_str());
  TB_CHECK(io_passing == 0, "%u I/O SQE reads while the admin SQ had rung entries unread", io_passing);
  TB_CHECK(high_passing == 0, "%u SQE reads of high SQ 2 while urgent SQ 1 had rung entries unread", high_passing);
  check_burst(*reads, 2, "AB 1");
  co_await env.drain();
}

// One load of 1,000 Flushes per SQ, rung behind a held ARREADY. Shares are
// counted from the first entry read after IO_TAGS entries until an SQ runs
// dry, when every SQ still has entries rung. Returns the most commands in
// flight seen in that window.
static Task<size_t> weighted_shares(Env& env, const char* phase) {
  const unsigned per_sq = 1000;
  auto entries = std::make_shared<std::vector<unsigned>>();
  auto most = std::make_shared<size_t>(0);
  env.on_sqe_read = [&env, entries, most](unsigned q, unsigned n, uint64_t) {
    if (entries->size() >= IO_TAGS) {
      size_t in_flight = 0;
      for (unsigned s = 1; s <= 3; s++) in_flight += env.sq[s].fetched - env.sq[s].completed;
      *most = std::max(*most, in_flight);
    }
    entries->insert(entries->end(), n, q);
  };
  for (unsigned q = 1; q <= 3; q++) load_flushes(env, q, per_sq);
  co_await ring_behind_ar(env, {1, 2, 3});
  co_await until([&env] { return !env.outstanding(); });
  env.on_sqe_read = nullptr;

  unsigned read[4]{}, share[3]{};
  size_t end = IO_TAGS;
  for (size_t i = 0; i < entries->size(); i++) {
    unsigned q = (*entries)[i];
    if (i >= IO_TAGS) share[q - 1]++;
    if (++read[q] == per_sq) {
      end = i + 1;
      break;
    }
  }
  double total = end > IO_TAGS ? end - IO_TAGS : 0;
  const double want[3] = {0.50, 0.25, 0.25};
  std::printf("FIGURE wrr_class_shares %s: shares high=%.3f medium=%.3f low=%.3f over %.0f entries, up to %zu "
              "commands in flight (weights give 0.500 0.250 0.250)\n",
              phase, share[0] / total, share[1] / total, share[2] / total, total, *most);
  TB_CHECK(total >= 500, "%s: test bug, a window of only %.0f entries", phase, total);

  // A round is 8 entries, so over about 1,000 entries the shares can only
  // be off by the partial rounds at the two ends of the window
  for (int k = 0; k < 3; k++)
    TB_CHECK(std::abs(share[k] / total - want[k]) <= 0.02, "%s: class %d share %.3f, weights give %.3f", phase, k + 1,
             share[k] / total, want[k]);
  co_return *most;
}

// Weights 4, 2 and 2 with bursts of 1
TB_TEST(wrr_class_shares) {
  if (!co_await wrr_queues(env, {HIGH, MEDIUM, LOW}, 1024, arb_value(0, 1, 1, 3), 1, 4096)) co_return;
  const unsigned usual_min = env.host.lat_min, usual_max = env.host.lat_max;

  // Flushes held 1,500 to 3,000 cycles by the back end
  env.be.lat_min = 1500;
  env.be.lat_max = 3000;
  co_await weighted_shares(env, "host paced");

  // With host reads answered in 5 to 10 cycles and Flushes held for over
  // 20,000 cycles, the I/O tags fill before the first Flush is answered and
  // each fetch in the window waits for a freed tag. We check that they
  // filled, allowing for entries read and not yet arrived, or the phase
  // would not test that case.
  env.host.lat_min = 5;
  env.host.lat_max = 10;
  env.be.lat_min = 20000;
  env.be.lat_max = 24000;
  size_t most = co_await weighted_shares(env, "tags full");
  TB_CHECK(most + FETCHES >= IO_TAGS, "test bug: at most %zu of %u tags in use", most, IO_TAGS);
  env.host.lat_min = usual_min;
  env.host.lat_max = usual_max;
  co_await env.drain();
}

// The host keeps fewer I/O commands out than there are I/O tags, and fewer
// admin commands than admin tags, so a fetch never waits for a free tag
constexpr unsigned IO_OUT_LIMIT = 900;
constexpr unsigned ADMIN_OUT_LIMIT = 4;

// Room kept for urgent commands while the weighted classes are backlogged
constexpr unsigned URGENT_ROOM = 128;

struct RandomClasses {
  unsigned sqs = 0, cqs = 0;
  std::vector<unsigned> prio, cq, sq_size;  // by SQ
  std::vector<unsigned> cq_size;            // by CQ
  unsigned ab = 0, weight[4]{};             // weight[k] is the register field plus one
  unsigned burst() const { return std::min(8u, 1u << ab); }
  uint32_t arb() const { return arb_value(ab, weight[LOW] - 1, weight[MEDIUM] - 1, weight[HIGH] - 1); }
};

static RandomClasses draw_classes() {
  RandomClasses s;
  std::vector<unsigned> prio;
  const unsigned count[4] = {(unsigned)urand(1, 3), (unsigned)urand(2, 4), (unsigned)urand(2, 4), (unsigned)urand(2, 4)};
  for (unsigned k = URGENT; k <= LOW; k++) prio.insert(prio.end(), count[k], k);
  std::shuffle(prio.begin(), prio.end(), rng());
  s.sqs = prio.size();
  s.cqs = urand((s.sqs + 2) / 3, s.sqs);
  s.prio.assign(1, URGENT);
  s.prio.insert(s.prio.end(), prio.begin(), prio.end());
  s.cq.assign(s.sqs + 1, 0);
  s.sq_size.assign(s.sqs + 1, 0);
  s.cq_size.assign(s.cqs + 1, 16);
  for (unsigned q = 1; q <= s.sqs; q++) {
    s.cq[q] = q <= s.cqs ? q : urand(1, s.cqs);
    s.sq_size[q] = urand(64, 256);
    s.cq_size[s.cq[q]] += s.sq_size[q];
  }
  s.ab = urand(0, 7);
  for (unsigned k = HIGH; k <= LOW; k++) s.weight[k] = urand(1, 16);
  return s;
}

static unsigned rank_of(const RandomClasses& s, unsigned q) { return q == 0 ? 0 : s.prio[q] == URGENT ? 1 : 2; }

enum class FeedMode { BACKLOG, RANDOM };

// Keeps the active SQs topped up with Flushes and small Reads, the SQs with
// the fewest unread entries first, and switches SQs on and off
struct Feeder {
  FeedMode mode = FeedMode::RANDOM;
  bool stop = false;
  uint64_t lba = 0;
  std::vector<bool> active;
  std::vector<uint64_t> toggle_at;
  std::vector<RegOpP> doorbell;
};

static CmdP feed_command(Env& env, unsigned q, uint64_t& lba) {
  if (q == 0) {
    auto c = env.new_cmd(0x0a);
    c->dw[10] = 0x07;
    return c;
  }
  if (chance(0.5)) return env.make_flush(1);
  lba = (lba + 8) % (1u << 20);
  return env.make_rw(false, 1, lba, urand(0, 7));
}

// While the weighted classes are backlogged, the urgent and admin SQs get
// one doorbell a spell, so they do not take every fetch when the burst is small
static uint64_t feed_spell(FeedMode mode, unsigned q, bool active) {
  if (mode == FeedMode::RANDOM) return urand(500, 6000);
  if (active) return 1;
  return q == 0 ? urand(4000, 15000) : urand(3000, 12000);
}

static Task<> feed(Env& env, const RandomClasses& s, std::shared_ptr<Feeder> f, std::shared_ptr<DoorbellLog> log,
                   std::shared_ptr<std::vector<uint64_t>> read) {
  f->active.assign(s.sqs + 1, true);
  f->toggle_at.assign(s.sqs + 1, 0);
  f->doorbell.assign(s.sqs + 1, nullptr);
  for (unsigned q = 0; q <= s.sqs; q++) env.sq[q].hold_doorbell = true;
  while (!f->stop) {
    // On and off spells
    for (unsigned q = 0; q <= s.sqs; q++) {
      bool always = f->mode == FeedMode::BACKLOG && rank_of(s, q) == 2;
      if (always) {
        f->active[q] = true;
      } else if (env.now >= f->toggle_at[q]) {
        f->active[q] = !f->active[q];
        f->toggle_at[q] = env.now + feed_spell(f->mode, q, f->active[q]);
      }
    }

    // Fewest unread entries first
    std::vector<unsigned> order;
    for (unsigned q = 0; q <= s.sqs; q++)
      if (f->active[q] && (!f->doorbell[q] || f->doorbell[q]->done)) order.push_back(q);
    auto unread = [&](unsigned q) { return std::max(log->total[q], (*read)[q]) - (*read)[q]; };
    std::sort(order.begin(), order.end(), [&](unsigned a, unsigned b) { return unread(a) < unread(b); });

    unsigned out = io_out(env, s.sqs);
    for (unsigned q : order) {
      HostSq& sq = env.sq[q];
      unsigned limit = q ? sq.size - 1 : ADMIN_OUT_LIMIT, placed = 0, batch = urand(1, 16);
      unsigned io_limit = f->mode == FeedMode::BACKLOG && rank_of(s, q) == 2 ? IO_OUT_LIMIT - URGENT_ROOM : IO_OUT_LIMIT;
      while (placed < batch && sq.out.size() < limit && !env.sq_full(q) && (q == 0 || out < io_limit) &&
             cq_claimed(env, *log, sq.cqid, s.sqs) + 1 < env.cq[sq.cqid].size) {
        env.submit(q, feed_command(env, q, f->lba));
        placed++;
        out += q != 0;
      }
      if (placed) f->doorbell[q] = env.bar.post(0x1000 + 8 * q, sq.tail);
    }
    co_await cycles(urand(1, 8));
  }
  for (unsigned q = 0; q <= s.sqs; q++) env.sq[q].hold_doorbell = false;
}

static Task<bool> create_classes(Env& env, const RandomClasses& s) {
  const unsigned lat_min = env.host.lat_min, lat_max = env.host.lat_max;
  env.host.lat_min = 20;
  env.host.lat_max = 80;
  for (unsigned c = 1; c <= s.cqs; c++) {
    co_await env.setup_msix(c);
    if (!co_await env.create_cq(c, s.cq_size[c], c)) {
      fail("creating CQ %u of %u entries failed", c, s.cq_size[c]);
      co_return false;
    }
  }
  for (unsigned q = 1; q <= s.sqs; q++) {
    if (!co_await env.create_sq(q, s.sq_size[q], s.cq[q], s.prio[q])) {
      fail("creating SQ %u on CQ %u failed", q, s.cq[q]);
      co_return false;
    }
  }
  env.host.lat_min = lat_min;
  env.host.lat_max = lat_max;
  co_return true;
}

// One run of traffic with every read and doorbell logged
struct ArbRun {
  std::shared_ptr<std::vector<SqeRead>> reads = std::make_shared<std::vector<SqeRead>>();
  std::shared_ptr<std::vector<uint64_t>> read;
  std::shared_ptr<DoorbellLog> log;
  std::shared_ptr<Feeder> feeder = std::make_shared<Feeder>();
  std::function<void(const RegOp&)> previous_b;
  unsigned room_faults = 0;
};

static void start_run(Env& env, const RandomClasses& s, ArbRun& run) {
  run.previous_b = env.bar.on_write_b;
  run.log = log_doorbells(env, s.sqs + 1);
  run.read = std::make_shared<std::vector<uint64_t>>(s.sqs + 1);
  env.on_sqe_read = [&env, &s, &run](unsigned q, unsigned n, uint64_t t) {
    run.reads->push_back({t, q, n});
    (*run.read)[q] += n;

    // The sizing that rules out the tag and CQ exceptions must hold
    bool tags = io_out(env, s.sqs) <= IO_OUT_LIMIT && env.sq[0].out.size() <= ADMIN_OUT_LIMIT;
    TB_CHECK(tags, "test bug: %u I/O and %zu admin commands out", io_out(env, s.sqs), env.sq[0].out.size());
    for (unsigned c = 0; c <= s.cqs; c++) {
      unsigned claimed = cq_claimed(env, *run.log, c, s.sqs);
      if (claimed + 1 > env.cq[c].size && !run.room_faults++)
        fail("test bug: CQ %u of %u entries has %u claimed", c, env.cq[c].size, claimed);
    }
  };
  sched().spawn(feed(env, s, run.feeder, run.log, run.read));
}

static Task<> stop_run(Env& env, ArbRun& run) {
  run.feeder->stop = true;
  co_await env.drain();
  env.on_sqe_read = nullptr;
  env.bar.on_write_b = run.previous_b;
}

// Reads of a lower class while a higher SQ held entries rung. Admin ranks
// above urgent, and urgent above the three weighted classes. A grant stays
// raised with its payload until tn_sqf takes it, so while the fetch entries
// are all in use a grant of a lower class chosen before the doorbell took
// effect can be taken much later. We excuse one such read per spell in
// which the higher SQ holds entries, counted from the doorbell that found
// it empty, besides the reads within DOORBELL_EFFECT of a doorbell.
static void strict_priority(const std::vector<SqeRead>& reads, const DoorbellLog& log, const RandomClasses& s) {
  std::vector<std::vector<std::pair<uint64_t, uint64_t>>> read_log(s.sqs + 1);
  for (auto& r : reads)
    read_log[r.sq].push_back({r.cycle, (read_log[r.sq].empty() ? 0 : read_log[r.sq].back().second) + r.entries});
  auto read_before = [&read_log](unsigned q, uint64_t cycle) {
    auto& v = read_log[q];
    auto at = std::lower_bound(v.begin(), v.end(), cycle, [](const auto& e, uint64_t c) { return e.first < c; });
    return at == v.begin() ? uint64_t{0} : std::prev(at)->second;
  };
  auto spell_start = [&log, &read_before](unsigned q, uint64_t cycle) {
    auto& rung = log.rung[q];
    size_t j = std::upper_bound(rung.begin(), rung.end(), std::max(cycle, DOORBELL_EFFECT) - DOORBELL_EFFECT,
                                [](uint64_t c, const auto& e) { return c < e.first; }) -
               rung.begin();
    while (j > 1 && read_before(q, rung[j - 1].first + DOORBELL_EFFECT) < rung[j - 2].second) j--;
    return j;
  };

  std::vector<uint64_t> read(s.sqs + 1);
  std::vector<size_t> excused_spell(s.sqs + 1, SIZE_MAX);
  unsigned passing = 0, held = 0, excused = 0;
  std::string first;
  for (auto& r : reads) {
    for (unsigned h = 0; h <= s.sqs; h++) {
      if (rank_of(s, h) >= rank_of(s, r.sq)) continue;
      if (log.rung_by(h, r.cycle) > read[h]) {
        size_t spell = spell_start(h, r.cycle);
        if (excused_spell[h] != spell) {
          excused_spell[h] = spell;
          held++;
        } else if (!passing++) {
          char text[160];
          std::snprintf(text, sizeof text, "SQ %u read @%llu while SQ %u had %llu entries rung and unread", r.sq,
                        (unsigned long long)r.cycle, h, (unsigned long long)(log.rung_by(h, r.cycle) - read[h]));
          first = text;
        }
      } else if (log.rung_any(h, r.cycle) > read[h]) {
        excused++;
      }
    }
    read[r.sq] += r.entries;
  }
  std::printf("FIGURE wrr_random_classes priority: %u reads passing a higher SQ, excused %u within %llu cycles of "
              "a doorbell and %u held grants\n",
              passing, excused, (unsigned long long)DOORBELL_EFFECT, held);
  TB_CHECK(passing == 0, "%u SQE reads of a lower class passed a higher SQ, first %s", passing, first.c_str());
}

// Weighted shares over the longest run of weighted reads in which every
// weighted class keeps more than four bursts of entries rung and unread.
// A few fetches can sit between their reserve and their AR, so a class
// with less may briefly have nothing left to grant.
static void weighted_shares(const std::vector<SqeRead>& reads, const DoorbellLog& log, const RandomClasses& s,
                            uint64_t from, uint64_t to) {
  std::vector<uint64_t> read(s.sqs + 1);
  size_t best_begin = 0, best_end = 0, begin = SIZE_MAX;
  for (size_t i = 0; i < reads.size(); i++) {
    const SqeRead& r = reads[i];
    if (r.cycle >= from && r.cycle <= to && rank_of(s, r.sq) == 2) {
      uint64_t unread[4]{};
      for (unsigned q = 1; q <= s.sqs; q++) unread[s.prio[q]] += std::max(log.rung_by(q, r.cycle), read[q]) - read[q];
      bool backlogged = unread[HIGH] > 4 * s.burst() && unread[MEDIUM] > 4 * s.burst() && unread[LOW] > 4 * s.burst();
      if (backlogged && begin == SIZE_MAX) begin = i;
      if (!backlogged) begin = SIZE_MAX;
      if (begin != SIZE_MAX && i + 1 - begin > best_end - best_begin) {
        best_begin = begin;
        best_end = i + 1;
      }
    }
    read[r.sq] += r.entries;
  }

  // A window cuts a round at each end, each holding up to weight entries of
  // a class plus a refund carried in, and a refund of up to burst - 1
  // entries can move across each end. Spread over the three classes that
  // allows 2 * weight + 6 * (burst - 1) entries either way.
  double got[4]{}, total = 0;
  for (size_t i = best_begin; i < best_end; i++) {
    if (rank_of(s, reads[i].sq) != 2) continue;
    got[s.prio[reads[i].sq]] += reads[i].entries;
    total += reads[i].entries;
  }
  const unsigned round = s.weight[HIGH] + s.weight[MEDIUM] + s.weight[LOW];
  std::printf("FIGURE wrr_random_classes shares over %.0f entries (%.1f rounds), high=%.3f medium=%.3f low=%.3f, "
              "weights give %.3f %.3f %.3f\n",
              total, total / round, got[HIGH] / total, got[MEDIUM] / total, got[LOW] / total,
              (double)s.weight[HIGH] / round, (double)s.weight[MEDIUM] / round, (double)s.weight[LOW] / round);
  TB_CHECK(total >= 10.0 * round && total >= 300, "test bug: the classes stayed backlogged over only %.0f entries",
           total);
  for (unsigned k = HIGH; k <= LOW; k++) {
    double want = total * s.weight[k] / round, tolerance = 2.0 * s.weight[k] + 6.0 * (s.burst() - 1);
    TB_CHECK(std::abs(got[k] - want) <= tolerance, "class %u took %.0f of %.0f entries, weights give %.1f +- %.0f", k,
             got[k], total, want, tolerance);
  }
}

TB_TEST(wrr_random_classes) {
  const RandomClasses s = draw_classes();
  std::string classes;
  for (unsigned q = 1; q <= s.sqs; q++)
    classes += (q > 1 ? " " : "") + std::to_string(s.prio[q]) + "/" + std::to_string(s.cq[q]);
  std::printf("FIGURE wrr_random_classes setup: AB %u, weights %u %u %u, SQ class/CQ %s\n", s.ab, s.weight[HIGH],
              s.weight[MEDIUM], s.weight[LOW], classes.c_str());
  const unsigned latency[3][2] = {{1, 40}, {20, 300}, {200, 1000}};
  const unsigned pick = urand(0, 2);
  env.be.lat_min = latency[pick][0];
  env.be.lat_max = latency[pick][1];

  std::vector<unsigned> by_class(s.prio), members(4);
  by_class[0] = 4;
  members.push_back(1);
  for (unsigned q = 1; q <= s.sqs; q++) members[s.prio[q]]++;
  std::vector<unsigned> one_ring(s.sqs + 1, 0), all_members{s.sqs + 1};

  // Weighted round robin
  co_await env.fw_init();
  co_await env.apb.write(F_ARB, s.arb());
  if (!co_await env.enable(32, 1) || !co_await create_classes(env, s)) co_return;
  {
    ArbRun run;
    start_run(env, s, run);

    // Weighted classes backlogged, urgent and admin in short spells
    run.feeder->mode = FeedMode::BACKLOG;
    const unsigned round = s.weight[HIGH] + s.weight[MEDIUM] + s.weight[LOW];
    const uint64_t target = std::clamp(40u * round, 800u, 2400u), from = env.now;
    auto weighted = [&s, &run] {
      uint64_t n = 0;
      for (unsigned q = 1; q <= s.sqs; q++) n += rank_of(s, q) == 2 ? (*run.read)[q] : 0;
      return n;
    };
    co_await until([&] { return weighted() >= target || env.now - from > 400000; });
    const uint64_t to = env.now;

    // Every SQ on and off
    run.feeder->mode = FeedMode::RANDOM;
    co_await cycles(30000);
    co_await stop_run(env, run);

    strict_priority(*run.reads, *run.log, s);
    weighted_shares(*run.reads, *run.log, s, from, to);
    auto most = round_robin_waits(*run.reads, *run.log, by_class, 5, members, "weighted round robin");
    std::printf("FIGURE wrr_random_classes longest waits in reads of the class: urgent %u of %u SQs, high %u of %u, "
                "medium %u of %u, low %u of %u\n",
                most[URGENT], members[URGENT], most[HIGH], members[HIGH], most[MEDIUM], members[MEDIUM], most[LOW],
                members[LOW]);
    check_burst(*run.reads, s.burst(), "weighted round robin");
  }

  // Round robin with the same SQs, the admin SQ among them
  if (!co_await env.disable()) co_return;
  co_await env.apb.write(F_ARB, s.arb());
  if (!co_await env.enable(32, 0) || !co_await create_classes(env, s)) co_return;
  {
    ArbRun run;
    start_run(env, s, run);
    co_await cycles(40000);
    co_await stop_run(env, run);
    auto most = round_robin_waits(*run.reads, *run.log, one_ring, 1, all_members, "round robin");
    std::printf("FIGURE wrr_random_classes round robin: %zu reads, longest wait %u reads of the other %u SQs\n",
                run.reads->size(), most[0], s.sqs);
    check_burst(*run.reads, s.burst(), "round robin");
  }
}

}  // namespace tb
