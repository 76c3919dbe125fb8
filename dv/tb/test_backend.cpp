// Back-end port of tn_cmd under load
#include "tests.h"

namespace tb {

// A 2 MiB read takes every slot to the back end, and 1,000 Flushes follow
// while the back end holds all its answers. That puts more descriptors at
// the back end than there are tags, which the descriptor count must allow.
TB_TEST(be_desc_over_tags) {
  const unsigned slots = env.be.slot_count, flushes = 1000;
  if (!co_await bringup(env, 1, 2048)) co_return;
  env.be.hold_rsp = true;
  auto read = env.submit(1, env.make_rw(false, 1, 0, 4095));
  uint64_t t0 = env.now;
  co_await until([&env, t0, slots] { return env.be.outstanding() == slots || env.now - t0 > 50000; });
  TB_CHECK(env.be.outstanding() == slots, "%zu read descriptors at the back end, expected one per slot",
           env.be.outstanding());

  std::vector<CmdP> cmds;
  for (unsigned i = 0; i < flushes; i++) cmds.push_back(env.submit(1, env.make_flush(1)));
  t0 = env.now;
  co_await until([&env, t0, slots] { return env.be.outstanding() == slots + flushes || env.now - t0 > 200000; });
  TB_CHECK(env.be.outstanding() == slots + flushes, "%zu descriptors at the back end, expected %u",
           env.be.outstanding(), slots + flushes);

  env.be.hold_rsp = false;
  co_await env.wait_done(read);
  for (auto& c : cmds) co_await env.wait_done(c);
  co_await env.drain();
}

// Flushes that find the direct queue full take the dispatch queue, and two
// of them are aborted there while the descriptor port is held. One waits in
// the sequencer with its progress entry open, the other is queued behind
// it. Both complete with Command Abort Requested and send no descriptor.
// Every Flush names its own namespace, so the testbench can tell their
// descriptors apart.
TB_TEST(abort_sequencer_flush) {
  const unsigned count = 12, first_target = 10;
  for (unsigned n = 3; n < count; n++) env.ns[n] = {true, false, 4096};
  if (!co_await bringup(env, 1, 64)) co_return;
  env.be.hold_desc = true;

  // One Flush in the direct descriptor register, eight in the direct queue,
  // one in the sequencer's descriptor register, then the two targets
  std::vector<CmdP> cmds;
  for (unsigned i = 0; i < count; i++) {
    cmds.push_back(env.make_flush(1 + i));
    co_await submit_fetched(env, 1, cmds.back());
  }
  co_await cycles(500);
  for (unsigned k = 0; k < 2; k++) {
    CmdP t = cmds[first_target + k];
    t->exp_status = ST_ABORT_REQ;
    co_await env.apb.write(f_abort_id(k), 1u << 16 | t->cid);
    co_await env.apb.write(f_abort_ctrl(k), 1);
  }
  co_await cycles(2000);
  for (unsigned k = 0; k < 2; k++)
    TB_CHECK(cmds[first_target + k]->done, "aborted Flush CID %u not complete while descriptors are held",
             cmds[first_target + k]->cid);

  env.be.hold_desc = false;
  for (auto& c : cmds) co_await env.wait_done(c);
  for (unsigned i = 0; i < count; i++)
    TB_CHECK(cmds[i]->descs == (i >= first_target ? 0u : 1u), "Flush %u (CID %u) sent %u descriptors", i,
             cmds[i]->cid, cmds[i]->descs);
  for (unsigned k = 0; k < 2; k++) {
    uint32_t st = (co_await env.apb.read(f_abort_ctrl(k))) & 7;
    TB_CHECK(st == 6, "slot %u reads %x, expected closed and aborted", k, st);
    co_await env.apb.write(f_abort_ctrl(k), 2);
  }
  co_await env.drain();
}

}  // namespace tb
