// MSI-X masks against messages queued behind the host write port
#include "tests.h"

namespace tb {

namespace {

// One message as it reached the host
struct Message {
  unsigned vector;
  uint64_t presented, aw;
  uint64_t addr;
  uint32_t data;
};
using Messages = std::shared_ptr<std::vector<Message>>;

// The reference model judges every message, and the test keeps its own list
// to count them against each mask
Messages watch_messages(Env& env) {
  auto list = std::make_shared<std::vector<Message>>();
  env.msix_ref_checks = true;
  env.msix_mask_race = true;
  env.strict_msix = false;
  env.on_msix_write = [list](unsigned v, const HostWrite& w, uint64_t addr, uint32_t data) {
    list->push_back({v, w.presented, w.aw_cycle, addr, data});
  };
  return list;
}

void unwatch(Env& env) {
  env.on_msix_write = nullptr;
  env.msix_mask_race = false;
}

// Messages with their AW handshake in cycle s or later
unsigned count_from(const std::vector<Message>& list, uint64_t s, int vector = -1) {
  unsigned n = 0;
  for (auto& m : list)
    if (m.aw >= s && (vector < 0 || m.vector == (unsigned)vector)) n++;
  return n;
}

Task<std::vector<uint32_t>> read_pba(Env& env) {
  std::vector<uint32_t> words;
  for (unsigned i = 0; i < 5; i++) words.push_back(co_await env.bar.read(0x3000 + 4 * i));
  co_return words;
}

// PBA words against the model, every vector
void check_pba(Env& env, const std::vector<uint32_t>& got, const char* when) {
  for (unsigned i = 0; i < 5; i++) {
    uint32_t want = 0;
    for (unsigned b = 0; b < 32 && 32 * i + b < NUM_QUEUES; b++)
      if (env.ref.msix.pba(32 * i + b)) want |= 1u << b;
    TB_CHECK(got[i] == want, "%s: PBA word %u reads %08x, expected %08x", when, i, got[i], want);
  }
}

void fast_peers(Env& env) {
  env.host.lat_min = 20;
  env.host.lat_max = 60;
  env.be.lat_min = env.be.lat_max = 2;
}

enum Cause { VECTOR_MASK, FUNCTION_MASK, MSIX_DISABLE };
const char* const CAUSE_NAMES[] = {"vector mask", "msix_fmask_i", "msix_en_i low"};

// Raises the mask and returns cycle S of each vector: the first cycle the B
// response of its Vector Control write is valid, or the cycle after the edge
// that samples the side band
Task<std::vector<uint64_t>> mask_on(Env& env, Cause cause, const std::vector<unsigned>& vectors) {
  std::vector<uint64_t> starts;
  if (cause != VECTOR_MASK) {
    if (cause == FUNCTION_MASK)
      env.top->msix_fmask_i = 1;
    else
      env.top->msix_en_i = 0;
    starts.assign(vectors.size(), env.now + 1);
    co_return starts;
  }
  for (unsigned v : vectors) {
    auto op = env.bar.post(0x200c + 16 * v, 1);
    co_await until([op = op.get()] { return op->done; });
    starts.push_back(op->b_valid);
  }
  co_return starts;
}

Task<> mask_off(Env& env, Cause cause, const std::vector<unsigned>& vectors) {
  if (cause == FUNCTION_MASK) {
    env.top->msix_fmask_i = 0;
  } else if (cause == MSIX_DISABLE) {
    env.top->msix_en_i = 1;
  } else {
    for (unsigned v : vectors) co_await env.bar.write(0x200c + 16 * v, 0);
  }
}

// Flushes on the queue of each vector, answered at once by the back end
std::vector<CmdP> flushes(Env& env, const std::vector<unsigned>& queues, unsigned each) {
  std::vector<CmdP> cmds;
  for (unsigned q : queues)
    for (unsigned i = 0; i < each; i++) cmds.push_back(env.submit(q, env.make_flush(1)));
  return cmds;
}

Task<> all_done(Env& env, std::vector<CmdP> cmds) {
  for (auto& c : cmds) co_await env.wait_done(c);
}

// Late messages of one mask against the specification's limits
void check_late(Env& env, const std::vector<Message>& list, const std::vector<uint64_t>& starts,
                const std::vector<unsigned>& vectors, bool by_pins, const char* what) {
  uint64_t first = *std::min_element(starts.begin(), starts.end());
  unsigned late = 0;
  for (size_t i = 0; i < vectors.size(); i++) {
    unsigned v = vectors[i];
    uint64_t s = starts[i];
    unsigned n = count_from(list, s, v);
    late += n;
    TB_CHECK(n <= MSIX_LATE_MESSAGES, "%s: vector %u sent %u messages from cycle S %" PRIu64 ", limit %u", what, v, n,
             s, MSIX_LATE_MESSAGES);
    bool open = env.awready_through(s, s + MSIX_LATE_CYCLES);
    for (auto& m : list) {
      if (m.vector != v || m.aw < s) continue;
      unsigned rank = env.aw_rank(s, m.aw);
      TB_CHECK(rank <= MSIX_LATE_HANDSHAKES, "%s: vector %u message @%" PRIu64 " is AW handshake %u from S %" PRIu64
               ", limit %u", what, v, m.aw, rank, s, MSIX_LATE_HANDSHAKES);
      TB_CHECK(!open || m.aw <= s + MSIX_LATE_CYCLES,
               "%s: vector %u message @%" PRIu64 " is S + %" PRIu64 " with AWREADY high from S, limit %llu", what, v,
               m.aw, m.aw - s, (unsigned long long)MSIX_LATE_CYCLES);
    }
  }
  unsigned total = count_from(list, first);
  if (by_pins)
    TB_CHECK(total <= MSIX_LATE_MESSAGES, "%s: %u messages in all from S %" PRIu64 ", limit %u", what, total, first,
             MSIX_LATE_MESSAGES);
  std::printf("FIGURE %s: %u late messages of the masked vectors, %u messages in all from S\n", what, late, total);
}

}  // namespace

// Four messages per vector queued behind AWREADY held low, then a mask. At
// most the late messages go out, the others end in the PBA, and the unmask
// sends one message built from the entry as it then stands. In the last
// rounds the queued messages are the releases of eight pending vectors,
// which need no CQE and so can pile up past the host write queue.
TB_TEST(msix_mask_queued) {
  const std::vector<unsigned> vectors = {1, 17, 40, 128, 2, 33, 64, 100};
  const std::vector<unsigned> first_four(vectors.begin(), vectors.begin() + 4);
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;
  for (unsigned i = 0; i < vectors.size(); i++) {
    co_await env.setup_msix(vectors[i]);
    if (!co_await env.create_pair(i + 1, 64, vectors[i])) {
      fail("creating queue pair %u on vector %u failed", i + 1, vectors[i]);
      co_return;
    }
  }
  fast_peers(env);
  auto list = watch_messages(env);

  // A busy vector also has four 16 KiB reads whose data fills the port
  struct Round {
    Cause cause;
    std::vector<unsigned> loaded, masked;
    bool rewrite;
    unsigned busy = 0;
    bool releases = false;
  };
  std::vector<Round> rounds;
  for (unsigned v : first_four) rounds.push_back({VECTOR_MASK, {v}, {v}, v != 17});
  rounds.push_back({FUNCTION_MASK, first_four, {}, true});
  rounds.push_back({MSIX_DISABLE, first_four, {}, false});
  rounds.push_back({VECTOR_MASK, first_four, {1, 40}, true});
  rounds.push_back({VECTOR_MASK, {1, 40}, {1, 40}, true, 17});
  rounds.push_back({FUNCTION_MASK, {1, 128}, {}, false, 17});
  rounds.push_back({VECTOR_MASK, vectors, vectors, true, 0, true});
  rounds.push_back({FUNCTION_MASK, vectors, {}, true, 0, true});
  rounds.push_back({MSIX_DISABLE, vectors, {}, false, 0, true});
  rounds.push_back({VECTOR_MASK, vectors, {1, 40, 64, 100}, true, 0, true});
  uint64_t lba = 0;
  auto queue_of = [&vectors](unsigned v) {
    return unsigned(std::find(vectors.begin(), vectors.end(), v) - vectors.begin() + 1);
  };

  for (size_t r = 0; r < rounds.size() && !log().failed; r++) {
    Round& round = rounds[r];
    std::vector<unsigned> queues;
    for (unsigned v : round.loaded) queues.push_back(queue_of(v));
    if (round.cause != VECTOR_MASK) round.masked = vectors;
    char what[96];
    std::snprintf(what, sizeof what, "round %zu, %s on %zu vectors%s", r, CAUSE_NAMES[round.cause],
                  round.masked.size(), round.releases ? " with releases queued" : "");

    // Load the write port, with CQEs or with releases of pending bits
    std::vector<CmdP> cmds;
    uint64_t loaded_at = env.now;
    if (round.releases) {
      for (unsigned v : round.loaded) co_await env.bar.write(0x200c + 16 * v, 1);
      cmds = flushes(env, queues, 1);
      co_await all_done(env, cmds);
      co_await cycles(200);
      auto pending = co_await read_pba(env);
      check_pba(env, pending, "before the releases");
      env.host.hold_aw = true;
      loaded_at = env.now;
      for (unsigned v : round.loaded) co_await env.bar.write(0x200c + 16 * v, 0);
      co_await cycles(50);
    } else {
      env.host.hold_aw = true;
      cmds = flushes(env, queues, 4);
      if (round.busy) {
        for (int i = 0; i < 4; i++, lba += 4)
          cmds.push_back(env.submit(queue_of(round.busy), env.make_rw(false, 2, lba, 3)));
      }
      co_await until([&env] { return env.be.idle(); });
      co_await cycles(300);
    }

    // Mask, then let the port go
    auto starts = co_await mask_on(env, round.cause, round.masked);
    co_await cycles(urand(0, 24));
    env.host.hold_aw = false;
    co_await all_done(env, cmds);
    co_await cycles(400);
    check_late(env, *list, starts, round.masked, round.cause != VECTOR_MASK, what);
    std::vector<unsigned> sending = round.loaded;
    if (round.busy) sending.push_back(round.busy);
    unsigned owed = round.releases ? 1 : 4;
    for (unsigned v : sending) {
      bool masked = std::count(round.masked.begin(), round.masked.end(), v);
      if (!masked)
        TB_CHECK(count_from(*list, loaded_at, v) == owed, "%s: unmasked vector %u sent %u messages, expected %u", what,
                 v, count_from(*list, loaded_at, v), owed);
    }
    auto pba = co_await read_pba(env);
    check_pba(env, pba, what);

    // New Message Data while masked, seen by the release
    if (round.rewrite)
      for (unsigned v : round.masked) co_await env.bar.write(0x2008 + 16 * v, 0x5a000000u | (uint32_t)r << 12 | v);

    std::map<unsigned, bool> held;
    for (unsigned v : round.masked) held[v] = env.ref.msix.pba(v);
    uint64_t before = env.now;
    co_await mask_off(env, round.cause, round.masked);
    co_await cycles(400);
    for (auto& [v, pending] : held) {
      unsigned n = count_from(*list, before, v);
      TB_CHECK(n == (pending ? 1u : 0u), "%s: unmask of vector %u sent %u messages with its PBA bit %u", what, v, n,
               pending);
    }
    pba = co_await read_pba(env);
    check_pba(env, pba, "after the unmask");
  }
  unwatch(env);
  co_await env.drain();
}

// Message Address and Data rewritten while the vector or the function is
// masked. The release goes to the new address with the new data, and after
// the late limit nothing goes to the old address. The mask meets an idle
// port, four CQEs held behind AWREADY, or the releases of eight vectors
// held behind it.
TB_TEST(msix_rewrite_masked) {
  const std::vector<unsigned> vectors = {1, 17, 40, 128, 2, 33, 64, 100};
  static const char* const LOADS[] = {"", " with CQEs queued", " with releases queued"};
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;
  for (unsigned i = 0; i < vectors.size(); i++) {
    co_await env.setup_msix(vectors[i]);
    if (!co_await env.create_pair(i + 1, 64, vectors[i])) {
      fail("creating queue pair %u on vector %u failed", i + 1, vectors[i]);
      co_return;
    }
  }
  fast_peers(env);
  auto list = watch_messages(env);

  unsigned round = 0;
  for (Cause cause : {VECTOR_MASK, FUNCTION_MASK}) {
    for (unsigned i = 0; i < 4 && !log().failed; i++) {
      for (int load = 0; load < 3 && !log().failed; load++) {
        round++;
        unsigned v = vectors[i], q = i + 1;
        char what[96];
        std::snprintf(what, sizeof what, "round %u, %s on vector %u%s", round, CAUSE_NAMES[cause], v, LOADS[load]);
        uint64_t old_addr = env.ref.msix.table[v].addr;

        // Messages queued behind the write port when the mask arrives
        std::vector<CmdP> cmds;
        if (load == 1) {
          env.host.hold_aw = true;
          cmds = flushes(env, {q}, 4);
          co_await until([&env] { return env.be.idle(); });
          co_await cycles(200);
        } else if (load == 2) {
          for (unsigned x : vectors) co_await env.bar.write(0x200c + 16 * x, 1);
          std::vector<unsigned> all_queues;
          for (unsigned k = 1; k <= vectors.size(); k++) all_queues.push_back(k);
          auto pending = flushes(env, all_queues, 1);
          co_await all_done(env, pending);
          co_await cycles(200);
          env.host.hold_aw = true;
          for (unsigned x : vectors) co_await env.bar.write(0x200c + 16 * x, 0);
          co_await cycles(50);
        }
        const std::vector<unsigned> masked = {v};
        auto starts = co_await mask_on(env, cause, masked);
        uint64_t start = starts[0];
        co_await cycles(urand(0, 16));
        env.host.hold_aw = false;
        co_await all_done(env, cmds);
        co_await cycles(200);
        check_late(env, *list, starts, masked, cause != VECTOR_MASK, what);

        // New entry, high word included, then CQEs under the mask
        uint64_t new_addr = (uint64_t)(round % 0x100) << 32 | (MSIX_BASE + 0x1000 * (round % 15 + 1) + 4 * v);
        uint32_t new_data = 0xc0000000u | round << 12 | v;
        co_await env.bar.write(0x2000 + 16 * v, (uint32_t)new_addr);
        co_await env.bar.write(0x2004 + 16 * v, (uint32_t)(new_addr >> 32));
        co_await env.bar.write(0x2008 + 16 * v, new_data);
        auto under_mask = flushes(env, {q}, 2);
        co_await all_done(env, under_mask);
        co_await cycles(200);
        auto pba = co_await read_pba(env);
        check_pba(env, pba, what);
        TB_CHECK(env.ref.msix.pba(v), "%s: model has no pending bit after CQEs under the mask", what);

        // Release, then one more CQE
        uint64_t before = env.now;
        co_await mask_off(env, cause, masked);
        co_await cycles(300);
        auto after_unmask = flushes(env, {q}, 1);
        co_await all_done(env, after_unmask);
        co_await cycles(300);
        unsigned to_new = 0;
        for (auto& m : *list) {
          if (m.vector != v || m.aw < before) continue;
          to_new += m.addr == new_addr && m.data == new_data;
        }
        TB_CHECK(to_new == 2, "%s: %u messages to the new entry after the unmask, expected the release and one more",
                 what, to_new);
        for (auto& m : *list)
          if (m.addr == old_addr && m.aw >= start && env.aw_rank(start, m.aw) > MSIX_LATE_HANDSHAKES)
            fail("%s: message to the old address %" PRIx64 " @%" PRIu64 " is AW handshake %u from S %" PRIu64, what,
                 old_addr, m.aw, env.aw_rank(start, m.aw), start);
        pba = co_await read_pba(env);
        check_pba(env, pba, "after the unmask");
      }
    }
  }
  unwatch(env);
  co_await env.drain();
}

// A message of vector 1 is masked while it waits to be handed to the host
// write queue. AWREADY is held, and the Flush CQE of SQ 1 goes into the
// queue behind a chosen fill: a CQE of a CQ without IEN, or releases of
// pending bits on vectors 2 and 3. OUTSTANDING reading 0 shows that each CQE
// was taken. The AW order after AWREADY returns shows what the queue held
// ahead of the CQE at the mask. With two messages or three writes ahead it
// could not take the message, which must then be held back in the PBA, and
// the unmask sends one release with the data written under the mask. With
// less ahead the queue may have taken it, and it then goes out late
// instead. In pulse rounds the mask is cleared again before AWREADY
// returns. The reference model judges every message and CQE.
TB_TEST(msix_mask_withdraw) {
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;
  for (unsigned q = 1; q <= 4; q++) {
    bool ien = q <= 3;
    if (ien) co_await env.setup_msix(q);
    if (!co_await env.create_cq(q, 16, ien ? q : 0, ien) || !co_await env.create_sq(q, 16, q)) {
      fail("creating queue pair %u failed", q);
      co_return;
    }
  }
  fast_peers(env);
  auto list = watch_messages(env);
  auto times = record_cqe_times(env);

  // Flushes of namespace 1 (SQ 1) and 2 (the fill) wait for the test
  auto held = std::make_shared<std::array<bool, 2>>();
  env.be.hold_if = [held](const BeDesc& d) { return d.ns < 2 && (*held)[d.ns]; };

  struct Fill {
    unsigned releases, cqes;
  };
  const Fill fills[] = {{0, 0}, {0, 1}, {1, 0}, {2, 0}};
  const Cause causes[] = {VECTOR_MASK, FUNCTION_MASK, MSIX_DISABLE};
  unsigned rounds = 0, withdrawn = 0, went_late = 0, held_back = 0, judged = 0;
  uint32_t data = 0x6100;
  char what[128];

  for (const Fill& fill : fills) {
    bool two_messages = fill.releases >= HOST_WRITE_QUEUE_MESSAGES;
    for (int c = 0; c < 4 && !log().failed; c++) {
      // A pulse is judged only where the message cannot have been taken,
      // because one taken before the mask carries the old data
      bool pulse = c == 3;
      if (pulse && !two_messages) continue;
      Cause cause = pulse ? VECTOR_MASK : causes[c];
      for (bool slow : {false, true}) {
        if (log().failed) break;
        rounds++;
        unsigned wait = slow ? urand(40, 200) : urand(0, 8);
        std::snprintf(what, sizeof what, "%u releases and %u CQEs ahead, %s%s, %u cycles after the CQE",
                      fill.releases, fill.cqes, CAUSE_NAMES[cause], pulse ? " pulse" : "", wait);
        uint64_t round_start = env.now;

        // Pending bits for the releases
        std::vector<unsigned> releasing;
        for (unsigned v = 2; v < 2 + fill.releases; v++) releasing.push_back(v);
        std::vector<CmdP> pending_cqes;
        for (unsigned v : releasing) {
          co_await env.bar.write(0x200c + 16 * v, 1);
          pending_cqes.push_back(env.submit(v, env.make_flush(3)));
        }
        co_await all_done(env, pending_cqes);
        co_await cycles(100);

        // SQ 1 and the fill at the back end, answers held
        (*held)[0] = (*held)[1] = true;
        uint64_t descs = env.be.descs;
        auto x = env.submit(1, env.make_flush(1));
        std::vector<CmdP> fillers;
        for (unsigned i = 0; i < fill.cqes; i++) fillers.push_back(env.submit(4, env.make_flush(2)));
        uint64_t want = descs + 1 + fill.cqes;
        co_await until([&env, want] { return env.be.descs >= want; });
        co_await cycles(20);

        // The write queue is filled in order behind AWREADY held low
        env.host.hold_aw = true;
        co_await cycles(4);
        uint64_t held_from = env.now;
        for (unsigned v : releasing) {
          co_await env.bar.write(0x200c + 16 * v, 0);
          co_await cycles(40);
        }
        (*held)[1] = false;
        if (fill.cqes && !co_await outstanding_zero(env, 4, 2000, what)) co_return;
        co_await cycles(40);
        (*held)[0] = false;
        uint64_t zero = co_await outstanding_zero(env, 1, 2000, what);
        if (!zero) co_return;

        // Mask while the message waits, or pulse the mask with new data
        co_await cycles(wait);
        std::vector<unsigned> masked = {1};
        if (cause != VECTOR_MASK) masked = {1, 2, 3};
        auto starts = co_await mask_on(env, cause, masked);
        if (pulse) {
          co_await env.bar.write(0x2008 + 16, ++data);
          co_await env.bar.write(0x200c + 16, 0);
        }
        co_await cycles(urand(0, 24));
        uint64_t let_go = env.now;
        TB_CHECK(env.aw_rank(held_from, let_go) == 0, "%s: test bug, AW handshake while AWREADY was held", what);
        env.host.hold_aw = false;
        co_await env.wait_done(x);
        co_await all_done(env, fillers);
        co_await cycles(300);
        std::vector<CmdP> judged_cmds = fillers;
        judged_cmds.push_back(x);
        judged += judge_after_zero(env, times, judged_cmds, zero, what).first;
        if (!pulse) check_late(env, *list, starts, masked, cause != VECTOR_MASK, what);

        // What the queue held ahead of the CQE, which it took before the mask
        auto it = times->find(x.get());
        if (it == times->end()) {
          fail("%s: no CQE seen for SQ 1", what);
          co_return;
        }
        unsigned writes_ahead = env.aw_rank(let_go, it->second) - 1;
        unsigned messages_ahead = 0;
        for (auto& m : *list) messages_ahead += m.aw >= let_go && m.aw < it->second;
        bool no_room = writes_ahead + 1 >= HOST_WRITE_QUEUE || messages_ahead >= HOST_WRITE_QUEUE_MESSAGES;
        TB_CHECK(!pulse || no_room, "%s: %u writes and %u messages ahead of the CQE, expected two releases", what,
                 writes_ahead, messages_ahead);

        // Sent or held, and held when the queue could not take it
        unsigned sent = count_from(*list, round_start, 1);
        auto pba = co_await read_pba(env);
        check_pba(env, pba, what);
        bool pending = (pba[0] >> 1) & 1;
        if (pulse) {
          TB_CHECK(sent == 1 && !pending, "%s: %u messages of vector 1 and PBA bit %u after the pulse", what, sent,
                   pending);
          for (auto& m : *list)
            if (m.vector == 1 && m.aw >= round_start)
              TB_CHECK(m.data == data, "%s: vector 1 message carries data %x, the pulse wrote %x", what, m.data, data);
          withdrawn++;
        } else {
          TB_CHECK(sent + pending == 1, "%s: %u messages of vector 1 and PBA bit %u for one CQE", what, sent, pending);
          if (no_room)
            TB_CHECK(!sent && pending,
                     "%s: %u writes and %u messages waited ahead of the CQE, yet %u messages went out and PBA bit %u",
                     what, writes_ahead, messages_ahead, sent, pending);
          (no_room ? withdrawn : pending ? held_back : went_late)++;

          // New data under the mask, then one release carrying it
          co_await env.bar.write(0x2008 + 16, ++data);
          uint64_t unmask = env.now;
          co_await mask_off(env, cause, masked);
          co_await cycles(300);
          unsigned released = count_from(*list, unmask, 1);
          TB_CHECK(released == (pending ? 1u : 0u), "%s: unmask sent %u messages with PBA bit %u", what, released,
                   pending);
          for (auto& m : *list)
            if (m.vector == 1 && m.aw >= unmask)
              TB_CHECK(m.data == data, "%s: release of vector 1 carries data %x, the entry holds %x", what, m.data,
                       data);
        }
        TB_CHECK(count_from(*list, round_start, 1) == 1, "%s: %u messages of vector 1 for one CQE", what,
                 count_from(*list, round_start, 1));
        for (unsigned v : releasing)
          TB_CHECK(count_from(*list, round_start, v) == 1, "%s: vector %u sent %u messages for its pending bit", what,
                   v, count_from(*list, round_start, v));
        pba = co_await read_pba(env);
        check_pba(env, pba, "after the round");
        TB_CHECK(!(pba[0] & 0xe), "%s: PBA %08x after every vector can signal", what, pba[0]);
      }
    }
  }

  // Rounds in which the message had to be held back are what this test is for
  TB_CHECK(withdrawn > 0, "no round had the message wait with the write queue full");
  std::printf("FIGURE msix_mask_withdraw %u rounds: %u held with no room, %u went late and %u held with room; %u "
              "CQEs judged after OUTSTANDING read 0\n",
              rounds, withdrawn, went_late, held_back, judged);
  env.be.hold_if = nullptr;
  env.on_cqe_seen = nullptr;
  unwatch(env);
  co_await env.drain();
}

}  // namespace tb
