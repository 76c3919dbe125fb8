// SQE read errors, stray responses, buffer errors, early doorbells and status order
#include "tests.h"

namespace tb {

TB_TEST(sqe_read_error) {
  if (!co_await bringup(env, 2, 64)) co_return;
  for (HResp kind : {HResp::UR, HResp::CA, HResp::POISON}) {
    Traffic t;
    t.queues = {1};
    t.depth = 8;
    t.count = 40;
    auto tr = start_traffic(env, t);
    co_await cycles(1500);

    // The next SQE read of SQ 2 fails
    auto armed = std::make_shared<bool>(true);
    uint64_t lo = env.sq[2].base, hi = lo + 64ull * env.sq[2].size;
    env.host.inject = [armed, lo, hi, kind](uint64_t a) {
      if (!*armed || a < lo || a >= hi) return HResp::OK;
      *armed = false;
      return kind;
    };
    uint64_t events = env.evt_count[EV_SQE_RD_ERR];
    auto victim = env.submit(2, env.make_rw(false, 1, 1ull << 20, 7));
    uint64_t t0 = env.now;
    co_await until([&env, events, t0] { return env.evt_count[EV_SQE_RD_ERR] > events || env.now - t0 > 20000; });
    TB_CHECK(env.evt_count[EV_SQE_RD_ERR] > events, "no SQE read error event");
    uint32_t csts = co_await env.bar.read(R_CSTS);
    TB_CHECK(csts == 3, "CSTS reads %08x after an SQE read error, expected RDY and CFS", csts);

    // The other SQ keeps running, and the lost entry has no CQE
    co_await until([tr = tr.get()] { return tr->done == tr->count; });
    co_await cycles(2000);
    TB_CHECK(!victim->done, "CQE for an SQE whose read failed");
    env.host.inject = nullptr;
    if (!co_await env.disable()) co_return;
    csts = co_await env.bar.read(R_CSTS);
    TB_CHECK(csts == 0, "CSTS reads %08x after the controller reset", csts);
    if (!co_await env.enable()) co_return;
    for (unsigned q = 1; q <= 2; q++)
      if (!co_await env.create_pair(q, 64)) co_return;
  }
  Traffic t;
  t.queues = {1, 2};
  t.count = 30;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

TB_TEST(stray_response) {
  if (!co_await bringup(env, 1, 64)) co_return;
  {
    auto c = env.submit(1, env.make_rw(false, 1, 0, 7));
    co_await env.wait_done(c);
  }
  co_await cycles(500);

  // One stray R beat, then one stray B, each on an idle port
  for (int which = 0; which < 2; which++) {
    uint64_t events = env.evt_count[EV_STRAY];
    if (which == 0)
      env.host.stray_r = 1;
    else
      env.host.stray_b = 1;
    uint64_t t0 = env.now;
    co_await until([&env, events, t0] { return env.evt_count[EV_STRAY] > events || env.now - t0 > 5000; });
    TB_CHECK(env.host.stray_r == 0 && env.host.stray_b == 0, "stray %s never taken", which ? "B" : "R");
    TB_CHECK(env.evt_count[EV_STRAY] > events, "stray %s raised no event", which ? "B" : "R");
    uint32_t csts = co_await env.bar.read(R_CSTS);
    TB_CHECK(csts == 1, "CSTS reads %08x after a stray response", csts);
  }

  // Strays in the gaps of running traffic
  env.host.stray_r = 4;
  env.host.stray_b = 4;
  Traffic t;
  t.depth = 4;
  t.count = 60;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  std::printf("FIGURE stray responses left unsent R=%u B=%u, events %llu\n", env.host.stray_r, env.host.stray_b,
              (unsigned long long)env.evt_count[EV_STRAY]);
  env.host.stray_r = env.host.stray_b = 0;
  co_await env.drain();
}

// Stray R beats on the ID that AR presents, before the host has taken that
// AR, while AR is held back in half of the cycles. Each is dropped with event
// 5, and every command completes with its own data.
TB_TEST(stray_before_ar) {
  if (!co_await bringup(env, 2, 64)) co_return;
  env.host.bp = 0.5;
  uint64_t faults = env.evt_count[EV_SQE_RD_ERR] + env.evt_count[EV_HOST_WR_ERR];
  Traffic t;
  t.queues = {1, 2};
  t.depth = 8;
  t.count = 160;
  auto tr = start_traffic(env, t);
  unsigned sent = 0;
  while (tr->done < tr->count && !log().failed) {
    co_await cycles(urand(50, 400));
    uint64_t events = env.evt_count[EV_STRAY];
    env.host.stray_resp = chance(0.5) ? HResp::OK : (HResp)urand(1, 3);
    env.host.stray_r_ar = 1;
    uint64_t t0 = env.now;
    co_await until([&env, tr = tr.get(), t0] {
      return env.host.stray_r_ar == 0 || tr->done == tr->count || env.now - t0 > 20000;
    });
    // The last reads may have gone before a stray found an AR to ride on. A
    // beat already picked is taken at the next edge.
    if (env.host.stray_r_ar && tr->done == tr->count) {
      co_await cycles(2);
      if (env.host.stray_r_ar) {
        env.host.stray_r_ar = 0;
        break;
      }
    }
    TB_CHECK(env.host.stray_r_ar == 0, "no AR presented for 20,000 cycles under traffic");
    sent++;
    t0 = env.now;
    co_await until([&env, events, t0] { return env.evt_count[EV_STRAY] > events || env.now - t0 > 5000; });
    TB_CHECK(env.evt_count[EV_STRAY] > events, "stray R on an ID whose AR was not yet taken raised no event 5");
  }
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  std::printf("FIGURE stray_before_ar strays=%u\n", sent);
  TB_CHECK(sent >= 8, "only %u strays sent", sent);
  TB_CHECK(env.evt_count[EV_SQE_RD_ERR] + env.evt_count[EV_HOST_WR_ERR] == faults,
           "SQE read or host write error event with only strays injected");
  uint32_t csts = co_await env.bar.read(R_CSTS);
  TB_CHECK(csts == 1, "CSTS reads %08x after strays before their AR", csts);
  env.host.bp = 0.0;
  co_await env.drain();
}

TB_TEST(buf_error) {
  if (!co_await bringup(env, 2, 64)) co_return;

  // Reads only in the background, so every buffer write belongs to the
  // write under test
  Traffic t;
  t.queues = {2};
  t.depth = 8;
  t.count = 80;
  t.write_share = 0.0;
  t.max_blocks = 24;
  auto tr = start_traffic(env, t);
  co_await cycles(1000);
  uint64_t lba = 1ull << 22;
  for (int round = 0; round < 4; round++, lba += 1024) {
    auto hits = std::make_shared<unsigned>(0);

    // A buffer write error fails the write
    unsigned nth = round;
    env.buf.inject_err = [hits, nth](uint64_t, bool write) { return write && (*hits)++ == nth; };
    auto w = env.submit(1, env.make_rw(true, 1, lba, 63));
    w->exp_status = ST_INTERNAL;
    co_await env.wait_done(w);

    // A buffer read error fails the read that owns the slot
    *hits = 0;
    auto r = env.make_rw(false, 1, lba + 512, 31);
    Cmd* target = r.get();
    env.buf.inject_err = [&env, hits, nth, target](uint64_t a, bool write) {
      if (write) return false;
      auto it = env.read_slot_owner.find((a - SLOT_BASE) >> 12);
      return it != env.read_slot_owner.end() && it->second.get() == target && (*hits)++ == nth;
    };
    env.submit(1, r);
    r->exp_status = ST_INTERNAL;
    co_await env.wait_done(r);
    env.buf.inject_err = nullptr;
    TB_CHECK(*hits > nth, "round %d: the read's buffer bursts never reached the injected error", round);

    // The same blocks work afterwards
    auto again = env.submit(1, env.make_rw(true, 1, lba, 63));
    co_await env.wait_done(again);
  }
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

TB_TEST(db_not_ready) {
  co_await env.fw_init();

  // Before the first enable every doorbell is ignored
  uint64_t events = env.evt_count[EV_INV_DB];
  co_await env.bar.write(0x1000, 3);
  co_await env.bar.write(0x1004, 1);
  co_await env.bar.write(0x1000 + 8, 2);
  co_await cycles(500);
  TB_CHECK(env.evt_count[EV_INV_DB] == events, "doorbell before the enable raised an invalid-doorbell event");
  if (!co_await env.enable()) co_return;
  uint32_t tail = co_await env.apb.read(f_sq(0, QF_DB));
  TB_CHECK(tail == 0, "admin SQ TAIL reads %u after a doorbell written before the enable", tail);
  co_await env.setup_msix(1);
  if (!co_await env.create_pair(1, 64)) co_return;
  {
    auto c = env.submit(1, env.make_rw(false, 1, 0, 7));
    co_await env.wait_done(c);
  }

  // After CC.EN is cleared; any SQE read would fall outside every SQ
  if (!co_await env.disable()) co_return;
  events = env.evt_count[EV_INV_DB];
  co_await env.bar.write(0x1000, 5);
  co_await env.bar.write(0x1000 + 8, 9);
  co_await env.bar.write(0x1004 + 8, 1);
  co_await cycles(500);
  TB_CHECK(env.evt_count[EV_INV_DB] == events, "doorbell while CSTS.RDY is 0 raised an invalid-doorbell event");
  TB_CHECK(env.host.reads_outstanding() == 0, "host read after a doorbell while CSTS.RDY is 0");
  if (!co_await env.enable()) co_return;
  tail = co_await env.apb.read(f_sq(0, QF_DB));
  TB_CHECK(tail == 0, "admin SQ TAIL reads %u after a doorbell written while CSTS.RDY was 0", tail);
  if (!co_await env.create_pair(1, 64)) co_return;
  Traffic t;
  t.count = 20;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

// Commands that fail several checks at once complete with the first in
// decode order
TB_TEST(status_precedence) {
  if (!co_await bringup(env, 1, 64)) co_return;
  struct Case {
    const char* what;
    CmdP cmd;
    unsigned status;
  };
  std::vector<Case> cases;
  auto fused = [](CmdP c) {
    c->dw[0] |= 1u << 8;
    return c;
  };
  auto psdt = [](CmdP c) {
    c->dw[0] |= 3u << 14;
    return c;
  };
  PrpOpts odd;
  odd.offset = 2;
  PrpOpts bad_list;
  bad_list.bad_list_entry = true;

  auto opc = env.make_rw(false, 0, 0, 0);
  opc->dw[0] = (opc->dw[0] & ~0xffu) | 0x7e;
  cases.push_back({"opcode, FUSE and NSID", fused(opc), ST_INVALID_OPCODE});
  cases.push_back({"FUSE and NSID", fused(env.make_rw(false, 33, 0, 0)), ST_INVALID_FIELD});
  cases.push_back({"PSDT and PRP1", psdt(env.make_rw(false, 1, 0, 7, odd)), ST_INVALID_FIELD});
  cases.push_back({"FUSE and LBA range", fused(env.make_write_zeroes(3, 4000, 200)), ST_INVALID_FIELD});
  cases.push_back({"PSDT and NSID of a flush", psdt(env.make_flush(0)), ST_INVALID_FIELD});
  cases.push_back({"FUSE of a flush of all", fused(env.make_flush(0xffffffffu)), ST_INVALID_FIELD});
  cases.push_back({"inactive NSID and LBA range", env.make_rw(false, 5, 1ull << 40, 7), ST_INVALID_NS});
  cases.push_back({"inactive NSID and PRP1", env.make_rw(true, 6, 0, 7, odd), ST_INVALID_NS});
  cases.push_back({"NSID FFFFFFFFh on a read", env.make_rw(false, 0xffffffffu, 0, 0), ST_INVALID_NS});
  cases.push_back({"NSID FFFFFFFFh on a DSM", env.make_dsm(0xffffffffu, 0, true, odd), ST_INVALID_NS});
  cases.push_back({"MDTS and LBA range", env.make_rw(false, 3, 0, 4096), ST_INVALID_FIELD});
  cases.push_back({"MDTS and PRP1", env.make_rw(true, 1, 0, 4096, odd), ST_INVALID_FIELD});
  cases.push_back({"MDTS and LBA range, 4 KiB blocks", env.make_rw(false, 2, (1ull << 21) - 8, 512), ST_INVALID_FIELD});
  cases.push_back({"PRP1 and LBA range", env.make_rw(false, 3, 4090, 7, odd), ST_PRP_OFFSET});
  cases.push_back({"PRP1 of a DSM", env.make_dsm(1, 3, false, odd), ST_PRP_OFFSET});
  cases.push_back({"LBA range and list entry offset", env.make_rw(false, 3, 4090, 31, bad_list), ST_LBA_RANGE});
  cases.push_back({"LBA range of write zeroes", env.make_write_zeroes(3, 4095, 1), ST_LBA_RANGE});

  for (auto& k : cases) {
    env.submit(1, k.cmd);
    TB_CHECK(k.cmd->exp_status == k.status, "test bug: reference model gives %03x for %s, table says %03x",
             k.cmd->exp_status, k.what, k.status);
    co_await env.wait_done(k.cmd);
    if (k.cmd->status != k.status) note("case failed: %s", k.what);
    TB_CHECK(k.cmd->dnr, "%s: DNR clear", k.what);
    auto good = env.submit(1, env.make_rw(false, 1, 8, 7));
    co_await env.wait_done(good);
  }

  // Queue creation: field checks first, then the tables, where an existing
  // SQ is reported before a missing CQ
  auto create = [&env](unsigned opc, unsigned qid, unsigned qsize, unsigned pc, unsigned arg) {
    auto c = env.new_cmd(opc);
    uint64_t base = (opc == 0x05 ? CQ_REGION : SQ_REGION) + ((uint64_t)(qid & 0xff) << 24) + (5ull << 32);
    c->dw[6] = (uint32_t)base;
    c->dw[7] = (uint32_t)(base >> 32);
    c->dw[10] = qid | qsize << 16;
    c->dw[11] = pc | (opc == 0x05 ? 2 : 0) | arg << 16;
    return c;
  };
  auto misaligned = create(0x05, 6, 15, 1, 6);
  misaligned->dw[6] |= 0x100;
  std::vector<Case> admin = {
      {"CQ: FUSE and QID 0", fused(create(0x05, 0, 15, 1, 1)), ST_INVALID_FIELD},
      {"CQ: QID 0 and QSIZE 0", create(0x05, 0, 0, 1, 1), ST_INVALID_QID},
      {"CQ: QSIZE 0 and PC 0", create(0x05, 5, 0, 0, 5), ST_INVALID_QSIZE},
      {"CQ: PC 0 and vector 200", create(0x05, 5, 15, 0, 200), ST_INVALID_FIELD},
      {"CQ: base not page aligned", misaligned, ST_INVALID_FIELD},
      {"CQ: exists and vector 200", create(0x05, 1, 15, 1, 200), ST_INVALID_VECTOR},
      {"SQ: QID 200 and CQID 0", create(0x01, 200, 15, 1, 0), ST_INVALID_QID},
      {"SQ: exists and CQID 0", create(0x01, 1, 15, 1, 0), ST_CQ_INVALID},
      {"SQ: exists and QSIZE 0", create(0x01, 1, 0, 1, 1), ST_INVALID_QSIZE},
      {"SQ: PC 0 and CQ missing", create(0x01, 5, 15, 0, 7), ST_INVALID_FIELD},
      {"SQ: exists and CQ missing", create(0x01, 1, 15, 1, 7), ST_INVALID_QID},
  };
  for (auto& k : admin) {
    env.submit(0, k.cmd);
    TB_CHECK(k.cmd->exp_status == k.status, "test bug: reference model gives %03x for %s, table says %03x",
             k.cmd->exp_status, k.what, k.status);
    co_await env.wait_done(k.cmd);
    if (k.cmd->status != k.status) note("case failed: %s", k.what);
    TB_CHECK(k.cmd->dnr, "%s: DNR clear", k.what);
  }
  auto after = env.submit(1, env.make_rw(true, 1, 64, 7));
  co_await env.wait_done(after);
  co_await env.drain();
}

}  // namespace tb
