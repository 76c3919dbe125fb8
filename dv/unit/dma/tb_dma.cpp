// tn_dma unit testbench
#include <algorithm>

#include "Vtn_dma.h"
#include "tb.h"

static const Layout L_CHUNK{{"slot", 7}, {"tag", 10}, {"chunk", 9}, {"h2c", 1},  {"a0", 64},    {"l0", 13},
                            {"a1", 64},  {"l1", 13},  {"buf", 40},  {"more", 1}, {"status", 15}};
static const Layout L_EVT{{"slot", 7}, {"h2c", 1}, {"status", 15}, {"drop", 1}};
static const Layout L_HRD{{"addr", 64}, {"len", 4}, {"ctx", 16}};
static const Layout L_HRDB{{"data", 256}, {"ctx", 16}, {"last", 1}, {"resp", 2}};
static const Layout L_HWR{{"addr", 64}, {"len", 4}};
static const Layout L_HWRB{{"data", 256}, {"strb", 32}, {"last", 1}};

constexpr unsigned NUM_SLOTS = 128;
constexpr unsigned HOST_RIDS = 64;
constexpr unsigned POOL_ENTRIES = 512;
constexpr uint64_t PAGE = 4096;
constexpr uint64_t SLOT_BASE = 0x2000000000ull;
constexpr int HRESP_OK = 0, HRESP_POISON = 1, HRESP_UR = 2, HRESP_CA = 3;
constexpr int SC_INTERNAL_ERROR = 0x06;
constexpr unsigned SGL_LENGTH_INVALID = 0x400f;  // 0/0Fh with DNR, as a closing piece carries it

static uint8_t host_byte(uint64_t addr) {
  uint64_t x = (addr + 0x1234) * 0x9e3779b97f4a7c15ull;
  return uint8_t((x >> 29) ^ (x >> 47));
}

// ------------------------------------------------------------------
// Chunks as tn_cmd sends them
// ------------------------------------------------------------------
struct Seg {
  uint64_t addr = 0;
  unsigned len = 0;
};

struct Chunk {
  unsigned slot = 0;
  bool h2c = true;
  uint64_t buf = 0;
  std::vector<Seg> segs;                // host segments in chunk order
  std::vector<unsigned> piece_segs;     // segments of each piece, in order
  std::vector<unsigned> start;          // chunk byte of each segment
  std::vector<uint64_t> pages;          // host pages the segments touch
  unsigned close_status = 0;            // a closing piece follows the others
  bool drop = false;                    // c2h: dropped instead of moved
  size_t next_piece = 0;
  unsigned pool_entries = 0;            // pool entries the chunk may hold
  bool dead = false;                    // c2h: a piece was taken while moves were stopped
  bool drop_sent = false;
  uint64_t go_at = 0;  // earliest dgo
  bool taken = false, entered = false, going = false, done = false;
  bool read_error = false, buffer_error = false;
  bool after_stop = false;       // running or taken once moves stopped
  bool after_read_stop = false;  // running or taken once host reads stopped
  bool taken_after_read_stop = false;
  unsigned status = 0;
  std::vector<uint8_t> data;  // c2h: slot contents placed by the back end

  size_t pieces() const { return piece_segs.size() + (close_status ? 1 : 0); }
  unsigned total() const { return segs.empty() ? 0 : start.back() + segs.back().len; }

  void finish() {
    start.clear();
    pages.clear();
    unsigned at = 0;
    for (const auto& sg : segs) {
      start.push_back(at);
      at += sg.len;
      for (uint64_t pg = sg.addr >> 12; sg.len && pg <= (sg.addr + sg.len - 1) >> 12; pg++) pages.push_back(pg);
    }
    std::sort(pages.begin(), pages.end());
  }

  // Segment holding byte i of the chunk
  size_t seg_of(unsigned i) const {
    return size_t(std::upper_bound(start.begin(), start.end(), i) - start.begin()) - 1;
  }
  // Host address of byte i of the chunk
  uint64_t host_addr(unsigned i) const {
    size_t k = seg_of(i);
    return segs[k].addr + (i - start[k]);
  }
  // Chunk byte at host address a, or -1
  long index_of(uint64_t a) const {
    if (!std::binary_search(pages.begin(), pages.end(), a >> 12)) return -1;
    for (size_t k = 0; k < segs.size(); k++)
      if (a >= segs[k].addr && a < segs[k].addr + segs[k].len) return long(start[k] + (a - segs[k].addr));
    return -1;
  }
  bool covers_host(uint64_t a) const { return index_of(a) >= 0; }
};

struct HostRead {
  uint64_t addr = 0;
  unsigned len = 0, ctx = 0, sent = 0;
  uint64_t due = 0;
  int chunk = -1;
  int bad_beat = -1, error = HRESP_OK;
  bool one_bad = false;  // only bad_beat is bad, as from one poisoned completion
};

struct BufWrite {
  unsigned id = 0, len = 0, beats = 0;
  uint64_t addr = 0;
  std::vector<std::pair<std::vector<uint8_t>, uint32_t>> w;
};

struct BufRead {
  uint64_t addr = 0;
  unsigned len = 0, sent = 0;
  uint64_t due = 0;
  int bad_beat = -1;
};

struct PendingB {
  unsigned id = 0;
  uint64_t due = 0, seq = 0;
  bool error = false;
  std::vector<int> chunks;
};

struct HostWrite {
  uint64_t addr = 0;
  unsigned len = 0, beats = 0;
};

// A chunk placed by the test instead of at random
struct Shape {
  unsigned host_off = 0, buf_off = 0, len = 0;
};

struct Bench {
  Run& run;
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vtn_dma> dut;

  std::vector<Chunk> chunks;
  std::vector<int> slot_owner;  // chunk holding each slot, or -1
  uint64_t next_page = 1;

  // Traffic shape
  int to_send = 0;
  int h2c_percent = 50, fw_percent = 30, chunk_percent = 50;
  int piece_percent = 0, close_percent = 0, drop_percent = 0, pair_percent = 70;
  unsigned max_block = 4096;
  unsigned min_len = 4, max_len = 4096;
  int host_offset = -1;  // PRP1 offset of I/O chunks, or -1 for a random one
  int min_latency = 10, max_latency = 200;
  int ready_percent = 100;  // every ready the unit sees
  int read_error_percent = 0, b_error_percent = 0, r_error_percent = 0;
  int max_go_delay = 20;
  int beat_percent = 80;
  bool round_robin = false;     // host beats of the due reads in turn, one each
  bool pairs = false;           // hrd taken two at a time, the next pair once both are done
  bool bad_in_middle = false;   // errors only on a beat with good beats on both sides
  std::deque<Shape> shapes;
  uint64_t beats_taken = 0, host_beats_written = 0;
  uint64_t two_beat_bursts = 0, lane_switches = 0, bad_interleaved = 0, beat_offers = 0;
  int last_ctx = -1;
  bool gate = false;
  uint64_t gated_cycles = 0;

  // Channel state
  int dmac_on = -1;
  std::deque<int> go_wait;
  int dgo_on = -1;
  std::map<unsigned, HostRead> host_reads;
  int hrdb_on = -1;
  std::deque<BufWrite> buf_aws;  // AW order
  std::vector<std::pair<std::vector<uint8_t>, uint32_t>> w_open;
  std::deque<std::vector<std::pair<std::vector<uint8_t>, uint32_t>>> w_bursts;
  std::vector<PendingB> pending_b;
  int b_on = -1;
  uint64_t b_seq = 0;
  std::deque<BufRead> buf_reads;
  std::map<uint64_t, uint8_t> buf_mem;
  std::map<uint64_t, int> buf_chunk;  // buffer byte written by which chunk
  std::deque<HostWrite> host_writes;
  std::map<uint64_t, uint8_t> host_mem;
  std::map<uint64_t, int> host_count;

  bool hrd_en = true, move_en = true, clear_now = false;
  bool stopped = false;
  unsigned aw_after_stop = 0, hwr_after_stop = 0, hrd_after_stop = 0;
  bool stall_hwr = false;
  bool hold_devt = false;
  bool dgo_at_once = false;  // every dgo must be taken in its first cycle
  bool hold_go = false;      // no new dgo
  uint64_t dgos_held = 0;

  // Piece pool entries in use. The unit frees an entry as its piece is walked, after the dgo and
  // before the event, so pool_held (freed at the event) is an upper bound and pool_low (freed at
  // the dgo) a lower one.
  unsigned pool_held = 0, pool_low = 0, max_pool_low = 0;
  uint64_t pieces_taken = 0, pool_waits = 0, full_pool_waits = 0, drops_done = 0, closed_done = 0;
  uint64_t page_crossings = 0;
  unsigned piece_wait = 0;

