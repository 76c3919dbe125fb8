// Data path: transfer sizes, PRP layouts, host errors and back-pressure
#include "tests.h"

namespace tb {

// Write then read back, checking both against the model
static Task<> write_read(Env& env, unsigned q, unsigned nsid, uint64_t lba, unsigned nlb, PrpOpts o) {
  {
    auto cmd = env.submit(q, env.make_rw(true, nsid, lba, nlb, o));
    co_await env.wait_done(cmd);
  }
  {
    auto cmd = env.submit(q, env.make_rw(false, nsid, lba, nlb, o));
    co_await env.wait_done(cmd);
  }
}

TB_TEST(data_sizes) {
  if (!co_await bringup(env, 4, 64)) co_return;
  std::vector<CmdP> writes;
  uint64_t lba = 0;
  struct Item {
    uint64_t lba;
    unsigned nlb;
    PrpOpts o;
  };
  std::vector<Item> items;
  for (unsigned blocks = 1; blocks <= 16; blocks++) {
    for (unsigned offset : {0u, 4u, 512u, 2044u, 4092u}) {
      if (offset + 512 * blocks > 8192) continue;
      PrpOpts o;
      o.offset = offset;
      items.push_back({lba, blocks - 1, o});
      lba += 32;
    }
  }
  for (size_t i = 0; i < items.size(); i++)
    writes.push_back(env.submit(1 + i % 4, env.make_rw(true, 1, items[i].lba, items[i].nlb, items[i].o)));
  for (auto& c : writes) co_await env.wait_done(c);
  std::vector<CmdP> reads;
  for (size_t i = 0; i < items.size(); i++) {
    PrpOpts o = items[items.size() - 1 - i].o;
    if (items[i].nlb * 512 + 512 + o.offset > 8192) o = items[i].o;
    reads.push_back(env.submit(1 + i % 4, env.make_rw(false, 1, items[i].lba, items[i].nlb, o)));
  }
  for (auto& c : reads) co_await env.wait_done(c);
  for (unsigned blocks : {1u, 2u}) {
    PrpOpts o;
    o.offset = 4 * urand(0, 1023);
    co_await write_read(env, 1, 2, 500 + blocks, blocks - 1, o);
  }
  co_await env.drain();
}

TB_TEST(prp_list_chain) {
  if (!co_await bringup(env, 1, 64)) co_return;
  struct Case {
    unsigned blocks, offset, list_offset;
  };
  // PRP1 ending mid-page, and list pages whose end falls inside the list
  const Case cases[] = {{128, 0x800, 4096 - 40}, {256, 0, 0},       {4096, 0xc00, 0},
                        {4096, 0, 2048},         {64, 0x204, 4088}, {2048, 0x10, 4096 - 16}};
  uint64_t lba = 0;
  for (const Case& k : cases) {
    PrpOpts o;
    o.offset = k.offset;
    o.list_offset = k.list_offset;
    co_await write_read(env, 1, 1, lba, k.blocks - 1, o);
    lba += 8192;
  }
  // Several long lists in flight together
  std::vector<CmdP> cmds;
  for (int i = 0; i < 8; i++) {
    PrpOpts o;
    o.offset = 4 * urand(0, 1023);
    o.list_offset = 8 * urand(0, 511);
    cmds.push_back(env.submit(1, env.make_rw(i & 1, 1, 100000 + 4096 * i, urand(16, 1024) - 1, o)));
  }
  for (auto& c : cmds) co_await env.wait_done(c);
  co_await env.drain();
}

// One command fails on a host completion error while others run
static Task<> host_error(Env& env, HResp kind) {
  if (!co_await bringup(env, 2, 64)) co_return;
  env.host.inject = [&env, kind](uint64_t a) { return env.ref.bad_pages.count(a & ~4095ull) ? kind : HResp::OK; };
  Traffic t;
  t.queues = {2};
  t.depth = 8;
  t.count = 60;
  t.max_blocks = 64;
  auto tr = start_traffic(env, t);
  co_await cycles(2000);

  // Data read of a write, list read of a read, and a 2 MiB write whose
  // list reads are still out when its data read fails
  auto w = env.make_rw(true, 1, 1ull << 23, 63);
  env.ref.bad_pages.insert(w->pages[2]);
  auto r = env.make_rw(false, 1, (1ull << 23) + 128, 255);
  env.ref.bad_pages.insert(r->list_pages[0]);
  auto big = env.make_rw(true, 1, (1ull << 23) + 8192, 4095);
  env.ref.bad_pages.insert(big->pages[1]);
  for (auto& c : {w, r, big}) {
    env.submit(1, c);
    co_await cycles(urand(0, 200));
  }
  for (auto& c : {w, r, big}) co_await env.wait_done(c);
  env.ref.bad_pages.clear();
  for (int i = 0; i < 4; i++) {
    auto cmd = env.submit(1, env.make_rw(i & 1, 1, (1ull << 23) + 64 * i, 63));
    co_await env.wait_done(cmd);
  }
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

TB_TEST(host_err_poison) { co_await host_error(env, HResp::POISON); }
TB_TEST(host_err_ur) { co_await host_error(env, HResp::UR); }
TB_TEST(host_err_ca) { co_await host_error(env, HResp::CA); }

TB_TEST(host_write_error) {
  if (!co_await bringup(env, 1, 32)) co_return;
  {
    auto c = env.submit(1, env.make_rw(false, 1, 0, 7));
    co_await env.wait_done(c);
  }
  co_await cycles(500);
  // The next host write, the data of this read, gets an error response
  env.host.bresp_err_next = 1;
  {
    auto c = env.submit(1, env.make_rw(false, 1, 64, 7));
    c->any_status = true;
    co_await env.wait_done(c);
  }
  co_await cycles(1000);
  uint32_t csts = co_await env.bar.read(R_CSTS);
  TB_CHECK(csts & 2, "CSTS.CFS clear after a host write error, CSTS reads %08x", csts);
  TB_CHECK(env.evt_count[EV_HOST_WR_ERR] >= 1, "no host write error event");
  if (!co_await env.disable()) co_return;
  csts = co_await env.bar.read(R_CSTS);
  TB_CHECK(!(csts & 2), "CSTS.CFS still set after the controller reset");
  if (!co_await env.enable()) co_return;
  if (!co_await env.create_pair(1, 32)) co_return;
  {
    auto c = env.submit(1, env.make_rw(true, 1, 128, 7));
    co_await env.wait_done(c);
  }
  co_await env.drain();
}

TB_TEST(backpressure) {
  env.host.bp = env.buf.bp = env.be.bp = env.bar.bp = 0.3;
  if (!co_await bringup(env, 3, 32)) co_return;
  Traffic t;
  t.queues = {1, 2, 3};
  t.depth = 12;
  t.count = 80;
  t.max_blocks = 40;
  t.other_share = 0.1;
  t.random_offset = true;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

TB_TEST(rw_shared_bus) {
  if (!co_await bringup(env, 2, 32)) co_return;
  for (int round = 0; round < 4; round++) {
    auto w = env.submit(1, env.make_rw(true, 1, 1000 * round, 127));
    auto r = env.submit(2, env.make_rw(false, 1, 1000 * round + 500, 127));
    co_await env.wait_done(w);
    co_await env.wait_done(r);
  }
  co_await env.drain();
}

TB_TEST(random_mix) {
  if (!co_await bringup(env, 4, 64)) co_return;
  Traffic t;
  t.queues = {1, 2, 3, 4};
  t.depth = 32;
  t.count = 300;
  t.max_blocks = 128;
  t.other_share = 0.1;
  t.random_offset = true;
  auto tr = start_traffic(env, t);
  Traffic t4k = t;
  t4k.nsid = 2;
  t4k.count = 60;
  t4k.depth = 8;
  t4k.max_blocks = 8;
  auto tr2 = start_traffic(env, t4k, 1ull << 20);
  co_await until([tr = tr.get(), tr2 = tr2.get()] { return tr->done == tr->count && tr2->done == tr2->count; });
  co_await env.drain();
}

TB_TEST(be_media_error) {
  if (!co_await bringup(env, 1, 64)) co_return;
  for (uint64_t l : {10ull, 75ull, 4100ull, 9005ull}) env.be.media_err.insert({0, l});
  std::vector<CmdP> cmds;
  cmds.push_back(env.make_rw(false, 1, 8, 7));
  cmds.push_back(env.make_rw(true, 1, 64, 15));
  cmds.push_back(env.make_rw(false, 1, 4096, 63));
  cmds.push_back(env.make_write_zeroes(1, 9000, 9));
  cmds.push_back(env.make_rw(false, 1, 200, 7));
  cmds.push_back(env.make_rw(true, 1, 300, 31));
  for (auto& c : cmds) env.submit(1, c);
  for (auto& c : cmds) co_await env.wait_done(c);
  co_await env.drain();
}

}  // namespace tb

namespace tb {

// Host read errors, media errors and clean commands mixed over four queues
// under back-pressure, at most one error per command
TB_TEST(error_mix) {
  env.host.bp = env.buf.bp = env.be.bp = env.bar.bp = 0.2;
  if (!co_await bringup(env, 4, 64)) co_return;
  env.host.inject = [&env](uint64_t a) { return env.ref.bad_pages.count(a & ~4095ull) ? HResp::POISON : HResp::OK; };
  const unsigned total = 240, depth = 24;
  unsigned issued = 0, done = 0, failed = 0;
  std::vector<CmdP> cmds;
  while (issued < total && !log().failed) {
    if (issued - done >= depth) {
      co_await cycles(1);
      continue;
    }
    unsigned q = urand(1, 4);
    if (env.sq_full(q)) {
      co_await cycles(1);
      continue;
    }
    bool write = chance(0.5);
    unsigned blocks = urand(1, 96);
    uint64_t lba = 256ull * issued;
    PrpOpts o;
    o.offset = 4 * urand(0, 1023);
    auto c = env.make_rw(write, 1, lba, blocks - 1, o);
    unsigned kind = urand(0, 9);
    if (kind == 0 && (write || !c->list_pages.empty())) {
      // One host page of the command fails: a data page of a write, or the
      // first list page of either
      uint64_t p = !c->list_pages.empty() && (chance(0.5) || !write) ? c->list_pages[0]
                                                                     : c->pages[urand(0, c->pages.size() - 1)];
      env.ref.bad_pages.insert(p);
    } else if (kind == 1) {
      env.be.media_err.insert({0, lba + urand(0, blocks - 1)});
    }
    c->on_done = [&done, &failed](Cmd& d) {
      done++;
      failed += d.status != ST_OK;
    };
    cmds.push_back(c);
    env.submit(q, c);
    issued++;
    co_await cycles(urand(0, 20));
  }
  co_await until([&done, total] { return done == total; });
  std::printf("FIGURE error_mix: %u commands, %u failed\n", total, failed);
  TB_CHECK(failed > 10, "only %u of %u commands failed", failed, total);
  env.host.inject = nullptr;
  env.ref.bad_pages.clear();
  env.be.media_err.clear();
  co_await env.drain();
}

}  // namespace tb
