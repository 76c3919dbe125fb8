// Faults that meet each other and ordinary traffic
#include "tests.h"

namespace tb {

namespace {

// Two failures shown at their ports less than this many cycles apart may
// reach their command in either order
constexpr uint64_t REACH = 200;
// Wait after a failure before the stimulus whose order against it we test
constexpr uint64_t SETTLE = 1500;
// Blocks from here on belong to the commands under test, clear of the
// neighbours' traffic
constexpr uint64_t VICTIM_LBA = 1ull << 22;
// The back end answers a cancelled descriptor with this vendor-specific
// status, so that it can't be taken for Command Abort Requested
constexpr unsigned CANCELLED = 7u << 8 | 0xc0;

bool owns(const Cmd& c, const BeDesc& d) {
  unsigned op = c.opcode() == 0x02 ? BE_READ : c.opcode() == 0x01 ? BE_WRITE : 99;
  return d.op == op && d.ns == c.dw[1] - 1 && d.lba >= c.slba() && d.lba <= c.slba() + c.nlb();
}

bool uses_page(const Cmd& c, uint64_t page) {
  return std::count(c.pages.begin(), c.pages.end(), page) || std::count(c.list_pages.begin(), c.list_pages.end(), page);
}

// Byte address of the first strobed byte of a host write
uint64_t first_byte(const HostWrite& w) {
  for (size_t b = 0; b < w.strb.size(); b++)
    for (int i = 0; i < 32; i++)
      if ((w.strb[b] >> i) & 1) return (w.addr & ~31ull) + 32 * b + i;
  return w.addr;
}

// Event counts at one moment
struct Events {
  uint64_t n[EV_COUNT];
  explicit Events(const Env& env) { std::copy(env.evt_count, env.evt_count + EV_COUNT, n); }
  uint64_t since(const Env& env, EvtBit b) const { return env.evt_count[b] - n[b]; }
};

void check_no_events(const Env& env, const Events& from, std::initializer_list<EvtBit> bits, const char* what) {
  for (EvtBit b : bits)
    TB_CHECK(from.since(env, b) == 0, "%s: firmware event %u raised %llu times", what, b,
             (unsigned long long)from.since(env, b));
}

Task<> expect_csts(Env& env, uint32_t want, const char* what) {
  uint32_t csts = co_await env.bar.read(R_CSTS);
  TB_CHECK(csts == want, "%s: CSTS reads %08x, expected %08x", what, csts, want);
}

// What the ports showed of the commands under test
struct Probe {
  struct Chunk {
    unsigned slot = 0;
    uint64_t rsp = 0;
    unsigned status = 0;
  };
  std::vector<CmdP> victims;
  std::map<const Cmd*, RunFaults> faults;
  std::map<const Cmd*, std::map<unsigned, Chunk>> chunks;
  std::set<std::pair<const Cmd*, unsigned>> held;  // back-end answers held back
  std::map<uint64_t, unsigned> held_from;          // host page, offset from which reads are held back
  std::map<uint64_t, unsigned> fault_from;         // host page, offset from which reads fail
  std::map<uint64_t, uint64_t> fault_ar;           // host page, cycle of its first failing read
  std::map<uint64_t, uint64_t> read_fault;         // host page, cycle of its first faulty beat
  std::map<uint64_t, uint64_t> read_done;          // host page, cycle its last read so far returned
  uint64_t armed = 0;                              // last Abort slot arm on APB
  uint64_t buf_errors = 0;

  // Buffer error injection: a write burst, or a read of a slot, after
  // `skip` more bursts
  bool arm_write = false;
  unsigned skip = 0;
  CmdP write_victim;
  const Cmd* read_victim = nullptr;
  unsigned read_chunk = 0;
  int read_slot = -1;