  // A valid the unit raises stays up with its payload until taken
  struct Held {
    bool on = false;
    std::vector<uint32_t> payload;
  };
  std::map<std::string, Held> held;

  void hold_check(const char* name, bool valid, bool ready, const std::vector<uint32_t>& payload) {
    Held& h = held[name];
    if (h.on) CHECK(run, valid && payload == h.payload, "%s dropped or changed before it was taken", name);
    h.on = valid && !ready;
    h.payload = payload;
  }

  Bench(Run& r, int argc, char** argv) : run(r), slot_owner(NUM_SLOTS, -1) {
    ctx = make_context(run, argc, argv);
    dut = std::make_unique<Vtn_dma>(ctx.get());
    reset();
  }

  void drive_idle() {
    dut->clr_i = dut->ret_i = 0;
    dut->hrd_en_i = dut->move_en_i = 1;
    dut->dmac_valid_i = dut->dgo_valid_i = dut->hrdb_valid_i = 0;
    dut->devt_ready_i = dut->hrd_ready_i = dut->hwr_ready_i = dut->hwrb_ready_i = 0;
    dut->m_buf_awready_i = dut->m_buf_wready_i = dut->m_buf_arready_i = 0;
    dut->m_buf_bvalid_i = dut->m_buf_rvalid_i = 0;
  }

  void reset() {
    drive_idle();
    pulse_reset(*dut);
  }

  bool ready() { return run.chance(ready_percent); }

  // ----------------------------------------------------------------
  // Chunk source
  // ----------------------------------------------------------------
  int free_slot() {
    std::vector<unsigned> free;
    for (unsigned s = 0; s < NUM_SLOTS; s++)
      if (slot_owner[s] < 0) free.push_back(s);
    if (free.empty()) return -1;
    return int(free[run.rand() % free.size()]);
  }

  uint64_t new_page() {
    uint64_t page = ((run.rand() & 0x3fffull) << 36) | (next_page << 12);
    next_page++;
    return page;
  }

  Chunk make_chunk(unsigned slot, bool h2c) {
    Chunk c;
    c.slot = slot;
    c.h2c = h2c;
    if (!shapes.empty()) {
      const Shape sh = shapes.front();
      shapes.pop_front();
      c.buf = SLOT_BASE + uint64_t(slot) * PAGE + sh.buf_off;
      prp_segments(c, sh.host_off, sh.len);
      return c;
    }
    bool fw = run.chance(fw_percent);
    unsigned total = 4 * unsigned(run.range(min_len / 4, max_len / 4));
    unsigned buf_off = 0;
    if (fw) {
      buf_off = 4 * unsigned(run.range(0, (PAGE - total) / 4));
    }
    unsigned host_off = host_offset >= 0 && !fw ? unsigned(host_offset) : 4 * unsigned(run.range(0, PAGE / 4 - 1));
    c.buf = SLOT_BASE + uint64_t(slot) * PAGE + buf_off;
    if (!fw && run.chance(piece_percent)) {
      sgl_segments(c, total);
      if (run.chance(close_percent)) {
        // Cut the chunk short after a random number of its pieces
        size_t keep = size_t(run.range(1, c.piece_segs.size()));
        size_t segs = 0;
        for (size_t k = 0; k < keep; k++) segs += c.piece_segs[k];
        c.piece_segs.resize(keep);
        c.segs.resize(segs);
        c.close_status = SGL_LENGTH_INVALID;
        c.finish();
      }
    } else {
      prp_segments(c, host_off, total);
    }
    if (!h2c && (c.close_status || run.chance(drop_percent))) c.drop = true;
    return c;
  }

  // One piece of one or two segments, the second at the start of a page
  void prp_segments(Chunk& c, unsigned host_off, unsigned total) {
    unsigned first = std::min<unsigned>(total, unsigned(PAGE - host_off));
    c.segs.push_back({new_page() + host_off, first});
    if (total > first) c.segs.push_back({new_page(), total - first});
    c.piece_segs.push_back(unsigned(c.segs.size()));
    c.finish();
  }

  // Data blocks of random dword lengths, each at any dword of its own two pages, so a block may
  // cross a page. Pieces carry one or two segments each.
  void sgl_segments(Chunk& c, unsigned total) {
    unsigned left = total;
    while (left) {
      unsigned most = std::min(left, max_block) / 4;
      unsigned len = 4 * unsigned(run.range(1, most));
      uint64_t base = new_page();
      next_page++;
      c.segs.push_back({base + 4 * run.range(0, PAGE / 4 - 1), len});
      if ((c.segs.back().addr & (PAGE - 1)) + len > PAGE) page_crossings++;
      left -= len;
    }
    for (size_t k = 0; k < c.segs.size();) {
      unsigned n = (k + 1 < c.segs.size() && run.chance(pair_percent)) ? 2 : 1;
      c.piece_segs.push_back(n);
      k += n;
    }
    // The pool holds the pieces of one chunk only if they carry two segments where they can
    if (!c.h2c && c.piece_segs.size() > POOL_ENTRIES) {
      c.piece_segs.assign(c.segs.size() / 2, 2);
      if (c.segs.size() % 2) c.piece_segs.push_back(1);
    }
    c.finish();
  }

  void offer_chunk() {
    if (dmac_on >= 0 || !move_en || to_send == 0 || !run.chance(chunk_percent)) return;
    int s = free_slot();
    if (s < 0) return;
    chunks.push_back(make_chunk(unsigned(s), run.chance(h2c_percent)));
    dmac_on = int(chunks.size()) - 1;
    slot_owner[size_t(s)] = dmac_on;
    if (to_send > 0) to_send--;
  }

  // First segment of the piece being offered, and the chunk bytes before it
  size_t piece_first_seg = 0;
  unsigned piece_offset = 0;

  bool piece_more(const Chunk& c) const { return c.next_piece + 1 < c.pieces(); }
  bool piece_closing(const Chunk& c) const { return c.next_piece == c.piece_segs.size(); }

  void drive_dmac() {
    dut->dmac_valid_i = dmac_on >= 0;
    if (dmac_on < 0) return;
    const Chunk& c = chunks[size_t(dmac_on)];
    Bits b(L_CHUNK.width);
    b.set(L_CHUNK, "slot", c.slot);
    b.set(L_CHUNK, "tag", c.slot * 7 % 1024);
    b.set(L_CHUNK, "chunk", 0);
    b.set(L_CHUNK, "h2c", c.h2c);
    b.set(L_CHUNK, "buf", c.buf + piece_offset);
    b.set(L_CHUNK, "more", piece_more(c));
    if (piece_closing(c)) {
      b.set(L_CHUNK, "status", c.close_status);
    } else {
      unsigned n = c.piece_segs[c.next_piece];
      const Seg& s0 = c.segs[piece_first_seg];
      b.set(L_CHUNK, "a0", s0.addr);
      b.set(L_CHUNK, "l0", s0.len);
      if (n == 2) {
        b.set(L_CHUNK, "a1", c.segs[piece_first_seg + 1].addr);
        b.set(L_CHUNK, "l1", c.segs[piece_first_seg + 1].len);
      }
    }
    to_port(dut->dmac_i, b);
  }

  void on_dmac() {
    Chunk& c = chunks[size_t(dmac_on)];
    if (!c.taken) {
      c.taken = true;
      if (!hrd_en && c.h2c) c.after_read_stop = c.taken_after_read_stop = true;
      if (c.h2c)
        for (uint64_t a = c.buf; a < c.buf + c.total(); a++) buf_chunk.erase(a);
    }
    if (!move_en && c.h2c) c.after_stop = true;
    if (!c.h2c && !move_en) c.dead = true;
    if (!c.h2c && !c.dead && c.next_piece > 0) {
      c.pool_entries++;
      pool_held++;
      pool_low++;
      max_pool_low = std::max(max_pool_low, pool_low);
    }
    if (!piece_closing(c)) {
      for (unsigned k = 0; k < c.piece_segs[c.next_piece]; k++) piece_offset += c.segs[piece_first_seg + k].len;
      piece_first_seg += c.piece_segs[c.next_piece];
    }
    pieces_taken++;
    c.next_piece++;
    run.progress();
    if (c.next_piece < c.pieces()) return;

    c.entered = true;
    piece_first_seg = 0;
    piece_offset = 0;
    if (!c.h2c && !c.dead) {
      // The back end fills the slot before tn_cmd sends dgo
      c.data.resize(c.total());
      for (auto& d : c.data) d = uint8_t(run.rand());
      for (unsigned i = 0; i < c.total(); i++) buf_mem[c.buf + i] = c.data[i];
      c.go_at = run.cycle + 1 + run.range(0, uint64_t(max_go_delay));
      go_wait.push_back(dmac_on);
    }
    dmac_on = -1;
  }

