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

}  // namespace tb
