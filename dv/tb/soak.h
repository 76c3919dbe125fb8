// Soak generator shared by the soak and mixed random tests
#pragma once

#include "tests.h"

namespace tb {

enum EndKind { END_CC, END_FLR, END_SHUT_NORMAL, END_SHUT_ABRUPT, END_PIN, END_KINDS };
inline constexpr const char* END_NAMES[] = {"CC.EN", "FLR", "normal shutdown", "abrupt shutdown", "rst_ni"};

// A command must complete within this many cycles of its submission, or of
// the last time its CQ started being reaped again, plus one cycle for every
// two bytes of data outstanding when it was submitted and one host round
// trip for every segment read that the SGLs outstanding then need
inline constexpr uint64_t COMPLETION_BOUND = 150000;

// Disjoint regions of 4,096 blocks in one half of a namespace, so that the
// blocks of commands in flight never overlap and a leaked descriptor of the
// previous epoch cannot match a command of this one
class RegionPool {
 public:
  RegionPool(uint64_t base, unsigned regions) : base_(base), regions_(regions) {}
  uint64_t take() {
    for (;;) {
      unsigned r = urand(0, regions_ - 1);
      if (used_.insert(r).second) return base_ + 4096ull * r;
    }
  }
  void give(uint64_t lba) { used_.erase((lba - base_) / 4096); }
  size_t used() const { return used_.size(); }

 private:
  uint64_t base_;
  unsigned regions_;
  std::set<unsigned> used_;
};

struct AbortPair {
  CmdP abort, target;
};

// What a soak varies, and what it has seen
struct SoakOpts {
  unsigned max_pairs = 16;
  double host_errors = 0.0;  // share of commands with a failing host read
  double bad_commands = 0.02;
  double admin_rate = 1.0;   // admin commands, relative
  bool churn = true;         // delete and re-create queue pairs
  bool pause_cqs = true;     // stop reaping a CQ for a while
  bool power = false;        // Q-channel requests under traffic
  // Buffer bursts and host data writes are checked from the start of a
  // reset, or else only from its quiet event on
  bool watch_late_data = false;
  double write_share = 0.37;
  double large_share = 1.0;  // scales the shares of commands above 64 blocks
  uint64_t apb_bound = 200000;  // cycles an APB access may wait for PREADY
  bool slow_host = false;       // host latency 1,000 to 3,000 cycles
  bool aer = true;              // an Asynchronous Event Request in half the epochs
  unsigned idle_thr = 256;
  bool small_queues = false;    // I/O queues of 2 to 8 entries
  // Reads, writes and DSMs with an SGL instead of PRPs, and the share of
  // those whose list has a fault. Nothing is drawn for them at a share of 0,
  // so a test that leaves it there keeps its random stream.
  double sgl_share = 0.0;
  double sgl_faults = 0.02;
};

class Soak {
 public:
  Env& env;
  SoakOpts opts;

  // Epoch state
  unsigned epoch = 0, gen = 0;
  bool running = false, resetting = false;
  unsigned pairs = 0, cqs = 0, depth = 0;
  std::vector<bool> live;
  std::vector<uint64_t> cq_resumed;
  std::unique_ptr<RegionPool> pool[2];
  std::vector<AbortPair> aborts;
  std::map<uint64_t, HResp> bad_pages;
  unsigned io_out = 0;
  std::unordered_map<const Cmd*, uint64_t> allowance;
  uint16_t cid_next = 0x0100;
  uint64_t epoch_start = 0;
  bool check_idle = false;

  // Stop window: from the start of a reset until the next enable, no new
  // back-end descriptor, buffer burst or host data write may be presented
  uint64_t stop_from = UINT64_MAX;
  const char* stop_what = "";
  struct Watch {
    bool valid = false, ready = false;
  } desc_w, buf_ar_w, buf_aw_w, host_aw_w;
  // Writes the interface specification lets through after the stop, and the
  // cycle in which the reset's cancel-all was taken
  static constexpr unsigned BUF_WRITES_AFTER_STOP = 2, HOST_DATA_WRITES_AFTER_STOP = 5;
  unsigned buf_writes_late = 0, host_writes_late = 0;
  uint64_t cancel_all_at = UINT64_MAX;
  bool prev_accept = true, prev_idle[2] = {false, false}, apb_reported = false;

  // Figures
  uint64_t submitted = 0, completed_ok = 0, completed_err = 0, dropped = 0, events[END_KINDS]{};
  uint64_t admin_sent = 0, aborts_hit = 0, aborts_missed = 0, churns = 0, pauses = 0, cqs_filled = 0;
  uint64_t qreq = 0, idle_entries = 0;
  uint64_t sgl_sent = 0, sgl_faults_drawn = 0;

  Soak(Env& e, SoakOpts o) : env(e), opts(o) {
    env.fw_auto_ack_reset = false;
    env.host.inject = [this](uint64_t a) {
      auto it = bad_pages.find(a & ~4095ull);
      return it == bad_pages.end() ? HResp::OK : it->second;
    };
    env.each_cycle = [this] { every_cycle(); };
  }
  // The harness runs on for a few cycles after the test body has ended
  ~Soak() {
    env.each_cycle = nullptr;
    env.host.inject = nullptr;
  }

  // ------------------------------------------------------------------
  // Per-cycle checks
  // ------------------------------------------------------------------
  static bool fresh(Watch& w, bool valid, bool ready) {
    bool f = valid && (!w.valid || w.ready);
    w.valid = valid;
    w.ready = ready;
    return f;
  }

