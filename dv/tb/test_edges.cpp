// Field limits, transfer size limits, doorbell edges and queue sizes
#include "tests.h"

namespace tb {

// Host pages read or written since the watch began
struct Touched {
  std::set<uint64_t> read, written;
};

static std::shared_ptr<Touched> watch_touched(Env& env) {
  auto t = std::make_shared<Touched>();
  env.host.on_ar = [&env, t](const HostRead& r) {
    t->read.insert(r.addr & ~4095ull);
    env.on_host_ar(r);
  };
  env.host.on_write = [&env, t](const HostWrite& w) {
    t->written.insert(w.addr & ~4095ull);
    env.on_host_write(w);
  };
  return t;
}

// A command that fails decode moves no data, sends no descriptor and has DNR
static void check_no_effect(const Touched& t, const Cmd& c, const char* what) {
  if (c.status == ST_OK) return;
  TB_CHECK(c.dnr, "%s: status %03x without DNR", what, c.status);
  TB_CHECK(c.descs == 0, "%s: failed with %03x after %u back-end descriptors", what, c.status, c.descs);
  for (uint64_t p : c.pages)
    TB_CHECK(!t.read.count(p) && !t.written.count(p), "%s: failed with %03x but its data page %" PRIx64 " was used",
             what, c.status, p);
  for (uint64_t p : c.list_pages)
    TB_CHECK(!t.read.count(p), "%s: failed with %03x but its list page %" PRIx64 " was read", what, c.status, p);
}

struct Case {
  std::string what;
  CmdP cmd;
};

// Runs cases on one SQ, up to depth at a time, each checked against the
// status the reference model gave at submission
static Task<> run_cases(Env& env, unsigned q, std::vector<Case>& cases, const Touched& t, unsigned depth = 16) {
  size_t next = 0, done = 0;
  while (done < cases.size() && !log().failed) {
    while (next < cases.size() && next - done < depth && !env.sq_full(q)) env.submit(q, cases[next++].cmd);
    Cmd* oldest = cases[done].cmd.get();
    co_await until([oldest] { return oldest->done || oldest->dropped; });
    check_no_effect(t, *oldest, cases[done].what.c_str());
    done++;
  }
}

static CmdP with_opcode(CmdP c, unsigned opc) {
  c->dw[0] = (c->dw[0] & ~0xffu) | opc;
  return c;
}

static CmdP with_dw0_bits(CmdP c, uint32_t bits) {
  c->dw[0] |= bits;
  return c;
}

// Reserved opcodes, every FUSE and PSDT value, NSID and LBA limits, and a
// namespace larger than 2^32 blocks
TB_TEST(io_field_edges) {
  const uint64_t big = (5ull << 32) + 100;
  env.ns[31] = {true, false, big};
  if (!co_await bringup(env, 1, 64)) co_return;
  auto touched = watch_touched(env);
  std::vector<Case> cases;
  char what[96];

  for (unsigned opc = 0; opc < 256; opc++) {
    if (opc == 0x00 || opc == 0x01 || opc == 0x02 || opc == 0x08 || opc == 0x09) continue;
    std::snprintf(what, sizeof what, "opcode %02x", opc);
    cases.push_back({what, with_opcode(env.make_rw(opc & 1, 1, 8 * opc, 0), opc)});
  }

  for (unsigned fuse = 1; fuse < 4; fuse++)
    for (unsigned kind = 0; kind < 5; kind++) {
      for (bool psdt : {false, true}) {
        // PSDT 01b and 10b select an SGL, which the SGL tests cover
        if (psdt && fuse != 3) continue;
        CmdP c = kind == 0   ? env.make_rw(false, 1, 16, 0)
                 : kind == 1 ? env.make_rw(true, 1, 24, 0)
                 : kind == 2 ? env.make_flush(1)
                 : kind == 3 ? env.make_write_zeroes(1, 32, 3)
                             : env.make_dsm(1, 2, true);
        uint32_t bits = psdt ? fuse << 14 : fuse << 8;
        std::snprintf(what, sizeof what, "%s %u on opcode %02x", psdt ? "PSDT" : "FUSE", fuse, c->opcode());
        cases.push_back({what, with_dw0_bits(c, bits)});
      }
    }

  const uint32_t bad_nsids[] = {0, 4, 31, 33, 0x100, 0xfffffffeu, 0xffffffffu};
  for (uint32_t nsid : bad_nsids) {
    std::snprintf(what, sizeof what, "NSID %08x", nsid);
    cases.push_back({std::string(what) + " read", env.make_rw(false, nsid, 0, 0)});
    cases.push_back({std::string(what) + " write", env.make_rw(true, nsid, 0, 0)});
    cases.push_back({std::string(what) + " write zeroes", env.make_write_zeroes(nsid, 0, 0)});
    cases.push_back({std::string(what) + " DSM", env.make_dsm(nsid, 0, false)});
    cases.push_back({std::string(what) + " flush", env.make_flush(nsid)});
  }

  // NSID 32, whose size needs NS_SIZE_HI. These touch overlapping blocks,
  // so they run one at a time after the others.
  std::vector<Case> serial;
  serial.push_back({"NSID 32 read below 2^32", env.make_rw(false, 32, 4096, 7)});
  serial.push_back({"NSID 32 write above 2^32", env.make_rw(true, 32, (3ull << 32) + 8, 15)});
  serial.push_back({"NSID 32 read above 2^32", env.make_rw(false, 32, (3ull << 32) + 8, 15)});
  serial.push_back({"NSID 32 read at LBA 2^32", env.make_rw(false, 32, 1ull << 32, 0)});
  serial.push_back({"NSID 32 write at the end", env.make_rw(true, 32, big - 8, 7)});
  serial.push_back({"NSID 32 read at the end", env.make_rw(false, 32, big - 8, 7)});
  serial.push_back({"NSID 32 read one past the end", env.make_rw(false, 32, big - 7, 7)});
  serial.push_back({"NSID 32 write zeroes at the end", env.make_write_zeroes(32, big - 300, 299)});
  serial.push_back({"NSID 32 read of zeroes at the end", env.make_rw(false, 32, big - 16, 15)});
  serial.push_back({"NSID 32 write zeroes one past", env.make_write_zeroes(32, big - 300, 300)});
  serial.push_back({"NSID 32 flush", env.make_flush(32)});

  // SLBA + NLB + 1 wrapping past 2^64
  cases.push_back({"SLBA 2^64-1", env.make_rw(false, 1, ~0ull, 0)});
  cases.push_back({"SLBA 2^64-1 NLB 1", env.make_rw(false, 1, ~0ull, 1)});
  cases.push_back({"SLBA 2^64-8 NLB 15", env.make_rw(true, 1, ~0ull - 7, 15)});
  cases.push_back({"SLBA 2^63", env.make_rw(false, 2, 1ull << 63, 0)});
  cases.push_back({"write zeroes SLBA 2^64-16 NLB 65535", env.make_write_zeroes(1, ~0ull - 15, 0xffff)});
  cases.push_back({"SLBA 2^32 on a 2^24 namespace", env.make_rw(false, 1, 1ull << 32, 0)});

  // NLB at its field limit
  cases.push_back({"read NLB 65535", env.make_rw(false, 1, 0, 0xffff)});
  cases.push_back({"write NLB 65535 on 4 KiB blocks", env.make_rw(true, 2, 0, 0xffff)});

  // PRP1 is not looked at by Flush and Write Zeroes
  {
    auto f = env.make_flush(1);
    f->dw[6] = 0x1003;
    f->dw[8] = 0x7;
    cases.push_back({"flush with PRP1 offset 3", f});
    auto z = env.make_write_zeroes(1, 4096, 7);
    z->dw[6] = 0x2002;
    z->dw[7] = 0xdead;
    cases.push_back({"write zeroes with PRP1 offset 2", z});
  }

  // Reserved dwords and fields that no check names
  {
    auto r = env.make_rw(false, 1, 8192, 7);
    r->dw[2] = 0xffffffffu;
    r->dw[3] = 0x12345678u;
    r->dw[13] = 0xffu;
    r->dw[14] = 0xabcdu;
    r->dw[15] = 0xffffffffu;
    cases.push_back({"read with reserved dwords set", r});
    auto w = env.make_rw(true, 1, 8200, 7);
    w->dw[0] |= 0x3cu << 8;
    cases.push_back({"write with DW0 bits 13:10 set", w});
  }

  co_await run_cases(env, 1, cases, *touched);
  co_await run_cases(env, 1, serial, *touched, 1);
  co_await env.drain();
}

// Transfers at and just over MDTS, and PRP layouts at page edges
TB_TEST(mdts_prp_edges) {
  if (!co_await bringup(env, 1, 64)) co_return;
  auto touched = watch_touched(env);
  struct Xfer {
    const char* what;
    unsigned nsid, nlb, offset, list_offset;
  };
  // 2 MiB from PRP1 offset 4092 spans 513 pages, so the list holds 512
  // entries; with list offset 0 the last one is the final slot of the page
  const Xfer xfers[] = {
      {"2 MiB on 4 KiB blocks, offset 0", 2, 511, 0, 0},
      {"2 MiB on 4 KiB blocks, offset 4092, full list page", 2, 511, 4092, 0},
      {"2 MiB on 4 KiB blocks, offset 4092, chained list", 2, 511, 4092, 8},
      {"2 MiB on 512 B blocks, offset 0x800, list chained at the last slot", 1, 4095, 0x800, 4088},
      {"32 KiB, last entry in the last slot", 1, 63, 0, 4096 - 8 * 7},
      {"32 KiB from offset 4, nine pages, last entry in the last slot", 1, 63, 4, 4096 - 8 * 8},
      {"8 KiB from offset 4, three pages", 1, 15, 4, 0},
      {"8 KiB from offset 0, PRP2 a page", 1, 15, 0, 0},
      {"7.5 KiB from offset 512, PRP2 a page to its end", 1, 14, 512, 0},
  };
  uint64_t lba = 0;
  for (const Xfer& x : xfers) {
    PrpOpts o;
    o.offset = x.offset;
    o.list_offset = x.list_offset;
    for (bool write : {true, false}) {
      auto c = env.submit(1, env.make_rw(write, x.nsid, lba, x.nlb, o));
      co_await env.wait_done(c);
      TB_CHECK(c->status == ST_OK, "%s %s: status %03x", x.what, write ? "write" : "read", c->status);
    }
    lba += 8192;
  }

  // Just over MDTS fails before any host read or descriptor
  std::vector<Case> over;
  for (unsigned offset : {0u, 4092u}) {
    PrpOpts o;
    o.offset = offset;
    over.push_back({"2 MiB + 4 KiB on 4 KiB blocks", env.make_rw(false, 2, 0, 512, o)});
    over.push_back({"2 MiB + 512 B on 512 B blocks", env.make_rw(true, 1, 0, 4096, o)});
    over.push_back({"4 MiB on 512 B blocks", env.make_rw(false, 1, 0, 8191, o)});
  }
  co_await run_cases(env, 1, over, *touched);
  for (auto& k : over) TB_CHECK(k.cmd->status == ST_INVALID_FIELD, "%s: status %03x", k.what.c_str(), k.cmd->status);

  // PRP2 is not used when the data ends in PRP1's page. It points outside
  // host memory here, so a read of it fails the test.
  struct One {
    unsigned nlb, offset;
  };
  const One ones[] = {{0, 0}, {7, 0}, {0, 3584}, {3, 2048}, {0, 4}};
  for (const One& k : ones) {
    PrpOpts o;
    o.offset = k.offset;
    for (bool write : {true, false}) {
      auto c = env.make_rw(write, 1, lba, k.nlb, o);
      c->dw[8] = 0xbad00000u;
      c->dw[9] = 0xdead0000u;
      env.submit(1, c);
      co_await env.wait_done(c);
    }
    lba += 64;
  }
  co_await env.drain();
}

static uint32_t dberr(unsigned qid, bool cq, unsigned reason, uint32_t value) {
  return (value & 0xffff) | qid << 16 | (cq ? 1u << 24 : 0) | reason << 25;
}

// Consumes n posted entries of a CQ the host has stopped reaping
static void consume(Env& env, unsigned q, unsigned n) {
  HostCq& h = env.cq[q];
  for (unsigned i = 0; i < n && h.reaped < h.posted; i++) {
    h.head = (h.head + 1) % h.size;
    if (h.head == 0) h.phase = !h.phase;
    h.reaped++;
  }
}

// One doorbell write, then the events it raised through the firmware model
static Task<size_t> ring_and_count(Env& env, uint32_t addr, uint32_t value) {
  size_t seen = env.dberr_info.size();
  co_await env.bar.write(addr, value);
  co_await cycles(300);
  co_return env.dberr_info.size() - seen;
}

TB_TEST(doorbell_edges) {
  if (!co_await bringup(env, 1, 16)) co_return;
  {
    auto c = env.submit(1, env.make_rw(false, 1, 0, 0));
    co_await env.wait_done(c);
  }
  co_await cycles(300);

  // Event 0 left out of EVT_ENABLE: the status bit is set, fw_irq_o stays low,
  // and DBERR_INFO keeps the first invalid doorbell until the bit is cleared
  env.fw_evt_mask &= ~(1u << EV_INV_DB);
  const uint32_t all = (1u << EV_COUNT) - 1;
  co_await env.apb.write(F_EVT_ENABLE, all & ~1u);
  co_await env.apb.write(F_EVT_STATUS, 1);
  bool irq_seen = false;
  env.each_cycle = [&env, &irq_seen] { irq_seen |= env.top->fw_irq_o; };
  co_await env.bar.write(0x1000 + 8 * 129, 1);
  co_await cycles(100);
  co_await env.bar.write(0x17fc, 2);
  co_await env.bar.write(0x1a04, 3);
  co_await cycles(100);
  env.each_cycle = nullptr;
  uint32_t status = co_await env.apb.read(F_EVT_STATUS);
  uint32_t info = co_await env.apb.read(F_DBERR_INFO);
  TB_CHECK(status & 1, "EVT_STATUS %08x after invalid doorbells, bit 0 clear", status);
  TB_CHECK(!irq_seen, "fw_irq_o rose for an event left out of EVT_ENABLE");
  TB_CHECK(info == dberr(129, false, 0, 1), "DBERR_INFO %08x after three invalid doorbells, expected the first %08x",
           info, dberr(129, false, 0, 1));
  co_await env.apb.write(F_EVT_STATUS, 1);
  status = co_await env.apb.read(F_EVT_STATUS);
  TB_CHECK(!(status & 1), "EVT_STATUS %08x after writing 1 to bit 0", status);
  co_await env.bar.write(0x1a04, 3);
  co_await cycles(100);
  info = co_await env.apb.read(F_DBERR_INFO);
  TB_CHECK(info == dberr(255, true, 0, 3), "DBERR_INFO %08x for a CQ doorbell at 1A04h, expected %08x", info,
           dberr(255, true, 0, 3));
  co_await env.bar.write(0x17fc, 0x12345);
  co_await cycles(50);
  TB_CHECK(!env.top->fw_irq_o, "fw_irq_o high with event 0 disabled");
  co_await env.apb.write(F_EVT_ENABLE, all);
  co_await cycles(4);
  TB_CHECK(env.top->fw_irq_o, "fw_irq_o low with event 0 pending and enabled");
  info = co_await env.apb.read(F_DBERR_INFO);
  TB_CHECK(info == dberr(255, true, 0, 3), "DBERR_INFO %08x, expected the first since the clear %08x", info,
           dberr(255, true, 0, 3));
  co_await env.apb.write(F_EVT_STATUS, 1);
  co_await cycles(4);
  TB_CHECK(!env.top->fw_irq_o, "fw_irq_o high after event 0 was cleared");
  env.fw_evt_mask |= 1u << EV_INV_DB;

  // QIDs 129 to 255 never exist, on either side
  for (unsigned qid : {129u, 130u, 200u, 255u})
    for (bool cq : {false, true}) {
      size_t seen = env.dberr_info.size();
      co_await env.bar.write(0x1000 + 8 * qid + (cq ? 4 : 0), 0);
      uint64_t t0 = env.now;
      co_await until([&env, seen, t0] { return env.dberr_info.size() > seen || env.now - t0 > 3000; });
      TB_CHECK(env.dberr_info.size() > seen && env.dberr_info.back() == dberr(qid, cq, 0, 0),
               "%s doorbell of QID %u: DBERR_INFO %08x, expected %08x", cq ? "CQ" : "SQ", qid,
               env.dberr_info.size() > seen ? env.dberr_info.back() : 0, dberr(qid, cq, 0, 0));
    }

  // Admin queue limits from AQA: tail at the size, head past the tail
  {
    unsigned tail = env.cq[0].ctl_tail;
    uint32_t past = (tail + 1) % env.cq[0].size;
    auto before = co_await queue_words(env, 0);
    size_t n = co_await ring_and_count(env, 0x1000, env.sq[0].size);
    TB_CHECK(n == 1 && env.dberr_info.back() == dberr(0, false, 1, env.sq[0].size),
             "admin SQ doorbell at the size: %zu events, DBERR_INFO %08x", n, n ? env.dberr_info.back() : 0);
    n = co_await ring_and_count(env, 0x1004, past);
    TB_CHECK(n == 1 && env.dberr_info.back() == dberr(0, true, 2, past),
             "admin CQ head past the tail: %zu events, DBERR_INFO %08x", n, n ? env.dberr_info.back() : 0);
    auto after = co_await queue_words(env, 0);
    TB_CHECK(before == after, "invalid admin doorbells changed the admin queue state");
  }

  // Upper bits of a doorbell value are ignored, and a tail equal to the
  // current one is valid
  {
    std::vector<CmdP> cmds;
    for (int i = 0; i < 3; i++) cmds.push_back(env.submit(1, env.make_rw(false, 1, 64 + 8 * i, 0), false));
    size_t n = co_await ring_and_count(env, 0x1008, 0xabcd0000u | env.sq[1].tail);
    TB_CHECK(n == 0, "SQ doorbell with bits 31:16 set raised %zu events", n);
    for (auto& c : cmds) co_await env.wait_done(c);
    n = co_await ring_and_count(env, 0x1008, env.sq[1].tail);
    TB_CHECK(n == 0, "SQ doorbell equal to the tail raised %zu events", n);
    uint32_t tail = co_await env.apb.read(f_sq(1, QF_DB));
    TB_CHECK(tail == env.sq[1].tail, "SQ 1 TAIL reads %u, rung %u", tail, env.sq[1].tail);
  }

  // CQ head doorbells over the posted range: partial, unchanged, all, past
  {
    HostCq& h = env.cq[1];
    h.reap = false;
    std::vector<CmdP> cmds;
    for (int i = 0; i < 5; i++) cmds.push_back(env.submit(1, env.make_rw(false, 1, 256 + 8 * i, 0)));
    for (auto& c : cmds) co_await env.wait_done(c);
    unsigned tail = h.ctl_tail;
    consume(env, 1, 2);
    size_t n = co_await ring_and_count(env, 0x100c, h.head);
    TB_CHECK(n == 0, "CQ head doorbell releasing two of five raised %zu events", n);
    n = co_await ring_and_count(env, 0x100c, h.head);
    TB_CHECK(n == 0, "CQ head doorbell equal to the head raised %zu events", n);
    uint32_t past = (tail + 1) % h.size;
    n = co_await ring_and_count(env, 0x100c, past);
    TB_CHECK(n == 1 && env.dberr_info.back() == dberr(1, true, 2, past),
             "CQ head one past the tail: %zu events, DBERR_INFO %08x", n, n ? env.dberr_info.back() : 0);
    uint32_t behind = (h.head + h.size - 1) % h.size;
    n = co_await ring_and_count(env, 0x100c, behind);
    TB_CHECK(n == 1 && env.dberr_info.back() == dberr(1, true, 2, behind),
             "CQ head moved back by one: %zu events, DBERR_INFO %08x", n, n ? env.dberr_info.back() : 0);
    uint32_t head = co_await env.apb.read(f_cq(1, QF_DB));
    TB_CHECK(head == h.head, "CQ 1 HEAD reads %u, last valid doorbell %u", head, h.head);
    consume(env, 1, 3);
    n = co_await ring_and_count(env, 0x100c, h.head);
    TB_CHECK(n == 0 && h.head == tail, "CQ head doorbell equal to the tail raised %zu events", n);
    h.reap = true;
  }

  // The pair still works across a few more wraps
  Traffic t;
  t.depth = 8;
  t.count = 40;
  t.max_blocks = 8;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await env.drain();
}

// Queues of two entries and sizes that are not powers of two, over many laps,
// with an admin queue pair of two entries
TB_TEST(queue_sizes_small) {
  co_await env.fw_init();
  if (!co_await env.enable(2)) co_return;
  struct Pair {
    unsigned sq, sq_size, cq, cq_size;
  };
  const Pair pairs[] = {{1, 2, 1, 2}, {2, 5, 2, 3}, {3, 2, 3, 7}, {4, 7, 4, 3}, {5, 2, 4, 3}, {6, 1000, 6, 999}};
  for (const Pair& p : pairs) {
    if (!env.cq[p.cq].exists) {
      co_await env.setup_msix(p.cq);
      if (!co_await env.create_cq(p.cq, p.cq_size, p.cq)) {
        fail("creating CQ %u of %u entries failed", p.cq, p.cq_size);
        co_return;
      }
    }
    if (!co_await env.create_sq(p.sq, p.sq_size, p.cq)) {
      fail("creating SQ %u of %u entries failed", p.sq, p.sq_size);
      co_return;
    }
    uint32_t size = co_await env.apb.read(f_sq(p.sq, QF_SIZE));
    TB_CHECK(size == p.sq_size - 1, "SQ %u SIZE reads %u, created with %u entries", p.sq, size, p.sq_size);
  }
  Traffic t;
  t.queues = {1, 2, 3, 4, 5};
  t.depth = 12;
  // SQ 3 holds one command at a time and got as few as 26 of 400 commands,
  // while CQ 3 needs 28 posts for four laps
  t.count = 600;
  t.max_blocks = 8;
  auto tr = start_traffic(env, t);
  Traffic big;
  big.queues = {6};
  big.depth = 64;
  big.count = 2200;
  big.max_blocks = 1;
  big.other_share = 0.6;
  big.nsid = 2;
  auto tb = start_traffic(env, big, 1ull << 21);

  // Admin commands keep the admin pair wrapping meanwhile
  co_await admin_rounds(env, 21);
  co_await until([tr = tr.get(), tb = tb.get()] { return tr->done == tr->count && tb->done == tb->count; });
  for (unsigned q : {1u, 3u, 4u})
    TB_CHECK(env.cq[q].posted >= 4 * env.cq[q].size, "CQ %u made only %llu posts", q,
             (unsigned long long)env.cq[q].posted);
  TB_CHECK(env.cq[6].posted > 2 * 999, "CQ 6 made only %llu posts", (unsigned long long)env.cq[6].posted);
  for (unsigned q : {1u, 2u, 3u, 4u, 6u}) {
    uint32_t phase = co_await env.apb.read(f_cq(q, QF_HEAD));
    TB_CHECK((phase & 1) == env.cq[q].ctl_phase, "CQ %u PHASE reads %x, the last pass wrote phase %u", q, phase,
             env.cq[q].ctl_phase);
  }
  co_await env.drain();
}

// SQ and CQ of 65,536 entries, pushed past one wrap, and the admin queue
// pair at its largest
TB_TEST(queue_max_size) {
  env.host.lat_min = 20;
  env.host.lat_max = 80;
  env.be.lat_min = 2;
  env.be.lat_max = 20;
  co_await env.fw_init();
  if (!co_await env.enable(4096)) co_return;
  co_await env.setup_msix(1);
  if (!co_await env.create_cq(1, 65536, 1)) co_return;
  if (!co_await env.create_sq(1, 65536, 1)) co_return;
  for (uint32_t a : {f_sq(1, QF_SIZE), f_cq(1, QF_SIZE)}) {
    uint32_t size = co_await env.apb.read(a);
    TB_CHECK(size == 0xffff, "queue table SIZE at %04x reads %x", a, size);
  }
  const unsigned total = 65536 + 400;
  unsigned issued = 0, done = 0;
  uint64_t lba = 0;
  while (issued < total && !log().failed) {
    unsigned n = std::min(64u, total - issued);
    for (unsigned i = 0; i < n; i++, issued++) {
      CmdP c;
      if (issued % 101 == 0 || issued + 300 > total || issued % 65536 < 40 || issued % 65536 > 65500) {
        c = env.make_rw(issued & 1, 1, lba, 0);
        lba += 8;
      } else {
        c = env.make_flush(1);
      }
      c->on_done = [&done](Cmd&) { done++; };
      env.submit(1, c, false);
    }
    env.ring_sq(1);
    unsigned target = issued;
    co_await until([&done, target] { return done + 64 >= target; });
  }
  co_await until([&done, total] { return done == total; });
  TB_CHECK(env.cq[1].posted == total, "CQ 1 posted %llu of %u", (unsigned long long)env.cq[1].posted, total);
  uint32_t phase = co_await env.apb.read(f_cq(1, QF_HEAD));
  TB_CHECK((phase & 1) == 0 && !env.cq[1].ctl_phase, "CQ 1 PHASE reads %x on its second pass", phase);
  co_await admin_rounds(env, 8);
  co_await env.drain();
}

// Create I/O CQ and SQ at their limits, CC queue entry sizes, and CC, AQA
// and ASQ writes while enabled
TB_TEST(queue_create_limits) {
  co_await env.fw_init();

  // CC.IOSQES and CC.IOCQES are not checked at enable, only at creation
  for (unsigned pass = 0; pass < 2; pass++) {
    unsigned iosqes = pass ? 6 : 7, iocqes = pass ? 5 : 4;
    if (!co_await env.enable(32, 0, iosqes, iocqes)) co_return;
    co_await env.setup_msix(1);
    bool cq_ok = co_await env.create_cq(1, 16, 1);
    TB_CHECK(cq_ok == (iocqes == 4), "IOCQES %u: Create I/O CQ %s", iocqes, cq_ok ? "succeeded" : "failed");
    bool sq_ok = co_await env.create_sq(1, 16, 1);
    TB_CHECK(!sq_ok, "IOSQES %u IOCQES %u: Create I/O SQ succeeded", iosqes, iocqes);
    if (!co_await env.disable()) co_return;
  }
  if (!co_await env.enable()) co_return;

  // While enabled, CC keeps every field other than EN and SHN, and AQA, ASQ
  // and ACQ keep their values
  {
    uint32_t cc = co_await env.bar.read(R_CC);
    co_await env.bar.write(R_CC, cc ^ (0xfu << 16 | 0xfu << 20 | 7u << 4 | 0xfu << 7));
    uint32_t now_cc = co_await env.bar.read(R_CC);
    TB_CHECK(now_cc == cc, "CC reads %08x after a write of other fields while enabled, was %08x", now_cc, cc);
    uint32_t aqa = co_await env.bar.read(R_AQA), asq = co_await env.bar.read(R_ASQ);
    uint32_t acq_hi = co_await env.bar.read(R_ACQ + 4);
    co_await env.bar.write(R_AQA, 0x00050005);
    co_await env.bar.write(R_ASQ, 0x7000);
    co_await env.bar.write(R_ACQ + 4, 0x1234);
    uint32_t aqa2 = co_await env.bar.read(R_AQA), asq2 = co_await env.bar.read(R_ASQ);
    uint32_t acq_hi2 = co_await env.bar.read(R_ACQ + 4);
    TB_CHECK(aqa2 == aqa && asq2 == asq && acq_hi2 == acq_hi,
             "AQA, ASQ, ACQ high read %08x %08x %08x after writes while enabled, were %08x %08x %08x", aqa2, asq2,
             acq_hi2, aqa, asq, acq_hi);
  }

  // Upper FUSE and PSDT bits fail creation
  for (uint32_t bits : {2u << 8, 3u << 8, 2u << 14, 3u << 14})
    for (unsigned opc : {0x05u, 0x01u}) {
      auto c = env.new_cmd(opc);
      uint64_t base = (opc == 0x05 ? CQ_REGION : SQ_REGION) + (9ull << 24);
      c->dw[0] |= bits;
      c->dw[6] = (uint32_t)base;
      c->dw[7] = (uint32_t)(base >> 32);
      c->dw[10] = 9 | 15u << 16;
      c->dw[11] = 1 | (opc == 0x05 ? 2u | 9u << 16 : 9u << 16);
      co_await env.run_admin(c);
      TB_CHECK(c->status == ST_INVALID_FIELD && c->dnr, "opcode %02x with DW0 bits %08x: status %03x DNR %u", opc,
               bits, c->status, c->dnr);
    }

  // The highest QID on the highest vector, a CQ sharing that vector, and a
  // CQ with interrupts off on an unmasked vector
  co_await env.setup_msix(128);
  co_await env.setup_msix(5);
  if (!co_await env.create_pair(128, 16, 128)) {
    fail("creating queue pair 128 on vector 128 failed");
    co_return;
  }
  if (!co_await env.create_cq(126, 8, 128)) co_return;
  if (!co_await env.create_sq(126, 8, 126)) co_return;
  if (!co_await env.create_cq(127, 8, 5, false)) co_return;
  if (!co_await env.create_sq(127, 8, 127, 3)) co_return;
  uint32_t cfg = co_await env.apb.read(f_cq(127, QF_CFG));
  TB_CHECK(cfg == (1u << 16 | 5u), "CQ 127 CFG reads %08x, expected vector 5 with IEN clear", cfg);
  cfg = co_await env.apb.read(f_sq(127, QF_CFG));
  TB_CHECK(cfg == (1u << 16 | 3u << 8 | 127u), "SQ 127 CFG reads %08x, expected CQ 127 and class 3", cfg);
  Traffic t;
  t.queues = {126, 127, 128};
  t.depth = 8;
  t.count = 60;
  auto tr = start_traffic(env, t);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });
  co_await cycles(300);
  TB_CHECK(env.msix_count[128] > 0, "no message on vector 128");
  TB_CHECK(env.msix_count[5] == 0, "%llu messages on vector 5, whose only CQ has IEN clear",
           (unsigned long long)env.msix_count[5]);
  co_await env.drain();
}

