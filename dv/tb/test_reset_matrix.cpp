// Every reset alone and under load, with an access on each port in the first cycle after it
#include "tests.h"

namespace tb {

enum MatrixKind { MX_PIN, MX_CC, MX_FLR, MX_CC_FLR, MX_SHUTDOWN, MX_ABRUPT, MX_QDELETE };
static const char* const MX_NAMES[] = {"rst_ni",          "CC.EN",           "FLR",         "CC.EN then FLR",
                                       "normal shutdown", "abrupt shutdown", "queue delete"};

constexpr unsigned MX_PAIRS = 4, MX_MASKED_VECTOR = 3, MX_DELETED = 2;
constexpr uint32_t MX_CC_ENABLE = 1 | 6 << 16 | 4 << 20;

static bool is_data(uint64_t a) { return a >= DATA_REGION && a < DATA_REGION + REGION_SIZE; }

// What one port saw in a cycle: a valid newly raised, and a handshake
struct Edge {
  bool valid = false, ready = false;
  bool fresh(bool v, bool r) {
    bool f = v && (!valid || ready);
    valid = v;
    ready = r;
    return f;
  }
};

// Port checks from the cycle a reset begins, and the accesses of its first
// cycle after
struct Matrix {
  Env& env;
  MatrixKind kind;
  bool load;

  uint64_t begin = UINT64_MAX;  // cycle the reset began
  RegOpP begin_op;              // CC write that began it
  uint64_t pin_rise = 0;        // rst_ni rose before this cycle's edge
  uint64_t rready_grace = 2;    // cycles after that edge with RREADY low allowed
  uint64_t last_data_write = 0;
  uint64_t irq_at = 0, flr_done_at = 0;

  // Stop rules of a controller reset and an FLR
  Edge desc, buf_ar;
  unsigned buf_aw_late = 0, host_data_aw_late = 0, cancel_alls = 0;
  uint64_t cancel_all_at = UINT64_MAX;
  bool rready_reported = false;

  // First cycle after the reset
  uint64_t first = 0;
  bool levels_checked = false;

  Matrix(Env& e, MatrixKind k, bool l) : env(e), kind(k), load(l) { pin_rise = e.now; }

  bool stops_like_reset() const { return kind == MX_CC || kind == MX_FLR || kind == MX_CC_FLR; }

  void every_cycle() {
    Vtn_top* t = env.top;
    uint64_t now = env.now;
    if (begin == UINT64_MAX && begin_op && begin_op->done) begin = begin_op->finished;

    if (t->m_host_awvalid_o && t->m_host_awready_i && is_data(t->m_host_awaddr_o)) last_data_write = now;
    if (!env.in_reset && now > pin_rise + rready_grace && !t->m_host_rready_o && !rready_reported) {
      rready_reported = true;
      fail("%s: m_host_rready_o low %llu cycles after rst_ni rose", MX_NAMES[kind],
           (unsigned long long)(now - pin_rise));
    }
    if (now >= begin && !irq_at && t->fw_irq_o) irq_at = now;
    if (t->flr_done_o && !flr_done_at) flr_done_at = now;

    bool stopping = now >= begin && (!first || now < first);
    bool late = stopping && now > begin;
    if (stops_like_reset()) {
      if (desc.fresh(t->be_desc_valid_o, t->be_desc_ready_i) && late)
        fail("%s: back-end descriptor presented %llu cycles after the reset began", MX_NAMES[kind],
             (unsigned long long)(now - begin));
      if (t->be_desc_valid_o && t->be_desc_ready_i && now > cancel_all_at && stopping)
        fail("%s: back-end descriptor taken %llu cycles after the cancel-all", MX_NAMES[kind],
             (unsigned long long)(now - cancel_all_at));
      if (buf_ar.fresh(t->m_buf_arvalid_o, t->m_buf_arready_i) && late)
        fail("%s: buffer read of %llx presented %llu cycles after the reset began", MX_NAMES[kind],
             (unsigned long long)t->m_buf_araddr_o, (unsigned long long)(now - begin));
      if (stopping) {
        if (t->m_buf_awvalid_o && t->m_buf_awready_i && ++buf_aw_late > 2)
          fail("%s: buffer write %u taken after the reset began", MX_NAMES[kind], buf_aw_late);
        if (t->m_host_awvalid_o && t->m_host_awready_i && is_data(t->m_host_awaddr_o) && ++host_data_aw_late > 5)
          fail("%s: host data write %u taken after the reset began", MX_NAMES[kind], host_data_aw_late);
      }
    }
    if (t->be_cancel_valid_o && t->be_cancel_ready_i && ((t->be_cancel_o >> 10) & 1) && (!first || now < first)) {
      cancel_alls++;
      if (cancel_all_at == UINT64_MAX) cancel_all_at = now;
    }
    if (now == first && first) check_first_levels();
  }