  void every_cycle() {
    Vtn_top* t = env.top;
    uint64_t now = env.now;
    bool late = now > stop_from;
    bool late_data = opts.watch_late_data ? late : now > env.quiet_from;
    if (now < stop_from) {
      buf_writes_late = host_writes_late = 0;
      cancel_all_at = UINT64_MAX;
    }
    if (fresh(desc_w, t->be_desc_valid_o, t->be_desc_ready_i) && late)
      fail("%s: back-end descriptor presented %llu cycles after the reset began", stop_what,
           (unsigned long long)(now - stop_from));
    if (t->be_desc_valid_o && t->be_desc_ready_i && now > cancel_all_at)
      fail("%s: back-end descriptor taken %llu cycles after the cancel-all", stop_what,
           (unsigned long long)(now - cancel_all_at));
    if (now >= stop_from && t->be_cancel_valid_o && t->be_cancel_ready_i && (t->be_cancel_o >> 10 & 1) &&
        cancel_all_at == UINT64_MAX)
      cancel_all_at = now;
    if (fresh(buf_ar_w, t->m_buf_arvalid_o, t->m_buf_arready_i) && late_data)
      fail("%s: buffer read of %llx presented %llu cycles after the reset began", stop_what,
           (unsigned long long)t->m_buf_araddr_o, (unsigned long long)(now - stop_from));

    uint64_t host_a = t->m_host_awaddr_o;
    bool host_data = host_a >= DATA_REGION && host_a < DATA_REGION + REGION_SIZE;
    bool buf_fresh = fresh(buf_aw_w, t->m_buf_awvalid_o, t->m_buf_awready_i);
    bool host_fresh = fresh(host_aw_w, t->m_host_awvalid_o, t->m_host_awready_i);
    if (!opts.watch_late_data) {
      if (buf_fresh && late_data)
        fail("%s: buffer write of %llx presented after the reset went quiet", stop_what,
             (unsigned long long)t->m_buf_awaddr_o);
      TB_CHECK(!(host_fresh && late_data && host_data), "%s: host data write %llx presented after the reset went quiet",
               stop_what, (unsigned long long)host_a);
    } else if (now >= stop_from) {
      // A write already queued at the stop may still go, up to the
      // allowance, counting one taken in the cycle the reset began
      if (t->m_buf_awvalid_o && t->m_buf_awready_i && ++buf_writes_late > BUF_WRITES_AFTER_STOP)
        fail("%s: buffer write of %llx is write %u taken after the reset began (%llu cycles), %zu host reads "
             "outstanding",
             stop_what, (unsigned long long)t->m_buf_awaddr_o, buf_writes_late,
             (unsigned long long)(now - stop_from), env.host.reads_outstanding());
      if (t->m_host_awvalid_o && t->m_host_awready_i && host_data &&
          ++host_writes_late > HOST_DATA_WRITES_AFTER_STOP)
        fail("%s: host data write %llx is data write %u taken after the reset began (%llu cycles)", stop_what,
             (unsigned long long)host_a, host_writes_late, (unsigned long long)(now - stop_from));
    }

    // Idle hint and quiescence only when nothing the host sees is in flight
    bool accept = t->qacceptn_o;
    if (check_idle) {
      if (t->aspm_idle_o) {
        const Cmd* c = busy_command();
        if (c)
          fail("aspm_idle_o high while SQ %u CID %u opcode %02x is outstanding, submitted @%llu", c->sqid, c->cid,
               c->opcode(), (unsigned long long)c->submitted);
      }
      if (prev_accept && !accept && env.qc.state != QChan::HELD) {
        const Cmd* c = busy_command();
        if (c)
          fail("quiescence accepted while SQ %u CID %u opcode %02x is outstanding", c->sqid, c->cid, c->opcode());
        TB_CHECK(prev_idle[0] || prev_idle[1], "quiescence accepted without aspm_idle_o");
      }
    }
    prev_accept = accept;
    prev_idle[1] = prev_idle[0];
    prev_idle[0] = t->aspm_idle_o;
    if (!prev_idle[1] && t->aspm_idle_o) idle_entries++;

    if ((now & 1023) == 0 && running) check_bound();
    if (env.apb.waiting(now) > opts.apb_bound && !apb_reported) {
      apb_reported = true;
      fail("APB access of %04x waits %llu cycles for PREADY", env.apb.waiting_addr(),
           (unsigned long long)env.apb.waiting(now));
      dump_outstanding();
    }
  }

  // Full as the controller sees it, with every slot but one posted past
  // the last head doorbell it took
  bool cq_full(unsigned c) const {
    const HostCq& h = env.cq[c];
    return h.exists && h.size && Env::dist(h.head_seen, h.ctl_tail, h.size) == h.size - 1;
  }

  // A command the instance must still be working on: its doorbell has been
  // taken, it is not a held Asynchronous Event Request, and its CQ has room.
  // Any command on a full CQ may be parked there for as long as the host
  // leaves it full, so how often the host reaps does not matter.
  const Cmd* busy_command() const {
    if (!env.bar.idle()) return nullptr;

    // A descriptor the back end has not answered is in flight whatever its
    // CQ holds, so a full CQ excuses nothing then
    const Cmd* on_full = nullptr;
    for (unsigned q = 0; q < NUM_QUEUES; q++) {
      const HostSq& s = env.sq[q];
      for (auto& [cid, c] : s.out) {
        if (q == 0 && c->opcode() == 0x0c) continue;
        if (!cq_full(s.cqid)) return c.get();
        if (!on_full) on_full = c.get();
      }
    }
    return env.be.idle() ? nullptr : on_full;
  }

  bool alive(unsigned g) const { return running && g == gen; }

  // Reads of one segment may overlap, but the next segment is known only
  // once the read holding its descriptor is back, so we count every read
  // of at most 512 bytes as a round trip at the longest host latency
  static uint64_t segment_reads(const Cmd& c) {
    uint64_t n = 0;
    for (const SglSegment& g : c.segments) n += ((g.addr & 511) + g.len + 511) / 512;
    return n;
  }