// SLOT_COUNT limits, and traffic through a pool of one slot
TB_TEST(slot_count_one) {
  uint32_t count = co_await env.apb.read(F_SLOT_COUNT);
  TB_CHECK(count == 128, "SLOT_COUNT reads %u after reset", count);
  for (uint32_t bad : {0u, 129u, 0xffffffffu, 256u}) {
    co_await env.apb.write(F_SLOT_COUNT, bad);
    count = co_await env.apb.read(F_SLOT_COUNT);
    TB_CHECK(count == 128, "SLOT_COUNT reads %u after writing %u", count, bad);
  }
  co_await env.apb.write(F_SLOT_COUNT, 1);
  env.be.slot_count = 1;
  if (!co_await bringup(env, 2, 64)) co_return;
  co_await env.apb.write(F_SLOT_COUNT, 64);
  count = co_await env.apb.read(F_SLOT_COUNT);
  TB_CHECK(count == 1, "SLOT_COUNT reads %u after a write while ready", count);

  Traffic t;
  t.queues = {1, 2};
  t.depth = 12;
  t.count = 80;
  t.max_blocks = 64;
  t.other_share = 0.2;
  auto tr = start_traffic(env, t);
  std::vector<CmdP> big;
  big.push_back(env.submit(1, env.make_rw(true, 2, 1ull << 16, 255)));
  big.push_back(env.submit(2, env.make_rw(false, 2, (1ull << 16) + 1024, 255)));
  big.push_back(env.submit(2, env.make_dsm(1, 200, true)));
  for (auto& c : big) co_await env.wait_done(c);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });

  // Back to the full pool after a controller reset
  if (!co_await env.disable()) co_return;
  co_await env.apb.write(F_SLOT_COUNT, 128);
  env.be.slot_count = 128;
  if (!co_await env.enable()) co_return;
  if (!co_await env.create_pair(1, 64)) co_return;
  Traffic again;
  again.depth = 16;
  again.count = 40;
  again.max_blocks = 64;
  auto ta = start_traffic(env, again);
  co_await until([ta = ta.get()] { return ta->done == ta->count; });
  co_await env.drain();
}

