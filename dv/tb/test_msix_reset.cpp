// MSI-X masks and the side band swept against resets and shutdowns
#include "tests.h"

namespace tb {

namespace {

// Vector v serves queue pair v. Vector 3 stays masked with a message held
// in its pending bit, so every controller reset must keep that bit.
constexpr unsigned TARGET = 1, OTHER = 2, HELD = 3, PAIRS = 3;
constexpr int WINDOW = 12, STRIDE = 3;
constexpr unsigned LEAD = 12;  // cycles from the back-end answers to the first event

enum MaskEvent { VECTOR_SET, VECTOR_CLEAR, FUNCTION_SET, FUNCTION_CLEAR, ENABLE_CLEAR, EVENT_COUNT };
const char* const EVENT_NAMES[] = {"vector mask set", "vector mask cleared", "function mask set",
                                   "function mask cleared", "MSI-X Enable cleared"};

enum ResetKind { RESET_CC, RESET_FLR, RESET_PIN, SHUTDOWN_NORMAL, SHUTDOWN_ABRUPT };
const char* const RESET_NAMES[] = {"CC.EN clear", "FLR", "rst_ni", "normal shutdown", "abrupt shutdown"};
const char* const SWEEP_NAMES[] = {"cc", "flr", "pin", "shutdown", "shutdown"};

uint32_t vector_word(unsigned v, unsigned w) { return 0x2000 + 16 * v + 4 * w; }

struct Message {
  unsigned vector;
  uint64_t aw;
  uint32_t data;
};

struct Sweep {
  Env& env;
  ResetKind kind = RESET_CC;
  std::shared_ptr<std::vector<Message>> sent = std::make_shared<std::vector<Message>>();
  uint32_t cc = 0;
  bool armed = false;  // the next CC write that clears EN begins a reset
  uint64_t reset_at = 0;
  uint64_t mask_at = 0;  // cycle S or U of the mask event
  unsigned round = 0;
  char what[128] = "";

  // Figures
  unsigned most_after_reset = 0, bits_unsure = 0, bits_unsure_set = 0;
  unsigned releases = 0, releases_timed = 0;
  int64_t offset_min = INT64_MAX, offset_max = INT64_MIN;

  explicit Sweep(Env& e) : env(e) {}