  uint64_t bound_now() const {
    uint64_t bytes = 0, reads = 0;
    for (unsigned q = 0; q < NUM_QUEUES; q++)
      for (auto& [cid, c] : env.sq[q].out) {
        bytes += c->len;
        reads += segment_reads(*c);
      }
    return COMPLETION_BOUND + bytes / 2 + reads * env.host.lat_max;
  }

  void check_bound() {
    uint64_t fallback = bound_now();
    for (unsigned q = 0; q < NUM_QUEUES; q++) {
      const HostSq& s = env.sq[q];
      if (s.out.empty()) continue;
      const HostCq& h = env.cq[s.cqid];
      if (!h.reap) continue;
      uint64_t from = std::max(epoch_start, cq_resumed[s.cqid]);
      for (auto& [cid, c] : s.out) {
        if (q == 0 && c->opcode() == 0x0c) continue;
        uint64_t since = std::max(from, c->submitted);
        auto it = allowance.find(c.get());
        if (env.now - since > (it == allowance.end() ? fallback : it->second)) {
          fail("SQ %u CID %u opcode %02x not complete %llu cycles after submission @%llu", q, cid, c->opcode(),
               (unsigned long long)(env.now - since), (unsigned long long)c->submitted);
          dump_outstanding();
          return;
        }
      }
    }
  }

  // ------------------------------------------------------------------
  // Bring-up of one epoch
  // ------------------------------------------------------------------
  static unsigned pick(std::initializer_list<unsigned> v) { return *(v.begin() + urand(0, v.size() - 1)); }

  void draw_peers() {
    double bp = chance(0.3) ? 0.0 : 0.05 * urand(1, 6);
    env.host.bp = chance(0.5) ? bp : 0.0;
    env.buf.bp = chance(0.5) ? bp : 0.0;
    env.be.bp = chance(0.5) ? bp : 0.0;
    env.bar.bp = chance(0.5) ? bp : 0.0;
    unsigned lo = opts.slow_host ? 1000 : pick({20, 200, 200, 500});
    unsigned hi = opts.slow_host ? 3000 : pick({300, 1000, 1000, 3000});
    env.host.lat_min = lo;
    env.host.lat_max = std::max(lo, hi);
    env.host.wlat_min = urand(2, 20);
    env.host.wlat_max = pick({40, 120, 600});
    env.buf.lat_min = urand(1, 4);
    env.buf.lat_max = pick({8, 40, 200});
    env.be.lat_min = pick({1, 20, 20, 200});
    env.be.lat_max = env.be.lat_min + pick({10, 300, 300, 3000});
  }

  Task<bool> bring_up() {
    epoch++;
    resetting = false;
    env.xfer_errors_ok = false;
    draw_peers();
    pairs = urand(2, opts.max_pairs);
    cqs = urand(1, pairs);
    depth = pick({8, 24, 64, 128});
    unsigned ams = urand(0, 1);
    uint32_t arb = urand(0, 7) | urand(0, 15) << 8 | urand(0, 15) << 16 | urand(0, 15) << 24;
    unsigned asize = pick({8, 16, 32});

    co_await env.fw_init();
    co_await env.apb.write(F_ARB, arb);
    co_await env.apb.write(F_PWR, 2 | opts.idle_thr << 16);
    env.host.allow_reads();
    stop_from = UINT64_MAX;
    if (!co_await env.enable(asize, ams)) co_return false;
    env.sq[0].next_cid = next_cid_base();
    epoch_start = env.now;
    cq_resumed.assign(NUM_QUEUES, 0);

    // Blocks of even epochs in the lower half of each namespace, odd in the upper
    unsigned half = epoch & 1;
    pool[0] = std::make_unique<RegionPool>(half * (env.ns[0].size / 2), env.ns[0].size / 2 / 4096);
    pool[1] = std::make_unique<RegionPool>(half * (env.ns[1].size / 2), env.ns[1].size / 2 / 4096);

    for (unsigned v = 1; v <= cqs; v++) co_await env.setup_msix(v);
    for (unsigned c = 1; c <= cqs; c++)
      if (!co_await make_cq(c)) co_return false;
    live.assign(NUM_QUEUES, false);
    for (unsigned q = 1; q <= pairs; q++) {
      if (!co_await make_sq(q, q <= cqs ? q : (unsigned)urand(1, cqs))) co_return false;
      live[q] = true;
    }
    if (opts.aer && chance(0.5)) env.submit(0, env.new_cmd(0x0c));
    note("epoch %u: %u SQs on %u CQs, depth %u, AMS %u, ARB %08x, host latency %u-%u, back pressure %.2f/%.2f/%.2f/%.2f",
         epoch, pairs, cqs, depth, ams, arb, env.host.lat_min, env.host.lat_max, env.host.bp, env.buf.bp, env.be.bp,
         env.bar.bp);
    running = true;
    check_idle = true;
    co_return true;
  }

  uint16_t next_cid_base() {
    cid_next += 0x0800;
    return cid_next;
  }

  Task<bool> make_cq(unsigned c) {
    unsigned size = opts.small_queues ? pick({2, 3, 4, 8}) : pick({2, 3, 4, 8, 16, 64, 256, 1024});
    bool ien = !chance(0.1);
    bool made = co_await env.create_cq(c, size, urand(1, cqs), ien);
    if (resetting) co_return false;
    if (!made) {
      fail("epoch %u: creating CQ %u of %u entries failed", epoch, c, size);
      co_return false;
    }
    cq_resumed[c] = env.now;
    co_return true;
  }