  void drive_dgo() {
    // Back-end responses come in any order, and so do the moves they start
    if (dgo_on < 0 && !go_wait.empty() && !hold_go) {
      size_t i = run.rand() % go_wait.size();
      if (chunks[size_t(go_wait[i])].go_at <= run.cycle) {
        dgo_on = go_wait[i];
        go_wait.erase(go_wait.begin() + long(i));
      }
    }
    dut->dgo_valid_i = dgo_on >= 0;
    if (dgo_on >= 0) dut->dgo_i = uint8_t(chunks[size_t(dgo_on)].slot << 1 | chunks[size_t(dgo_on)].drop);
  }

  // ----------------------------------------------------------------
  // Host reads, as tn_hif delivers them
  // ----------------------------------------------------------------
  int chunk_of_host(uint64_t a, bool h2c) {
    for (size_t i = 0; i < chunks.size(); i++) {
      const Chunk& c = chunks[i];
      if (c.h2c == h2c && c.taken && !c.done && c.covers_host(a)) return int(i);
    }
    return -1;
  }

  void on_hrd(const Bits& b) {
    HostRead r;
    r.addr = b.get(L_HRD, "addr");
    r.len = unsigned(b.get(L_HRD, "len"));
    r.ctx = unsigned(b.get(L_HRD, "ctx"));
    r.due = run.cycle + run.range(uint64_t(min_latency), uint64_t(max_latency));
    if (stopped) hrd_after_stop++;
    CHECK(run, r.ctx < HOST_RIDS, "read ctx %u beyond the 64 trackers", r.ctx);
    CHECK(run, !host_reads.count(r.ctx), "read ctx %u reused while open", r.ctx);
    CHECK(run, ((r.addr >> 5) & 15) + r.len < 16, "read at %llx len %u crosses a 512-byte block",
          (unsigned long long)r.addr, r.len);
    r.chunk = chunk_of_host(r.addr, true);
    CHECK(run, r.chunk >= 0, "read at %llx is in no h2c chunk", (unsigned long long)r.addr);
    if (r.chunk >= 0)
      CHECK(run, !chunks[size_t(r.chunk)].taken_after_read_stop, "read for slot %u, taken after host reads stopped",
            chunks[size_t(r.chunk)].slot);
    bool may_fail = !bad_in_middle || r.len >= 2;
    if (r.chunk >= 0 && read_error_percent && may_fail && run.chance(read_error_percent)) {
      r.bad_beat = bad_in_middle ? int(run.range(1, r.len - 1)) : int(run.range(0, r.len));
      r.error = int(run.range(HRESP_POISON, HRESP_CA));
      r.one_bad = bad_in_middle ? run.chance(75) : run.chance(50);
      chunks[size_t(r.chunk)].read_error = true;
    }
    host_reads[r.ctx] = r;
    run.progress();
  }

  // Lanes by which a read's bytes move from host to buffer
  unsigned read_rotation(const HostRead& r) const {
    const Chunk& c = chunks[size_t(r.chunk)];
    return unsigned((c.buf + uint64_t(c.index_of(r.addr)) - r.addr) & 31);
  }

  void drive_hrdb() {
    if (hrdb_on < 0) {
      std::vector<unsigned> due;
      for (const auto& kv : host_reads)
        if (kv.second.due <= run.cycle) due.push_back(kv.first);
      if (!due.empty() && run.chance(beat_percent)) {
        hrdb_on = int(due[run.rand() % due.size()]);
        if (round_robin) {
          auto next = std::find_if(due.begin(), due.end(), [&](unsigned ctx) { return int(ctx) > last_ctx; });
          hrdb_on = int(next == due.end() ? due.front() : *next);
        }
      }
    }
    dut->hrdb_valid_i = hrdb_on >= 0;
    if (hrdb_on < 0) return;
    const HostRead& r = host_reads[unsigned(hrdb_on)];
    Bits b(L_HRDB.width);
    uint64_t base = (r.addr & ~31ull) + 32ull * r.sent;
    // A bad beat carries inverted data, so a write of it shows in the buffer
    bool bad = r.bad_beat >= 0 && (r.one_bad ? int(r.sent) == r.bad_beat : int(r.sent) >= r.bad_beat);
    for (int lane = 0; lane < 32; lane++) {
      uint8_t d = host_byte(base + unsigned(lane));
      b.set(8 * lane + L_HRDB.at("data").first, 8, bad ? uint8_t(~d) : d);
    }
    b.set(L_HRDB, "ctx", r.ctx);
    b.set(L_HRDB, "last", r.sent == r.len);
    b.set(L_HRDB, "resp", bad ? unsigned(r.error) : 0u);
    to_port(dut->hrdb_i, b);
  }

  void on_hrdb() {
    HostRead& r = host_reads[unsigned(hrdb_on)];
    // A beat that follows an open read of another rotation, and a bad beat among open reads
    auto last = host_reads.find(unsigned(last_ctx));
    bool other_open = last_ctx != hrdb_on && last != host_reads.end();
    if (other_open && r.chunk >= 0 && last->second.chunk >= 0 && read_rotation(r) != read_rotation(last->second))
      lane_switches++;
    bool bad = r.bad_beat >= 0 && (r.one_bad ? int(r.sent) == r.bad_beat : int(r.sent) >= r.bad_beat);
    if (bad && other_open) bad_interleaved++;
    last_ctx = hrdb_on;
    r.sent++;
    beats_taken++;
    if (r.sent > r.len) host_reads.erase(unsigned(hrdb_on));
    hrdb_on = -1;
    run.progress();
  }

  // ----------------------------------------------------------------
  // Buffer slave
  // ----------------------------------------------------------------
  void on_aw(unsigned id, uint64_t addr, unsigned len, unsigned size, unsigned burst) {
    if (stopped) aw_after_stop++;
    CHECK(run, size == 5 && burst == 1, "buffer AW size %u burst %u", size, burst);
    CHECK(run, (addr & 31) == 0, "buffer AW at %llx is not beat aligned", (unsigned long long)addr);
    CHECK(run, len < 16 && (addr >> 12) == ((addr + 32ull * len) >> 12), "buffer AW at %llx len %u crosses a slot",
          (unsigned long long)addr, len);
    BufWrite w;
    w.id = id;
    w.addr = addr;
    w.len = len;
    buf_aws.push_back(w);
    if (len == 1) two_beat_bursts++;
    run.progress();
    try_finish_writes();
  }

  // W beats may arrive ahead of their AW, and follow AW order
  void on_w(const std::vector<uint8_t>& data, uint32_t strb, bool last) {
    w_open.push_back({data, strb});
    if (last) {
      w_bursts.push_back(w_open);
      w_open.clear();
    }
    run.progress();
    try_finish_writes();
  }

  // A burst whose AW and last W beat are both in is written and gets its B later
  void try_finish_writes() {
    while (!buf_aws.empty() && !w_bursts.empty()) {
      BufWrite& w = buf_aws.front();
      w.w = w_bursts.front();
      w_bursts.pop_front();
      w.beats = unsigned(w.w.size());
      CHECK(run, w.beats == w.len + 1, "buffer burst at %llx has %u W beats for len %u",
            (unsigned long long)w.addr, w.beats, w.len);
      PendingB pb;
      pb.id = w.id;
      pb.due = run.cycle + run.range(1, 30);
      pb.seq = b_seq++;
      pb.error = b_error_percent && run.chance(b_error_percent);
      for (unsigned i = 0; i < w.w.size(); i++) {
        uint64_t base = w.addr + 32ull * i;
        for (unsigned lane = 0; lane < 32; lane++) {
          if (!((w.w[i].second >> lane) & 1)) continue;
          uint64_t a = base + lane;
          int owner = -1;
          for (size_t k = 0; k < chunks.size(); k++) {
            const Chunk& c = chunks[k];
            if (c.h2c && c.taken && !c.done && a >= c.buf && a < c.buf + c.total()) owner = int(k);
          }
          if (owner < 0) {
            run.error("buffer byte %llx written outside every h2c chunk", (unsigned long long)a);
            continue;
          }
          auto before = buf_chunk.find(a);
          if (before != buf_chunk.end() && before->second == owner)
            run.error("buffer byte %llx written twice by slot %u", (unsigned long long)a, chunks[size_t(owner)].slot);
          buf_mem[a] = w.w[i].first[lane];
          buf_chunk[a] = owner;
          if (std::find(pb.chunks.begin(), pb.chunks.end(), owner) == pb.chunks.end()) pb.chunks.push_back(owner);
        }
      }
      if (pb.error)
        for (int k : pb.chunks) chunks[size_t(k)].buffer_error = true;
      pending_b.push_back(pb);
      buf_aws.pop_front();
    }
  }

