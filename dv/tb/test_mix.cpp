// Soak traffic mixed with coalescing, MSI-X masks, buffer errors and stalled peers
#include "soak.h"

namespace tb {

namespace {

// A CQE and the message that covers it can meet in tn_hif in either order,
// so bus cycles are only known to this window
constexpr uint64_t BUS_WINDOW = 1000;
// Latest coalesced message past TIME * COAL_TICK with nothing in its way
constexpr uint64_t MESSAGE_LATE = 139;
// Longest wait of a message for the host write port under back-pressure
constexpr uint64_t PORT_SLACK = 20000;
// A buffer error whose candidates never all complete is reported after this
constexpr uint64_t BUF_ERROR_BOUND = 400000;

struct CoalDraw {
  unsigned thr = 0, time = 0, tick = 48000;
  uint32_t disabled[5] = {~0u, ~0u, ~0u, ~0u, ~0u};
};

class Mix {
 public:
  Env& env;
  Soak& soak;
  CoalDraw coal;
  bool running = false;
  unsigned tasks = 0;

  // Per-vector view of CQEs and messages on the bus
  struct Vector {
    std::deque<uint64_t> cqes;    // CQE cycles since a window before the last message
    std::vector<uint64_t> since;  // CQE cycles after the last message
    uint64_t last_msg = 0, deliverable_from = 0, blocked_at = 0, spare_until = 0;
    bool deliverable = true;
  };
  std::vector<Vector> vec = std::vector<Vector>(NUM_QUEUES);
  // No timing check across a change of the coalescing settings, and no
  // count of messages while a timer of the old setting can still end
  uint64_t settle_until = 0, loose_until = 0;

  // Buffer errors: one open at a time
  bool arm_write = false, arm_read = false;
  std::map<const Cmd*, CmdP> candidates;
  CmdP read_victim;
  unsigned candidate_hits = 0;

  // Figures
  unsigned long long messages = 0, spares = 0, lower_checked = 0, masks = 0, pin_drops = 0, rewrites = 0;
  unsigned long long coal_changes = 0, buf_write_errs = 0, buf_read_errs = 0, doorbells_sent = 0, strays = 0;
  unsigned long long desc_holds = 0, read_holds = 0, buf_holds = 0, short_pauses = 0;

  Mix(Env& e, Soak& s) : env(e), soak(s) {
    env.coalescing = true;
    env.coal_start();
    env.strict_msix = false;
    env.mask_grace = 3000;
    auto soak_cycle = env.each_cycle;
    env.each_cycle = [this, soak_cycle] {
      soak_cycle();
      every_cycle();
    };
    env.on_cqe_seen = [this](unsigned q, const Cmd& c, uint64_t aw) { on_cqe(q, c, aw); };
    env.on_msix = [this](unsigned v, uint64_t aw) { on_msix(v, aw); };
    env.msix_covers_all = [this](unsigned v) {
      return coalesces(v) || vec[v].blocked_at + env.mask_grace >= env.now || settle_until == UINT64_MAX ||
             env.now <= loose_until;
    };
    env.msix_spare = [this](unsigned v) {
      // Around a release the held message and the CQEs' own ones can pass
      // each other, so extra messages are let through there
      bool ok = env.now <= vec[v].spare_until || vec[v].blocked_at + env.mask_grace >= env.now ||
                settle_until == UINT64_MAX || env.now <= loose_until;
      vec[v].spare_until = 0;
      spares += ok;
      return ok;
    };
    env.buf.inject_err = [this](uint64_t a, bool write) { return inject(a, write); };
  }
  // The harness runs on for a few cycles after the test body has ended
  ~Mix() {
    env.each_cycle = nullptr;
    env.on_cqe_seen = nullptr;
    env.on_msix = nullptr;
    env.msix_spare = nullptr;
    env.msix_covers_all = nullptr;
    env.buf.inject_err = nullptr;
  }

  // ------------------------------------------------------------------
  // Coalescing rule
  // ------------------------------------------------------------------
  bool coalesces(unsigned v) const { return v != 0 && coal.time != 0 && !((coal.disabled[v / 32] >> (v % 32)) & 1); }