  Task<bool> make_sq(unsigned q, unsigned c) {
    unsigned size = opts.small_queues ? pick({2, 3, 5, 8}) : pick({2, 3, 5, 8, 16, 64, 256, 1024});
    unsigned prio = urand(0, 3);
    bool made = co_await env.create_sq(q, size, c, prio);
    if (resetting) co_return false;
    if (!made) {
      fail("epoch %u: creating SQ %u of %u entries on CQ %u failed", epoch, q, size, c);
      co_return false;
    }
    env.sq[q].next_cid = next_cid_base();
    co_return true;
  }

  // ------------------------------------------------------------------
  // Traffic
  // ------------------------------------------------------------------
  bool covers_media(unsigned n, uint64_t lba, unsigned blocks) const {
    for (uint64_t l = lba; l < lba + blocks; l++)
      if (env.be.media_err.count({n, l})) return true;
    return false;
  }

  unsigned draw_blocks(unsigned n) {
    unsigned most = n == 0 ? 4096 : 512;
    double p = std::uniform_real_distribution<double>(0, 1)(rng());
    if (p < 0.6) return urand(1, 8);
    if (p < 0.9 || !chance(opts.large_share)) return urand(9, 64);
    if (p < 0.99) return urand(65, std::min(most, 512u));
    return urand(most / 2, most);
  }

  CmdP make_bad() {
    switch (urand(0, 3)) {
      case 0:
        return env.new_cmd(pick({0x03, 0x05, 0x7e, 0x80}));
      case 1: {
        auto c = env.make_rw(chance(0.5), 3, 4096 - urand(0, 7), urand(8, 15));
        return c;
      }
      case 2:
        return env.make_rw(false, pick({0, 33, 40, 0xfffffffeu}), 0, 0);
      default: {
        PrpOpts o;
        o.offset = 4 * urand(0, 1023) + pick({1, 2, 3});
        return env.make_rw(chance(0.5), 1, 0, 0, o);
      }
    }
  }

  // One I/O command with its block region taken, or a bad one with none
  CmdP make_io(int& region_ns, uint64_t& region) {
    region_ns = -1;
    if (chance(opts.bad_commands)) return make_bad();
    unsigned n = chance(0.7) ? 0 : 1;
    double p = std::uniform_real_distribution<double>(0, 1)(rng());
    if (p < 0.05) return env.make_flush(chance(0.2) ? 0xffffffffu : n + 1);
    bool sgl = opts.sgl_share > 0 && chance(opts.sgl_share);
    sgl_sent += sgl;
    if (sgl && p < 0.08) {
      unsigned nr = urand(0, 15);
      return env.make_dsm(n + 1, nr, chance(0.5), draw_sgl(16 * (nr + 1)));
    }
    PrpOpts o;
    if (chance(0.5)) o.offset = 4 * urand(0, 1023);
    if (chance(0.3)) o.list_offset = 8 * urand(0, 511);
    o.contiguous = chance(0.2);
    if (p < 0.08) return env.make_dsm(n + 1, urand(0, 15), chance(0.5), o);
    region = pool[n]->take();
    region_ns = n;
    unsigned blocks = p < 0.13 ? urand(1, 64) : draw_blocks(n);
    uint64_t lba = region + urand(0, 4096 - blocks);
    if (p < 0.13) {
      auto c = env.make_write_zeroes(n + 1, lba, blocks - 1);
      if (chance(0.3)) c->dw[12] |= 1u << 30;
      return c;
    }
    bool write = p < 0.13 + opts.write_share;
    unsigned bs = env.ns[n].bs();
    if (sgl) {
      auto c = env.make_rw(write, n + 1, lba, blocks - 1, draw_sgl((size_t)blocks * bs));
      if (chance(0.1)) c->dw[12] |= 1u << 30;
      return c;
    }
    size_t pages = (o.offset + (size_t)blocks * bs + 4095) / 4096;
    o.bad_list_entry = pages > 2 && chance(opts.host_errors) && !covers_media(n, lba, blocks);
    auto c = env.make_rw(write, n + 1, lba, blocks - 1, o);
    if (chance(0.1)) c->dw[12] |= 1u << 30;
    return c;
  }

  // An SGL layout of any kind, with a fault now and then. Blocks are kept
  // large enough that a list holds at most about 2,048 of them.
  SglOpts draw_sgl(size_t len) {
    SglOpts o;
    o.layout = (SglOpts::Layout)urand(0, 2);
    o.psdt = urand(1, 2);
    o.chain_every = chance(0.5) ? 256 : urand(2, 32);
    size_t floor = std::max<size_t>(4, len / 2048 / 4 * 4);
    o.max_block = std::max<size_t>(floor, pick({4, 64, 512, 4096, 4096, 12288}));
    o.min_block = chance(0.5) ? floor : o.max_block;
    o.any_address = chance(0.7);
    o.zero_blocks = chance(0.2) ? 0.05 : 0.0;
    o.last_as_segment = chance(0.2);
    if (chance(0.2)) {
      o.extra_bytes = 4 * urand(1, 2048);
      if (o.layout != SglOpts::BLOCK) o.garbage = urand(0, 16);
    }
    if (chance(opts.sgl_faults)) {
      o.fault = (SglFault)urand((unsigned)SglFault::TYPE, (unsigned)SglFault::CA);
      o.at = (SglAt)urand(0, 2);
      sgl_faults_drawn++;
    }
    return o;
  }

  // A failing host read on one page the command reads, when nothing else fails it
  void maybe_fail_read(Cmd& c) {
    if (!chance(opts.host_errors) || env.ref.io_status(c) != ST_OK) return;
    std::vector<uint64_t> pages = c.list_pages;
    if (!c.c2h) pages.insert(pages.end(), c.pages.begin(), c.pages.end());
    if (pages.empty()) return;
    uint64_t p = pages[urand(0, pages.size() - 1)];
    bad_pages[p] = (HResp)urand(1, 3);
    env.ref.bad_pages.insert(p);
    // The builder did not plan this fault, so only the model's walk knows its status
    c.sgl_intent = -1;
  }