  void drive_b() {
    if (b_on < 0) {
      std::vector<int> due;
      for (size_t i = 0; i < pending_b.size(); i++) {
        const PendingB& p = pending_b[i];
        if (p.due > run.cycle) continue;
        bool oldest = true;
        for (const auto& q : pending_b)
          if (q.id == p.id && q.seq < p.seq) oldest = false;
        if (oldest) due.push_back(int(i));
      }
      if (!due.empty()) b_on = due[run.rand() % due.size()];
    }
    dut->m_buf_bvalid_i = b_on >= 0;
    if (b_on < 0) return;
    dut->m_buf_bid_i = uint8_t(pending_b[size_t(b_on)].id);
    dut->m_buf_bresp_i = pending_b[size_t(b_on)].error ? 2 : 0;
  }

  void on_b() {
    pending_b.erase(pending_b.begin() + b_on);
    b_on = -1;
    run.progress();
  }

  void on_ar(unsigned id, uint64_t addr, unsigned len, unsigned size, unsigned burst) {
    CHECK(run, size == 5 && burst == 1 && id == 0, "buffer AR id %u size %u burst %u", id, size, burst);
    CHECK(run, (addr & 31) == 0, "buffer AR at %llx is not beat aligned", (unsigned long long)addr);
    CHECK(run, len < 16 && (addr >> 12) == ((addr + 32ull * len) >> 12), "buffer AR at %llx len %u crosses a slot",
          (unsigned long long)addr, len);
    BufRead r;
    r.addr = addr;
    r.len = len;
    r.due = run.cycle + run.range(1, 20);
    if (r_error_percent && run.chance(r_error_percent)) r.bad_beat = int(run.range(0, len));
    buf_reads.push_back(r);
    run.progress();
  }

  uint8_t buf_byte(uint64_t a) {
    auto it = buf_mem.find(a);
    return it == buf_mem.end() ? uint8_t(a * 131 + 7) : it->second;
  }

  void drive_r() {
    bool on = !buf_reads.empty() && buf_reads.front().due <= run.cycle;
    dut->m_buf_rvalid_i = on;
    if (!on) return;
    const BufRead& r = buf_reads.front();
    Bits d(256);
    for (unsigned lane = 0; lane < 32; lane++) d.set(8 * int(lane), 8, buf_byte(r.addr + 32ull * r.sent + lane));
    to_port(dut->m_buf_rdata_i, d);
    dut->m_buf_rid_i = 0;
    dut->m_buf_rlast_i = r.sent == r.len;
    dut->m_buf_rresp_i = r.bad_beat >= 0 && int(r.sent) == r.bad_beat ? 2 : 0;
  }

  void on_r() {
    BufRead& r = buf_reads.front();
    if (r.bad_beat >= 0 && int(r.sent) == r.bad_beat) {
      // Every c2h chunk that uses this slot beat fails
      for (auto& c : chunks) {
        if (c.h2c || !c.going || c.done) continue;
        uint64_t beat = r.addr + 32ull * r.sent;
        if (beat + 32 > c.buf && beat < c.buf + c.total()) c.buffer_error = true;
      }
    }
    r.sent++;
    if (r.sent > r.len) buf_reads.pop_front();
    run.progress();
  }

  // ----------------------------------------------------------------
  // Host writes, as tn_hif takes them
  // ----------------------------------------------------------------
  void on_hwr(const Bits& b) {
    HostWrite w;
    w.addr = b.get(L_HWR, "addr");
    w.len = unsigned(b.get(L_HWR, "len"));
    if (stopped) hwr_after_stop++;
    CHECK(run, (w.addr & 4095) + 32ull * w.len < 4096 + (w.addr & 31), "host write at %llx len %u crosses 4 KiB",
          (unsigned long long)w.addr, w.len);
    CHECK(run, w.len < 8, "host write of %u beats", w.len + 1);
    host_writes.push_back(w);
    run.progress();
  }

  void on_hwrb(const Bits& b) {
    if (host_writes.empty()) {
      run.error("host write beat without a request");
      return;
    }
    HostWrite& w = host_writes.front();
    uint64_t base = (w.addr & ~31ull) + 32ull * w.beats;
    uint32_t strb = uint32_t(b.get(L_HWRB, "strb"));
    CHECK(run, b.get(L_HWRB, "last") == (w.beats == w.len), "host write beat %u of %u: last wrong", w.beats, w.len + 1);
    if (w.beats == 0) CHECK(run, (strb & ((1u << (w.addr & 31)) - 1)) == 0, "strobe below the write address");
    for (unsigned lane = 0; lane < 32; lane++) {
      if (!((strb >> lane) & 1)) continue;
      uint64_t a = base + lane;
      // Beats may follow the event of their chunk, and host pages are never reused
      int k = -1;
      for (size_t i = 0; i < chunks.size(); i++)
        if (!chunks[i].h2c && chunks[i].going && chunks[i].covers_host(a)) k = int(i);
      if (k < 0) {
        run.error("host byte %llx written outside every running c2h chunk", (unsigned long long)a);
        continue;
      }
      host_mem[a] = uint8_t(b.get(L_HWRB.at("data").first + 8 * int(lane), 8));
      host_count[a]++;
    }
    w.beats++;
    host_beats_written++;
    if (w.beats > w.len) host_writes.pop_front();
    run.progress();
  }

  // ----------------------------------------------------------------
  // Events
  // ----------------------------------------------------------------
  void on_devt(uint32_t v) {
    Bits b(L_EVT.width);
    b.word[0] = v;
    unsigned slot = unsigned(b.get(L_EVT, "slot"));
    bool h2c = b.get(L_EVT, "h2c");
    bool drop = b.get(L_EVT, "drop");
    Status st = Status::from(b.get(L_EVT, "status"));
    if (slot >= NUM_SLOTS || slot_owner[slot] < 0) {
      run.error("event for slot %u, which has no chunk", slot);
      return;
    }
    int k = slot_owner[slot];
    Chunk& c = chunks[size_t(k)];
    if (c.h2c != h2c || !c.entered || (!h2c && !c.going && !c.drop_sent) || drop != c.drop_sent) {
      run.error("event for slot %u (h2c %d, drop %d) does not match its chunk", slot, int(h2c), int(drop));
      return;
    }
    if (!c.h2c) pool_held -= c.pool_entries;
    if (drop) {
      c.done = true;
      slot_owner[slot] = -1;
      drops_done++;
      run.progress();
      return;
    }
    // h2c: every read returned and every buffer write answered. c2h: every buffer read returned.
    if (c.h2c) {
      for (const auto& kv : host_reads)
        CHECK(run, kv.second.chunk != k, "slot %u: event with host read ctx %u still open", slot, kv.first);
      for (const auto& pb : pending_b)
        CHECK(run, std::find(pb.chunks.begin(), pb.chunks.end(), k) == pb.chunks.end(),
              "slot %u: event before the B response of its write", slot);
    } else {
      for (const auto& r : buf_reads)
        CHECK(run, (r.addr >> 12) != (c.buf >> 12), "slot %u: event with a buffer read still open", slot);
    }
    c.done = true;
    c.status = unsigned(st.raw());
    slot_owner[slot] = -1;
    run.progress();

    // Status: a read error gives Data Transfer Error and a buffer error Internal Error. With both,
    // the first decides, so either is allowed.
    bool xfer = st.sct == 0 && st.sc == SC_DATA_XFER_ERROR;
    bool internal = st.sct == 0 && st.sc == SC_INTERNAL_ERROR;
    if (c.taken_after_read_stop) {
      CHECK(run, internal, "slot %u taken after host reads stopped: status %x, expected Internal Error", slot,
            unsigned(st.raw()));
      return;
    }
    bool closed = c.close_status && unsigned(st.raw()) == c.close_status;
    if (c.after_stop || c.after_read_stop) {
      CHECK(run, st.ok() || xfer || internal || closed, "slot %u after the stop: status %x", slot,
            unsigned(st.raw()));
      // Beats dropped once moves stop leave the data incomplete, whatever the status
      if (c.h2c && st.ok() && !c.after_stop) check_h2c_data(k);
      return;
    }
    if (c.h2c && c.close_status) {
      // The closing piece's status, unless an error of an earlier piece came first
      CHECK(run, closed || (c.read_error && xfer) || (c.buffer_error && internal),
            "slot %u closed with %x: status %x", slot, c.close_status, unsigned(st.raw()));
      closed_done++;
    } else if (c.h2c && c.read_error && c.buffer_error) {
      CHECK(run, xfer || internal, "slot %u: status %x, expected an error", slot, unsigned(st.raw()));
    } else if (c.h2c && c.read_error) {
      CHECK(run, xfer, "slot %u: status %x, expected Data Transfer Error", slot, unsigned(st.raw()));
    } else if (c.buffer_error) {
      CHECK(run, internal, "slot %u (h2c %d): status %x, expected Internal Error", slot, int(c.h2c),
            unsigned(st.raw()));
    } else {
      CHECK(run, st.ok(), "slot %u (h2c %d): status %x, expected success", slot, int(c.h2c), unsigned(st.raw()));
    }
    if (c.h2c && st.ok()) check_h2c_data(k);
    if (c.h2c && !st.ok()) check_h2c_written(k);
    if (c.h2c && c.close_status && !c.read_error && !c.buffer_error) check_h2c_data(k);
  }