  void draw_coalescing() {
    coal = CoalDraw{};
    if (chance(0.25)) return;
    coal.thr = chance(0.2) ? 0 : (unsigned)urand(1, chance(0.1) ? 255 : 7);
    coal.time = chance(0.15) ? 0 : (unsigned)urand(1, 6);
    coal.tick = Soak::pick({200, 1000, 4000});
    for (auto& d : coal.disabled) d = 0;
    for (unsigned v = 1; v < NUM_QUEUES; v++)
      if (chance(0.25)) coal.disabled[v / 32] |= 1u << (v % 32);
  }

  Task<> apply_coalescing() {
    for (unsigned k = 0; k < 5; k++) co_await env.apb.write(F_VEC_CD + 4 * k, coal.disabled[k]);
    co_await env.apb.write(F_COAL_TICK, coal.tick);
    co_await env.apb.write(F_COAL, coal.thr | coal.time << 8);
    settle_until = env.now + BUS_WINDOW;
    note("coalescing THR %u TIME %u tick %u, VEC_CD %08x", coal.thr, coal.time, coal.tick, coal.disabled[0]);
  }

  bool pins_on() const { return env.top->msix_en_i && !env.top->msix_fmask_i; }

  void every_cycle() {
    uint64_t now = env.now;
    for (unsigned v = 0; v < NUM_QUEUES; v++) {
      Vector& x = vec[v];
      bool d = !env.msix_masked[v] && pins_on();
      if (!d) x.blocked_at = now;
      if (d && !x.deliverable) x.deliverable_from = now;
      x.deliverable = d;
    }
    if ((now & 63) || soak.resetting || settle_until == UINT64_MAX) return;

    // Every CQE gets a message within its timer or at once past THR
    for (unsigned v = 0; v < NUM_QUEUES; v++) {
      Vector& x = vec[v];
      if (x.since.empty() || !x.deliverable) continue;
      uint64_t due = x.since.front() + (coalesces(v) ? (uint64_t)coal.time * coal.tick + MESSAGE_LATE : 0);
      if (coalesces(v) && x.since.size() > coal.thr) due = std::min(due, x.since[coal.thr]);
      due = std::max({due, x.deliverable_from, settle_until}) + PORT_SLACK;
      if (now > due) {
        fail("vector %u: %zu CQEs from @%llu without a message (THR %u TIME %u tick %u, coalescing %d)", v,
             x.since.size(), (unsigned long long)x.since.front(), coal.thr, coal.time, coal.tick, coalesces(v));
        x.since.clear();
      }
    }
  }

  void on_cqe(unsigned q, const Cmd& c, uint64_t aw) {
    if (env.cq[q].ien) {
      Vector& x = vec[env.cq[q].vector];
      x.cqes.push_back(aw);
      x.since.push_back(aw);
      // The held message covers this CQE, and its own timer may still fire
      if (x.blocked_at + BUS_WINDOW >= aw && coalesces(env.cq[q].vector))
        x.spare_until = aw + (uint64_t)coal.time * coal.tick + MESSAGE_LATE + PORT_SLACK;
    }
    check_candidate(c);
  }

  // A message whose timer cannot have run out must have passed THR
  void on_msix(unsigned v, uint64_t aw) {
    messages++;
    Vector& x = vec[v];
    while (!x.cqes.empty() && x.cqes.front() + BUS_WINDOW < x.last_msg) x.cqes.pop_front();
    if (coalesces(v) && !x.cqes.empty() && !soak.resetting) {
      uint64_t first = x.cqes.front();
      // CQEs that came while the vector was held count towards the open
      // timer though a released message covered them on the bus
      uint64_t span = (uint64_t)coal.time * coal.tick + MESSAGE_LATE + BUS_WINDOW;
      bool clean = settle_until != UINT64_MAX && first > settle_until + span && x.blocked_at + span < first;
      if (clean && x.cqes.size() <= coal.thr) {
        lower_checked++;
        uint64_t earliest = first + (uint64_t)(coal.time - 1) * coal.tick + 1;
        TB_CHECK(aw + BUS_WINDOW >= earliest,
                 "vector %u: message @%llu covers %zu CQEs from @%llu, THR %u, before its timer can end at @%llu", v,
                 (unsigned long long)aw, x.cqes.size(), (unsigned long long)first, coal.thr,
                 (unsigned long long)earliest);
      }
    }
    // A CQE just ahead of the message on the bus may have opened the next
    // timer inside tn_irq, which then sends a message of its own
    if (coalesces(v) && !x.cqes.empty() && x.cqes.back() + BUS_WINDOW >= aw)
      x.spare_until = aw + (uint64_t)coal.time * coal.tick + MESSAGE_LATE + PORT_SLACK;
    x.last_msg = aw;
    x.since.clear();
  }

