// Register maps, sequencer states, shutdown notification values and an SQ created on a full CQ
#include "tests.h"

namespace tb {

// One APB access, with its PSLVERR
static Task<RegOpP> apb_op(Env& env, bool write, uint32_t addr, uint32_t data = 0) {
  auto op = env.apb.push(write, addr, data);
  co_await until([op = op.get()] { return op->done; });
  co_return op;
}

// Written all ones, then all zeros, each read back through its mask
static Task<> check_field_mask(Env& env, uint32_t addr, uint32_t mask, uint32_t restore) {
  for (uint32_t v : {0xffffffffu, 0u}) {
    auto w = co_await apb_op(env, true, addr, v);
    auto r = co_await apb_op(env, false, addr);
    TB_CHECK(!w->err && !r->err, "APB %04x: PSLVERR on a mapped register", addr);
    TB_CHECK(r->rdata == (v & mask), "APB %04x written %08x reads %08x, expected %08x", addr, v, r->rdata, v & mask);
  }
  co_await env.apb.write(addr, restore);
}

TB_TEST(apb_register_fields) {
  // Field masks of the writable registers, before any enable
  struct Field {
    uint32_t addr, mask, restore;
  };
  const Field fields[] = {
      {F_EVT_ENABLE, 0x7ff, 0},          {F_SLOT_BASE_LO, 0xfffff000u, 0}, {F_SLOT_BASE_HI, 0xff, 0},
      {F_ARB, 0xffffff07u, 0},           {F_COAL, 0xffff, 0},              {F_COAL_TICK, 0xffff, 48000},
      {F_PWR, 0xffff000fu, 256u << 16 | 2}, {F_VEC_CD + 4, 0xffffffffu, 0}, {F_NS + 16 * 7, 0xffffffffu, 0},
      {F_NS + 16 * 7 + 4, 0xffffffffu, 0}, {F_NS + 16 * 7 + 8, 0x3, 0},   {f_abort_id(2), 0xffffff, 0},
      {F_MB_SEL, 0x3ff, 0},              {F_XFER_ADDR_LO, 0xffffffffu, 0}, {F_XFER_ADDR_HI, 0xff, 0},
      {F_XFER_OFFSET, 0x3ffffc, 0},      {F_CPL_DW0, 0xffffffffu, 0},      {F_XFER_TOTAL, 0x3fffff, 0},
      {f_sq(100, QF_BASE_LO), 0xfffff000u, 0}, {f_sq(100, QF_BASE_HI), 0xffffffffu, 0},
      {f_sq(100, QF_SIZE), 0xffff, 0},   {f_cq(100, QF_SIZE), 0xffff, 0},  {f_cq(100, QF_BASE_LO), 0xfffff000u, 0},
  };
  for (const Field& f : fields) co_await check_field_mask(env, f.addr, f.mask, f.restore);

  // CFG of a queue that does not exist, written without the exists bit
  for (uint32_t addr : {f_sq(100, QF_CFG), f_cq(100, QF_CFG)}) {
    bool sq = addr < 0x6000;
    auto w = co_await apb_op(env, true, addr, 0xfffeffffu);
    auto r = co_await apb_op(env, false, addr);
    uint32_t want = sq ? 0x3ff : 0x1ff;
    TB_CHECK(!w->err && r->rdata == want, "%s 100 CFG written fffeffff reads %08x (PSLVERR %u), expected %08x",
             sq ? "SQ" : "CQ", r->rdata, w->err, want);
    co_await env.apb.write(addr, 0);
  }

  // Read-only words ignore writes without PSLVERR; CTL_ACK and CTL_FATAL read 0
  const uint32_t read_only[] = {F_ID, F_DBERR_INFO, F_CSTS_VIEW, F_CC_VIEW, F_SGL_SUPPORT, F_CTL_STATUS,
                                F_MB_STATUS, F_CTL_ACK, F_CTL_FATAL, f_sq(100, QF_DB), f_sq(100, QF_OUTSTANDING),
                                f_cq(100, QF_HEAD)};
  for (uint32_t addr : read_only) {
    auto before = co_await apb_op(env, false, addr);
    bool harmless = addr != F_CTL_ACK && addr != F_CTL_FATAL;
    if (harmless) {
      auto w = co_await apb_op(env, true, addr, 0x5a5a5a5au);
      TB_CHECK(!w->err, "APB write to read-only %04x answered PSLVERR", addr);
    }
    auto after = co_await apb_op(env, false, addr);
    TB_CHECK(!before->err && !after->err && after->rdata == before->rdata,
             "APB read-only %04x reads %08x after a write, %08x before", addr, after->rdata, before->rdata);
    if (!harmless) TB_CHECK(after->rdata == 0, "APB %04x reads %08x", addr, after->rdata);
  }
  uint32_t id = co_await env.apb.read(F_ID);
  TB_CHECK(id == 0x544e0100, "ID reads %08x", id);
  uint32_t sgls = co_await env.apb.read(F_SGL_SUPPORT);
  TB_CHECK(sgls == 0x00040002, "SGL_SUPPORT reads %08x", sgls);

  // Unmapped offsets answer PSLVERR and read zero, for reads and writes
  const uint32_t unmapped[] = {0x1000, 0x2000, 0x3000, 0x3ffc, 0x8000, 0xc000, 0xfffc,
                               0x0038, 0x00fc, 0x010c, 0x0214, 0x0600, 0x0880};
  for (uint32_t addr : unmapped) {
    auto w = co_await apb_op(env, true, addr, 0xffffffffu);
    auto r = co_await apb_op(env, false, addr);
    TB_CHECK(w->err && r->err && r->rdata == 0, "unmapped APB %04x: write PSLVERR %u, read PSLVERR %u data %08x", addr,
             w->err, r->err, r->rdata);
  }

  // After enable: BASE, SIZE and CFG of an existing queue refuse writes with
  // PSLVERR, other than clearing exists
  if (!co_await bringup(env, 1, 32)) co_return;
  for (unsigned f : {QF_BASE_LO, QF_BASE_HI, QF_SIZE, QF_CFG})
    for (bool cq : {false, true}) {
      uint32_t addr = cq ? f_cq(1, f) : f_sq(1, f);
      uint32_t before = co_await env.apb.read(addr);
      uint32_t value = f == QF_CFG ? (before ^ 0x3) : (before ^ 0x5000);
      auto w = co_await apb_op(env, true, addr, value);
      uint32_t after = co_await env.apb.read(addr);
      TB_CHECK(w->err && after == before, "%s 1 field %u written %08x: PSLVERR %u, reads %08x, was %08x",
               cq ? "CQ" : "SQ", f, value, w->err, after, before);
    }
  Traffic t;
  t.count = 30;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

// BAR0 offsets that are reserved, read only or unmapped
TB_TEST(bar0_map) {
  co_await env.fw_init();
  uint32_t cap_lo = co_await env.bar.read(R_CAP), cap_hi = co_await env.bar.read(R_CAP + 4);
  uint32_t vs = co_await env.bar.read(R_VS);
  const uint32_t junk = 0xa5a5a5a5u;
  for (uint32_t addr : {R_CAP, R_CAP + 4, R_VS, 0x0cu, 0x10u, 0x18u, R_CSTS, 0x20u}) co_await env.bar.write(addr, junk);
  uint32_t got = co_await env.bar.read(R_CAP);
  TB_CHECK(got == cap_lo, "CAP low reads %08x after a write", got);
  got = co_await env.bar.read(R_CAP + 4);
  TB_CHECK(got == cap_hi, "CAP high reads %08x after a write", got);
  got = co_await env.bar.read(R_VS);
  TB_CHECK(got == vs, "VS reads %08x after a write", got);
  for (uint32_t addr : {0x0cu, 0x10u, 0x18u, R_CSTS, 0x20u}) {
    got = co_await env.bar.read(addr);
    TB_CHECK(got == 0, "BAR0 %02x reads %08x after a write", addr, got);
  }

  // Reserved CC bits, and the low bits of ACQ
  co_await env.bar.write(R_CC, 0xff00000eu);
  got = co_await env.bar.read(R_CC);
  TB_CHECK(got == 0, "CC written ff00000e reads %08x", got);
  co_await env.bar.write(R_ACQ, 0xffffffffu);
  got = co_await env.bar.read(R_ACQ);
  TB_CHECK(got == 0xfffff000u, "ACQ low written ffffffff reads %08x", got);

  // Unmapped offsets, doorbells, the table past vector 128 and the PBA past
  // its five words read as zero and keep nothing
  const uint32_t zero[] = {0x38, 0x3c, 0x100, 0xffc, 0x2810, 0x2ffc, 0x3014, 0x3ffc};
  for (uint32_t addr : zero) co_await env.bar.write(addr, junk);
  for (uint32_t addr : zero) {
    got = co_await env.bar.read(addr);
    TB_CHECK(got == 0, "BAR0 %04x reads %08x after a write", addr, got);
  }
  if (!co_await bringup(env, 1, 32)) co_return;
  std::vector<CmdP> cmds;
  for (int i = 0; i < 3; i++) cmds.push_back(env.submit(1, env.make_rw(false, 1, 8 * i, 0)));
  for (uint32_t addr : {0x1000u, 0x1004u, 0x1008u, 0x100cu, 0x1ffcu}) {
    got = co_await env.bar.read(addr);
    TB_CHECK(got == 0, "doorbell %04x reads %08x", addr, got);
  }
  for (auto& c : cmds) co_await env.wait_done(c);
  co_await env.drain();
}

// Shutdown with the reserved SHN value 11b, SHN written back to 00b, and a
// normal shutdown made abrupt
TB_TEST(shutdown_shn_edges) {
  if (!co_await bringup(env, 2, 64)) co_return;
  Traffic t;
  t.queues = {1, 2};
  t.depth = 16;
  t.count = 100000;
  t.max_blocks = 64;
  auto tr = start_traffic(env, t);
  co_await cycles(6000);
  tr->stop = true;
  for (unsigned q = 0; q < NUM_QUEUES; q++)
    for (auto& [cid, c] : env.sq[q].out) c->any_status = true;
  uint64_t cancels = env.be.cancels;
  if (!co_await env.shutdown(3)) co_return;
  TB_CHECK(env.be.cancels == cancels + 1, "SHN 11b sent %llu cancels, expected one cancel-all",
           (unsigned long long)(env.be.cancels - cancels));
  for (unsigned q = 1; q <= 2; q++)
    TB_CHECK(env.sq[q].fetched == env.sq[q].completed, "SQ %u: %llu fetched, %llu completed at shutdown", q,
             (unsigned long long)env.sq[q].fetched, (unsigned long long)env.sq[q].completed);

  // SHN back to 00b does not restart fetch, and the controller stays ready
  uint32_t cc = co_await env.bar.read(R_CC);
  co_await env.bar.write(R_CC, cc & ~(3u << 14));
  uint64_t sqe_read = env.sq[1].last_sqe_ar;
  auto late = env.submit(1, env.make_rw(false, 1, 1ull << 23, 7));
  co_await cycles(5000);
  uint32_t csts = co_await env.bar.read(R_CSTS);
  TB_CHECK((csts & 1) && ((csts >> 2) & 3) == 2, "CSTS reads %08x after SHN went back to 00b", csts);
  TB_CHECK(!late->done && env.sq[1].last_sqe_ar == sqe_read, "command fetched after a completed shutdown");
  uint32_t tail = co_await env.apb.read(f_sq(1, QF_DB));
  TB_CHECK(tail == env.sq[1].tail, "SQ 1 TAIL reads %u after a doorbell at %u while shut down", tail,
           env.sq[1].tail);
  if (!co_await env.disable()) co_return;
  TB_CHECK(late->dropped && !late->done, "command rung after the shutdown completed");

  // A normal shutdown sends no cancel until it is made abrupt
  if (!co_await env.enable()) co_return;
  for (unsigned q = 1; q <= 2; q++)
    if (!co_await env.create_pair(q, 64)) co_return;
  env.be.lat_min = 3000;
  env.be.lat_max = 6000;
  Traffic slow;
  slow.queues = {1, 2};
  slow.depth = 16;
  slow.count = 100000;
  slow.max_blocks = 16;
  auto ts = start_traffic(env, slow);
  co_await cycles(4000);
  ts->stop = true;
  cancels = env.be.cancels;
  cc = co_await env.bar.read(R_CC);
  co_await env.bar.write(R_CC, (cc & ~(3u << 14)) | 1u << 14);
  co_await cycles(500);
  csts = co_await env.bar.read(R_CSTS);
  TB_CHECK(((csts >> 2) & 3) == 1, "CSTS %08x 500 cycles into a normal shutdown behind a slow back end", csts);
  TB_CHECK(env.be.cancels == cancels, "normal shutdown sent a cancel");
  for (unsigned q = 0; q < NUM_QUEUES; q++)
    for (auto& [cid, c] : env.sq[q].out) c->any_status = true;
  if (!co_await env.shutdown(2)) co_return;
  TB_CHECK(env.be.cancels == cancels + 1, "shutdown made abrupt sent %llu cancels",
           (unsigned long long)(env.be.cancels - cancels));
  env.be.lat_min = 20;
  env.be.lat_max = 300;
  if (!co_await env.disable()) co_return;
  if (!co_await bringup(env, 1, 64)) co_return;
  Traffic more;
  more.count = 20;
  auto tm = start_traffic(env, more);
  co_await until([tm = tm.get()] { return tm->done == tm->count; });
  co_await env.drain();
}

// An SQ created on a CQ that is full with parked completions, and rung
TB_TEST(create_sq_on_full_cq) {
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;
  co_await env.setup_msix(1);
  co_await env.setup_msix(2);
  if (!co_await env.create_cq(1, 4, 1)) co_return;
  if (!co_await env.create_sq(1, 32, 1)) co_return;
  if (!co_await env.create_pair(3, 32, 2)) co_return;
  env.cq[1].reap = false;
  std::vector<CmdP> cmds;
  for (int i = 0; i < 10; i++) cmds.push_back(env.submit(1, env.make_rw(false, 1, 8 * i, 0)));
  co_await until([&env] { return env.cq[1].posted == 3; });
  co_await cycles(2000);

  if (!co_await env.create_sq(2, 16, 1)) co_return;
  for (int i = 0; i < 6; i++) cmds.push_back(env.submit(2, env.make_rw(i & 1, 1, 4096 + 8 * i, 0)));
  Traffic t;
  t.queues = {3};
  t.count = 40;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  TB_CHECK(env.cq[1].posted == 3, "CQ 1 of 4 entries holds %llu", (unsigned long long)env.cq[1].posted);
  uint32_t phase = co_await env.apb.read(f_cq(1, QF_HEAD));
  TB_CHECK(phase & 2, "CQ 1 waiting bit clear while full, PHASE reads %x", phase);
  env.cq[1].reap = true;
  for (auto& c : cmds) co_await env.wait_done(c);
  co_await env.drain();
}

static Task<uint32_t> ctl_status(Env& env) {
  uint32_t v = co_await env.apb.read(F_CTL_STATUS);
  co_return v;
}

// Polls CTL_STATUS until it reads want, and fails after a while
static Task<bool> wait_ctl(Env& env, uint32_t want, const char* what) {
  uint64_t t0 = env.now;
  uint32_t got = 0;
  for (;;) {
    got = co_await ctl_status(env);
    if (got == want) co_return true;
    if (env.now - t0 > 100000) break;
    co_await cycles(20);
  }
  fail("%s: CTL_STATUS reads %x, expected %x", what, got, want);
  co_return false;
}

// The sequencer states of the CTL_STATUS table, each acknowledge taken only
// in its own wait
TB_TEST(ctl_status_states) {
  co_await env.fw_init();
  uint32_t st = co_await ctl_status(env);
  TB_CHECK(st == 0, "CTL_STATUS reads %x after reset", st);
  co_await env.apb.write(F_CTL_ACK, 3);
  co_await cycles(20);
  st = co_await ctl_status(env);
  TB_CHECK(st == 0, "CTL_STATUS reads %x after a CTL_ACK while off", st);

  // A bad CC fails the enable, and clearing EN resets it
  co_await env.bar.write(R_AQA, 31 | 31 << 16);
  co_await env.bar.write(R_CC, 1 | 6 << 16 | 4 << 20 | 1 << 7);
  if (!co_await wait_ctl(env, 2, "bad MPS")) co_return;
  co_await env.bar.write(R_CC, 0);
  if (!co_await wait_ctl(env, 0, "EN cleared after a failed enable")) co_return;

  if (!co_await env.enable()) co_return;
  st = co_await ctl_status(env);
  TB_CHECK(st == 3, "CTL_STATUS reads %x when ready", st);
  co_await env.apb.write(F_CTL_ACK, 3);
  co_await cycles(100);
  st = co_await ctl_status(env);
  uint32_t csts = co_await env.bar.read(R_CSTS);
  TB_CHECK(st == 3 && csts == 1, "CTL_ACK while ready: CTL_STATUS %x, CSTS %08x", st, csts);

  // Shutdown quiet waits for CTL_ACK bit 1 and ignores bit 0
  env.fw_auto_ack_shutdown = false;
  uint64_t quiet = env.evt_count[EV_SHUTDOWN_QUIET];
  uint32_t cc = co_await env.bar.read(R_CC);
  co_await env.bar.write(R_CC, cc | 1u << 14);
  if (!co_await wait_ctl(env, 5 | 1u << 5, "normal shutdown, idle")) co_return;
  csts = co_await env.bar.read(R_CSTS);
  TB_CHECK(((csts >> 2) & 3) == 1, "CSTS %08x while the shutdown waits for its acknowledge", csts);
  co_await cycles(100);
  TB_CHECK(env.evt_count[EV_SHUTDOWN_QUIET] == quiet + 1, "%llu shutdown quiet events",
           (unsigned long long)(env.evt_count[EV_SHUTDOWN_QUIET] - quiet));
  co_await env.apb.write(F_CTL_ACK, 1);
  co_await cycles(20);
  st = co_await ctl_status(env);
  TB_CHECK(st == (5 | 1u << 5), "CTL_STATUS reads %x after acknowledging a reset during a shutdown", st);
  co_await env.apb.write(F_CTL_ACK, 2);
  if (!co_await wait_ctl(env, 6, "shutdown acknowledged")) co_return;
  csts = co_await env.bar.read(R_CSTS);
  TB_CHECK(csts == (1u | 2u << 2), "CSTS %08x after the shutdown completed", csts);
  env.fw_auto_ack_shutdown = true;

  // Reset quiet waits for CTL_ACK bit 0 and ignores bit 1; RDY falls after
  env.fw_auto_ack_reset = false;
  cc = co_await env.bar.read(R_CC);
  co_await env.bar.write(R_CC, cc & ~1u);
  if (!co_await wait_ctl(env, 9 | 1u << 4, "controller reset, idle")) co_return;
  csts = co_await env.bar.read(R_CSTS);
  TB_CHECK(csts & 1, "CSTS %08x before the reset was acknowledged", csts);
  co_await env.apb.write(F_CTL_ACK, 2);
  co_await cycles(20);
  st = co_await ctl_status(env);
  TB_CHECK(st == (9 | 1u << 4), "CTL_STATUS reads %x after acknowledging a shutdown during a reset", st);
  co_await env.apb.write(F_CTL_ACK, 1);
  if (!co_await wait_ctl(env, 0, "reset acknowledged")) co_return;
  csts = co_await env.bar.read(R_CSTS);
  TB_CHECK(csts == 0, "CSTS %08x after the reset", csts);
  env.forget_controller_state(false);

  // An FLR holds FLR_DONE until flr_req_i falls
  if (!co_await bringup(env, 1, 32)) co_return;
  env.top->flr_req_i = 1;
  if (!co_await wait_ctl(env, 9 | 1u << 4, "FLR, idle")) co_return;
  TB_CHECK(!env.top->flr_done_o, "flr_done_o high before the acknowledge");
  co_await env.apb.write(F_CTL_ACK, 1);
  if (!co_await wait_ctl(env, 11, "FLR acknowledged")) co_return;
  TB_CHECK(env.top->flr_done_o, "flr_done_o low in FLR_DONE");
  env.forget_controller_state(true);
  env.top->flr_req_i = 0;
  if (!co_await wait_ctl(env, 0, "flr_req_i fallen")) co_return;
  TB_CHECK(!env.top->flr_done_o, "flr_done_o high after flr_req_i fell");
  env.fw_auto_ack_reset = true;
  if (!co_await bringup(env, 1, 32)) co_return;
  Traffic t;
  t.count = 20;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

// CTL_FATAL sets CSTS.CFS without stopping the controller, and the next
// controller reset clears it
TB_TEST(ctl_fatal_status) {
  if (!co_await bringup(env, 1, 64)) co_return;
  Traffic t;
  t.depth = 8;
  t.count = 60;
  auto tr = start_traffic(env, t);
  co_await cycles(2000);
  co_await env.apb.write(F_CTL_FATAL, 1);
  uint32_t csts = co_await env.bar.read(R_CSTS), view = co_await env.apb.read(F_CSTS_VIEW);
  TB_CHECK(csts == 3 && view == 3, "CSTS %08x, CSTS_VIEW %08x after CTL_FATAL", csts, view);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  csts = co_await env.bar.read(R_CSTS);
  uint32_t st = co_await ctl_status(env);
  TB_CHECK(csts == 3 && st == 3, "CSTS %08x, CTL_STATUS %x after traffic under CFS", csts, st);
  if (!co_await env.disable()) co_return;
  csts = co_await env.bar.read(R_CSTS);
  TB_CHECK(csts == 0, "CSTS %08x after the controller reset", csts);
  if (!co_await bringup(env, 1, 64)) co_return;
  {
    auto c = env.submit(1, env.make_rw(true, 1, 64, 7));
    co_await env.wait_done(c);
  }
  co_await env.drain();
}

}  // namespace tb