  // Whatever the status, every byte a chunk wrote is its own host data
  void check_h2c_written(int k) {
    const Chunk& c = chunks[size_t(k)];
    for (unsigned i = 0; i < c.total(); i++) {
      uint64_t a = c.buf + i;
      auto owner = buf_chunk.find(a);
      if (owner == buf_chunk.end() || owner->second != k) continue;
      if (buf_mem[a] != host_byte(c.host_addr(i))) {
        run.error("slot %u: buffer byte %u is %02x, expected %02x, from a bad beat", c.slot, i, buf_mem[a],
                  host_byte(c.host_addr(i)));
        return;
      }
    }
  }

  void check_h2c_data(int k) {
    const Chunk& c = chunks[size_t(k)];
    for (unsigned i = 0; i < c.total(); i++) {
      uint64_t a = c.buf + i;
      auto owner = buf_chunk.find(a);
      if (owner == buf_chunk.end() || owner->second != k) {
        run.error("slot %u: buffer byte %u not written by its chunk", c.slot, i);
        return;
      }
      if (buf_mem[a] != host_byte(c.host_addr(i))) {
        run.error("slot %u: buffer byte %u is %02x, expected %02x (host %llx)", c.slot, i, buf_mem[a],
                  host_byte(c.host_addr(i)), (unsigned long long)c.host_addr(i));
        return;
      }
    }
  }

  // Host bytes of every finished c2h chunk, once their beats have all gone
  void check_c2h_data() {
    for (const auto& c : chunks) {
      if (c.h2c || !c.done || c.status != 0 || c.drop) continue;
      for (unsigned i = 0; i < c.total(); i++) {
        uint64_t a = c.host_addr(i);
        if (host_count[a] != 1 || host_mem[a] != c.data[i]) {
          run.error("slot %u: host byte %u written %d times, value %02x, expected %02x", c.slot, i, host_count[a],
                    host_mem[a], c.data[i]);
          break;
        }
      }
    }
  }

  // ----------------------------------------------------------------
  // Clock
  // ----------------------------------------------------------------
  void step() {
    offer_chunk();
    dut->clr_i = clear_now;
    dut->hrd_en_i = hrd_en;
    dut->move_en_i = move_en;
    drive_dmac();
    drive_dgo();
    drive_hrdb();
    drive_b();
    drive_r();
    dut->devt_ready_i = !hold_devt && ready();
    bool pair_room = host_reads.empty() || (host_reads.size() == 1 && host_reads.begin()->second.sent == 0);
    dut->hrd_ready_i = ready() && (!pairs || pair_room);
    dut->hwr_ready_i = !stall_hwr && ready();
    dut->hwrb_ready_i = ready();
    dut->m_buf_awready_i = ready();
    dut->m_buf_wready_i = ready();
    dut->m_buf_arready_i = ready();

    dut->clk_i = 0;
    dut->eval();

    bool dmac_fire = dut->dmac_valid_i && dut->dmac_ready_o;
    check_piece_wait();
    bool dgo_fire = dut->dgo_valid_i && dut->dgo_ready_o;
    if (dgo_at_once) CHECK(run, !dut->dgo_valid_i || dut->dgo_ready_o, "dgo for slot %u held back", dut->dgo_i);
    if (hold_devt && dgo_fire) dgos_held++;
    bool devt_fire = dut->devt_valid_o && dut->devt_ready_i;
    uint32_t devt = dut->devt_o;
    bool hrd_fire = dut->hrd_valid_o && dut->hrd_ready_i;
    Bits hrd = from_port(dut->hrd_o, L_HRD.width);
    bool hrdb_fire = dut->hrdb_valid_i && dut->hrdb_ready_o;
    if (dut->hrdb_valid_i) beat_offers++;
    bool hwr_fire = dut->hwr_valid_o && dut->hwr_ready_i;
    Bits hwr = from_port(dut->hwr_o, L_HWR.width);
    bool hwrb_fire = dut->hwrb_valid_o && dut->hwrb_ready_i;
    Bits hwrb = from_port(dut->hwrb_o, L_HWRB.width);
    bool aw_fire = dut->m_buf_awvalid_o && dut->m_buf_awready_i;
    unsigned aw_id = dut->m_buf_awid_o, aw_len = dut->m_buf_awlen_o;
    unsigned aw_size = dut->m_buf_awsize_o, aw_burst = dut->m_buf_awburst_o;
    uint64_t aw_addr = dut->m_buf_awaddr_o;
    bool w_fire = dut->m_buf_wvalid_o && dut->m_buf_wready_i;
    Bits wdata = from_port(dut->m_buf_wdata_o, 256);
    uint32_t wstrb = dut->m_buf_wstrb_o;
    bool wlast = dut->m_buf_wlast_o;
    bool b_fire = dut->m_buf_bvalid_i && dut->m_buf_bready_o;
    bool ar_fire = dut->m_buf_arvalid_o && dut->m_buf_arready_i;
    unsigned ar_id = dut->m_buf_arid_o, ar_len = dut->m_buf_arlen_o;
    unsigned ar_size = dut->m_buf_arsize_o, ar_burst = dut->m_buf_arburst_o;
    uint64_t ar_addr = dut->m_buf_araddr_o;
    bool r_fire = dut->m_buf_rvalid_i && dut->m_buf_rready_o;

    if (!clear_now) {
      hold_check("devt", dut->devt_valid_o, dut->devt_ready_i, {devt});
      hold_check("hrd", dut->hrd_valid_o, dut->hrd_ready_i, hrd.word);
      hold_check("hwr", dut->hwr_valid_o, dut->hwr_ready_i, hwr.word);
      hold_check("hwrb", dut->hwrb_valid_o, dut->hwrb_ready_i, hwrb.word);
      hold_check("aw", dut->m_buf_awvalid_o, dut->m_buf_awready_i,
                 {aw_id, aw_len, uint32_t(aw_addr), uint32_t(aw_addr >> 32)});
      hold_check("w", dut->m_buf_wvalid_o, dut->m_buf_wready_i, wdata.word);
      hold_check("ar", dut->m_buf_arvalid_o, dut->m_buf_arready_i, {ar_len, uint32_t(ar_addr), uint32_t(ar_addr >> 32)});
    } else {
      held.clear();
    }
    bool any_valid = dut->devt_valid_o || dut->hrd_valid_o || dut->hwr_valid_o || dut->hwrb_valid_o ||
                     dut->m_buf_awvalid_o || dut->m_buf_wvalid_o || dut->m_buf_arvalid_o;
    CHECK(run, !any_valid || dut->busy_o, "a valid is high while busy_o is low");

    bool wake = dut->clr_i || dut->dmac_valid_i || dut->dgo_valid_i || dut->hrdb_valid_i || dut->m_buf_bvalid_i ||
                dut->m_buf_rvalid_i;
    if (gate && !dut->busy_o && !wake) {
      gated_cycles++;
      for (auto& kv : held) kv.second.on = false;
      dmac_fire = dgo_fire = devt_fire = hrd_fire = hrdb_fire = hwr_fire = hwrb_fire = false;
      aw_fire = w_fire = b_fire = ar_fire = r_fire = false;
    } else {
      dut->clk_i = 1;
      dut->eval();
    }
    run.cycle++;

    if (clear_now) {
      clear_now = false;
    } else {
      if (dmac_fire) on_dmac();
      if (dgo_fire) {
        pool_low -= chunks[size_t(dgo_on)].pool_entries;
        if (chunks[size_t(dgo_on)].drop)
          chunks[size_t(dgo_on)].drop_sent = true;
        else
          chunks[size_t(dgo_on)].going = true;
        if (!move_en) chunks[size_t(dgo_on)].after_stop = true;
        dgo_on = -1;
        run.progress();
      }
      if (hrd_fire) on_hrd(hrd);
      if (hrdb_fire) on_hrdb();
      if (aw_fire) on_aw(aw_id, aw_addr, aw_len, aw_size, aw_burst);
      if (w_fire) {
        std::vector<uint8_t> d(32);
        for (int lane = 0; lane < 32; lane++) d[size_t(lane)] = uint8_t(wdata.get(8 * lane, 8));
        on_w(d, wstrb, wlast);
      }
      if (b_fire) on_b();
      if (ar_fire) on_ar(ar_id, ar_addr, ar_len, ar_size, ar_burst);
      if (r_fire) on_r();
      if (hwr_fire) on_hwr(hwr);
      if (hwrb_fire) on_hwrb(hwrb);
      if (devt_fire) on_devt(devt);
    }

    if (ctx->gotFinish()) {
      run.error("simulation stopped (assertion)");
      run.finish();
    }
    run.check_watchdog();
  }