  // An I/O command with its completion allowance. The run's cycle limit
  // moves by the round trips of its segment reads, as the allowance does.
  void submit(unsigned q, const CmdP& c) {
    auto done = c->on_done;
    c->on_done = [this, done](Cmd& d) {
      allowance.erase(&d);
      if (done) done(d);
    };
    env.submit(q, c);
    allowance[c.get()] = bound_now();
    env.max_cycles += segment_reads(*c) * env.host.lat_max;
  }

  Task<> traffic(unsigned g) {
    while (alive(g)) {
      if (io_out >= depth) {
        co_await cycles(urand(1, 20));
        continue;
      }
      std::vector<unsigned> open;
      for (unsigned q = 1; q <= pairs; q++)
        if (live[q] && env.sq[q].exists && !env.sq_full(q)) open.push_back(q);
      if (open.empty()) {
        co_await cycles(urand(1, 20));
        continue;
      }
      unsigned q = open[urand(0, open.size() - 1)];
      int region_ns;
      uint64_t region = 0;
      CmdP c = make_io(region_ns, region);
      maybe_fail_read(*c);
      unsigned e = epoch;
      c->on_done = [this, region_ns, region, e](Cmd& d) {
        if (e == epoch) {
          if (region_ns >= 0) pool[region_ns]->give(region);
          io_out--;
        }
        for (auto* list : {&d.pages, &d.list_pages})
          for (uint64_t p : *list) {
            bad_pages.erase(p);
            env.ref.bad_pages.erase(p);
          }
        (d.status == ST_OK ? completed_ok : completed_err)++;
      };
      io_out++;
      submitted++;
      submit(q, c);
      co_await cycles(urand(0, chance(0.1) ? 400 : 8));
    }
  }

  // ------------------------------------------------------------------
  // Admin commands, Abort, queue churn, CQ pauses and power requests
  // ------------------------------------------------------------------
  unsigned admin_out() const {
    unsigned n = 0;
    for (auto& [cid, c] : env.sq[0].out) n += c->opcode() != 0x0c;
    return n;
  }
  // What a stuck command was waiting for
  void dump_outstanding(unsigned limit = 8) const {
    unsigned shown = 0;
    for (unsigned q = 0; q < NUM_QUEUES && shown < limit; q++) {
      const HostSq& s = env.sq[q];
      for (auto& [cid, c] : s.out) {
        if (shown++ == limit) break;
        const HostCq& h = env.cq[s.cqid];
        note("outstanding SQ %u CID %u opcode %02x nsid %u slba %llu nlb %u len %zu submitted @%llu; SQ size %u "
             "tail %u rung %u fetched head %u; CQ %u size %u reap %d posted %llu head %u",
             q, cid, c->opcode(), c->dw[1], (unsigned long long)c->slba(), c->nlb(), c->len,
             (unsigned long long)c->submitted, s.size, s.tail, s.rung_tail, s.arrived_head, s.cqid, h.size, h.reap,
             (unsigned long long)h.posted, h.head);
      }
    }
    note("host reads %zu writes %zu, back end open %zu, buffer idle %d, Q-channel model state %d",
         env.host.reads_outstanding(), env.host.writes_outstanding(), env.be.outstanding(), env.buf.idle(),
         (int)env.qc.state);
  }

  size_t busy_count() const { return env.outstanding_count() - (env.sq[0].out.size() - admin_out()); }

  CmdP make_admin() {
    switch (urand(0, 6)) {
      case 0: {
        auto c = env.new_cmd(0x06);
        c->c2h = true;
        c->dw[10] = urand(0, 2);
        PrpOpts o;
        o.offset = chance(0.5) ? 4 * urand(0, 1023) : 0;
        env.build_prp(*c, 4096, o);
        return c;
      }
      case 1: {
        auto c = env.new_cmd(0x0a);
        c->dw[10] = 0x07;
        return c;
      }
      case 2: {
        auto c = env.new_cmd(0x09);
        c->dw[10] = 0x01;
        c->dw[11] = urand(0, 7) | urand(0, 15) << 8 | urand(0, 15) << 16 | urand(0, 15) << 24;
        return c;
      }
      case 3: {
        size_t len = 4 * urand(1, 4096);
        auto c = env.new_cmd(0x02);
        uint32_t numd = len / 4 - 1;
        c->dw[10] = urand(1, 0x7f) | (numd & 0xffff) << 16;
        c->dw[11] = numd >> 16;
        c->c2h = true;
        PrpOpts o;
        o.offset = chance(0.5) ? 4 * urand(0, 1023) : 0;
        env.build_prp(*c, len, o);
        return c;
      }
      case 4: {
        size_t len = 4 * urand(1, 4096);
        auto c = env.new_cmd(0x11);
        c->dw[10] = len / 4 - 1;
        PrpOpts o;
        o.offset = chance(0.5) ? 4 * urand(0, 1023) : 0;
        env.build_prp(*c, len, o);
        c->wdata.resize(len);
        for (auto& b : c->wdata) b = urand(0, 255);
        for (size_t i = 0; i < len; i++) env.host.mem.set(c->host_addr(i), c->wdata[i]);
        return c;
      }
      case 5:
        return env.new_cmd(0x7f);
      default:
        return nullptr;
    }
  }

  // Abort of a random command whose own outcome would be success
  CmdP make_abort() {
    std::vector<CmdP> cands;
    for (unsigned q = 1; q <= pairs; q++)
      for (auto& [cid, c] : env.sq[q].out)
        if (c->exp_status == ST_OK && !c->any_status && !c->done) cands.push_back(c);
    if (cands.empty()) return nullptr;
    CmdP t = cands[urand(0, cands.size() - 1)];
    auto a = env.new_cmd(0x08);
    a->dw[10] = t->sqid | (uint32_t)t->cid << 16;
    // Either outcome is right, as long as the two CQEs agree
    t->exp_status = ST_ABORT_REQ;
    t->any_status = true;
    aborts.push_back({a, t});
    return a;
  }