// More Asynchronous Event Requests than admin tags, all held by firmware
TB_TEST(admin_tags_held) {
  if (!co_await bringup(env, 1, 64)) co_return;
  std::vector<CmdP> aers;
  for (int i = 0; i < 20; i++) aers.push_back(env.submit(0, env.new_cmd(0x0c)));
  uint64_t t0 = env.now;
  co_await until([&env, t0] { return env.held_tags.size() >= 16 || env.now - t0 > 50000; });
  co_await cycles(2000);
  uint32_t mb = co_await env.apb.read(F_MB_STATUS);
  TB_CHECK(env.held_tags.size() >= 16, "firmware holds %zu tags", env.held_tags.size());
  TB_CHECK(((mb >> 16) & 0x7ff) == env.held_tags.size(), "MB_STATUS %08x, firmware holds %zu tags", mb,
           env.held_tags.size());

  // I/O runs on its own tags meanwhile
  Traffic t;
  t.depth = 16;
  t.count = 60;
  auto tr = start_traffic(env, t);
  auto gf = env.new_cmd(0x0a);
  gf->dw[10] = 0x07;
  env.submit(0, gf);
  co_await until([tr = tr.get()] { return tr->done == tr->count; });

  // Released one at a time, every request and the Get Features complete
  t0 = env.now;
  while (!log().failed) {
    bool left = !gf->done;
    for (auto& a : aers) left |= !a->done;
    if (!left) break;
    if (env.now - t0 > 200000) {
      fail("admin commands still open after releasing the held tags");
      break;
    }
    if (!env.held_tags.empty()) {
      co_await env.fw_release_aer();
    }
    co_await cycles(300);
  }
  mb = co_await env.apb.read(F_MB_STATUS);
  TB_CHECK(mb == 0, "MB_STATUS %08x with nothing queued or held", mb);
  co_await env.drain();
}