  // A c2h piece waits only for a pool entry for the piece after it, and only while the pool may
  // be full. A freed entry takes a few cycles to come back through the free list.
  void check_piece_wait() {
    if (dut->dmac_valid_i && dut->dmac_ready_o && dmac_on >= 0) check_pool_full_take(chunks[size_t(dmac_on)]);
    if (!dut->dmac_valid_i || dut->dmac_ready_o || dmac_on < 0) {
      piece_wait = 0;
      return;
    }
    const Chunk& c = chunks[size_t(dmac_on)];
    if (c.h2c) return;
    bool more = piece_more(c);
    CHECK(run, more && move_en, "c2h piece (more %d) held back while moves are %s", int(more),
          move_en ? "on" : "stopped");
    pool_waits++;
    if (pool_low + 1 >= POOL_ENTRIES) full_pool_waits++;
    piece_wait = pool_held + 1 < POOL_ENTRIES ? piece_wait + 1 : 0;
    CHECK(run, piece_wait <= 6, "c2h piece held for %u cycles with at most %u pool entries in use", piece_wait,
          pool_held);
  }

  // A kept c2h piece with a successor takes a pool entry for it, so it must wait while the pool is
  // full. A piece after the first already holds the entry its predecessor took, which the count
  // adds only once the piece is in.
  void check_pool_full_take(const Chunk& c) {
    if (c.h2c || c.dead || !move_en || !piece_more(c)) return;
    unsigned in_use = pool_low + (c.next_piece > 0 ? 1 : 0);
    CHECK(run, in_use < POOL_ENTRIES, "c2h piece %zu of slot %u taken with at least %u of %u pool entries in use",
          c.next_piece, c.slot, in_use, POOL_ENTRIES);
  }

  bool all_done() const {
    if (to_send != 0 || dmac_on >= 0 || dgo_on >= 0 || !go_wait.empty()) return false;
    for (const auto& c : chunks)
      if (c.taken && !c.done) return false;
    return host_writes.empty() && pending_b.empty() && buf_reads.empty() && host_reads.empty() && buf_aws.empty() &&
           w_bursts.empty() && w_open.empty();
  }

  void run_until_done(uint64_t limit) {
    while (!all_done()) {
      if (run.cycle > limit) {
        int open = 0;
        for (const auto& c : chunks) open += c.taken && !c.done;
        run.error("%d chunks still open at cycle %llu", open, (unsigned long long)run.cycle);
        run.finish();
      }
      step();
    }
    for (int i = 0; i < 8; i++) step();
    CHECK(run, dut->idle_o && !dut->busy_o, "not idle after every chunk ended");
    check_c2h_data();
  }

  // The stop of host reads (abrupt shutdown) and of moves (controller reset)
  void stop_reads() {
    hrd_en = false;
    stopped = true;
    for (auto& c : chunks)
      if (c.h2c && c.taken && !c.done) c.after_read_stop = true;
  }

  void stop_moves() {
    move_en = false;
    stopped = true;
    for (auto& c : chunks)
      if (c.taken && !c.done && (c.h2c || c.going)) c.after_stop = true;
  }

  // Wait until every running chunk has ended and the unit is idle, as the sequencer does
  void drain(uint64_t limit) {
    while (true) {
      bool open = dmac_on >= 0 || !host_writes.empty() || !pending_b.empty() || !buf_reads.empty() ||
                  !host_reads.empty() || !buf_aws.empty() || !w_bursts.empty() || !w_open.empty();
      for (const auto& c : chunks)
        if (c.taken && !c.done && (c.h2c || c.going)) open = true;
      if (!open && dut->idle_o) break;
      if (run.cycle > limit) {
        run.error("not drained at cycle %llu", (unsigned long long)run.cycle);
        run.finish();
      }
      step();
    }
  }

  // Controller clear. Chunks still waiting for dgo are dropped with their commands.
  void clear() {
    clear_now = true;
    dgo_on = -1;
    go_wait.clear();
    if (dmac_on >= 0 && chunks[size_t(dmac_on)].taken) {
      dmac_on = -1;
      piece_first_seg = 0;
      piece_offset = 0;
    }
    pool_held = pool_low = 0;
    for (auto& c : chunks) {
      if (c.taken && !c.done) {
        c.done = true;
        c.status = 0xffff;
        slot_owner[c.slot] = -1;
      }
    }
    step();
    hrd_en = move_en = true;
    stopped = false;
    aw_after_stop = hwr_after_stop = hrd_after_stop = 0;
  }

  // rst_ni in mid-traffic. Both buffer and host sides are reset with the unit, so every open
  // transfer is dropped.
  void hard_reset() {
    // A finished move whose host write beats were still owed loses them with the reset
    for (const auto& w : host_writes) {
      for (auto& c : chunks)
        if (!c.h2c && c.going && c.covers_host(std::max<uint64_t>(w.addr, (w.addr & ~31ull) + 32ull * w.beats))) c.status = 0xffff;
    }
    for (auto& c : chunks) {
      if (c.taken && !c.done) {
        c.done = true;
        c.status = 0xffff;
      }
      if (!c.done && !c.taken) c.done = true;
    }
    std::fill(slot_owner.begin(), slot_owner.end(), -1);
    dmac_on = dgo_on = hrdb_on = b_on = -1;
    piece_first_seg = 0;
    piece_offset = 0;
    pool_held = pool_low = 0;
    go_wait.clear();
    host_reads.clear();
    buf_aws.clear();
    w_open.clear();
    w_bursts.clear();
    pending_b.clear();
    buf_reads.clear();
    host_writes.clear();
    held.clear();
    hrd_en = move_en = true;
    stopped = false;
    reset();
  }

  void run_for(uint64_t cycles) {
    uint64_t end = run.cycle + cycles;
    while (run.cycle < end) step();
  }
};

// ------------------------------------------------------------------
// Tests
// ------------------------------------------------------------------
static void traffic(Bench& b, int count, int h2c_percent) {
  b.to_send = count;
  b.h2c_percent = h2c_percent;
  b.run_until_done(b.run.cycle + 400000);
}

// I/O chunks, every ready high
static void test_basic(Bench& b, bool h2c) {
  b.fw_percent = 0;
  b.min_len = 512;
  traffic(b, 60, h2c ? 100 : 0);
}

// Firmware transfers with every buffer and host offset, short and long
static void test_offsets(Bench& b, bool h2c) {
  b.fw_percent = 100;
  b.ready_percent = 70;
  b.min_len = 4;
  b.max_len = 600;
  traffic(b, 300, h2c ? 100 : 0);
}

static void test_random(Bench& b) {
  b.ready_percent = 60;
  b.min_latency = 1;
  b.max_latency = 300;
  traffic(b, 400, 50);
}

static void test_errors(Bench& b) {
  b.ready_percent = 70;
  b.read_error_percent = 10;
  b.b_error_percent = 3;
  b.r_error_percent = 3;
  traffic(b, 300, 50);
}

// Host reads stop, then moves, in the middle of traffic. Every running chunk still ends, at most
// one read, one host write and two buffer bursts follow each stop, and traffic runs again after the
// clear.
static void test_stop(Bench& b, bool shutdown_first) {
  b.ready_percent = 70;
  b.min_latency = 50;
  b.max_latency = 600;
  b.chunk_percent = 80;
  for (int round = 0; round < 6; round++) {
    b.to_send = -1;
    b.run_for(b.run.range(300, 3000));
    if (shutdown_first) {
      b.stop_reads();
      b.run_for(b.run.range(0, 400));
      CHECK(b.run, b.hrd_after_stop <= 1, "%u host reads after the stop", b.hrd_after_stop);
    }
    b.to_send = 0;
    if (round % 2) {
      // Stop with a host write request on show, which must stay up until taken
      b.stall_hwr = true;
      for (int i = 0; i < 5000 && !b.dut->hwr_valid_o; i++) b.step();
      b.step();
      b.stall_hwr = false;
    }
    b.aw_after_stop = b.hwr_after_stop = 0;
    if (!shutdown_first) b.stop_reads();
    b.stop_moves();
    b.drain(b.run.cycle + 100000);
    CHECK(b.run, b.hrd_after_stop <= 1, "%u host reads after the stop", b.hrd_after_stop);
    CHECK(b.run, b.aw_after_stop <= 2, "%u buffer write bursts after the stop", b.aw_after_stop);
    CHECK(b.run, b.hwr_after_stop <= 1, "%u host writes after the stop", b.hwr_after_stop);
    b.clear();
  }
  b.check_c2h_data();
  traffic(b, 100, 50);
}

