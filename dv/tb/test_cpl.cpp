// Completion queues, parking, interrupts and completion latency
#include "tests.h"

namespace tb {

TB_TEST(cq_phase_wrap) {
  co_await env.fw_init();
  if (!co_await env.enable(4)) co_return;
  co_await env.setup_msix(1);
  if (!co_await env.create_cq(1, 4, 1)) co_return;
  if (!co_await env.create_sq(1, 16, 1)) co_return;
  Traffic t;
  t.depth = 3;
  t.count = 50;
  t.max_blocks = 8;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  // Admin queue of four entries wraps too
  for (int i = 0; i < 9; i++) {
    auto c = env.new_cmd(0x0a);
    c->dw[10] = 0x07;
    co_await env.run_admin(c);
  }
  co_await env.drain();
}

TB_TEST(cq_full_park) {
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;
  co_await env.setup_msix(1);
  if (!co_await env.create_cq(1, 8, 1)) co_return;
  if (!co_await env.create_sq(1, 64, 1)) co_return;
  env.cq[1].reap = false;
  std::vector<CmdP> cmds;
  for (int i = 0; i < 20; i++) cmds.push_back(env.submit(1, env.make_rw(i & 1, 1, 16 * i, 3)));
  co_await until([&env] { return env.cq[1].posted == 7; });
  co_await cycles(5000);
  TB_CHECK(env.cq[1].posted == 7, "full CQ of 8 holds %llu entries", (unsigned long long)env.cq[1].posted);
  uint32_t phase = co_await env.apb.read(f_cq(1, QF_HEAD));
  TB_CHECK(phase & 2, "CQ 1 waiting bit clear while full, PHASE reads %x", phase);
  env.cq[1].reap = true;
  for (auto& c : cmds) co_await env.wait_done(c);

  // One parked entry at a time, so the list is a single entry when drained
  if (!co_await env.create_cq(2, 2, 1)) co_return;
  if (!co_await env.create_sq(2, 16, 2)) co_return;
  for (int round = 0; round < 10; round++) {
    env.cq[2].reap = false;
    uint64_t posted = env.cq[2].posted;
    auto a = env.submit(2, env.make_rw(false, 1, 1000 + 16 * round, 0));
    auto b = env.submit(2, env.make_rw(false, 1, 1008 + 16 * round, 0));
    co_await until([&env, posted] { return env.cq[2].posted > posted; });
    co_await cycles(urand(200, 2000));
    TB_CHECK(env.cq[2].posted == posted + 1, "second CQE written into a CQ of two entries with one unreleased");
    env.cq[2].reap = true;
    co_await env.wait_done(a);
    co_await env.wait_done(b);
  }
  co_await env.drain();
}

// Eight SQs on one CQ that the host stops reaping, while another CQ streams
static Task<> shared_cq(Env& env, unsigned cq_size, unsigned sq_size, unsigned per_sq) {
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;
  co_await env.setup_msix(1);
  co_await env.setup_msix(2);
  if (!co_await env.create_cq(1, cq_size, 1)) co_return;
  for (unsigned q = 1; q <= 8; q++)
    if (!co_await env.create_sq(q, sq_size, 1)) co_return;
  if (!co_await env.create_cq(2, 64, 2)) co_return;
  if (!co_await env.create_sq(9, 64, 2)) co_return;
  env.cq[1].reap = false;
  std::vector<CmdP> blocked;
  uint64_t lba = 1ull << 22;
  for (unsigned i = 0; i < per_sq; i++)
    for (unsigned q = 1; q <= 8; q++) {
      blocked.push_back(env.submit(q, env.make_rw(false, 1, lba, 0)));
      lba += 8;
    }
  Traffic t;
  t.queues = {9};
  t.depth = 16;
  t.count = 150;
  t.max_blocks = 16;
  auto tr = start_traffic(env, t);
  uint64_t t0 = env.now;
  co_await until([tr = tr.get(), &env, t0] { return tr->done == tr->count || env.now - t0 > 400000; });
  TB_CHECK(tr->done == tr->count, "SQ 9 finished %u of %u commands while CQ 1 was full", tr->done, tr->count);
  TB_CHECK(env.cq[1].posted == cq_size - 1, "CQ 1 of %u entries holds %llu", cq_size,
           (unsigned long long)env.cq[1].posted);
  env.cq[1].reap = true;
  for (auto& c : blocked) co_await env.wait_done(c);
  co_await env.drain();
}

TB_TEST(cq_shared_full) { co_await shared_cq(env, 16, 32, 24); }
TB_TEST(review_cq_block_other) { co_await shared_cq(env, 64, 256, 200); }

TB_TEST(review_parked_outstanding) {
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;
  co_await env.setup_msix(1);
  if (!co_await env.create_cq(1, 4, 1)) co_return;
  if (!co_await env.create_sq(1, 32, 1)) co_return;
  env.cq[1].reap = false;
  std::vector<CmdP> cmds;
  for (int i = 0; i < 12; i++) cmds.push_back(env.submit(1, env.make_rw(false, 1, 8 * i, 0)));
  // A waiting CQ also stops the fetch of its SQs, so not all 12 arrive
  co_await until([&env] { return env.cq[1].posted == 3; });
  co_await cycles(3000);
  unsigned parked = env.sq[1].fetched - env.cq[1].posted;
  uint32_t out = co_await env.apb.read(f_sq(1, QF_OUTSTANDING));
  uint32_t inflight = co_await env.apb.read(f_cq(1, QF_OUTSTANDING));
  TB_CHECK(parked > 0, "no completion parked on the full CQ");
  TB_CHECK(out == parked, "SQ 1 OUTSTANDING reads %u with %u commands parked", out, parked);
  TB_CHECK(inflight == parked, "CQ 1 INFLIGHT reads %u with %u commands parked", inflight, parked);
  env.cq[1].reap = true;
  for (auto& c : cmds) co_await env.wait_done(c);
  co_await cycles(200);
  out = co_await env.apb.read(f_sq(1, QF_OUTSTANDING));
  inflight = co_await env.apb.read(f_cq(1, QF_OUTSTANDING));
  TB_CHECK(out == 0, "SQ 1 OUTSTANDING reads %u after every completion", out);
  TB_CHECK(inflight == 0, "CQ 1 INFLIGHT reads %u after every completion", inflight);
  co_await env.drain();
}

static Task<bool> pba_bit(Env& env, unsigned v) {
  uint32_t w = co_await env.bar.read(0x3000 + 4 * (v / 32));
  co_return (w >> (v % 32)) & 1;
}

// A held message on a vector above the first group of 16, released by unmask
TB_TEST(msix_mask_high) {
  const unsigned vector = 19;
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;
  co_await env.setup_msix(vector);
  if (!co_await env.create_pair(1, 32, vector)) {
    fail("creating queue pair 1 on vector %u failed", vector);
    co_return;
  }

  co_await env.bar.write(0x200c + 16 * vector, 1);
  uint64_t sent = env.msix_count[vector];
  {
    auto cmd = env.submit(1, env.make_rw(false, 1, 0, 7));
    co_await env.wait_done(cmd);
  }
  co_await cycles(500);
  TB_CHECK(co_await pba_bit(env, vector), "PBA bit %u clear with a message held", vector);
  TB_CHECK(env.msix_count[vector] == sent, "message sent while vector %u was masked", vector);

  co_await env.bar.write(0x200c + 16 * vector, 0);
  uint64_t t0 = env.now;
  co_await until([&env, sent, t0] { return env.msix_count[19] > sent || env.now - t0 > 2000; });
  TB_CHECK(env.msix_count[vector] == sent + 1, "unmask sent %llu messages on vector %u",
           (unsigned long long)(env.msix_count[vector] - sent), vector);
  co_await cycles(20);
  TB_CHECK(!co_await pba_bit(env, vector), "PBA bit %u still set after the held message", vector);
  co_await env.drain();
}

TB_TEST(msix_mask) {
  if (!co_await bringup(env, 1, 32)) co_return;

  // Vector mask
  co_await env.bar.write(0x200c + 16, 1);
  uint64_t sent = env.msix_count[1];
  {
    auto cmd = env.submit(1, env.make_rw(false, 1, 0, 7));
    co_await env.wait_done(cmd);
  }
  co_await cycles(500);
  TB_CHECK(co_await pba_bit(env, 1), "PBA bit 1 clear with a message held by the vector mask");
  TB_CHECK(env.msix_count[1] == sent, "message sent while vector 1 was masked");
  co_await env.bar.write(0x200c + 16, 0);
  uint64_t t0 = env.now;
  co_await until([&env, sent, t0] { return env.msix_count[1] > sent || env.now - t0 > 2000; });
  TB_CHECK(env.msix_count[1] == sent + 1, "unmask sent %llu messages", (unsigned long long)(env.msix_count[1] - sent));
  co_await cycles(20);
  TB_CHECK(!co_await pba_bit(env, 1), "PBA bit 1 still set after the held message went out");

  // Function mask, then MSI-X disabled
  for (int pass = 0; pass < 2; pass++) {
    co_await cycles(500);
    if (pass == 0)
      env.top->msix_fmask_i = 1;
    else
      env.top->msix_en_i = 0;
    sent = env.msix_count[1];
    {
      auto cmd = env.submit(1, env.make_rw(false, 1, 64, 7));
      co_await env.wait_done(cmd);
    }
    co_await cycles(500);
    TB_CHECK(co_await pba_bit(env, 1), "PBA bit 1 clear with a message held (pass %d)", pass);
    env.top->msix_fmask_i = 0;
    env.top->msix_en_i = 1;
    t0 = env.now;
    co_await until([&env, sent, t0] { return env.msix_count[1] > sent || env.now - t0 > 2000; });
    TB_CHECK(env.msix_count[1] == sent + 1, "release sent %llu messages (pass %d)",
             (unsigned long long)(env.msix_count[1] - sent), pass);
  }
  co_await env.drain();
}

TB_TEST(cpl_latency) {
  if (!co_await bringup(env, 1, 64)) co_return;
  for (int i = 0; i < 36; i++) {
    CmdP c;
    switch (i % 3) {
      case 0:
        c = env.make_rw(true, 1, 16 * i, 7);
        break;
      case 1:
        c = env.make_flush(1);
        break;
      default:
        c = env.make_write_zeroes(1, 16 * i, 7);
    }
    {
      auto cmd = env.submit(1, c);
      co_await env.wait_done(cmd);
    }
    co_await cycles(urand(5, 50));
  }
  std::printf("FIGURE backend_rsp_to_cqe_write mean=%.1f max=%llu cycles over %zu commands (target 16)\n",
              Env::mean(env.cpl_latency), (unsigned long long)Env::max_of(env.cpl_latency), env.cpl_latency.size());
  TB_CHECK(env.cpl_latency.size() >= 30 && Env::max_of(env.cpl_latency) <= 16,
           "back-end response to CQE write took %llu cycles", (unsigned long long)Env::max_of(env.cpl_latency));
  co_await env.drain();
}

}  // namespace tb