// The mailbox as firmware sees it: queue order, the SQE window, and a
// completion that carries firmware's DW0 and whole status field
TB_TEST(mailbox_passthrough) {
  if (!co_await bringup(env, 1, 64)) co_return;
  env.fw_evt_mask &= ~(1u << EV_ADMIN);
  const uint32_t all = (1u << EV_COUNT) - 1;
  co_await env.apb.write(F_EVT_ENABLE, all & ~(1u << EV_ADMIN));
  uint32_t pop = co_await env.apb.read(F_MB_POP);
  TB_CHECK(!(pop >> 31), "MB_POP reads %08x with nothing queued", pop);
  uint32_t done_word = co_await env.apb.read(F_XFER_DONE);
  TB_CHECK(!(done_word >> 31), "XFER_DONE reads %08x with no transfer", done_word);

  const unsigned opcodes[] = {0xc1, 0x7f, 0x18, 0x0d, 0x80};
  const uint32_t statuses[] = {0x6123, 0x1a81, 0x0000, 0x4002, 0x7fff};
  std::vector<CmdP> cmds;
  for (unsigned opc : opcodes) {
    auto c = env.new_cmd(opc);
    for (int i = 1; i < 16; i++) c->dw[i] = (uint32_t)urand(0, 0xffffffffu);
    c->dw[0] |= (uint32_t)urand(0, 0x3f) << 8;
    cmds.push_back(c);
    env.submit(0, c);

    // One at a time, so the queue order is the submission order
    uint64_t t0 = env.now;
    uint32_t mb = 0;
    for (;;) {
      mb = co_await env.apb.read(F_MB_STATUS);
      if ((mb & 0x7ff) == cmds.size() || env.now - t0 > 20000) break;
      co_await cycles(20);
    }
    TB_CHECK((mb & 0x7ff) == cmds.size(), "MB_STATUS %08x with %zu admin commands submitted", mb, cmds.size());
  }
  uint32_t mb = 0;
  uint32_t status = co_await env.apb.read(F_EVT_STATUS);
  TB_CHECK(status & (1u << EV_ADMIN), "EVT_STATUS %08x with admin commands queued", status);

  // Oldest first, each SQE exactly as the host wrote it
  std::vector<unsigned> tags(cmds.size(), 1024);
  std::string order;
  for (size_t k = 0; k < cmds.size(); k++) {
    pop = co_await env.apb.read(F_MB_POP);
    if (!(pop >> 31)) {
      fail("MB_POP empty after %zu of %zu commands", k, cmds.size());
      co_return;
    }
    unsigned tag = pop & 1023;
    TB_CHECK(tag < 16, "admin command on tag %u", tag);
    co_await env.apb.write(F_MB_SEL, tag);
    uint32_t sqe[16];
    for (int i = 0; i < 16; i++) sqe[i] = co_await env.apb.read(F_SQE + 4 * i);
    size_t j = 0;
    while (j < cmds.size() && cmds[j]->dw[0] != sqe[0]) j++;
    order += " " + std::to_string(j);
    if (j == cmds.size() || tags[j] != 1024) {
      fail("tag %u SQE dword 0 reads %08x, no command or one popped before", tag, sqe[0]);
      co_return;
    }
    tags[j] = tag;
    for (int i = 1; i < 16; i++)
      TB_CHECK(sqe[i] == cmds[j]->dw[i], "tag %u SQE dword %d reads %08x, host wrote %08x", tag, i, sqe[i],
               cmds[j]->dw[i]);
  }
  note("mailbox pop order by submission:%s", order.c_str());
  TB_CHECK(order == " 0 1 2 3 4", "MB_POP gave the commands in the order%s, not the oldest first", order.c_str());
  pop = co_await env.apb.read(F_MB_POP);
  TB_CHECK(!(pop >> 31), "MB_POP reads %08x after every command was popped", pop);
  mb = co_await env.apb.read(F_MB_STATUS);
  TB_CHECK((mb & 0x7ff) == 0, "MB_STATUS %08x after every command was popped", mb);
  co_await env.apb.write(F_EVT_STATUS, 1u << EV_ADMIN);

  // Completed newest first
  for (size_t k = cmds.size(); k-- > 0;) {
    CmdP c = cmds[k];
    c->exp_status = statuses[k] & 0x7ff;
    c->check_dw0 = true;
    c->exp_dw0 = (uint32_t)urand(0, 0xffffffffu);
    co_await env.apb.write(F_CPL_DW0, c->exp_dw0);
    co_await env.apb.write(F_CPL_CTRL, tags[k] | statuses[k] << 17);
    co_await env.wait_done(c);
    TB_CHECK(c->raw_status == statuses[k], "opcode %02x completed with status field %04x, firmware gave %04x",
             c->opcode(), c->raw_status, statuses[k]);
  }
  env.fw_evt_mask |= 1u << EV_ADMIN;
  co_await env.apb.write(F_EVT_ENABLE, all);
  co_await admin_rounds(env, 1);
  co_await env.drain();
}