  void check_aborts() {
    for (auto it = aborts.begin(); it != aborts.end();) {
      Cmd& a = *it->abort;
      Cmd& t = *it->target;
      if (a.dropped || t.dropped) {
        it = aborts.erase(it);
        continue;
      }
      if (!a.done || !t.done) {
        ++it;
        continue;
      }
      TB_CHECK(a.status == ST_OK && a.dw0 <= 1, "Abort of SQ %u CID %u: status %03x DW0 %u", t.sqid, t.cid, a.status,
               a.dw0);
      if (a.dw0 == 0) {
        aborts_hit++;
        TB_CHECK(t.status == ST_ABORT_REQ, "SQ %u CID %u aborted by the slot, but completed with status %03x", t.sqid,
                 t.cid, t.status);
      } else {
        aborts_missed++;
        TB_CHECK(t.status == ST_OK, "SQ %u CID %u not aborted by the slot, but completed with status %03x", t.sqid,
                 t.cid, t.status);
      }
      it = aborts.erase(it);
    }
  }

  Task<> admin_mix(unsigned g) {
    while (alive(g)) {
      co_await cycles((uint64_t)(urand(1000, 8000) / opts.admin_rate));
      check_aborts();
      if (!alive(g) || admin_out() >= 3 || env.sq_full(0)) continue;
      CmdP c = chance(0.35) ? make_abort() : make_admin();
      if (!c) continue;
      admin_sent++;
      env.submit(0, c);
    }
  }

  Task<> pause_cqs(unsigned g) {
    while (alive(g)) {
      co_await cycles(urand(3000, 20000));
      if (!alive(g)) break;
      unsigned c = urand(1, cqs);
      if (!env.cq[c].exists) continue;
      pauses++;
      env.cq[c].reap = false;
      uint64_t until_cycle = env.now + urand(1000, 30000);
      co_await until([this, until_cycle, g] { return env.now >= until_cycle || !alive(g); });
      if (!alive(g)) break;
      const HostCq& h = env.cq[c];
      if (h.exists && h.posted - h.reaped == h.size - 1) cqs_filled++;
      env.cq[c].reap = true;
      cq_resumed[c] = env.now;
    }
  }

  // Deletes an SQ once the host has stopped using it and every entry has
  // been fetched, then its CQ if no other SQ uses it, and creates them again
  Task<> churn(unsigned g) {
    while (alive(g)) {
      co_await cycles(urand(8000, 40000));
      if (!alive(g) || admin_out() >= 3) continue;
      unsigned q = urand(1, pairs);
      if (!live[q] || !env.sq[q].exists) continue;
      live[q] = false;
      HostSq* s = &env.sq[q];
      co_await until([this, s, g] {
        return !alive(g) || (s->rung_tail == s->tail && s->arrived_head == s->tail && env.bar.idle());
      });
      if (!alive(g)) co_return;
      auto d = env.new_cmd(0x00);
      d->dw[10] = q;
      admin_sent++;
      co_await env.run_admin(d);
      if (d->dropped || !alive(g)) co_return;
      TB_CHECK(env.sq[q].out.empty(), "Delete I/O SQ %u completed with %zu of its commands outstanding", q,
               env.sq[q].out.size());
      unsigned c = env.sq[q].cqid;
      env.sq[q].exists = false;
      bool shared = false;
      for (unsigned k = 1; k <= pairs; k++) shared |= k != q && env.sq[k].exists && env.sq[k].cqid == c;
      if (!shared && env.cq[c].reap) {
        auto dc = env.new_cmd(0x04);
        dc->dw[10] = c;
        admin_sent++;
        co_await env.run_admin(dc);
        if (dc->dropped || !alive(g)) co_return;
        env.cq[c].exists = false;
        if (!co_await make_cq(c)) co_return;
        if (!alive(g)) co_return;
      }
      if (!co_await make_sq(q, env.cq[c].exists ? c : 1)) co_return;
      if (!alive(g)) co_return;
      churns++;
      live[q] = true;
    }
  }

  Task<> power_requests(unsigned g) {
    while (alive(g)) {
      co_await cycles(urand(2000, 15000));
      if (!alive(g) || env.qc.state != QChan::RUN) continue;
      qreq++;
      env.qc.request();
    }
  }

  void start_epoch_tasks() {
    gen++;
    sched().spawn(traffic(gen));
    if (opts.admin_rate > 0) sched().spawn(admin_mix(gen));
    if (opts.pause_cqs) sched().spawn(pause_cqs(gen));
    if (opts.churn) sched().spawn(churn(gen));
    if (opts.power) sched().spawn(power_requests(gen));
  }

  // ------------------------------------------------------------------
  // End of an epoch
  // ------------------------------------------------------------------
  void resume_all_cqs() {
    for (unsigned c = 1; c < NUM_QUEUES; c++)
      if (env.cq[c].exists && !env.cq[c].reap) {
        env.cq[c].reap = true;
        cq_resumed[c] = env.now;
      }
  }

  // The back end answers cancelled descriptors with Command Abort Requested,
  // so an Abort still open cannot be told from the cancel
  void loosen_all() {
    for (unsigned q = 0; q < NUM_QUEUES; q++)
      for (auto& [cid, c] : env.sq[q].out) c->any_status = true;
    check_aborts();
    aborts.clear();
  }