// rst_ni with every channel busy, then traffic from the first cycle after it
static void test_hard_reset(Bench& b) {
  b.ready_percent = 60;
  b.min_latency = 20;
  b.max_latency = 400;
  b.chunk_percent = 80;
  for (int round = 0; round < 4; round++) {
    b.to_send = -1;
    b.run_for(b.run.range(200, 3000));
    CHECK(b.run, !b.dut->idle_o, "idle before the reset, so the reset tests nothing");
    b.hard_reset();
  }
  b.check_c2h_data();
  b.chunk_percent = 100;
  traffic(b, 200, 50);
}

// Host write beats per cycle for 4 KiB reads, with the back end filling each slot at once
static void test_c2h_rate(Bench& b, unsigned offset) {
  b.fw_percent = 0;
  b.min_len = b.max_len = 4096;
  b.host_offset = int(offset);
  b.chunk_percent = 100;
  b.max_go_delay = 0;
  b.h2c_percent = 0;
  b.to_send = -1;
  b.run_for(3000);
  uint64_t start = b.host_beats_written;
  b.run_for(10000);
  double rate = double(b.host_beats_written - start) / 10000.0;
  b.run.note("PRP1 offset %u: %.3f host write beats a cycle", offset, rate);
  if (offset % 32 == 0) CHECK(b.run, rate >= 0.95, "%.3f host write beats a cycle, below 0.95", rate);
  b.to_send = 0;
  b.run_until_done(b.run.cycle + 100000);
}

// Events held back for 20,000 cycles while 4 KiB reads keep coming. tn_cmd's
// read responses wait for dgo, so every dgo must still be taken at once.
static void test_dgo_under_event_hold(Bench& b) {
  b.fw_percent = 0;
  b.min_len = 4096;
  b.h2c_percent = 0;
  b.max_go_delay = 200;
  b.dgo_at_once = true;
  b.hold_devt = true;
  b.run.watchdog = 25000;
  b.to_send = 100;
  b.run_for(20000);
  b.run.note("%llu dgos taken while events were held", (unsigned long long)b.dgos_held);
  CHECK(b.run, b.dgos_held >= 50, "only %llu dgos while events were held", (unsigned long long)b.dgos_held);
  b.hold_devt = false;
  b.run_until_done(b.run.cycle + 100000);
}

// Host and buffer beats of a 4 KiB I/O chunk at a PRP1 offset, with one host read per 512-byte
// host block. A buffer beat that two reads share is written once by each.
static void chunk_beats(unsigned offset, unsigned& host_beats, unsigned& buffer_beats) {
  host_beats = buffer_beats = 0;
  unsigned done = 0;
  while (done < PAGE) {
    uint64_t host = (offset + done) % PAGE;
    unsigned len = std::min<unsigned>(unsigned(512 - host % 512), unsigned(PAGE - done));
    host_beats += unsigned((host % 32 + len + 31) / 32);
    buffer_beats += (done % 32 + len + 31) / 32;
    done += len;
  }
}

// Host beats taken per cycle for 4 KiB writes, with the host interleaving beats of every read.
// The buffer W channel carries one beat a cycle, so the bound is host beats over buffer beats
// (129 over 136 at an unaligned offset), and we ask for 95% of it at every offset.
static void test_h2c_rate(Bench& b, const std::vector<unsigned>& offsets) {
  b.fw_percent = 0;
  b.min_len = b.max_len = 4096;
  b.beat_percent = 100;
  b.chunk_percent = 100;
  b.min_latency = 200;
  b.max_latency = 1000;
  b.h2c_percent = 100;
  for (unsigned offset : offsets) {
    b.host_offset = int(offset);
    b.to_send = -1;
    b.run_for(3000);
    uint64_t start = b.beats_taken;
    b.run_for(10000);
    double rate = double(b.beats_taken - start) / 10000.0;
    unsigned host_beats, buffer_beats;
    chunk_beats(offset, host_beats, buffer_beats);
    double bound = double(host_beats) / double(buffer_beats);
    b.run.note("PRP1 offset %u: %.3f host beats a cycle, bound %.3f", offset, rate, bound);
    CHECK(b.run, rate >= 0.95 * bound, "offset %u: %.3f host beats a cycle, below 0.95 x %.3f", offset, rate, bound);
    b.to_send = 0;
    b.run_until_done(b.run.cycle + 100000);
  }
}

// Reads that end at every lane, for every host and buffer lane offset, so that the last beat of
// a read writes its own upper part, a carry merged with its lower part, or both.
static void test_h2c_last_carry(Bench& b) {
  const unsigned lengths[] = {4, 8, 28, 32, 36, 60, 64, 92, 100, 124, 480, 508};
  for (unsigned host = 0; host < 32; host += 4)
    for (unsigned buf = 0; buf < 32; buf += 4)
      for (unsigned len : lengths)
        b.shapes.push_back({host + 32 * unsigned(b.run.range(0, 3)), buf + 32 * unsigned(b.run.range(0, 80)), len});
  b.ready_percent = 70;
  b.min_latency = 1;
  b.max_latency = 60;
  b.beat_percent = 100;
  traffic(b, int(b.shapes.size()), 100);
  b.run.note("%llu two-beat buffer bursts", (unsigned long long)b.two_beat_bursts);
  CHECK(b.run, b.two_beat_bursts >= 300, "only %llu two-beat buffer bursts", (unsigned long long)b.two_beat_bursts);
}

// Pairs of chunks of one host read each, with the same number of beats and different
// rotations. The two reads of a pair are open together and their beats are taken in turn.
static void pair_traffic(Bench& b, int pairs) {
  for (int i = 0; i < pairs; i++) {
    unsigned beats = unsigned(b.run.range(2, 15));
    unsigned rotation = 0;
    for (int k = 0; k < 2; k++) {
      unsigned lane = 4 * unsigned(b.run.range(0, 7));
      unsigned host = 32 * unsigned(b.run.range(0, 16 - beats)) + lane;
      unsigned len = 32 * (beats - 1) - lane + 4 * unsigned(b.run.range(1, 8));
      unsigned buf = 4 * unsigned(b.run.range(0, (PAGE - len) / 4));
      if (k == 1 && ((buf - host) & 31) == rotation) buf = buf >= 4 ? buf - 4 : buf + 4;
      rotation = (buf - host) & 31;
      b.shapes.push_back({host, buf, len});
    }
  }
  b.pairs = true;
  b.round_robin = true;
  b.beat_percent = 100;
  b.chunk_percent = 100;
  b.min_latency = b.max_latency = 30;
  uint64_t offers = b.beat_offers, taken = b.beats_taken;
  traffic(b, 2 * pairs, 100);
  b.run.note("host beats taken in %.1f%% of the cycles they were offered",
             100.0 * double(b.beats_taken - taken) / double(b.beat_offers - offers));
  b.run.note("%llu beats after an open read of another rotation", (unsigned long long)b.lane_switches);
  CHECK(b.run, b.lane_switches >= uint64_t(pairs) * 4, "only %llu beats after an open read of another rotation",
        (unsigned long long)b.lane_switches);
}

static void test_h2c_pair(Bench& b) {
  pair_traffic(b, 300);
}

// As h2c_pair, with a bad beat in the middle of a read in about one pair in four. The bad read
// must not merge a dropped carry into a later beat, and its partner must be whole.
static void test_h2c_pair_error(Bench& b) {
  b.read_error_percent = 15;
  b.bad_in_middle = true;
  pair_traffic(b, 300);
  b.run.note("%llu bad beats among open reads", (unsigned long long)b.bad_interleaved);
  CHECK(b.run, b.bad_interleaved >= 50, "only %llu bad beats among open reads", (unsigned long long)b.bad_interleaved);
}