// Admin commands while I/O waits for buffer slots: six 1 MiB reads, the
// first with half its chunks at a back end that holds every response
TB_TEST(admin_during_slot_wait) {
  if (!co_await bringup(env, 1, 64)) co_return;
  env.be.hold_rsp = true;
  std::vector<CmdP> reads;
  for (unsigned i = 0; i < 6; i++) {
    reads.push_back(env.make_rw(false, 1, 4096ull * i, 2047));
    co_await submit_fetched(env, 1, reads.back());
  }
  co_await until([&env] { return env.be.outstanding() >= 128; });
  co_await cycles(1000);

  // Firmware reads the SQE window for each of them
  uint64_t worst = 0;
  for (int i = 0; i < 3 && !log().failed; i++) {
    auto c = env.new_cmd(0x0a);
    c->dw[10] = 0x07;
    uint64_t t0 = env.now;
    env.submit(0, c);
    co_await until([c = c.get(), &env, t0] { return c->done || env.now - t0 > 20000; });
    worst = std::max(worst, env.now - t0);
    TB_CHECK(c->done, "Get Features not complete %llu cycles after submission while the back end holds its responses",
             (unsigned long long)(env.now - t0));
  }
  auto window = env.apb.push(false, F_SQE, 0);
  uint64_t t0 = env.now;
  co_await until([w = window.get(), &env, t0] { return w->done || env.now - t0 > 20000; });
  std::printf("FIGURE admin_during_slot_wait: Get Features took up to %llu cycles, SQE window read %llu cycles\n",
              (unsigned long long)worst, (unsigned long long)(env.now - t0));
  TB_CHECK(window->done, "APB read of the SQE window not answered in %llu cycles", (unsigned long long)(env.now - t0));
  env.be.hold_rsp = false;
  for (auto& r : reads) co_await env.wait_done(r);
  co_await env.drain();
}