  // Every command that was fetched must complete
  Task<bool> fetched_complete(const char* what) {
    uint64_t t0 = env.now;
    auto all_done = [this] {
      for (unsigned q = 1; q < NUM_QUEUES; q++)
        if (env.sq[q].exists && env.sq[q].completed != env.sq[q].fetched) return false;
      return env.sq[0].completed + env.held_tags.size() == env.sq[0].fetched;
    };
    uint64_t limit = bound_now();
    co_await until([&all_done, this, t0, limit] { return all_done() || env.now - t0 > limit; });
    if (all_done()) co_return true;
    for (unsigned q = 0; q < NUM_QUEUES; q++)
      if (env.sq[q].exists && env.sq[q].completed != env.sq[q].fetched)
        note("SQ %u: %llu fetched, %llu completed", q, (unsigned long long)env.sq[q].fetched,
             (unsigned long long)env.sq[q].completed);
    fail("%s: fetched commands still outstanding %llu cycles later", what, (unsigned long long)limit);
    dump_outstanding();
    co_return false;
  }

  // The change takes effect by the first cycle its B response is valid,
  // which can be long before a slow host takes it
  Task<uint64_t> write_cc(uint32_t value) {
    auto op = env.bar.post(R_CC, value);
    co_await until([op = op.get()] { return op->done; });
    co_return op->b_valid ? op->b_valid : op->finished;
  }

  Task<uint32_t> csts() { co_return co_await env.bar.read(R_CSTS); }

  // Reset under way: quiet, acknowledge, clear, and the host forgets
  // quiet is the count of reset-quiet events before the reset was asked for,
  // since an idle controller goes quiet before a held B response is taken
  Task<bool> finish_reset(const char* what, bool flr, uint64_t quiet) {
    uint64_t t0 = env.now;
    co_await until([this, quiet, t0] { return env.evt_count[EV_RESET_QUIET] > quiet || env.now - t0 > 400000; });
    if (env.evt_count[EV_RESET_QUIET] == quiet) {
      fail("%s: reset never went quiet (%zu host reads, %zu back-end descriptors open)", what,
           env.host.reads_outstanding(), env.be.outstanding());
      dump_outstanding();
      co_return false;
    }
    TB_CHECK(env.host.reads_outstanding() == 0 && env.host.writes_outstanding() == 0,
             "%s: host reads %zu and writes %zu outstanding at reset quiet", what, env.host.reads_outstanding(),
             env.host.writes_outstanding());
    TB_CHECK(env.be.idle(), "%s: %zu back-end descriptors open at reset quiet", what, env.be.outstanding());
    TB_CHECK(env.buf.idle(), "%s: buffer transactions open at reset quiet", what);
    uint32_t ctl = co_await env.apb.read(F_CTL_STATUS);
    TB_CHECK((ctl & 15) == 9 && (ctl & 16), "%s: CTL_STATUS %03x at reset quiet", what, ctl);
    co_await env.apb.write(F_CTL_ACK, 1);
    if (flr) {
      co_await until([this] { return env.top->flr_done_o; });
      env.forget_controller_state(true);
      env.top->flr_req_i = 0;
      co_await until([this] { return !env.top->flr_done_o; });
    } else {
      for (;;) {
        uint32_t v = co_await csts();
        if (!(v & 1)) break;
        co_await cycles(10);
      }
      env.forget_controller_state(false);
    }
    uint32_t v = co_await csts();
    TB_CHECK(v == 0, "%s: CSTS %08x after the reset", what, v);
    ctl = co_await env.apb.read(F_CTL_STATUS);
    TB_CHECK((ctl & 15) == 0, "%s: CTL_STATUS state %u after the reset", what, ctl & 15);
    co_return !log().failed;
  }

  void stop_epoch() {
    running = false;
    resetting = true;
    check_idle = false;
    resume_all_cqs();
  }

  void forget_epoch() {
    env.held_tags.clear();
    aborts.clear();
    allowance.clear();
    bad_pages.clear();
    env.ref.bad_pages.clear();
    io_out = 0;
  }

