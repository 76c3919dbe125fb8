// Dataset Management, Write Zeroes, Flush, firmware transfers and queue deletion
#include "tests.h"

namespace tb {

static void check_one_desc(const std::vector<CmdP>& cmds) {
  for (auto& c : cmds)
    if (c->status == ST_OK)
      TB_CHECK(c->descs == 1, "CID %u opcode %02x sent %u descriptors, expected one", c->cid, c->opcode(), c->descs);
}

TB_TEST(dsm_descriptor) {
  if (!co_await bringup(env, 2, 64)) co_return;
  std::vector<CmdP> cmds;
  struct Case {
    unsigned nsid, nr;
    bool ad;
    unsigned offset;
  };
  // One range, a full slot of 256, and a list that crosses a host page
  const Case cases[] = {{1, 0, true, 0},     {1, 255, false, 0}, {2, 31, true, 4096 - 256},
                        {1, 7, false, 0x20}, {2, 100, true, 0},  {1, 1, true, 4092}};
  for (const Case& k : cases) {
    PrpOpts o;
    o.offset = k.offset;
    auto c = env.make_dsm(k.nsid, k.nr, k.ad, o);
    cmds.push_back(c);
    env.submit(1, c);
    co_await env.wait_done(c);
  }

  // Several at once, between reads and writes on another queue
  Traffic t;
  t.queues = {2};
  t.depth = 8;
  t.count = 40;
  auto tr = start_traffic(env, t);
  for (int i = 0; i < 12; i++) {
    auto c = env.make_dsm(1 + (i & 1), urand(0, 255), chance(0.5));
    cmds.push_back(c);
    env.submit(1, c);
    co_await cycles(urand(0, 100));
  }
  for (auto& c : cmds) co_await env.wait_done(c);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  check_one_desc(cmds);
  co_await env.drain();
}

TB_TEST(wz_flush_descriptor) {
  if (!co_await bringup(env, 1, 64)) co_return;
  std::vector<CmdP> cmds;

  // Data first, so the zeroes show on the read back
  for (uint64_t lba : {0ull, 4096ull, 70000ull}) {
    auto w = env.submit(1, env.make_rw(true, 1, lba, 63));
    co_await env.wait_done(w);
  }
  struct Zero {
    unsigned nsid;
    uint64_t lba;
    unsigned nlb;
    bool fua;
  };
  const Zero zeros[] = {{1, 8, 0, false}, {1, 4100, 40, true}, {1, 65536, 65535, false}, {2, 12, 3, true}};
  for (const Zero& z : zeros) {
    auto c = env.make_write_zeroes(z.nsid, z.lba, z.nlb);
    if (z.fua) c->dw[12] |= 1u << 30;
    cmds.push_back(c);
    env.submit(1, c);
    co_await env.wait_done(c);
  }
  for (uint64_t lba : {0ull, 4096ull, 70000ull}) {
    auto r = env.submit(1, env.make_rw(false, 1, lba, 63));
    co_await env.wait_done(r);
  }

  // Flush of one namespace, of another, and of all; then all at once
  for (uint32_t nsid : {1u, 2u, 0xffffffffu, 3u}) {
    auto c = env.make_flush(nsid);
    cmds.push_back(c);
    env.submit(1, c);
    co_await env.wait_done(c);
  }
  std::vector<CmdP> burst;
  for (uint32_t nsid : {0xffffffffu, 1u, 0xffffffffu, 2u, 1u}) burst.push_back(env.submit(1, env.make_flush(nsid)));
  for (auto& c : burst) co_await env.wait_done(c);
  cmds.insert(cmds.end(), burst.begin(), burst.end());
  check_one_desc(cmds);
  co_await env.drain();
}

// Flushes and Write Zeroes rung while the back end holds its descriptor ready
// low, next to a write on another SQ. The first ones fill the direct queue and
// the rest take the dispatch queue. Every one is sent once, and the zeroed
// blocks read back as zeroes.
TB_TEST(direct_queue_full) {
  if (!co_await bringup(env, 2, 64)) co_return;
  env.be.hold_desc = true;
  auto write = env.submit(2, env.make_rw(true, 1, 1u << 16, 63));
  std::vector<CmdP> cmds, zeroed;
  for (unsigned i = 0; i < 30; i++) {
    CmdP c;
    if (i % 3 == 2) {
      c = env.make_write_zeroes(1, 4096 * i, urand(0, 63));
      zeroed.push_back(c);
    } else {
      c = env.make_flush(i % 4 == 0 ? 0xffffffffu : 1 + (i & 1));
    }
    cmds.push_back(env.submit(1, c));
  }
  co_await cycles(3000);
  for (auto& c : cmds) TB_CHECK(!c->done, "CID %u completed while descriptors were held", c->cid);
  env.be.hold_desc = false;

  for (auto& c : cmds) co_await env.wait_done(c);
  co_await env.wait_done(write);
  check_one_desc(cmds);
  for (auto& z : zeroed) {
    auto r = env.submit(1, env.make_rw(false, 1, (uint64_t)z->dw[10], z->dw[12] & 0xffff));
    co_await env.wait_done(r);
  }
  co_await env.drain();
}

// Get Log Page of a given length, moved to the host in several requests
static CmdP log_page(Env& env, unsigned lid, size_t len, unsigned offset) {
  auto c = env.new_cmd(0x02);
  uint32_t numd = len / 4 - 1;
  c->dw[10] = lid | (numd & 0xffff) << 16;
  c->dw[11] = numd >> 16;
  c->c2h = true;
  PrpOpts o;
  o.offset = offset;
  env.build_prp(*c, len, o);
  return c;
}

// Firmware Image Download whose data firmware pulls in several requests
static CmdP image_download(Env& env, size_t len, unsigned offset) {
  auto c = env.new_cmd(0x11);
  c->dw[10] = len / 4 - 1;
  PrpOpts o;
  o.offset = offset;
  env.build_prp(*c, len, o);
  c->wdata.resize(len);
  for (auto& b : c->wdata) b = urand(0, 255);
  for (size_t i = 0; i < len; i++) env.host.mem.set(c->host_addr(i), c->wdata[i]);
  // Every transfer must be done when the CQE goes out
  c->on_done = [&env](Cmd& d) {
    TB_CHECK(env.fw_image_len == d.len, "firmware saw %llu image bytes, %zu sent",
             (unsigned long long)env.fw_image_len, d.len);
    auto got = env.buf.mem.read(env.fw_image_base, d.len);
    for (size_t i = 0; i < d.len; i++)
      if (got[i] != d.wdata[i]) {
        fail("image byte %zu is %02x in the buffer at its CQE, expected %02x", i, got[i], d.wdata[i]);
        break;
      }
  };
  return c;
}

TB_TEST(fw_xfer_multi) {
  if (!co_await bringup(env, 1, 64)) co_return;
  uint64_t before = env.xfer_done.size();

  // Controller to host: two pages, and two pages from an offset
  {
    auto c = log_page(env, 0x02, 8192, 0);
    co_await env.run_admin(c);
  }
  {
    auto c = log_page(env, 0x03, 2048, 0x900);
    co_await env.run_admin(c);
  }

  // Host to controller, then both directions at once
  {
    auto c = image_download(env, 8192, 0);
    co_await env.run_admin(c);
  }
  {
    auto c = image_download(env, 4096, 0x400);
    co_await env.run_admin(c);
  }
  auto a = log_page(env, 0x05, 6144, 0x200);
  auto b = image_download(env, 8192, 0);
  env.submit(0, a);
  env.submit(0, b);
  co_await env.wait_done(a);
  co_await env.wait_done(b);

  // I/O alongside an admin transfer
  Traffic t;
  t.depth = 8;
  t.count = 30;
  auto tr = start_traffic(env, t);
  {
    auto c = log_page(env, 0x06, 8192, 0);
    co_await env.run_admin(c);
  }
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await until([&env] { return env.xfer_done.size() == env.xfer_requested; });
  std::printf("FIGURE firmware transfer requests %llu\n", (unsigned long long)(env.xfer_done.size() - before));
  co_await env.drain();
}

// Admin data of more than two host pages, so PRP2 points to a list
TB_TEST(fw_xfer_list) {
  if (!co_await bringup(env, 1, 64)) co_return;
  {
    auto c = log_page(env, 0x04, 16384, 0);
    co_await env.run_admin(c);
  }
  {
    auto c = image_download(env, 12288, 0);
    co_await env.run_admin(c);
  }
  co_await env.drain();
}

TB_TEST(delete_queue_outstanding) {
  if (!co_await bringup(env, 2, 64)) co_return;

  // Slow back end, so commands are still out when the delete arrives
  env.be.lat_min = 4000;
  env.be.lat_max = 8000;
  std::vector<CmdP> cmds;
  for (int i = 0; i < 12; i++) cmds.push_back(env.submit(1, env.make_rw(i & 1, 1, 64 * i, 7)));
  co_await until([&env] { return env.sq[1].fetched == 12; });
  co_await cycles(200);
  uint32_t out = co_await env.apb.read(f_sq(1, QF_OUTSTANDING));
  TB_CHECK(out > 0 && out <= 12, "SQ 1 OUTSTANDING reads %u with 12 commands out", out);

  auto dsq = env.new_cmd(0x00);
  dsq->dw[10] = 1;
  co_await env.run_admin(dsq);
  env.be.lat_min = 20;
  env.be.lat_max = 300;
  uint64_t last = 0;
  for (auto& c : cmds) {
    TB_CHECK(c->done, "SQ 1 CID %u not complete when Delete I/O SQ completed", c->cid);
    last = std::max(last, c->completed);
  }
  TB_CHECK(dsq->completed > last, "Delete I/O SQ completed before the commands of the SQ");
  env.sq[1].exists = false;
  uint32_t cfg = co_await env.apb.read(f_sq(1, QF_CFG));
  TB_CHECK(!((cfg >> 16) & 1), "SQ 1 still exists after Delete I/O SQ, CFG %08x", cfg);

  // The deleted SQ's doorbell is invalid, the other pair keeps working
  size_t seen = env.dberr_info.size();
  co_await env.bar.write(0x1000 + 8, 1);
  uint64_t t0 = env.now;
  co_await until([&env, seen, t0] { return env.dberr_info.size() > seen || env.now - t0 > 3000; });
  TB_CHECK(env.dberr_info.size() > seen && env.dberr_info.back() == (1u << 16 | 1u),
           "doorbell of a deleted SQ gave no invalid-doorbell event with QID 1, reason 0");
  {
    auto c = env.submit(2, env.make_rw(false, 1, 4096, 7));
    co_await env.wait_done(c);
  }

  auto dcq = env.new_cmd(0x04);
  dcq->dw[10] = 1;
  co_await env.run_admin(dcq);
  env.cq[1].exists = false;
  cfg = co_await env.apb.read(f_cq(1, QF_CFG));
  TB_CHECK(!((cfg >> 16) & 1), "CQ 1 still exists after Delete I/O CQ, CFG %08x", cfg);
  if (!co_await env.create_pair(1, 32)) co_return;
  Traffic t;
  t.queues = {1, 2};
  t.depth = 8;
  t.count = 30;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

}  // namespace tb

namespace tb {

// Firmware transfers over long PRP lists, each split into many requests
// deep into the list
TB_TEST(fw_xfer_large) {
  if (!co_await bringup(env, 1, 64)) co_return;
  struct Xfer {
    bool h2c;
    size_t len;
    unsigned offset;
  };
  const Xfer xfers[] = {{false, 512u << 10, 0}, {true, 256u << 10, 0x604}, {false, (512u << 10) - 4096, 0xffc}};
  for (const Xfer& x : xfers) {
    auto c = x.h2c ? image_download(env, x.len, x.offset) : log_page(env, 0x07, x.len, x.offset);
    uint64_t t0 = env.now, requests = env.xfer_requested;
    co_await env.run_admin(c);
    std::printf("FIGURE fw_xfer_large: %zu bytes %s in %llu requests, %llu cycles\n", x.len,
                x.h2c ? "to the controller" : "to the host", (unsigned long long)(env.xfer_requested - requests),
                (unsigned long long)(env.now - t0));
  }
  co_await until([&env] { return env.xfer_done.size() == env.xfer_requested; });
  co_await env.drain();
}

}  // namespace tb