// A Firmware Image Download of two pages with its data written to the host
static CmdP two_page_download(Env& env) {
  auto c = env.new_cmd(0x11);
  c->dw[10] = 8192 / 4 - 1;
  env.build_prp(*c, 8192, PrpOpts{});
  c->wdata.resize(8192);
  for (auto& b : c->wdata) b = urand(0, 255);
  for (size_t i = 0; i < 8192; i++) env.host.mem.set(c->host_addr(i), c->wdata[i]);
  return c;
}

// One host-to-buffer transfer request of a page
static Task<> xfer_page(Env& env, unsigned tag, uint64_t buf_addr, unsigned offset) {
  co_await env.apb.write(F_XFER_ADDR_LO, (uint32_t)buf_addr);
  co_await env.apb.write(F_XFER_ADDR_HI, (uint32_t)(buf_addr >> 32));
  co_await env.apb.write(F_XFER_OFFSET, offset);
  co_await env.apb.write(F_XFER_TOTAL, 8192);
  co_await env.apb.write(F_XFER_CTRL, tag | 4096u << 13 | 1u << 31);
}

static Task<std::vector<uint32_t>> xfer_done_events(Env& env, size_t n) {
  std::vector<uint32_t> done;
  uint64_t t0 = env.now;
  while (done.size() < n && env.now - t0 < 20000) {
    uint32_t d = co_await env.apb.read(F_XFER_DONE);
    if (d >> 31)
      done.push_back(d);
    else
      co_await cycles(20);
  }
  TB_CHECK(done.size() == n, "%zu transfer done events for %zu requests", done.size(), n);
  co_return done;
}

// Submits two admin commands and pops their tags in order
static Task<std::pair<int, int>> submit_two(Env& env, CmdP a, CmdP b) {
  env.submit(0, a);
  int tag_a = co_await pop_admin(env);
  env.submit(0, b);
  int tag_b = co_await pop_admin(env);
  co_return std::pair<int, int>{tag_a, tag_b};
}

// Queues two page requests, holds back the host reads of the first one's
// page for a while, then reads the two done events
static Task<std::vector<uint32_t>> held_pair(Env& env, uint64_t held, unsigned tag_a, unsigned offset_a,
                                             unsigned tag_b, unsigned offset_b, unsigned hold_min) {
  env.host.hold_read = [held](uint64_t addr) { return (addr & ~4095ull) == held; };
  co_await xfer_page(env, tag_a, FW_SCRATCH, offset_a);
  co_await xfer_page(env, tag_b, FW_SCRATCH + 4096, offset_b);
  co_await cycles(urand(hold_min, 3000));
  env.host.hold_read = nullptr;
  co_return co_await xfer_done_events(env, 2);
}

// Takes the mailbox and done events away from the firmware model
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

static Task<> complete_admin(Env& env, CmdP c, unsigned tag, unsigned status) {
  c->exp_status = status;
  co_await env.apb.write(F_CPL_DW0, 0);
  co_await env.apb.write(F_CPL_CTRL, tag | status << 17);
  co_await env.wait_done(c);
}

