// MSI-X vectors at the table edges, pending bits across resets, and Abort slots
#include "tests.h"

namespace tb {

static uint32_t msix_word(unsigned v, unsigned w) { return 0x2000 + 16 * v + 4 * w; }

static Task<std::vector<uint32_t>> pba_words(Env& env) {
  std::vector<uint32_t> w;
  for (unsigned i = 0; i < 5; i++) w.push_back(co_await env.bar.read(0x3000 + 4 * i));
  co_return w;
}

static std::vector<uint32_t> pba_of(const std::vector<unsigned>& vectors) {
  std::vector<uint32_t> w(5, 0);
  for (unsigned v : vectors) w[v / 32] |= 1u << (v % 32);
  return w;
}

static void check_pba(const std::vector<uint32_t>& got, const std::vector<uint32_t>& want, const char* when) {
  for (unsigned i = 0; i < 5; i++)
    TB_CHECK(got[i] == want[i], "%s: PBA word %u reads %08x, expected %08x", when, i, got[i], want[i]);
}

// Vectors on both sides of each PBA word boundary and the last vector
TB_TEST(msix_vector_edges) {
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;
  const std::vector<unsigned> vectors = {31, 32, 127, 128};
  for (unsigned i = 0; i < vectors.size(); i++) {
    co_await env.setup_msix(vectors[i]);
    if (!co_await env.create_pair(i + 1, 32, vectors[i])) {
      fail("creating queue pair %u on vector %u failed", i + 1, vectors[i]);
      co_return;
    }
  }

  // Message Address [1:0] and Vector Control [31:1] read as zero, and the
  // PBA ignores writes
  co_await env.bar.write(msix_word(40, 0), 0xfee01237u);
  uint32_t addr = co_await env.bar.read(msix_word(40, 0));
  TB_CHECK(addr == 0xfee01234u, "Message Address low written fee01237 reads %08x", addr);
  co_await env.bar.write(msix_word(40, 3), 0xffffffffu);
  uint32_t vctl = co_await env.bar.read(msix_word(40, 3));
  TB_CHECK(vctl == 1, "Vector Control written ffffffff reads %08x", vctl);
  for (unsigned i = 0; i < 5; i++) co_await env.bar.write(0x3000 + 4 * i, 0xffffffffu);
  {
    auto pba = co_await pba_words(env);
    check_pba(pba, pba_of({}), "after writes to the PBA");
  }

  // Masked vectors hold their messages in the right PBA bit, several CQEs
  // of one vector in one bit
  for (unsigned v : vectors) co_await env.bar.write(msix_word(v, 3), 1);
  std::vector<uint64_t> sent;
  for (unsigned v : vectors) sent.push_back(env.msix_count[v]);
  {
    std::vector<CmdP> cmds;
    for (unsigned i = 0; i < vectors.size(); i++)
      for (unsigned k = 0; k < (i == 0 ? 3u : 1u); k++)
        cmds.push_back(env.submit(i + 1, env.make_rw(false, 1, 4096 * i + 8 * k, 0)));
    for (auto& c : cmds) co_await env.wait_done(c);
  }
  co_await cycles(300);
  {
    auto pba = co_await pba_words(env);
    check_pba(pba, pba_of(vectors), "four vectors masked");
  }
  for (unsigned i = 0; i < vectors.size(); i++)
    TB_CHECK(env.msix_count[vectors[i]] == sent[i], "message on masked vector %u", vectors[i]);

  // The held message of vector 32 carries the data written while masked
  co_await env.bar.write(msix_word(32, 2), 0x5a5a0020u);
  env.msix_data[32] = 0x5a5a0020u;

  // Unmasked one at a time, each sends one message and clears its bit only
  std::vector<unsigned> still = vectors;
  for (unsigned i = 0; i < vectors.size(); i++) {
    unsigned v = vectors[i];
    co_await env.bar.write(msix_word(v, 3), 0);
    co_await cycles(300);
    TB_CHECK(env.msix_count[v] == sent[i] + 1, "unmask of vector %u sent %llu messages", v,
             (unsigned long long)(env.msix_count[v] - sent[i]));
    still.erase(still.begin());
    auto pba = co_await pba_words(env);
    check_pba(pba, pba_of(still), "after an unmask");
  }

  // The function mask holds every vector, and its release sends one each
  env.top->msix_fmask_i = 1;
  for (unsigned i = 0; i < vectors.size(); i++) sent[i] = env.msix_count[vectors[i]];
  {
    std::vector<CmdP> cmds;
    for (unsigned i = 0; i < vectors.size(); i++)
      for (unsigned k = 0; k < 2; k++) cmds.push_back(env.submit(i + 1, env.make_rw(false, 1, 65536 + 4096 * i + 8 * k, 0)));
    for (auto& c : cmds) co_await env.wait_done(c);
  }
  co_await cycles(300);
  {
    auto pba = co_await pba_words(env);
    check_pba(pba, pba_of(vectors), "function masked");
  }
  env.top->msix_fmask_i = 0;
  co_await cycles(500);
  for (unsigned i = 0; i < vectors.size(); i++)
    TB_CHECK(env.msix_count[vectors[i]] == sent[i] + 1, "function unmask sent %llu messages on vector %u",
             (unsigned long long)(env.msix_count[vectors[i]] - sent[i]), vectors[i]);
  {
    auto pba = co_await pba_words(env);
    check_pba(pba, pba_of({}), "after the function unmask");
  }
  co_await env.drain();
}

// A controller reset keeps the table, the masks and the PBA; an FLR masks
// every vector and clears the PBA
TB_TEST(msix_pba_reset) {
  if (!co_await bringup(env, 1, 32)) co_return;
  co_await env.bar.write(msix_word(1, 3), 1);
  co_await env.bar.write(msix_word(1, 2), 0x77770001u);
  env.msix_data[1] = 0x77770001u;
  uint64_t sent = env.msix_count[1];
  {
    auto c = env.submit(1, env.make_rw(false, 1, 0, 7));
    co_await env.wait_done(c);
  }
  co_await cycles(300);
  {
    auto pba = co_await pba_words(env);
    check_pba(pba, pba_of({1}), "vector 1 masked");
  }

  if (!co_await env.disable()) co_return;
  {
    auto pba = co_await pba_words(env);
    check_pba(pba, pba_of({1}), "after a controller reset");
  }
  uint32_t words[4];
  for (unsigned w = 0; w < 4; w++) words[w] = co_await env.bar.read(msix_word(1, w));
  TB_CHECK(words[0] == (uint32_t)(MSIX_BASE + 4) && words[1] == 0 && words[2] == 0x77770001u && words[3] == 1,
           "vector 1 entry reads %08x %08x %08x %08x after a controller reset", words[0], words[1], words[2], words[3]);

  // The held message is still owed, and goes out on unmask after re-enable
  env.msix_held[1] = true;
  if (!co_await env.enable()) co_return;
  if (!co_await env.create_pair(1, 32)) co_return;
  co_await cycles(200);
  TB_CHECK(env.msix_count[1] == sent, "message on vector 1 before its unmask");
  co_await env.bar.write(msix_word(1, 3), 0);
  co_await cycles(300);
  TB_CHECK(env.msix_count[1] == sent + 1, "unmask after a controller reset sent %llu messages",
           (unsigned long long)(env.msix_count[1] - sent));
  {
    auto pba = co_await pba_words(env);
    check_pba(pba, pba_of({}), "after the unmask");
  }

  // Pending again, then an FLR
  co_await env.bar.write(msix_word(1, 3), 1);
  co_await env.bar.write(msix_word(128, 3), 0);
  {
    auto c = env.submit(1, env.make_rw(false, 1, 64, 7));
    co_await env.wait_done(c);
  }
  co_await cycles(300);
  env.top->flr_req_i = 1;
  uint64_t t0 = env.now;
  co_await until([&env, t0] { return env.top->flr_done_o || env.now - t0 > 100000; });
  if (!env.top->flr_done_o) {
    fail("flr_done_o did not rise");
    co_return;
  }
  env.forget_controller_state(true);
  {
    auto pba = co_await pba_words(env);
    check_pba(pba, pba_of({}), "after an FLR");
  }
  for (unsigned v : {0u, 1u, 2u, 64u, 128u}) {
    uint32_t vctl = co_await env.bar.read(msix_word(v, 3));
    TB_CHECK(vctl == 1, "vector %u control reads %08x after an FLR", v, vctl);
  }
  env.top->flr_req_i = 0;
  co_await until([&env] { return !env.top->flr_done_o; });
  co_await until([&env] { return env.be.idle() && env.host.idle(); });
  if (!co_await bringup(env, 1, 32)) co_return;
  {
    auto c = env.submit(1, env.make_rw(false, 1, 128, 7));
    co_await env.wait_done(c);
  }
  co_await env.drain();
}

// ABORT_CTRL: armed [0], closed [1], aborted [2]
static Task<uint32_t> slot_state(Env& env, unsigned s) {
  uint32_t v = co_await env.apb.read(f_abort_ctrl(s));
  co_return v;
}

// Writes ABORT_CTRL or ABORT_ID, then checks what the word reads
static Task<> slot_write(Env& env, uint32_t addr, uint32_t value, uint32_t want, const char* what) {
  co_await env.apb.write(addr, value);
  uint32_t got = co_await env.apb.read(addr);
  TB_CHECK(got == want, "%s: %04x written %x reads %x, expected %x", what, addr, value, got, want);
}

// Slot states written directly, on a slot the firmware model leaves alone
TB_TEST(abort_slot_states) {
  if (!co_await bringup(env, 1, 64)) co_return;
  const unsigned s = 3;
  uint32_t st = co_await slot_state(env, s);
  TB_CHECK(st == 0, "idle slot reads %x", st);
  co_await env.apb.write(f_abort_id(s), 1u << 16 | 0x33);
  uint32_t id = co_await env.apb.read(f_abort_id(s));
  TB_CHECK(id == (1u << 16 | 0x33), "ABORT_ID reads %08x on an idle slot", id);

  // Armed with no I/O command in flight, the slot closes at once
  uint64_t closed = env.evt_count[EV_ABORT_CLOSED];
  co_await env.apb.write(f_abort_ctrl(s), 1);
  co_await cycles(100);
  st = co_await slot_state(env, s);
  TB_CHECK(st == 2, "slot armed with nothing in flight reads %x, expected closed", st);
  co_await cycles(200);
  TB_CHECK(env.evt_count[EV_ABORT_CLOSED] == closed + 1, "%llu Abort closed events",
           (unsigned long long)(env.evt_count[EV_ABORT_CLOSED] - closed));

  // A closed slot ignores arm alone, takes ABORT_ID, and release idles it
  co_await slot_write(env, f_abort_ctrl(s), 1, 2, "closed slot");
  co_await slot_write(env, f_abort_id(s), 1u << 16 | 0x44, 1u << 16 | 0x44, "closed slot");
  co_await slot_write(env, f_abort_ctrl(s), 2, 0, "closed slot");

  // Armed while a command is in flight; ABORT_ID, release and arm are then
  // ignored
  env.be.hold_rsp = true;
  uint64_t descs = env.be.descs;
  auto slow = env.submit(1, env.make_rw(false, 1, 0, 7));
  co_await until([&env, descs] { return env.be.descs > descs; });
  co_await slot_write(env, f_abort_ctrl(s), 1, 1, "idle slot with a command in flight");
  co_await slot_write(env, f_abort_id(s), 1u << 16 | 0x55, 1u << 16 | 0x44, "armed slot");
  for (uint32_t w : {2u, 1u, 3u}) co_await slot_write(env, f_abort_ctrl(s), w, 1, "armed slot");

  // The counted command completes normally and the slot closes unaborted
  closed = env.evt_count[EV_ABORT_CLOSED];
  env.be.hold_rsp = false;
  co_await env.wait_done(slow);
  co_await cycles(300);
  st = co_await slot_state(env, s);
  TB_CHECK(st == 2, "slot reads %x after its counted command completed", st);
  TB_CHECK(env.evt_count[EV_ABORT_CLOSED] == closed + 1, "%llu Abort closed events at the close",
           (unsigned long long)(env.evt_count[EV_ABORT_CLOSED] - closed));

  // Arm and release in one write re-arms a closed slot
  env.be.hold_rsp = true;
  descs = env.be.descs;
  auto held = env.submit(1, env.make_rw(false, 1, 64, 7));
  co_await until([&env, descs] { return env.be.descs > descs; });
  co_await slot_write(env, f_abort_ctrl(s), 3, 1, "closed slot with a command in flight");

  // A controller reset idles the slot and keeps ABORT_ID
  held->any_status = true;
  uint32_t cc = co_await env.bar.read(R_CC);
  uint64_t cancels = env.be.cancels;
  auto op = env.bar.post(R_CC, cc & ~1u);
  co_await until([&env, cancels] { return env.be.cancels > cancels; });
  env.be.hold_rsp = false;
  for (;;) {
    uint32_t csts = co_await env.bar.read(R_CSTS);
    if (!(csts & 1)) break;
    if (env.now - op->accepted > 100000) {
      fail("CSTS.RDY still set long after CC.EN cleared");
      co_return;
    }
    co_await cycles(50);
  }
  env.forget_controller_state(false);
  st = co_await slot_state(env, s);
  TB_CHECK(st == 0, "slot reads %x after a controller reset", st);
  id = co_await env.apb.read(f_abort_id(s));
  TB_CHECK(id == (1u << 16 | 0x44), "ABORT_ID reads %08x after a controller reset", id);
  co_await until([&env] { return env.be.idle() && env.host.idle(); });
  if (!co_await bringup(env, 1, 64)) co_return;
  {
    auto c = env.submit(1, env.make_rw(false, 1, 8, 7));
    co_await env.wait_done(c);
  }
  co_await env.drain();
}

// A command fetched after its slot was armed is not counted, so it is not
// aborted, even with a matching SQID and CID and chunks left to dispatch
TB_TEST(abort_after_arm) {
  if (!co_await bringup(env, 1, 64)) co_return;
  const unsigned s = 3;

  // An older command with a long back-end time keeps the slot armed
  env.be.lat_min = env.be.lat_max = 80000;
  uint64_t descs = env.be.descs;
  auto older = env.submit(1, env.make_rw(false, 1, 0, 0));
  co_await until([&env, descs] { return env.be.descs > descs; });
  env.be.lat_min = 20;
  env.be.lat_max = 300;

  auto target = env.submit(1, env.make_rw(false, 1, 4096, 511), false);
  co_await env.apb.write(f_abort_id(s), 1u << 16 | target->cid);
  co_await env.apb.write(f_abort_ctrl(s), 1);
  uint32_t st = co_await slot_state(env, s);
  TB_CHECK(st == 1, "slot reads %x after arming with a command in flight", st);
  env.ring_sq(1);
  co_await env.wait_done(target);
  TB_CHECK(!older->done, "test bug: the older command finished before the target");
  st = co_await slot_state(env, s);
  TB_CHECK(st == 1, "slot reads %x after a command fetched later completed, expected still armed", st);

  // Also a short command with the same CID, reused after the target
  env.sq[1].next_cid = target->cid - 1;
  auto again = env.submit(1, env.make_flush(1));
  TB_CHECK(again->cid == target->cid, "test could not reuse CID %u", target->cid);
  co_await env.wait_done(again);

  co_await env.wait_done(older);
  co_await cycles(300);
  st = co_await slot_state(env, s);
  TB_CHECK(st == 2, "slot reads %x once its counted command completed, expected closed and not aborted", st);
  co_await env.apb.write(f_abort_ctrl(s), 2);
  co_await env.drain();
}

// Six Abort commands for six 2 MiB reads, more than there are slots. Each
// target and each Abort is fetched before the next is submitted, so the
// first target is the one with chunks at the back end and the firmware model
// arms slots in submission order.
TB_TEST(abort_many) {
  if (!co_await bringup(env, 1, 64)) co_return;
  env.be.hold_rsp = true;
  std::vector<CmdP> targets;
  for (unsigned i = 0; i < 6; i++) {
    targets.push_back(env.make_rw(false, 1, 8192ull * i, 4095));
    co_await submit_fetched(env, 1, targets.back());
  }
  co_await until([&env] { return env.be.outstanding() > 0; });
  co_await cycles(500);
  std::vector<CmdP> aborts;
  for (auto& t : targets) {
    auto a = env.new_cmd(0x08);
    a->dw[10] = t->sqid | (uint32_t)t->cid << 16;
    a->check_dw0 = true;
    a->exp_dw0 = 0;
    t->exp_status = ST_ABORT_REQ;
    t->expect.clear();
    aborts.push_back(a);
    co_await submit_fetched(env, 0, a);
    co_await cycles(100);
  }
  co_await cycles(3000);
  env.be.hold_rsp = false;
  for (auto& a : aborts) co_await env.wait_done(a);
  for (auto& t : targets) co_await env.wait_done(t);

  // Nothing moves for a chunk that was never dispatched
  for (auto& t : targets) {
    uint64_t bytes = env.host_bytes_to(*t);
    TB_CHECK(t->descs < 512 && bytes <= 4096ull * t->descs, "aborted CID %u sent %u descriptors and %llu bytes",
             t->cid, t->descs, (unsigned long long)bytes);
  }
  co_await cycles(300);
  for (unsigned s = 0; s < 4; s++) {
    uint32_t st = co_await slot_state(env, s);
    TB_CHECK(st == 0, "slot %u reads %x after the firmware released it", s, st);
  }
  Traffic t;
  t.depth = 8;
  t.count = 30;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

// An Abort names SQID and CID, so a command with the same CID on another
// SQ is left alone, whichever of the two is ahead in dispatch
TB_TEST(abort_same_cid_other_sq) {
  if (!co_await bringup(env, 2, 64)) co_return;
  const unsigned s = 3;
  for (unsigned round = 0; round < 2; round++) {
    unsigned first = round ? 2 : 1, second = round ? 1 : 2, cid = 0x40 + 0x10 * round;
    env.be.hold_rsp = true;
    env.sq[first].next_cid = cid - 1;
    env.sq[second].next_cid = cid - 1;
    auto ahead = env.make_rw(false, 1, 16384ull * round, 4095);
    auto behind = env.make_rw(false, 1, 16384ull * round + 8192, 4095);
    co_await submit_fetched(env, first, ahead);
    co_await submit_fetched(env, second, behind);
    TB_CHECK(ahead->cid == cid && behind->cid == cid, "test bug: CIDs %u and %u, wanted %u", ahead->cid, behind->cid,
             cid);
    co_await until([&env] { return env.be.outstanding() > 0; });
    co_await cycles(500);

    // Round 0 aborts the one behind, round 1 the one ahead
    CmdP target = round ? ahead : behind;
    target->exp_status = ST_ABORT_REQ;
    target->expect.clear();
    co_await env.apb.write(f_abort_id(s), target->sqid << 16 | cid);
    co_await env.apb.write(f_abort_ctrl(s), 1);
    co_await cycles(3000);
    env.be.hold_rsp = false;
    co_await env.wait_done(ahead);
    co_await env.wait_done(behind);
    co_await cycles(200);
    uint32_t st = co_await slot_state(env, s);
    TB_CHECK(st == 6, "round %u: slot reads %x, expected closed and aborted", round, st);
    co_await env.apb.write(f_abort_ctrl(s), 2);
  }
  co_await env.drain();
}

// Dataset Management queued behind a read that waits for slots, and Flush and
// Write Zeroes behind a held descriptor port, each aborted through its own
// slot before it is dispatched
TB_TEST(abort_single_descriptor) {
  if (!co_await bringup(env, 1, 64)) co_return;
  env.be.hold_rsp = true;
  auto head = env.make_rw(false, 1, 0, 2047);
  co_await submit_fetched(env, 1, head);
  co_await until([&env] { return env.be.outstanding() > 0; });

  // Flush and Write Zeroes leave on their own path and pass the stalled
  // read, so hold the descriptor port. A Flush of every namespace then sits
  // in the direct descriptor register, committed, and the targets queue
  // behind it. Its namespace keeps its descriptor apart from the target's.
  env.be.hold_desc = true;
  auto filler = env.make_flush(0xffffffffu);
  co_await submit_fetched(env, 1, filler);
  co_await cycles(50);
  std::vector<CmdP> targets = {env.make_flush(1), env.make_write_zeroes(1, 1ull << 20, 63), env.make_dsm(1, 15, true)};
  for (auto& t : targets) co_await submit_fetched(env, 1, t);
  co_await cycles(500);
  for (unsigned i = 0; i < targets.size(); i++) {
    CmdP t = targets[i];
    t->exp_status = ST_ABORT_REQ;
    co_await env.apb.write(f_abort_id(i + 1), 1u << 16 | t->cid);
    co_await env.apb.write(f_abort_ctrl(i + 1), 1);
  }
  co_await cycles(3000);
  env.be.hold_desc = false;
  env.be.hold_rsp = false;
  co_await env.wait_done(head);
  co_await env.wait_done(filler);
  TB_CHECK(filler->descs == 1, "the Flush ahead of the targets sent %u descriptors", filler->descs);
  for (auto& t : targets) co_await env.wait_done(t);
  for (unsigned i = 0; i < targets.size(); i++) {
    TB_CHECK(targets[i]->descs == 0, "aborted opcode %02x sent %u descriptors", targets[i]->opcode(), targets[i]->descs);
    uint32_t st = co_await slot_state(env, i + 1);
    TB_CHECK(st == 6, "slot %u reads %x, expected closed and aborted", i + 1, st);
    co_await env.apb.write(f_abort_ctrl(i + 1), 2);
  }
  co_await env.drain();
}

}  // namespace tb