  unsigned count_from(uint64_t cycle, int vector = -1) const {
    unsigned n = 0;
    for (auto& m : *sent)
      if (m.aw >= cycle && (vector < 0 || m.vector == (unsigned)vector)) n++;
    return n;
  }
};

Task<> op_done(RegOpP op) {
  co_await until([op = op.get()] { return op->done; });
}

Task<> at_offset(int d, std::function<void()>& first, std::function<void()>& second) {
  if (d < 0) {
    second();
    co_await cycles(-d);
    first();
  } else {
    first();
    co_await cycles(d);
    second();
  }
}

Task<std::vector<uint32_t>> read_pba(Env& env) {
  std::vector<uint32_t> words;
  for (unsigned i = 0; i < 5; i++) words.push_back(co_await env.bar.read(0x3000 + 4 * i));
  co_return words;
}

bool pba_bit(const std::vector<uint32_t>& words, unsigned v) { return (words[v / 32] >> (v % 32)) & 1; }

// Nothing owed on a vector that can signal, and the PBA as the model gives it
Task<> check_settled(Sweep& sw, const char* when) {
  Env& env = sw.env;
  co_await cycles(300);
  std::string wrong = env.ref.msix.owing();
  TB_CHECK(wrong.empty(), "%s, %s: %s", sw.what, when, wrong.c_str());
  auto pba = co_await read_pba(env);
  for (unsigned v = 0; v < NUM_QUEUES; v++)
    TB_CHECK(pba_bit(pba, v) == env.ref.msix.pba(v), "%s, %s: PBA bit %u reads %u, the model gives %u", sw.what, when,
             v, pba_bit(pba, v), env.ref.msix.pba(v));
  if (!log().failed) env.ref.msix.settle();
}

Task<> vector_control(Env& env, unsigned v, bool mask) {
  co_await env.bar.write(vector_word(v, 3), mask ? 1 : 0);
}

// Vector 3 masked and pending, and the target and other vectors as the
// event needs them, all settled
Task<> prepare(Sweep& sw, MaskEvent event) {
  Env& env = sw.env;
  MsixRef& ref = env.ref.msix;
  if (!ref.table[HELD].masked) co_await vector_control(env, HELD, true);
  if (!ref.pba(HELD)) co_await env.wait_done(env.submit(HELD, env.make_flush(1)));
  bool target_masked = event == VECTOR_CLEAR;
  if (ref.table[TARGET].masked != target_masked) co_await vector_control(env, TARGET, target_masked);
  if (ref.table[OTHER].masked) co_await vector_control(env, OTHER, false);
  if (event == FUNCTION_CLEAR) {
    env.top->msix_fmask_i = 1;
    co_await cycles(2);
  }
  if (event == VECTOR_CLEAR || event == FUNCTION_CLEAR) co_await env.wait_done(env.submit(TARGET, env.make_flush(1)));
  if (event == FUNCTION_CLEAR) co_await env.wait_done(env.submit(OTHER, env.make_flush(1)));
  co_await check_settled(sw, "before the events");
}

// Flushes on every vector whose back-end answers wait for the events
Task<std::vector<CmdP>> load(Sweep& sw) {
  Env& env = sw.env;
  env.be.hold_rsp = true;
  uint64_t descs = env.be.descs;
  std::vector<CmdP> cmds;
  for (unsigned q : {TARGET, TARGET, OTHER, OTHER, HELD}) {
    auto c = env.make_flush(1);
    c->any_status = sw.kind == SHUTDOWN_ABRUPT;
    cmds.push_back(env.submit(q, c));
  }
  uint64_t t0 = env.now;
  co_await until([&env, descs, t0] { return env.be.descs >= descs + 5 || env.now - t0 > 5000; });
  TB_CHECK(env.be.descs >= descs + 5, "%s: flushes never reached the back end", sw.what);
  co_await cycles(20);
  co_return cmds;
}

// The sequence up to the clear of a controller reset whose CC write is
// posted. The model takes the clear as the acknowledge begins.
Task<bool> finish_controller_reset(Sweep& sw, RegOpP write, uint64_t quiet) {
  Env& env = sw.env;
  co_await op_done(write);
  uint64_t t0 = env.now;
  co_await until([&env, quiet, t0] { return env.evt_count[EV_RESET_QUIET] > quiet || env.now - t0 > 100000; });
  if (env.evt_count[EV_RESET_QUIET] == quiet) {
    fail("%s: the controller reset never went quiet", sw.what);
    co_return false;
  }
  co_await env.apb.write(F_CTL_ACK, 1);
  for (;;) {
    uint32_t csts = co_await env.bar.read(R_CSTS);
    if (!(csts & 1)) break;
    if (env.now - t0 > 100000) {
      fail("%s: CSTS.RDY did not fall after the acknowledge", sw.what);
      co_return false;
    }
    co_await cycles(10);
  }
  env.forget_controller_state(false);
  co_return true;
}

// PBA, Vector Control of every vector, and the entries a controller reset keeps
Task<> check_after_reset(Sweep& sw) {
  Env& env = sw.env;
  MsixRef& ref = env.ref.msix;
  bool kept = sw.kind != RESET_FLR && sw.kind != RESET_PIN;
  auto pba = co_await read_pba(env);
  for (unsigned v = 0; v < NUM_QUEUES; v++) {
    bool bit = pba_bit(pba, v);
    if (!kept) {
      TB_CHECK(!bit, "%s: PBA bit %u reads 1 after the reset", sw.what, v);
      continue;
    }
    if (ref.vec[v].pba_must != ref.vec[v].pba_may) {
      sw.bits_unsure++;
      sw.bits_unsure_set += bit;
    }
    std::string wrong = ref.learn(v, bit);
    TB_CHECK(wrong.empty(), "%s: %s", sw.what, wrong.c_str());
  }
  for (unsigned v = 0; v < NUM_QUEUES; v++) {
    uint32_t control = co_await env.bar.read(vector_word(v, 3));
    uint32_t want = ref.table[v].masked;
    TB_CHECK(control == want, "%s: Vector Control of vector %u reads %08x after the reset, expected %08x", sw.what, v,
             control, want);
  }
  if (!kept) co_return;
  for (unsigned v : {TARGET, OTHER, HELD}) {
    const MsixRef::Entry& e = ref.table[v];
    uint32_t want[3] = {(uint32_t)e.addr, (uint32_t)(e.addr >> 32), e.data};
    for (unsigned w = 0; w < 3; w++) {
      uint32_t got = co_await env.bar.read(vector_word(v, w));
      TB_CHECK(got == want[w], "%s: vector %u word %u reads %08x after the reset, expected %08x", sw.what, v, w, got,
               want[w]);
    }
  }
}

// Enable again and create the pairs. An FLR or rst_ni leaves the entries
// undefined, so they are written again, masked.
Task<bool> bring_back(Sweep& sw, bool entries) {
  Env& env = sw.env;
  if (entries) co_await env.fw_init();
  if (!co_await env.enable()) co_return false;
  for (unsigned q = 1; q <= PAIRS; q++) {
    if (entries) co_await env.setup_msix(q, false);
    if (!co_await env.create_pair(q, 64, q)) {
      fail("%s: creating queue pair %u failed", sw.what, q);
      co_return false;
    }
  }
  co_return true;
}

// New data on every vector that can't signal, the side band back, then
// the target and other vectors unmasked. Each pending bit sends one message
// with the new data, the first release from a side-band unmask in cycle
// U + 3 and one from a Vector Control write in U + 1.
Task<> release(Sweep& sw) {
  Env& env = sw.env;
  MsixRef& ref = env.ref.msix;
  for (unsigned v : {TARGET, OTHER, HELD})
    if (!ref.deliverable(v) && !ref.vec[v].release)
      co_await env.bar.write(vector_word(v, 2), 0x70000000u | (sw.round & 0xfff) << 12 | v);
  co_await cycles(300);

  if (!env.top->msix_en_i || env.top->msix_fmask_i) {
    std::vector<unsigned> due;
    for (unsigned v = 0; v < NUM_QUEUES; v++)
      if (ref.pba(v) && !ref.table[v].masked) due.push_back(v);
    env.top->msix_en_i = 1;
    env.top->msix_fmask_i = 0;
    uint64_t u = env.now + 1;
    co_await cycles(300);
    unsigned i = 0;
    for (auto& m : *sw.sent) {
      if (m.aw < u) continue;
      TB_CHECK(i < due.size() && m.vector == due[i], "%s: side-band release %u is for vector %u", sw.what, i,
               m.vector);
      if (i == 0) {
        TB_CHECK(m.aw == u + 3, "%s: first side-band release in cycle U + %llu, expected U + 3", sw.what,
                 (unsigned long long)(m.aw - u));
        sw.releases_timed++;
      }
      i++;
    }
    TB_CHECK(i == due.size(), "%s: %u side-band releases for %zu pending vectors", sw.what, i, due.size());
    sw.releases += i;
  }

  for (unsigned v : {TARGET, OTHER}) {
    if (!ref.table[v].masked) continue;
    bool pending = ref.pba(v);
    auto op = env.bar.post(vector_word(v, 3), 0);
    co_await op_done(op);
    uint64_t u = op->b_valid;
    co_await cycles(300);
    unsigned n = sw.count_from(op->accepted, v);
    TB_CHECK(n == (pending ? 1u : 0u), "%s: unmask of vector %u sent %u messages with its pending bit %u", sw.what, v,
             n, pending);
    for (auto& m : *sw.sent)
      if (m.vector == v && m.aw >= op->accepted) {
        TB_CHECK(m.aw == u + 1, "%s: release of vector %u in cycle U + %lld, expected U + 1", sw.what, v,
                 (long long)(m.aw - u));
        sw.releases_timed++;
      }
    sw.releases += n;
  }
  co_await check_settled(sw, "after the releases");
}

// Fresh CQEs on the vectors that can signal, one message each
Task<> fresh(Sweep& sw) {
  Env& env = sw.env;
  std::vector<CmdP> cmds;
  for (unsigned q : {TARGET, OTHER}) cmds.push_back(env.submit(q, env.make_flush(1)));
  for (auto& c : cmds) co_await env.wait_done(c);
  co_await check_settled(sw, "after fresh CQEs");
}

// One round: the event d cycles before the reset begins (after it when
// d is negative), with flush CQEs in flight on every vector
Task<> round(Sweep& sw, MaskEvent event, int d, bool hold) {
  Env& env = sw.env;
  sw.round++;
  std::snprintf(sw.what, sizeof sw.what, "round %u, %s then %s %d cycles later%s", sw.round, EVENT_NAMES[event],
                RESET_NAMES[sw.kind], d, hold ? ", AWREADY held" : "");
  co_await prepare(sw, event);
  if (log().failed) co_return;
  auto cmds = co_await load(sw);

  RegOpP mask_op, reset_op;
  uint64_t quiet = env.evt_count[EV_RESET_QUIET];
  std::function<void()> mask = [&env, &sw, &mask_op, event] {
    sw.mask_at = env.now + 1;
    if (event == VECTOR_SET || event == VECTOR_CLEAR)
      mask_op = env.bar.post(vector_word(TARGET, 3), event == VECTOR_SET);
    if (event == FUNCTION_SET) env.top->msix_fmask_i = 1;
    if (event == FUNCTION_CLEAR) env.top->msix_fmask_i = 0;
    if (event == ENABLE_CLEAR) env.top->msix_en_i = 0;
  };
  std::function<void()> reset = [&env, &sw, &reset_op] {
    switch (sw.kind) {
      case RESET_CC:
        env.fw_stop();
        sw.armed = true;
        reset_op = env.bar.post(R_CC, sw.cc & ~1u);
        break;
      case RESET_FLR:
        env.fw_stop();
        env.top->flr_req_i = 1;
        sw.reset_at = env.now + 1;
        env.ref.msix.stop(sw.reset_at);
        break;
      case RESET_PIN:
        env.fw_stop();
        sw.reset_at = env.now;
        env.hard_reset(urand(2, 8));
        break;
      default:
        reset_op = env.bar.post(R_CC, (sw.cc & ~(3u << 14)) | (sw.kind == SHUTDOWN_ABRUPT ? 2u : 1u) << 14);
    }
  };

  // The events, d cycles apart, with the CQEs and their messages under way
  env.bar.pipelined = true;
  if (hold) env.host.hold_aw = true;
  env.be.hold_rsp = false;
  co_await cycles(LEAD);
  co_await at_offset(d, mask, reset);
  if (hold) {
    co_await cycles(urand(0, 24));
    env.host.hold_aw = false;
  }
  if (mask_op) {
    co_await op_done(mask_op);
    if (!mask_op->err) sw.mask_at = mask_op->b_valid;
  }
  if (reset_op) {
    co_await op_done(reset_op);
    if (sw.kind != RESET_CC) sw.reset_at = reset_op->b_valid;
  }
  env.bar.pipelined = false;
  int64_t offset = (int64_t)sw.reset_at - (int64_t)sw.mask_at;
  sw.offset_min = std::min(sw.offset_min, offset);
  sw.offset_max = std::max(sw.offset_max, offset);

  if (sw.kind == SHUTDOWN_NORMAL || sw.kind == SHUTDOWN_ABRUPT) {
    // Every CQE still owes its message, and every mask its pending bit
    for (auto& c : cmds)
      if (!c->done) co_await env.wait_done(c);
    uint64_t t0 = env.now;
    for (;;) {
      uint32_t csts = co_await env.bar.read(R_CSTS);
      if (((csts >> 2) & 3) == 2) break;
      if (env.now - t0 > 100000) {
        fail("%s: CSTS.SHST never read 10b", sw.what);
        co_return;
      }
      co_await cycles(20);
    }
    co_await check_settled(sw, "after the shutdown");
    co_await release(sw);
    if (log().failed) co_return;

    // The controller reset that ends the shutdown keeps the PBA
    uint32_t cc = co_await env.bar.read(R_CC);
    quiet = env.evt_count[EV_RESET_QUIET];
    env.fw_stop();
    sw.armed = true;
    auto off = env.bar.post(R_CC, cc & ~1u);
    if (!co_await finish_controller_reset(sw, off, quiet)) co_return;
    co_await check_after_reset(sw);
    if (!co_await bring_back(sw, false)) co_return;
    co_await fresh(sw);
    co_return;
  }

  // Controller reset, FLR or rst_ni
  if (sw.kind == RESET_CC) {
    if (!co_await finish_controller_reset(sw, reset_op, quiet)) co_return;
  } else if (sw.kind == RESET_FLR) {
    uint64_t t0 = env.now;
    co_await until([&env, quiet, t0] { return env.evt_count[EV_RESET_QUIET] > quiet || env.now - t0 > 100000; });
    if (env.evt_count[EV_RESET_QUIET] == quiet) {
      fail("%s: the FLR never went quiet", sw.what);
      co_return;
    }
    co_await env.apb.write(F_CTL_ACK, 1);
    co_await until([&env, t0] { return env.top->flr_done_o || env.now - t0 > 100000; });
    env.forget_controller_state(true);
    env.top->flr_req_i = 0;
    co_await until([&env] { return !env.top->flr_done_o; });
  } else {
    env.host.hold_aw = false;
  }
  if (sw.kind != RESET_PIN) {
    unsigned after = sw.count_from(sw.reset_at);
    sw.most_after_reset = std::max(sw.most_after_reset, after);
    TB_CHECK(after <= MSIX_LATE_MESSAGES, "%s: %u messages from cycle %llu, when the reset began, limit %u", sw.what,
             after, (unsigned long long)sw.reset_at, MSIX_LATE_MESSAGES);
  }
  for (auto& c : cmds)
    TB_CHECK(c->done || c->dropped, "%s: SQ %u CID %u neither completed nor dropped", sw.what, c->sqid, c->cid);
  co_await check_after_reset(sw);
  if (!co_await bring_back(sw, sw.kind != RESET_CC)) co_return;
  co_await release(sw);
  co_await fresh(sw);
}

Task<> sweep(Env& env, ResetKind kind, const std::vector<MaskEvent>& events) {
  if (!co_await bringup(env, PAIRS, 64)) co_return;
  env.host.lat_min = 20;
  env.host.lat_max = 60;
  env.be.lat_min = env.be.lat_max = 2;
  env.fw_auto_ack_reset = false;
  env.msix_ref_checks = true;
  env.msix_mask_race = true;
  env.strict_msix = false;
  env.ref.msix.unmasks_in_flight = true;
  env.check_reset_ports = kind == RESET_PIN;
  // An FLR clears the PBA, and forget_controller_state tells the model so
  if (kind != RESET_FLR) env.on_reset_clear = [&env] { env.ref.msix.controller_clear(); };

  Sweep sw(env);
  sw.kind = kind;
  sw.cc = co_await env.bar.read(R_CC);
  env.on_msix_write = [list = sw.sent](unsigned v, const HostWrite& w, uint64_t, uint32_t data) {
    list->push_back({v, w.aw_cycle, data});
  };
  auto chained = env.bar.on_write_b;
  env.bar.on_write_b = [&env, &sw, chained](const RegOp& op) {
    if (chained) chained(op);
    if (op.addr >= 0x2000 && op.addr < 0x2000 + 16 * NUM_QUEUES && (op.addr & 15) == 12 && !(op.data & 1))
      env.ref.msix.unmasked((op.addr - 0x2000) / 16, env.now);
    if (sw.armed && op.addr == R_CC && !(op.data & 1)) {
      sw.armed = false;
      sw.reset_at = env.now;
      env.ref.msix.stop(env.now);
    }
  };

  // The seed picks the phase of the offsets, so three seeds cover every
  // offset of the window
  int phase = (int)urand(0, STRIDE - 1);
  for (MaskEvent e : events) {
    for (int d = -WINDOW + phase; d <= WINDOW && !log().failed; d += STRIDE) {
      if (kind == SHUTDOWN_NORMAL) sw.kind = sw.round % 2 ? SHUTDOWN_ABRUPT : SHUTDOWN_NORMAL;
      co_await round(sw, e, d, (sw.round + e) % 2 == 1);
    }
  }

  // The message vector 3 has held through every round goes out once
  if (!log().failed) {
    std::snprintf(sw.what, sizeof sw.what, "end of the sweep");
    bool pending = env.ref.msix.pba(HELD);
    uint64_t from = env.now;
    co_await vector_control(env, HELD, false);
    co_await check_settled(sw, "after vector 3 was unmasked");
    TB_CHECK(sw.count_from(from, HELD) == (pending ? 1u : 0u), "vector 3 sent %u messages with its pending bit %u",
             sw.count_from(from, HELD), pending);
  }

  std::printf("FIGURE msix_%s_sweep_%s: %u rounds at offsets %d + %d k, reset minus mask event %lld..%lld cycles, "
              "most messages after the reset began %u, unsure PBA bits %u (%u read 1), releases %u (%u timed)\n",
              events[0] == VECTOR_SET ? "reset" : "unmask", SWEEP_NAMES[kind], sw.round, -WINDOW + phase, STRIDE,
              (long long)sw.offset_min,
              (long long)sw.offset_max, sw.most_after_reset, sw.bits_unsure, sw.bits_unsure_set, sw.releases,
              sw.releases_timed);
  env.bar.on_write_b = chained;
  env.on_msix_write = nullptr;
  env.on_reset_clear = nullptr;
  env.fw_auto_ack_reset = true;
  co_await env.drain();
}

// An FLR of a disabled controller, with vector 1 pending and unmasked by the
// host during the FLR. No release goes out before the clear, and the clear
// drops the pending bit.
Task<> flr_disabled(Env& env) {
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await vector_control(env, TARGET, true);
  co_await env.wait_done(env.submit(TARGET, env.make_flush(1)));
  co_await cycles(100);
  auto pba = co_await read_pba(env);
  TB_CHECK(pba_bit(pba, TARGET), "PBA bit %u clear after a CQE on its masked vector", TARGET);
  if (!co_await env.disable()) co_return;
  pba = co_await read_pba(env);
  TB_CHECK(pba_bit(pba, TARGET), "PBA bit %u cleared by the controller reset", TARGET);

  auto sent = std::make_shared<std::vector<uint64_t>>();
  env.on_msix_write = [sent](unsigned, const HostWrite& w, uint64_t, uint32_t) { sent->push_back(w.aw_cycle); };
  env.fw_auto_ack_reset = false;
  uint64_t quiet = env.evt_count[EV_RESET_QUIET];
  env.top->flr_req_i = 1;
  uint64_t begin = env.now + 1;
  co_await cycles(4);
  auto unmask = env.bar.post(vector_word(TARGET, 3), 0);
  co_await op_done(unmask);
  uint64_t t0 = env.now;
  co_await until([&env, quiet, t0] { return env.evt_count[EV_RESET_QUIET] > quiet || env.now - t0 > 100000; });
  TB_CHECK(env.evt_count[EV_RESET_QUIET] > quiet, "the FLR never went quiet");
  co_await cycles(200);
  TB_CHECK(sent->empty(), "MSI-X write in cycle %llu, in an FLR that began in %llu with the unmask's B valid in %llu",
           sent->empty() ? 0ull : (unsigned long long)sent->front(), (unsigned long long)begin,
           (unsigned long long)unmask->b_valid);

  co_await env.apb.write(F_CTL_ACK, 1);
  co_await until([&env] { return env.top->flr_done_o; });
  env.forget_controller_state(true);
  env.top->flr_req_i = 0;
  co_await until([&env] { return !env.top->flr_done_o; });
  env.fw_auto_ack_reset = true;
  co_await cycles(200);
  pba = co_await read_pba(env);
  TB_CHECK(!pba_bit(pba, TARGET), "PBA bit %u set after the FLR", TARGET);
  TB_CHECK(sent->empty(), "%zu MSI-X writes during or after the FLR", sent->size());
  env.on_msix_write = nullptr;
}

const std::vector<MaskEvent> MASKS = {VECTOR_SET, FUNCTION_SET, ENABLE_CLEAR};
const std::vector<MaskEvent> UNMASKS = {VECTOR_CLEAR, FUNCTION_CLEAR};

}  // namespace

TB_TEST(msix_reset_sweep_cc) { co_await sweep(env, RESET_CC, MASKS); }
TB_TEST(msix_reset_sweep_flr) { co_await sweep(env, RESET_FLR, MASKS); }
TB_TEST(msix_reset_sweep_pin) { co_await sweep(env, RESET_PIN, MASKS); }
TB_TEST(msix_reset_sweep_shutdown) { co_await sweep(env, SHUTDOWN_NORMAL, MASKS); }
TB_TEST(msix_unmask_sweep_cc) { co_await sweep(env, RESET_CC, UNMASKS); }
TB_TEST(msix_unmask_sweep_flr) { co_await sweep(env, RESET_FLR, UNMASKS); }
TB_TEST(msix_unmask_sweep_pin) { co_await sweep(env, RESET_PIN, UNMASKS); }
TB_TEST(msix_unmask_sweep_shutdown) { co_await sweep(env, SHUTDOWN_NORMAL, UNMASKS); }

TB_TEST(msix_flr_disabled) { co_await flr_disabled(env); }

// The FLR sweep on the seeds that showed a third message after the FLR
// began, kept apart so that the sweep's own seeds stay clean
TB_TEST_SCALED(msix_flr_third_message, msix_unmask_sweep_flr, 1);

}  // namespace tb