// Done events of firmware transfer requests come in request order, also
// when the later request finishes first
TB_TEST(fw_xfer_done_order) {
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await own_mailbox(env, true);
  for (int round = 0; round < 3 && !log().failed; round++) {
    auto a = two_page_download(env), b = two_page_download(env);
    env.submit(0, a);
    int tag_a = co_await pop_admin(env);
    env.submit(0, b);
    int tag_b = co_await pop_admin(env);
    if (tag_a < 0 || tag_b < 0) co_return;
    auto done = co_await held_pair(env, a->pages[0], tag_a, 0, tag_b, 0, 500);
    if (done.size() == 2)
      TB_CHECK((done[0] & 1023) == (unsigned)tag_a && (done[1] & 1023) == (unsigned)tag_b,
               "done events name tags %u then %u, requests were for %d then %d", done[0] & 1023, done[1] & 1023,
               tag_a, tag_b);
    co_await complete_admin(env, a, tag_a, ST_OK);
    co_await complete_admin(env, b, tag_b, ST_OK);
  }
  co_await own_mailbox(env, false);
  co_await env.drain();
}

// The error bit of a done event marks the request whose host read failed,
// and the controller runs on
TB_TEST(fw_xfer_error) {
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await own_mailbox(env, true);
  for (HResp kind : {HResp::POISON, HResp::UR, HResp::CA}) {
    auto good = two_page_download(env), bad = two_page_download(env);
    uint64_t page = bad->pages[0];
    env.host.inject = [page, kind](uint64_t a) { return (a & ~4095ull) == page ? kind : HResp::OK; };
    env.submit(0, good);
    int tag_good = co_await pop_admin(env);
    env.submit(0, bad);
    int tag_bad = co_await pop_admin(env);
    if (tag_good < 0 || tag_bad < 0) co_return;
    co_await xfer_page(env, tag_good, FW_SCRATCH, 0);
    co_await xfer_page(env, tag_bad, FW_SCRATCH + 4096, 0);
    auto done = co_await xfer_done_events(env, 2);
    for (uint32_t d : done) {
      bool err = (d >> 30) & 1;
      unsigned tag = d & 1023;
      TB_CHECK(tag == (unsigned)tag_good || tag == (unsigned)tag_bad, "done event %08x names no request", d);
      TB_CHECK(err == (tag == (unsigned)tag_bad), "done event %08x: error bit %u for the %s page", d, err,
               tag == (unsigned)tag_bad ? "failing" : "good");
    }
    auto got = env.buf.mem.read(FW_SCRATCH, 4096);
    for (size_t i = 0; i < 4096; i++)
      if (got[i] != good->wdata[i]) {
        fail("image byte %zu is %02x in the buffer, expected %02x", i, got[i], good->wdata[i]);
        break;
      }
    env.host.inject = nullptr;
    co_await complete_admin(env, good, tag_good, ST_OK);
    co_await complete_admin(env, bad, tag_bad, ST_DATA_XFER);
    uint32_t csts = co_await env.bar.read(R_CSTS);
    TB_CHECK(csts == 1, "CSTS %08x after a failed firmware transfer", csts);
  }
  co_await own_mailbox(env, false);
  {
    auto c = env.submit(1, env.make_rw(true, 1, 0, 15));
    co_await env.wait_done(c);
  }
  co_await env.drain();
}

// A failed request keeps its place among the done events when it ends
// before an older request: first a poisoned page behind a held page of the
// same command, then a PRP2 with an offset behind another command's held page
TB_TEST(fw_xfer_error_order) {
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await own_mailbox(env, true);

  // Two requests of one tag, the second page poisoned
  {
    auto c = two_page_download(env);
    uint64_t bad = c->pages[1];
    env.submit(0, c);
    int tag = co_await pop_admin(env);
    if (tag < 0) co_return;
    env.host.inject = [bad](uint64_t a) { return (a & ~4095ull) == bad ? HResp::POISON : HResp::OK; };
    auto done = co_await held_pair(env, c->pages[0], tag, 0, tag, 4096, 1500);
    env.host.inject = nullptr;
    if (done.size() == 2)
      TB_CHECK(done[0] == (1u << 31 | (unsigned)tag) && done[1] == (3u << 30 | (unsigned)tag),
               "done events %08x then %08x, expected the held good page of tag %d first, then the poisoned page",
               done[0], done[1], tag);
    co_await complete_admin(env, c, tag, ST_DATA_XFER);
  }

  // Two tags, the second request failing in PRP translation
  {
    auto good = two_page_download(env), bad = two_page_download(env);
    bad->dw[8] += 0x200;
    auto [tag_good, tag_bad] = co_await submit_two(env, good, bad);
    if (tag_good < 0 || tag_bad < 0) co_return;
    auto done = co_await held_pair(env, good->pages[0], tag_good, 0, tag_bad, 4096, 1500);
    if (done.size() == 2)
      TB_CHECK(done[0] == (1u << 31 | (unsigned)tag_good) && done[1] == (3u << 30 | (unsigned)tag_bad),
               "done events %08x then %08x, expected tag %d without error, then tag %d with error", done[0], done[1],
               tag_good, tag_bad);
    co_await complete_admin(env, good, tag_good, ST_OK);
    co_await complete_admin(env, bad, tag_bad, ST_DATA_XFER);
  }
  co_await own_mailbox(env, false);
  co_await env.drain();
}

// An SQ filled to size minus one and rung once, lap after lap
TB_TEST(sq_full_ring) {
  co_await env.fw_init();
  if (!co_await env.enable()) co_return;
  const unsigned sizes[] = {2, 3, 9, 17, 256};
  for (unsigned q = 1; q <= 5; q++) {
    co_await env.setup_msix(q);
    if (!co_await env.create_cq(q, 300, q)) co_return;
    if (!co_await env.create_sq(q, sizes[q - 1], q)) co_return;
  }
  uint64_t lba = 0;
  for (int lap = 0; lap < 5; lap++) {
    std::vector<CmdP> cmds;
    for (unsigned q = 1; q <= 5; q++) {
      for (unsigned i = 0; i + 1 < sizes[q - 1]; i++) {
        CmdP c = i % 3 ? env.make_flush(1) : env.make_rw(i & 1, 1, lba, 0);
        lba += 8;
        cmds.push_back(env.submit(q, c, false));
      }
      env.ring_sq(q);
    }
    for (auto& c : cmds) co_await env.wait_done(c);
  }
  co_await env.drain();
}

// Writes one namespace table entry from the testbench's copy
static Task<> write_ns(Env& env, unsigned n) {
  co_await env.apb.write(F_NS + 16 * n, (uint32_t)env.ns[n].size);
  co_await env.apb.write(F_NS + 16 * n + 4, (uint32_t)(env.ns[n].size >> 32));
  co_await env.apb.write(F_NS + 16 * n + 8, (env.ns[n].active ? 1 : 0) | (env.ns[n].blk4k ? 2 : 0));
}

// Namespace table entries changed between commands, each change seen by
// the next command. The block size of a namespace is never changed once it
// holds data, because the flash images keep blocks of one size.
TB_TEST(ns_table_live) {
  if (!co_await bringup(env, 1, 64)) co_return;
  struct Step {
    unsigned n;
    bool active, blk4k;
    uint64_t size;
  };
  const Step steps[] = {{2, true, false, 8192},  {2, false, false, 8192},      {2, true, false, 5000},
                        {2, true, false, 1},     {4, true, true, 1ull << 33},  {4, true, true, 5000},
                        {4, false, true, 5000},  {2, true, false, 1ull << 33}};
  for (const Step& st : steps) {
    env.ns[st.n] = {st.active, st.blk4k, st.size};
    co_await write_ns(env, st.n);
    std::vector<CmdP> cmds;
    for (uint64_t lba : {0ull, 4990ull, 5000ull, 8184ull, 8185ull, (1ull << 33) - 8})
      for (bool write : {true, false}) {
        cmds.push_back(env.submit(1, env.make_rw(write, st.n + 1, lba, 7)));
        co_await env.wait_done(cmds.back());
      }
    cmds.push_back(env.submit(1, env.make_write_zeroes(st.n + 1, 0, 0)));
    cmds.push_back(env.submit(1, env.make_flush(st.n + 1)));
    for (auto& c : cmds) co_await env.wait_done(c);
  }
  env.ns[2] = {true, false, 4096};
  co_await write_ns(env, 2);
  env.ns[4] = {};
  co_await write_ns(env, 4);
  co_await env.drain();
}