// ------------------------------------------------------------------
// Chunk pieces
// ------------------------------------------------------------------
static void report_pieces(Bench& b) {
  b.run.note("%llu pieces taken, %llu drops, %llu closed h2c chunks, at least %u pool entries in use at once",
             (unsigned long long)b.pieces_taken, (unsigned long long)b.drops_done, (unsigned long long)b.closed_done,
             b.max_pool_low);
  b.run.note("%llu cycles a piece waited for the pool, %llu of them with the pool full",
             (unsigned long long)b.pool_waits, (unsigned long long)b.full_pool_waits);
  b.run.note("%llu data blocks cross a host page", (unsigned long long)b.page_crossings);
}

// Every I/O chunk in pieces of data blocks from 4 bytes to 4 KiB, each block at any dword of a
// host page, some crossing into the next page
static void test_pieces(Bench& b) {
  b.fw_percent = 20;
  b.piece_percent = 100;
  b.max_block = 1024;
  b.ready_percent = 70;
  b.min_latency = 1;
  b.max_latency = 300;
  traffic(b, 300, 50);
  report_pieces(b);
  CHECK(b.run, b.pieces_taken >= 1000, "only %llu pieces", (unsigned long long)b.pieces_taken);
  CHECK(b.run, b.page_crossings >= 100, "only %llu data blocks cross a host page",
        (unsigned long long)b.page_crossings);
}

// One chunk of 1,024 four-byte data blocks each way: one block a piece to the slot, and two a
// piece from the slot, which fills 511 pool entries. Then the same on many slots at once.
static void test_tiny_pieces(Bench& b) {
  b.fw_percent = 0;
  b.piece_percent = 100;
  b.min_len = b.max_len = 4096;
  b.max_block = 4;
  b.chunk_percent = 100;
  b.pair_percent = 0;
  uint64_t start = b.run.cycle;
  traffic(b, 1, 100);
  b.run.note("1,024-block chunk to the slot in %llu cycles", (unsigned long long)(b.run.cycle - start));
  b.pair_percent = 100;
  start = b.run.cycle;
  traffic(b, 1, 0);
  b.run.note("1,024-block chunk from the slot in %llu cycles", (unsigned long long)(b.run.cycle - start));
  CHECK(b.run, b.max_pool_low >= 511, "a 1,024-block chunk held only %u pool entries", b.max_pool_low);
  b.pair_percent = 50;
  b.ready_percent = 80;
  b.max_go_delay = 300;
  traffic(b, 24, 50);
  report_pieces(b);
}

// Many slots hold chunks of small pieces while their dgo waits
static void test_pieces_many_slots(Bench& b) {
  b.fw_percent = 0;
  b.piece_percent = 100;
  b.max_block = 96;
  b.chunk_percent = 100;
  b.max_go_delay = 2000;
  b.ready_percent = 80;
  b.run.watchdog = 20000;
  traffic(b, 200, 30);
  report_pieces(b);
  CHECK(b.run, b.max_pool_low >= 300, "at most %u pool entries in use", b.max_pool_low);
}

// Slot-to-host chunks that end with a drop, with and without pieces
static void test_drops(Bench& b) {
  b.piece_percent = 50;
  b.drop_percent = 50;
  b.max_block = 512;
  b.ready_percent = 70;
  traffic(b, 400, 30);
  report_pieces(b);
  CHECK(b.run, b.drops_done >= 100, "only %llu drops", (unsigned long long)b.drops_done);
}

// Chunks cut short by a closing piece: an h2c chunk ends with the closing status once its earlier
// pieces are in, and a c2h chunk gets a drop. Some reads fail too.
static void test_closing(Bench& b) {
  b.piece_percent = 100;
  b.close_percent = 40;
  b.max_block = 256;
  b.ready_percent = 70;
  b.min_latency = 20;
  b.max_latency = 400;
  b.read_error_percent = 3;
  traffic(b, 400, 50);
  report_pieces(b);
  CHECK(b.run, b.closed_done >= 50, "only %llu closed h2c chunks", (unsigned long long)b.closed_done);
  CHECK(b.run, b.drops_done >= 50, "only %llu c2h chunks closed and dropped", (unsigned long long)b.drops_done);
}

// Slot-to-host chunks of 4- to 16-byte blocks with dgo held back, so the pool fills and dmac
// waits until a move or drop frees entries
static void test_pool_full(Bench& b) {
  b.fw_percent = 0;
  b.piece_percent = 100;
  b.drop_percent = 30;
  b.min_len = 2048;
  b.max_block = 16;
  b.chunk_percent = 100;
  b.max_go_delay = 3000;
  b.run.watchdog = 20000;
  traffic(b, 40, 0);
  report_pieces(b);
  CHECK(b.run, b.full_pool_waits >= 100, "only %llu cycles of waiting at a full pool",
        (unsigned long long)b.full_pool_waits);
}

// Fill the pool with dgo held, stop moves, so that the waiting piece and every later one are taken
// at once, then clear. A chunk of 1,024 four-byte blocks must then find the pool empty.
static void test_clear_full_pool(Bench& b) {
  for (int round = 0; round < 3; round++) {
    b.fw_percent = 0;
    b.piece_percent = 100;
    b.max_block = 8;
    b.pair_percent = 100;
    b.h2c_percent = 0;
    b.chunk_percent = 100;
    b.hold_go = true;
    b.to_send = -1;
    uint64_t limit = b.run.cycle + 20000;
    while (b.full_pool_waits < 50 + 100 * uint64_t(round) && b.run.cycle < limit) b.step();
    CHECK(b.run, b.pool_low + 1 >= POOL_ENTRIES, "pool not full (%u entries in use)", b.pool_low);
    b.to_send = 0;
    b.stop_reads();
    b.stop_moves();
    b.drain(b.run.cycle + 100000);
    b.hold_go = false;
    b.clear();
    b.min_len = b.max_len = 4096;
    b.max_block = 4;
    traffic(b, 1, 0);
    b.min_len = 4;
    b.pair_percent = 70;
    b.max_block = 4096;
    traffic(b, 40, 50);
  }
  report_pieces(b);
}

int main(int argc, char** argv) {
  Run run;
  run.test = "random";
  parse_args(run, argc, argv);
  run.watchdog = 5000;
  Bench b(run, argc, argv);
  const std::string& t = run.test;
  if (t == "h2c_basic") {
    test_basic(b, true);
  } else if (t == "c2h_basic") {
    test_basic(b, false);
  } else if (t == "h2c_offsets") {
    test_offsets(b, true);
  } else if (t == "c2h_offsets") {
    test_offsets(b, false);
  } else if (t == "errors") {
    test_errors(b);
  } else if (t == "h2c_rate") {
    test_h2c_rate(b, {0});
  } else if (t == "h2c_rate_offset") {
    test_h2c_rate(b, {4, 12, 20, 28});
  } else if (t == "h2c_last_carry") {
    test_h2c_last_carry(b);
  } else if (t == "h2c_pair") {
    test_h2c_pair(b);
  } else if (t == "h2c_pair_error") {
    test_h2c_pair_error(b);
  } else if (t == "c2h_rate") {
    test_c2h_rate(b, 0);
  } else if (t == "c2h_rate_offset") {
    test_c2h_rate(b, 4);
  } else if (t == "dgo_under_event_hold") {
    test_dgo_under_event_hold(b);
  } else if (t == "hard_reset") {
    test_hard_reset(b);
  } else if (t == "stop") {
    test_stop(b, false);
  } else if (t == "shutdown_stop") {
    test_stop(b, true);
  } else if (t == "stop_gated") {
    b.gate = true;
    test_stop(b, false);
  } else if (t == "pieces") {
    test_pieces(b);
  } else if (t == "tiny_pieces") {
    test_tiny_pieces(b);
  } else if (t == "pieces_many_slots") {
    test_pieces_many_slots(b);
  } else if (t == "drops") {
    test_drops(b);
  } else if (t == "closing") {
    test_closing(b);
  } else if (t == "pool_full") {
    test_pool_full(b);
  } else if (t == "clear_full_pool") {
    test_clear_full_pool(b);
  } else if (t == "stop_pieces") {
    b.piece_percent = 50;
    b.close_percent = 20;
    b.drop_percent = 20;
    b.max_block = 256;
    test_stop(b, false);
    report_pieces(b);
  } else if (t == "random") {
    test_random(b);
  } else if (t == "random_gated") {
    b.gate = true;
    b.chunk_percent = 1;
    b.ready_percent = 70;
    b.min_latency = 50;
    b.max_latency = 400;
    traffic(b, 150, 50);
    b.run.note("%llu gated cycles", (unsigned long long)b.gated_cycles);
    CHECK(run, b.gated_cycles > 100, "only %llu gated cycles", (unsigned long long)b.gated_cycles);
  } else {
    run.error("unknown test %s", t.c_str());
  }
  run.finish();
}