  // Port levels in the first cycle after the reset: nothing offered, and
  // every response channel taking
  void check_first_levels() {
    Vtn_top* t = env.top;
    t->eval();
    levels_checked = true;
    const char* what = MX_NAMES[kind];
    if (!(kind == MX_QDELETE && load)) {
      TB_CHECK(!t->be_desc_valid_o && !t->be_cancel_valid_o, "%s: back end offered a transfer in the first cycle after",
               what);
      TB_CHECK(!t->m_buf_arvalid_o && !t->m_buf_awvalid_o && !t->m_buf_wvalid_o,
               "%s: buffer master offered a transfer in the first cycle after", what);
      TB_CHECK(!t->m_host_arvalid_o && !t->m_host_wvalid_o,
               "%s: host master offered a read or write beat in the first cycle after", what);
    }
    TB_CHECK(t->m_host_rready_o, "%s: m_host_rready_o low in the first cycle after", what);
    if (stops_like_reset())
      TB_CHECK(t->be_rsp_ready_o && t->m_buf_rready_o && t->m_buf_bready_o && t->m_host_bready_o,
               "%s: a response channel not ready in the first cycle after (be_rsp %u, buf R %u, buf B %u, host B %u)",
               what, t->be_rsp_ready_o, t->m_buf_rready_o, t->m_buf_bready_o, t->m_host_bready_o);
  }
};

// Accesses presented together in the first cycle after the reset
struct FirstAccess {
  RegOpP csts, bar_write, apb_write, apb_read, apb_extra;
  uint32_t tick = 0;
  uint64_t stray_before = 0, denies_before = 0, accepts_before = 0;
  bool presented = false, stray = false;
};

// Presents the accesses in the next cycle. Called from after_edge, so the
// peers drive them in the post-edge step of this cycle.
static void present(Env& env, Matrix& m, FirstAccess& f, uint32_t bar_addr, uint32_t bar_data, uint32_t apb_addr,
                    bool stray) {
  f.presented = true;
  m.first = env.now + 1;
  f.tick = 2000 + (uint32_t)urand(0, 999);
  f.csts = env.bar.push(false, R_CSTS, 0);
  f.bar_write = env.bar.push(true, bar_addr, bar_data);
  f.apb_write = env.apb.push(true, F_COAL_TICK, f.tick);
  f.apb_read = env.apb.push(false, F_COAL_TICK, 0);
  f.apb_extra = env.apb.push(false, apb_addr, 0);
  f.stray_before = env.evt_count[EV_STRAY];
  // The host model sends a stray only on a port with nothing outstanding
  f.stray = stray && env.host.idle();
  TB_CHECK(f.stray == stray, "%s: host port busy in the first cycle after, so no stray response could be sent",
           MX_NAMES[m.kind]);
  if (f.stray) {
    env.host.stray_r = 1;
    env.host.stray_b = 1;
  }
  f.denies_before = env.qc.denies;
  f.accepts_before = env.qc.accepts;
  // In the first Q_RUN cycle after rst_ni the model is still in its exit
  // state, so the request is raised by hand
  if (env.qc.state == QChan::EXIT)
    env.qc.state = QChan::REQUEST;
  else
    env.qc.request();
}

// Common checks on the first-cycle accesses once they have ended
static Task<bool> first_access_done(Env& env, Matrix& m, FirstAccess& f) {
  const char* what = MX_NAMES[m.kind];
  uint64_t t0 = env.now;
  co_await until([&f, &env, t0] {
    return (f.presented && f.csts->done && f.bar_write->done && f.apb_extra->done) || env.now - t0 > 20000;
  });
  env.after_edge = nullptr;
  if (!f.presented || !f.csts->done || !f.bar_write->done || !f.apb_extra->done) {
    fail("%s: accesses of the first cycle after never ended", what);
    co_return false;
  }
  TB_CHECK(m.levels_checked, "%s: port levels of the first cycle after were not checked", what);
  TB_CHECK(!f.apb_write->err && f.apb_read->rdata == f.tick, "%s: COAL_TICK reads %u after writing %u in the first "
           "cycle after", what, f.apb_read->rdata, f.tick);
  t0 = env.now;
  co_await until([&env, t0] {
    return env.qc.state == QChan::RUN || env.qc.state == QChan::STOPPED || env.now - t0 > 2000;
  });
  if (env.qc.state == QChan::STOPPED) {
    fail("%s: Q-channel request in the first cycle after was accepted", what);
    co_return false;
  }
  TB_CHECK(env.qc.denies == f.denies_before + 1 && env.qc.accepts == f.accepts_before,
           "%s: Q-channel request in the first cycle after was not denied (%llu denies, %llu accepts)", what,
           (unsigned long long)(env.qc.denies - f.denies_before),
           (unsigned long long)(env.qc.accepts - f.accepts_before));
  if (f.stray) {
    TB_CHECK(env.host.stray_r == 0, "%s: stray R beat of the first cycle after was not taken", what);
    co_await cycles(50);
    TB_CHECK(env.host.stray_b == 0, "%s: stray B of the first cycle after not taken within 50 cycles", what);
  }
  note("%s: first cycle after @%llu, CSTS read taken @%llu reads %08x, BAR0 write taken @%llu", what,
       (unsigned long long)m.first, (unsigned long long)f.csts->accepted, f.csts->rdata,
       (unsigned long long)f.bar_write->accepted);
  co_return !log().failed;
}

// Event 5 for the stray R and B, seen by the firmware model once enabled
static Task<> check_stray_event(Env& env, Matrix& m, FirstAccess& f) {
  if (!f.stray) co_return;
  uint64_t t0 = env.now;
  co_await until([&env, &f, t0] { return env.evt_count[EV_STRAY] > f.stray_before || env.now - t0 > 3000; });
  TB_CHECK(env.evt_count[EV_STRAY] > f.stray_before, "%s: stray R and B in the first cycle after raised no event 5",
           MX_NAMES[m.kind]);
}

// ----------------------------------------------------------------------
// Load: reads and writes on four queue pairs, a slow back end holding
// responses, and a masked vector with a message pending
// ----------------------------------------------------------------------
static Task<std::shared_ptr<Traffic>> start_load(Env& env, Matrix& m) {
  co_await env.bar.write(0x200c + 16 * MX_MASKED_VECTOR, 1);
  env.be.lat_min = 400;
  env.be.lat_max = 3000;
  Traffic t;
  t.queues = {1, 2, 3, 4};
  t.depth = 32;
  t.count = 100000;
  t.max_blocks = 64;
  t.other_share = 0.05;
  t.random_offset = true;
  auto tr = start_traffic(env, t);
  uint64_t t0 = env.now;
  co_await until([&env, &m, t0] {
    bool loaded = env.be.outstanding() >= 4 && env.host.reads_outstanding() >= 4 && env.now - m.last_data_write < 64 &&
                  env.msix_held[MX_MASKED_VECTOR] && env.now - t0 > 3000;
    return loaded || env.now - t0 > 60000;
  });
  std::printf("FIGURE %s load commands=%zu host_reads=%zu backend_open=%zu last_data_write=%llu ago pba_pending=%u\n",
              MX_NAMES[m.kind], env.outstanding_count(), env.host.reads_outstanding(), env.be.outstanding(),
              (unsigned long long)(env.now - m.last_data_write), env.msix_held[MX_MASKED_VECTOR]);
  TB_CHECK(env.now - t0 <= 60000, "%s: load not reached in 60,000 cycles", MX_NAMES[m.kind]);
  co_return tr;
}

static void loosen(Env& env) {
  for (unsigned q = 0; q < NUM_QUEUES; q++)
    for (auto& [cid, c] : env.sq[q].out) c->any_status = true;
}

static Task<uint32_t> pba_word0(Env& env) { co_return co_await env.bar.read(0x3000); }

// True once CSTS.RDY reads 1, within `limit` cycles
static Task<bool> rdy_rises(Env& env, uint64_t limit) {
  uint64_t t0 = env.now;
  for (;;) {
    uint32_t csts = co_await env.bar.read(R_CSTS);
    if (csts & 1) co_return true;
    if (env.now - t0 > limit) co_return false;
    co_await cycles(20);
  }
}

// A short run on every pair that must drain exactly
static Task<> short_run(Env& env) {
  Traffic t;
  t.queues = {1, 2, 3, 4};
  t.depth = 8;
  t.count = 24;
  t.max_blocks = 32;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

// One pair, one read, then nothing left anywhere
static Task<> one_read(Env& env) {
  if (!co_await bringup(env, 1, 64)) co_return;
  auto c = env.submit(1, env.make_rw(false, 1, 0, 7));
  co_await env.wait_done(c);
  co_await env.drain();
}

// Back to an enabled controller with fresh queues, then a short run
static Task<> run_after(Env& env, Matrix& m) {
  env.fw_auto_ack_reset = true;
  env.fw_auto_ack_shutdown = true;
  env.be.lat_min = 20;
  env.be.lat_max = 300;
  co_await until([&env] { return env.be.idle() && env.host.idle() && env.bar.idle(); });
  if (!co_await bringup(env, MX_PAIRS, 64)) co_return;
  co_await short_run(env);
  if (m.kind != MX_PIN && m.kind != MX_QDELETE)
    TB_CHECK(m.begin != UINT64_MAX, "%s: the cycle the reset began was never seen", MX_NAMES[m.kind]);
}

// ----------------------------------------------------------------------
// rst_ni
// ----------------------------------------------------------------------
static Task<> pin_case(Env& env, Matrix& m) {
  env.fw_stop();
  env.hard_reset(urand(2, 8));
  m.pin_rise = env.now;
  FirstAccess f;
  env.after_edge = [&env, &m, &f] {
    // The first Q_RUN cycle is the first with qacceptn_o high
    if (f.presented || env.qc.state == QChan::RUN || !env.top->qacceptn_o) return;
    present(env, m, f, R_CC, MX_CC_ENABLE, F_NS + 8, true);
  };
  if (!co_await first_access_done(env, m, f)) co_return;
  TB_CHECK(f.csts->rdata == 0, "rst_ni: CSTS reads %08x in the first Q_RUN cycle", f.csts->rdata);
  TB_CHECK(f.bar_write->accepted == m.first, "rst_ni: CC write presented in the first Q_RUN cycle taken @%llu",
           (unsigned long long)f.bar_write->accepted);
  TB_CHECK(f.apb_extra->rdata == 0, "rst_ni: namespace 1 reads %08x after rst_ni", f.apb_extra->rdata);

  // Event 5 is in EVT_STATUS though no event is enabled yet
  co_await cycles(50);
  uint32_t evt = co_await env.apb.read(F_EVT_STATUS);
  TB_CHECK((evt >> EV_STRAY) & 1, "rst_ni: EVT_STATUS %03x after a stray R and B in the first Q_RUN cycle", evt);
  co_await env.apb.write(F_EVT_STATUS, evt);
  f.stray = false;

  // The CC write of the first cycle started an enable
  if (!co_await rdy_rises(env, 3000)) {
    fail("rst_ni: CSTS.RDY never rose after CC.EN written in the first Q_RUN cycle");
    co_return;
  }
  uint32_t pba = co_await pba_word0(env);
  uint32_t vctl = co_await env.bar.read(0x200c + 16 * MX_MASKED_VECTOR);
  TB_CHECK(pba == 0 && (vctl & 1), "rst_ni: PBA word 0 %08x, vector %u control %08x", pba, MX_MASKED_VECTOR, vctl);
  co_await env.fw_init();
  if (!co_await env.disable()) co_return;
  co_await run_after(env, m);
}

// ----------------------------------------------------------------------
// Controller reset and FLR
// ----------------------------------------------------------------------
static Task<bool> reset_to_quiet(Env& env, Matrix& m) {
  const char* what = MX_NAMES[m.kind];
  uint64_t quiet = env.evt_count[EV_RESET_QUIET];
  env.fw_stop();
  env.xfer_errors_ok = true;
  if (m.kind == MX_FLR) {
    env.top->flr_req_i = 1;
    m.begin = env.now + 1;
  } else {
    uint32_t cc = co_await env.bar.read(R_CC);
    m.begin_op = env.bar.post(R_CC, cc & ~1u);
    co_await until([op = m.begin_op.get()] { return op->done; });
    m.begin = m.begin_op->finished;
    // A controller reset that sees flr_req_i before its acknowledge becomes
    // an FLR
    if (m.kind == MX_CC_FLR) {
      co_await cycles(urand(1, m.load ? 300 : 3));
      env.top->flr_req_i = 1;
    }
  }
  env.host.stop_reads_from(m.begin);

  // Both register ports keep working through the sequence
  auto vs = env.bar.push(false, R_VS, 0);
  auto id = env.apb.push(false, F_ID, 0);
  uint64_t t0 = env.now;
  co_await until([&env, quiet, t0] { return env.evt_count[EV_RESET_QUIET] > quiet || env.now - t0 > 200000; });
  if (env.evt_count[EV_RESET_QUIET] == quiet) {
    fail("%s: reset never went quiet (%zu host reads, %zu back-end descriptors open)", what,
         env.host.reads_outstanding(), env.be.outstanding());
    co_return false;
  }
  TB_CHECK(env.host.reads_outstanding() == 0 && env.host.writes_outstanding() == 0,
           "%s: %zu host reads and %zu writes outstanding at reset quiet", what, env.host.reads_outstanding(),
           env.host.writes_outstanding());
  TB_CHECK(env.be.idle(), "%s: %zu back-end descriptors open at reset quiet", what, env.be.outstanding());
  TB_CHECK(env.buf.idle(), "%s: buffer transactions open at reset quiet", what);
  co_await until([vs = vs.get(), id = id.get()] { return vs->done && id->done; });
  TB_CHECK(vs->rdata == 0x00020000 && id->rdata == 0x544e0100, "%s: VS %08x and ID %08x read during the reset", what,
           vs->rdata, id->rdata);
  uint32_t ctl = co_await env.apb.read(F_CTL_STATUS);
  TB_CHECK((ctl & 15) == 9 && (ctl & 16), "%s: CTL_STATUS %03x at reset quiet", what, ctl);
  TB_CHECK(m.cancel_alls == 1, "%s: %u cancel-alls taken after the reset began", what, m.cancel_alls);
  if (!m.load) {
    std::printf("FIGURE %s idle reset begin to fw_irq_o %llu cycles\n", what, (unsigned long long)(m.irq_at - m.begin));
    TB_CHECK(m.irq_at && m.irq_at - m.begin <= 9, "%s: idle reset raised fw_irq_o %llu cycles after it began", what,
             (unsigned long long)(m.irq_at - m.begin));
  }
  co_return !log().failed;
}

// CC.EN written while flr_done_o is high is stored, and the enable waits
// until flr_req_i falls. A CSTS read taken fewer than FLR_ENABLE_CYCLES
// cycles after the fall reads RDY 0, and one taken later reads 1. With
// phase 0 one read lands in the last cycle that must read 0, with phase 1 in
// the first that must read 1.
constexpr uint64_t FLR_ENABLE_CYCLES = 6;

static Task<> flr_enable_waits(Env& env, FirstAccess& f, unsigned phase) {
  TB_CHECK(f.csts->rdata == 0, "FLR: CSTS reads %08x in the first cycle after the clear", f.csts->rdata);
  uint32_t cc = co_await env.bar.read(R_CC);
  TB_CHECK(cc == MX_CC_ENABLE, "FLR: CC reads %08x after CC.EN was written in the first cycle after the clear", cc);

  // Back-to-back CSTS reads, 3,000 cycles with flr_req_i high and then on to
  // two reads past the bound
  uint64_t t0 = env.now, fell = 0, target = 0, past = 0;
  bool hit = false;
  while (past < 2 && env.now - t0 < 4000) {
    if (!fell && env.now - t0 >= 3000) {
      env.top->flr_req_i = 0;
      fell = env.now;
      target = fell + FLR_ENABLE_CYCLES - 1 + phase;
      co_await until([&env, target] { return env.now + 1 >= target; });
    }
    auto op = env.bar.push(false, R_CSTS, 0);
    co_await until([op = op.get()] { return op->done; });
    bool due = fell && op->accepted >= fell + FLR_ENABLE_CYCLES;
    past += due;
    hit |= fell && op->accepted == target;
    if ((op->rdata & 1) != due) {
      if (fell)
        fail("FLR: CSTS read taken %llu cycles after flr_req_i fell reads %08x",
             (unsigned long long)(op->accepted - fell), op->rdata);
      else
        fail("FLR: CSTS reads %08x with flr_req_i still high", op->rdata);
      co_return;
    }
  }
  TB_CHECK(past == 2, "FLR: CSTS reads did not reach the bound");
  TB_CHECK(hit, "FLR: no CSTS read was taken %llu cycles after flr_req_i fell",
           (unsigned long long)(target - fell));
}

// One controller reset or FLR, idle or under load, then the accesses of the
// first cycle after its clear
static Task<> cc_flr_round(Env& env, MatrixKind kind, bool load, unsigned delay, bool flr_enable = false) {
  Matrix m(env, kind, load);
  env.each_cycle = [&m] { m.every_cycle(); };
  if (!co_await bringup(env, MX_PAIRS, 64)) co_return;
  env.fw_auto_ack_reset = false;
  std::shared_ptr<Traffic> tr;
  if (load) {
    tr = co_await start_load(env, m);
    if (log().failed) co_return;
    tr->stop = true;
  } else {
    co_await env.bar.write(0x200c + 16 * MX_MASKED_VECTOR, 1);
    auto c = env.submit(MX_MASKED_VECTOR, env.make_rw(false, 1, 0, 7));
    co_await env.wait_done(c);
    co_await cycles(300);
  }
  const char* what = MX_NAMES[kind];
  bool flr = kind != MX_CC;
  if (!co_await reset_to_quiet(env, m)) co_return;

  // An FLR shows its first cycle after the clear on flr_done_o. A
  // controller reset shows it nowhere, so its accesses go out `delay`
  // cycles after the acknowledge's setup phase.
  FirstAccess f;
  co_await until([&env] { return env.apb.idle(); });
  auto ack = env.apb.push(true, F_CTL_ACK, 1);
  uint64_t setup = env.now + 1;
  uint32_t aqa = 0x00070005 + (delay << 8);
  // The acknowledge's PREADY comes four cycles after its setup phase and the
  // clear two cycles before that. Strays in or just after the clear are the
  // case of reset_matrix_stray_clear, so here they go from PREADY on.
  bool stray = delay >= 4;
  env.after_edge = [&env, &m, &f, flr, setup, delay, aqa, flr_enable, stray] {
    if (f.presented) return;
    if (flr && env.top->flr_done_o)
      present(env, m, f, flr_enable ? R_CC : R_AQA, flr_enable ? MX_CC_ENABLE : aqa, F_NS + 8, true);
    if (!flr && env.now + 1 == setup + delay) present(env, m, f, R_CC, MX_CC_ENABLE, F_NS + 8, stray);
  };
  bool held = env.msix_held[MX_MASKED_VECTOR];
  if (!co_await first_access_done(env, m, f)) co_return;
  env.forget_controller_state(flr);
  env.host.allow_reads();
  uint64_t ack_at = ack->finished;

  // A read after the clear sees RDY at 0, and an EN write after the clear
  // starts an enable. Before it RDY is still 1 and EN can't be set. The
  // clear is known to be past only from the third cycle after the
  // acknowledge.
  bool after_clear = flr || f.csts->accepted >= ack_at + 3;
  if (flr_enable) {
    co_await flr_enable_waits(env, f, delay);
    co_return;
  }
  if (flr) {
    TB_CHECK(m.first == m.flr_done_at, "FLR: accesses presented @%llu, flr_done_o rose @%llu",
             (unsigned long long)m.first, (unsigned long long)m.flr_done_at);
    uint32_t got = co_await env.bar.read(R_AQA);
    TB_CHECK(got == aqa, "FLR: AQA reads %08x after writing %08x in the first cycle after the clear", got, aqa);
  }
  TB_CHECK((f.csts->rdata & ~1u) == 0 && (!after_clear || f.csts->rdata == 0),
           "%s: CSTS reads %08x, taken %llu cycles after the acknowledge", what, f.csts->rdata,
           (unsigned long long)(f.csts->accepted - ack_at));
  uint32_t ns_want = flr ? 0 : 1;
  TB_CHECK(f.apb_extra->rdata == ns_want, "%s: namespace 1 reads %08x after the reset", what, f.apb_extra->rdata);
  bool enabled = false;
  if (!flr) {
    enabled = co_await rdy_rises(env, 3000);
    bool write_after = f.bar_write->accepted >= ack_at + 3;
    std::printf("FIGURE %s accesses at setup+%u, %lld cycles from the acknowledge: CSTS %08x, CC.EN write %s\n", what,
                delay, (long long)m.first - (long long)ack_at, f.csts->rdata, enabled ? "enabled" : "ignored");
    TB_CHECK(enabled || !write_after, "%s: CC.EN written after the clear started no enable", what);
    if (!enabled) {
      uint32_t cc = co_await env.bar.read(R_CC);
      TB_CHECK(!(cc & 1), "%s: CC reads %08x with no enable under way", what, cc);
    }
  }
  co_await check_stray_event(env, m, f);

  // MSI-X state: a controller reset keeps mask and PBA, an FLR masks all
  // and clears the PBA
  uint32_t pba = co_await pba_word0(env);
  uint32_t vctl = co_await env.bar.read(0x200c + 16 * MX_MASKED_VECTOR);
  uint32_t v1 = co_await env.bar.read(0x200c + 16);
  uint32_t pba_want = flr || !held ? 0 : 1u << MX_MASKED_VECTOR;
  TB_CHECK(pba == pba_want && (vctl & 1), "%s: PBA word 0 %08x (expected %08x), vector %u control %08x", what, pba,
           pba_want, MX_MASKED_VECTOR, vctl);
  TB_CHECK((v1 & 1) == (flr ? 1u : 0u), "%s: vector 1 control %08x", what, v1);
  if (flr) {
    env.top->flr_req_i = 0;
    co_await until([&env] { return !env.top->flr_done_o; });
  }
  env.fw_auto_ack_reset = true;
  if (enabled && !co_await env.disable()) co_return;
  bool owed = !flr && held;
  env.msix_held[MX_MASKED_VECTOR] = owed;
  uint64_t sent = env.msix_count[MX_MASKED_VECTOR];
  co_await run_after(env, m);
  if (owed)
    TB_CHECK(env.msix_count[MX_MASKED_VECTOR] > sent, "%s: held message of vector %u not sent after its unmask",
             what, MX_MASKED_VECTOR);
  env.each_cycle = nullptr;
  env.xfer_errors_ok = false;
  if (!flr && !load) co_await env.disable();
}

// ----------------------------------------------------------------------
// Normal and abrupt shutdown
// ----------------------------------------------------------------------
static Task<> shutdown_round(Env& env, MatrixKind kind, bool load) {
  Matrix m(env, kind, load);
  env.each_cycle = [&m] { m.every_cycle(); };
  const char* what = MX_NAMES[kind];
  bool abrupt = kind == MX_ABRUPT;
  if (!co_await bringup(env, MX_PAIRS, 64)) co_return;
  env.fw_auto_ack_shutdown = false;
  std::shared_ptr<Traffic> tr;
  co_await env.bar.write(0x200c + 16 * MX_MASKED_VECTOR, 1);
  if (load) {
    tr = co_await start_load(env, m);
    if (log().failed) co_return;
    tr->stop = true;
  }
  if (abrupt) loosen(env);

  uint64_t sqe_reads = 0;
  env.on_sqe_read = [&m, &sqe_reads](unsigned, unsigned, uint64_t t) {
    if (t > m.begin) sqe_reads++;
  };
  uint64_t quiet = env.evt_count[EV_SHUTDOWN_QUIET];
  uint32_t cc = co_await env.bar.read(R_CC);
  m.begin_op = env.bar.post(R_CC, (cc & ~(3u << 14)) | (abrupt ? 2u : 1u) << 14);
  co_await until([op = m.begin_op.get()] { return op->done; });
  if (abrupt) env.host.stop_reads_from(m.begin);
  uint64_t t0 = env.now;
  co_await until([&env, quiet, t0] { return env.evt_count[EV_SHUTDOWN_QUIET] > quiet || env.now - t0 > 200000; });
  if (env.evt_count[EV_SHUTDOWN_QUIET] == quiet) {
    fail("%s: shutdown never went quiet", what);
    co_return;
  }
  TB_CHECK(env.host.reads_outstanding() == 0 && env.host.writes_outstanding() == 0,
           "%s: %zu host reads and %zu writes outstanding at shutdown quiet", what, env.host.reads_outstanding(),
           env.host.writes_outstanding());
  TB_CHECK(env.be.idle() && env.buf.idle(), "%s: back end or buffer busy at shutdown quiet", what);
  uint32_t ctl = co_await env.apb.read(F_CTL_STATUS);
  TB_CHECK((ctl & 15) == 5 && (ctl & 32), "%s: CTL_STATUS %03x at shutdown quiet", what, ctl);
  TB_CHECK(sqe_reads <= 3, "%s: %llu SQE reads after fetch stopped", what, (unsigned long long)sqe_reads);
  TB_CHECK(m.cancel_alls == (abrupt ? 1u : 0u), "%s: %u cancel-alls", what, m.cancel_alls);
  for (unsigned q = 1; q <= MX_PAIRS; q++)
    TB_CHECK(env.sq[q].fetched == env.sq[q].completed, "%s: SQ %u has %llu fetched and %llu completed", what, q,
             (unsigned long long)env.sq[q].fetched, (unsigned long long)env.sq[q].completed);
  co_await cycles(300);
  for (unsigned v = 0; v < NUM_QUEUES; v++)
    TB_CHECK(env.msix_pending_cqe[v] == 0, "%s: vector %u has a CQE with no MSI-X after it", what, v);
  env.on_sqe_read = nullptr;

  // The doorbell of the first cycle after is taken but fetches nothing
  auto late = env.submit(1, env.make_rw(false, 1, 1ull << 20, 7), false);
  uint64_t sqe_ar = env.sq[1].last_sqe_ar;
  FirstAccess f;
  auto ack = env.apb.push(true, F_CTL_ACK, 2);
  RegOp* ackp = ack.get();
  uint32_t tail = env.sq[1].tail;
  env.after_edge = [&env, &m, &f, ackp, tail] {
    if (!f.presented && ackp->done) present(env, m, f, 0x1000 + 8, tail, F_CTL_STATUS, true);
  };
  if (!co_await first_access_done(env, m, f)) co_return;
  TB_CHECK(m.first == ack->finished + 1, "%s: accesses presented @%llu, acknowledge ended @%llu", what,
           (unsigned long long)m.first, (unsigned long long)ack->finished);
  TB_CHECK(f.csts->rdata == (1u | 2u << 2), "%s: CSTS reads %08x in the first cycle after the acknowledge", what,
           f.csts->rdata);
  TB_CHECK((f.apb_extra->rdata & 15) == 6, "%s: CTL_STATUS %03x after the acknowledge", what, f.apb_extra->rdata);
  co_await check_stray_event(env, m, f);
  co_await cycles(3000);
  TB_CHECK(env.sq[1].last_sqe_ar == sqe_ar && !late->done, "%s: SQ 1 fetched after the shutdown completed", what);
  uint32_t db = co_await env.apb.read(f_sq(1, QF_DB));
  TB_CHECK(db == tail, "%s: SQ 1 TAIL reads %u after a doorbell of %u in the first cycle after", what, db, tail);
  uint32_t csts = co_await env.bar.read(R_CSTS);
  TB_CHECK(csts == (1u | 2u << 2), "%s: CSTS reads %08x after the stray responses", what, csts);

  env.fw_auto_ack_shutdown = true;
  env.host.allow_reads();
  bool held = env.msix_held[MX_MASKED_VECTOR];
  if (!co_await env.disable()) co_return;
  TB_CHECK(late->dropped && !late->done, "%s: command rung after the shutdown was not dropped by the reset", what);
  env.msix_held[MX_MASKED_VECTOR] = held;
  co_await run_after(env, m);
  env.each_cycle = nullptr;
}

// ----------------------------------------------------------------------
// Queue delete, the reset of one queue pair
// ----------------------------------------------------------------------
static Task<> qdelete_round(Env& env, bool load) {
  Matrix m(env, MX_QDELETE, load);
  env.each_cycle = [&m] { m.every_cycle(); };
  const char* what = MX_NAMES[MX_QDELETE];
  const unsigned q = MX_DELETED;
  if (!co_await bringup(env, MX_PAIRS, 64)) co_return;
  std::shared_ptr<Traffic> tr;
  if (load) {
    tr = co_await start_load(env, m);
    if (log().failed) co_return;
    // The host stops using the pair, and its last entries are fetched
    tr->queues = {1, 3, 4};
    uint64_t t0 = env.now;
    co_await until([&env, q, t0] { return env.sq[q].arrived_head == env.sq[q].tail || env.now - t0 > 20000; });
    TB_CHECK(env.sq[q].arrived_head == env.sq[q].tail, "SQ %u entries still unfetched", q);
    TB_CHECK(!env.sq[q].out.empty(), "%s: no command of SQ %u in flight at the delete", what, q);
    note("%s under load: %zu commands of SQ %u in flight", what, env.sq[q].out.size(), q);
  }
  uint64_t done_before = tr ? tr->done : 0;
  std::vector<CmdP> pending;
  for (auto& [cid, c] : env.sq[q].out) pending.push_back(c);
  auto cqe_aw = std::make_shared<std::map<const Cmd*, uint64_t>>();
  env.on_cqe_seen = [cqe_aw](unsigned, const Cmd& c, uint64_t aw) { (*cqe_aw)[&c] = aw; };
  if (!load) co_await until([&env] { return env.host.idle(); });

  // SQ: exists cleared, the doorbell and CFG read of the next cycle see it
  size_t errs = env.dberr_info.size();
  uint32_t sq_cfg = co_await env.apb.read(f_sq(q, QF_CFG));
  auto del = env.apb.push(true, f_sq(q, QF_CFG), sq_cfg & ~(1u << 16));
  RegOp* delp = del.get();
  uint32_t value = (env.sq[q].tail + 1) % env.sq[q].size;
  FirstAccess f;
  env.after_edge = [&env, &m, &f, delp, q, value, load] {
    if (!f.presented && delp->done) present(env, m, f, 0x1000 + 8 * q, value, f_sq(q, QF_CFG), !load);
  };
  if (!co_await first_access_done(env, m, f)) co_return;
  TB_CHECK(!del->err, "%s: SQ %u CFG write refused", what, q);
  TB_CHECK(f.csts->rdata == 1, "%s: CSTS reads %08x", what, f.csts->rdata);
  TB_CHECK(!((f.apb_extra->rdata >> 16) & 1), "%s: SQ %u CFG reads %08x in the cycle after the delete", what, q,
           f.apb_extra->rdata);
  uint64_t t0 = env.now;
  co_await until([&env, errs, t0] { return env.dberr_info.size() > errs || env.now - t0 > 3000; });
  uint32_t want = value | q << 16;
  TB_CHECK(env.dberr_info.size() > errs && env.dberr_info[errs] == want,
           "%s: doorbell of SQ %u in the cycle after its delete gave DBERR_INFO %08x, expected %08x", what, q,
           env.dberr_info.size() > errs ? env.dberr_info[errs] : 0, want);
  co_await check_stray_event(env, m, f);

  // Commands already fetched still complete, with their own status
  t0 = env.now;
  for (;;) {
    uint32_t out = co_await env.apb.read(f_sq(q, QF_OUTSTANDING));
    if (out == 0) break;
    if (env.now - t0 > 100000) {
      fail("%s: SQ %u OUTSTANDING still %u", what, q, out);
      co_return;
    }
    co_await cycles(16);
  }

  // OUTSTANDING falls once the CQE is in the host write queue, so its W beat
  // can land after the read. Writes are posted in AW order and the queue
  // holds at most four writes ahead of their AW, so we check that every CQE
  // of the SQ is issued within the first four AW handshakes after the read.
  uint64_t zero_at = env.now;
  auto all_done = [&pending] {
    return std::all_of(pending.begin(), pending.end(), [](const CmdP& c) { return c->done; });
  };
  co_await until([&env, &all_done, zero_at] { return all_done() || env.now - zero_at > 3000; });
  env.on_cqe_seen = nullptr;
  unsigned late = 0, latest = 0;
  for (auto& c : pending) {
    TB_CHECK(c->done, "%s: SQ %u CID %u never completed after OUTSTANDING read 0", what, q, c->cid);
    auto it = cqe_aw->find(c.get());
    if (!c->done || it == cqe_aw->end() || it->second <= zero_at) continue;
    unsigned rank = env.aw_rank(zero_at + 1, it->second);
    TB_CHECK(rank <= 4, "%s: SQ %u CID %u CQE issued as host write %u after OUTSTANDING read 0", what, q, c->cid,
             rank);
    late++;
    latest = std::max(latest, rank);
  }
  note("%s: %u CQEs of SQ %u issued after OUTSTANDING read 0, the last as host write %u", what, late, q, latest);
  env.sq[q].exists = false;
  env.ref.sq[q].exists = false;

  // CQ: exists cleared once the host has released every entry, then a head
  // doorbell and a table write in the next cycle
  t0 = env.now;
  co_await until([&env, q, t0] { return env.cq[q].head_seen == env.cq[q].ctl_tail || env.now - t0 > 20000; });
  TB_CHECK(env.cq[q].head_seen == env.cq[q].ctl_tail, "%s: CQ %u never reaped", what, q);
  co_await cycles(50);
  errs = env.dberr_info.size();
  if (!load) co_await until([&env] { return env.host.idle(); });
  uint32_t cq_cfg = co_await env.apb.read(f_cq(q, QF_CFG));
  auto del_cq = env.apb.push(true, f_cq(q, QF_CFG), cq_cfg & ~(1u << 16));
  env.cq[q].exists = false;
  env.ref.cq[q].exists = false;
  RegOp* dcp = del_cq.get();
  FirstAccess g;
  env.after_edge = [&env, &m, &g, dcp, q, load] {
    if (!g.presented && dcp->done) present(env, m, g, 0x1004 + 8 * q, 1, f_cq(q, QF_CFG), !load);
  };
  if (!co_await first_access_done(env, m, g)) co_return;
  TB_CHECK(!((g.apb_extra->rdata >> 16) & 1), "%s: CQ %u CFG reads %08x in the cycle after the delete", what, q,
           g.apb_extra->rdata);
  t0 = env.now;
  co_await until([&env, errs, t0] { return env.dberr_info.size() > errs || env.now - t0 > 3000; });
  want = 1u | q << 16 | 1u << 24;
  TB_CHECK(env.dberr_info.size() > errs && env.dberr_info[errs] == want,
           "%s: head doorbell of CQ %u in the cycle after its delete gave DBERR_INFO %08x, expected %08x", what, q,
           env.dberr_info.size() > errs ? env.dberr_info[errs] : 0, want);
  co_await check_stray_event(env, m, g);
  auto base = co_await env.apb.read(f_cq(q, QF_BASE_LO));
  auto wr = env.apb.push(true, f_cq(q, QF_BASE_LO), base ^ 0x5000);
  co_await until([wr = wr.get()] { return wr->done; });
  uint32_t back = co_await env.apb.read(f_cq(q, QF_BASE_LO));
  TB_CHECK(!wr->err && back == (base ^ 0x5000), "%s: BASE_LO of the deleted CQ %u reads %08x after writing %08x",
           what, q, back, base ^ 0x5000);

  // The pair comes back through the admin queue, and the other pairs kept going
  if (!co_await env.create_pair(q, 64)) co_return;
  if (tr) {
    TB_CHECK(tr->done > done_before, "%s: other queues completed nothing during the delete", what);
    tr->stop = true;
    co_await until([&env] { return !env.outstanding(); });
  }
  env.be.lat_min = 20;
  env.be.lat_max = 300;
  co_await short_run(env);
  env.each_cycle = nullptr;
}

// ----------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------
static Task<> pin_round(Env& env, bool load) {
  Matrix m(env, MX_PIN, load);
  env.each_cycle = [&m] { m.every_cycle(); };
  env.check_reset_ports = true;
  if (!co_await bringup(env, MX_PAIRS, 64)) co_return;
  co_await env.bar.write(0x200c + 16 * MX_MASKED_VECTOR, 1);
  if (load) {
    auto tr = co_await start_load(env, m);
    if (log().failed) co_return;
  }
  uint64_t checked = env.reset_cycles_checked;
  co_await pin_case(env, m);
  TB_CHECK(env.reset_cycles_checked > checked, "rst_ni: no cycle in reset was checked");
  env.each_cycle = nullptr;
}

TB_TEST(reset_matrix_pin_idle) { co_await pin_round(env, false); }
TB_TEST(reset_matrix_pin_load) { co_await pin_round(env, true); }

TB_TEST(reset_matrix_cc_idle) {
  for (unsigned delay = 2; delay <= 5 && !log().failed; delay++) co_await cc_flr_round(env, MX_CC, false, delay);
}
TB_TEST(reset_matrix_cc_load) { co_await cc_flr_round(env, MX_CC, true, (unsigned)urand(2, 5)); }
TB_TEST(reset_matrix_flr_idle) { co_await cc_flr_round(env, MX_FLR, false, 0); }
TB_TEST(reset_matrix_flr_load) { co_await cc_flr_round(env, MX_FLR, true, 0); }
TB_TEST(reset_matrix_cc_flr_idle) { co_await cc_flr_round(env, MX_CC_FLR, false, 0); }
TB_TEST(reset_matrix_cc_flr_load) { co_await cc_flr_round(env, MX_CC_FLR, true, 0); }
TB_TEST(reset_matrix_shutdown_idle) { co_await shutdown_round(env, MX_SHUTDOWN, false); }
TB_TEST(reset_matrix_shutdown_load) { co_await shutdown_round(env, MX_SHUTDOWN, true); }
TB_TEST(reset_matrix_abrupt_idle) { co_await shutdown_round(env, MX_ABRUPT, false); }
TB_TEST(reset_matrix_abrupt_load) { co_await shutdown_round(env, MX_ABRUPT, true); }
TB_TEST(reset_matrix_qdelete_idle) { co_await qdelete_round(env, false); }
TB_TEST(reset_matrix_qdelete_load) { co_await qdelete_round(env, true); }

// CC.EN set in the first cycle after an FLR clear, while flr_req_i is high,
// once with a CSTS read just before the bound and once just at it
TB_TEST(reset_matrix_flr_enable) {
  for (unsigned phase = 0; phase < 2; phase++) {
    co_await cc_flr_round(env, MX_FLR, false, phase, true);
    if (log().failed) co_return;
    env.top->flr_req_i = 0;
    co_await until([&env] { return !env.top->flr_done_o; });
    env.fw_auto_ack_reset = true;
    if (!co_await env.disable()) co_return;
    env.each_cycle = nullptr;
  }
  co_await one_read(env);
}

// A stray R, and in another round a stray B, on the host port in each cycle
// from two before the controller clear to four after it. Each is dropped and
// reported with event 5, and CSTS is left alone. A missing event is noted and
// the sweep goes on, so that later rounds still run.
TB_TEST(reset_matrix_stray_clear) {
  std::string missing;
  for (int offset = 6; offset >= 0 && !log().failed; offset--) {
    for (bool r : {false, true}) {
      if (!co_await bringup(env, 1, 64)) co_return;
      {
        auto c = env.submit(1, env.make_rw(offset & 1, 1, 64ull * offset, 7));
        co_await env.wait_done(c);
      }
      co_await until([&env] { return env.host.idle(); });
      env.fw_auto_ack_reset = false;
      uint64_t quiet = env.evt_count[EV_RESET_QUIET];
      uint32_t cc = co_await env.bar.read(R_CC);
      env.bar.post(R_CC, cc & ~1u);
      co_await until([&env, quiet] { return env.evt_count[EV_RESET_QUIET] > quiet; });
      co_await until([&env] { return env.apb.idle(); });
      uint64_t strays = env.evt_count[EV_STRAY];
      auto ack = env.apb.push(true, F_CTL_ACK, 1);
      uint64_t at = env.now + 1 + (uint64_t)offset;
      env.after_edge = [&env, at, r] {
        if (env.now + 1 != at) return;
        (r ? env.host.stray_r : env.host.stray_b) = 1;
      };
      co_await until([&env, at] { return env.now > at + 60; });
      env.after_edge = nullptr;
      const char* which = r ? "R" : "B";
      TB_CHECK(env.host.stray_r == 0 && env.host.stray_b == 0, "setup+%d: stray %s never taken", offset, which);
      uint64_t t0 = env.now;
      co_await until([&env, strays, t0] { return env.evt_count[EV_STRAY] > strays || env.now - t0 > 3000; });
      uint32_t csts = co_await env.bar.read(R_CSTS);
      bool seen = env.evt_count[EV_STRAY] > strays;
      std::printf("FIGURE stray_clear %s at setup+%d: acknowledge ended @setup+%lld, event 5 %s, CSTS %08x\n",
                  which, offset, (long long)(ack->finished - (at - offset)), seen ? "seen" : "missing", csts);
      if (!seen) {
        note("stray %s at setup+%d raised no event 5", which, offset);
        missing += std::string(missing.empty() ? "" : ", ") + which + " at setup+" + std::to_string(offset);
      }
      TB_CHECK(csts == 0, "setup+%d: CSTS reads %08x after the reset", offset, csts);
      env.forget_controller_state(false);
      env.fw_auto_ack_reset = true;
    }
  }
  TB_CHECK(missing.empty(), "stray responses around the controller clear raised no event 5: %s", missing.c_str());
  co_await one_read(env);
}

// m_host_rready_o low after the first two clock edges that follow rst_ni
// rising and high from the third on, after the first reset and after three
// more, idle and under traffic. Every reset is run before the cycles with
// RREADY low are reported.
TB_TEST(reset_matrix_rready_pin) {
  uint64_t rise = env.now;
  std::vector<unsigned> low{0};
  unsigned misplaced = 0;
  env.each_cycle = [&env, &rise, &low, &misplaced] {
    if (env.in_reset || env.now <= rise) return;
    bool ready = env.top->m_host_rready_o;
    if (!ready) low.back()++;
    if (ready == (env.now <= rise + 2)) misplaced++;
  };
  for (unsigned round = 0; round < 3 && !log().failed; round++) {
    if (!co_await bringup(env, 2, 64)) co_return;
    if (round & 1) {
      Traffic t;
      t.queues = {1, 2};
      t.depth = 16;
      t.count = 100000;
      start_traffic(env, t);
    }
    co_await cycles(urand(1000, 3000));
    env.fw_stop();
    low.push_back(0);
    env.hard_reset(urand(2, 8));
    rise = env.now;
    co_await cycles(20);
  }
  env.each_cycle = nullptr;
  std::string counts;
  bool wrong = false;
  for (unsigned n : low) {
    counts += (counts.empty() ? "" : ", ") + std::to_string(n);
    wrong |= n != 2;
  }
  std::printf("FIGURE rready_pin cycles with m_host_rready_o low after each reset: %s\n", counts.c_str());
  TB_CHECK(!wrong && !misplaced, "m_host_rready_o low for %s cycles after each of the %zu resets, %u of them "
           "misplaced, where it must be low after exactly the first two clock edges that follow rst_ni rising",
           counts.c_str(), low.size(), misplaced);
  co_await one_read(env);
}

}  // namespace tb
