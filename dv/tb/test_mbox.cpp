// Mailbox requests for admin tags firmware does not own
#include "soak.h"

namespace tb {

enum StaleKind { STALE_PIN, STALE_CC, STALE_FLR };
static const char* const STALE_NAMES[] = {"rst_ni", "controller reset", "FLR"};

// Takes the admin and done events away from the firmware model, which
// still reads MB_REFUSE on every refusal event
static Task<> own_mailbox(Env& env, bool own) {
  const uint32_t bits = 1u << EV_ADMIN | 1u << EV_XFER_DONE;
  const uint32_t all = (1u << EV_COUNT) - 1;
  if (own)
    env.fw_evt_mask &= ~bits;
  else
    env.fw_evt_mask |= bits;
  co_await env.apb.write(F_EVT_ENABLE, own ? all & ~bits : all);
  if (!own) co_await env.apb.write(F_EVT_STATUS, bits);
}

static CmdP identify(Env& env) {
  auto c = env.new_cmd(0x06);
  c->c2h = true;
  c->dw[10] = 1;
  env.build_prp(*c, 4096, PrpOpts{});
  return c;
}

// Any transfer the design starts on the master ports or the back end
struct PortWatch {
  uint64_t host_aw = 0, host_ar = 0, buf_ar = 0, buf_aw = 0, desc = 0;
  uint64_t host_aw_addr = 0, host_ar_addr = 0, buf_ar_addr = 0;
};

// Nothing may move while refused requests settle, with no other work running
static Task<> expect_still(Env& env, uint64_t window, const char* what) {
  co_await until([&env] { return env.host.idle() && env.buf.idle() && env.be.idle(); });
  co_await cycles(50);
  auto watch = std::make_shared<PortWatch>();
  PortWatch* w = watch.get();
  auto before = env.each_cycle;
  env.each_cycle = [&env, w, before] {
    if (before) before();
    Vtn_top* t = env.top;
    if (t->m_host_awvalid_o && !w->host_aw++) w->host_aw_addr = t->m_host_awaddr_o;
    if (t->m_host_arvalid_o && !w->host_ar++) w->host_ar_addr = t->m_host_araddr_o;
    if (t->m_buf_arvalid_o && !w->buf_ar++) w->buf_ar_addr = t->m_buf_araddr_o;
    w->buf_aw += t->m_buf_awvalid_o;
    w->desc += t->be_desc_valid_o;
  };
  uint64_t cqes = env.cqe_count;
  co_await cycles(window);
  env.each_cycle = before;
  TB_CHECK(!w->host_aw, "%s: host write of %" PRIx64 " after refused requests", what, w->host_aw_addr);
  TB_CHECK(!w->host_ar, "%s: host read of %" PRIx64 " after refused requests", what, w->host_ar_addr);
  TB_CHECK(!w->buf_ar, "%s: buffer read of %" PRIx64 " after refused requests", what, w->buf_ar_addr);
  TB_CHECK(!w->buf_aw && !w->desc, "%s: buffer write or back-end descriptor after refused requests", what);
  TB_CHECK(env.cqe_count == cqes, "%s: %llu CQEs after refused requests", what,
           (unsigned long long)(env.cqe_count - cqes));
  uint32_t done = co_await env.apb.read(F_XFER_DONE);
  TB_CHECK(!(done >> 31), "%s: XFER_DONE reads %08x after refused requests", what, done);
}

static const char* const REQUEST_NAMES[] = {"", "XFER_CTRL", "CPL_CTRL", "MB_HOLD"};

// Event 10 and MB_REFUSE read and cleared by the test, for while the
// firmware model does not see the event
static Task<> check_refusal(Env& env, uint32_t want, const char* what) {
  uint32_t status = co_await env.apb.read(F_EVT_STATUS);
  TB_CHECK((status >> EV_MB_REFUSED) & 1, "%s: EVT_STATUS %08x after a refusal", what, status);
  uint32_t word = co_await env.apb.read(F_MB_REFUSE);
  TB_CHECK(word == want, "%s: MB_REFUSE reads %08x, expected %08x", what, word, want);
  auto ignored = env.apb.push(true, F_MB_REFUSE, ~MB_REFUSE_VALID);
  co_await until([op = ignored.get()] { return op->done; });
  word = co_await env.apb.read(F_MB_REFUSE);
  TB_CHECK(!ignored->err && word == want, "%s: MB_REFUSE written %08x (PSLVERR %u) reads %08x, expected %08x", what,
           ~MB_REFUSE_VALID, ignored->err, word, want);
  co_await env.apb.write(F_MB_REFUSE, MB_REFUSE_VALID);
  co_await env.apb.write(F_EVT_STATUS, 1u << EV_MB_REFUSED);
  word = co_await env.apb.read(F_MB_REFUSE);
  TB_CHECK(word == 0, "%s: MB_REFUSE reads %08x after it was cleared", what, word);
}

// A request that must be taken
static Task<> expect_taken(Env& env, uint32_t addr, uint32_t word, const char* what) {
  auto op = env.apb.push(true, addr, word);
  co_await until([op = op.get()] { return op->done; });
  TB_CHECK(!op->err, "%s: write of %08x to %03x refused", what, word, addr);
}

// One request for a tag firmware does not own: it is answered with PSLVERR,
// and the firmware model takes the refusal event and reads MB_REFUSE. With
// events off (after rst_ni, before the firmware settings) the test reads
// them itself. Transfers point at the buffer range nothing may touch.
static Task<> expect_refused(Env& env, MbRequest request, unsigned tag, const char* what, bool events_on = true) {
  RegOpP op;
  if (request == MB_REQ_CPL) {
    co_await env.apb.write(F_CPL_DW0, 0xbad00000u | tag);
    op = env.apb.push(true, F_CPL_CTRL, tag | Env::MISUSE_STATUS << 17);
  } else if (request == MB_REQ_XFER) {
    uint64_t addr = FW_STALE + 4096ull * tag;
    co_await env.apb.write(F_XFER_ADDR_LO, (uint32_t)addr);
    co_await env.apb.write(F_XFER_ADDR_HI, (uint32_t)(addr >> 32));
    co_await env.apb.write(F_XFER_OFFSET, 0);
    co_await env.apb.write(F_XFER_TOTAL, 4096);
    op = env.apb.push(true, F_XFER_CTRL, tag | 4096u << 13);
  } else {
    op = env.apb.push(true, F_MB_HOLD, tag | 1u << 31);
  }
  uint64_t events = env.evt_count[EV_MB_REFUSED];
  size_t words = env.mb_refuse_words.size();
  co_await until([op = op.get()] { return op->done; });
  const char* name = REQUEST_NAMES[request];
  TB_CHECK(op->err, "%s: %s for tag %u answered without PSLVERR", what, name, tag);
  uint32_t want = refuse_word(request, tag);
  if (!events_on) {
    co_await check_refusal(env, want, what);
    co_return;
  }
  uint64_t t0 = env.now;
  co_await until([&env, events, t0] { return env.evt_count[EV_MB_REFUSED] > events || env.now - t0 > 2000; });
  if (env.evt_count[EV_MB_REFUSED] == events || env.mb_refuse_words.size() == words) {
    fail("%s: no refusal event after %s for tag %u", what, name, tag);
    co_return;
  }
  uint32_t word = env.mb_refuse_words.back();
  TB_CHECK(word == want, "%s: MB_REFUSE reads %08x after %s for tag %u, expected %08x", what, word, name, tag,
           want);
}

// Every admin tag and one above the range, none of them owned
static Task<> refuse_every_tag(Env& env, const char* what) {
  for (unsigned tag = 0; tag <= RefMailbox::ADMIN_TAGS && !log().failed; tag++)
    for (MbRequest request : {MB_REQ_XFER, MB_REQ_CPL, MB_REQ_HOLD}) co_await expect_refused(env, request, tag, what);
  uint32_t mb = co_await env.apb.read(F_MB_STATUS);
  TB_CHECK(((mb >> 16) & 0x7ff) == 0, "%s: MB_STATUS %08x shows held tags after refused holds", what, mb);
}

// Firmware queues the data of a popped Identify in one transfer request
static Task<> send_identify(Env& env, CmdP c, unsigned tag) {
  uint64_t src = FW_SCRATCH + 4096ull * tag;
  for (unsigned i = 0; i < 4096; i++) env.buf.mem.set(src + i, FwPolicy::identify_byte(c->dw[10] & 0xff, i));
  co_await env.apb.write(F_XFER_ADDR_LO, (uint32_t)src);
  co_await env.apb.write(F_XFER_ADDR_HI, (uint32_t)(src >> 32));
  co_await env.apb.write(F_XFER_OFFSET, 0);
  co_await env.apb.write(F_XFER_TOTAL, 4096);
  auto op = env.apb.push(true, F_XFER_CTRL, tag | 4096u << 13);
  co_await until([op = op.get()] { return op->done; });
  TB_CHECK(!op->err, "XFER_CTRL for owned tag %u refused", tag);
}

static Task<> read_done_event(Env& env, unsigned tag) {
  uint64_t t0 = env.now;
  uint32_t done = 0;
  while (!(done >> 31) && env.now - t0 < 20000) {
    co_await cycles(20);
    done = co_await env.apb.read(F_XFER_DONE);
  }
  TB_CHECK(done == (1u << 31 | tag), "XFER_DONE reads %08x for the transfer of tag %u", done, tag);
}

// Normal work after the refusals: admin commands through firmware, and I/O
static Task<> normal_work(Env& env) {
  co_await own_mailbox(env, false);
  for (unsigned i = 0; i < 3 && !log().failed; i++) {
    auto c = identify(env);
    co_await env.run_admin(c);
  }
  co_await admin_rounds(env, 2);
  Traffic t;
  t.depth = 12;
  t.count = 48;
  t.max_blocks = 32;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

static Task<bool> wait_ctl_ack_state(Env& env) {
  uint64_t t0 = env.now;
  for (;;) {
    uint32_t status = co_await env.apb.read(F_CTL_STATUS);
    if ((status >> 4) & 1) co_return true;
    if (env.now - t0 > 100000) break;
    co_await cycles(20);
  }
  fail("the reset never waited for its acknowledge");
  co_return false;
}

// Firmware pops an Identify, the instance is reset, and firmware goes on
// with the old tag: during the reset, after it, and after the next enable.
// Until the clear the tag is still owned, so its requests are taken, but
// the clear drops them.
static Task<> stale_tag(Env& env, StaleKind kind) {
  const char* what = STALE_NAMES[kind];
  env.mb_refusals_ok = true;
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await own_mailbox(env, true);
  auto old = identify(env);
  env.submit(0, old);
  int tag = co_await pop_admin(env);
  if (tag < 0) co_return;
  old->any_status = true;
  co_await cycles(urand(10, 200));

  if (kind == STALE_PIN) {
    env.hard_reset(8);
    auto first = env.apb.push(true, F_XFER_CTRL, tag | 4096u << 13);
    co_await until([op = first.get()] { return op->done; });
    TB_CHECK(first->err, "%s: XFER_CTRL for tag %d in the first cycle after answered without PSLVERR", what, tag);
    co_await check_refusal(env, refuse_word(MB_REQ_XFER, tag), what);
    for (MbRequest request : {MB_REQ_XFER, MB_REQ_CPL, MB_REQ_HOLD})
      co_await expect_refused(env, request, tag, what, false);

    // The example the specification gives
    auto op = env.apb.push(true, F_CPL_CTRL, 3);
    co_await until([op = op.get()] { return op->done; });
    TB_CHECK(op->err, "%s: CPL_CTRL of 3 answered without PSLVERR", what);
    co_await check_refusal(env, 0x80002003u, what);
  } else {
    // The test takes the refusal event through the reset, to see that
    // MB_REFUSE and event 10 are kept
    env.fw_evt_mask &= ~(1u << EV_MB_REFUSED);
    auto above = env.apb.push(true, F_CPL_CTRL, 20);
    co_await until([op = above.get()] { return op->done; });
    TB_CHECK(above->err, "%s: CPL_CTRL for tag 20 answered without PSLVERR", what);

    env.fw_auto_ack_reset = false;
    if (kind == STALE_CC) {
      uint32_t cc = co_await env.bar.read(R_CC);
      co_await env.bar.write(R_CC, cc & ~1u);
    } else {
      env.top->flr_req_i = 1;
    }
    if (!co_await wait_ctl_ack_state(env)) co_return;
    uint64_t addr = FW_STALE + 0x100000;
    co_await env.apb.write(F_XFER_ADDR_LO, (uint32_t)addr);
    co_await env.apb.write(F_XFER_ADDR_HI, (uint32_t)(addr >> 32));
    co_await env.apb.write(F_XFER_OFFSET, 0);
    co_await env.apb.write(F_XFER_TOTAL, 4096);
    co_await expect_taken(env, F_XFER_CTRL, tag | 4096u << 13, "transfer during the reset");
    co_await expect_taken(env, F_MB_HOLD, tag | 1u << 31, "hold during the reset");
    co_await env.apb.write(F_CPL_DW0, 0xbad00000u);
    co_await expect_taken(env, F_CPL_CTRL, tag | Env::MISUSE_STATUS << 17, "completion during the reset");
    auto second = env.apb.push(true, F_CPL_CTRL, tag | Env::MISUSE_STATUS << 17);
    co_await until([op = second.get()] { return op->done; });
    TB_CHECK(second->err, "%s: second completion during the reset answered without PSLVERR", what);
    co_await cycles(500);
    co_await env.apb.write(F_CTL_ACK, 1);
    env.fw_auto_ack_reset = true;

    if (kind == STALE_CC) {
      uint64_t t0 = env.now;
      for (;;) {
        uint32_t csts = co_await env.bar.read(R_CSTS);
        if (!(csts & 1)) break;
        if (env.now - t0 > 100000) {
          fail("CSTS.RDY still set long after CC.EN cleared");
          co_return;
        }
        co_await cycles(20);
      }
      env.forget_controller_state(false);
    } else {
      uint64_t t0 = env.now;
      co_await until([&env, t0] { return env.top->flr_done_o || env.now - t0 > 100000; });
      if (!env.top->flr_done_o) {
        fail("flr_done_o did not rise");
        co_return;
      }
      env.forget_controller_state(true);
      env.top->flr_req_i = 0;
      co_await until([&env] { return !env.top->flr_done_o; });
    }
    co_await check_refusal(env, refuse_word(MB_REQ_CPL, 20) | 1u << 30, what);
    env.fw_evt_mask |= 1u << EV_MB_REFUSED;
    uint32_t mb = co_await env.apb.read(F_MB_STATUS);
    TB_CHECK(mb == 0, "%s: MB_STATUS %08x after the reset", what, mb);
    uint32_t done = co_await env.apb.read(F_XFER_DONE);
    TB_CHECK(!(done >> 31), "%s: XFER_DONE reads %08x after the clear", what, done);
    for (MbRequest request : {MB_REQ_XFER, MB_REQ_CPL, MB_REQ_HOLD}) co_await expect_refused(env, request, tag, what);
  }
  co_await expect_still(env, 3000, what);

  // Up again, and the old tag is still not owned
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await own_mailbox(env, true);
  for (MbRequest request : {MB_REQ_XFER, MB_REQ_CPL, MB_REQ_HOLD}) co_await expect_refused(env, request, tag, what);
  co_await expect_still(env, 3000, what);
  co_await normal_work(env);
}

TB_TEST(mbox_stale_pin) { co_await stale_tag(env, STALE_PIN); }
TB_TEST(mbox_stale_cc) { co_await stale_tag(env, STALE_CC); }
TB_TEST(mbox_stale_flr) { co_await stale_tag(env, STALE_FLR); }

// A tag whose completion firmware has given, before and after its CQE, then
// every tag with none owned, and the tag of a command still queued
TB_TEST(mbox_done_tag) {
  env.mb_refusals_ok = true;
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await own_mailbox(env, true);

  // Slow buffer reads keep the transfer, and so the CQE, back while the
  // tag is tried again
  auto c = identify(env);
  env.submit(0, c);
  int tag = co_await pop_admin(env);
  if (tag < 0) co_return;
  env.buf.lat_min = env.buf.lat_max = 3000;
  co_await send_identify(env, c, tag);
  co_await env.apb.write(F_CPL_DW0, 0);
  auto op = env.apb.push(true, F_CPL_CTRL, (unsigned)tag);
  co_await until([op = op.get()] { return op->done; });
  TB_CHECK(!op->err, "CPL_CTRL for owned tag %d refused", tag);
  for (MbRequest request : {MB_REQ_CPL, MB_REQ_XFER, MB_REQ_HOLD})
    co_await expect_refused(env, request, tag, "completed, CQE not yet seen");
  TB_CHECK(!c->done, "Identify completed before its transfer could have read the buffer");
  env.buf.lat_min = 2;
  env.buf.lat_max = 40;
  co_await read_done_event(env, tag);
  co_await env.wait_done(c);
  for (MbRequest request : {MB_REQ_XFER, MB_REQ_CPL, MB_REQ_HOLD})
    co_await expect_refused(env, request, tag, "completed");
  co_await expect_still(env, 2000, "completed tag");

  // Never popped
  co_await refuse_every_tag(env, "no tag popped");
  co_await expect_still(env, 2000, "no tag popped");

  // Queued in the mailbox but not popped
  auto gf = env.new_cmd(0x0a);
  gf->dw[10] = 0x07;
  env.submit(0, gf);
  uint64_t t0 = env.now;
  uint32_t mb = 0;
  while ((mb & 0x7ff) == 0 && env.now - t0 < 20000) {
    co_await cycles(20);
    mb = co_await env.apb.read(F_MB_STATUS);
  }
  TB_CHECK((mb & 0x7ff) == 1, "MB_STATUS %08x with one admin command queued", mb);
  co_await refuse_every_tag(env, "one command queued");
  co_await expect_still(env, 2000, "one command queued");
  TB_CHECK(!gf->done, "Get Features completed while still in the mailbox");

  // Once popped it is owned, and its completion is taken
  int gf_tag = co_await pop_admin(env);
  if (gf_tag < 0) co_return;
  co_await env.apb.write(F_CPL_DW0, FwPolicy::NUM_QUEUES_DW0);
  op = env.apb.push(true, F_CPL_CTRL, (unsigned)gf_tag);
  co_await until([op = op.get()] { return op->done; });
  TB_CHECK(!op->err, "CPL_CTRL for popped tag %d refused", gf_tag);
  co_await env.wait_done(gf);
  co_await normal_work(env);
}

static CmdP get_features(Env& env) {
  auto c = env.new_cmd(0x0a);
  c->dw[10] = 0x07;
  return c;
}

static Task<bool> wait_queued(Env& env, unsigned n) {
  uint64_t t0 = env.now;
  uint32_t mb = 0;
  while ((mb & 0x7ff) != n && env.now - t0 < 20000) {
    co_await cycles(20);
    mb = co_await env.apb.read(F_MB_STATUS);
  }
  TB_CHECK((mb & 0x7ff) == n, "MB_STATUS %08x, expected %u admin commands queued", mb, n);
  co_return (mb & 0x7ff) == n;
}

// A request whose tag is the one the pop before it handed out, fixed as it
// reaches the bus
static RegOpP push_for_popped(Env& env, uint32_t addr, uint32_t word, RegOpP pop) {
  auto op = env.apb.push(true, addr, word);
  op->on_start = [pop](RegOp& r) { r.data |= pop->rdata & 1023; };
  return op;
}

// Requests in the APB transfer right after the one that gives or takes the
// tag: a hold and a completion right behind the MB_POP read are taken, and
// a transfer, completion or hold right behind the completion is refused
TB_TEST(mbox_back_to_back) {
  env.mb_refusals_ok = true;
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await own_mailbox(env, true);
  const MbRequest after[] = {MB_REQ_XFER, MB_REQ_CPL, MB_REQ_HOLD};
  for (unsigned round = 0; round < 9 && !log().failed; round++) {
    auto c = get_features(env);
    env.submit(0, c);
    if (!co_await wait_queued(env, 1)) co_return;
    uint64_t addr = FW_STALE + 0x200000;
    co_await env.apb.write(F_XFER_ADDR_LO, (uint32_t)addr);
    co_await env.apb.write(F_XFER_ADDR_HI, (uint32_t)(addr >> 32));
    co_await env.apb.write(F_XFER_OFFSET, 0);
    co_await env.apb.write(F_XFER_TOTAL, 4096);
    co_await env.apb.write(F_CPL_DW0, FwPolicy::NUM_QUEUES_DW0);

    auto pop = env.apb.push(false, F_MB_POP, 0);
    RegOpP hold;
    if (round % 2) hold = push_for_popped(env, F_MB_HOLD, 1u << 31, pop);
    auto cpl = push_for_popped(env, F_CPL_CTRL, 0, pop);
    MbRequest late = after[round % 3];
    uint32_t late_addr = late == MB_REQ_XFER ? F_XFER_CTRL : late == MB_REQ_CPL ? F_CPL_CTRL : F_MB_HOLD;
    uint32_t late_word = late == MB_REQ_XFER ? 4096u << 13 : late == MB_REQ_CPL ? Env::MISUSE_STATUS << 17 : 1u << 31;
    uint64_t events = env.evt_count[EV_MB_REFUSED];
    auto again = push_for_popped(env, late_addr, late_word, pop);
    co_await until([again = again.get()] { return again->done; });

    unsigned tag = pop->rdata & 1023;
    TB_CHECK(pop->rdata >> 31, "round %u: MB_POP reads %08x with one command queued", round, pop->rdata);
    const RegOp* before_cpl = hold ? hold.get() : pop.get();
    TB_CHECK((!hold || hold->started == pop->finished) && cpl->started == before_cpl->finished &&
                 again->started == cpl->finished,
             "round %u: the requests did not follow each other in the next cycle", round);
    if (hold) TB_CHECK(!hold->err, "round %u: MB_HOLD right after the pop of tag %u refused", round, tag);
    TB_CHECK(!cpl->err, "round %u: CPL_CTRL right after the %s of tag %u refused", round, hold ? "hold" : "pop", tag);
    TB_CHECK(again->err, "round %u: %s right after the completion of tag %u taken", round, REQUEST_NAMES[late], tag);
    uint64_t t0 = env.now;
    co_await until([&env, events, t0] { return env.evt_count[EV_MB_REFUSED] > events || env.now - t0 > 2000; });
    TB_CHECK(!env.mb_refuse_words.empty() && env.mb_refuse_words.back() == refuse_word(late, tag),
             "round %u: MB_REFUSE read %08x, expected %08x", round,
             env.mb_refuse_words.empty() ? 0 : env.mb_refuse_words.back(), refuse_word(late, tag));
    co_await env.wait_done(c);
  }
  co_await expect_still(env, 2000, "back-to-back requests");
  co_await normal_work(env);
}

// The acknowledge that ends a controller reset, and then, 0 to 7 cycles
// after its PREADY, a transfer and a completion for a tag popped before the
// reset with an MB_POP read between them while another command is queued.
// The clear comes before that PREADY, so all three must show it, and
// nothing the reset dropped may move.
TB_TEST(mbox_clear_sweep) {
  env.mb_refusals_ok = true;
  std::string pattern;
  for (unsigned delay = 0; delay < 8 && !log().failed; delay++) {
    if (!co_await bringup(env, 1, 64)) co_return;
    co_await own_mailbox(env, true);
    auto a = identify(env), b = get_features(env);
    env.submit(0, a);
    int tag = co_await pop_admin(env);
    if (tag < 0) co_return;
    env.submit(0, b);
    if (!co_await wait_queued(env, 1)) co_return;
    a->any_status = b->any_status = true;
    uint64_t addr = FW_STALE + 0x300000;
    co_await env.apb.write(F_XFER_ADDR_LO, (uint32_t)addr);
    co_await env.apb.write(F_XFER_ADDR_HI, (uint32_t)(addr >> 32));
    co_await env.apb.write(F_XFER_OFFSET, 0);
    co_await env.apb.write(F_XFER_TOTAL, 4096);
    co_await env.apb.write(F_CPL_DW0, 0xbad00000u);

    env.fw_auto_ack_reset = false;
    uint32_t cc = co_await env.bar.read(R_CC);
    co_await env.bar.write(R_CC, cc & ~1u);
    if (!co_await wait_ctl_ack_state(env)) co_return;
    auto ack = env.apb.push(true, F_CTL_ACK, 1);
    co_await until([ack = ack.get()] { return ack->done; });
    if (delay) co_await cycles(delay);
    auto xfer = env.apb.push(true, F_XFER_CTRL, (unsigned)tag | 4096u << 13);
    auto pop = env.apb.push(false, F_MB_POP, 0);
    auto cpl = env.apb.push(true, F_CPL_CTRL, (unsigned)tag | Env::MISUSE_STATUS << 17);
    co_await until([cpl = cpl.get()] { return cpl->done; });
    env.fw_auto_ack_reset = true;

    bool after[] = {xfer->err, !(pop->rdata >> 31), cpl->err};
    pattern += " " + std::to_string(delay) + ":";
    for (bool shown : after) pattern += shown ? "c" : "o";
    TB_CHECK(after[0] && after[1] && after[2],
             "delay %u: XFER_CTRL %s, MB_POP %08x, CPL_CTRL %s after the acknowledge", delay,
             xfer->err ? "refused" : "taken", pop->rdata, cpl->err ? "refused" : "taken");
    if (pop->rdata >> 31)
      TB_CHECK((pop->rdata & 1023) != (unsigned)tag && (pop->rdata & 1023) < RefMailbox::ADMIN_TAGS,
               "delay %u: MB_POP reads %08x, tag %d is owned", delay, pop->rdata, tag);

    uint64_t t0 = env.now;
    for (;;) {
      uint32_t csts = co_await env.bar.read(R_CSTS);
      if (!(csts & 1)) break;
      if (env.now - t0 > 100000) {
        fail("CSTS.RDY still set long after the acknowledge");
        co_return;
      }
      co_await cycles(20);
    }
    env.forget_controller_state(false);
    co_await expect_still(env, 2000, "after the clear");
    co_await expect_refused(env, MB_REQ_XFER, tag, "after the clear");
    if (pop->rdata >> 31) co_await expect_refused(env, MB_REQ_CPL, pop->rdata & 1023, "popped tag after the clear");
  }
  note("requests after the acknowledge by delay (o taken or popped, c refused or empty):%s", pattern.c_str());
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await normal_work(env);
}

// A request refused for something other than its tag, with the event and
// MB_REFUSE left as they were
static Task<> expect_refused_quietly(Env& env, uint32_t addr, uint32_t word, const char* what) {
  auto op = env.apb.push(true, addr, word);
  co_await until([op = op.get()] { return op->done; });
  TB_CHECK(op->err, "%s: write of %08x to %03x answered without PSLVERR", what, word, addr);
  uint32_t status = co_await env.apb.read(F_EVT_STATUS);
  uint32_t refuse = co_await env.apb.read(F_MB_REFUSE);
  TB_CHECK(!((status >> EV_MB_REFUSED) & 1) && refuse == 0, "%s: EVT_STATUS %08x, MB_REFUSE %08x", what, status,
           refuse);
}

// Refusals for a full queue, a bad length or a bad offset are neither
// recorded nor an event when the tag is owned, and are both when it is not
TB_TEST(mbox_refuse_causes) {
  env.mb_refusals_ok = true;
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await own_mailbox(env, true);
  env.fw_evt_mask &= ~(1u << EV_MB_REFUSED);
  std::vector<CmdP> cmds;
  std::vector<unsigned> tags;
  for (unsigned i = 0; i < 6; i++) {
    cmds.push_back(identify(env));
    env.submit(0, cmds.back());
    int tag = co_await pop_admin(env);
    if (tag < 0) co_return;
    tags.push_back(tag);
  }
  unsigned unowned = 0;
  while (std::find(tags.begin(), tags.end(), unowned) != tags.end()) unowned++;

  // Four transfers of four tags held up in slow buffer reads, each with its
  // completion queued behind it
  env.buf.lat_min = env.buf.lat_max = 6000;
  for (unsigned i = 0; i < 4; i++) {
    co_await send_identify(env, cmds[i], tags[i]);
    co_await env.apb.write(F_CPL_DW0, 0);
    co_await expect_taken(env, F_CPL_CTRL, tags[i], "completion behind a slow transfer");
  }
  uint32_t mb = co_await env.apb.read(F_MB_STATUS);
  TB_CHECK(mb >> 31, "MB_STATUS %08x with four transfers outstanding", mb);

  // Owned: refused, nothing recorded
  unsigned own = tags[4];
  co_await env.apb.write(F_XFER_OFFSET, 0);
  co_await expect_refused_quietly(env, F_XFER_CTRL, own | 4096u << 13, "fifth transfer");
  co_await expect_refused_quietly(env, F_XFER_CTRL, own, "length 0");
  co_await expect_refused_quietly(env, F_XFER_CTRL, own | 4100u << 13, "length 4100");
  co_await expect_refused_quietly(env, F_XFER_CTRL, own | 6u << 13, "length 6");
  co_await env.apb.write(F_XFER_OFFSET, 4096 + 2048);
  co_await expect_refused_quietly(env, F_XFER_CTRL, own | 2052u << 13, "offset past the page");
  co_await expect_refused_quietly(env, F_CPL_CTRL, own, "fifth completion");

  // Not owned, with the same faults: recorded, the first in MB_REFUSE
  co_await env.apb.write(F_XFER_OFFSET, 0);
  auto first = env.apb.push(true, F_XFER_CTRL, unowned | 4096u << 13);
  co_await until([op = first.get()] { return op->done; });
  TB_CHECK(first->err, "transfer of tag %u not owned with the queue full answered without PSLVERR", unowned);
  for (uint32_t word : {unowned | 6u << 13, 700u, 700u | 4096u << 13}) {
    auto op = env.apb.push(true, F_XFER_CTRL, word);
    co_await until([op = op.get()] { return op->done; });
    TB_CHECK(op->err, "XFER_CTRL %08x answered without PSLVERR", word);
  }
  co_await check_refusal(env, refuse_word(MB_REQ_XFER, unowned) | 1u << 30, "tag not owned, queue full");
  auto above = env.apb.push(true, F_CPL_CTRL, 700);
  co_await until([op = above.get()] { return op->done; });
  TB_CHECK(above->err, "CPL_CTRL for tag 700 answered without PSLVERR");
  co_await check_refusal(env, refuse_word(MB_REQ_CPL, 700), "completion of tag 700");

  // Everything drains, and the fifth completion is taken once there is room
  env.buf.lat_min = 2;
  env.buf.lat_max = 40;
  for (unsigned i = 0; i < 4; i++) {
    co_await read_done_event(env, tags[i]);
    co_await env.wait_done(cmds[i]);
  }
  for (unsigned i = 4; i < 6; i++) {
    co_await send_identify(env, cmds[i], tags[i]);
    co_await read_done_event(env, tags[i]);
    co_await env.apb.write(F_CPL_DW0, 0);
    co_await expect_taken(env, F_CPL_CTRL, tags[i], "completion after the queue drained");
    co_await env.wait_done(cmds[i]);
  }
  env.fw_evt_mask |= 1u << EV_MB_REFUSED;
  co_await expect_still(env, 2000, "after the refusals");
  co_await normal_work(env);
}

// A controller reset begins under I/O with a back end that holds its
// answers, so the drain is long. Firmware sends a transfer and a completion
// for a tag it still owns in the first cycles of the reset. Both are taken,
// and neither may start: no buffer access to the transfer's range, no host
// write to the command's page, and no CQE for it.
TB_TEST(mbox_reset_drain_request) {
  if (!co_await bringup(env, 2, 64)) co_return;
  co_await own_mailbox(env, true);
  auto a = identify(env);
  env.submit(0, a);
  int tag = co_await pop_admin(env);
  if (tag < 0) co_return;
  a->any_status = true;
  uint64_t page = a->pages[0];
  auto written = std::make_shared<uint64_t>(0);
  auto scoreboard = env.host.on_write;
  env.host.on_write = [scoreboard, page, w = written.get()](const HostWrite& h) {
    if ((h.addr & ~4095ull) == page) (*w)++;
    scoreboard(h);
  };

  Traffic t;
  t.queues = {1, 2};
  t.depth = 24;
  t.count = 100000;
  t.max_blocks = 64;
  auto tr = start_traffic(env, t);
  co_await cycles(4000);
  env.be.hold_rsp = true;
  co_await cycles(500);
  tr->stop = true;
  for (unsigned q = 1; q <= 2; q++)
    for (auto& [cid, c] : env.sq[q].out) c->any_status = true;

  uint64_t addr = FW_STALE + 0x400000;
  co_await env.apb.write(F_XFER_ADDR_LO, (uint32_t)addr);
  co_await env.apb.write(F_XFER_ADDR_HI, (uint32_t)(addr >> 32));
  co_await env.apb.write(F_XFER_OFFSET, 0);
  co_await env.apb.write(F_XFER_TOTAL, 4096);
  co_await env.apb.write(F_CPL_DW0, 0xbad00000u);
  uint32_t cc = co_await env.bar.read(R_CC);
  auto clear = env.bar.post(R_CC, cc & ~1u);
  co_await until([op = clear.get()] { return op->done; });
  uint64_t begun = env.now;
  co_await expect_taken(env, F_XFER_CTRL, (unsigned)tag | 4096u << 13, "transfer as the reset begins");
  co_await expect_taken(env, F_CPL_CTRL, (unsigned)tag | Env::MISUSE_STATUS << 17, "completion as the reset begins");
  note("requests taken %llu cycles after the reset began", (unsigned long long)(env.now - begun));

  co_await cycles(3000);
  uint32_t ctl = co_await env.apb.read(F_CTL_STATUS);
  TB_CHECK((ctl & 15) == 8, "CTL_STATUS %03x with the back end holding its answers, expected the drain", ctl);
  env.be.hold_rsp = false;
  for (;;) {
    uint32_t csts = co_await env.bar.read(R_CSTS);
    if (!(csts & 1)) break;
    if (env.now - begun > 200000) {
      fail("CSTS.RDY still set long after CC.EN cleared");
      co_return;
    }
    co_await cycles(50);
  }
  TB_CHECK(!a->done, "the Identify completed although its completion came after the reset began");
  TB_CHECK(*written == 0, "%llu host writes to the Identify's page after the reset began",
           (unsigned long long)*written);
  env.forget_controller_state(false);
  env.host.on_write = scoreboard;
  uint32_t done = co_await env.apb.read(F_XFER_DONE);
  TB_CHECK(!(done >> 31), "XFER_DONE reads %08x after the clear", done);
  co_await expect_still(env, 2000, "after the drain");
  if (!co_await bringup(env, 2, 64)) co_return;
  co_await normal_work(env);
}

// More admin work than the soak sends on its own, so that many tags are
// popped and completed while the misuse runs
static Task<> admin_stream(Env& env, Soak& s, const bool& stop) {
  while (!stop && !log().failed) {
    co_await cycles(urand(50, 600));
    if (stop || !s.running || !env.sq[0].exists || env.sq[0].out.size() >= 8 || env.sq_full(0)) continue;
    CmdP c = s.make_admin();
    if (!c) continue;
    s.admin_sent++;
    env.submit(0, c);
  }
}

// Mixed read, write and admin work with firmware that also sends requests
// for tags it does not own. Every request is checked against the model as
// it is answered, and refused ones point at a buffer range nothing may touch.
static void misuse_report(Env& env, const char* name) {
  std::printf("FIGURE %s misuse=%llu refused=%llu completed_tags=%llu never_popped=%llu taken=%llu events=%llu\n", name,
              (unsigned long long)env.misuse_sent, (unsigned long long)env.misuse_refused,
              (unsigned long long)env.misuse_done_tags, (unsigned long long)env.misuse_fresh_tags,
              (unsigned long long)env.mb_taken, (unsigned long long)env.evt_count[EV_MB_REFUSED]);
  TB_CHECK(env.misuse_sent >= 100, "only %llu misused requests sent", (unsigned long long)env.misuse_sent);
  TB_CHECK(env.misuse_refused == env.misuse_sent, "%llu of %llu misused requests taken",
           (unsigned long long)(env.misuse_sent - env.misuse_refused), (unsigned long long)env.misuse_sent);
  TB_CHECK(env.misuse_done_tags > 0 && env.misuse_fresh_tags > 0, "misuse hit completed tags %llu, fresh tags %llu",
           (unsigned long long)env.misuse_done_tags, (unsigned long long)env.misuse_fresh_tags);
  TB_CHECK(env.evt_count[EV_MB_REFUSED] > 0, "no refusal event in %llu refusals",
           (unsigned long long)env.misuse_refused);
}

TB_TEST(mbox_misuse_mix) {
  Soak s(env, {.max_pairs = 6, .admin_rate = 8, .churn = false, .large_share = 0.05});
  env.mb_refusals_ok = true;
  env.misuse_gap = 200;
  if (!co_await s.bring_up()) co_return;
  s.depth = 64;
  s.start_epoch_tasks();
  sched().spawn(env.fw_misuse());
  bool stop = false;
  sched().spawn(admin_stream(env, s, stop));
  co_await cycles(150000);

  // A firmware transfer is dispatched in order behind the I/O chunks, so a
  // large read on a slow buffer can hold the admin stream back for most of
  // the window. We keep the mix running until it has sent its admin work.
  uint64_t extended = env.now;
  co_await until([&] { return s.admin_sent >= 20 || env.now - extended > 600000; });
  extended = env.now - extended;

  env.misuse_gap = 0;
  stop = true;
  co_await s.final_drain();
  s.report("mbox_misuse_mix");
  misuse_report(env, "mbox_misuse_mix");
  std::printf("FIGURE mbox_misuse_mix window extended by %llu cycles for admin work\n", (unsigned long long)extended);
  TB_CHECK(s.admin_sent >= 20, "only %llu admin commands", (unsigned long long)s.admin_sent);
}

// The same across a controller reset, an FLR and rst_ni in random order,
// each in the middle of the work
TB_TEST(mbox_misuse_reset) {
  Soak s(env, {.max_pairs = 6, .admin_rate = 8, .churn = false, .large_share = 0.05});
  env.mb_refusals_ok = true;
  env.misuse_gap = 200;
  sched().spawn(env.fw_misuse());
  bool stop = false;
  sched().spawn(admin_stream(env, s, stop));
  std::vector<EndKind> kinds = {END_CC, END_FLR, END_PIN};
  std::shuffle(kinds.begin(), kinds.end(), rng());
  co_await s.epochs(kinds, 20000, 40000, 30000, "mbox_misuse_reset");
  env.misuse_gap = 0;
  stop = true;
  misuse_report(env, "mbox_misuse_reset");
}

}  // namespace tb
