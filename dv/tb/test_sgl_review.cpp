// SGL cases from the design review, and resets and Abort in the middle of an SGL walk
#include "sgl_shapes.h"

namespace tb {

// Clean SGL reads and writes of mixed shapes after a fault or a reset,
// on queue 1
static Task<> sgl_afterwards(Env& env, uint64_t lba, unsigned count) {
  std::vector<CmdP> cmds;
  for (unsigned i = 0; i < count; i++) {
    unsigned nlb = urand(0, 63);
    size_t len = 512ull * (nlb + 1);
    SglShape s;
    switch (i % 4) {
      case 0:
        s = random_blocks(len, 4, 4096);
        break;
      case 1:
        s = even_blocks(len, 64);
        s.gap = 64;
        break;
      case 2:
        s = page_blocks(len);
        break;
      default:
        s = random_blocks(len, 4, 600);
        s.chain = 8;
        break;
    }
    s.psdt = 1 + i % 2;
    cmds.push_back(env.submit(1, sgl_rw(env, i % 3 == 1, 1, lba + 64ull * i, nlb, s)));
  }
  for (auto& c : cmds) co_await env.wait_done(c);
}

// DR-15. 128 KiB reads, each with one chunk made of 1,024 four-byte data
// blocks, beside 128 KiB reads whose chunks are nine data blocks each (five
// records a chunk). The back end answers in any order. A four-byte data
// block costs one host write of its own, since blocks are kept apart.
TB_TEST(sgl_review_tiny_blocks) {
  if (!co_await bringup(env, 2, 64)) co_return;
  env.be.lat_min = 20;
  env.be.lat_max = 3000;
  const unsigned total = 12, depth = 6;
  auto tiny_writes = std::make_shared<uint64_t>(0);
  auto tiny_pages = std::make_shared<std::set<uint64_t>>();
  auto scoreboard_write = env.host.on_write;
  env.host.on_write = [scoreboard_write, tiny_writes, tiny_pages](const HostWrite& w) {
    scoreboard_write(w);
    if (tiny_pages->count(w.addr & ~4095ull)) (*tiny_writes)++;
  };

  std::vector<CmdP> cmds;
  unsigned tiny_cmds = 0;
  for (unsigned i = 0; i < total; i++) {
    co_await until([&env, &cmds, depth] {
      unsigned open = 0;
      for (auto& c : cmds) open += !c->done;
      return open < depth;
    });
    SglShape s;
    if (i % 2 == 0) {
      unsigned chunk = urand(0, 31);
      s = tiny_chunk(128 * 1024, chunk, 1024);
      s.gap = 4;
      tiny_cmds++;
    } else {
      s = nine_per_chunk(128 * 1024);
      s.gap = 32;
    }
    SglPlace place;
    auto c = sgl_rw(env, false, 1, 256ull * i, 255, s, &place);
    if (i % 2 == 0)
      for (auto& [addr, len] : place.blocks)
        if (len == 4) tiny_pages->insert(addr & ~4095ull);
    cmds.push_back(env.submit(1 + i % 2, c));
  }
  for (auto& c : cmds) co_await env.wait_done(c);
  env.host.on_write = scoreboard_write;

  std::printf("FIGURE sgl_tiny_blocks %u reads with a chunk of 1024 four-byte blocks, %llu host writes to them\n",
              tiny_cmds, (unsigned long long)*tiny_writes);
  TB_CHECK(*tiny_writes == 1024ull * tiny_cmds, "%llu host writes to the four-byte blocks of %u chunks, expected %llu",
           (unsigned long long)*tiny_writes, tiny_cmds, 1024ull * tiny_cmds);
  co_await env.drain();
}

// DR-16. An 8 KiB command whose SGL1 names a first segment of a 2 KiB and a
// 1 KiB data block and a Segment descriptor. The first segment starts 32
// bytes before a 512-byte boundary, so it takes two reads and the Segment
// descriptor comes in the second. The next segment holds a 1 KiB and a
// 4 KiB data block, which end the list. Chunk 0 is then the two blocks of the first
// segment and the first 1 KiB of the last segment, and its first piece is
// dispatched while the last segment is still out.
enum LateFault { LATE_POISON, LATE_BAD_DESC, LATE_ABRUPT };
static const char* const LATE_NAMES[] = {"poisoned segment read", "bad descriptor", "abrupt shutdown"};

static Task<> late_fault(Env& env, LateFault kind, bool write) {
  if (!co_await bringup(env, 2, 64)) co_return;
  const char* what = LATE_NAMES[kind];
  SglShape s;
  s.blocks = {2048, 1024, 1024, 4096};
  s.segments = {2, 2};
  s.first_offset = 480;
  s.last_as_segment = true;
  if (kind == LATE_BAD_DESC) s.bad_block = 2;
  SglPlace place;
  auto c = sgl_rw(env, write, 1, 4096, 15, s, &place);
  TB_CHECK(place.segments.size() == 2 && place.segments[0].second == 48 && place.segments[1].second == 32,
           "test bug: SGL shape has %zu segments", place.segments.size());
  uint64_t first = place.segments[0].first, last = place.segments[1].first;
  uint64_t first_block = place.blocks[0].first;

  // The read held back: the last segment, or for the shutdown the second
  // read of the first segment, so that the last segment is never asked for
  // before host reads stop
  uint64_t held_at = kind == LATE_ABRUPT ? first + 32 : last;
  auto held = std::make_shared<bool>(true);
  env.host.hold_read = [held, held_at](uint64_t a) { return *held && a == held_at; };
  if (kind == LATE_POISON) {
    env.host.bad_blocks[last & ~511ull] = HResp::POISON;
    env.ref.bad_blocks.insert(last & ~511ull);
  }
  auto seen = std::make_shared<std::map<uint64_t, uint64_t>>();
  auto back = std::make_shared<std::map<uint64_t, uint64_t>>();
  auto scoreboard_ar = env.host.on_ar;
  auto scoreboard_rdone = env.host.on_rdone;
  env.host.on_ar = [&env, scoreboard_ar, seen](const HostRead& r) {
    scoreboard_ar(r);
    seen->emplace(r.addr, env.now);
  };
  env.host.on_rdone = [&env, scoreboard_rdone, back](const HostRead& r) {
    scoreboard_rdone(r);
    back->emplace(r.addr, env.now);
  };

  // The model knows the poison and the bad descriptor, but not the shutdown
  env.submit(1, c);
  unsigned expect = kind == LATE_POISON ? ST_DATA_XFER : kind == LATE_BAD_DESC ? ST_SGL_TYPE : ST_OK;
  TB_CHECK(c->exp_status == expect && c->alt_status.empty(), "%s: model expects %03x, the specification %03x", what,
           c->exp_status, expect);
  if (kind == LATE_ABRUPT) c->exp_status = ST_INTERNAL;

  // Both reads of the first segment out, one of them back, and for a write
  // the data reads of the first piece issued
  uint64_t t0 = env.now;
  co_await until([&env, seen = seen.get(), back = back.get(), first, held_at, t0] {
    uint64_t other = held_at == first + 32 ? first : first + 32;
    return (seen->count(held_at) && back->count(other) && back->count(first)) || env.now - t0 > 30000;
  });
  TB_CHECK(seen->count(held_at), "%s: segment read at %" PRIx64 " not issued", what, held_at);
  if (write) {
    co_await until(
        [&env, seen = seen.get(), first_block, t0] { return seen->count(first_block) || env.now - t0 > 30000; });
    TB_CHECK(seen->count(first_block), "%s: no data read of the first piece of the write", what);
  }
  co_await cycles(2000);
  TB_CHECK(!c->done, "%s: command complete with the segment read at %" PRIx64 " held", what, held_at);

  if (kind == LATE_ABRUPT) {
    uint32_t cc = co_await env.bar.read(R_CC);
    uint64_t stop = co_await write_cc(env, (cc & ~(3u << 14)) | 2u << 14);
    env.host.stop_reads_from(stop);
    co_await cycles(200);
  }
  *held = false;
  co_await env.wait_done(c);
  TB_CHECK(kind != LATE_ABRUPT || !seen->count(last), "%s: last segment read after host reads stopped", what);
  // A faulty descriptor stops the data of its chunk. After the shutdown the
  // pieces already dispatched may or may not move, which the specification
  // leaves open.
  TB_CHECK(write || kind == LATE_ABRUPT || env.host_bytes_to(*c) == 0,
           "%s: %llu bytes of the failed chunk written to the host", what, (unsigned long long)env.host_bytes_to(*c));
  TB_CHECK(c->dnr == (kind == LATE_BAD_DESC), "%s: status %03x with DNR %u", what, c->status, c->dnr);
  env.host.hold_read = nullptr;
  env.host.on_ar = scoreboard_ar;
  env.host.on_rdone = scoreboard_rdone;

  if (kind == LATE_ABRUPT) {
    if (!co_await shutdown_complete(env, 100000, what)) co_return;
    if (!co_await env.disable()) co_return;
    env.host.allow_reads();
    if (!co_await bringup(env, 2, 64)) co_return;
  }

  // Later commands move data, the same shape among them
  std::vector<CmdP> later;
  for (unsigned i = 0; i < 4; i++) {
    SglShape again = s;
    again.bad_block = -1;
    later.push_back(env.submit(2, sgl_rw(env, i % 2 == 0, 1, 8192 + 64ull * i, 15, again)));
  }
  for (auto& l : later) co_await env.wait_done(l);
  co_await sgl_afterwards(env, 16384, 16);
  co_await env.drain();
}

TB_TEST(sgl_review_late_poison_read) { co_await late_fault(env, LATE_POISON, false); }
TB_TEST(sgl_review_late_poison_write) { co_await late_fault(env, LATE_POISON, true); }
TB_TEST(sgl_review_late_bad_desc_read) { co_await late_fault(env, LATE_BAD_DESC, false); }
TB_TEST(sgl_review_late_bad_desc_write) { co_await late_fault(env, LATE_BAD_DESC, true); }
TB_TEST(sgl_review_late_abrupt_read) { co_await late_fault(env, LATE_ABRUPT, false); }
TB_TEST(sgl_review_late_abrupt_write) { co_await late_fault(env, LATE_ABRUPT, true); }

// Pool pieces that a chunk of n data blocks of one size takes beyond its
// first, with two host segments a record
static unsigned pool_pieces(unsigned blocks) { return (blocks + 1) / 2 - 1; }

// DR-17. 4 KiB reads of four 1 KiB or sixteen 256-byte data blocks, three
// in four failed by the back end with a media error, so no move frees their
// pool pieces. The pieces of the failed chunks (2,400) add up to several
// times the pool, and the clean reads among and after them must still move
// data.
TB_TEST(sgl_review_pool_media) {
  if (!co_await bringup(env, 2, 64)) co_return;
  const unsigned total = 640, depth = 32;
  unsigned issued = 0, failed_pieces = 0, failed = 0;
  auto open = std::make_shared<unsigned>(0);
  std::vector<CmdP> cmds;
  while (issued < total && !log().failed) {
    if (*open >= depth) {
      co_await cycles(1);
      continue;
    }
    unsigned q = 1 + issued % 2;
    if (env.sq_full(q)) {
      co_await cycles(1);
      continue;
    }
    bool small = issued % 2;
    SglShape s = even_blocks(4096, small ? 256 : 1024);
    s.gap = 16;
    uint64_t lba = 8ull * issued;
    if (issued % 4 != 2) {
      env.be.media_err.insert({0, lba + urand(0, 7)});
      failed_pieces += pool_pieces(s.blocks.size());
      failed++;
    }
    auto c = sgl_rw(env, false, 1, lba, 7, s);
    c->on_done = [open](Cmd&) { (*open)--; };
    (*open)++;
    cmds.push_back(env.submit(q, c));
    issued++;
    co_await cycles(urand(0, 8));
  }
  for (auto& c : cmds) co_await env.wait_done(c);
  std::printf("FIGURE sgl_pool_media %u reads, %u failed by the back end holding %u pool pieces\n", total, failed,
              failed_pieces);
  TB_CHECK(failed_pieces >= 3 * 512, "test bug: only %u pool pieces failed", failed_pieces);
  env.be.media_err.clear();
  co_await sgl_afterwards(env, 1ull << 16, 48);
  co_await env.drain();
}

// DR-17 with Abort. A 64 KiB read of sixteen 256-byte data blocks a chunk,
// whose first eight chunks are described by the first segment. The second
// segment is held at the host, the back end holds the answers of the first
// eight chunks, and an Abort is armed. Once the second segment comes, the
// next chunk is checked and matches, so the eight chunks are cancelled with
// their pieces in the pool. 24 rounds cancel 1,344 pieces.
TB_TEST(sgl_review_pool_abort) {
  if (!co_await bringup(env, 1, 64)) co_return;
  const unsigned rounds = 24;
  unsigned pieces = 0;
  for (unsigned r = 0; r < rounds && !log().failed; r++) {
    uint64_t lba = 1024ull * r;
    SglShape s = even_blocks(64 * 1024, 256);
    s.gap = 16;
    s.chain = 129;
    SglPlace place;
    auto target = sgl_rw(env, false, 1, lba, 127, s, &place);
    TB_CHECK(place.segments.size() == 2, "test bug: %zu segments", place.segments.size());
    uint64_t second = place.segments[1].first, second_end = second + place.segments[1].second;
    auto held = std::make_shared<bool>(true);
    env.host.hold_read = [held, second, second_end](uint64_t a) { return *held && a >= second && a < second_end; };
    env.be.hold_if = [lba](const BeDesc& d) { return !d.cancelled && d.ns == 0 && d.lba >= lba && d.lba < lba + 128; };

    env.submit(1, target);
    uint64_t t0 = env.now;
    co_await until([&env, target = target.get(), t0] { return target->descs >= 8 || env.now - t0 > 60000; });
    co_await cycles(2000);
    TB_CHECK(target->descs == 8, "round %u: %u chunks dispatched ahead of the held segment, expected 8", r,
             target->descs);
    pieces += 8 * pool_pieces(16);

    auto a = submit_abort(env, target);
    co_await cycles(5000);
    TB_CHECK(!target->done, "round %u: aborted read complete with its second segment held", r);
    *held = false;
    co_await env.wait_done(target);
    co_await env.wait_done(a);
    TB_CHECK(target->descs == 8, "round %u: %u chunks dispatched, expected 8", r, target->descs);
    env.host.hold_read = nullptr;
    env.be.hold_if = nullptr;
  }
  std::printf("FIGURE sgl_pool_abort %u rounds, %u pool pieces cancelled\n", rounds, pieces);
  TB_CHECK(env.evt_count[EV_ABORT_CLOSED] >= rounds, "%llu Abort slots closed in %u rounds",
           (unsigned long long)env.evt_count[EV_ABORT_CLOSED], rounds);
  co_await sgl_afterwards(env, 1ull << 16, 48);
  co_await env.drain();
}

enum WalkStop { WALK_CC, WALK_FLR, WALK_ABRUPT };
static const char* const WALK_NAMES[] = {"controller reset", "FLR", "abrupt shutdown"};

// Starts a controller reset, an FLR or an abrupt shutdown, and tells the
// host model that reads stop in the cycle it begins
static Task<> stop_now(Env& env, WalkStop kind) {
  if (kind == WALK_FLR) {
    env.top->flr_req_i = 1;
    env.host.stop_reads_from(env.now + 1);
    co_return;
  }
  uint32_t cc = co_await env.bar.read(R_CC);
  uint64_t stop = co_await write_cc(env, kind == WALK_CC ? cc & ~1u : (cc & ~(3u << 14)) | 2u << 14);
  env.host.stop_reads_from(stop);
}

// Back-end descriptors taken since a reset was started. A controller reset
// has begun by the B response of its CC write, and only a descriptor shown
// then may still be taken. An FLR begins a cycle after flr_req_i is raised,
// so one more may be taken before it.
static void check_late_descs(Env& env, WalkStop kind, uint64_t before, const char* what) {
  uint64_t late = env.be.descs - before, limit = kind == WALK_FLR ? 2 : 1;
  TB_CHECK(late <= limit, "%s: %llu back-end descriptors taken after it started, limit %llu", what,
           (unsigned long long)late, (unsigned long long)limit);
}

// DR-18. Reads of 16 KiB, each chunk sixty-four 64-byte data blocks (31
// pool pieces), while the back end holds every answer that is not
// cancelled. The pieces fill the pool and a further piece waits, then a
// controller reset or an FLR arrives.
static Task<> reset_pool_full(Env& env, bool flr) {
  if (!co_await bringup(env, 1, 64)) co_return;
  const char* what = flr ? "FLR" : "controller reset";
  env.be.hold_if = [](const BeDesc& d) { return !d.cancelled; };
  const unsigned count = 6, chunks = 4 * count;
  for (unsigned i = 0; i < count; i++) {
    SglShape s = even_blocks(16384, 64);
    s.gap = 64;
    env.submit(1, sgl_rw(env, false, 1, 64ull * i, 31, s));
  }
  uint64_t last = 0, steady = env.now;
  while (env.now - steady < 4000) {
    co_await cycles(100);
    if (env.be.descs != last) {
      last = env.be.descs;
      steady = env.now;
    }
  }
  std::printf("FIGURE sgl_reset_pool_full %u of %u read chunks at the back end before the %s\n",
              (unsigned)env.be.descs, chunks, what);
  TB_CHECK(env.be.descs < chunks, "all %u chunks reached the back end, so the pool never filled", chunks);
  any_status_all(env);

  env.fw_auto_ack_reset = false;
  WalkStop kind = flr ? WALK_FLR : WALK_CC;
  co_await stop_now(env, kind);
  uint64_t descs = env.be.descs;
  if (!co_await reset_quiet(env, what, 200000)) co_return;
  check_late_descs(env, kind, descs, what);
  env.fw_auto_ack_reset = true;
  env.be.hold_if = nullptr;
  if (!co_await reset_done(env, flr, 2000)) co_return;
  env.host.allow_reads();

  if (!co_await bringup(env, 1, 64)) co_return;
  std::vector<CmdP> again;
  for (unsigned i = 0; i < count; i++) {
    SglShape s = even_blocks(16384, 64);
    s.gap = 64;
    again.push_back(env.submit(1, sgl_rw(env, false, 1, 4096 + 64ull * i, 31, s)));
  }
  for (auto& c : again) co_await env.wait_done(c);
  co_await sgl_afterwards(env, 1ull << 16, 24);
  co_await env.drain();
}

TB_TEST(sgl_review_reset_pool_full) { co_await reset_pool_full(env, false); }
TB_TEST(sgl_review_flr_pool_full) { co_await reset_pool_full(env, true); }

// DR-19. Reads and writes whose SGL is segments of 32 descriptors, each
// segment one 512-byte read, every data block its own size and place. The
// host serves the newest read first, so the 16 beats of a segment read
// mostly come back to back.
TB_TEST(sgl_review_segment_beats) {
  if (!co_await bringup(env, 2, 64)) co_return;
  env.host.r_newest_first = true;

  // Reads in flight by ID, and how the beats of each segment read came
  struct Beats {
    std::map<unsigned, std::deque<std::pair<bool, unsigned>>> open;  // segment read, beats
    unsigned id = ~0u, run = 0;
    uint64_t at = 0, reads = 0, long_reads = 0, back_to_back = 0;
  };
  auto beats = std::make_shared<Beats>();
  auto scoreboard_ar = env.host.on_ar;
  env.host.on_ar = [scoreboard_ar, beats](const HostRead& r) {
    scoreboard_ar(r);
    beats->open[r.id].push_back({is_sgl_segment(r.addr), r.len + 1});
  };
  env.each_cycle = [&env, beats] {
    Vtn_top* t = env.top;
    if (!(t->m_host_rvalid_i && t->m_host_rready_o)) return;
    auto it = beats->open.find(t->m_host_rid_i);
    if (it == beats->open.end() || it->second.empty()) return;
    beats->run = t->m_host_rid_i == beats->id && env.now == beats->at + 1 ? beats->run + 1 : 1;
    beats->id = t->m_host_rid_i;
    beats->at = env.now;
    if (!t->m_host_rlast_i) return;
    auto [segment, length] = it->second.front();
    it->second.pop_front();
    if (!segment) return;
    beats->reads++;
    if (length >= 8) beats->long_reads++;
    if (length >= 8 && beats->run == length) beats->back_to_back++;
  };

  std::vector<CmdP> cmds;
  for (unsigned i = 0; i < 32; i++) {
    unsigned nlb = urand(63, 255);
    SglShape s = random_blocks(512ull * (nlb + 1), 4, 1024);
    s.chain = 32;
    s.gap = 16;
    cmds.push_back(env.submit(1 + i % 2, sgl_rw(env, i % 4 == 3, 1, 256ull * i, nlb, s)));
    if (i % 8 == 7)
      co_await until([&cmds] {
        for (auto& c : cmds)
          if (!c->done) return false;
        return true;
      });
  }
  for (auto& c : cmds) co_await env.wait_done(c);
  env.each_cycle = nullptr;
  env.host.on_ar = scoreboard_ar;
  std::printf("FIGURE sgl_segment_beats %llu segment reads, %llu of 8 to 16 beats, %llu of those back to back\n",
              (unsigned long long)beats->reads, (unsigned long long)beats->long_reads,
              (unsigned long long)beats->back_to_back);
  TB_CHECK(beats->back_to_back >= 50, "only %llu segment reads of 8 beats or more came back to back",
           (unsigned long long)beats->back_to_back);
  co_await env.drain();
}

// Resets, an abrupt shutdown and Abort while 2 MiB commands walk SGLs of
// chained segments of eight descriptors under a slow host

static SglShape walk_shape() {
  SglShape s = random_blocks(2u << 20, 512, 8192);
  s.chain = 8;
  s.gap = 16;
  return s;
}

static Task<> walk_round(Env& env, WalkStop kind, unsigned round) {
  if (!co_await bringup(env, 2, 64)) co_return;
  const char* what = WALK_NAMES[kind];
  env.host.lat_min = 1500;
  env.host.lat_max = 3000;
  env.fw_auto_ack_reset = false;

  auto segment_reads = std::make_shared<uint64_t>(0);
  auto scoreboard_ar = env.host.on_ar;
  env.host.on_ar = [scoreboard_ar, segment_reads](const HostRead& r) {
    scoreboard_ar(r);
    if (is_sgl_segment(r.addr)) (*segment_reads)++;
  };
  std::vector<CmdP> cmds;
  for (unsigned i = 0; i < 6; i++)
    cmds.push_back(env.submit(1 + i % 2, sgl_rw(env, i % 3 == 2, 1, 4096ull * (i + 8 * round), 4095, walk_shape())));
  co_await until([segment_reads = segment_reads.get()] { return *segment_reads >= 12; });
  co_await cycles(urand(0, 2500));
  uint64_t before = *segment_reads;
  unsigned open = 0;
  for (auto& c : cmds) open += !c->done;
  TB_CHECK(open == cmds.size(), "%s: %u of %zu commands done before it, walks too short", what,
           (unsigned)(cmds.size() - open), cmds.size());
  any_status_all(env);
  // After an abrupt shutdown a command ends well, with Internal Error where a
  // read never came, or with the back end's answer to a cancelled chunk
  if (kind == WALK_ABRUPT)
    for (auto& c : cmds)
      c->on_done = [what, cancelled = env.be.cancel_status](Cmd& d) {
        TB_CHECK(d.status == ST_OK || d.status == ST_INTERNAL || d.status == cancelled,
                 "%s: CID %u completed with %03x", what, d.cid, d.status);
      };

  co_await stop_now(env, kind);
  uint64_t descs = env.be.descs;
  note("%s in round %u after %llu segment reads, %zu host reads open", what, round, (unsigned long long)before,
       env.host.reads_outstanding());

  if (kind == WALK_ABRUPT) {
    if (!co_await shutdown_complete(env, 200000, what)) co_return;
    for (auto& c : cmds) TB_CHECK(c->done, "%s: CID %u not complete when the shutdown was", what, c->cid);
    uint32_t cc = co_await env.bar.read(R_CC);
    env.bar.post(R_CC, cc & ~1u);
  }
  if (!co_await reset_quiet(env, what)) co_return;
  if (kind != WALK_ABRUPT) check_late_descs(env, kind, descs, what);
  co_await reset_done(env, kind == WALK_FLR);
  env.host.on_ar = scoreboard_ar;
  env.host.allow_reads();
  env.fw_auto_ack_reset = true;
  env.host.lat_min = 200;
  env.host.lat_max = 1000;
}

static Task<> walk_case(Env& env, WalkStop kind) {
  for (unsigned round = 0; round < 2 && !log().failed; round++) co_await walk_round(env, kind, round);
  if (log().failed) co_return;
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await sgl_afterwards(env, 1ull << 20, 16);
  co_await env.drain();
}

TB_TEST(sgl_walk_reset) { co_await walk_case(env, WALK_CC); }
TB_TEST(sgl_walk_flr) { co_await walk_case(env, WALK_FLR); }
TB_TEST(sgl_walk_abrupt) { co_await walk_case(env, WALK_ABRUPT); }

// Abort of a 2 MiB read and a 2 MiB write while their SGL walks are still
// reading segments. The next chunk checked matches, so each completes with
// Command Abort Requested and the slot closes as aborted.
TB_TEST(sgl_walk_abort) {
  if (!co_await bringup(env, 1, 64)) co_return;
  env.host.lat_min = 1500;
  env.host.lat_max = 3000;
  auto segment_reads = std::make_shared<uint64_t>(0);
  auto scoreboard_ar = env.host.on_ar;
  env.host.on_ar = [scoreboard_ar, segment_reads](const HostRead& r) {
    scoreboard_ar(r);
    if (is_sgl_segment(r.addr)) (*segment_reads)++;
  };
  for (bool write : {false, true}) {
    uint64_t from = *segment_reads;
    auto target = env.submit(1, sgl_rw(env, write, 1, write ? 8192 : 0, 4095, walk_shape()));
    co_await until([segment_reads = segment_reads.get(), from] { return *segment_reads >= from + 8; });
    co_await cycles(urand(0, 2000));
    TB_CHECK(!target->done, "%s complete before its Abort", write ? "write" : "read");
    auto a = submit_abort(env, target);
    co_await env.wait_done(target);
    co_await env.wait_done(a);
    std::printf("FIGURE sgl_walk_abort %s: %u chunks dispatched, %llu segment reads\n", write ? "write" : "read",
                target->descs, (unsigned long long)(*segment_reads - from));
    TB_CHECK(target->descs < 512, "%s: all 512 chunks dispatched before the Abort matched", write ? "write" : "read");
  }
  env.host.on_ar = scoreboard_ar;
  env.host.lat_min = 200;
  env.host.lat_max = 1000;
  TB_CHECK(env.evt_count[EV_ABORT_CLOSED] >= 2, "%llu Abort slots closed",
           (unsigned long long)env.evt_count[EV_ABORT_CLOSED]);
  co_await sgl_afterwards(env, 1ull << 20, 16);
  co_await env.drain();
}

// A 12 KiB read whose last chunk is four 1 KiB blocks, two in each of two
// segments, so the chunk's second piece waits for the second segment read. A controller reset
// then closes that chunk part way in, and the closed chunk's drop, with the
// two chunks before it, makes up the full chunk count before the trimming
// STOP arrives with the same count. The command must still ask for its
// completion once.
TB_TEST(sgl_reset_last_chunk) {
  if (!co_await bringup(env, 1, 64)) co_return;
  env.host.lat_min = env.host.lat_max = 3000;
  env.fw_auto_ack_reset = false;

  // One read of each segment, the second issued once the first is back
  SglShape s;
  s.blocks = {4096, 4096, 1024, 1024, 1024, 1024};
  s.segments = {4, 2};
  auto c = env.submit(1, sgl_rw(env, false, 1, 0, 23, s));
  auto segment_reads = [&env] { return env.host.reads_outstanding(is_sgl_segment); };
  co_await until([&segment_reads] { return segment_reads() > 0; });
  co_await until([&segment_reads] { return segment_reads() == 0; });
  co_await until([&segment_reads] { return segment_reads() > 0; });
  co_await cycles(urand(500, 1500));
  TB_CHECK(!c->done, "test bug: the read completed before the reset");
  any_status_all(env);

  co_await stop_now(env, WALK_CC);
  if (!co_await reset_quiet(env, "controller reset")) co_return;
  co_await reset_done(env, false);
  env.host.allow_reads();
  if (!co_await bringup(env, 1, 64)) co_return;
  co_await sgl_afterwards(env, 1ull << 16, 8);
  co_await env.drain();
}

}  // namespace tb
