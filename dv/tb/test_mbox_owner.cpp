// Mailbox requests for admin tags that firmware does not own
#include "tests.h"

namespace tb {

namespace {

constexpr unsigned REQ_XFER = 1, REQ_CPL = 2, REQ_HOLD = 3;

CmdP log_page_cmd(Env& env, size_t len) {
  auto c = env.new_cmd(0x02);
  uint32_t numd = len / 4 - 1;
  c->dw[10] = 0x02 | (numd & 0xffff) << 16;
  c->dw[11] = numd >> 16;
  c->c2h = true;
  env.build_prp(*c, len, PrpOpts{});
  for (size_t i = 0; i < len; i++) env.buf.mem.set(FW_SCRATCH + i, FwPolicy::log_byte(0x02, i));
  return c;
}

Task<bool> write_refused(Env& env, uint32_t addr, uint32_t data) {
  auto op = env.apb.push(true, addr, data);
  co_await until([o = op.get()] { return o->done; });
  co_return op->err;
}

uint32_t xfer_word(unsigned tag, unsigned len) { return tag | len << 13; }

// Sets up one controller-to-host page of the command's data, then writes XFER_CTRL
Task<bool> request_page(Env& env, unsigned tag, unsigned offset, unsigned total) {
  uint64_t addr = FW_SCRATCH + offset;
  co_await env.apb.write(F_XFER_ADDR_LO, (uint32_t)addr);
  co_await env.apb.write(F_XFER_ADDR_HI, (uint32_t)(addr >> 32));
  co_await env.apb.write(F_XFER_OFFSET, offset);
  co_await env.apb.write(F_XFER_TOTAL, total);
  co_return co_await write_refused(env, F_XFER_CTRL, xfer_word(tag, 4096));
}

// The refusal must show in EVT_STATUS, fw_irq_o and MB_REFUSE
Task<> check_refusal(Env& env, uint32_t before, uint32_t data, unsigned req, const char* what) {
  uint32_t evt = co_await env.apb.read(F_EVT_STATUS);
  TB_CHECK(evt & 1u << EV_MB_REFUSED, "%s: EVT_STATUS %08x without the refusal bit", what, evt);
  TB_CHECK(env.top->fw_irq_o, "%s: fw_irq_o low with the refusal event enabled", what);
  uint32_t want = (before >> 31) ? (before | 1u << 30) : (1u << 31 | req << 12 | (data & 1023));
  uint32_t got = co_await env.apb.read(F_MB_REFUSE);
  TB_CHECK(got == want, "%s: MB_REFUSE reads %08x, expected %08x", what, got, want);
  co_await env.apb.write(F_EVT_STATUS, 1u << EV_MB_REFUSED);
}

Task<> expect_refused(Env& env, uint32_t addr, uint32_t data, unsigned req, const char* what) {
  uint32_t before = co_await env.apb.read(F_MB_REFUSE);
  bool err = co_await write_refused(env, addr, data);
  TB_CHECK(err, "%s: write %08x to %04x answered without PSLVERR", what, data, addr);
  co_await check_refusal(env, before, data, req, what);
}

Task<> expect_taken(Env& env, uint32_t addr, uint32_t data, const char* what) {
  bool err = co_await write_refused(env, addr, data);
  TB_CHECK(!err, "%s: write %08x to %04x refused", what, data, addr);
  uint32_t evt = co_await env.apb.read(F_EVT_STATUS);
  TB_CHECK(!(evt & 1u << EV_MB_REFUSED), "%s: EVT_STATUS %08x shows a refusal", what, evt);
}

Task<> clear_refusals(Env& env) {
  co_await env.apb.write(F_MB_REFUSE, 1u << 31);
  uint32_t r = co_await env.apb.read(F_MB_REFUSE);
  TB_CHECK(r == 0, "MB_REFUSE reads %08x after its clear", r);
}

// The firmware model leaves the mailbox and the refusal event to the test
Task<> take_mailbox(Env& env) {
  env.fw_evt_mask &= ~(1u << EV_ADMIN | 1u << EV_MB_REFUSED);
  co_await env.apb.write(F_EVT_ENABLE, (1u << EV_COUNT) - 1 - (1u << EV_ADMIN));
}

Task<> give_back_mailbox(Env& env) {
  env.fw_evt_mask = (1u << EV_COUNT) - 1;
  co_await env.apb.write(F_EVT_STATUS, 1u << EV_ADMIN | 1u << EV_MB_REFUSED);
  co_await env.apb.write(F_EVT_ENABLE, (1u << EV_COUNT) - 1);
}

}  // namespace

// A tag never popped, one completed, one above the admin range, one popped
// before a pin reset and one popped before a controller reset
TB_TEST(mbox_unowned_tags) {
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await take_mailbox(env);
  uint64_t host_writes = 0;
  auto chained = env.host.on_write;
  env.host.on_write = [&host_writes, chained](const HostWrite& w) {
    host_writes++;
    if (chained) chained(w);
  };

  // Never popped
  co_await expect_refused(env, F_XFER_CTRL, xfer_word(0, 4096), REQ_XFER, "tag 0 never popped");
  co_await expect_refused(env, F_MB_HOLD, 1u << 31 | 2, REQ_HOLD, "hold of tag 2 never popped");
  co_await clear_refusals(env);
  if (log().failed) co_return;

  // Owned from the pop, refused again once its completion is taken
  auto c = log_page_cmd(env, 8192);
  env.submit(0, c);
  int tag = co_await pop_admin(env);
  if (tag < 0) co_return;
  co_await expect_taken(env, F_MB_HOLD, 1u << 31 | tag, "hold of a popped tag");
  co_await expect_taken(env, F_MB_HOLD, (uint32_t)tag, "release of a popped tag");
  size_t done = env.xfer_done.size();
  TB_CHECK(!co_await request_page(env, tag, 0, 8192), "page 0 of popped tag %d refused", tag);
  TB_CHECK(!co_await request_page(env, tag, 4096, 8192), "page 1 of popped tag %d refused", tag);
  co_await until([&env, done] { return env.xfer_done.size() >= done + 2; });
  c->exp_status = ST_OK;
  co_await env.apb.write(F_CPL_DW0, 0);
  co_await expect_taken(env, F_CPL_CTRL, (uint32_t)tag, "completion of a popped tag");
  co_await env.wait_done(c);
  co_await expect_refused(env, F_XFER_CTRL, xfer_word(tag, 4096), REQ_XFER, "transfer after the completion");
  co_await expect_refused(env, F_CPL_CTRL, (uint32_t)tag, REQ_CPL, "second completion");
  co_await expect_refused(env, F_MB_HOLD, (uint32_t)tag, REQ_HOLD, "release after the completion");
  co_await expect_refused(env, F_CPL_CTRL, 20, REQ_CPL, "completion of tag 20");
  co_await clear_refusals(env);
  if (log().failed) co_return;

  // Popped before a pin reset, with the stale context still in the RAM
  auto d = log_page_cmd(env, 8192);
  env.submit(0, d);
  int stale = co_await pop_admin(env);
  if (stale < 0) co_return;
  done = env.xfer_done.size();
  TB_CHECK(!co_await request_page(env, stale, 0, 8192), "page 0 of popped tag %d refused", stale);
  co_await until([&env, done] { return env.xfer_done.size() > done; });
  env.hard_reset(6);
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await take_mailbox(env);
  uint64_t writes = host_writes;
  uint32_t before = co_await env.apb.read(F_MB_REFUSE);
  TB_CHECK(before == 0, "MB_REFUSE reads %08x after rst_ni", before);
  TB_CHECK(co_await request_page(env, stale, 4096, 8192), "page 1 of tag %d popped before rst_ni taken", stale);
  co_await check_refusal(env, before, (uint32_t)stale, REQ_XFER, "transfer after rst_ni");
  co_await expect_refused(env, F_CPL_CTRL, (uint32_t)stale, REQ_CPL, "completion after rst_ni");
  co_await cycles(3000);
  TB_CHECK(host_writes == writes, "%llu host writes after refused requests for tag %d",
           (unsigned long long)(host_writes - writes), stale);
  uint32_t xd = co_await env.apb.read(F_XFER_DONE);
  TB_CHECK(!(xd >> 31), "XFER_DONE reads %08x after a refused transfer", xd);
  co_await clear_refusals(env);
  if (log().failed) co_return;

  // Popped before a controller reset, which firmware acknowledges as usual.
  // MB_REFUSE is kept through that reset.
  auto e = log_page_cmd(env, 4096);
  env.submit(0, e);
  int old = co_await pop_admin(env);
  if (old < 0) co_return;
  co_await expect_taken(env, F_MB_HOLD, 1u << 31 | old, "hold before the controller reset");
  co_await expect_refused(env, F_CPL_CTRL, 21, REQ_CPL, "completion of tag 21");
  if (!co_await env.disable()) co_return;
  if (!co_await env.enable()) co_return;
  before = co_await env.apb.read(F_MB_REFUSE);
  TB_CHECK(before == (1u << 31 | REQ_CPL << 12 | 21), "MB_REFUSE reads %08x after a controller reset", before);
  co_await expect_refused(env, F_MB_HOLD, (uint32_t)old, REQ_HOLD, "release after the controller reset");
  co_await expect_refused(env, F_XFER_CTRL, xfer_word(old, 4096), REQ_XFER, "transfer after the controller reset");
  uint32_t mb = co_await env.apb.read(F_MB_STATUS);
  TB_CHECK(mb == 0, "MB_STATUS reads %08x after the controller reset", mb);
  co_await clear_refusals(env);

  // Taken while the reset waits for its acknowledge, then dropped by the
  // clear. The request right behind CTL_ACK finds the tag released.
  auto f = log_page_cmd(env, 4096);
  env.submit(0, f);
  int late = co_await pop_admin(env);
  if (late < 0) co_return;
  env.fw_auto_ack_reset = false;
  uint64_t quiet = env.evt_count[EV_RESET_QUIET];
  uint32_t cc = co_await env.bar.read(R_CC);
  co_await env.bar.write(R_CC, cc & ~1u);
  co_await until([&env, quiet] { return env.evt_count[EV_RESET_QUIET] > quiet; });
  writes = host_writes;
  for (int k = 0; k < 4; k++)
    TB_CHECK(!co_await request_page(env, late, 0, 4096), "request %d of tag %d refused before the acknowledge", k, late);
  TB_CHECK(co_await request_page(env, late, 0, 4096), "fifth request of tag %d taken with four outstanding", late);
  uint32_t evt = co_await env.apb.read(F_EVT_STATUS);
  TB_CHECK(!(evt & 1u << EV_MB_REFUSED), "EVT_STATUS %08x shows a refusal for a full transfer queue", evt);
  mb = co_await env.apb.read(F_MB_STATUS);
  TB_CHECK(mb >> 31, "MB_STATUS reads %08x with four transfers waiting for the clear", mb);
  auto ack = env.apb.push(true, F_CTL_ACK, 1);
  auto behind = env.apb.push(true, F_CPL_CTRL, (uint32_t)late);
  co_await until([b = behind.get()] { return b->done; });
  TB_CHECK(!ack->err, "CTL_ACK answered with PSLVERR");
  TB_CHECK(behind->err, "CPL_CTRL of tag %d right behind CTL_ACK taken", late);
  before = co_await env.apb.read(F_MB_REFUSE);
  TB_CHECK(before == (1u << 31 | REQ_CPL << 12 | (unsigned)late), "MB_REFUSE reads %08x after CPL_CTRL behind CTL_ACK",
           before);
  co_await env.apb.write(F_EVT_STATUS, 1u << EV_MB_REFUSED);
  co_await clear_refusals(env);
  for (;;) {
    uint32_t csts = co_await env.bar.read(R_CSTS);
    if (!(csts & 1)) break;
    co_await cycles(20);
  }
  env.forget_controller_state(false);
  env.fw_auto_ack_reset = true;
  co_await cycles(2000);
  TB_CHECK(host_writes == writes, "%llu host writes from a transfer taken before the clear",
           (unsigned long long)(host_writes - writes));
  xd = co_await env.apb.read(F_XFER_DONE);
  TB_CHECK(!(xd >> 31), "XFER_DONE reads %08x after the clear", xd);
  mb = co_await env.apb.read(F_MB_STATUS);
  TB_CHECK(mb == 0, "MB_STATUS reads %08x after the clear", mb);
  if (!co_await env.enable()) co_return;
  if (log().failed) co_return;

  env.host.on_write = chained;
  co_await give_back_mailbox(env);
  co_await admin_rounds(env, 2);
  co_await env.drain();
}

}  // namespace tb
