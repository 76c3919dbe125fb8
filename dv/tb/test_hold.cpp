// Weighted round robin around full CQs, full tags, resets and queue changes
#include "arb.h"

namespace tb {

// Every SQE read taken on AR, by the command in each entry it covers. The
// entry still holds its SQE when the read is issued, because the host
// reuses an entry only once a CQE has reported it consumed.
struct FetchLedger {
  struct Entry {
    CmdP cmd;
    unsigned reads = 0;
    uint64_t cycle = 0;
  };
  std::map<const Cmd*, Entry> cmds;
  unsigned twice = 0;

  unsigned reads_of(unsigned q) const {
    unsigned n = 0;
    for (auto& [c, e] : cmds) n += c->sqid == q ? e.reads : 0;
    return n;
  }
  bool read(const CmdP& c) const {
    auto it = cmds.find(c.get());
    return it != cmds.end() && it->second.reads;
  }
};

static std::shared_ptr<FetchLedger> watch_fetches(Env& env) {
  auto ledger = std::make_shared<FetchLedger>();
  auto previous = env.host.on_ar;
  env.host.on_ar = [&env, previous, ledger](const HostRead& r) {
    previous(r);
    int q = env.sq_of_addr(r.addr);
    if (q < 0) return;
    HostSq& s = env.sq[q];
    unsigned first = (r.addr - s.base) / 64, n = (r.len + 1) / 2;
    for (unsigned i = 0; i < n; i++) {
      unsigned e = (first + i) % s.size;
      uint16_t cid = env.host.mem.rd32(s.base + 64ull * e) >> 16;
      auto it = s.out.find(cid);
      if (it == s.out.end()) continue;
      auto& entry = ledger->cmds[it->second.get()];
      entry.cmd = it->second;
      entry.cycle = env.now;
      if (++entry.reads == 2 && !ledger->twice++)
        fail("SQ %d entry %u (CID %u) read a second time @%llu", q, e, cid, (unsigned long long)env.now);
    }
  };
  return ledger;
}

// Every command in the list was read exactly once and completed
static void check_exactly_once(const FetchLedger& ledger, const std::vector<CmdP>& cmds, const char* what) {
  unsigned unread = 0, open = 0;
  for (auto& c : cmds) {
    auto it = ledger.cmds.find(c.get());
    unread += it == ledger.cmds.end() || it->second.reads != 1;
    open += !c->done;
  }
  TB_CHECK(unread == 0 && open == 0, "%s: %u of %zu commands not read exactly once, %u not completed", what, unread,
           cmds.size(), open);
}

// Places count commands on SQ q as room frees, ringing after each batch
static Task<> top_up(Env& env, unsigned q, unsigned count, std::vector<CmdP>* placed, std::function<CmdP()> make) {
  unsigned gen = env.reset_gen;
  for (unsigned n = 0; n < count && gen == env.reset_gen;) {
    bool any = false;
    while (n < count && env.sq[q].exists && !env.sq_full(q)) {
      placed->push_back(env.submit(q, make(), false));
      n++;
      any = true;
    }
    if (any) env.ring_sq(q);
    co_await cycles(4);
  }
}

static CmdP get_features(Env& env) {
  auto c = env.new_cmd(0x0a);
  c->dw[10] = 0x07;
  return c;
}

// Cycle of the B response of each head doorbell of CQ c from now on
static std::shared_ptr<std::vector<uint64_t>> watch_head_doorbells(Env& env, unsigned c) {
  auto seen = std::make_shared<std::vector<uint64_t>>();
  auto previous = env.bar.on_write_b;
  env.bar.on_write_b = [previous, seen, c](const RegOp& op) {
    if (previous) previous(op);
    if (op.addr == 0x1004 + 8 * c) seen->push_back(op.b_valid);
  };
  return seen;
}

// SQ `blocked` (the admin SQ or urgent SQ 1) posts to a CQ that the host
// stops reaping, while high, medium and low SQs 2 to 4 stream on CQs of
// their own. The other classes must still be fetched and complete. Once
// the host frees the CQ, the blocked SQ must be read ahead of them.
static Task<> cq_full_hold(Env& env, unsigned blocked) {
  const char* name = blocked ? "urgent SQ 1" : "admin SQ";
  co_await env.fw_init();
  co_await env.apb.write(F_ARB, arb_value(0, 0, 1, 3));
  if (!co_await env.enable(32, 1)) co_return;
  co_await env.setup_msix(1);
  if (!co_await env.create_cq(1, 64, 1) || !co_await env.create_sq(1, 256, 1, URGENT)) co_return;
  for (unsigned q = 2; q <= 4; q++) {
    co_await env.setup_msix(q);
    if (!co_await env.create_cq(q, 512, q) || !co_await env.create_sq(q, 512, q, q - 1)) co_return;
  }
  env.be.lat_min = 20;
  env.be.lat_max = 300;
  auto ledger = watch_fetches(env);
  auto reads = watch_sqe_reads(env);
  auto log = log_doorbells(env, 5);
  uint64_t lba = 0;

  // Fill the blocked CQ and leave entries behind it. The admin SQ keeps
  // eight, so that with the seven read past the free entries it stays below
  // its 16 tags and the tag exception cannot apply.
  const unsigned cq_size = env.cq[blocked].size, total = cq_size + (blocked ? 30 : 14);
  env.cq[blocked].reap = false;
  std::vector<CmdP> held;
  if (blocked)
    sched().spawn(top_up(env, 1, total, &held, [&env, &lba] { return env.make_rw(false, 1, lba += 8, 0); }));
  else
    sched().spawn(top_up(env, 0, total, &held, [&env] { return get_features(env); }));
  auto unreleased = [&env, blocked] { return env.cq[blocked].posted - env.cq[blocked].reaped; };
  co_await until([&unreleased, cq_size] { return unreleased() == cq_size - 1; });

  // The other classes still run to completion
  std::vector<CmdP> others;
  load(env, 2, 4, 150, lba);
  ring(env, 2, 4);
  for (unsigned q = 2; q <= 4; q++)
    for (auto& [cid, c] : env.sq[q].out) others.push_back(c);
  uint64_t t0 = env.now;
  co_await until([&others, &env, t0] {
    return std::all_of(others.begin(), others.end(), [](const CmdP& c) { return c->done; }) || env.now - t0 > 400000;
  });
  unsigned open = std::count_if(others.begin(), others.end(), [](const CmdP& c) { return !c->done; });
  unsigned fetched = ledger->reads_of(blocked);
  std::printf("FIGURE hold_cq_full %s: %u of %u entries read behind a full CQ of %u, %llu posted, other classes "
              "done in %llu cycles\n",
              name, fetched, total, cq_size, (unsigned long long)unreleased(), (unsigned long long)(env.now - t0));
  TB_CHECK(open == 0, "%u commands of SQs 2 to 4 not completed while the CQ of the %s was full", open, name);
  TB_CHECK(unreleased() == cq_size - 1, "%s: CQ of %u entries posted %llu while full", name, cq_size,
           (unsigned long long)unreleased());
  TB_CHECK(fetched <= cq_size - 1 + 7, "%s: %u entries read into a CQ with %u free entries, at most 7 over", name,
           fetched, cq_size - 1);

  // Backlog the other classes again, then free the CQ
  load(env, 2, 4, 150, lba);
  ring(env, 2, 4);
  co_await cycles(300);
  auto heads = watch_head_doorbells(env, blocked);
  const uint64_t resumed = env.now;
  std::vector<const Cmd*> parked;
  for (auto& c : held)
    if (ledger->read(c) && !c->done) parked.push_back(c.get());
  env.cq[blocked].reap = true;
  co_await until([&env, blocked] { return env.sq[blocked].out.empty(); });
  co_await until([&env] { return !env.outstanding(); });

  // The exception ends with the head doorbell and the last parked CQE
  if (heads->empty()) {
    fail("%s: no head doorbell on its CQ after the reaping resumed", name);
    co_return;
  }
  uint64_t freed = heads->front();
  for (auto c : parked) freed = std::max(freed, c->completed);
  freed += DOORBELL_EFFECT;
  unsigned passing = 0, judged = 0, read = 0;
  std::string first;
  for (auto& r : *reads) {
    if (r.sq == blocked) {
      read += r.entries;
      judged += r.cycle >= freed ? r.entries : 0;
      continue;
    }
    if (r.cycle < freed || log->rung_by(blocked, r.cycle) <= read) continue;
    if (!passing++) first = "SQ " + std::to_string(r.sq) + " @" + std::to_string(r.cycle);
  }
  std::printf("FIGURE hold_cq_full %s: CQ free again @%llu (%llu after the reaping resumed, %zu parked), %u entries "
              "judged after it, %u lower reads passing it\n",
              name, (unsigned long long)freed, (unsigned long long)(freed - resumed), parked.size(), judged, passing);
  TB_CHECK(judged >= 5, "test bug: only %u entries of the %s read after its CQ was free", judged, name);

  // One grant chosen before the CQ was free may still be taken
  TB_CHECK(passing <= 1, "%u SQE reads of a lower class while the %s had entries rung and its CQ room, first %s",
           passing, name, first.c_str());
  check_exactly_once(*ledger, held, name);
  co_await env.drain();
}

TB_TEST(hold_cq_full_urgent) { co_await cq_full_hold(env, 1); }

TB_TEST(hold_cq_full_admin) { co_await cq_full_hold(env, 0); }

// Every I/O tag held by Flushes whose answers the back end keeps, with the
// high and low SQs still holding entries. The urgent SQ is rung, then the
// admin SQ, which must be read within the doorbell bound and complete.
// When the answers go, the urgent entries must be read first.
TB_TEST(hold_tags_full) {
  co_await env.fw_init();
  co_await env.apb.write(F_ARB, arb_value(3, 0, 1, 3));
  if (!co_await env.enable(32, 1)) co_return;
  const unsigned sizes[4] = {0, 64, 1024, 1024}, classes[4] = {0, URGENT, HIGH, LOW};
  for (unsigned q = 1; q <= 3; q++) {
    co_await env.setup_msix(q);
    if (!co_await env.create_pair(q, sizes[q], q, classes[q])) co_return;
  }
  auto ledger = watch_fetches(env);
  auto reads = watch_sqe_reads(env);
  env.be.hold_rsp = true;
  load_flushes(env, 2, 600);
  load_flushes(env, 3, 600);
  ring(env, 2, 3);
  auto io_read = [&ledger] { return ledger->reads_of(2) + ledger->reads_of(3); };
  uint64_t t0 = env.now;
  co_await until([&] { return io_read() >= IO_TAGS || env.now - t0 > 200000; });
  co_await cycles(5000);
  TB_CHECK(io_read() == IO_TAGS, "%u I/O entries read with every answer held, %u tags", io_read(), IO_TAGS);

  // Urgent entries wait for a tag
  load_flushes(env, 1, 40);
  ring(env, 1, 1);
  co_await cycles(2000);
  TB_CHECK(io_read() + ledger->reads_of(1) == IO_TAGS, "%u I/O entries read past the %u I/O tags",
           io_read() + ledger->reads_of(1), IO_TAGS);

  // The admin SQ has its own tags
  std::vector<uint64_t> latency;
  std::vector<CmdP> admin;
  for (unsigned i = 0; i < 4; i++) {
    env.sq[0].hold_doorbell = true;
    admin.push_back(env.submit(0, get_features(env)));
    env.sq[0].hold_doorbell = false;
    uint64_t before = ledger->reads_of(0);
    auto db = env.bar.post(0x1000, env.sq[0].tail);
    co_await until([db = db.get()] { return db->accepted != 0; });
    co_await until([&] { return ledger->reads_of(0) > before || env.now - db->accepted > 20000; });
    latency.push_back(env.now - db->accepted);
    co_await env.wait_done(admin.back());
  }
  std::printf("FIGURE hold_tags_full admin doorbell to SQE read with every I/O tag in use: max %llu cycles (bound "
              "20)\n",
              (unsigned long long)Env::max_of(latency));
  TB_CHECK(Env::max_of(latency) <= 20, "admin SQE read %llu cycles after its doorbell with every I/O tag in use",
           (unsigned long long)Env::max_of(latency));
  TB_CHECK(io_read() + ledger->reads_of(1) == IO_TAGS, "I/O entries read with no tag free");

  // Tags free again
  const uint64_t released = env.now;
  env.be.hold_rsp = false;
  co_await until([&env] { return !env.outstanding(); });
  unsigned urgent = 0, passing = 0, after = 0;
  for (auto& r : *reads) {
    if (r.cycle < released) {
      urgent += r.sq == 1 ? r.entries : 0;
      continue;
    }
    if (r.sq == 1) {
      urgent += r.entries;
      after += r.entries;
    } else if (r.sq != 0 && urgent < 40) {
      passing++;
    }
  }
  std::printf("FIGURE hold_tags_full urgent entries read once tags freed %u, high and low reads passing them %u\n",
              after, passing);
  TB_CHECK(after == 40, "test bug: %u of the 40 urgent entries read after the answers were released", after);
  TB_CHECK(passing == 0, "%u SQE reads of the high or low SQ while the urgent SQ had entries rung", passing);
  co_await env.drain();
}

// Keeps every SQ of the list as full as its size allows, ringing each batch
struct Topper {
  bool stop = false;
  uint64_t lba = 0;
  std::vector<CmdP> placed;
};

static Task<> keep_full(Env& env, std::vector<unsigned> sqs, std::shared_ptr<Topper> t) {
  while (!t->stop) {
    for (unsigned q : sqs) {
      HostSq& s = env.sq[q];
      unsigned placed = 0;
      while (!env.sq_full(q) && s.out.size() + 1 < s.size) {
        t->placed.push_back(env.submit(
            q, chance(0.5) ? env.make_flush(1) : env.make_rw(false, 1, t->lba = (t->lba + 8) % (1u << 20), 0), false));
        placed++;
      }
      if (placed) env.ring_sq(q);
    }
    co_await cycles(urand(1, 8));
  }
}

// Three high, two medium and two low SQs on shared and separate CQs, some
// of two to eight entries, so that grants often take an SQ's last entries
TB_TEST(hold_many_sqs) {
  struct Sq {
    unsigned prio, size, cq;
  };
  const std::vector<Sq> sqs = {{HIGH, 4, 1},  {HIGH, 64, 1},   {HIGH, 256, 2}, {MEDIUM, 2, 3},
                               {MEDIUM, 128, 3}, {LOW, 8, 1}, {LOW, 512, 4}};
  const unsigned weight[4] = {0, 6, 3, 1}, burst = 4, round = 10;
  std::vector<unsigned> cq_size(5, 16), group(sqs.size() + 1, 4), members(5, 0);
  members[4] = 1;
  for (unsigned i = 0; i < sqs.size(); i++) {
    cq_size[sqs[i].cq] += sqs[i].size;
    group[i + 1] = sqs[i].prio;
    members[sqs[i].prio]++;
  }
  co_await env.fw_init();
  co_await env.apb.write(F_ARB, arb_value(2, weight[LOW] - 1, weight[MEDIUM] - 1, weight[HIGH] - 1));
  if (!co_await env.enable(32, 1)) co_return;
  for (unsigned c = 1; c <= 4; c++) {
    co_await env.setup_msix(c);
    if (!co_await env.create_cq(c, cq_size[c], c)) co_return;
  }
  for (unsigned i = 0; i < sqs.size(); i++)
    if (!co_await env.create_sq(i + 1, sqs[i].size, sqs[i].cq, sqs[i].prio)) co_return;
  env.be.lat_min = 20;
  env.be.lat_max = 300;
  auto reads = watch_sqe_reads(env);
  auto log = log_doorbells(env, sqs.size() + 1);
  unsigned room_faults = 0;
  uint64_t entries = 0;
  auto previous = env.on_sqe_read;
  env.on_sqe_read = [&, previous](unsigned q, unsigned n, uint64_t t) {
    previous(q, n, t);
    entries += n;
    for (unsigned c = 1; c <= 4; c++)
      if (cq_claimed(env, *log, c, sqs.size()) + 1 > env.cq[c].size && !room_faults++)
        fail("test bug: CQ %u of %u entries has %u claimed", c, env.cq[c].size, cq_claimed(env, *log, c, sqs.size()));
  };

  std::vector<unsigned> all;
  for (unsigned q = 1; q <= sqs.size(); q++) all.push_back(q);
  auto topper = std::make_shared<Topper>();
  sched().spawn(keep_full(env, all, topper));
  co_await until([&] { return entries >= 4000 || env.now > 1500000; });
  topper->stop = true;
  co_await env.drain();

  // Shares over the reads from entry 400 on, with every class backlogged
  std::vector<uint64_t> read(sqs.size() + 1);
  double got[4]{}, total = 0;
  uint64_t seen = 0, thin = 0;
  for (auto& r : *reads) {
    if (seen >= 400 && seen < 4000) {
      uint64_t unread[4]{};
      for (unsigned q = 1; q <= sqs.size(); q++)
        unread[group[q]] += std::max(log->rung_by(q, r.cycle), read[q]) - read[q];
      thin += unread[HIGH] <= 4 * burst || unread[MEDIUM] <= 4 * burst || unread[LOW] <= 4 * burst;
      got[group[r.sq]] += r.entries;
      total += r.entries;
    }
    seen += r.entries;
    read[r.sq] += r.entries;
  }
  std::string per_sq;
  for (unsigned q = 1; q <= sqs.size(); q++) per_sq += " " + std::to_string(read[q]);
  std::printf("FIGURE hold_many_sqs shares over %.0f entries (%.0f rounds) high=%.3f medium=%.3f low=%.3f, weights "
              "give 0.600 0.300 0.100, entries per SQ%s\n",
              total, total / round, got[HIGH] / total, got[MEDIUM] / total, got[LOW] / total, per_sq.c_str());
  TB_CHECK(thin == 0 && total >= 3000, "test bug: %llu reads with a class short of entries, window %.0f",
           (unsigned long long)thin, total);
  for (unsigned k = HIGH; k <= LOW; k++) {
    double want = total * weight[k] / round, tolerance = 2.0 * weight[k] + 6.0 * (burst - 1);
    TB_CHECK(std::abs(got[k] - want) <= tolerance, "class %u took %.0f of %.0f entries, weights give %.1f +- %.0f", k,
             got[k], total, want, tolerance);
  }
  for (unsigned q = 1; q <= sqs.size(); q++)
    TB_CHECK(read[q] >= 20, "SQ %u of %u entries read only %llu times", q, sqs[q - 1].size,
             (unsigned long long)read[q]);
  auto most = round_robin_waits(*reads, *log, group, 5, members, "weighted round robin");
  std::printf("FIGURE hold_many_sqs longest waits in reads of the class: high %u of %u SQs, medium %u of %u, low %u "
              "of %u\n",
              most[HIGH], members[HIGH], most[MEDIUM], members[MEDIUM], most[LOW], members[LOW]);
  env.on_sqe_read = nullptr;
}

enum HoldEvent { EVENT_CC, EVENT_FLR, EVENT_PIN, EVENT_QCHAN };
static const char* const EVENT_NAMES[] = {"CC.EN", "FLR", "rst_ni", "Q-channel"};

// Urgent SQ 1 on CQ 1, high SQ 2 and low SQ 3 sharing CQ 2
static Task<bool> hold_queues(Env& env, unsigned ams) {
  co_await env.fw_init();
  co_await env.apb.write(F_ARB, arb_value(1, 0, 1, 3));
  if (!co_await env.enable(32, ams)) co_return false;
  co_await env.setup_msix(1);
  co_await env.setup_msix(2);
  if (!co_await env.create_cq(1, 64, 1) || !co_await env.create_sq(1, 16, 1, URGENT)) co_return false;
  if (!co_await env.create_cq(2, 256, 2)) co_return false;
  co_return co_await env.create_sq(2, 128, 2, HIGH) && co_await env.create_sq(3, 128, 2, LOW);
}

// Loads the three SQs and rings them, SQ 1 last, and gives the commands
static std::vector<CmdP> load_three(Env& env, unsigned urgent, unsigned others, uint64_t& lba) {
  std::vector<CmdP> cmds;
  for (unsigned q : {2u, 3u, 1u}) {
    for (unsigned i = 0; i < (q == 1 ? urgent : others); i++, lba += 8)
      cmds.push_back(env.submit(q, q == 1 ? env.make_flush(1) : env.make_rw(false, 1, lba, urand(0, 7)), false));
    env.ring_sq(q);
  }
  return cmds;
}

// A reset or a quiescence request a few cycles after the doorbell of an
// urgent SQ whose grant takes its last entries, with the other classes
// streaming. The epoch after it, under round robin or weighted round robin,
// must read every rung entry once and complete every command.
TB_TEST(hold_reset_sweep) {
  auto ledger = watch_fetches(env);
  uint64_t lba = 0;
  unsigned passing_total = 0;
  const HoldEvent events[] = {EVENT_CC,  EVENT_FLR, EVENT_QCHAN, EVENT_PIN, EVENT_CC,  EVENT_FLR,
                              EVENT_QCHAN, EVENT_CC, EVENT_FLR,   EVENT_PIN, EVENT_CC, EVENT_QCHAN};
  for (unsigned round = 0; round < std::size(events) && !log().failed; round++) {
    HoldEvent event = events[round];
    unsigned offset = urand(0, 24), next_ams = round % 2;
    char what[80];
    std::snprintf(what, sizeof what, "round %u, %s %u cycles after the urgent doorbell", round, EVENT_NAMES[event],
                  offset);
    if (!co_await hold_queues(env, 1)) co_return;
    env.host.lat_min = 20;
    env.host.lat_max = 200;

    // The other classes stream, then the urgent SQ is rung
    for (unsigned q : {2u, 3u}) {
      env.sq[q].hold_doorbell = true;
      for (unsigned i = 0; i < 60; i++, lba += 8) env.submit(q, env.make_rw(false, 1, lba, urand(0, 7)));
      env.sq[q].hold_doorbell = false;
      env.ring_sq(q);
    }
    co_await cycles(urand(300, 1500));
    env.sq[1].hold_doorbell = true;
    for (unsigned i = urand(1, 3); i > 0; i--) env.submit(1, env.make_flush(1));
    env.sq[1].hold_doorbell = false;
    auto db = env.bar.post(0x1008, env.sq[1].tail);
    co_await until([db = db.get()] { return db->done; });
    co_await until([&env, due = db->finished + offset] { return env.now >= due; });

    if (event == EVENT_QCHAN) {
      // Not quiet while commands are in flight, so the request is denied
      bool accepted = co_await quiesce(env);
      TB_CHECK(!accepted, "%s: quiescence accepted with %zu commands outstanding", what, env.outstanding_count());
      co_await until([&env] { return env.qc.state == QChan::RUN; });
      co_await env.drain();
      co_await cycles(600);
      if (!co_await quiesce(env)) {
        fail("%s: idle instance denied quiescence", what);
        co_return;
      }
      co_await cycles(500);
    } else {
      any_status_all(env);
      if (event == EVENT_PIN) {
        env.hard_reset(urand(2, 10));
      } else {
        if (event == EVENT_CC)
          co_await write_cc(env, 6 << 16 | 4 << 20 | 1 << 11);
        else
          env.top->flr_req_i = 1;
        if (!co_await reset_done(env, event == EVENT_FLR, 400000)) co_return;
      }
      if (!co_await hold_queues(env, next_ams)) co_return;
    }

    // The epoch after it, where a grant left over would show as a wrong order
    const unsigned ams = event == EVENT_QCHAN ? 1 : next_ams;
    auto previous_b = env.bar.on_write_b;
    auto log = log_doorbells(env, 4);
    auto reads = watch_sqe_reads(env);
    std::vector<CmdP> cmds = load_three(env, 12, 40, lba);
    uint64_t t0 = env.now;
    co_await until([&cmds, &env, t0] {
      return std::all_of(cmds.begin(), cmds.end(), [](const CmdP& c) { return c->done; }) || env.now - t0 > 300000;
    });
    check_exactly_once(*ledger, cmds, what);
    if (ams) {
      uint64_t urgent = 0;
      unsigned passing = 0;
      for (auto& r : *reads) {
        if (r.sq == 1) urgent += r.entries;
        passing += (r.sq == 2 || r.sq == 3) && log->rung_by(1, r.cycle) > urgent;
      }
      passing_total += passing;
      TB_CHECK(passing <= 1, "%s: %u SQE reads of SQ 2 or 3 while urgent SQ 1 had entries rung", what, passing);
    } else {
      round_robin_waits(*reads, *log, {0, 0, 0, 0}, 1, {4}, what);
    }
    env.bar.on_write_b = previous_b;
    env.on_sqe_read = nullptr;
    co_await env.drain();
    if (!co_await env.disable()) co_return;
  }
  std::printf("FIGURE hold_reset_sweep %zu rounds, %u entries read twice, %u lower reads passing the urgent SQ in "
              "the weighted epochs after the event\n",
              std::size(events), ledger->twice, passing_total);
}

// Urgent SQ 1 is deleted while it is read one entry per grant, so its
// class waits for a reserve reply in most cycles. Then urgent SQ 4 and high
// SQ 5 are created while SQ 1, made again, is being read the same way.
TB_TEST(hold_delete_create) {
  co_await env.fw_init();
  co_await env.apb.write(F_ARB, arb_value(0, 0, 0, 1));
  if (!co_await env.enable(32, 1)) co_return;
  co_await env.setup_msix(1);
  co_await env.setup_msix(2);
  if (!co_await env.create_cq(1, 512, 1) || !co_await env.create_sq(1, 256, 1, URGENT)) co_return;
  if (!co_await env.create_cq(2, 1024, 2)) co_return;
  if (!co_await env.create_sq(2, 256, 2, HIGH) || !co_await env.create_sq(3, 256, 2, LOW)) co_return;
  env.host.lat_min = 20;
  env.host.lat_max = 60;
  env.be.lat_min = 20;
  env.be.lat_max = 200;
  auto ledger = watch_fetches(env);
  auto reads = watch_sqe_reads(env);
  uint64_t lba = 0;

  for (unsigned round = 0; round < 6 && !log().failed; round++) {
    if (round && !co_await env.create_sq(1, 256, 1, URGENT)) co_return;
    std::vector<CmdP> others, urgent;
    for (unsigned q : {2u, 3u}) {
      for (unsigned i = 0; i < 100; i++, lba += 8) others.push_back(env.submit(q, env.make_rw(false, 1, lba, 0), false));
      env.ring_sq(q);
    }
    for (unsigned i = 0; i < 200; i++) urgent.push_back(env.submit(1, env.make_flush(1), false));
    env.ring_sq(1);
    co_await cycles(urand(40, 600));

    auto del = env.new_cmd(0x00);
    del->dw[10] = 1;
    co_await env.run_admin(del);
    TB_CHECK(del->status == ST_OK, "round %u: Delete I/O SQ 1 status %03x", round, del->status);
    const uint64_t deleted = del->completed;
    unsigned fetched = 0, late = 0;
    for (auto& c : urgent)
      if (ledger->read(c)) {
        fetched++;
        late += ledger->cmds[c.get()].cycle > deleted;
      }
    co_await cycles(3000);

    // Entries read before the delete complete, the others never
    unsigned wrong = 0;
    for (auto& c : urgent) wrong += c->done != ledger->read(c);
    std::printf("FIGURE hold_delete_create round %u: %u of %zu urgent entries read before the delete\n", round,
                fetched, urgent.size());
    TB_CHECK(late == 0, "round %u: %u entries of SQ 1 read after its Delete I/O SQ completed", round, late);
    TB_CHECK(wrong == 0, "round %u: %u commands of deleted SQ 1 with completion not matching their read", round,
             wrong);
    TB_CHECK(fetched < urgent.size(), "test bug: round %u read all of SQ 1 before the delete", round);
    for (auto& c : urgent)
      if (!c->done) {
        c->dropped = true;
        env.ref.drop_io(*c);
        env.sq[1].out.erase(c->cid);
      }
    env.sq[1].exists = env.ref.sq[1].exists = false;

    // The other classes are not held by the deleted SQ
    uint64_t t0 = env.now;
    co_await until([&others, &env, t0] {
      return std::all_of(others.begin(), others.end(), [](const CmdP& c) { return c->done; }) || env.now - t0 > 100000;
    });
    unsigned open = std::count_if(others.begin(), others.end(), [](const CmdP& c) { return !c->done; });
    TB_CHECK(open == 0, "round %u: %u commands of SQs 2 and 3 not completed after SQ 1 was deleted", round, open);
  }

  // Queues created while the urgent class waits
  if (!co_await env.create_sq(1, 256, 1, URGENT)) co_return;
  auto log = log_doorbells(env, 6);
  const size_t first_read = reads->size();
  std::vector<CmdP> cmds;
  for (unsigned q : {2u, 3u}) {
    for (unsigned i = 0; i < 100; i++, lba += 8) cmds.push_back(env.submit(q, env.make_rw(false, 1, lba, 0), false));
    env.ring_sq(q);
  }
  for (unsigned i = 0; i < 250; i++) cmds.push_back(env.submit(1, env.make_flush(1), false));
  env.ring_sq(1);
  co_await cycles(200);
  if (!co_await env.create_sq(4, 64, 1, URGENT) || !co_await env.create_sq(5, 64, 2, HIGH)) co_return;
  for (unsigned q : {4u, 5u}) {
    for (unsigned i = 0; i < 40; i++) cmds.push_back(env.submit(q, env.make_flush(1), false));
    env.ring_sq(q);
  }
  co_await until([&env] { return !env.outstanding(); });
  check_exactly_once(*ledger, cmds, "queues created under a waiting class");

  // Round robin inside the urgent class, and nothing lower while it holds
  // entries rung
  std::vector<SqeRead> after(reads->begin() + first_read, reads->end());
  std::vector<unsigned> group = {0, 1, 2, 3, 1, 2}, members = {1, 2, 2, 1};
  round_robin_waits(after, *log, group, 4, members, "queues created under a waiting class");
  std::vector<uint64_t> read(6);
  unsigned passing = 0;
  for (auto& r : after) {
    bool urgent_left = false;
    for (unsigned q : {1u, 4u}) urgent_left |= log->rung_by(q, r.cycle) > read[q];
    passing += group[r.sq] >= 2 && urgent_left;
    read[r.sq] += r.entries;
  }
  std::printf("FIGURE hold_delete_create new SQs: urgent SQ 4 read %llu, high SQ 5 read %llu, %u lower reads while "
              "urgent entries were rung\n",
              (unsigned long long)read[4], (unsigned long long)read[5], passing);
  TB_CHECK(passing <= 1, "%u SQE reads of the high or low class while an urgent SQ had entries rung", passing);
  co_await env.drain();
}

// Stops reaping one CQ at a time for a while, so that it fills and parks
static Task<> pause_reaping(Env& env, unsigned cqs, std::shared_ptr<Topper> t) {
  while (!t->stop) {
    unsigned c = urand(1, cqs);
    env.cq[c].reap = false;
    co_await cycles(urand(500, 5000));
    env.cq[c].reap = true;
    co_await cycles(urand(200, 3000));
  }
}

// Eight to sixteen SQs of 2 to 8 entries in random classes, on two to six
// CQs of 2 to 16 entries whose reaping pauses. Three epochs run weighted
// round robin, round robin and weighted round robin again, each ended by a
// controller reset in mid-traffic or by a drain.
TB_TEST(hold_tiny_queues) {
  const unsigned sqs = urand(8, 16), cqs = urand(2, 6);
  std::vector<unsigned> prio(sqs + 1), cq(sqs + 1), size(sqs + 1), cq_size(cqs + 1);
  for (unsigned c = 1; c <= cqs; c++) cq_size[c] = urand(2, 16);
  for (unsigned q = 1; q <= sqs; q++) {
    prio[q] = urand(URGENT, LOW);
    cq[q] = q <= cqs ? q : urand(1, cqs);
    size[q] = urand(2, 8);
  }
  std::vector<unsigned> all;
  for (unsigned q = 1; q <= sqs; q++) all.push_back(q);
  auto ledger = watch_fetches(env);
  unsigned resets = 0, drained = 0;
  size_t checked = 0;

  for (unsigned epoch = 0; epoch < 3 && !log().failed; epoch++) {
    const unsigned ams = epoch == 1 ? 0 : 1;
    char what[64];
    std::snprintf(what, sizeof what, "epoch %u, AMS %u", epoch, ams);
    co_await env.fw_init();
    co_await env.apb.write(F_ARB, arb_value(urand(0, 7), urand(0, 15), urand(0, 15), urand(0, 15)));
    if (!co_await env.enable(32, ams)) co_return;
    for (unsigned c = 1; c <= cqs; c++) {
      co_await env.setup_msix(c);
      if (!co_await env.create_cq(c, cq_size[c], c)) co_return;
    }
    for (unsigned q = 1; q <= sqs; q++)
      if (!co_await env.create_sq(q, size[q], cq[q], prio[q])) co_return;

    auto topper = std::make_shared<Topper>();
    sched().spawn(keep_full(env, all, topper));
    sched().spawn(pause_reaping(env, cqs, topper));
    co_await cycles(urand(20000, 40000));
    topper->stop = true;
    if (epoch < 2 && chance(0.5)) {
      any_status_all(env);
      co_await write_cc(env, 6 << 16 | 4 << 20 | ams << 11);
      if (!co_await reset_done(env, false, 400000)) co_return;
      resets++;
      continue;
    }
    for (unsigned c = 1; c <= cqs; c++) env.cq[c].reap = true;
    co_await env.drain();
    check_exactly_once(*ledger, topper->placed, what);
    checked += topper->placed.size();
    drained++;
    if (!co_await env.disable()) co_return;
  }
  std::printf("FIGURE hold_tiny_queues %u SQs on %u CQs, %u resets in mid-traffic, %u epochs drained, %zu commands "
              "read once and completed\n",
              sqs, cqs, resets, drained, checked);
}

}  // namespace tb