  Task<bool> end_epoch(EndKind kind) {
    const char* what = END_NAMES[kind];
    events[kind]++;
    stop_epoch();
    check_aborts();
    size_t out = env.outstanding_count(), bytes = 0;
    for (unsigned q = 0; q < NUM_QUEUES; q++)
      for (auto& [cid, c] : env.sq[q].out) bytes += c->len;
    note("epoch %u ends by %s with %zu commands (%zu bytes) outstanding, %zu host reads and %zu descriptors open",
         epoch, what, out, bytes, env.host.reads_outstanding(), env.be.outstanding());
    dropped += out;

    if (kind == END_PIN) {
      env.fw_stop();
      env.hard_reset(urand(2, 10));
      forget_epoch();
      co_return true;
    }

    if (kind == END_SHUT_NORMAL || kind == END_SHUT_ABRUPT) {
      bool abrupt = kind == END_SHUT_ABRUPT;
      if (abrupt) {
        // Firmware cannot see that a transfer of its admin command failed
        // before it asks for the completion, so their data is not checked
        loosen_all();
        for (auto& [cid, c] : env.sq[0].out) c->expect.clear();
        env.xfer_errors_ok = true;
      }
      uint64_t sqe_reads = 0, begin = UINT64_MAX;
      env.on_sqe_read = [&sqe_reads, &begin](unsigned, unsigned, uint64_t t) {
        if (t > begin) sqe_reads++;
      };
      uint64_t cqes = env.cqe_count;
      uint32_t cur = co_await env.bar.read(R_CC);
      begin = co_await write_cc((cur & ~(3u << 14)) | (abrupt ? 2u : 1u) << 14);
      if (abrupt) env.host.stop_reads_from(begin);
      // A normal shutdown moves the data of every fetched command first
      uint64_t t0 = env.now, limit = bound_now();
      for (;;) {
        uint32_t v = co_await csts();
        if (((v >> 2) & 3) == 2) break;
        if (env.now - t0 > limit) {
          fail("%s: CSTS.SHST not complete after %llu cycles", what, (unsigned long long)limit);
          dump_outstanding();
          co_return false;
        }
        co_await cycles(50);
      }
      note("%s complete after %llu cycles, %llu CQEs on the way", what, (unsigned long long)(env.now - begin),
           (unsigned long long)(env.cqe_count - cqes));
      env.on_sqe_read = nullptr;
      TB_CHECK(sqe_reads <= 3, "%s: %llu SQE reads after fetch stopped", what, (unsigned long long)sqe_reads);
      if (!co_await fetched_complete(what)) co_return false;
      co_await cycles(300);
      for (unsigned v = 0; v < NUM_QUEUES; v++)
        TB_CHECK(env.msix_pending_cqe[v] == 0, "%s: vector %u has a CQE with no MSI-X after it", what, v);
      check_aborts();
      // The controller reset that follows drops the entries never fetched
      cur = co_await env.bar.read(R_CC);
      env.fw_stop();
      uint64_t quiet = env.evt_count[EV_RESET_QUIET];
      uint64_t reset_begin = co_await write_cc(cur & ~1u);
      stop_from = reset_begin;
      stop_what = what;
      if (!abrupt) env.host.stop_reads_from(reset_begin);
      bool ok = co_await finish_reset(what, false, quiet);
      forget_epoch();
      co_return ok;
    }

    // Controller reset or FLR in the middle of traffic. Every CQE that gets
    // out before the reset begins carries the status it would have had.
    env.fw_stop();
    uint64_t begin, quiet = env.evt_count[EV_RESET_QUIET];
    if (kind == END_FLR) {
      env.top->flr_req_i = 1;
      begin = env.now + 1;
    } else {
      uint32_t cur = co_await env.bar.read(R_CC);
      begin = co_await write_cc(cur & ~1u);
    }
    // A firmware transfer cut short by the reset may end with an error
    env.host.stop_reads_from(begin);
    env.xfer_errors_ok = true;
    stop_from = begin;
    stop_what = what;
    // A firmware transfer cut short by the stop reports an error
    env.xfer_errors_ok = true;
    bool ok = co_await finish_reset(what, kind == END_FLR, quiet);
    forget_epoch();
    co_return ok;
  }

  // Epochs of random length ended by the given resets, then one that drains
  Task<> epochs(std::vector<EndKind> kinds, uint64_t shortest, uint64_t longest, uint64_t last, const char* name) {
    for (EndKind kind : kinds) {
      if (!co_await bring_up()) co_return;
      start_epoch_tasks();
      uint64_t end = env.now + urand(shortest, longest);
      co_await until([this, end] { return env.now >= end; });
      if (!co_await end_epoch(kind)) co_return;
    }
    if (!co_await bring_up()) co_return;
    start_epoch_tasks();
    co_await cycles(last);
    co_await final_drain();
    report(name);
  }

  // Traffic stops, everything outstanding completes, and the peers are answered
  Task<> final_drain() {
    stop_epoch();

    // Asynchronous Event Requests are released once firmware holds them all
    auto aer_out = [this] { return env.sq[0].out.size() - admin_out(); };
    uint64_t t0 = env.now, limit = bound_now();
    co_await until([this, &aer_out, t0, limit] {
      return (busy_count() == 0 && env.held_tags.size() == aer_out()) || env.now - t0 > limit;
    });
    while (!env.held_tags.empty()) co_await env.fw_release_aer();
    co_await env.drain(bound_now());
    check_aborts();
    TB_CHECK(aborts.empty(), "%zu Abort pairs never resolved", aborts.size());
  }

  void report(const char* name) {
    std::printf(
        "FIGURE %s epochs=%u submitted=%llu ok=%llu failed=%llu dropped_at_reset=%llu admin=%llu aborts_hit=%llu "
        "aborts_missed=%llu churns=%llu cq_pauses=%llu cqs_filled=%llu\n",
        name, epoch, (unsigned long long)submitted, (unsigned long long)completed_ok,
        (unsigned long long)completed_err, (unsigned long long)dropped, (unsigned long long)admin_sent,
        (unsigned long long)aborts_hit, (unsigned long long)aborts_missed, (unsigned long long)churns,
        (unsigned long long)pauses, (unsigned long long)cqs_filled);
    std::printf("FIGURE %s ends cc=%llu flr=%llu shut_normal=%llu shut_abrupt=%llu rst_ni=%llu\n", name,
                (unsigned long long)events[END_CC], (unsigned long long)events[END_FLR],
                (unsigned long long)events[END_SHUT_NORMAL], (unsigned long long)events[END_SHUT_ABRUPT],
                (unsigned long long)events[END_PIN]);
    std::printf("FIGURE %s qchan requests=%llu accepts=%llu denies=%llu wakes=%llu idle_entries=%llu\n", name,
                (unsigned long long)qreq, (unsigned long long)env.qc.accepts, (unsigned long long)env.qc.denies,
                (unsigned long long)env.qc.wakes, (unsigned long long)idle_entries);
    if (opts.sgl_share > 0)
      std::printf("FIGURE %s sgl commands=%llu with_fault=%llu\n", name, (unsigned long long)sgl_sent,
                  (unsigned long long)sgl_faults_drawn);
  }
};

// Media errors on blocks among the first 64 of random regions
inline void plant_media_errors(Env& env, unsigned count) {
  for (unsigned i = 0; i < count; i++) {
    unsigned n = urand(0, 1);
    env.be.media_err.insert({n, 4096ull * urand(0, env.ns[n].size / 4096 - 1) + urand(0, 63)});
  }
}

}  // namespace tb