  void forget() {
    for (auto& x : vec) {
      x.cqes.clear();
      x.since.clear();
    }
    candidates.clear();
    read_victim = nullptr;
    arm_write = arm_read = false;
  }

  // ------------------------------------------------------------------
  // Buffer errors
  // ------------------------------------------------------------------
  static bool writes_to_buffer(const Cmd& c) { return c.opcode() == 0x01 || c.opcode() == 0x09; }

  bool inject(uint64_t a, bool write) {
    if (a < SLOT_BASE || a >= SLOT_BASE + 4096ull * env.be.slot_count || soak.resetting) return false;
    if (write && arm_write) {
      // The burst belongs to one of the writes in flight, and only it may fail
      for (auto& p : soak.aborts)
        if (!p.target->done && writes_to_buffer(*p.target)) return false;
      std::vector<CmdP> found;
      for (unsigned q = 1; q < NUM_QUEUES; q++)
        for (auto& [cid, c] : env.sq[q].out)
          if (writes_to_buffer(*c) && !c->done) {
            if (c->exp_status != ST_OK || c->any_status) return false;
            found.push_back(c);
          }
      if (found.empty()) return false;
      for (auto& c : found) {
        c->any_status = true;
        candidates[c.get()] = c;
      }
      arm_write = false;
      candidate_hits = 0;
      buf_write_errs++;
      return true;
    }
    if (!write && arm_read) {
      auto it = env.read_slot_owner.find((a - SLOT_BASE) >> 12);
      if (it == env.read_slot_owner.end()) return false;
      CmdP c = it->second;
      if (c->done || c->dropped || c->any_status || c->exp_status != ST_OK || c->opcode() != 0x02) return false;
      c->exp_status = ST_INTERNAL;
      read_victim = c;
      arm_read = false;
      buf_read_errs++;
      return true;
    }
    return false;
  }

  void check_candidate(const Cmd& c) {
    auto it = candidates.find(&c);
    if (it == candidates.end()) return;
    Cmd& w = *it->second;
    if (w.status == ST_INTERNAL) {
      candidate_hits++;
      // A failed write leaves its blocks undefined
      w.exp_status = ST_INTERNAL;
    } else {
      TB_CHECK(w.status == ST_OK, "SQ %u CID %u opcode %02x: status %03x while a buffer write error was open", w.sqid,
               w.cid, w.opcode(), w.status);
    }
    candidates.erase(it);
    if (candidates.empty())
      TB_CHECK(candidate_hits == 1, "buffer write error failed %u commands, expected one", candidate_hits);
  }

  Task<> buffer_errors(unsigned g) {
    tasks++;
    while (alive(g)) {
      co_await cycles(urand(3000, 20000));
      if (!alive(g)) break;
      if (chance(0.5))
        arm_write = true;
      else
        arm_read = true;
      co_await until([this, g] {
        return !alive(g) || (!arm_write && !arm_read && candidates.empty() &&
                             (!read_victim || read_victim->done || read_victim->dropped));
      });
      if (!alive(g)) break;
      read_victim = nullptr;
    }
    arm_write = arm_read = false;
    tasks--;
  }

  // ------------------------------------------------------------------
  // MSI-X masks, side-band pins and Message Data
  // ------------------------------------------------------------------
  bool alive(unsigned g) const { return running && soak.alive(g); }