// A controller reset with the mailbox holding a queued command, a popped
// command with transfer requests waiting on host reads, and a held tag
TB_TEST(reset_mailbox_pending) {
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await own_mailbox(env, true);
  auto aer = env.new_cmd(0x0c);
  env.submit(0, aer);
  int tag_aer = co_await pop_admin(env);
  auto img = two_page_download(env);
  env.submit(0, img);
  int tag_img = co_await pop_admin(env);
  if (tag_aer < 0 || tag_img < 0) co_return;
  co_await env.apb.write(F_MB_HOLD, (uint32_t)tag_aer | 1u << 31);
  auto queued = env.new_cmd(0x0a);
  queued->dw[10] = 0x07;
  env.submit(0, queued);
  uint64_t t0 = env.now;
  uint32_t mb = 0;
  do {
    co_await cycles(20);
    mb = co_await env.apb.read(F_MB_STATUS);
  } while ((mb & 0x7ff) == 0 && env.now - t0 < 20000);
  TB_CHECK(mb == (1u | 1u << 16), "MB_STATUS %08x with one command queued and one tag held", mb);

  // Transfers of the image wait on held host reads when the reset begins
  uint64_t p0 = img->pages[0], p1 = img->pages[1];
  env.host.hold_read = [p0, p1](uint64_t a) { return (a & ~4095ull) == p0 || (a & ~4095ull) == p1; };
  co_await xfer_page(env, tag_img, FW_SCRATCH, 0);
  co_await xfer_page(env, tag_img, FW_SCRATCH + 4096, 4096);
  co_await cycles(300);
  for (auto& c : {aer, img, queued}) c->any_status = true;
  uint32_t cc = co_await env.bar.read(R_CC);
  auto op = env.bar.post(R_CC, cc & ~1u);
  co_await until([op = op.get()] { return op->accepted != 0; });
  co_await cycles(2000);
  env.host.hold_read = nullptr;
  for (;;) {
    uint32_t csts = co_await env.bar.read(R_CSTS);
    if (!(csts & 1)) break;
    if (env.now - op->accepted > 100000) {
      fail("CSTS.RDY still set long after CC.EN cleared");
      co_return;
    }
    co_await cycles(50);
  }
  env.forget_controller_state(false);
  co_await cycles(100);

  // The clear dropped the queue, the held tag and the done events
  mb = co_await env.apb.read(F_MB_STATUS);
  uint32_t pop = co_await env.apb.read(F_MB_POP), done = co_await env.apb.read(F_XFER_DONE);
  TB_CHECK(mb == 0, "MB_STATUS %08x after the controller reset", mb);
  TB_CHECK(!(pop >> 31), "MB_POP %08x after the controller reset", pop);
  TB_CHECK(!(done >> 31), "XFER_DONE %08x after the controller reset", done);
  co_await own_mailbox(env, false);
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await admin_rounds(env, 2);
  {
    auto c = two_page_download(env);
    co_await env.run_admin(c);
  }
  co_await env.drain();
}

// Admin commands while 128 KiB writes hold 60 host reads and the buffer
// write channel is held, so tn_dma takes no data beats
TB_TEST(admin_during_write_hold) {
  if (!co_await bringup(env, 1, 64)) co_return;
  Traffic t;
  t.depth = 8;
  t.count = 24;
  t.write_share = 1.0;
  t.min_blocks = t.max_blocks = 256;
  auto tr = start_traffic(env, t);
  uint64_t t0 = env.now;
  co_await until([&env, t0] { return env.host.reads_outstanding() >= 60 || env.now - t0 > 100000; });
  tr->stop = true;
  env.buf.hold_write = true;
  co_await cycles(300);
  uint64_t worst = 0;
  for (int i = 0; i < 3 && !log().failed; i++) {
    auto c = env.new_cmd(0x0a);
    c->dw[10] = 0x07;
    t0 = env.now;
    env.submit(0, c);
    co_await until([c = c.get(), &env, t0] { return c->done || env.now - t0 > 8000; });
    worst = std::max(worst, env.now - t0);
    TB_CHECK(c->done, "Get Features not complete %llu cycles after submission while buffer writes are held",
             (unsigned long long)(env.now - t0));
    if (!c->done)
      note("admin SQ fetched %llu of %u, APB psel %u penable %u pready %u paddr %04x", (unsigned long long)env.sq[0].fetched,
           env.sq[0].tail, env.top->apb_psel_i, env.top->apb_penable_i, env.top->apb_pready_o, env.top->apb_paddr_i);
  }
  std::printf("FIGURE admin_during_write_hold: Get Features took up to %llu cycles\n", (unsigned long long)worst);
  env.buf.hold_write = false;
  co_await until([tr = tr.get()] { return tr->inflight == 0; });
  co_await env.drain();
}

// SQE window reads while a transfer request waits for room in dispatch behind
// a 1 MiB read that waits for slots, four small reads and a back end that
// holds its responses. The transfer must still move the right page once the
// back end answers.
TB_TEST(sqe_window_over_transfer) {
  if (!co_await bringup(env, 1, 64)) co_return;
  env.be.hold_rsp = true;
  std::vector<CmdP> reads;
  for (unsigned i = 0; i < 5; i++) {
    reads.push_back(env.make_rw(false, 1, 4096ull * i, i == 0 ? 2047 : 7));
    co_await submit_fetched(env, 1, reads.back());
  }
  co_await until([&env] { return env.be.outstanding() >= 128; });
  co_await cycles(500);

  co_await own_mailbox(env, true);
  auto img = two_page_download(env);
  env.submit(0, img);
  int tag = co_await pop_admin(env);
  if (tag < 0) co_return;
  co_await xfer_page(env, (unsigned)tag, FW_SCRATCH, 0);
  co_await cycles(200);

  // Every dword of the entry, twice
  co_await env.apb.write(F_MB_SEL, (uint32_t)tag);
  for (int pass = 0; pass < 2; pass++)
    for (int i = 0; i < 16; i++) {
      auto rd = env.apb.push(false, F_SQE + 4 * i, 0);
      uint64_t t0 = env.now;
      co_await until([r = rd.get(), &env, t0] { return r->done || env.now - t0 > 200; });
      TB_CHECK(rd->done, "SQE window dword %d not answered in 200 cycles", i);
      if (!rd->done) co_return;
      TB_CHECK(rd->rdata == img->dw[i], "SQE window dword %d reads %08x, expected %08x", i, rd->rdata, img->dw[i]);
    }

  env.be.hold_rsp = false;
  for (auto& r : reads) co_await env.wait_done(r);
  co_await xfer_done_events(env, 1);
  auto got = env.buf.mem.read(FW_SCRATCH, 4096);
  for (size_t i = 0; i < 4096; i++)
    if (got[i] != img->wdata[i]) {
      fail("image byte %zu is %02x in the buffer, expected %02x", i, got[i], img->wdata[i]);
      break;
    }
  co_await complete_admin(env, img, (unsigned)tag, ST_OK);
  co_await own_mailbox(env, false);
  co_await env.drain();
}

}  // namespace tb
