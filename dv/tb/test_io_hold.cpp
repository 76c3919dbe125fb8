// Strict priority and weighted shares while a grant holds the last free tags
#include "arb.h"

namespace tb {

// Flushes to this namespace are the ones a test keeps at the back end
constexpr unsigned FILLER_NSID = 3;

// A CQE frees its tag in the host's count only this many cycles after its
// AW. The design returns the tag once the CQE request is accepted, which is
// no later than the AW, and a read on AR within this time may come from a
// grant chosen while the pool was still full.
constexpr uint64_t TAG_SETTLE = 20;

// SQE reads and CQE writes as the host saw them, from the cycle of the watch
struct HostView {
  std::vector<SqeRead> reads;
  std::vector<std::pair<uint64_t, unsigned>> cqes;  // AW cycle, SQ
  std::vector<uint64_t> read_total;

  uint64_t read_of(unsigned q) const { return q < read_total.size() ? read_total[q] : 0; }
  unsigned reads_since(unsigned q, uint64_t cycle) const {
    unsigned n = 0;
    for (auto& r : reads) n += r.sq == q && r.cycle >= cycle ? r.entries : 0;
    return n;
  }
};

static std::shared_ptr<HostView> watch_host(Env& env) {
  auto view = std::make_shared<HostView>();
  view->read_total.assign(NUM_QUEUES, 0);
  auto previous_read = env.on_sqe_read;
  env.on_sqe_read = [view, previous_read](unsigned q, unsigned n, uint64_t t) {
    if (previous_read) previous_read(q, n, t);
    view->reads.push_back({t, q, n});
    view->read_total[q] += n;
  };
  auto previous_cqe = env.on_cqe_seen;
  env.on_cqe_seen = [view, previous_cqe](unsigned c, const Cmd& cmd, uint64_t aw) {
    if (previous_cqe) previous_cqe(c, cmd, aw);
    view->cqes.push_back({aw, cmd.sqid});
  };
  return view;
}

// A probe rings the higher SQ while no lower SQ has an entry unread, and
// rings the lower SQs only after its B response. No lower grant can then be
// waiting from before, so its doorbell counts from the B response, and until
// `end` no lower read is excused.
struct Probe {
  uint64_t rung_at, entries, end;
};

// The higher SQ, whose other doorbells count from DOORBELL_EFFECT after
// their B response
struct Higher {
  std::shared_ptr<DoorbellLog> log;
  unsigned sq;
  std::vector<Probe> probes;

