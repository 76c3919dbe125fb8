// BAR0 and APB under load: table reads during messages, doorbell bursts, partial strobes, forwarded accesses
#include "tests.h"

namespace tb {

static uint32_t msix_word(unsigned v, unsigned w) { return 0x2000 + 16 * v + 4 * w; }

// MSI-X table entry words as setup_msix programs them, unmasked
static uint32_t programmed(unsigned v, unsigned w) {
  const uint32_t words[4] = {(uint32_t)(MSIX_BASE + 4 * v), 0, 0x1000 + v, 0};
  return words[w];
}

// Host reads of the MSI-X table and PBA back to back while every CQE sends
// its own message
TB_TEST(msix_table_read_busy) {
  const unsigned queues = 4;
  if (!co_await bringup(env, queues, 64)) co_return;
  std::vector<uint64_t> messages;
  env.on_msix = [&messages](unsigned, uint64_t aw) { messages.push_back(aw); };

  Traffic t;
  for (unsigned q = 2; q <= queues; q++) t.queues.push_back(q);
  t.depth = 24;
  t.count = 500;
  t.max_blocks = 2;
  t.write_share = 0.2;
  auto tr = start_traffic(env, t);

  struct Window {
    uint64_t from, to;
  };
  std::vector<Window> reads;
  uint64_t count = 0;
  while (tr->done < tr->count && !log().failed) {
    std::vector<std::pair<RegOpP, uint32_t>> batch;
    for (int i = 0; i < 8; i++) {
      unsigned v = urand(0, queues), w = urand(0, 4);
      if (w == 4)
        batch.push_back({env.bar.push(false, 0x3000 + 4 * urand(0, 4), 0), 0});
      else
        batch.push_back({env.bar.push(false, msix_word(v, w), 0), programmed(v, w)});
    }
    for (auto& [op, want] : batch) {
      co_await until([op = op.get()] { return op->done; });
      count++;
      reads.push_back({op->accepted, op->finished});
      TB_CHECK(op->rdata == want, "BAR0 read of %04x returned %08x, programmed %08x", op->addr, op->rdata, want);
    }
  }
  co_await until([tr = tr.get()] { return tr->done == tr->count; });

  // Reads whose window held the AW of a message
  unsigned met = 0;
  size_t k = 0;
  for (auto& r : reads) {
    while (k < messages.size() && messages[k] + 4 < r.from) k++;
    if (k < messages.size() && messages[k] <= r.to + 4) met++;
  }
  std::printf("FIGURE msix_table_read_busy reads=%llu messages=%zu reads_meeting_a_message=%u\n",
              (unsigned long long)count, messages.size(), met);
  TB_CHECK(messages.size() >= t.count && met > 50, "only %u of %llu table reads met one of %zu messages", met,
           (unsigned long long)count, messages.size());
  env.on_msix = nullptr;
  co_await env.drain();
}

// One doorbell of a burst and what the host expects from it
struct Ring {
  uint32_t addr, value;
  bool invalid;
  uint32_t info;  // DBERR_INFO it would load
};

static uint32_t dberr(unsigned qid, bool cq, unsigned reason, uint32_t value) {
  return (value & 0xffff) | qid << 16 | (cq ? 1u : 0u) << 24 | reason << 25;
}

static Task<> read_queue_table(Env& env, bool* on, unsigned queues) {
  while (*on) {
    unsigned q = urand(1, queues);
    uint32_t size = co_await env.apb.read(f_sq(q, QF_SIZE));
    TB_CHECK(size == env.sq[q].size - 1, "SQ %u SIZE reads %u", q, size);
  }
}

// 64 doorbells at full rate, AWVALID and WVALID high in every cycle, to
// twelve SQs and with invalid ones mixed in
TB_TEST(doorbell_burst) {
  const unsigned queues = 12, size = 64;
  env.host.lat_min = 50;
  env.host.lat_max = 150;
  if (!co_await bringup(env, queues, size)) co_return;

  // A short host and back-end latency keeps reserves and fetch-dones coming
  // into tn_qtab throughout the burst
  env.host.lat_min = 5;
  env.host.lat_max = 20;
  env.be.lat_min = 1;
  env.be.lat_max = 10;
  for (unsigned round = 0; round < 3 && !log().failed; round++) {
    // Entries on every SQ. Part is rung ahead of the burst, and the burst
    // rings the rest of each SQ in one to three steps.
    std::vector<std::vector<Ring>> per_sq(queues + 1);
    std::vector<CmdP> cmds;
    for (unsigned q = 1; q <= queues; q++) {
      unsigned ahead = urand(10, 20), n = ahead + urand(2, 6);
      std::vector<unsigned> tails;
      for (unsigned i = 0; i < n; i++) {
        auto c = i % 4 ? env.make_flush(1) : env.make_rw(false, 1, 4096ull * (q + 16 * round) + 8 * i, 7);
        cmds.push_back(env.submit(q, c, false));
        if (i + 1 == ahead) env.ring_sq(q);
        if (i >= ahead && (i + 1 == n || chance(0.4))) tails.push_back(env.sq[q].tail);
      }
      for (unsigned tail : tails) per_sq[q].push_back({0x1000 + 8 * q, tail, false, 0});
    }
    co_await until([&env] { return env.bar.idle(); });
    std::vector<Ring> burst;
    std::vector<size_t> next(queues + 1, 0);
    size_t valid_left = 0;
    for (auto& v : per_sq) valid_left += v.size();
    while (valid_left) {
      unsigned q = urand(1, queues);
      if (next[q] == per_sq[q].size()) continue;
      burst.push_back(per_sq[q][next[q]++]);
      valid_left--;
    }

    // Invalid ones: no such queue, value past the size, CQ head past the tail
    while (burst.size() < 64) {
      Ring r{};
      r.invalid = true;
      unsigned kind = urand(0, 3);
      if (kind == 0) {
        unsigned qid = urand(queues + 1, 128);
        r = {0x1000 + 8 * qid, 1, true, dberr(qid, false, 0, 1)};
      } else if (kind == 1) {
        uint32_t off = 0x1800 + 4 * urand(0, 0x1ff);
        r = {off, 3, true, dberr(255, off & 4, 0, 3)};
      } else if (kind == 2) {
        unsigned q = urand(1, queues);
        uint32_t v = urand(size, 0xffff);
        r = {0x1000 + 8 * q, v, true, dberr(q, false, 1, v)};
      } else {
        unsigned q = urand(1, queues);
        uint32_t v = (env.cq[q].head_seen + size - 1) % size;
        r = {0x1004 + 8 * q, v, true, dberr(q, true, 2, v)};
      }
      burst.insert(burst.begin() + urand(0, burst.size()), r);
    }

    size_t infos = env.dberr_info.size();
    uint64_t stalls = 0, busy = 0, run = 0, longest = 0;
    env.each_cycle = [&env, &stalls, &busy, &run, &longest] {
      if (!env.top->s_axil_awvalid_i) return;
      busy++;
      run = env.top->s_axil_awready_o ? 0 : run + 1;
      stalls += run != 0;
      longest = std::max(longest, run);
    };
    // Firmware reads of the queue table keep tn_qtab busy during the burst
    bool hammer = true;
    sched().spawn(read_queue_table(env, &hammer, queues));
    env.bar.pipelined = true;
    std::vector<RegOpP> ops;
    for (auto& r : burst) ops.push_back(env.bar.post(r.addr, r.value));
    for (auto& op : ops) co_await until([op = op.get()] { return op->done; });
    env.each_cycle = nullptr;
    env.bar.pipelined = false;
    hammer = false;
    std::printf("FIGURE doorbell_burst round %u: %zu doorbells over %llu cycles, AWREADY low in %llu, longest %llu\n",
                round, burst.size(), (unsigned long long)busy, (unsigned long long)stalls,
                (unsigned long long)longest);

    // Every rung SQ is fetched up to its tail and every command completes
    for (auto& c : cmds) co_await env.wait_done(c);
    for (unsigned q = 1; q <= queues; q++)
      TB_CHECK(env.sq[q].arrived_head == env.sq[q].tail, "round %u: SQ %u fetched to %u, tail %u", round, q,
               env.sq[q].arrived_head, env.sq[q].tail);

    // Each DBERR_INFO that firmware read is an invalid doorbell of the burst,
    // in burst order, starting with the first
    co_await cycles(200);
    std::vector<uint32_t> want;
    for (auto& r : burst)
      if (r.invalid) want.push_back(r.info);
    size_t at = 0;
    for (size_t i = infos; i < env.dberr_info.size(); i++) {
      uint32_t got = env.dberr_info[i];
      if (i == infos)
        TB_CHECK(got == want[0], "round %u: first DBERR_INFO %08x, expected %08x", round, got, want[0]);
      while (at < want.size() && want[at] != got) at++;
      TB_CHECK(at < want.size(), "round %u: DBERR_INFO %08x is no invalid doorbell of the burst, in order", round, got);
      at++;
    }
    TB_CHECK(env.dberr_info.size() > infos, "round %u: %zu invalid doorbells raised no event", round, want.size());
  }
  co_await env.drain();
}

// WSTRB is ignored on BAR0 and PSTRB other than 1111b counts as 1111b on APB,
// so a write with partial strobes writes the whole word
TB_TEST(partial_strobe) {
  co_await env.fw_init();
  const uint32_t strobes[] = {0x1, 0x2, 0x4, 0x8, 0x3, 0xc, 0x0, 0x6};
  struct Reg {
    uint32_t addr, mask;
  };
  // Registers writable with the controller off
  const Reg regs[] = {{R_AQA, 0x0fff0fff}, {R_ASQ, 0xfffff000}, {R_ASQ + 4, 0xffffffff}, {R_ACQ + 4, 0xffffffff}};
  for (unsigned i = 0; i < 16; i++) {
    const Reg& r = regs[i % 4];
    uint32_t v = (uint32_t)urand(0, 0xffffffffu), strb = strobes[i % 8];
    co_await env.bar.write(r.addr, v, strb);
    uint32_t got = co_await env.bar.read(r.addr);
    TB_CHECK(got == (v & r.mask), "BAR0 %02x written %08x with WSTRB %x reads %08x", r.addr, v, strb, got);
  }

  // MSI-X table words go through the register bus to their owner
  for (unsigned i = 0; i < 16; i++) {
    unsigned v = 8 + i, w = i % 3;
    uint32_t value = (uint32_t)urand(0, 0xffffffffu) & (w == 0 ? ~3u : ~0u), strb = strobes[i % 8];
    co_await env.bar.write(msix_word(v, w), value, strb);
    uint32_t got = co_await env.bar.read(msix_word(v, w));
    TB_CHECK(got == value, "MSI-X %04x written %08x with WSTRB %x reads %08x", msix_word(v, w), value, strb, got);
  }
  // The mask bit sits in byte 0, so an upper-byte strobe must still unmask
  co_await env.bar.write(msix_word(9, 3), 0, 0x2);
  uint32_t vctl = co_await env.bar.read(msix_word(9, 3));
  TB_CHECK(vctl == 0, "vector control written 0 with WSTRB 2 reads %08x", vctl);
  co_await env.bar.write(msix_word(9, 3), 1, 0x0);

  // APB: a local register, a namespace entry and a queue table word
  const Reg fw[] = {{F_COAL_TICK, 0xffff}, {F_NS + 16 * 20, 0xffffffff}, {f_sq(100, QF_BASE_HI), 0xffffffff}};
  for (unsigned i = 0; i < 12; i++) {
    const Reg& r = fw[i % 3];
    uint32_t v = (uint32_t)urand(1, 0xffffffffu), strb = strobes[i % 8];
    auto op = env.apb.push(true, r.addr, v, strb);
    co_await until([op = op.get()] { return op->done; });
    uint32_t got = co_await env.apb.read(r.addr);
    TB_CHECK(!op->err && got == (v & r.mask), "APB %04x written %08x with PSTRB %x reads %08x", r.addr, v, strb, got);
  }
  co_await env.apb.write(F_COAL_TICK, 48000);

  // CC.EN written with a strobe that leaves out byte 0
  {
    HostSq& s = env.sq[0];
    HostCq& c = env.cq[0];
    s = HostSq{};
    c = HostCq{};
    s.base = SQ_REGION;
    s.size = c.size = 32;
    s.arrived.assign(32, false);
    c.base = CQ_REGION;
    c.ien = true;
    for (uint64_t i = 0; i < 16ull * 32; i += 4096)
      env.host.mem.write(c.base + i, std::vector<uint8_t>(4096).data(), 4096);
    co_await env.bar.write(R_AQA, 31 | 31 << 16, 0x4);
    co_await env.bar.write(R_ASQ, (uint32_t)s.base, 0x1);
    co_await env.bar.write(R_ASQ + 4, (uint32_t)(s.base >> 32), 0x1);
    co_await env.bar.write(R_ACQ, (uint32_t)c.base, 0x8);
    co_await env.bar.write(R_ACQ + 4, (uint32_t)(c.base >> 32), 0x2);
    co_await env.setup_msix(0);
    co_await env.bar.write(R_CC, 1 | 6 << 16 | 4 << 20, 0x4);
    uint64_t t0 = env.now;
    for (;;) {
      uint32_t csts = co_await env.bar.read(R_CSTS);
      if (csts & 1) break;
      if (env.now - t0 > 20000) {
        fail("CC.EN written with WSTRB 4 did not enable the controller");
        co_return;
      }
      co_await cycles(20);
    }
    s.exists = c.exists = true;
  }

  // A doorbell whose tail needs its upper byte, rung with WSTRB 1 alone
  co_await env.setup_msix(1);
  if (!co_await env.create_pair(1, 512)) co_return;
  std::vector<CmdP> cmds;
  for (unsigned i = 0; i < 300; i++) cmds.push_back(env.submit(1, env.make_flush(1), false));
  env.bar.push(true, 0x1008, env.sq[1].tail, 0x1);
  for (auto& c : cmds) co_await env.wait_done(c);
  TB_CHECK(env.sq[1].arrived_head == 300, "SQ 1 fetched to %u after a doorbell of 300 with WSTRB 1",
           env.sq[1].arrived_head);
  co_await env.drain();
}

// A BAR0 write to the MSI-X table, a BAR0 read of the table or PBA and an
// APB access to the namespace or queue table, presented together or a cycle
// or two apart, so that they meet on the register bus
TB_TEST(regbus_contention) {
  if (!co_await bringup(env, 1, 64)) co_return;
  Traffic t;
  t.depth = 4;
  t.count = 200;
  t.max_blocks = 4;
  auto tr = start_traffic(env, t);

  // Shadows of the words the test owns
  std::map<uint32_t, uint32_t> bar, fw;
  std::set<uint32_t> fw_writable;
  for (unsigned v = 20; v < 40; v++)
    for (unsigned w = 0; w < 3; w++) {
      uint32_t value = (uint32_t)urand(0, 0xffffffffu) & (w == 0 ? ~3u : ~0u);
      co_await env.bar.write(msix_word(v, w), value);
      bar[msix_word(v, w)] = value;
    }
  for (unsigned v = 20; v < 40; v++) bar[msix_word(v, 3)] = 1;
  for (unsigned n = 10; n < 20; n++)
    for (unsigned f = 0; f < 2; f++) {
      co_await env.apb.write(F_NS + 16 * n + 4 * f, 0);
      fw[F_NS + 16 * n + 4 * f] = 0;
      fw_writable.insert(F_NS + 16 * n + 4 * f);
    }
  for (unsigned q = 100; q < 104; q++)
    for (unsigned f : {QF_BASE_LO, QF_BASE_HI, QF_SIZE}) {
      co_await env.apb.write(f_sq(q, f), 0);
      fw[f_sq(q, f)] = 0;
      fw_writable.insert(f_sq(q, f));
    }
  fw[f_sq(1, QF_BASE_LO)] = (uint32_t)env.sq[1].base;
  fw[f_sq(1, QF_BASE_HI)] = (uint32_t)(env.sq[1].base >> 32);
  fw[f_sq(1, QF_SIZE)] = env.sq[1].size - 1;

  auto pick = [](const std::map<uint32_t, uint32_t>& m) {
    auto it = m.begin();
    std::advance(it, urand(0, m.size() - 1));
    return it->first;
  };
  unsigned rounds = 0;
  for (; rounds < 600 && !log().failed; rounds++) {
    // The write and the reads never touch the same word in one round
    uint32_t wa = pick(bar), ra = pick(bar);
    while (ra == wa) ra = pick(bar);
    bool pba = chance(0.25);
    if (pba) ra = 0x3000 + 4 * urand(0, 4);
    uint32_t wv = (uint32_t)urand(0, 0xffffffffu);
    if ((wa & 15) == 0) wv &= ~3u;
    if ((wa & 15) == 12) wv = 1;

    uint32_t fa = pick(fw);
    bool fw_write = fw_writable.count(fa) && chance(0.5);
    uint32_t fv = (uint32_t)urand(0, 0xffffffffu);
    if (fa >= 0x4000 && (fa & 31) == 4 * QF_BASE_LO) fv &= ~0xfffu;
    if (fa >= 0x4000 && (fa & 31) == 4 * QF_SIZE) fv &= 0xffff;

    // Random alignment: each access starts 0 to 2 cycles into the round
    unsigned delay[3] = {(unsigned)urand(0, 2), (unsigned)urand(0, 2), (unsigned)urand(0, 2)};
    if (chance(0.5)) delay[0] = delay[1] = delay[2] = 0;
    RegOpP w, r, a;
    for (unsigned c = 0; c <= 2; c++) {
      if (delay[0] == c) w = env.bar.push(true, wa, wv);
      if (delay[1] == c) r = env.bar.push(false, ra, 0);
      if (delay[2] == c) a = env.apb.push(fw_write, fa, fw_write ? fv : 0);
      if (c < 2) co_await cycles(1);
    }
    co_await until([w = w.get(), r = r.get(), a = a.get()] { return w->done && r->done && a->done; });
    uint32_t want = pba ? 0 : bar[ra];
    TB_CHECK(r->rdata == want, "round %u: BAR0 read of %04x returned %08x, expected %08x", rounds, ra, r->rdata, want);
    TB_CHECK(!a->err, "round %u: APB access to %04x answered PSLVERR", rounds, fa);
    if (fw_write)
      fw[fa] = fv;
    else
      TB_CHECK(a->rdata == fw[fa], "round %u: APB read of %04x returned %08x, expected %08x", rounds, fa, a->rdata,
               fw[fa]);
    bar[wa] = wv;
  }
  std::printf("FIGURE regbus_contention rounds=%u\n", rounds);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });

  // Every table word the test wrote, read back at the end
  for (auto& [addr, value] : bar) {
    uint32_t got = co_await env.bar.read(addr);
    TB_CHECK(got == value, "MSI-X %04x reads %08x at the end, expected %08x", addr, got, value);
  }
  for (auto& [addr, value] : fw) {
    uint32_t got = co_await env.apb.read(addr);
    TB_CHECK(got == value, "APB %04x reads %08x at the end, expected %08x", addr, got, value);
  }
  co_await env.drain();
}

}  // namespace tb
