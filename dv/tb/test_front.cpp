// Admin bring-up, queue creation, command checks and doorbells
#include "tests.h"

namespace tb {

TB_TEST(admin_bringup) {
  co_await env.fw_init();
  uint32_t id = co_await env.apb.read(F_ID);
  TB_CHECK(id == 0x544e0100, "ID reads %08x", id);
  uint32_t cap_lo = co_await env.bar.read(R_CAP), cap_hi = co_await env.bar.read(R_CAP + 4);
  uint32_t vs = co_await env.bar.read(R_VS), csts = co_await env.bar.read(R_CSTS);
  TB_CHECK(cap_lo == 0x1403ffff, "CAP low reads %08x", cap_lo);
  TB_CHECK(cap_hi == 0x00000020, "CAP high reads %08x", cap_hi);
  TB_CHECK(vs == 0x00020000, "VS reads %08x", vs);
  TB_CHECK(csts == 0, "CSTS before enable reads %08x", csts);
  TB_CHECK(co_await env.bar.read(0x0c) == 0 && co_await env.bar.read(0x10) == 0, "INTMS or INTMC not zero");
  if (!co_await env.enable()) co_return;
  uint32_t cc = co_await env.bar.read(R_CC), cc_view = co_await env.apb.read(F_CC_VIEW);
  uint32_t csts_view = co_await env.apb.read(F_CSTS_VIEW);
  TB_CHECK(cc_view == cc, "CC_VIEW %08x, CC %08x", cc_view, cc);
  TB_CHECK(csts_view & 1, "CSTS_VIEW.RDY clear after enable");
  TB_CHECK(env.evt_count[EV_ENABLED] == 1, "controller enabled event seen %llu times",
           (unsigned long long)env.evt_count[EV_ENABLED]);

  // Identify, one page and then split over PRP1 and PRP2. Firmware queues
  // the completion right behind the transfer, so the CQE must wait for it.
  for (unsigned offset : {0u, 0x800u}) {
    auto c = env.new_cmd(0x06);
    c->c2h = true;
    c->dw[10] = offset ? 2 : 1;
    PrpOpts o;
    o.offset = offset;
    env.build_prp(*c, 4096, o);
    co_await env.run_admin(c);
  }
  auto nq = env.new_cmd(0x09);
  nq->dw[10] = 0x07;
  nq->dw[11] = 127u << 16 | 127u;
  co_await env.run_admin(nq);
  auto gq = env.new_cmd(0x0a);
  gq->dw[10] = 0x07;
  co_await env.run_admin(gq);
  {
    auto cmd = env.new_cmd(0x7f);
    co_await env.run_admin(cmd);
  }

  // Queue pair made, used, deleted and made again
  co_await env.setup_msix(1);
  if (!co_await env.create_pair(1, 32)) co_return;
  {
    auto cmd = env.submit(1, env.make_rw(true, 1, 0, 7));
    co_await env.wait_done(cmd);
  }
  auto dsq = env.new_cmd(0x00);
  dsq->dw[10] = 1;
  co_await env.run_admin(dsq);
  env.sq[1].exists = false;
  auto dcq = env.new_cmd(0x04);
  dcq->dw[10] = 1;
  co_await env.run_admin(dcq);
  env.cq[1].exists = false;
  auto again = env.new_cmd(0x00);
  again->dw[10] = 1;
  co_await env.run_admin(again);
  if (!co_await env.create_pair(1, 32)) co_return;
  {
    auto cmd = env.submit(1, env.make_rw(false, 1, 0, 7));
    co_await env.wait_done(cmd);
  }
  co_await env.drain();
}

TB_TEST(cc_bad_enable) {
  co_await env.fw_init();
  // MPS, CSS and AMS values the controller does not support
  for (uint32_t bad : {1u << 7, 1u << 4, 3u << 11}) {
    co_await env.bar.write(R_AQA, 31 | 31 << 16);
    co_await env.bar.write(R_CC, 1 | 6 << 16 | 4 << 20 | bad);
    co_await cycles(500);
    uint32_t csts = co_await env.bar.read(R_CSTS);
    TB_CHECK((csts & 3) == 2, "CC %08x: CSTS reads %08x, expected CFS without RDY", bad, csts);
    co_await env.bar.write(R_CC, 0);
    uint64_t t0 = env.now;
    for (;;) {
      csts = co_await env.bar.read(R_CSTS);
      if (!(csts & 2) || env.now - t0 > 5000) break;
      co_await cycles(20);
    }
    TB_CHECK(csts == 0, "CSTS reads %08x after clearing CC.EN on a bad enable", csts);
  }
  if (!co_await env.enable()) co_return;
  co_await env.setup_msix(1);
  if (!co_await env.create_pair(1, 16)) co_return;
  {
    auto cmd = env.submit(1, env.make_rw(false, 1, 0, 7));
    co_await env.wait_done(cmd);
  }
  co_await env.drain();
}

TB_TEST(queue_create_errors) {
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;
  auto cq_cmd = [&env](unsigned qid, unsigned qsize, unsigned iv) {
    auto c = env.new_cmd(0x05);
    uint64_t base = CQ_REGION + ((uint64_t)(qid & 0xff) << 24);
    c->dw[6] = (uint32_t)base;
    c->dw[7] = (uint32_t)(base >> 32);
    c->dw[10] = qid | qsize << 16;
    c->dw[11] = 1 | 2 | iv << 16;
    return c;
  };
  auto sq_cmd = [&env](unsigned qid, unsigned qsize, unsigned cqid) {
    auto c = env.new_cmd(0x01);
    uint64_t base = SQ_REGION + ((uint64_t)(qid & 0xff) << 24);
    c->dw[6] = (uint32_t)base;
    c->dw[7] = (uint32_t)(base >> 32);
    c->dw[10] = qid | qsize << 16;
    c->dw[11] = 1 | cqid << 16;
    return c;
  };
  {
    auto cmd = cq_cmd(0, 15, 1);
    co_await env.run_admin(cmd);
  }
  {
    auto cmd = cq_cmd(129, 15, 1);
    co_await env.run_admin(cmd);
  }
  {
    auto cmd = cq_cmd(2, 0, 2);
    co_await env.run_admin(cmd);
  }
  {
    auto cmd = cq_cmd(2, 15, 129);
    co_await env.run_admin(cmd);
  }
  {
    auto cmd = cq_cmd(2, 15, 200);
    co_await env.run_admin(cmd);
  }
  {
    auto cmd = sq_cmd(2, 15, 2);
    co_await env.run_admin(cmd);
  }
  co_await env.setup_msix(2);
  if (!co_await env.create_cq(2, 16, 2)) co_return;
  {
    auto cmd = cq_cmd(2, 15, 2);
    co_await env.run_admin(cmd);
  }
  {
    auto cmd = sq_cmd(0, 15, 2);
    co_await env.run_admin(cmd);
  }
  {
    auto cmd = sq_cmd(130, 15, 2);
    co_await env.run_admin(cmd);
  }
  {
    auto cmd = sq_cmd(2, 0, 2);
    co_await env.run_admin(cmd);
  }
  {
    auto cmd = sq_cmd(2, 15, 3);
    co_await env.run_admin(cmd);
  }
  if (!co_await env.create_sq(2, 16, 2)) co_return;
  {
    auto cmd = sq_cmd(2, 15, 2);
    co_await env.run_admin(cmd);
  }
  {
    auto cmd = env.submit(2, env.make_rw(false, 1, 100, 3));
    co_await env.wait_done(cmd);
  }
  co_await env.drain();
}

TB_TEST(cmd_check_errors) {
  if (!co_await bringup(env, 1, 64)) co_return;
  std::vector<CmdP> cmds;
  auto good = [&env] { return env.make_rw(false, 1, 8, 7); };
  cmds.push_back(env.new_cmd(0x7e));
  cmds.back()->dw[1] = 1;
  cmds.push_back(env.make_rw(false, 0, 0, 0));
  cmds.push_back(env.make_rw(false, 33, 0, 0));
  cmds.push_back(env.make_rw(true, 5, 0, 0));
  cmds.push_back(env.make_rw(false, 3, 4090, 7));
  cmds.push_back(env.make_rw(true, 3, 4095, 1));
  cmds.push_back(env.make_write_zeroes(3, 4000, 200));
  cmds.push_back(env.make_rw(false, 1, 0, 4096));
  cmds.push_back(env.make_rw(false, 2, 0, 512));
  auto psdt = good();
  psdt->dw[0] |= 3u << 14;
  cmds.push_back(psdt);
  auto fused = good();
  fused->dw[0] |= 1u << 8;
  cmds.push_back(fused);
  PrpOpts odd;
  odd.offset = 2;
  cmds.push_back(env.make_rw(false, 1, 16, 7, odd));
  PrpOpts bad_list;
  bad_list.bad_list_entry = true;
  cmds.push_back(env.make_rw(false, 1, 64, 31, bad_list));
  cmds.push_back(env.make_flush(0xffffffffu));
  cmds.push_back(env.make_flush(6));
  cmds.push_back(env.make_flush(1));
  cmds.push_back(env.make_rw(false, 3, 4088, 7));
  for (auto& c : cmds) {
    env.submit(1, c);
    co_await env.wait_done(c);
    auto g = env.submit(1, good());
    co_await env.wait_done(g);
  }
  co_await env.drain();
}

TB_TEST(invalid_doorbell) {
  if (!co_await bringup(env, 1, 16)) co_return;
  {
    auto cmd = env.submit(1, env.make_rw(false, 1, 0, 0));
    co_await env.wait_done(cmd);
  }
  co_await cycles(100);
  struct Case {
    uint32_t addr, value;
    unsigned qid, cq, reason;
  };
  const Case cases[] = {
      {0x1000 + 8 * 5, 1, 5, 0, 0},      {0x1004 + 8 * 7, 0, 7, 1, 0}, {0x1000 + 8 * 1, 16, 1, 0, 1},
      {0x1004 + 8 * 1, 16, 1, 1, 1},     {0x1004 + 8 * 1, 5, 1, 1, 2}, {0x1000 + 8 * 128, 0, 128, 0, 0},
      {0x1000 + 8 * 1, 0xffff, 1, 0, 1},
  };
  for (const Case& k : cases) {
    auto before = co_await queue_words(env, 1);
    size_t seen = env.dberr_info.size();
    co_await env.bar.write(k.addr, k.value);
    uint64_t t0 = env.now;
    co_await until([&env, seen, t0] { return env.dberr_info.size() > seen || env.now - t0 > 3000; });
    if (env.dberr_info.size() == seen) {
      fail("doorbell %x = %u raised no invalid-doorbell event", k.addr, k.value);
      co_return;
    }
    uint32_t info = env.dberr_info.back();
    TB_CHECK((info & 0xffff) == k.value && ((info >> 16) & 0xff) == k.qid && ((info >> 24) & 1) == k.cq &&
                 ((info >> 25) & 3) == k.reason,
             "doorbell %x = %u: DBERR_INFO %08x, expected value %u qid %u cq %u reason %u", k.addr, k.value, info,
             k.value, k.qid, k.cq, k.reason);
    auto after = co_await queue_words(env, 1);
    TB_CHECK(before == after, "doorbell %x = %u changed the queue state", k.addr, k.value);
  }
  for (int i = 0; i < 4; i++) {
    auto cmd = env.submit(1, env.make_rw(i & 1, 1, 32 * i, 3));
    co_await env.wait_done(cmd);
  }
  co_await env.drain();
}

// Sets the arbitration burst through Set Features
static Task<> set_arbitration(Env& env, unsigned ab, unsigned lpw = 0, unsigned mpw = 0, unsigned hpw = 0) {
  auto c = env.new_cmd(0x09);
  c->dw[10] = 0x01;
  c->dw[11] = ab | lpw << 8 | mpw << 16 | hpw << 24;
  co_await env.run_admin(c);
}

TB_TEST(sq_multi_doorbell) {
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await set_arbitration(env, 3);
  std::vector<CmdP> cmds;
  for (int round = 0; round < 6; round++) {
    for (int i = 0; i < 8; i++) {
      cmds.push_back(env.submit(1, env.make_rw(i & 1, 1, 1024 * round + 16 * i, 7), false));
      if (i % 3 == 2 || i == 7) env.ring_sq(1);
    }
    env.ring_sq(1);
    co_await cycles(urand(0, 40));
  }
  for (auto& c : cmds) co_await env.wait_done(c);
  co_await env.drain();
}

TB_TEST(sq_fetch_4k) {
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;
  co_await env.setup_msix(1);
  if (!co_await env.create_cq(1, 256, 1)) co_return;
  if (!co_await env.create_sq(1, 256, 1)) co_return;
  co_await set_arbitration(env, 3);
  for (int i = 0; i < 60; i++) {
    auto cmd = env.submit(1, env.make_rw(false, 1, 8 * i, 0));
    co_await env.wait_done(cmd);
  }
  for (int round = 0; round < 40; round++) {
    std::vector<CmdP> cmds;
    for (int i = 0; i < 8; i++) cmds.push_back(env.submit(1, env.make_rw(false, 1, 8 * i, 0), false));
    env.ring_sq(1);
    for (auto& c : cmds) co_await env.wait_done(c);
  }
  co_await env.drain();
}

TB_TEST(db_latency) {
  if (!co_await bringup(env, 1, 64)) co_return;
  for (int i = 0; i < 30; i++) {
    {
      auto cmd = env.submit(1, env.make_rw(false, 1, 8 * i, 7));
      co_await env.wait_done(cmd);
    }
    co_await cycles(urand(10, 60));
  }
  auto& lat = env.sq[1].db_latency;
  std::printf("FIGURE doorbell_to_sqe_read mean=%.1f max=%llu cycles (target 20)\n", Env::mean(lat),
              (unsigned long long)Env::max_of(lat));
  TB_CHECK(!lat.empty() && Env::max_of(lat) <= 20, "doorbell to SQE read took %llu cycles",
           (unsigned long long)Env::max_of(lat));
  co_await env.drain();
}

TB_TEST(db_latency_busy) {
  if (!co_await bringup(env, 1, 64)) co_return;
  for (int i = 0; i < 12; i++) {
    auto a = env.submit(1, env.make_rw(false, 1, 16 * i, 7));
    co_await cycles(40);
    auto b = env.submit(1, env.make_rw(false, 1, 16 * i + 8, 7));
    co_await env.wait_done(a);
    co_await env.wait_done(b);
  }
  auto& lat = env.sq[1].db_latency;
  std::printf("FIGURE doorbell_to_sqe_read_busy_sq mean=%.1f max=%llu cycles (target 20)\n", Env::mean(lat),
              (unsigned long long)Env::max_of(lat));
  TB_CHECK(lat.size() >= 20 && Env::max_of(lat) <= 20, "doorbell on a busy SQ took %llu cycles",
           (unsigned long long)Env::max_of(lat));
  co_await env.drain();
}

TB_TEST(db_latency_under_write) {
  if (!co_await bringup(env, 2, 64)) co_return;
  Traffic t;
  t.queues = {1};
  t.depth = 8;
  t.count = 40;
  t.write_share = 1.0;
  t.min_blocks = t.max_blocks = 256;
  auto tr = start_traffic(env, t);
  uint64_t t0 = env.now;
  co_await until([&env, t0] { return env.host.reads_outstanding() >= 60 || env.now - t0 > 100000; });
  TB_CHECK(env.host.reads_outstanding() >= 60, "128 KiB writes keep only %zu host reads outstanding",
           env.host.reads_outstanding());
  for (int i = 0; i < 10; i++) {
    {
      auto cmd = env.submit(2, env.make_rw(false, 2, 1000 + i, 0));
      co_await env.wait_done(cmd);
    }
    co_await cycles(urand(5, 50));
  }
  auto& lat = env.sq[2].db_latency;
  std::printf("FIGURE doorbell_to_sqe_read_under_writes mean=%.1f max=%llu cycles (target 20)\n", Env::mean(lat),
              (unsigned long long)Env::max_of(lat));
  TB_CHECK(!lat.empty() && Env::max_of(lat) <= 20, "doorbell behind host data reads took %llu cycles",
           (unsigned long long)Env::max_of(lat));
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

}  // namespace tb