  void add_fault(const Cmd* c, uint64_t cycle, unsigned status) {
    for (auto& v : victims)
      if (v.get() == c && !v->done) faults[c].add(cycle, status);
  }
};

std::shared_ptr<Probe> install_probe(Env& env) {
  // The hooks hold the probe, since they can still run after the test body
  auto probe = std::make_shared<Probe>();
  auto rdone = env.host.on_rdone;
  env.host.on_rdone = [rdone, probe, &env](const HostRead& r) {
    rdone(r);
    uint64_t page = r.addr & ~4095ull;
    probe->read_done[page] = env.now;
    if (!r.fault_at) return;
    probe->read_fault.emplace(page, r.fault_at);
    for (auto& v : probe->victims)
      if (uses_page(*v, page)) probe->add_fault(v.get(), r.fault_at, ST_DATA_XFER);
  };
  env.host.hold_read = [probe](uint64_t a) {
    auto it = probe->held_from.find(a & ~4095ull);
    return it != probe->held_from.end() && (a & 4095) >= it->second;
  };
  // The fault kind follows from the page, so a test gets all three
  env.host.inject = [probe, &env](uint64_t a) {
    auto it = probe->fault_from.find(a & ~4095ull);
    if (it == probe->fault_from.end() || (a & 4095) < it->second) return HResp::OK;
    probe->fault_ar.emplace(a & ~4095ull, env.now);
    return (HResp)(1 + (a >> 12) % 3);
  };
  auto desc = env.be.on_desc;
  env.be.on_desc = [desc, probe, &env](const BeDesc& d) {
    desc(d);
    for (auto& v : probe->victims)
      if (!v->done && owns(*v, d)) {
        auto& k = probe->chunks[v.get()][d.chunk];
        k.slot = d.slot;
        if (v.get() == probe->read_victim && d.chunk == probe->read_chunk) probe->read_slot = d.slot;
      }
  };
  auto rsp = env.be.on_rsp;
  env.be.on_rsp = [rsp, probe, &env](const BeDesc& d, unsigned status) {
    rsp(d, status);
    for (auto& v : probe->victims)
      if (!v->done && owns(*v, d)) {
        auto& k = probe->chunks[v.get()][d.chunk];
        k.rsp = env.now;
        k.status = status;
        if (status) probe->add_fault(v.get(), env.now, status & 0x7ff);
      }
  };
  env.be.hold_if = [probe](const BeDesc& d) {
    for (auto& [c, chunk] : probe->held)
      if (owns(*c, d) && d.chunk == chunk) return true;
    return false;
  };
  env.buf.inject_err = [probe](uint64_t a, bool write) {
    if (write && probe->arm_write) {
      if (probe->skip && probe->skip--) return false;
      probe->arm_write = false;
      return true;
    }
    if (!write && probe->read_slot >= 0 && ((a - SLOT_BASE) >> 12) == (uint64_t)probe->read_slot) {
      if (probe->skip && probe->skip--) return false;
      probe->read_slot = -1;
      probe->read_victim = nullptr;
      return true;
    }
    return false;
  };
  // A failed read chunk is known by its slot, and a failed write burst
  // belongs to the one write the test let through
  env.buf.on_err = [probe, &env](uint64_t a, bool write) {
    probe->buf_errors++;
    if (write) {
      if (probe->write_victim) probe->add_fault(probe->write_victim.get(), env.now, ST_INTERNAL);
      return;
    }
    unsigned slot = (a - SLOT_BASE) >> 12;
    for (auto& [c, list] : probe->chunks)
      for (auto& [n, k] : list)
        if (k.slot == slot && k.rsp && !c->done && c->opcode() == 0x02) probe->add_fault(c, env.now, ST_INTERNAL);
  };
  auto apb = env.apb.on_done;
  env.apb.on_done = [apb, probe, &env](const RegOp& op) {
    apb(op);
    if (op.write && op.addr >= 0x110 && op.addr < 0x150 && (op.addr & 15) == 0 && (op.data & 1)) probe->armed = env.now;
  };
  return probe;
}

// Neighbours on their own SQ, run until stopped
std::shared_ptr<Traffic> neighbours(Env& env, std::vector<unsigned> queues, double write_share) {
  Traffic t;
  t.queues = queues;
  t.depth = 6;
  t.count = 100000;
  t.max_blocks = 24;
  t.write_share = write_share;
  t.random_offset = true;
  return start_traffic(env, t);
}

Task<> stop_neighbours(Env& env, std::shared_ptr<Traffic> t) {
  t->stop = true;
  uint64_t t0 = env.now;
  Traffic* tp = t.get();
  co_await until([tp, &env, t0] { return tp->inflight == 0 || env.now - t0 > 200000; });
  TB_CHECK(tp->inflight == 0, "%u neighbour commands never completed", tp->inflight);
}

// Waits for a condition with a bound, and fails with `what` past it
template <typename F>
Task<bool> wait_for(Env& env, F pred, uint64_t limit, const char* what) {
  uint64_t t0 = env.now;
  co_await until([&pred, &env, t0, limit] { return pred() || env.now - t0 > limit; });
  if (!pred()) fail("%s within %llu cycles", what, (unsigned long long)limit);
  co_return pred();
}

CmdP abort_of(Env& env, const CmdP& target) {
  auto a = env.new_cmd(0x08);
  a->dw[10] = target->sqid | (uint32_t)target->cid << 16;
  return a;
}

HResp any_fault() { return (HResp)urand(1, 3); }

}  // namespace

// A 2 MiB read whose PRP list read fails, or whose first chunk gets a media
// error, meets an Abort of the same command. When the failure has reached
// the command before the slot is armed, the command keeps its status. In
// the other order the list is chained after 100 to 120 entries, and the
// reads of its second page past the entries of chunk 136 fail and are held.
// The command fills every buffer slot and waits for one, so the Abort
// matches first and the command ends with Command Abort Requested, but only
// after the failed reads have returned. A 2 MiB write meets an Abort the
// same way while the data reads of one dispatched chunk fail and are held.
// Whether its Abort can match before those reads return is not given, so
// if it does not, either status is taken as long as the slot agrees. The
// back end answers the cancelled chunks with a status of its own, which
// must not reach the CQE either. Neighbours run on SQ 2 throughout.
TB_TEST(errmix_abort_list) {
  if (!co_await bringup(env, 2, 64)) co_return;
  auto shared_probe = install_probe(env);
  Probe* probe = shared_probe.get();
  auto tr = neighbours(env, {2}, 0.5);
  Events start(env);
  env.be.cancel_status = CANCELLED;
  enum Order { LIST_FIRST, ABORT_FIRST, MEDIA_FIRST, ABORT_WRITE };
  static const char* const ORDER_NAMES[] = {"list read", "Abort", "media error", "Abort of a write"};
  const Order orders[] = {LIST_FIRST, ABORT_FIRST, MEDIA_FIRST, ABORT_WRITE, LIST_FIRST, ABORT_FIRST, ABORT_WRITE};
  unsigned combined = 0, cancelled = 0;

  for (unsigned round = 0; round < std::size(orders) && !log().failed; round++) {
    Order order = orders[round];
    uint64_t lba = VICTIM_LBA + 8192ull * round;
    uint64_t closed = env.evt_count[EV_ABORT_CLOSED];
    unsigned first_page_entries = urand(100, 120);
    PrpOpts o;
    if (order == ABORT_FIRST) o.list_offset = 4096 - 8 * first_page_entries;
    std::pair<unsigned, uint64_t> media = {0, lba + urand(0, 7)};
    if (order == MEDIA_FIRST) env.be.media_err.insert(media);
    auto v = env.make_rw(order == ABORT_WRITE, 1, lba, 4095, o);
    uint64_t bad = order == ABORT_WRITE ? v->pages[urand(20, 60)] : v->list_pages.back();
    unsigned bad_from = order == ABORT_WRITE ? 0 : 8 * (136 - first_page_entries);
    probe->victims.push_back(v);
    for (unsigned k = order == MEDIA_FIRST ? 1 : 0; k < 512; k++) probe->held.insert({v.get(), k});
    if (order == LIST_FIRST) {
      probe->fault_from[bad] = 0;
      env.ref.bad_pages.insert(bad);
    } else if (order == ABORT_FIRST || order == ABORT_WRITE) {
      probe->fault_from[bad] = bad_from;
      probe->held_from[bad] = bad_from;
    }
    env.submit(1, v);

    auto a = abort_of(env, v);
    unsigned descs_after_failure = 0;
    if (order == ABORT_FIRST || order == ABORT_WRITE) {
      // Dispatch stops once the chunks hold every slot. A write's
      // descriptors wait for its host data, so it gets a longer look.
      co_await until([v = v.get()] { return v->descs > 0; });
      for (unsigned seen = 0; seen != v->descs;) {
        seen = v->descs;
        co_await cycles(order == ABORT_WRITE ? 4000 : 1000);
      }
      uint64_t t0 = env.now;
      co_await until([probe, bad, &env, t0] { return probe->fault_ar.count(bad) || env.now - t0 > 5000; });
      v->exp_status = ST_ABORT_REQ;
      v->expect.clear();
      v->any_status = order == ABORT_WRITE;
      a->check_dw0 = order == ABORT_FIRST;
      a->exp_dw0 = 0;
    } else {
      // The failure is in before the Abort is even submitted
      auto failed = [probe, v = v.get(), bad, order] {
        return order == LIST_FIRST ? probe->read_fault.count(bad) > 0 : probe->chunks[v][0].rsp > 0;
      };
      if (!co_await wait_for(env, failed, 20000, "the failure never showed")) co_return;
      co_await cycles(SETTLE);
      descs_after_failure = v->descs;
      unsigned want = order == LIST_FIRST ? ST_DATA_XFER : ST_MEDIA;
      TB_CHECK(v->exp_status == want, "test bug: model gives %03x for a failed %s", v->exp_status,
               ORDER_NAMES[order]);
      // Whether the slot still matches a command that has failed is not
      // given, so either answer is taken
      a->check_dw0 = !v->done;
      a->exp_dw0 = 1;
    }
    uint64_t armed = probe->armed;
    env.submit(0, a);
    if (!co_await wait_for(env, [probe, armed] { return probe->armed != armed; }, 20000, "Abort slot never armed"))
      co_return;
    co_await cycles(300);
    for (unsigned k = 0; k < 512; k++) probe->held.erase({v.get(), k});

    bool matched = true;
    if (order == ABORT_WRITE) {
      uint64_t t0 = env.now;
      co_await until([a = a.get(), &env, t0] { return a->done || env.now - t0 > 20000; });
      matched = a->done;
      if (!matched) {
        note("round %u: the Abort of the write waits for its held data reads", round);
        probe->held_from.erase(bad);
      }
    }
    if (order == LIST_FIRST || order == MEDIA_FIRST) {
      combined++;
    } else if (matched) {
      if (!co_await wait_for(env, [a = a.get()] { return a->done; }, 100000, "Abort did not complete")) co_return;
      TB_CHECK(a->dw0 == 0, "round %u: Abort DW0 %u with the failed read still held", round, a->dw0);
      bool issued = probe->fault_ar.count(bad) > 0;
      if (issued) {
        combined++;
        co_await cycles(SETTLE);
        TB_CHECK(!v->done, "round %u: CQE of CID %u while its failed read was held", round, v->cid);
      }
      probe->held_from.erase(bad);
      co_await env.wait_done(v);
      if (issued)
        TB_CHECK(probe->read_fault.count(bad) && v->completed > probe->read_fault[bad],
                 "round %u: CQE @%llu before its failed read returned", round, (unsigned long long)v->completed);
    }
    co_await env.wait_done(v);
    co_await env.wait_done(a);
    // The held answers freed their slots, but a failed command dispatches
    // no further chunk
    if (order == LIST_FIRST || order == MEDIA_FIRST)
      TB_CHECK(v->descs == descs_after_failure, "round %u: %u descriptors after the failure, %u before", round,
               v->descs - descs_after_failure, descs_after_failure);
    if (order == ABORT_WRITE) {
      if (!matched) combined += probe->fault_ar.count(bad) > 0;
      std::set<unsigned> allowed = {ST_ABORT_REQ};
      if (!matched) allowed.insert(ST_DATA_XFER);
      TB_CHECK(allowed.count(v->status), "round %u: write status %03x", round, v->status);
      TB_CHECK(v->status != ST_ABORT_REQ || a->dw0 == 0, "round %u: Command Abort Requested, but Abort DW0 %u", round,
               a->dw0);
    }
    if (v->status == ST_MEDIA)
      TB_CHECK(v->raw_status == Backend::STATUS_MEDIA_ERR, "round %u: status field %04x, the back end gave %04x",
               round, v->raw_status, Backend::STATUS_MEDIA_ERR);
    unsigned answers = 0;
    for (auto& [chunk, k] : probe->chunks[v.get()]) answers += k.status == CANCELLED;
    cancelled += answers;
    note("round %u: %s first, target status %03x, Abort DW0 %u, %u chunks dispatched, %u answered as cancelled", round,
         ORDER_NAMES[order], v->status, a->dw0, v->descs, answers);
    env.ref.bad_pages.erase(bad);
    probe->fault_from.erase(bad);
    env.be.media_err.erase(media);
    if (!co_await wait_for(env, [&env, closed] { return env.evt_count[EV_ABORT_CLOSED] > closed; }, 5000,
                           "no event 9 for the Abort slot"))
      co_return;
  }
  co_await stop_neighbours(env, tr);
  std::printf("FIGURE errmix_abort_list rounds_combined=%u cancelled_answers=%u\n", combined, cancelled);
  TB_CHECK(combined == std::size(orders), "the failure met the Abort in only %u of %zu rounds", combined,
           std::size(orders));
  check_no_events(env, start, {EV_SQE_RD_ERR, EV_HOST_WR_ERR, EV_STRAY}, "Abort, list read and media errors");
  co_await expect_csts(env, 1, "after list read and media errors");
  co_await env.drain();
}

// One chunk of a 16 KiB read or write gets a media error from the back end
// and another a buffer error. The first failure to reach the command gives
// its status. The order is set by holding one chunk's back-end answer (or,
// for a write, the host reads of one chunk's page) until the other failure
// has shown at its port. Neighbours do reads only, so every buffer write
// belongs to the write under test.
TB_TEST(errmix_media_buf) {
  if (!co_await bringup(env, 2, 64)) co_return;
  auto shared_probe = install_probe(env);
  Probe* probe = shared_probe.get();
  auto tr = neighbours(env, {2}, 0.0);
  Events start(env);

  std::vector<std::pair<bool, bool>> rounds = {{false, false}, {false, true}, {true, false}, {true, true}};
  std::shuffle(rounds.begin(), rounds.end(), rng());
  unsigned strict = 0;
  for (unsigned round = 0; round < rounds.size() && !log().failed; round++) {
    auto [write, media_first] = rounds[round];
    uint64_t lba = VICTIM_LBA + 64ull * round;
    // A design may fill a write's chunks in order, so a write holds back its
    // last page
    unsigned media_chunk = urand(0, write ? 2 : 3);
    unsigned buffer_chunk = write ? 3 : (media_chunk + urand(1, 3)) % 4;
    uint64_t bad_block = lba + 8 * media_chunk + urand(0, 7);
    env.be.media_err.insert({0, bad_block});
    // The buffer error is on the first, the last or another burst of the chunk
    unsigned burst = chance(0.33) ? 0 : chance(0.5) ? 7 : urand(1, 6);
    probe->skip = burst;
    PrpOpts o;
    if (!write) o.offset = 4 * urand(0, 1023);
    auto v = env.make_rw(write, 1, lba, 31, o);
    v->any_status = true;
    probe->victims.push_back(v);
    const char* what = write ? "write" : "read";

    if (write) {
      // The buffer chunk's data stays in the host until every other chunk
      // has gone to the back end, so the next buffer write burst is its own
      probe->held_from[v->pages[buffer_chunk]] = 0;
      probe->write_victim = v;
      if (!media_first) probe->held.insert({v.get(), media_chunk});
      env.submit(1, v);
      if (!co_await wait_for(env, [v = v.get()] { return v->descs >= 3; }, 30000,
                             "three chunks of the write never went out"))
        co_return;
      probe->arm_write = true;
      if (media_first) {
        auto answered = [probe, v = v.get(), media_chunk] { return probe->chunks[v][media_chunk].rsp > 0; };
        if (!co_await wait_for(env, answered, 30000, "media error never answered")) co_return;
        co_await cycles(SETTLE);
      }
      probe->held_from.erase(v->pages[buffer_chunk]);
      if (!media_first) {
        uint64_t errors = probe->buf_errors;
        if (!co_await wait_for(env, [probe, errors] { return probe->buf_errors > errors; }, 30000,
                               "buffer write error never answered"))
          co_return;
        co_await cycles(SETTLE);
        probe->held.erase({v.get(), media_chunk});
      }
    } else {
      probe->read_victim = v.get();
      probe->read_chunk = buffer_chunk;
      probe->held.insert({v.get(), media_first ? buffer_chunk : media_chunk});
      env.submit(1, v);
      if (media_first) {
        auto answered = [probe, v = v.get(), media_chunk] { return probe->chunks[v][media_chunk].rsp > 0; };
        if (!co_await wait_for(env, answered, 30000, "media error never answered")) co_return;
        co_await cycles(SETTLE);
        probe->held.erase({v.get(), buffer_chunk});
      } else {
        // A design that moves read chunks to the host in order cannot fail
        // the buffer chunk first, so the order is then as the ports show it
        uint64_t errors = probe->buf_errors, t0 = env.now;
        co_await until([probe, errors, &env, t0] { return probe->buf_errors > errors || env.now - t0 > 20000; });
        if (probe->buf_errors == errors)
          note("round %u: chunk %u's buffer read waits for chunk %u", round, buffer_chunk, media_chunk);
        co_await cycles(SETTLE);
        probe->held.erase({v.get(), media_chunk});
      }
    }
    co_await env.wait_done(v);
    probe->write_victim = nullptr;
    probe->read_victim = nullptr;
    probe->read_slot = -1;
    probe->arm_write = false;

    // Status by the order the ports showed
    auto allowed = probe->faults[v.get()].allowed(ST_OK, REACH);
    std::string want;
    for (unsigned status : allowed) {
      char text[16];
      std::snprintf(text, sizeof text, "%s%03x", want.empty() ? "" : " or ", status);
      want += text;
    }
    TB_CHECK(allowed.count(v->status),
             "round %u, %s with a media error on chunk %u and a buffer error on chunk %u: status %03x, expected %s",
             round, what, media_chunk, buffer_chunk, v->status, want.c_str());
    if (allowed.size() == 1 && probe->faults[v.get()].seen.size() == 2) strict++;
    if (v->status == ST_MEDIA)
      TB_CHECK(v->raw_status == Backend::STATUS_MEDIA_ERR, "%s: status field %04x, the back end gave %04x", what,
               v->raw_status, Backend::STATUS_MEDIA_ERR);
    note("round %u: %s, media chunk %u, buffer chunk %u burst %u, %s first: status %03x, %zu failures seen", round,
         what, media_chunk, buffer_chunk, burst, media_first ? "media" : "buffer", v->status,
         probe->faults[v.get()].seen.size());
    env.be.media_err.erase({0, bad_block});
  }
  co_await stop_neighbours(env, tr);
  std::printf("FIGURE errmix_media_buf rounds_with_both_failures_ordered=%u\n", strict);
  TB_CHECK(strict >= 2, "both failures were seen apart in only %u of 4 rounds", strict);
  check_no_events(env, start, {EV_SQE_RD_ERR, EV_HOST_WR_ERR, EV_STRAY}, "media and buffer errors");
  co_await expect_csts(env, 1, "after media and buffer errors");
  co_await env.drain();
}

// Two chunks of a 16 KiB read or write fail at the back end with different
// statuses, a media error with DNR and Deallocated or Unwritten Logical Block
// without it. The answer of one chunk is held until the other's has shown,
// and the command reports the first one whole, DNR included.
TB_TEST(errmix_backend_pair) {
  if (!co_await bringup(env, 2, 64)) co_return;
  auto shared_probe = install_probe(env);
  Probe* probe = shared_probe.get();
  auto tr = neighbours(env, {2}, 0.5);
  Events start(env);
  const unsigned statuses[2] = {Backend::STATUS_MEDIA_ERR, 2u << 8 | 0x87};

  std::vector<std::pair<bool, unsigned>> rounds = {{false, 0}, {false, 1}, {true, 0}, {true, 1}};
  std::shuffle(rounds.begin(), rounds.end(), rng());
  for (unsigned round = 0; round < rounds.size() && !log().failed; round++) {
    auto [write, first] = rounds[round];
    uint64_t lba = VICTIM_LBA + 64ull * round;
    unsigned chunks[2];
    chunks[0] = urand(0, 3);
    chunks[1] = (chunks[0] + urand(1, 3)) % 4;
    for (unsigned k = 0; k < 2; k++) env.be.block_status[{0, lba + 8 * chunks[k] + urand(0, 7)}] = statuses[k];
    PrpOpts o;
    o.offset = 4 * urand(0, 1023);
    auto v = env.make_rw(write, 1, lba, 31, o);
    v->any_status = true;
    probe->victims.push_back(v);
    unsigned early = chunks[first], late = chunks[1 - first];
    probe->held.insert({v.get(), late});
    env.submit(1, v);
    auto answered = [probe, v = v.get(), early] { return probe->chunks[v][early].rsp > 0; };
    if (!co_await wait_for(env, answered, 30000, "the first failing chunk was never answered")) co_return;
    co_await cycles(SETTLE);
    probe->held.erase({v.get(), late});
    co_await env.wait_done(v);

    auto allowed = probe->faults[v.get()].allowed(ST_OK, REACH);
    unsigned want = statuses[first];
    TB_CHECK(allowed.size() == 1 && allowed.count(want & 0x7ff), "round %u: test bug, %zu statuses allowed", round,
             allowed.size());
    TB_CHECK(v->raw_status == want, "round %u: %s whose chunk %u failed with %04x before chunk %u failed with %04x: "
             "status field %04x", round, write ? "write" : "read", early, want, late, statuses[1 - first],
             v->raw_status);
    note("round %u: %s, chunk %u answered %04x first, chunk %u %04x later: status field %04x", round,
         write ? "write" : "read", early, want, late, statuses[1 - first], v->raw_status);
    env.be.block_status.clear();
  }
  co_await stop_neighbours(env, tr);
  check_no_events(env, start, {EV_SQE_RD_ERR, EV_HOST_WR_ERR, EV_STRAY}, "back-end errors");
  co_await expect_csts(env, 1, "after back-end errors");
  co_await env.drain();
}

// A write whose last PRP list entry has a nonzero offset also fails the data
// reads of its first chunk, which PRP1 alone covers. Holding the list read
// puts the Data Transfer Error first, and holding the data reads puts PRP
// Offset Invalid first, and each command reports the one that came first.
TB_TEST(errmix_prp_offset_data) {
  if (!co_await bringup(env, 2, 64)) co_return;
  auto shared_probe = install_probe(env);
  Probe* probe = shared_probe.get();
  auto tr = neighbours(env, {2}, 0.5);
  Events start(env);

  for (unsigned round = 0; round < 4 && !log().failed; round++) {
    bool data_first = round % 2 == 0;
    PrpOpts o;
    o.bad_list_entry = true;
    o.list_offset = 8 * urand(0, 400);
    auto v = env.make_rw(true, 1, VICTIM_LBA + 128ull * round, 8 * urand(3, 12) - 1, o);
    uint64_t data = v->pages[0], list = v->list_pages[0];
    probe->fault_from[data] = 0;
    probe->held_from[data_first ? list : data] = 0;
    probe->victims.push_back(v);
    env.submit(1, v);
    TB_CHECK(v->exp_status == ST_PRP_OFFSET, "test bug: model gives %03x", v->exp_status);
    v->any_status = true;

    // Every read of the first chunk must be back before its failure counts
    if (data_first) {
      auto failed = [probe, data] { return probe->read_fault.count(data) > 0; };
      if (!co_await wait_for(env, failed, 20000, "the data read never failed")) co_return;
      co_await cycles(2 * SETTLE);
      probe->held_from.erase(list);
    } else {
      auto listed = [probe, list] { return probe->read_done.count(list) > 0; };
      if (!co_await wait_for(env, listed, 20000, "the list was never read while the data reads were held"))
        co_return;
      co_await cycles(SETTLE);
      probe->held_from.erase(data);
    }
    co_await env.wait_done(v);
    unsigned want = data_first ? ST_DATA_XFER : ST_PRP_OFFSET;
    TB_CHECK(v->status == want, "round %u: %s came first, status %03x, expected %03x", round,
             data_first ? "the failed data read" : "the list entry offset", v->status, want);
    note("round %u: %s first, status %03x, %u descriptors", round, data_first ? "data read" : "list entry offset",
         v->status, v->descs);
    probe->fault_from.erase(data);
  }
  co_await stop_neighbours(env, tr);
  check_no_events(env, start, {EV_SQE_RD_ERR, EV_HOST_WR_ERR, EV_STRAY}, "list entry offsets and data read errors");
  co_await expect_csts(env, 1, "after list entry offsets and data read errors");
  co_await env.drain();
}

// A host write error on a CQE in the last entry of an 8-entry CQ, on the
// data of a read, and on an MSI-X message, each followed by CQ wraps. The
// error sets CSTS.CFS and raises event 4, and every command, the one whose
// write failed included, completes as the model says. A failed list read
// runs alongside, and in the later rounds stray B responses with nonzero
// IDs and a stray R beat come among the real ones, each raising event 5.
// The controller reset clears CFS.
TB_TEST(errmix_write_error_wrap) {
  if (!co_await bringup(env, 2, 8)) co_return;
  struct Arm {
    int kind = -1;  // 0 CQE at CQ 1 entry 7, 1 data of `victim`, 2 MSI-X of vector 2
    const Cmd* victim = nullptr;
    uint8_t code = 2;
    unsigned hits = 0;
  };
  auto shared_arm = std::make_shared<Arm>();
  Arm* arm = shared_arm.get();
  env.host.write_resp = [arm = shared_arm, &env](const HostWrite& w) -> uint8_t {
    if (arm->kind < 0) return 0;
    uint64_t a = first_byte(w);
    bool hit = false;
    if (arm->kind == 0)
      hit = a == env.cq[1].base + 16 * 7;
    else if (arm->kind == 1)
      hit = arm->victim && uses_page(*arm->victim, a & ~4095ull);
    else
      hit = msix_vector_of(a) == 2;
    if (!hit) return 0;
    arm->kind = -1;
    arm->hits++;
    return arm->code;
  };
  env.host.inject = [&env](uint64_t a) { return env.ref.bad_pages.count(a & ~4095ull) ? HResp::POISON : HResp::OK; };
  Events start(env);

  for (unsigned round = 0; round < 6 && !log().failed; round++) {
    uint64_t errors = env.evt_count[EV_HOST_WR_ERR], strays = env.evt_count[EV_STRAY];
    unsigned hits = arm->hits;
    if (round >= 3) {
      env.host.stray_b_busy = 2;
      env.host.stray_r_busy = 1;
      env.host.stray_resp = any_fault();
    }
    arm->code = chance(0.5) ? 2 : 3;
    arm->kind = round % 3;
    Traffic t;
    t.queues = {1, 2};
    t.depth = 5;
    t.count = 20;
    t.max_blocks = 16;
    auto tr = start_traffic(env, t);

    // A read whose data write fails, and a read whose list read fails
    uint64_t lba = VICTIM_LBA + 4096ull * round;
    auto v = env.make_rw(false, 1, lba, 15);
    arm->victim = v.get();
    auto l = env.make_rw(false, 1, lba + 64, 47);
    env.ref.bad_pages.insert(l->list_pages[0]);
    co_await cycles(urand(0, 300));
    co_await submit_fetched(env, 1, v);
    co_await submit_fetched(env, 2, l);
    co_await env.wait_done(v);
    co_await env.wait_done(l);
    co_await until([tr = tr.get()] { return tr->done == tr->count; });
    env.ref.bad_pages.erase(l->list_pages[0]);

    // A CQE that never reached entry 7 this round is caught in a later lap
    for (unsigned lap = 0; arm->hits == hits && lap < 4; lap++) {
      std::vector<CmdP> more;
      for (unsigned i = 0; i < 6; i++)
        more.push_back(env.submit(1 + i % 2, env.make_rw(i & 1, 1, lba + 128 + 8 * i, 7)));
      for (auto& c : more) co_await env.wait_done(c);
    }
    arm->kind = -1;
    TB_CHECK(arm->hits == hits + 1, "round %u: the write error was never given", round);
    uint64_t t0 = env.now;
    co_await until([&env, errors, t0] { return env.evt_count[EV_HOST_WR_ERR] > errors || env.now - t0 > 5000; });
    TB_CHECK(env.evt_count[EV_HOST_WR_ERR] > errors, "round %u: no event 4 after a host write error on %s", round,
             round % 3 == 0 ? "a CQE" : round % 3 == 1 ? "read data" : "an MSI-X message");
    co_await expect_csts(env, 3, "after a host write error");
    TB_CHECK(v->status == ST_OK && l->status == ST_DATA_XFER, "round %u: statuses %03x and %03x", round, v->status,
             l->status);
    if (round >= 3) {
      TB_CHECK(env.host.stray_b_busy == 0 && env.host.stray_r_busy == 0, "round %u: strays never sent", round);
      TB_CHECK(env.evt_count[EV_STRAY] > strays, "round %u: strays among the write errors raised no event 5", round);
    } else {
      TB_CHECK(env.evt_count[EV_STRAY] == strays, "round %u: event 5 with no stray sent", round);
    }
  }
  check_no_events(env, start, {EV_SQE_RD_ERR}, "host write errors");

  if (!co_await env.disable()) co_return;
  co_await expect_csts(env, 0, "after the controller reset");
  if (!co_await env.enable()) co_return;
  for (unsigned q = 1; q <= 2; q++)
    if (!co_await env.create_pair(q, 8)) co_return;
  Traffic t;
  t.queues = {1, 2};
  t.depth = 5;
  t.count = 30;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await expect_csts(env, 1, "after the enable");
  co_await env.drain();
}

// Stray R beats on free IDs (OKAY, poisoned, SLVERR or DECERR) and stray B
// responses with a nonzero ID arrive while real reads and writes are in
// flight, and some real reads fail on their first or last beat. Every stray
// raises event 5 and nothing else, no real command is hurt by one, and each
// failed read fails its own command only.
TB_TEST(errmix_stray_beats) {
  if (!co_await bringup(env, 2, 64)) co_return;
  struct Plan {
    std::map<uint64_t, bool> pages;  // host page, fault on its last beat
    bool last = false;
    HResp kind = HResp::POISON;
    unsigned first = 0, lasts = 0, strays_r = 0, strays_b = 0;
  };
  auto shared_plan = std::make_shared<Plan>();
  Plan* plan = shared_plan.get();
  // Only the first read of each planned page fails
  env.host.inject = [plan = shared_plan](uint64_t a) {
    auto it = plan->pages.find(a & ~4095ull);
    if (it == plan->pages.end()) return HResp::OK;
    plan->last = it->second;
    plan->pages.erase(it);
    (plan->last ? plan->lasts : plan->first)++;
    return plan->kind = any_fault();
  };
  env.host.inject_beat = [plan = shared_plan](const HostRead& r) { return plan->last ? (int)r.len : 0; };
  env.host.on_stray = [plan = shared_plan](bool r, unsigned) { (r ? plan->strays_r : plan->strays_b)++; };
  auto tr = neighbours(env, {1, 2}, 0.5);
  Events start(env);

  // Strays one at a time, each raising its own event
  bool done = false, stopped = false;
  unsigned stray_rounds = 0;
  auto strays = [](Env& env, Plan* plan, bool* done, bool* stopped, unsigned* rounds) -> Task<> {
    bool r = false;
    while (!*done && !log().failed) {
      co_await cycles(urand(200, 1500));
      r = !r;
      uint64_t events = env.evt_count[EV_STRAY];
      unsigned seen = plan->strays_r + plan->strays_b;
      env.host.stray_resp = chance(0.5) ? HResp::OK : any_fault();
      (r ? env.host.stray_r_busy : env.host.stray_b_busy)++;
      uint64_t t0 = env.now;
      co_await until([&env, plan, seen, t0] { return plan->strays_r + plan->strays_b > seen || env.now - t0 > 20000; });
      if (plan->strays_r + plan->strays_b == seen) {
        // No read was in flight to hide a stray R among
        env.host.stray_r_busy = env.host.stray_b_busy = 0;
        continue;
      }
      t0 = env.now;
      co_await until([&env, events, t0] { return env.evt_count[EV_STRAY] > events || env.now - t0 > 5000; });
      TB_CHECK(env.evt_count[EV_STRAY] > events, "stray %s among real traffic raised no event 5", r ? "R" : "B");
      (*rounds)++;
    }
    *stopped = true;
  };
  sched().spawn(strays(env, plan, &done, &stopped, &stray_rounds));

  std::vector<CmdP> victims;
  for (unsigned i = 0; i < 16 && !log().failed; i++) {
    uint64_t lba = VICTIM_LBA + 1024ull * i;
    bool write = i % 4 != 3, dsm = i % 8 == 5;
    PrpOpts o;
    o.offset = 4 * urand(0, 1023);
    // A Dataset Management range list is a data read as well
    auto v = dsm ? env.make_dsm(1, urand(0, 255), chance(0.5), o)
                 : env.make_rw(write, 1, lba, urand(write ? 8 : 24, 96) - 1, o);
    if (write) {
      // One data page, or two with one failing first and one last
      uint64_t page = v->pages[urand(0, v->pages.size() - 1)];
      plan->pages[page] = chance(0.5);
      if (i % 4 == 2 && v->pages.size() > 1) {
        uint64_t other = v->pages[0] == page ? v->pages.back() : v->pages[0];
        plan->pages[other] = !plan->pages[page];
        env.ref.bad_pages.insert(other);
      }
      env.ref.bad_pages.insert(page);
    } else {
      plan->pages[v->list_pages[0]] = chance(0.5);
      env.ref.bad_pages.insert(v->list_pages[0]);
    }
    env.submit(1 + i % 2, v);
    TB_CHECK(v->exp_status == ST_DATA_XFER, "test bug: model gives %03x", v->exp_status);
    victims.push_back(v);
    co_await cycles(urand(100, 800));
  }
  for (auto& v : victims) co_await env.wait_done(v);
  co_await until([&stray_rounds] { return stray_rounds >= 8 || log().failed; });
  done = true;
  co_await until([&stopped] { return stopped; });
  co_await stop_neighbours(env, tr);
  co_await cycles(2000);
  env.host.stray_r_busy = env.host.stray_b_busy = 0;
  std::printf(
      "FIGURE errmix_stray_beats first_beat_faults=%u last_beat_faults=%u strays_r=%u strays_b=%u stray_rounds=%u\n",
              plan->first, plan->lasts, plan->strays_r, plan->strays_b, stray_rounds);
  TB_CHECK(plan->first >= 3 && plan->lasts >= 3, "only %u first-beat and %u last-beat faults given", plan->first,
           plan->lasts);
  TB_CHECK(plan->strays_r >= 3 && plan->strays_b >= 3, "only %u stray R and %u stray B among traffic", plan->strays_r,
           plan->strays_b);
  check_no_events(env, start, {EV_SQE_RD_ERR, EV_HOST_WR_ERR}, "read faults and strays");
  co_await expect_csts(env, 1, "after read faults and strays");
  env.host.inject = nullptr;
  env.host.inject_beat = nullptr;
  env.ref.bad_pages.clear();
  co_await env.drain();
}

// Stray R beats on free IDs among real reads while the host holds ARREADY
// low, in short random stalls and in windows of 100 to 600 cycles. Reads
// granted in a window wait inside the block for their AR handshake, and a
// read is outstanding only from that handshake on, so a beat on the ID of
// such a read is a stray as well. Every stray raises event 5 and nothing
// else, and every command completes once with its own data.
TB_TEST(errmix_stray_ar_held) {
  if (!co_await bringup(env, 4, 64)) co_return;
  struct Watch {
    unsigned sent = 0, in_window = 0, ahead_of_ar = 0;
    unsigned id = 0;
    uint64_t taken = 0;
    bool open = false;  // looking for the AR of the last stray's ID
  };
  auto shared_watch = std::make_shared<Watch>();
  Watch* watch = shared_watch.get();
  env.host.on_stray = [watch = shared_watch, &env](bool r, unsigned id) {
    if (!r) return;
    watch->sent++;
    watch->in_window += env.host.hold_ar;
    watch->id = id;
    watch->taken = env.now;
  };
  auto scoreboard_ar = env.host.on_ar;
  env.host.on_ar = [scoreboard_ar, watch = shared_watch](const HostRead& r) {
    if (watch->open && r.id == watch->id && r.issued > watch->taken) {
      watch->ahead_of_ar++;
      watch->open = false;
    }
    scoreboard_ar(r);
  };
  env.host.ar_stall = Stall{0.02, 40};
  Events start(env);

  Traffic t;
  t.queues = {1, 2, 3, 4};
  t.depth = 24;
  t.count = 100000;
  t.max_blocks = 64;
  t.random_offset = true;
  auto tr = start_traffic(env, t);

  for (unsigned round = 0; round < 32 && !log().failed; round++) {
    co_await cycles(urand(100, 800));
    bool window = round % 4 != 3;
    if (window) {
      env.host.hold_ar = true;
      co_await cycles(urand(100, 600));
    }

    // One stray, then AR goes free a few cycles after it was taken. The
    // host sends it only while some read is outstanding, and with AR held
    // the reads may all have finished, so the window also ends after 1,000
    // cycles without a stray.
    uint64_t events = env.evt_count[EV_STRAY];
    unsigned seen = watch->sent;
    env.host.stray_resp = chance(0.5) ? HResp::OK : any_fault();
    env.host.stray_r_busy = 1;
    uint64_t asked = env.now;
    co_await until([&env, watch, seen, asked] { return watch->sent > seen || env.now - asked > 1000; });
    if (watch->sent > seen) co_await cycles(urand(0, 8));
    env.host.hold_ar = false;
    if (!co_await wait_for(env, [watch, seen] { return watch->sent > seen; }, 20000, "stray R beat never sent"))
      break;

    // Until AR runs dry, a read the block held back may come out on the
    // stray's ID. This counts toward the figure only.
    watch->open = true;
    uint64_t t0 = env.now;
    co_await cycles(1);
    co_await until([&env, t0] { return !env.top->m_host_arvalid_o || env.now - t0 > 5000; });
    watch->open = false;
    if (!co_await wait_for(env, [&env, events] { return env.evt_count[EV_STRAY] > events; }, 5000,
                           "stray R with ARREADY held raised no event 5"))
      break;
  }

  env.host.hold_ar = false;
  co_await stop_neighbours(env, tr);
  env.host.ar_stall = Stall{};
  env.host.on_ar = scoreboard_ar;
  env.host.on_stray = nullptr;
  std::printf("FIGURE errmix_stray_ar_held strays=%u in_window=%u ahead_of_ar=%u\n", watch->sent, watch->in_window,
              watch->ahead_of_ar);
  TB_CHECK(watch->sent == 32 && watch->in_window >= 16, "only %u strays sent, %u of them with ARREADY held",
           watch->sent, watch->in_window);
  TB_CHECK(start.since(env, EV_STRAY) == watch->sent, "%llu stray events for %u strays",
           (unsigned long long)start.since(env, EV_STRAY), watch->sent);
  check_no_events(env, start, {EV_SQE_RD_ERR, EV_HOST_WR_ERR}, "strays with ARREADY held");
  co_await expect_csts(env, 1, "after strays with ARREADY held");
  co_await env.drain();
}

// An SQE read of eight entries fails on its first beat only, or on its last
// beat only. Every entry of that read is lost, whatever beat it sat in: no
// CQE, no descriptor and no data move, with event 3 and CSTS.CFS. SQ 1 runs
// on beside it. Each round ends with a controller reset.
TB_TEST(errmix_sqe_beats) {
  struct Fault {
    bool armed = false, last = false;
    HResp kind = HResp::OK;
    unsigned first = 0, count = 0, id = 0;
    uint64_t ar = 0, beat = 0;
    uint64_t base = 0, end = 0;
    std::set<uint64_t> read_pages;  // host pages of every read since the fault was armed
  };
  auto shared_fault = std::make_shared<Fault>();
  Fault* fault = shared_fault.get();
  env.host.inject = [fault = shared_fault](uint64_t a) {
    if (!fault->armed || a < fault->base || a >= fault->end) return HResp::OK;
    fault->armed = false;
    fault->first = (a - fault->base) / 64;
    return fault->kind = any_fault();
  };
  env.host.inject_beat = [fault = shared_fault](const HostRead& r) {
    fault->count = (r.len + 1) / 2;
    fault->id = r.id;
    fault->ar = r.issued;
    return fault->last ? (int)r.len : 0;
  };
  auto scoreboard_rdone = env.host.on_rdone;
  env.host.on_rdone = [scoreboard_rdone, fault = shared_fault](const HostRead& r) {
    scoreboard_rdone(r);
    if (r.fault_at && r.addr >= fault->base && r.addr < fault->end) fault->beat = r.fault_at;
  };
  auto scoreboard_ar = env.host.on_ar;
  env.host.on_ar = [scoreboard_ar, fault = shared_fault](const HostRead& r) {
    scoreboard_ar(r);
    fault->read_pages.insert(r.addr & ~4095ull);
  };

  for (unsigned round = 0; round < 4 && !log().failed; round++) {
    if (!co_await bringup(env, 2, 64)) co_return;
    // AB 3 lets one read fetch eight entries
    co_await env.apb.write(F_ARB, 3);
    auto tr = neighbours(env, {1}, 0.5);
    Events start(env);
    co_await cycles(urand(0, 2000));

    // Eight entries behind one doorbell, and the first SQE read of SQ 2 fails
    std::vector<std::pair<unsigned, CmdP>> cmds;
    env.sq[2].hold_doorbell = true;
    for (unsigned i = 0; i < 8; i++) {
      unsigned entry = env.sq[2].tail;
      auto c = env.make_rw(i & 1, 1, VICTIM_LBA + 64ull * (8 * round + i), urand(0, 15));
      env.submit(2, c);
      cmds.push_back({entry, c});
    }
    env.sq[2].hold_doorbell = false;
    fault->base = env.sq[2].base;
    fault->end = fault->base + 64ull * env.sq[2].size;
    fault->last = round % 2;
    fault->count = 0;
    fault->read_pages.clear();
    fault->armed = true;
    env.ring_sq(2);
    auto raised = [&env, &start] { return start.since(env, EV_SQE_RD_ERR) > 0; };
    if (!co_await wait_for(env, raised, 20000, "no event 3 for a failed SQE read")) co_return;
    co_await cycles(5000);

    const char* beat = fault->last ? "last" : "first";
    unsigned lost = 0;
    for (auto& [entry, c] : cmds) {
      bool in_read = (entry + env.sq[2].size - fault->first) % env.sq[2].size < fault->count;
      if (!in_read) {
        co_await env.wait_done(c);
        continue;
      }
      lost++;
      bool moved = c->descs > 0 || env.host_bytes_to(*c) > 0;
      for (uint64_t page : c->pages) moved |= fault->read_pages.count(page) > 0;
      TB_CHECK(!c->done, "round %u: CID %u in an SQE read failed on its %s beat completed, CQE @%llu status %03x",
               round, c->cid, beat, (unsigned long long)c->completed, c->status);
      TB_CHECK(!moved, "round %u: CID %u in an SQE read failed on its %s beat moved data or reached the back end",
               round, c->cid, beat);
    }
    static const char* const KINDS[] = {"OKAY", "poisoned", "UR", "CA"};
    note("round %u: SQE read of %u entries from entry %u, ID %u, AR @%llu, %s on its %s beat @%llu", round,
         fault->count, fault->first, fault->id, (unsigned long long)fault->ar, KINDS[(int)fault->kind], beat,
         (unsigned long long)fault->beat);
    TB_CHECK(lost == fault->count && lost > 1, "round %u: %u commands in the failed read of %u entries", round, lost,
             fault->count);
    co_await expect_csts(env, 3, "after a failed SQE read");
    check_no_events(env, start, {EV_HOST_WR_ERR, EV_STRAY}, "a failed SQE read");
    co_await stop_neighbours(env, tr);
    if (!co_await env.disable()) co_return;
    co_await expect_csts(env, 0, "after the controller reset");
  }
  env.host.inject = nullptr;
  env.host.inject_beat = nullptr;
  if (!co_await bringup(env, 2, 64)) co_return;
  Traffic t;
  t.queues = {1, 2};
  t.count = 30;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

namespace {

// Clean and failing commands, at most one fault each. A failed list read or
// a media error reaches its command at once. A failed data read of a write
// does so only once every read of its chunk has returned, so it is left out
// of `prompt`.
std::vector<CmdP> fault_batch(Env& env, uint64_t lba, std::set<const Cmd*>* prompt = nullptr) {
  std::vector<CmdP> v;
  v.push_back(env.make_rw(false, 1, lba, 15));
  v.push_back(env.make_rw(true, 1, lba + 64, 23));
  auto list = env.make_rw(false, 1, lba + 128, 39);
  env.ref.bad_pages.insert(list->list_pages[0]);
  v.push_back(list);
  auto data = env.make_rw(true, 1, lba + 192, 23);
  env.ref.bad_pages.insert(data->pages[1]);
  v.push_back(data);
  env.be.media_err.insert({0, lba + 260});
  v.push_back(env.make_rw(false, 1, lba + 256, 15));
  env.be.media_err.insert({0, lba + 330});
  v.push_back(env.make_rw(true, 1, lba + 320, 15));
  if (prompt) *prompt = {list.get(), v[4].get(), v[5].get()};
  v.push_back(env.make_rw(true, 1, lba + 384, 63));
  v.push_back(env.make_write_zeroes(1, lba + 512, 31));
  v.push_back(env.make_flush(1));
  v.push_back(env.make_rw(false, 2, lba / 8 + 8, 3));
  std::shuffle(v.begin(), v.end(), rng());
  return v;
}

Task<bool> submit_all_fetched(Env& env, const std::vector<CmdP>& batch) {
  for (size_t i = 0; i < batch.size(); i++) env.submit(1 + i % 2, batch[i]);
  uint64_t t0 = env.now;
  co_await until([&env, t0] {
    return (env.sq[1].arrived_head == env.sq[1].tail && env.sq[2].arrived_head == env.sq[2].tail) ||
           env.now - t0 > 20000;
  });
  if (env.sq[1].arrived_head != env.sq[1].tail || env.sq[2].arrived_head != env.sq[2].tail) {
    fail("the batch was not fetched");
    co_return false;
  }
  co_return true;
}

}  // namespace

// Failing and clean commands are all fetched when a normal shutdown starts,
// then again when an abrupt one starts on a slow host and a slow back end.
// After a normal shutdown every command has the status the model gives.
// After an abrupt one a command may also end with Internal Error (host
// reads stopped) or with the back end's status for a cancelled chunk, but
// never with a fault of another command, and a failed list read or media
// error shown at its port well before the shutdown keeps its status. No
// error of a command sets CSTS.CFS.
TB_TEST(errmix_shutdown) {
  for (unsigned shn : {1u, 2u}) {
    if (!co_await bringup(env, 2, 64)) co_return;
    auto shared_probe = install_probe(env);
    Probe* probe = shared_probe.get();
    env.host.inject = [&env](uint64_t a) { return env.ref.bad_pages.count(a & ~4095ull) ? HResp::UR : HResp::OK; };
    Events start(env);
    if (shn == 2) {
      env.host.lat_min = 1500;
      env.host.lat_max = 3000;
      env.be.lat_min = 500;
      env.be.lat_max = 4000;
      env.be.cancel_status = CANCELLED;
    }
    std::set<const Cmd*> prompt;
    auto batch = fault_batch(env, VICTIM_LBA + 4096ull * shn, &prompt);
    probe->victims = batch;
    if (!co_await submit_all_fetched(env, batch)) co_return;
    if (shn == 2)
      for (auto& c : batch) c->any_status = true;
    uint64_t quiet = env.evt_count[EV_SHUTDOWN_QUIET];
    co_await cycles(urand(0, shn == 1 ? 400 : 4000));
    uint64_t began = env.now;
    if (shn == 1) {
      if (!co_await env.shutdown(1)) co_return;
    } else {
      uint32_t cc = co_await env.bar.read(R_CC);
      auto op = env.bar.post(R_CC, (cc & ~(3u << 14)) | 2u << 14);
      co_await until([op = op.get()] { return op->done; });
      began = op->finished;
      env.host.stop_reads_from(began);
      uint64_t t0 = env.now;
      for (;;) {
        uint32_t csts = co_await env.bar.read(R_CSTS);
        if (((csts >> 2) & 3) == 2) break;
        if (env.now - t0 > 200000) {
          fail("abrupt shutdown never completed");
          co_return;
        }
        co_await cycles(50);
      }
      TB_CHECK(env.be.cancels > 0, "abrupt shutdown sent no cancel");
    }
    const char* what = shn == 1 ? "normal shutdown" : "abrupt shutdown";
    TB_CHECK(env.evt_count[EV_SHUTDOWN_QUIET] > quiet, "%s: no event 8", what);
    unsigned own = 0, early = 0, stopped = 0, cancelled = 0;
    for (auto& c : batch) {
      TB_CHECK(c->done, "%s: CID %u opcode %02x still open at shutdown complete", what, c->cid, c->opcode());
      std::set<unsigned> allowed = {c->exp_status};
      auto& seen = probe->faults[c.get()].seen;
      bool first = prompt.count(c.get()) && !seen.empty() && seen.front().first + REACH <= began;
      early += first && shn == 2;
      if (shn == 2 && !first) allowed.insert({ST_INTERNAL, CANCELLED});
      if (c->done && !allowed.count(c->status))
        fail("%s: SQ %u CID %u opcode %02x status %03x, the model gives %03x%s", what, c->sqid, c->cid, c->opcode(),
             c->status, c->exp_status, first ? ", shown at its port before the shutdown" : "");
      own += c->status == c->exp_status;
      stopped += c->status == ST_INTERNAL && c->exp_status != ST_INTERNAL;
      cancelled += c->status == CANCELLED;
    }
    std::printf(
        "FIGURE errmix_shutdown %s: %zu commands, %u with the model's status (%u of them failed before it), %u "
        "Internal Error, %u cancelled\n",
        what, batch.size(), own, early, stopped, cancelled);
    co_await expect_csts(env, 1 | 2 << 2, what);
    check_no_events(env, start, {EV_SQE_RD_ERR, EV_HOST_WR_ERR, EV_STRAY}, what);
    if (!co_await env.disable()) co_return;
    env.host.allow_reads();
    env.host.lat_min = 200;
    env.host.lat_max = 1000;
    env.be.lat_min = 20;
    env.be.lat_max = 300;
    env.be.cancel_status = Backend::STATUS_ABORTED;
    env.ref.bad_pages.clear();
    env.be.media_err.clear();
    co_await env.drain(20000);
    if (log().failed) co_return;
    env.held_tags.clear();
  }
  if (!co_await bringup(env, 2, 64)) co_return;
  Traffic t;
  t.queues = {1, 2};
  t.count = 30;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

// The data write of a read gets an error response that returns, late,
// while a controller reset or an FLR drains, with failing commands in
// flight around it. Event 4 is raised before the reset goes quiet, CSTS
// reads 0 after the clear, and the next enable starts without CFS.
TB_TEST(errmix_reset_write_error) {
  env.host.inject = [&env](uint64_t a) { return env.ref.bad_pages.count(a & ~4095ull) ? HResp::CA : HResp::OK; };
  for (unsigned round = 0; round < 2 && !log().failed; round++) {
    if (!co_await bringup(env, 2, 64)) co_return;
    env.host.wlat_min = 2500;
    env.host.wlat_max = 3000;
    auto v = env.make_rw(false, 1, VICTIM_LBA + 8192ull * round, 15);
    const Cmd* vp = v.get();
    auto written = std::make_shared<uint64_t>(0);
    env.host.write_resp = [vp, written, &env](const HostWrite& w) -> uint8_t {
      if (*written || !uses_page(*vp, first_byte(w) & ~4095ull)) return 0;
      *written = env.now;
      return 3;
    };
    auto batch = fault_batch(env, VICTIM_LBA + 8192ull * round + 1024);
    for (size_t i = 0; i < batch.size(); i++) env.submit(1 + i % 2, batch[i]);
    env.submit(1, v);
    if (!co_await wait_for(env, [w = written.get()] { return *w != 0; }, 30000, "the read's data write never went out"))
      co_return;
    for (unsigned q = 0; q < NUM_QUEUES; q++)
      for (auto& [cid, c] : env.sq[q].out) c->any_status = true;

    bool flr = round == 1;
    uint64_t errors = env.evt_count[EV_HOST_WR_ERR], quiet = env.evt_count[EV_RESET_QUIET], began = env.now + 1;
    if (flr) {
      env.top->flr_req_i = 1;
    } else {
      uint32_t cc = co_await env.bar.read(R_CC);
      auto op = env.bar.post(R_CC, cc & ~1u);
      co_await until([op = op.get()] { return op->done; });
      began = op->finished;
    }
    // The failed write's B response is due no earlier than this
    TB_CHECK(*written + env.host.wlat_min > began, "round %u: the write error may have come before the reset", round);
    co_await until([&env, quiet] { return env.evt_count[EV_RESET_QUIET] > quiet || log().failed; });
    TB_CHECK(env.evt_count[EV_HOST_WR_ERR] > errors, "round %u: reset quiet with no event 4 for the failed write",
             round);
    TB_CHECK(env.host.writes_outstanding() == 0, "round %u: reset quiet with %zu host writes open", round,
             env.host.writes_outstanding());
    if (flr) co_await until([&env] { return env.top->flr_done_o; });
    for (;;) {
      uint32_t csts = co_await env.bar.read(R_CSTS);
      if (!(csts & 1)) {
        TB_CHECK(csts == 0, "round %u: CSTS reads %08x after the clear", round, csts);
        break;
      }
      co_await cycles(20);
    }
    env.forget_controller_state(flr);
    if (flr) {
      env.top->flr_req_i = 0;
      co_await until([&env] { return !env.top->flr_done_o; });
    }
    env.host.write_resp = nullptr;
    env.host.wlat_min = 20;
    env.host.wlat_max = 120;
    env.ref.bad_pages.clear();
    env.be.media_err.clear();
    co_await until([&env] { return env.be.idle() && env.host.idle(); });
  }
  if (!co_await bringup(env, 2, 64)) co_return;
  co_await expect_csts(env, 1, "after the enable");
  Traffic t;
  t.queues = {1, 2};
  t.count = 30;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

}  // namespace tb
