// Admin SQ priority across its queue end under weighted round robin
#include "arb.h"

namespace tb {

// One SQE read as the host took it on AR
struct SqeRun {
  uint64_t cycle;
  unsigned sq, first, entries;
};

static std::shared_ptr<std::vector<SqeRun>> watch_sqe_runs(Env& env) {
  auto runs = std::make_shared<std::vector<SqeRun>>();
  auto previous = env.host.on_ar;
  env.host.on_ar = [&env, previous, runs](const HostRead& r) {
    previous(r);
    int q = env.sq_of_addr(r.addr);
    if (q < 0) return;
    runs->push_back({env.now, (unsigned)q, (unsigned)((r.addr - env.sq[q].base) / 64), (r.len + 1) / 2});
  };
  return runs;
}

static std::string describe(const std::vector<SqeRun>& runs, size_t from, size_t most) {
  std::string text;
  for (size_t i = from; i < runs.size() && i < from + most; i++) {
    const SqeRun& r = runs[i];
    text += (text.empty() ? "" : ", ") + (r.sq ? "SQ " + std::to_string(r.sq) : std::string("admin")) + " " +
            std::to_string(r.first) + "+" + std::to_string(r.entries);
  }
  if (runs.size() > from + most) text += ", ...";
  return text;
}

// Vendor-specific admin opcode with no data transfer, which goes to firmware
static CmdP vendor_cmd(Env& env) { return env.new_cmd(0xc0 | (unsigned)urand(0, 15) << 2); }

static Task<bool> run_batch(Env& env, std::vector<CmdP> cmds) {
  env.sq[0].hold_doorbell = true;
  for (auto& c : cmds) env.submit(0, c);
  env.sq[0].hold_doorbell = false;
  env.ring_sq(0);
  for (auto& c : cmds) co_await env.wait_done(c);
  co_return std::all_of(cmds.begin(), cmds.end(), [](const CmdP& c) { return c->done; });
}

// Get Features (Number of Queues) in batches until the admin SQ tail
// reaches target
static Task<bool> move_admin_tail(Env& env, unsigned target) {
  for (;;) {
    unsigned left = Env::dist(env.sq[0].tail, target, env.sq[0].size);
    if (!left) co_return true;
    std::vector<CmdP> batch;
    for (unsigned i = 0; i < std::min(left, 15u); i++) {
      auto c = env.new_cmd(0x0a);
      c->dw[10] = 0x07;
      batch.push_back(c);
    }
    if (!co_await run_batch(env, batch)) co_return false;
  }
}

// Per-cycle view of the admin CQ while a case runs
struct AdminCqWatch {
  std::shared_ptr<DoorbellLog> doorbells;
  uint64_t first_tight = UINT64_MAX;
};

// The admin CQ counts as tight from the first cycle in which the host's
// open admin commands plus the entries not yet released could fill it.
// Below that it always has room and never parks, so neither CQ exception
// can apply to the admin SQ.
static std::shared_ptr<AdminCqWatch> watch_admin_cq(Env& env) {
  auto watch = std::make_shared<AdminCqWatch>();
  watch->doorbells = log_doorbells(env, 2);
  auto previous = env.each_cycle;
  env.each_cycle = [&env, previous, watch] {
    if (previous) previous();
    if (watch->first_tight == UINT64_MAX && cq_claimed(env, *watch->doorbells, 0, 0) >= env.cq[0].size)
      watch->first_tight = env.now;
  };
  return watch;
}

// One admin doorbell rung while ARREADY was low, then SQ 1
struct AdminCase {
  unsigned admin_first = 0, admin_count = 0, io_count = 0;
  uint64_t admin_b = 0;       // B response of the admin doorbell
  uint64_t io_accepted = 0;   // SQ 1 doorbell taken on AXI4-Lite
  size_t first_run = 0;       // index of the case's first SQE read
};

struct RuleCount {
  unsigned passing = 0, contested = 0, early = 0, no_tags = 0, no_room = 0;
  std::string first;
};

// Judges every SQ 1 read of the case against the admin SQ. We rely on
// tn_sqf issuing its reads on AR in the order it chose the fetches, so the
// admin entries fetched before an SQ 1 read are those read before it on AR,
// and the tags they hold bound the admin tags in use. The admin doorbell
// had taken effect when that SQ 1 read was chosen if an admin read of its
// entries came first, or if the SQ 1 doorbell was taken at least
// DOORBELL_EFFECT cycles after the admin B response. Admin tags held by
// earlier commands are taken as free, because each case starts with every
// admin command completed. A tag is never counted as returned within the
// case, so a batch of more than ADMIN_TAGS commands is judged only up to
// its last read that leaves a tag free.
static RuleCount judge_case(const std::vector<SqeRun>& runs, const AdminCase& c, uint64_t first_tight,
                            const char* what) {
  RuleCount count;
  unsigned admin_read = 0;
  for (size_t i = c.first_run; i < runs.size(); i++) {
    const SqeRun& r = runs[i];
    if (r.sq == 0) {
      admin_read += r.entries;
      continue;
    }
    if (r.sq != 1 || admin_read >= c.admin_count) continue;
    count.contested++;
    bool took_effect = admin_read > 0 || c.io_accepted >= c.admin_b + DOORBELL_EFFECT;
    bool tags_left = admin_read < ADMIN_TAGS;
    bool cq_room = r.cycle < first_tight;
    if (!took_effect || !tags_left || !cq_room) {
      count.early += !took_effect;
      count.no_tags += took_effect && !tags_left;
      count.no_room += took_effect && tags_left && !cq_room;
      continue;
    }
    if (!count.passing++) {
      char text[256];
      std::snprintf(text, sizeof text,
                    "%s: SQ 1 entries %u+%u read @%llu with %u of %u admin entries rung and unread, at most %u admin "
                    "tags in use",
                    what, r.first, r.entries, (unsigned long long)r.cycle, c.admin_count - admin_read, c.admin_count,
                    admin_read);
      count.first = text;
    }
  }
  return count;
}

// Rings count vendor-specific admin commands with ARREADY low, then SQ 1
// with io_count Flushes after gap cycles, and lets AR go release cycles
// after the SQ 1 B response
static Task<AdminCase> ring_held(Env& env, const std::vector<SqeRun>& runs, unsigned count, unsigned io_count,
                                 unsigned gap, unsigned release) {
  AdminCase c;
  c.first_run = runs.size();
  c.admin_first = env.sq[0].tail;
  c.admin_count = count;
  c.io_count = io_count;
  env.host.hold_ar = true;

  env.sq[0].hold_doorbell = true;
  for (unsigned i = 0; i < count; i++) env.submit(0, vendor_cmd(env));
  env.sq[0].hold_doorbell = false;
  auto admin_db = env.bar.post(0x1000, env.sq[0].tail);
  co_await until([op = admin_db.get()] { return op->done; });
  c.admin_b = admin_db->b_valid;
  co_await cycles(gap);

  env.sq[1].hold_doorbell = true;
  for (unsigned i = 0; i < io_count; i++) env.submit(1, env.make_flush(1));
  env.sq[1].hold_doorbell = false;
  auto io_db = env.bar.post(0x1008, env.sq[1].tail);
  co_await until([op = io_db.get()] { return op->done; });
  c.io_accepted = io_db->accepted;
  co_await until([&env, due = io_db->b_valid + release] { return env.now >= due; });
  env.host.hold_ar = false;

  co_await env.drain();
  co_return c;
}

// Admin and CQ 1 of the given sizes, SQ 1 of 256 entries on CQ 1
static Task<bool> admin_queues(Env& env, unsigned admin_size, uint32_t arb, unsigned prio) {
  co_await env.fw_init();
  co_await env.apb.write(F_ARB, arb);
  if (!co_await env.enable(admin_size, 1)) co_return false;
  co_await env.setup_msix(1);
  if (!co_await env.create_cq(1, 2048, 1)) co_return false;
  if (!co_await env.create_sq(1, 256, 1, prio)) co_return false;
  env.host.lat_min = 20;
  env.host.lat_max = 200;
  co_return true;
}

// The admin SQ of 64 entries is rung from admin_first with count vendor
// commands, which wrap past its end, and SQ 1 right after. In AR order
// every admin entry must come before any entry of SQ 1, and no read may
// exceed the burst.
static Task<> queue_end_case(Env& env, unsigned ab, unsigned admin_first, unsigned count, const char* name) {
  const unsigned burst = std::min(1u << ab, 8u);
  if (!co_await admin_queues(env, 64, arb_value(ab, 0, 1, 3), HIGH)) co_return;
  if (!co_await move_admin_tail(env, admin_first)) co_return;
  co_await cycles(200);
  auto runs = watch_sqe_runs(env);
  auto cq_watch = watch_admin_cq(env);

  AdminCase c = co_await ring_held(env, *runs, count, 100, 0, 20);
  std::printf("FIGURE %s SQE reads in AR order: %s\n", name, describe(*runs, c.first_run, 20).c_str());

  // Entry by entry against the expected order
  std::vector<std::pair<unsigned, unsigned>> expected, seen;
  for (unsigned i = 0; i < count; i++) expected.push_back({0, (admin_first + i) % 64});
  for (unsigned i = 0; i < c.io_count; i++) expected.push_back({1, i});
  unsigned over_burst = 0;
  for (size_t i = c.first_run; i < runs->size(); i++) {
    const SqeRun& r = (*runs)[i];
    over_burst += r.entries > burst;
    for (unsigned e = 0; e < r.entries; e++) seen.push_back({r.sq, r.first + e});
  }
  auto entry_name = [](std::pair<unsigned, unsigned> e) {
    return (e.first ? "SQ " + std::to_string(e.first) : std::string("admin SQ")) + " entry " +
           std::to_string(e.second);
  };
  size_t mismatch = 0;
  while (mismatch < expected.size() && mismatch < seen.size() && expected[mismatch] == seen[mismatch]) mismatch++;
  if (mismatch < expected.size() && mismatch < seen.size())
    fail("%s: SQE %zu on AR is %s, expected %s", name, mismatch, entry_name(seen[mismatch]).c_str(),
         entry_name(expected[mismatch]).c_str());
  TB_CHECK(seen.size() == expected.size(), "%s: %zu SQEs read on AR, expected %zu", name, seen.size(),
           expected.size());
  TB_CHECK(over_burst == 0, "%s: %u SQE reads longer than the burst of %u", name, over_burst, burst);

  RuleCount rule = judge_case(*runs, c, cq_watch->first_tight, name);
  TB_CHECK(rule.passing == 0, "%s", rule.first.c_str());
}

// Burst 8 and thirteen admin entries from 52, so the second admin read
// stops at the queue end with 12 admin commands in flight and 4 tags free
TB_TEST(hold_admin_queue_end) { co_await queue_end_case(env, 3, 52, 13, "hold_admin_queue_end"); }

// Burst 4 and sixteen admin entries from 49, so the fourth admin read
// stops at the queue end after three and entry 0 gets the last admin tag
TB_TEST(hold_admin_queue_end_b4) { co_await queue_end_case(env, 2, 49, 16, "hold_admin_queue_end_b4"); }

// Forty rounds on an admin SQ of 17 to 40 entries. Each round re-creates
// SQ 1 in a drawn class, sets a drawn burst and weights with Set Features,
// moves the admin tail and rings a batch of vendor commands with ARREADY
// low, most often one that runs past the queue end, then SQ 1.
TB_TEST(hold_admin_straddle_rand) {
  const unsigned admin_size = urand(17, 40), rounds = 40;
  if (!co_await admin_queues(env, admin_size, arb_value(3, 0, 1, 3), HIGH)) co_return;
  auto runs = watch_sqe_runs(env);
  auto cq_watch = watch_admin_cq(env);
  unsigned straddled = 0, over_tags = 0, passing = 0;
  RuleCount total;
  std::string first;

  for (unsigned round = 0; round < rounds && !log().failed; round++) {
    const unsigned ab = urand(0, 7), prio = urand(URGENT, LOW);
    const uint32_t arb = arb_value(ab, urand(0, 255), urand(0, 255), urand(0, 255));

    // Fresh SQ 1 and arbitration
    auto del = env.new_cmd(0x00);
    del->dw[10] = 1;
    co_await env.run_admin(del);
    if (!co_await env.create_sq(1, 256, 1, prio)) co_return;
    auto set = env.new_cmd(0x09);
    set->dw[10] = 0x01;
    set->dw[11] = arb;
    co_await env.run_admin(set);
    TB_CHECK(del->status == ST_OK && set->status == ST_OK, "round %u: Delete I/O SQ %03x, Set Features %03x", round,
             del->status, set->status);

    // Batch size, and where it starts against the queue end
    unsigned count;
    if (chance(0.75)) {
      unsigned before_end = urand(1, 15);
      count = urand(before_end + 1, 16);
      if (!co_await move_admin_tail(env, admin_size - before_end)) co_return;
    } else {
      count = urand(1, std::min(admin_size - 1, 20u));
    }
    // A tag goes back a few cycles after its CQE, so let the last ones return
    co_await cycles(200);

    cq_watch->first_tight = UINT64_MAX;
    const unsigned admin_first = env.sq[0].tail;
    AdminCase c = co_await ring_held(env, *runs, count, urand(8, 100), urand(0, 30), urand(0, 60));
    straddled += admin_first + count > admin_size;
    over_tags += count > ADMIN_TAGS;

    char what[128];
    std::snprintf(what, sizeof what, "round %u (AB %u, SQ 1 class %u, admin entries %u+%u of %u)", round, ab, prio,
                  admin_first, count, admin_size);
    RuleCount rule = judge_case(*runs, c, cq_watch->first_tight, what);
    total.contested += rule.contested;
    total.early += rule.early;
    total.no_tags += rule.no_tags;
    total.no_room += rule.no_room;
    if (rule.passing && !passing) {
      first = rule.first;
      std::printf("FIGURE hold_admin_straddle_rand %s SQE reads in AR order: %s\n", what,
                  describe(*runs, c.first_run, 20).c_str());
    }
    passing += rule.passing;
  }
  std::printf("FIGURE hold_admin_straddle_rand admin queue %u, %u rounds past the queue end, %u over %u tags, %u SQ 1 "
              "reads while admin entries were rung: %u before the admin doorbell took effect, %u with every admin tag "
              "in use, %u with the admin CQ tight, %u passing the admin SQ\n",
              admin_size, straddled, over_tags, ADMIN_TAGS, total.contested, total.early, total.no_tags,
              total.no_room, passing);
  TB_CHECK(passing == 0, "%s (%u such reads)", first.c_str(), passing);
  TB_CHECK(straddled >= rounds / 4, "test bug: only %u of %u rounds ran past the admin queue end", straddled, rounds);
}

}  // namespace tb