  Task<> masking(unsigned g) {
    tasks++;
    while (alive(g)) {
      co_await cycles(urand(300, 6000));
      if (!alive(g)) break;
      double p = std::uniform_real_distribution<double>(0, 1)(rng());
      if (p < 0.6) {
        unsigned v = urand(0, soak.cqs);
        masks++;
        co_await env.bar.write(0x200c + 16 * v, 1);
        uint64_t hold = urand(20, 4000);
        if (chance(0.3)) {
          // Rewrite Message Data once any message read out before the mask is out
          co_await cycles(env.mask_grace);
          uint32_t data = 0x1000 + v + 0x10000 * (uint32_t)urand(1, 0xfff);
          co_await env.bar.write(0x2008 + 16 * v, data);
          env.msix_data[v] = data;
          rewrites++;
        }
        co_await cycles(hold);
        co_await env.bar.write(0x200c + 16 * v, 0);
      } else {
        pin_drops++;
        env.msix_pins_at = env.now;
        if (p < 0.8)
          env.top->msix_fmask_i = 1;
        else
          env.top->msix_en_i = 0;
        co_await cycles(urand(20, 3000));
        env.top->msix_fmask_i = 0;
        env.top->msix_en_i = 1;
      }
    }
    tasks--;
  }

  // Set Features (Interrupt Coalescing) through the admin queue
  Task<> coalescing_changes(unsigned g) {
    tasks++;
    while (alive(g)) {
      co_await cycles(urand(20000, 60000));
      if (!alive(g) || soak.admin_out() >= 3 || env.sq_full(0)) continue;
      CoalDraw next = coal;
      next.thr = urand(0, 7);
      next.time = urand(0, 6);
      auto c = env.new_cmd(0x09);
      c->dw[10] = 0x08;
      c->dw[11] = next.thr | next.time << 8;
      settle_until = UINT64_MAX;
      coal_changes++;
      env.submit(0, c);
      co_await env.wait_done(c);
      // A timer opened under the old setting may end under either one
      loose_until = env.now + (uint64_t)coal.time * coal.tick + MESSAGE_LATE + BUS_WINDOW + PORT_SLACK;
      coal = next;
      settle_until = env.now + BUS_WINDOW;
      note("Set Features from @%llu: coalescing THR %u TIME %u", (unsigned long long)c->submitted, coal.thr, coal.time);
    }
    if (settle_until == UINT64_MAX) settle_until = env.now + BUS_WINDOW;
    tasks--;
  }

  // ------------------------------------------------------------------
  // Peer stalls, bad doorbells and stray responses
  // ------------------------------------------------------------------
  Task<> stalls(unsigned g) {
    tasks++;
    while (alive(g)) {
      co_await cycles(urand(2000, 15000));
      if (!alive(g)) break;
      uint64_t span = urand(50, 3000);
      switch (urand(0, 3)) {
        case 0:
          desc_holds++;
          env.be.hold_desc = true;
          co_await cycles(span);
          env.be.hold_desc = false;
          break;
        case 1: {
          // Hold the SQE reads of one SQ, or every PRP list and SGL segment read
          read_holds++;
          unsigned q = urand(0, soak.pairs);
          bool lists = chance(0.4);
          env.host.hold_read = [this, q, lists](uint64_t a) {
            if (lists)
              return (a >= LIST_REGION && a < LIST_REGION + REGION_SIZE) ||
                     (a >= SGL_REGION && a < SGL_REGION + REGION_SIZE);
            return env.sq[q].size && a >= env.sq[q].base && a < env.sq[q].base + 64ull * env.sq[q].size;
          };
          co_await cycles(span);
          env.host.hold_read = nullptr;
          break;
        }
        case 2:
          buf_holds++;
          env.buf.hold_write = true;
          co_await cycles(span);
          env.buf.hold_write = false;
          break;
        default: {
          // Short reaping pauses on one CQ, so CQ head doorbells come late
          unsigned c = urand(1, soak.cqs);
          for (unsigned i = 0; i < 8 && alive(g); i++) {
            if (!env.cq[c].exists || !env.cq[c].reap) break;
            short_pauses++;
            env.cq[c].reap = false;
            co_await cycles(urand(20, 800));
            env.cq[c].reap = true;
            soak.cq_resumed[c] = env.now;
            co_await cycles(urand(20, 400));
          }
        }
      }
    }
    env.be.hold_desc = false;
    env.buf.hold_write = false;
    env.host.hold_read = nullptr;
    tasks--;
  }

