// SGL data pointers: layouts, faults, segment read errors and decode rules
#include "tests.h"

namespace tb {

static SglOpts layout(SglOpts::Layout kind, size_t min_block, size_t max_block) {
  SglOpts o;
  o.layout = kind;
  o.min_block = min_block;
  o.max_block = max_block;
  o.psdt = chance(0.5) ? 1 : 2;
  return o;
}

// Largest block of a random layout, from one dword to three pages
static size_t pick_size(unsigned i) {
  static const size_t sizes[] = {4, 16, 64, 512, 1000, 4096, 5000, 12288};
  return sizes[i % 8];
}

// Each segment costs one host round trip, and the walker follows one
// command's list at a time, so tiny blocks on short chains can take millions
// of cycles for a handful of commands. We cut the transfer to about 32
// descriptors per allowed trip and lengthen the chain so that the mean layout
// needs no more than `trips` segment reads and `trips` window refills.
static unsigned fit_trips(SglOpts& o, unsigned nlb, size_t lba_bytes, unsigned trips) {
  if (o.layout == SglOpts::BLOCK) return nlb;
  double mean = (1.0 - o.zero_blocks) * double(o.min_block + o.max_block) / 2.0;
  double descs_per_lba = double(lba_bytes) / std::min(mean, double(lba_bytes));
  unsigned most_lbas = std::max(1u, unsigned(32.0 * trips / descs_per_lba));
  nlb = std::min(nlb, most_lbas - 1);
  unsigned descs = unsigned(double(nlb + 1) * descs_per_lba);
  o.chain_every = std::max(o.chain_every, descs / trips + 2);
  return nlb;
}

// Write with one layout and read back with another, both judged by the model
static Task<> write_read(Env& env, unsigned q, unsigned nsid, uint64_t lba, unsigned nlb, const SglOpts& w,
                         const SglOpts& r) {
  auto wr = env.submit(q, env.make_rw(true, nsid, lba, nlb, w));
  co_await env.wait_done(wr);
  auto rd = env.submit(q, env.make_rw(false, nsid, lba, nlb, r));
  co_await env.wait_done(rd);
}

// Statuses are judged by the scoreboard as well. We check them here too, so
// that a test that lost its command still fails. The SGL descriptor
// statuses and decode failures have DNR set, and Data Transfer Error has it
// clear.
static void expect_status(const CmdP& c, const char* what) {
  TB_CHECK(c->done, "%s: CID %u never completed", what, c->cid);
  TB_CHECK(c->may_end(c->status), "%s: status %03x, expected %03x", what, c->status, c->exp_status);
  if (c->status == ST_DATA_XFER) TB_CHECK(!c->dnr, "%s: Data Transfer Error with DNR set", what);
  if (c->status != ST_OK && c->status != ST_DATA_XFER) TB_CHECK(c->dnr, "%s: status %03x without DNR", what, c->status);
}

TB_TEST(sgl_one_block) {
  if (!co_await bringup(env, 2, 64)) co_return;
  uint64_t lba = 0;
  for (unsigned nlb : {0u, 1u, 7u, 8u, 15u, 63u, 255u, 4095u}) {
    SglOpts o = layout(SglOpts::BLOCK, 0, 0);
    SglOpts back = layout(SglOpts::BLOCK, 0, 0);
    back.any_address = chance(0.5);
    co_await write_read(env, 1 + nlb % 2, 1, lba, nlb, o, back);
    lba += 8192;
  }

  // 4 KiB blocks, and several commands in flight
  std::vector<CmdP> cmds;
  for (unsigned i = 0; i < 12; i++)
    cmds.push_back(env.submit(1 + i % 2, env.make_rw(i < 6, 2, 64 * i, (unsigned)urand(0, 9),
                                                     layout(SglOpts::BLOCK, 0, 0))));
  for (auto& c : cmds) co_await env.wait_done(c);
  for (auto& c : cmds) expect_status(c, "single data block");
  co_await env.drain();
}

TB_TEST(sgl_one_segment) {
  if (!co_await bringup(env, 1, 64)) co_return;
  uint64_t lba = 0;

  // Page-sized blocks on page boundaries, as a host driver lays them out
  for (unsigned nlb : {7u, 15u, 127u, 255u}) {
    SglOpts o = layout(SglOpts::SEGMENT, 4096, 4096);
    o.any_address = false;
    co_await write_read(env, 1, 1, lba, nlb, o, o);
    lba += 4096;
  }

  // Random blocks and segments at any 16-byte address
  for (unsigned i = 0; i < 8; i++) {
    unsigned nlb = (unsigned)urand(0, 255);
    co_await write_read(env, 1, 1, lba, nlb, layout(SglOpts::SEGMENT, 4, 8192),
                        layout(SglOpts::SEGMENT, 512, 16384));
    lba += 4096;
  }
  co_await env.drain();
}

TB_TEST(sgl_chained) {
  if (!co_await bringup(env, 2, 64)) co_return;
  uint64_t lba = 0;

  // Chained every 256 descriptors, up to the 2 MiB limit
  for (unsigned nlb : {2047u, 4095u}) {
    SglOpts o = layout(SglOpts::CHAIN, 4096, 4096);
    o.any_address = chance(0.5);
    co_await write_read(env, 1, 1, lba, nlb, o, o);
    lba += 8192;
  }

  // Short segments, so that one chunk spans several of them
  for (unsigned every : {2u, 3u, 4u, 7u, 16u}) {
    SglOpts o = layout(SglOpts::CHAIN, 4, 6000);
    o.chain_every = every;
    o.last_as_segment = chance(0.5);
    SglOpts r = layout(SglOpts::CHAIN, 256, 3000);
    r.chain_every = (unsigned)urand(2, 9);
    co_await write_read(env, 1 + every % 2, 1, lba, (unsigned)urand(7, 127), o, r);
    lba += 4096;
  }

  // Many chained commands in flight together
  std::vector<CmdP> cmds;
  for (unsigned i = 0; i < 16; i++) {
    SglOpts o = layout(SglOpts::CHAIN, 4, 9000);
    o.chain_every = (unsigned)urand(2, 12);
    o.last_as_segment = chance(0.3);
    cmds.push_back(env.submit(1 + i % 2, env.make_rw(i < 8, 1, 100000 + 4096 * i, (unsigned)urand(0, 255), o)));
  }
  for (auto& c : cmds) co_await env.wait_done(c);
  for (auto& c : cmds) expect_status(c, "chained segments");
  co_await env.drain();
}

// Blocks from one dword to beyond a page, across chunk and page ends, with
// zero-length blocks among them
static Task<> block_sizes(Env& env, unsigned trips) {
  if (!co_await bringup(env, 4, 64)) co_return;
  std::vector<CmdP> cmds;
  for (unsigned round = 0; round < 3; round++) {
    for (unsigned i = 0; i < 16; i++) {
      size_t most = pick_size(i);
      SglOpts o = layout(chance(0.3) ? SglOpts::SEGMENT : SglOpts::CHAIN, 4, most);
      o.chain_every = (unsigned)urand(2, 64);
      o.zero_blocks = 0.1;
      unsigned nsid = chance(0.25) ? 2 : 1;
      unsigned nlb = nsid == 2 ? (unsigned)urand(0, 15) : (unsigned)urand(0, 127);
      if (trips) nlb = fit_trips(o, nlb, nsid == 2 ? 4096 : 512, trips);
      cmds.push_back(env.submit(1 + i % 4, env.make_rw(round != 1, nsid, 256 * i, nlb, o)));
    }
    for (auto& c : cmds) co_await env.wait_done(c);
    for (auto& c : cmds) expect_status(c, "random block sizes");
    cmds.clear();
  }
  co_await env.drain();
}

TB_TEST(sgl_block_sizes) { co_await block_sizes(env, 16); }

// The same lists without the bound on segment reads
TB_TEST(sgl_block_sizes_unbounded) { co_await block_sizes(env, 0); }

// A chunk made of 4-byte blocks, 1,024 records' worth of host segments
TB_TEST(sgl_small_blocks) {
  if (!co_await bringup(env, 1, 64)) co_return;
  SglOpts tiny = layout(SglOpts::SEGMENT, 4, 4);
  co_await write_read(env, 1, 1, 0, 7, tiny, tiny);
  SglOpts small = layout(SglOpts::CHAIN, 4, 64);
  small.chain_every = 256;
  co_await write_read(env, 1, 1, 64, 31, small, tiny);
  co_await write_read(env, 1, 2, 8, 1, tiny, small);
  co_await env.drain();
}

// Lists that describe more than the transfer, with random descriptors past
// the last one needed
TB_TEST(sgl_longer_list) {
  if (!co_await bringup(env, 2, 64)) co_return;
  std::vector<CmdP> cmds;
  for (unsigned i = 0; i < 24; i++) {
    SglOpts o = layout(i % 3 == 0 ? SglOpts::BLOCK : i % 3 == 1 ? SglOpts::SEGMENT : SglOpts::CHAIN, 4, 8192);
    o.chain_every = (unsigned)urand(2, 20);
    o.extra_bytes = 4 * urand(1, 4096);
    o.garbage = o.layout == SglOpts::BLOCK ? 0 : (unsigned)urand(0, 40);
    cmds.push_back(env.submit(1 + i % 2, env.make_rw(i < 12, 1, 512 * i, (unsigned)urand(0, 63), o)));
  }
  for (auto& c : cmds) co_await env.wait_done(c);
  for (auto& c : cmds) expect_status(c, "longer list");
  co_await env.drain();
}

TB_TEST(sgl_dsm) {
  if (!co_await bringup(env, 1, 64)) co_return;
  for (unsigned i = 0; i < 12; i++) {
    SglOpts o = layout(i % 3 == 0 ? SglOpts::BLOCK : i % 3 == 1 ? SglOpts::SEGMENT : SglOpts::CHAIN, 4, 256);
    o.chain_every = (unsigned)urand(2, 8);
    if (i >= 8) {
      o.extra_bytes = 4 * urand(1, 64);
      o.garbage = o.layout == SglOpts::BLOCK ? 0 : (unsigned)urand(1, 8);
    }
    auto c = env.submit(1, env.make_dsm(1, i == 0 ? 255 : (unsigned)urand(0, 255), chance(0.5), o));
    co_await env.wait_done(c);
    expect_status(c, "DSM");
  }
  co_await env.drain();
}

// PRP and SGL commands interleaved on the same queues
static Task<> prp_mix(Env& env, unsigned trips) {
  if (!co_await bringup(env, 4, 32)) co_return;
  auto pool = std::make_shared<LbaPool>(1ull << 22);
  unsigned inflight = 0, sent = 0, sgl = 0;
  std::vector<CmdP> cmds;
  while (sent < 240) {
    unsigned q = (unsigned)urand(1, 4);
    if (inflight >= 24 || env.sq_full(q)) {
      co_await cycles(1);
      continue;
    }
    unsigned blocks = (unsigned)urand(1, 64);
    uint64_t lba = pool->take(blocks);
    bool write = chance(0.5);
    CmdP c;
    if (chance(0.5)) {
      SglOpts o = layout(SglOpts::Layout(urand(0, 2)), 4, pick_size((unsigned)urand(0, 15)));
      o.chain_every = chance(0.5) ? 256 : (unsigned)urand(2, 16);
      o.zero_blocks = chance(0.3) ? 0.1 : 0.0;
      if (chance(0.3)) o.extra_bytes = 4 * urand(1, 2048);
      c = env.make_rw(write, 1, lba, trips ? fit_trips(o, blocks - 1, 512, trips) : blocks - 1, o);
      sgl++;
    } else {
      PrpOpts o;
      o.offset = 4 * (unsigned)urand(0, 1023);
      c = env.make_rw(write, 1, lba, blocks - 1, o);
    }
    c->on_done = [pool, lba, &inflight](Cmd&) {
      pool->give(lba);
      inflight--;
    };
    inflight++;
    sent++;
    cmds.push_back(env.submit(q, c));
    co_await cycles(urand(0, 20));
  }
  co_await until([&inflight] { return inflight == 0; });
  for (auto& c : cmds) expect_status(c, "PRP and SGL mix");
  std::printf("FIGURE sgl_prp_mix: %u commands, %u with an SGL\n", sent, sgl);
  co_await env.drain();
}

TB_TEST(sgl_prp_mix) { co_await prp_mix(env, 8); }

// The same mix without the bound on segment reads
TB_TEST(sgl_prp_mix_unbounded) { co_await prp_mix(env, 0); }

struct FaultCase {
  SglFault fault;
  SglAt at;
  SglOpts::Layout layout;
};

// One faulty command at a time, each followed by a good one
static Task<> fault_cases(Env& env, const std::vector<FaultCase>& cases) {
  static const char* const AT[] = {"SGL1", "first segment", "late segment"};
  uint64_t lba = 0;
  for (const FaultCase& k : cases) {
    for (bool write : {false, true}) {
      SglOpts o = layout(k.layout, 256, 2048);
      o.fault = k.fault;
      o.at = k.at;
      o.chain_every = 4;
      if (k.layout == SglOpts::BLOCK) o.min_block = o.max_block = 0;
      if (chance(0.5) && k.layout != SglOpts::BLOCK && k.fault != SglFault::SHORT && k.fault != SglFault::SEG_IN_LAST)
        o.garbage = 4;
      // Late faults sit in a chunk after the first, so earlier chunks move
      unsigned nlb = k.at == SglAt::LATE ? (unsigned)urand(31, 95) : (unsigned)urand(7, 31);

      // A Segment descriptor fault in the first segment of a chain needs a
      // transfer longer than a whole segment of data blocks. A shorter one
      // may fit in one segment, or end before the descriptor, and the fault
      // then has no place.
      bool pointer = k.fault == SglFault::SEG_ZERO || k.fault == SglFault::SEG_LENGTH ||
                     k.fault == SglFault::SEG_ADDRESS;
      if (pointer && k.at == SglAt::FIRST && k.layout == SglOpts::CHAIN) {
        size_t held = o.chain_every * o.max_block;
        nlb = (unsigned)urand(std::max<size_t>(7, held / env.ns[0].bs()), 31);
      }
      auto c = env.make_rw(write, 1, lba, nlb, o);
      char what[96];
      std::snprintf(what, sizeof what, "%s fault %d in %s", write ? "write" : "read", (int)k.fault, AT[(int)k.at]);
      TB_CHECK(c->sgl_intent != ST_OK, "test bug: %s found no place in its layout", what);
      env.submit(1, c);
      TB_CHECK(c->exp_status == (unsigned)c->sgl_intent, "test bug: %s has expected status %03x", what,
               c->exp_status);
      co_await env.wait_done(c);
      expect_status(c, what);
      TB_CHECK(c->status == (unsigned)c->sgl_intent, "%s: status %03x, expected %03x", what, c->status, c->sgl_intent);

      // The chunks ahead of the one that needs the faulty descriptor are
      // dispatched and finish, so a write has put their data on the media.
      // The chunk the error ends sends no descriptor, and no later one goes.
      size_t before = c->sgl_fault_at / 4096;
      if (c->status == (unsigned)c->sgl_intent && c->alt_status.empty()) {
        TB_CHECK(c->descs == before, "%s: %u chunks dispatched, expected the %zu ahead of the fault", what, c->descs,
                 before);
        unsigned bs = env.ns[0].bs();
        for (size_t i = 0; write && i < 4096 * before; i++)
          if (env.be.block(0, lba + i / bs)[i % bs] != c->wdata[i]) {
            fail("%s: media byte %zu ahead of the fault not written", what, i);
            break;
          }
      }
      if (k.at == SglAt::LATE && !write)
        note("%s: %llu data bytes written before the fault at transfer byte %zu", what,
             (unsigned long long)env.host_bytes_to(*c), c->sgl_fault_at);
      auto good = env.submit(1, env.make_rw(!write, 1, lba + 4096, 7, layout(SglOpts::SEGMENT, 4, 1024)));
      co_await env.wait_done(good);
      expect_status(good, "good command after a fault");
      lba += 128;
    }
  }
}

TB_TEST(sgl_errors) {
  if (!co_await bringup(env, 1, 64)) co_return;
  using F = SglFault;
  using A = SglAt;
  const auto B = SglOpts::BLOCK, S = SglOpts::SEGMENT, C = SglOpts::CHAIN;
  std::vector<FaultCase> cases = {
      {F::TYPE, A::SGL1, B},          {F::TYPE, A::SGL1, S},          {F::TYPE, A::FIRST, S},
      {F::TYPE, A::LATE, C},          {F::SUBTYPE, A::SGL1, B},       {F::SUBTYPE, A::SGL1, C},
      {F::SUBTYPE, A::FIRST, S},      {F::SUBTYPE, A::LATE, C},       {F::NOT_LAST, A::FIRST, S},
      {F::NOT_LAST, A::LATE, C},      {F::SEG_ZERO, A::SGL1, S},      {F::SEG_ZERO, A::FIRST, C},
      {F::SEG_ZERO, A::LATE, C},      {F::SEG_LENGTH, A::SGL1, S},    {F::SEG_LENGTH, A::FIRST, C},
      {F::SEG_LENGTH, A::LATE, C},    {F::SEG_ADDRESS, A::SGL1, C},   {F::SEG_ADDRESS, A::FIRST, C},
      {F::SEG_ADDRESS, A::LATE, C},   {F::SEG_IN_LAST, A::FIRST, S},  {F::SEG_IN_LAST, A::LATE, C},
      {F::DATA_ADDRESS, A::SGL1, B},  {F::DATA_ADDRESS, A::FIRST, S}, {F::DATA_ADDRESS, A::LATE, C},
      {F::DATA_LENGTH, A::SGL1, B},   {F::DATA_LENGTH, A::FIRST, S},  {F::DATA_LENGTH, A::LATE, C},
      {F::SHORT, A::SGL1, B},         {F::SHORT, A::FIRST, S},        {F::SHORT, A::LATE, C},
  };
  co_await fault_cases(env, cases);
  co_await env.drain();
}

TB_TEST(sgl_segment_read_errors) {
  if (!co_await bringup(env, 1, 64)) co_return;
  using F = SglFault;
  using A = SglAt;
  std::vector<FaultCase> cases;
  for (F kind : {F::POISON, F::UR, F::CA})
    for (A at : {A::FIRST, A::LATE}) cases.push_back({kind, at, at == A::FIRST ? SglOpts::SEGMENT : SglOpts::CHAIN});

  // Every beat of the read fails, then only its last beat
  co_await fault_cases(env, cases);
  env.host.inject_beat = [](const HostRead& r) { return (int)r.len; };
  co_await fault_cases(env, cases);
  env.host.inject_beat = nullptr;

  // A failed read that carries no needed descriptor may fail the command or not
  for (unsigned i = 0; i < 6; i++) {
    SglOpts o = layout(SglOpts::SEGMENT, 4096, 4096);
    o.any_address = false;
    o.garbage = 64;
    auto c = env.make_rw(i & 1, 1, 50000 + 64 * i, 15, o);
    uint64_t seg = c->prp1(), last = (seg + c->dw[8] - 16) & ~511ull;
    env.host.bad_blocks[last] = HResp(urand(1, 3));
    env.ref.bad_blocks.insert(last);
    env.submit(1, c);
    TB_CHECK(c->exp_status == ST_OK && c->alt_status == std::set<unsigned>{ST_DATA_XFER},
             "test bug: a failed read of descriptors past the needed ones gives %03x and %zu others", c->exp_status,
             c->alt_status.size());
    co_await env.wait_done(c);
    expect_status(c, "failed read past the needed descriptors");
    note("failed read past the needed descriptors: status %03x", c->status);
  }
  co_await env.drain();
}

// One spoiled SGL command, with the status the table of SGL errors gives
struct OrderCase {
  const char* what;
  unsigned want;
  std::function<void(Env&, Cmd&)> spoil;
};

// Descriptor k of the first segment
static void put_desc(Env& env, const Cmd& c, unsigned k, uint64_t addr, uint32_t len, unsigned id) {
  uint64_t a = c.prp1() + 16 * k;
  env.host.mem.wr64(a, addr);
  env.host.mem.wr32(a + 8, len);
  env.host.mem.wr32(a + 12, id << 24);
}

static void fail_block_of(Env& env, const Cmd& c, unsigned k) {
  uint64_t block = (c.prp1() + 16 * k) & ~511ull;
  env.host.bad_blocks[block] = HResp::POISON;
  env.ref.bad_blocks.insert(block);
}

// A descriptor that fails several checks takes the status of the first, and
// of several faulty descriptors the first in walk order decides. Each case
// spoils a good list after it is built, and the expected status comes from
// the table of SGL errors.
TB_TEST(sgl_check_order) {
  if (!co_await bringup(env, 1, 64)) co_return;
  auto data = [](Env& env, const Cmd& c, unsigned k) {
    uint64_t a = c.prp1() + 16 * k;
    return std::pair{env.host.mem.rd64(a), env.host.mem.rd32(a + 8)};
  };
  const std::vector<OrderCase> cases = {
      {"SGL1 Last Segment of subtype 1 and length 0", ST_SGL_TYPE,
       [](Env&, Cmd& c) {
         c.dw[8] = 0;
         c.dw[9] = (SGL_LAST << 4 | 1) << 24;
       }},
      {"SGL1 of type Eh at an address off 16 bytes", ST_SGL_TYPE,
       [](Env&, Cmd& c) {
         c.dw[6] += 8;
         c.dw[9] = 0xe0u << 24;
       }},
      {"Segment inside a segment, of length 0 at an address off 16 bytes", ST_SGL_COUNT,
       [&](Env& env, Cmd& c) { put_desc(env, c, 0, UNREACHED_SEGMENT + 4, 0, SGL_SEGMENT << 4); }},
      {"Last Segment of subtype 2 inside a segment", ST_SGL_TYPE,
       [&](Env& env, Cmd& c) { put_desc(env, c, 0, UNREACHED_SEGMENT + 1, 6, SGL_LAST << 4 | 2); }},
      {"short first data block, then one of type Fh", ST_SGL_LENGTH,
       [&](Env& env, Cmd& c) {
         auto [a, n] = data(env, c, 0);
         put_desc(env, c, 0, a, n - 2, SGL_DATA << 4);
         put_desc(env, c, 1, data(env, c, 1).first, data(env, c, 1).second, 0xf0);
       }},
      {"first data block of type Fh, then one at an odd address", ST_SGL_TYPE,
       [&](Env& env, Cmd& c) {
         auto [a, n] = data(env, c, 0);
         put_desc(env, c, 0, a, n, 0xf0);
         put_desc(env, c, 1, data(env, c, 1).first + 2, data(env, c, 1).second, SGL_DATA << 4);
       }},
      {"odd data block length, then a failed segment read", ST_SGL_LENGTH,
       [&](Env& env, Cmd& c) {
         auto [a, n] = data(env, c, 1);
         put_desc(env, c, 1, a, n + 1, SGL_DATA << 4);
         fail_block_of(env, c, 100);
       }},
      {"failed segment read, then an odd data block length", ST_DATA_XFER,
       [&](Env& env, Cmd& c) {
         auto [a, n] = data(env, c, 100);
         put_desc(env, c, 100, a, n + 1, SGL_DATA << 4);
         fail_block_of(env, c, 1);
       }},
  };

  // Segments of 128 descriptors, so that descriptor 100 sits in a later 512-byte block
  uint64_t lba = 0;
  for (const OrderCase& k : cases) {
    for (bool write : {false, true}) {
      SglOpts o = layout(SglOpts::SEGMENT, 64, 64);
      auto c = env.make_rw(write, 1, lba, 15, o);
      char what[112];
      std::snprintf(what, sizeof what, "%s %s", write ? "write" : "read", k.what);
      TB_CHECK((c->dw[9] >> 28) == SGL_LAST && c->dw[8] == 128 * 16, "test bug: %s is not built on one segment of 128 descriptors", what);
      k.spoil(env, *c);
      c->sgl_intent = -1;
      env.submit(1, c);
      TB_CHECK(c->exp_status == k.want, "test bug: model gives %03x for %s, the table %03x", c->exp_status, what,
               k.want);
      co_await env.wait_done(c);
      expect_status(c, what);
      TB_CHECK(c->status == k.want, "%s: status %03x, expected %03x", what, c->status, k.want);
      lba += 64;
    }
  }
  co_await env.drain();
}

// Data block lengths with high bits set, and MPTR not zero. Each length is
// at least what the transfer needs, and its bits below the top one describe
// less, so a length field cut short makes the list too short.
TB_TEST(sgl_long_lengths) {
  if (!co_await bringup(env, 1, 64)) co_return;
  uint64_t lba = 0;
  for (unsigned i = 0; i < 24; i++) {
    bool write = i & 1, single = i % 4 < 2;
    unsigned nlb = (unsigned)urand(0, 63);
    SglOpts o = single ? layout(SglOpts::BLOCK, 0, 0) : layout(SglOpts::SEGMENT, 512, 8192);
    auto c = env.make_rw(write, 1, lba, nlb, o);
    unsigned bit = (unsigned)urand(17, 31);
    uint32_t top = 1u << bit;
    if (single) {
      c->dw[8] = top | 4 * (uint32_t)urand(0, (c->len - 1) / 4);
    } else {
      // The data block that holds the last transfer byte
      uint64_t at = 0, a = c->prp1();
      for (;; a += 16) {
        uint32_t n = env.host.mem.rd32(a + 8);
        if (at + n >= c->len) break;
        at += n;
      }
      size_t needed = c->len - at;
      env.host.mem.wr32(a + 8, top | 4 * (uint32_t)urand(0, (needed - 1) / 4));
    }
    c->dw[4] = (uint32_t)urand(0, ~0u);
    c->dw[5] = (uint32_t)urand(0, ~0u);
    char what[80];
    std::snprintf(what, sizeof what, "%s of %zu bytes, length bit %u", write ? "write" : "read", c->len, bit);
    env.submit(1, c);
    TB_CHECK(c->exp_status == ST_OK, "test bug: model gives %03x for %s", c->exp_status, what);
    co_await env.wait_done(c);
    expect_status(c, what);
    lba += 64;
  }
  co_await env.drain();
}

// Segment reads of every layout, on the read IDs kept for SQE and PRP list reads
TB_TEST(sgl_segment_ids) {
  if (!co_await bringup(env, 2, 64)) co_return;
  std::vector<CmdP> cmds;
  for (unsigned i = 0; i < 32; i++) {
    SglOpts o = layout(i % 2 ? SglOpts::SEGMENT : SglOpts::CHAIN, 64, 4096);
    o.chain_every = (unsigned)urand(2, 16);
    cmds.push_back(env.submit(1 + i % 2, env.make_rw(i % 4 < 2, 1, 256 * i, (unsigned)urand(7, 127), o)));
    if (i % 8 == 7)
      for (auto& c : cmds) co_await env.wait_done(c);
  }

  // PRP commands as well, so the kept IDs carry PRP list reads too
  for (unsigned i = 0; i < 8; i++) {
    cmds.push_back(env.submit(1, env.make_rw(i % 2, 1, 16384 + 256 * i, 63)));
    co_await env.wait_done(cmds.back());
  }
  for (auto& c : cmds) {
    co_await env.wait_done(c);
    expect_status(c, "SGL or PRP command");
  }
  co_await env.drain();
}

// PSDT 11b fails decode on every I/O command. Flush and Write Zeroes move no
// data and take PSDT 01b and 10b as 00b.
TB_TEST(sgl_psdt) {
  if (!co_await bringup(env, 1, 64)) co_return;
  std::vector<std::pair<std::string, CmdP>> cases;
  auto with_psdt = [](CmdP c, unsigned psdt) {
    c->dw[0] = (c->dw[0] & ~0xc000u) | psdt << 14;
    return c;
  };
  cases.push_back({"PSDT 11b read", with_psdt(env.make_rw(false, 1, 0, 7), 3)});
  cases.push_back({"PSDT 11b write", with_psdt(env.make_rw(true, 1, 8, 7), 3)});
  cases.push_back({"PSDT 11b DSM", with_psdt(env.make_dsm(1, 3, false), 3)});
  cases.push_back({"PSDT 11b flush", with_psdt(env.make_flush(1), 3)});
  cases.push_back({"PSDT 11b write zeroes", with_psdt(env.make_write_zeroes(1, 16, 7), 3)});
  SglOpts block = layout(SglOpts::BLOCK, 0, 0);
  cases.push_back({"PSDT 11b on an SGL read", with_psdt(env.make_rw(false, 1, 0, 7, block), 3)});
  cases.push_back({"PSDT 01b flush", with_psdt(env.make_flush(1), 1)});
  cases.push_back({"PSDT 10b flush of all", with_psdt(env.make_flush(0xffffffffu), 2)});
  cases.push_back({"PSDT 01b write zeroes", with_psdt(env.make_write_zeroes(1, 32, 15), 1)});
  cases.push_back({"PSDT 10b write zeroes", with_psdt(env.make_write_zeroes(1, 64, 3), 2)});
  // SGL1 of a data block at an odd dword is not a PRP1 offset
  SglOpts odd = block;
  odd.fault = SglFault::DATA_ADDRESS;
  odd.at = SglAt::SGL1;
  cases.push_back({"SGL1 address not dword aligned", env.make_rw(false, 1, 96, 7, odd)});
  const unsigned want[] = {ST_INVALID_FIELD, ST_INVALID_FIELD, ST_INVALID_FIELD, ST_INVALID_FIELD, ST_INVALID_FIELD,
                           ST_INVALID_FIELD, ST_OK,            ST_OK,            ST_OK,            ST_OK,
                           ST_SGL_LENGTH};
  for (size_t i = 0; i < cases.size(); i++) {
    auto& [what, c] = cases[i];
    env.submit(1, c);
    TB_CHECK(c->exp_status == want[i], "test bug: model gives %03x for %s, table says %03x", c->exp_status,
             what.c_str(), want[i]);
    co_await env.wait_done(c);
    expect_status(c, what.c_str());
  }

  // The zeroes read back through an SGL
  auto r = env.submit(1, env.make_rw(false, 1, 32, 15, layout(SglOpts::SEGMENT, 4, 512)));
  co_await env.wait_done(r);
  expect_status(r, "read of write zeroes");
  co_await env.drain();
}

// Admin commands take PRPs only. One with PSDT 01b or 10b completes with
// Invalid Field at decode and never reaches the mailbox.
TB_TEST(sgl_admin_psdt) {
  if (!co_await bringup(env, 1, 64)) co_return;
  env.fw_evt_mask &= ~(1u << EV_ADMIN);
  std::vector<std::pair<std::string, CmdP>> cases;
  for (unsigned psdt : {1u, 2u}) {
    auto id = env.new_cmd(0x06);
    id->c2h = true;
    id->dw[10] = 1;
    env.build_sgl(*id, 4096, layout(SglOpts::BLOCK, 0, 0));
    id->dw[0] = (id->dw[0] & ~0xc000u) | psdt << 14;
    cases.push_back({psdt == 1 ? "Identify, PSDT 01b" : "Identify, PSDT 10b", id});
  }
  auto features = env.new_cmd(0x0a);
  features->dw[0] |= 2u << 14;
  features->dw[10] = 0x07;
  cases.push_back({"Get Features, PSDT 10b", features});
  auto log = env.new_cmd(0x02);
  log->c2h = true;
  log->dw[10] = 0x01 | 127u << 16;
  env.build_sgl(*log, 512, layout(SglOpts::SEGMENT, 4, 512));
  cases.push_back({"Get Log Page, PSDT 01b", log});
  auto cq = env.new_cmd(0x05);
  cq->dw[0] |= 1u << 14;
  cq->dw[6] = (uint32_t)(CQ_REGION + (5ull << 24));
  cq->dw[7] = (uint32_t)((CQ_REGION + (5ull << 24)) >> 32);
  cq->dw[10] = 5 | 15u << 16;
  cq->dw[11] = 1;
  cases.push_back({"Create I/O CQ, PSDT 01b", cq});

  for (auto& [what, c] : cases) {
    co_await env.run_admin(c);
    expect_status(c, what.c_str());
    TB_CHECK(c->status == ST_INVALID_FIELD, "%s: status %03x", what.c_str(), c->status);
    TB_CHECK(env.host_bytes_to(*c) == 0, "%s: %llu bytes written to the host", what.c_str(),
             (unsigned long long)env.host_bytes_to(*c));
    uint32_t pop = co_await env.apb.read(F_MB_POP);
    TB_CHECK(!(pop >> 31), "%s reached the mailbox as tag %u", what.c_str(), pop & 1023);
  }

  // The mailbox still answers, through firmware
  env.fw_evt_mask |= 1u << EV_ADMIN;
  co_await env.apb.write(F_EVT_STATUS, 1u << EV_ADMIN);
  auto id = env.new_cmd(0x06);
  id->c2h = true;
  id->dw[10] = 1;
  env.build_prp(*id, 4096, PrpOpts{});
  co_await env.run_admin(id);
  expect_status(id, "Identify with PRPs");
  co_await env.drain();
}

TB_TEST(sgl_support_reg) {
  if (!co_await bringup(env, 1, 64)) co_return;
  constexpr uint32_t SGL_SUPPORT = 0x00040002;
  uint32_t v = co_await env.apb.read(F_SGL_SUPPORT);
  TB_CHECK(v == SGL_SUPPORT, "SGL_SUPPORT reads %08x, expected %08x", v, SGL_SUPPORT);
  co_await env.drain();
}

}  // namespace tb
