// Peers at the far edge of what the interface specification allows them
#include "soak.h"

namespace tb {

namespace {

enum Freedom : unsigned {
  HOST_AR = 1u << 0,    // ARREADY low in long runs and while R beats wait
  HOST_R = 1u << 1,     // R newest first, in long gaps, held until a later AR
  HOST_W = 1u << 2,     // AW waits for every B, W in long runs low, B held until a later AW
  BUF_W = 1u << 3,      // buffer AW waits for every B, B held until a later AW, newest first
  BUF_RW = 1u << 4,     // buffer reads wait for every write taken before them
  BUF_WR = 1u << 5,     // buffer writes wait while any read is open
  BE_DESC = 1u << 6,    // descriptors wait for responses, in long runs
  BE_RSP = 1u << 7,     // responses newest first, held until a later descriptor, cancels held
  REGS = 1u << 8,       // BAR0 AW and W apart, B and R held, APB gaps, CQs read after MSI-X
  QCHAN = 1u << 9,      // a request at every chance, slow wakes, long denies
  HOST_ORDER = 1u << 10,  // R of a read held until every earlier write has its B
  FREEDOMS = 11,
};

constexpr const char* FREEDOM_NAMES[FREEDOMS] = {"host_ar", "host_r", "host_w", "buf_w",  "buf_rw",
                                                 "buf_wr",  "be_desc", "be_rsp", "regs", "qchan", "host_order"};

// A run of ready or valid low, from a few cycles often to thousands rarely
void draw_stall(Stall& s) {
  switch (urand(0, 2)) {
    case 0:
      s.rate = 0.2;
      s.max = 8;
      break;
    case 1:
      s.rate = 0.01;
      s.max = 300;
      break;
    default:
      s.rate = 0.0005;
      s.max = 3000;
  }
  s.left = 0;
}

void apply(Env& env, unsigned f) {
  if (f & HOST_AR) {
    draw_stall(env.host.ar_stall);
    env.host.ar_waits_r = true;
  }
  if (f & HOST_R) {
    draw_stall(env.host.r_stall);
    env.host.r_newest_first = chance(0.7);
    env.host.r_waits_ar = true;
    env.host.r_batch_wait = Soak::pick({50, 500, 2000});
  }
  if (f & HOST_W) {
    draw_stall(env.host.aw_stall);
    draw_stall(env.host.w_stall);
    draw_stall(env.host.b_stall);
    // Waiting for B before the next AW and holding B for the next AW would
    // only leave each B to its timer, so an epoch takes one or the other
    env.host.aw_waits_b = chance(0.5);
    env.host.b_waits_aw = !env.host.aw_waits_b;
    env.host.b_batch_wait = Soak::pick({50, 500, 2000});
  }
  if (f & HOST_ORDER) env.host.reads_wait_writes = true;
  if (f & BUF_W) {
    draw_stall(env.buf.aw_stall);
    draw_stall(env.buf.w_stall);
    draw_stall(env.buf.b_stall);
    env.buf.aw_waits_b = chance(0.5);
    env.buf.b_waits_aw = !env.buf.aw_waits_b;
    env.buf.b_batch_wait = Soak::pick({20, 200});
    env.buf.newest_first = true;
  }
  if (f & (BUF_RW | BUF_WR)) {
    draw_stall(env.buf.ar_stall);
    draw_stall(env.buf.r_stall);
    env.buf.reads_wait_writes = f & BUF_RW;
    env.buf.writes_wait_reads = !(f & BUF_RW);
  }
  if (f & BE_DESC) {
    draw_stall(env.be.desc_stall);
    env.be.desc_waits_rsp = true;
  }
  if (f & BE_RSP) {
    draw_stall(env.be.rsp_stall);
    draw_stall(env.be.cancel_stall);
    env.be.newest_first = true;
    env.be.rsp_waits_desc = true;
    env.be.rsp_batch_wait = Soak::pick({20, 300, 2000});
    env.be.cancel_late = true;
    env.be.cancel_waits_rsp = chance(0.5);
    env.be.cancel_waits_desc = !env.be.cancel_waits_rsp;
  }
  if (f & REGS) {
    env.bar.skew = Soak::pick({3, 40, 400});
    draw_stall(env.bar.b_stall);
    draw_stall(env.bar.r_stall);
    env.apb.gap_max = Soak::pick({4, 50, 400});
    env.reap_on_msix = true;
    env.reap_poll = 5000;
  }
  if (f & QCHAN) {
    env.qc.wake_max = Soak::pick({8, 100, 2000});
    env.qc.deny_max = Soak::pick({4, 100, 2000});
  }
}

// A slave that takes one write at a time answers it fast, or the run would
// only measure its latency. Called after the soak has drawn the latencies.
void fast_single_writes(Env& env) {
  if (env.host.aw_waits_b) {
    env.host.wlat_min = 2;
    env.host.wlat_max = Soak::pick({8, 40});
    env.host.bp = 0;
    for (Stall* s : {&env.host.aw_stall, &env.host.w_stall, &env.host.b_stall}) *s = Stall{0.2, 8};
  }
  if (env.buf.aw_waits_b) {
    env.buf.lat_min = 1;
    env.buf.lat_max = Soak::pick({4, 16});
    env.buf.bp = 0;
    for (Stall* s : {&env.buf.aw_stall, &env.buf.w_stall, &env.buf.b_stall}) *s = Stall{0.2, 8};
  }
}

// Back to the ordinary peers, so that no freedom outlives its test
void release(Env& env) {
  env.host.ar_stall = env.host.aw_stall = env.host.w_stall = env.host.r_stall = env.host.b_stall = Stall{};
  env.host.ar_waits_r = env.host.aw_waits_b = env.host.r_newest_first = false;
  env.host.r_waits_ar = env.host.b_waits_aw = env.host.reads_wait_writes = false;
  env.buf.ar_stall = env.buf.aw_stall = env.buf.w_stall = env.buf.r_stall = env.buf.b_stall = Stall{};
  env.buf.aw_waits_b = env.buf.b_waits_aw = env.buf.newest_first = false;
  env.buf.reads_wait_writes = env.buf.writes_wait_reads = false;
  env.be.desc_stall = env.be.rsp_stall = env.be.cancel_stall = Stall{};
  env.be.desc_waits_rsp = env.be.newest_first = env.be.rsp_waits_desc = false;
  env.be.cancel_late = env.be.cancel_waits_rsp = env.be.cancel_waits_desc = false;
  env.bar.skew = 0;
  env.bar.b_stall = env.bar.r_stall = Stall{};
  env.apb.gap_max = 0;
  env.reap_on_msix = false;
  env.qc.wake_max = env.qc.deny_max = 0;
}

std::string names(unsigned f) {
  std::string s;
  for (unsigned k = 0; k < FREEDOMS; k++)
    if (f & (1u << k)) s += std::string(s.empty() ? "" : " ") + FREEDOM_NAMES[k];
  return s;
}

// Quiescence asked for again within 0 to 40 cycles of every return to Q_RUN,
// so requests meet doorbells, completions and register accesses
Task<> eager_requests(Env& env, Soak& s, unsigned g, uint64_t& requests) {
  while (s.alive(g)) {
    co_await until([&env, &s, g] { return env.qc.state == QChan::RUN || !s.alive(g); });
    if (!s.alive(g)) break;
    co_await cycles(urand(0, 40));
    if (!s.alive(g) || env.qc.state != QChan::RUN) continue;
    requests++;
    env.qc.request();
  }
}

// Epochs of soak traffic under the chosen freedoms, each but the last ended
// by a reset or shutdown drawn at random, then a drain in which every
// fetched command must complete
Task<> run_peers(Env& env, unsigned freedoms, const char* name) {
  SoakOpts o;
  o.max_pairs = 8;
  o.host_errors = 0.01;
  o.churn = chance(0.5);
  // Few large commands where writes go one at a time or their B waits, or
  // a run would take millions of cycles
  o.large_share = (freedoms & (HOST_W | BUF_W)) ? 0.2 : Soak::pick({2, 5, 10}) / 10.0;
  o.write_share = 0.2 + 0.05 * urand(0, 8);
  o.idle_thr = (freedoms & QCHAN) ? Soak::pick({0, 4, 32}) : 256;
  Soak s(env, o);
  if (chance(0.5)) plant_media_errors(env, 16);
  uint64_t requests = 0;
  unsigned epochs = urand(2, 3);
  for (unsigned e = 0;; e++) {
    // The admin commands of the bring-up meet the freedoms too
    apply(env, freedoms);
    note("%s: freedoms %s", name, names(freedoms).c_str());
    if (!co_await s.bring_up()) co_return;
    fast_single_writes(env);
    s.start_epoch_tasks();
    if (freedoms & QCHAN) sched().spawn(eager_requests(env, s, s.gen, requests));
    uint64_t end = env.now + urand(30000, 60000);
    co_await until([&env, end] { return env.now >= end; });
    if (e + 1 == epochs) break;
    EndKind kind = (EndKind)Soak::pick({END_CC, END_FLR, END_SHUT_NORMAL, END_SHUT_ABRUPT, END_PIN});
    if (!co_await s.end_epoch(kind)) co_return;
  }
  co_await s.final_drain();
  release(env);
  s.report(name);
  std::printf("FIGURE %s freedoms=\"%s\" eager_qchan_requests=%llu\n", name, names(freedoms).c_str(),
              (unsigned long long)requests);
}

}  // namespace

TB_TEST(peers_host_ar) { co_await run_peers(env, HOST_AR, "peers_host_ar"); }
TB_TEST(peers_host_r) { co_await run_peers(env, HOST_R, "peers_host_r"); }
TB_TEST(peers_host_w) { co_await run_peers(env, HOST_W, "peers_host_w"); }
TB_TEST(peers_buf_w) { co_await run_peers(env, BUF_W, "peers_buf_w"); }
TB_TEST(peers_buf_reads_wait) { co_await run_peers(env, BUF_RW, "peers_buf_reads_wait"); }
TB_TEST(peers_buf_writes_wait) { co_await run_peers(env, BUF_WR, "peers_buf_writes_wait"); }
TB_TEST(peers_be_desc) { co_await run_peers(env, BE_DESC, "peers_be_desc"); }
TB_TEST(peers_be_rsp) { co_await run_peers(env, BE_RSP, "peers_be_rsp"); }
TB_TEST(peers_regbus) { co_await run_peers(env, REGS, "peers_regbus"); }
TB_TEST(peers_qchan) { co_await run_peers(env, QCHAN, "peers_qchan"); }
TB_TEST(peers_host_order) { co_await run_peers(env, HOST_ORDER, "peers_host_order"); }

// Half of the freedoms on each seed, never both buffer read and write waits,
// since a peer with both would wait for itself
TB_TEST(peers_combined) {
  unsigned f = 0;
  for (unsigned k = 0; k < FREEDOMS; k++)
    if (chance(0.5)) f |= 1u << k;
  if ((f & BUF_RW) && (f & BUF_WR)) f &= ~(chance(0.5) ? BUF_RW : BUF_WR);
  co_await run_peers(env, f, "peers_combined");
}

// A slave may hold AWREADY until WVALID is high (AMBA AXI, dependencies
// between channel handshakes). Reads and writes on one queue must complete.
Task<> aw_waits_w(Env& env, bool host) {
  if (!co_await bringup(env, 1, 64)) co_return;
  (host ? env.host.aw_waits_w : env.buf.aw_waits_w) = true;
  // The port's view for the report: when AWVALID last rose and whether
  // WVALID has been high since
  uint64_t aw_rose = 0, w_high = 0;
  bool aw_prev = false;
  env.each_cycle = [&env, host, &aw_rose, &w_high, &aw_prev] {
    bool aw = host ? env.top->m_host_awvalid_o : env.top->m_buf_awvalid_o;
    bool w = host ? env.top->m_host_wvalid_o : env.top->m_buf_wvalid_o;
    if (aw && !aw_prev) {
      aw_rose = env.now;
      w_high = 0;
    }
    w_high += w;
    aw_prev = aw;
  };
  Traffic t;
  t.depth = 8;
  t.count = 32;
  t.min_blocks = 8;
  t.max_blocks = 16;
  auto tr = start_traffic(env, t);
  uint64_t t0 = env.now;
  co_await until([&env, tr = tr.get(), t0] { return tr->done == tr->count || env.now - t0 > 60000; });
  TB_CHECK(tr->done == tr->count,
           "%s AWREADY waiting for WVALID: %u of %u commands done after %llu cycles, AWVALID high since @%llu with "
           "WVALID high in %llu cycles of it",
           host ? "host" : "buffer", tr->done, tr->count, (unsigned long long)(env.now - t0),
           (unsigned long long)aw_rose, (unsigned long long)w_high);
  env.each_cycle = nullptr;
  (host ? env.host.aw_waits_w : env.buf.aw_waits_w) = false;
  if (tr->done == tr->count) co_await env.drain();
}

TB_TEST(peers_host_aw_waits_w) { co_await aw_waits_w(env, true); }
TB_TEST(peers_buf_aw_waits_w) { co_await aw_waits_w(env, false); }

}  // namespace tb