  // A doorbell that names no queue, or a value past every queue size, is
  // dropped and reported with its own DBERR_INFO
  Task<> bad_doorbells(unsigned g) {
    tasks++;
    while (alive(g)) {
      co_await cycles(urand(3000, 15000));
      if (!alive(g)) break;
      bool cq = chance(0.5);
      unsigned q, value, reason;
      if (chance(0.5)) {
        q = chance(0.3) ? (unsigned)urand(129, 255) : (unsigned)urand(17, 128);
        value = urand(0, 1);
        reason = 0;
      } else {
        q = cq ? urand(1, soak.cqs) : urand(1, soak.pairs);
        value = urand(1024, 0xffff);
        reason = 1;
      }
      size_t seen = env.dberr_info.size();
      doorbells_sent++;
      co_await env.bar.write(0x1000 + 8 * q + (cq ? 4 : 0), value | (uint32_t)urand(0, 0xffff) << 16);
      uint64_t t0 = env.now;
      co_await until([this, seen, t0] { return env.dberr_info.size() > seen || env.now - t0 > 5000; });
      if (!alive(g)) break;
      if (env.dberr_info.size() == seen) {
        fail("doorbell of %s %u = %u raised no invalid-doorbell event", cq ? "CQ" : "SQ", q, value);
        break;
      }
      uint32_t info = env.dberr_info[seen];
      // A queue in the middle of a delete and re-create may not exist
      bool churning = false;
      for (unsigned k = 1; k <= soak.pairs; k++) churning |= !soak.live[k];
      unsigned got_reason = (info >> 25) & 3;
      TB_CHECK((info & 0xffff) == value && ((info >> 16) & 0xff) == q && ((info >> 24) & 1) == cq &&
                   (got_reason == reason || (churning && got_reason == 0)),
               "doorbell of %s %u = %u: DBERR_INFO %08x, expected reason %u", cq ? "CQ" : "SQ", q, value, info, reason);
    }
    tasks--;
  }

  Task<> stray_responses(unsigned g) {
    tasks++;
    while (alive(g)) {
      co_await cycles(urand(5000, 30000));
      if (!alive(g)) break;
      bool r = chance(0.5);
      uint64_t events = env.evt_count[EV_STRAY];
      if (r)
        env.host.stray_r++;
      else
        env.host.stray_b++;
      co_await until([this, g, r] { return !alive(g) || (r ? env.host.stray_r : env.host.stray_b) == 0; });
      if (!alive(g)) break;
      strays++;
      uint64_t t0 = env.now;
      co_await until([this, events, t0] { return env.evt_count[EV_STRAY] > events || env.now - t0 > 5000; });
      TB_CHECK(env.evt_count[EV_STRAY] > events, "stray %s response raised no event", r ? "R" : "B");
    }
    tasks--;
  }

  void start(unsigned g) {
    running = true;
    // Without masks the lower bound of coalesced messages is checked more often
    if (chance(0.7)) sched().spawn(masking(g));
    sched().spawn(buffer_errors(g));
    sched().spawn(stalls(g));
    sched().spawn(bad_doorbells(g));
    if (chance(0.5)) sched().spawn(stray_responses(g));
    if (coal.time && chance(0.5)) sched().spawn(coalescing_changes(g));
  }