  uint64_t rung(uint64_t cycle) const {
    uint64_t n = log->rung_by(sq, cycle);
    for (auto& p : probes) n += cycle >= p.rung_at && cycle < p.rung_at + DOORBELL_EFFECT ? p.entries : 0;
    return n;
  }
  bool in_probe(uint64_t cycle) const {
    for (auto& p : probes)
      if (cycle >= p.rung_at && cycle < p.end) return true;
    return false;
  }
};

// A read of a lower SQ issued while the higher SQ held entries unread and the
// host counted tags of the higher SQ's pool free
struct Passing {
  uint64_t cycle;
  unsigned sq, entries, unread, free;
};

// Outside a probe, the grant register may hold a lower grant picked before
// the higher SQ could be fetched, and tn_sqf takes it once a fetch entry is
// free, however long that takes. So the first such read between two reads
// of the higher SQ is excused and counted apart.
static std::vector<Passing> passing_reads(const HostView& view, const Higher& higher,
                                          const std::function<bool(unsigned)>& lower, unsigned* excused) {
  const bool admin = higher.sq == 0;
  const unsigned pool = admin ? ADMIN_TAGS : IO_TAGS;
  auto in_pool = [admin](unsigned q) { return (q == 0) == admin; };
  std::vector<uint64_t> freed;
  for (auto& [aw, q] : view.cqes)
    if (in_pool(q)) freed.push_back(aw);
  std::sort(freed.begin(), freed.end());

  std::vector<Passing> found;
  size_t next = 0;
  uint64_t used = 0, higher_read = 0;
  bool held_grant_used = false;
  *excused = 0;
  for (auto& r : view.reads) {
    for (; next < freed.size() && freed[next] + TAG_SETTLE <= r.cycle; next++) used--;
    uint64_t entries = higher.rung(r.cycle);
    if (lower(r.sq) && entries > higher_read && used < pool) {
      if (!higher.in_probe(r.cycle) && !held_grant_used) {
        held_grant_used = true;
        ++*excused;
      } else {
        found.push_back({r.cycle, r.sq, r.entries, (unsigned)(entries - higher_read), (unsigned)(pool - used)});
      }
    }
    if (in_pool(r.sq)) used += r.entries;
    if (r.sq == higher.sq) {
      higher_read += r.entries;
      held_grant_used = false;
    }
  }
  return found;
}

static void check_passing(const std::vector<Passing>& found, const char* higher, const char* what) {
  if (found.empty()) return;
  auto& p = found.front();
  fail("%s: %zu SQE reads of a lower SQ while the %s had entries rung and tags free, first SQ %u x%u @%llu with %u "
       "entries unread and %u tags free",
       what, found.size(), higher, p.sq, p.entries, (unsigned long long)p.cycle, p.unread, p.free);
}

// Keeps its SQs topped up with Flushes and one-block Reads, at most `depth`
// commands each, and rings nothing while paused
struct Feed {
  std::vector<unsigned> sqs;
  unsigned depth = 0;
  double read_share = 0.5;
  bool stop = false, paused = false;
  uint64_t lba = 0;
};

static Task<> feed(Env& env, std::shared_ptr<Feed> f) {
  while (!f->stop) {
    for (unsigned q : f->sqs) {
      HostSq& s = env.sq[q];
      unsigned placed = 0;
      while (!f->paused && !env.sq_full(q) && s.out.size() < f->depth && s.out.size() + 1 < s.size) {
        f->lba = (f->lba + 8) % (1u << 20);
        env.submit(q, chance(f->read_share) ? env.make_rw(false, 1, f->lba, 0) : env.make_flush(1), false);
        placed++;
      }
      if (placed) env.ring_sq(q);
    }
    co_await cycles(urand(1, 8));
  }
}

static bool all_read(const Env& env, const HostView& view, const std::vector<unsigned>& sqs,
                     const std::shared_ptr<DoorbellLog>& log) {
  for (unsigned q : sqs)
    if (log->rung_any(q, env.now) > view.read_of(q)) return false;
  return true;
}

// Places count Flushes on the filler SQ, whose answers the back end keeps
// while the test holds them, and waits until every one has reached it
static Task<bool> place_filler(Env& env, const HostView& view, unsigned q, unsigned count) {
  const uint64_t before = view.read_of(q);
  const size_t waiting = env.be.outstanding();
  env.sq[q].hold_doorbell = true;
  for (unsigned i = 0; i < count; i++) env.submit(q, env.make_flush(FILLER_NSID));
  env.sq[q].hold_doorbell = false;
  env.ring_sq(q);
  uint64_t t0 = env.now;
  co_await until([&env, &view, q, before, count, waiting, t0] {
    return (view.read_of(q) == before + count && env.be.outstanding() == waiting + count) || env.now - t0 > 100000;
  });
  TB_CHECK(view.read_of(q) == before + count, "filler SQ %u: %llu of %u entries read", q,
           (unsigned long long)(view.read_of(q) - before), count);
  TB_CHECK(env.be.outstanding() == waiting + count, "filler SQ %u: %zu of %u Flushes at the back end", q,
           env.be.outstanding() - waiting, count);
  co_return !log().failed;
}

static std::shared_ptr<bool> keep_filler_answers(Env& env) {
  auto held = std::make_shared<bool>(true);
  env.be.hold_if = [held](const BeDesc& d) {
    return *held && d.op == BE_FLUSH && !d.all_ns && d.ns == FILLER_NSID - 1;
  };
  return held;
}

// Host-view tags in use of the I/O pool or of the admin pool
static uint64_t tags_in_use(const HostView& view, bool admin) {
  uint64_t used = 0;
  for (auto& r : view.reads) used += (r.sq == 0) == admin ? r.entries : 0;
  for (auto& [aw, q] : view.cqes) used -= (q == 0) == admin;
  return used;
}

// All but a few I/O tags held by Flushes at the back end. SQ 1, urgent or
// high, is rung with its head a few entries before its queue end or a 4 KiB
// page end, so its first grant takes every free tag and its reply fewer
// entries. SQs 2 to 4 of lower classes are rung just after. No lower SQE read
// may be issued while SQ 1 has entries rung and I/O tags are free, and every
// free tag must be taken before the answers are released.
//
// For a high SQ 1 the weights are 256, 1 and 1, so in each round the medium
// and the low class are owed one entry ahead of it. Those reads are allowed,
// two for every 256 entries of SQ 1 and two more, and every other passing
// read counts.
static Task<> last_io_tags(Env& env, unsigned probed) {
  const bool urgent = probed == URGENT;
  const char* name = urgent ? "hold_urgent_last_io_tags" : "hold_high_last_io_tags";
  const unsigned classes[5] = {0, probed, urgent ? HIGH : MEDIUM, MEDIUM, LOW};
  co_await env.fw_init();
  co_await env.apb.write(F_ARB, urgent ? arb_value(3, 0, 1, 3) : arb_value(3, 0, 0, 255));
  if (!co_await env.enable(32, 1)) co_return;
  co_await env.setup_msix(1);
  co_await env.setup_msix(2);
  co_await env.setup_msix(5);
  if (!co_await env.create_cq(1, 256, 1) || !co_await env.create_sq(1, 128, 1, probed)) co_return;
  if (!co_await env.create_cq(2, 256, 2)) co_return;
  for (unsigned q = 2; q <= 4; q++)
    if (!co_await env.create_sq(q, 64, 2, classes[q])) co_return;
  if (!co_await env.create_cq(5, 1024, 5) || !co_await env.create_sq(5, 1024, 5, LOW)) co_return;
  env.host.lat_min = 20;
  env.host.lat_max = 200;
  auto held = keep_filler_answers(env);
  auto view = watch_host(env);
  auto doorbells = log_doorbells(env, 6);
  Higher higher{doorbells, 1, {}};
  const std::vector<unsigned> lower = {2, 3, 4};

  for (unsigned round = 0; round < 8 && !log().failed; round++) {
    const unsigned free_tags = urand(3, 8), first = urand(1, free_tags - 1);
    const unsigned rung = free_tags + urand(2, 12), gap = urand(0, 6);

    // Head of SQ 1 `first` entries short of the nearer cut
    const unsigned to_page = (64 - first + 128 - env.sq[1].tail) % 64;
    const bool page_end = (env.sq[1].tail + to_page + first) % 128 != 0;
    env.sq[1].hold_doorbell = true;
    for (unsigned i = 0; i < to_page; i++) env.submit(1, env.make_flush(1));
    env.sq[1].hold_doorbell = false;
    env.ring_sq(1);
    co_await until([&env] { return !env.outstanding(); });

    // Every I/O tag but free_tags in use
    *held = true;
    if (!co_await place_filler(env, *view, 5, IO_TAGS - free_tags)) co_return;
    const uint64_t in_use = tags_in_use(*view, false);
    TB_CHECK(in_use == IO_TAGS - free_tags, "test bug: %llu I/O tags in use by the host's count, %u expected",
             (unsigned long long)in_use, IO_TAGS - free_tags);

    // Nothing is answered from here, so the free tags are exactly known
    env.be.hold_rsp = true;
    env.sq[1].hold_doorbell = true;
    for (unsigned i = 0; i < rung; i++) env.submit(1, env.make_flush(1));
    env.sq[1].hold_doorbell = false;
    auto db = env.bar.post(0x1008, env.sq[1].tail);
    co_await until([db = db.get()] { return db->done; });
    const uint64_t probe = db->finished;
    higher.probes.push_back({probe, rung, probe + 3000});
    co_await cycles(gap);
    for (unsigned q : lower) {
      env.sq[q].hold_doorbell = true;
      for (unsigned i = 0; i < 12; i++) env.submit(q, env.make_flush(1));
      env.sq[q].hold_doorbell = false;
      env.ring_sq(q);
    }
    co_await cycles(3000);

    const unsigned probed_read = view->reads_since(1, probe);
    unsigned lower_read = 0;
    for (unsigned q : lower) lower_read += view->reads_since(q, probe);
    std::printf("FIGURE %s round %u: %s cut %u entries ahead, %u I/O tags free, %u entries rung on SQ 1, lower SQs "
                "rung %u cycles after, %u entries of SQ 1 and %u lower entries read\n",
                name, round, page_end ? "page end" : "queue end", first, free_tags, rung, gap, probed_read,
                lower_read);
    TB_CHECK(probed_read + lower_read == free_tags, "round %u: %u entries read with %u I/O tags free", round,
             probed_read + lower_read, free_tags);
    TB_CHECK(!urgent || probed_read == free_tags, "round %u: urgent SQ read %u entries with %u I/O tags free and %u "
             "rung", round, probed_read, free_tags, rung);

    // Answers released, the rest of SQ 1 first
    *held = false;
    env.be.hold_rsp = false;
    uint64_t t0 = env.now;
    co_await until([&env, t0] { return !env.outstanding() || env.now - t0 > 200000; });
    TB_CHECK(!env.outstanding(), "round %u: commands still open 200,000 cycles after the answers were released",
             round);
  }

  unsigned excused = 0;
  auto found = passing_reads(*view, higher, [](unsigned q) { return q >= 2; }, &excused);
  const unsigned allowed = urgent ? 0 : 2 * (1 + view->read_of(1) / 256);
  std::printf("FIGURE %s %zu lower reads passing SQ 1 (%u allowed by the weights), %u excused as a held grant, "
              "%llu entries of SQ 1 read\n",
              name, found.size(), allowed, excused, (unsigned long long)view->read_of(1));
  if (found.size() > allowed)
    check_passing(std::vector<Passing>(found.begin() + allowed, found.end()), urgent ? "urgent SQ 1" : "high SQ 1",
                  "against the I/O pool");
  co_await env.drain();
}

TB_TEST(hold_urgent_last_io_tags) { co_await last_io_tags(env, URGENT); }

TB_TEST(hold_high_last_io_tags) { co_await last_io_tags(env, HIGH); }

// Get Features (Number of Queues)
static CmdP number_of_queues(Env& env) {
  auto c = env.new_cmd(0x0a);
  c->dw[10] = 0x07;
  return c;
}

// Places count admin commands without ringing
static void place_admin(Env& env, unsigned count) {
  env.sq[0].hold_doorbell = true;
  for (unsigned i = 0; i < count; i++) env.submit(0, number_of_queues(env));
  env.sq[0].hold_doorbell = false;
}

// All but a few admin tags held by admin commands that firmware leaves in the
// mailbox, while urgent, high and low SQs 1 to 3 stream Reads and Flushes.
// The admin SQ is rung with its head a few entries before its queue end or a
// 4 KiB page end, so its first grant takes every free admin tag and its reply
// fewer entries. No I/O read may be issued while admin tags are free and
// admin entries rung, and I/O reads must go on once the admin pool is full.
TB_TEST(hold_admin_last_tags) {
  co_await env.fw_init();
  co_await env.apb.write(F_ARB, arb_value(3, 0, 1, 3));
  if (!co_await env.enable(128, 1)) co_return;
  const std::vector<unsigned> io = {1, 2, 3};
  const unsigned classes[4] = {0, URGENT, HIGH, LOW};
  for (unsigned q : io) {
    co_await env.setup_msix(q);
    if (!co_await env.create_cq(q, 512, q) || !co_await env.create_sq(q, 256, q, classes[q])) co_return;
  }
  env.host.lat_min = 20;
  env.host.lat_max = 300;
  auto view = watch_host(env);
  auto doorbells = log_doorbells(env, 4);
  Higher admin_sq{doorbells, 0, {}};
  auto traffic = std::make_shared<Feed>();
  traffic->sqs = io;
  traffic->depth = 48;
  sched().spawn(feed(env, traffic));
  const uint32_t all_events = env.fw_evt_mask;
  unsigned resumed_total = 0;

  for (unsigned round = 0; round < 6 && !log().failed; round++) {
    const bool page_end = round % 2;
    const unsigned cut = page_end ? 64 : 128, free_tags = urand(3, 8), first = urand(1, free_tags - 1);
    const unsigned held = ADMIN_TAGS - free_tags, rung = free_tags + urand(2, 8);

    // Admin head `first` entries short of the cut once the held commands are in
    unsigned pad = (cut - first - held + 256 - env.sq[0].tail) % 128;
    while (pad) {
      std::vector<CmdP> batch;
      for (unsigned i = 0; i < std::min(pad, 12u); i++) batch.push_back(env.submit(0, number_of_queues(env)));
      pad -= batch.size();
      for (auto& c : batch) co_await env.wait_done(c);
    }

    // Firmware leaves admin commands in the mailbox, which holds their tags
    env.fw_evt_mask = all_events & ~(1u << EV_ADMIN);
    co_await cycles(300);
    const uint64_t admin_before = view->read_of(0);
    place_admin(env, held);
    env.ring_sq(0);
    uint64_t t0 = env.now;
    co_await until([&] { return view->read_of(0) == admin_before + held || env.now - t0 > 20000; });
    TB_CHECK(view->read_of(0) == admin_before + held, "round %u: %llu of %u held admin entries read", round,
             (unsigned long long)(view->read_of(0) - admin_before), held);
    const uint64_t admin_used = tags_in_use(*view, true);
    TB_CHECK(admin_used == held, "test bug: %llu admin tags in use by the host's count, %u expected",
             (unsigned long long)admin_used, held);

    // I/O rings stop until every I/O entry rung has been read. A doorbell
    // still on its way would look like nothing rung, so we also wait for the
    // BAR0 master to go idle.
    traffic->paused = true;
    t0 = env.now;
    co_await until([&] { return (env.bar.idle() && all_read(env, *view, io, doorbells)) || env.now - t0 > 20000; });
    TB_CHECK(all_read(env, *view, io, doorbells),
             "round %u: I/O entries still unread 20,000 cycles after the rings stopped", round);
    place_admin(env, rung);
    auto db = env.bar.post(0x1000, env.sq[0].tail);
    co_await until([db = db.get()] { return db->done; });
    const uint64_t probe = db->finished;
    admin_sq.probes.push_back({probe, rung, probe + 4000});
    traffic->paused = false;
    co_await cycles(4000);

    // The pool is full from the admin read that took the last tag
    unsigned admin_read = 0;
    uint64_t full = 0;
    for (auto& r : view->reads)
      if (r.sq == 0 && r.cycle >= probe && admin_read < free_tags) {
        admin_read += r.entries;
        full = r.cycle;
      }
    unsigned resumed = 0;
    for (auto& r : view->reads) resumed += r.sq != 0 && full && r.cycle > full ? r.entries : 0;
    resumed_total += resumed;
    std::printf("FIGURE hold_admin_last_tags round %u: %s cut %u entries ahead, %u admin tags free, %u admin entries "
                "rung, %u read, %u I/O entries read in the %llu cycles after the admin pool filled\n",
                round, page_end ? "page end" : "queue end", first, free_tags, rung, view->reads_since(0, probe),
                resumed, (unsigned long long)(full ? env.now - full : 0));
    TB_CHECK(view->reads_since(0, probe) == free_tags, "round %u: admin SQ read %u entries with %u admin tags free "
             "and %u rung", round, view->reads_since(0, probe), free_tags, rung);
    TB_CHECK(resumed > 0, "round %u: no I/O read in the %llu cycles after the admin pool filled", round,
             (unsigned long long)(full ? env.now - full : 0));

    // Firmware takes the mailbox again and the admin rest is read as tags free
    env.fw_evt_mask = all_events;
    t0 = env.now;
    co_await until([&env, t0] { return env.sq[0].out.empty() || env.now - t0 > 100000; });
    TB_CHECK(env.sq[0].out.empty(), "round %u: %zu admin commands open 100,000 cycles after firmware resumed", round,
             env.sq[0].out.size());
  }
  traffic->stop = true;
  co_await env.drain();

  // Probe doorbell to the first admin read, with I/O fetches still in flight
  uint64_t slowest = 0;
  for (auto& p : admin_sq.probes)
    for (auto& r : view->reads)
      if (r.sq == 0 && r.cycle >= p.rung_at) {
        slowest = std::max(slowest, r.cycle - p.rung_at);
        break;
      }
  std::printf("FIGURE hold_admin_last_tags probe doorbell B response to its first SQE read: max %llu cycles\n",
              (unsigned long long)slowest);

  unsigned excused = 0;
  auto found = passing_reads(*view, admin_sq, [](unsigned q) { return q != 0; }, &excused);
  std::printf("FIGURE hold_admin_last_tags %zu I/O reads passing the admin SQ, %u excused as a held grant, %u I/O "
              "entries read while the admin pool was full\n",
              found.size(), excused, resumed_total);
  check_passing(found, "admin SQ", "admin against the admin pool");
}

// High SQs of 3, 6 and 1,024 entries, medium SQs of 5 and 1,024 and a low SQ
// of 1,024, every one kept full of Flushes, with bursts of 8 and random
// weights. The small SQs cut their grants at the queue end. The shares must
// follow the weights, first with host latency limiting the fetches and then
// with all but a few I/O tags held at the back end, so that grants are also
// cut by the tags.
TB_TEST(hold_high_cut_shares) {
  struct Sq {
    unsigned prio, size;
  };
  const std::vector<Sq> sqs = {{HIGH, 3}, {HIGH, 6}, {HIGH, 1024}, {MEDIUM, 5}, {MEDIUM, 1024}, {LOW, 1024}};
  const unsigned count = sqs.size(), filler = count + 1, burst = 8;
  const unsigned weight[4] = {0, (unsigned)urand(4, 8), (unsigned)urand(2, 4), (unsigned)urand(1, 2)};
  const unsigned round = weight[HIGH] + weight[MEDIUM] + weight[LOW];
  co_await env.fw_init();
  co_await env.apb.write(F_ARB, arb_value(3, weight[LOW] - 1, weight[MEDIUM] - 1, weight[HIGH] - 1));
  if (!co_await env.enable(32, 1)) co_return;
  std::vector<unsigned> group(filler + 1, LOW), all;
  for (unsigned q = 1; q <= count; q++) {
    co_await env.setup_msix(q);
    if (!co_await env.create_cq(q, sqs[q - 1].size + 16, q) ||
        !co_await env.create_sq(q, sqs[q - 1].size, q, sqs[q - 1].prio))
      co_return;
    group[q] = sqs[q - 1].prio;
    all.push_back(q);
  }
  co_await env.setup_msix(filler);
  if (!co_await env.create_cq(filler, 1024, filler) || !co_await env.create_sq(filler, 1024, filler, LOW)) co_return;
  auto held = keep_filler_answers(env);
  auto view = watch_host(env);
  auto doorbells = log_doorbells(env, filler + 1);

  for (unsigned phase = 0; phase < 2 && !log().failed; phase++) {
    const unsigned free_tags = phase ? urand(6, 16) : IO_TAGS;
    char what[64];
    std::snprintf(what, sizeof what, phase ? "%u I/O tags free" : "host paced", free_tags);
    if (phase) {
      env.host.lat_min = 20;
      env.host.lat_max = 200;
      *held = true;
      if (!co_await place_filler(env, *view, filler, IO_TAGS - free_tags)) co_return;
    }
    const size_t start = view->reads.size();
    auto traffic = std::make_shared<Feed>();
    traffic->sqs = all;
    traffic->depth = 1024;
    traffic->read_share = 0;
    sched().spawn(feed(env, traffic));
    uint64_t t0 = env.now;
    auto entries = [&] {
      uint64_t n = 0;
      for (unsigned q : all) n += view->read_of(q);
      return n;
    };
    const uint64_t base = entries();
    co_await until([&] { return entries() >= base + 3600 || env.now - t0 > 1500000; });
    traffic->stop = true;
    *held = false;
    co_await env.drain();

    // Shares from entry 400 of the phase on, with every class backlogged
    std::vector<uint64_t> read(filler + 1);
    for (unsigned q : all) read[q] = view->read_of(q);
    for (size_t i = start; i < view->reads.size(); i++) read[view->reads[i].sq] -= view->reads[i].entries;
    double got[4]{}, total = 0;
    uint64_t seen = 0, thin = 0;
    std::vector<uint64_t> window(filler + 1);
    for (size_t i = start; i < view->reads.size(); i++) {
      auto& r = view->reads[i];
      if (r.sq == filler) continue;
      if (seen >= 400 && seen < 3600) {
        uint64_t unread[4]{};
        for (unsigned q : all) unread[group[q]] += std::max(doorbells->rung_by(q, r.cycle), read[q]) - read[q];
        thin += unread[HIGH] <= 4 * burst || unread[MEDIUM] <= 4 * burst || unread[LOW] <= 4 * burst;
        got[group[r.sq]] += r.entries;
        total += r.entries;
        window[r.sq] += r.entries;
      }
      seen += r.entries;
      read[r.sq] += r.entries;
    }
    std::string per_sq;
    for (unsigned q : all) per_sq += " " + std::to_string(window[q]);
    std::printf("FIGURE hold_high_cut_shares %s: shares over %.0f entries high=%.3f medium=%.3f low=%.3f, weights %u "
                "%u %u give %.3f %.3f %.3f, entries per SQ%s\n",
                what, total, got[HIGH] / total, got[MEDIUM] / total, got[LOW] / total, weight[HIGH], weight[MEDIUM],
                weight[LOW], (double)weight[HIGH] / round, (double)weight[MEDIUM] / round,
                (double)weight[LOW] / round, per_sq.c_str());
    TB_CHECK(thin == 0 && total >= 3000, "%s: test bug, %llu reads with a class short of entries, window %.0f", what,
             (unsigned long long)thin, total);
    for (unsigned k = HIGH; k <= LOW; k++) {
      double want = total * weight[k] / round, tolerance = 2.0 * weight[k] + 6.0 * (burst - 1);
      TB_CHECK(std::abs(got[k] - want) <= tolerance,
               "%s: class %u took %.0f of %.0f entries, weights give %.1f +- %.0f", what, k, got[k], total, want,
               tolerance);
    }
  }
}

}  // namespace tb