  // Ends the extra stimulus and leaves every vector deliverable
  Task<> calm() {
    running = false;
    co_await until([this] { return tasks == 0; });
    // Writes of an open buffer error finish before a reset can cancel them
    uint64_t t0 = env.now;
    co_await until([this, t0] { return candidates.empty() || env.now - t0 > BUF_ERROR_BOUND; });
    for (unsigned v = 0; v <= soak.cqs; v++)
      if (env.msix_masked[v]) co_await env.bar.write(0x200c + 16 * v, 0);
    env.top->msix_fmask_i = 0;
    env.top->msix_en_i = 1;
  }

  // Every CQE has been covered by a message once the timers had time to end
  Task<> final_messages() {
    co_await cycles((uint64_t)coal.time * coal.tick + MESSAGE_LATE + PORT_SLACK);
    for (unsigned v = 0; v < NUM_QUEUES; v++) {
      TB_CHECK(env.msix_pending_cqe[v] == 0, "vector %u has %llu CQEs with no message after them", v,
               (unsigned long long)env.msix_pending_cqe[v]);
      TB_CHECK(vec[v].since.empty(), "vector %u has CQEs from @%llu with no message after them", v,
               (unsigned long long)(vec[v].since.empty() ? 0 : vec[v].since.front()));
    }
    TB_CHECK(candidates.empty(), "%zu commands of a buffer write error never completed", candidates.size());
  }

  void report() {
    std::printf(
        "FIGURE mix_random messages=%llu spares=%llu lower_checked=%llu masks=%llu pin_drops=%llu rewrites=%llu "
        "coal_changes=%llu buf_write_errs=%llu buf_read_errs=%llu doorbells=%llu strays=%llu desc_holds=%llu "
        "read_holds=%llu buf_holds=%llu short_pauses=%llu\n",
        messages, spares, lower_checked, masks, pin_drops, rewrites, coal_changes, buf_write_errs, buf_read_errs,
        doorbells_sent, strays, desc_holds, read_holds, buf_holds, short_pauses);
  }
};

}  // namespace

// Epochs of soak traffic with coalescing, MSI-X masks and pins toggled,
// buffer errors, held peers, bad doorbells and stray responses, ended by a
// controller reset or FLR, then a last epoch that must drain exactly
TB_TEST(mix_random) {
  SoakOpts o;
  o.max_pairs = urand(2, 16);
  o.host_errors = chance(0.5) ? 0.01 : 0.0;
  o.power = chance(0.3);
  o.churn = chance(0.6);
  o.large_share = Soak::pick({0, 1, 2, 5}) / 10.0;
  o.write_share = 0.2 + 0.05 * urand(0, 8);
  o.small_queues = chance(0.3);
  o.sgl_share = 0.1 * urand(1, 5);
  Soak s(env, o);
  if (chance(0.5)) plant_media_errors(env, 32);
  Mix m(env, s);
  unsigned epochs = urand(1, 3);
  for (unsigned e = 0; e < epochs; e++) {
    if (!co_await s.bring_up()) co_return;
    m.forget();
    m.draw_coalescing();
    co_await m.apply_coalescing();
    s.start_epoch_tasks();
    m.start(s.gen);
    uint64_t end = env.now + urand(20000, 60000) * env.length_scale;
    co_await until([&env, end] { return env.now >= end; });
    co_await m.calm();
    if (e + 1 == epochs) break;
    // Whether a shutdown sends the messages of open coalescing timers is not
    // specified, so shutdowns end only epochs without coalescing
    bool coalescing = false;
    for (unsigned v = 1; v < NUM_QUEUES; v++) coalescing |= m.coalesces(v);
    EndKind kind = coalescing ? (EndKind)Soak::pick({END_CC, END_CC, END_FLR, END_PIN})
                              : (EndKind)Soak::pick({END_CC, END_FLR, END_PIN, END_SHUT_NORMAL, END_SHUT_ABRUPT});
    if (!co_await s.end_epoch(kind)) co_return;
    m.forget();
  }
  co_await s.final_drain();
  co_await m.final_messages();
  s.report("mix_random");
  m.report();
}

// A run that sent a coalesced message after an FLR had gone quiet, kept at
// its length as seed N of mix_random with --scale 3
TB_TEST_SCALED(mix_random_x3, mix_random, 3);

}  // namespace tb
