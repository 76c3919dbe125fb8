// tn_prp unit testbench
#include <algorithm>
#include <set>

#include "Vtn_prp.h"
#include "tb.h"

static const Layout L_REQ{{"tag", 10}, {"prp1", 64}, {"prp2", 64}, {"offset", 22}, {"length", 22}, {"total", 22}, {"sgl", 1}};
static const Layout L_CHUNK{{"tag", 10},       {"seg0_addr", 64}, {"seg0_len", 13}, {"seg1_addr", 64},
                            {"seg1_len", 13},  {"status", 15},    {"last", 1},       {"more", 1}};
static const Layout L_HRD{{"addr", 64}, {"len", 4}, {"ctx", 16}};
static const Layout L_BEAT{{"data", 256}, {"ctx", 16}, {"last", 1}, {"resp", 2}};

constexpr uint64_t PAGE = 4096;
constexpr uint64_t MAX_XFER = 2u << 20;
constexpr int HRESP_OK = 0;
constexpr int SC_INTERNAL_ERROR = 0x06;

struct Seg {
  uint64_t addr = 0;
  uint32_t len = 0;
};

struct Chunk {
  Seg seg[2];
};

// One command's data pointers and the list pages behind them
struct Request {
  int id = 0;
  unsigned tag = 0;
  uint64_t prp1 = 0, prp2 = 0;
  uint32_t offset = 0, length = 0;
  std::vector<uint64_t> page;          // host page of each 4 KiB of data, page 0 from PRP1
  std::set<uint64_t> needed;           // list entry addresses the walker must read
  std::set<uint64_t> entries;          // every list entry of the command
  std::vector<Chunk> chunks;
  int error_chunk = -1;                // first record that must carry PRP Offset Invalid
  bool error_exact = false;
  int read_error_chunk = -1;           // latest record that may carry Data Transfer Error
  std::map<uint64_t, int> entry_chunk;  // list entry address -> first chunk needing it

  // Results
  int records = 0;
  bool done = false;
  bool skipped = false;
  int after_skip = 0;
  int reads_out = 0;
};

struct Mem {
  std::map<uint64_t, uint64_t> qword;
  uint64_t get(uint64_t a) const {
    auto it = qword.find(a);
    if (it != qword.end()) return it->second;
    uint64_t x = a * 0x9e3779b97f4a7c15ull;
    return x ^ (x >> 29);
  }
};

struct HostRead {
  uint64_t addr;
  unsigned len, ctx;
  uint64_t ready_at;
  unsigned beat = 0;
  int bad_beat = -1;
  int resp = HRESP_OK;
  int req = -1;
};

struct Bench {
  Run& run;
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vtn_prp> dut;
  Mem mem;

  std::vector<Request> reqs;
  size_t next_send = 0;   // next request to present
  size_t head = 0;        // request whose records come next
  bool req_valid = false;

  std::vector<HostRead> reads;  // accepted, with beats left
  std::map<uint64_t, int> list_owner;  // list page -> request
  std::set<uint64_t> used_pages;

  int req_valid_percent = 80, chunk_ready_percent = 80, hrd_ready_percent = 80;
  int min_latency = 5, max_latency = 120;
  int read_error_percent = 0;
  int skip_percent = 0;
  int beat_gap_percent = 20;

  int skip_at = -1;

  // Host read stop, as tn_ctl drops it at a controller reset, an FLR or an abrupt shutdown
  bool hrd_en = true;
  uint64_t stopped_for = 0;       // cycles since hrd_en_i fell
  bool hrd_valid_before = false;  // hrd_valid_o in the previous cycle
  uint64_t reads_after_stop = 0;
  int stopped_ends = 0;  // requests ended by the stop

  // With gate set the bench clocks the unit only as tn_top does: after a cycle with
  // busy_o or one of the unit's input valids high
  bool gate = false;

  // A paced consumer takes one record every pace cycles, like the data mover
  int pace = 0;
  uint64_t next_take = 0, wait = 0, max_wait = 0;
  size_t measure_from = 0;  // records before this one may wait for the first list read
  uint64_t total_reads = 0, total_records = 0, max_reads_out = 0;

  Bench(Run& r, int argc, char** argv) : run(r) {
    ctx = make_context(run, argc, argv);
    dut = std::make_unique<Vtn_prp>(ctx.get());
    reset();
  }

  void drive_idle() {
    dut->clr_i = 0;
    dut->ret_i = 0;
    dut->prp_valid_i = 0;
    dut->prpc_ready_i = 0;
    dut->skip_valid_i = 0;
    dut->hrd_ready_i = 0;
    dut->hrdb_valid_i = 0;
    dut->hrd_en_i = hrd_en;
  }

  void reset() {
    drive_idle();
    pulse_reset(*dut);
  }

  // ----------------------------------------------------------------
  // Command generation
  // ----------------------------------------------------------------
  uint64_t new_page() {
    for (;;) {
      uint64_t p = (run.rand() & 0x00007ffffffff000ull) | 0x100000000ull;
      p &= ~(PAGE - 1);
      if (used_pages.insert(p).second) return p;
    }
  }

  // Builds the pointers for a transfer of offset + length bytes with PRP1 at offset o1.
  // list_offset places PRP2 inside its list page when PRP2 is a list.
  Request& add_request(uint32_t o1, uint32_t offset, uint32_t length, uint32_t list_offset = 0) {
    Request r;
    r.id = int(reqs.size());
    r.tag = unsigned(run.rand() % 1024);
    r.offset = offset;
    r.length = length;
    uint64_t end = uint64_t(offset) + length;
    size_t pages = size_t((o1 + end + PAGE - 1) / PAGE);
    for (size_t j = 0; j < pages; j++) r.page.push_back(new_page());
    r.prp1 = r.page[0] + o1;
    r.prp2 = run.rand() & ~3ull;  // unused unless set below
    if (pages == 2) {
      r.prp2 = r.page[1];
    } else if (pages > 2) {
      build_list(r, list_offset);
    }
    build_chunks(r);
    reqs.push_back(r);
    return reqs.back();
  }

  void build_list(Request& r, uint32_t list_offset) {
    uint64_t list = new_page();
    r.prp2 = list + list_offset;
    uint64_t slot = r.prp2;
    size_t j = 1;
    size_t pages = r.page.size();
    while (j < pages) {
      list_owner[slot & ~(PAGE - 1)] = r.id;
      uint64_t page_end = (slot & ~(PAGE - 1)) + PAGE;
      size_t slots = size_t((page_end - slot) / 8);
      size_t left = pages - j;
      if (left <= slots) {
        for (size_t i = 0; i < left; i++, j++) {
          mem.qword[slot] = r.page[j];
          r.entry_chunk[slot] = int(j);
          slot += 8;
        }
      } else {
        for (size_t i = 0; i + 1 < slots; i++, j++) {
          mem.qword[slot] = r.page[j];
          r.entry_chunk[slot] = int(j);
          slot += 8;
        }
        uint64_t next = new_page();
        mem.qword[slot] = next;
        r.entry_chunk[slot] = int(j);  // the pointer is needed for page j
        slot = next;
      }
    }
  }

  uint64_t host_addr(const Request& r, uint64_t x) const {
    uint64_t o1 = r.prp1 & (PAGE - 1);
    uint64_t j = (x + o1) / PAGE;
    return r.page[j] + (x + o1) % PAGE;
  }

  void build_chunks(Request& r) {
    uint64_t end = uint64_t(r.offset) + r.length;
    uint64_t o1 = r.prp1 & (PAGE - 1);
    for (uint64_t a = r.offset; a < end;) {
      uint64_t b = std::min(end, (a / PAGE + 1) * PAGE);
      Chunk c;
      uint64_t split = std::min(b, ((a + o1) / PAGE + 1) * PAGE - o1);
      c.seg[0] = {host_addr(r, a), uint32_t(split - a)};
      if (split < b) c.seg[1] = {host_addr(r, split), uint32_t(b - split)};
      r.chunks.push_back(c);
      a = b;
    }

    // Entries the transfer uses, and the chain pointers on the way to them
    uint64_t first_page = (r.offset + o1) / PAGE;
    uint64_t last_page = (end - 1 + o1) / PAGE;
    for (auto& e : r.entry_chunk) {
      r.entries.insert(e.first);
      uint64_t page_index = uint64_t(e.second);
      bool pointer = mem.qword[e.first] != r.page[page_index];
      if ((page_index >= first_page && page_index <= last_page) || (pointer && page_index <= last_page))
        r.needed.insert(e.first);
    }

    // Entry j becomes the chunk index that first touches page j
    for (auto& e : r.entry_chunk) e.second = chunk_of_page(r, uint64_t(e.second));
  }

  int chunk_of_page(const Request& r, uint64_t j) const {
    uint64_t o1 = r.prp1 & (PAGE - 1);
    uint64_t first_byte = j * PAGE > o1 ? j * PAGE - o1 : 0;
    first_byte = std::max<uint64_t>(first_byte, r.offset);
    return int(first_byte / PAGE - r.offset / PAGE);
  }

  // ----------------------------------------------------------------
  // Clock
  // ----------------------------------------------------------------
  int beat_source = -1;  // index into reads of the beat on the bus

  void drive_inputs() {
    // Request channel
    if (!req_valid && next_send < reqs.size() && run.chance(req_valid_percent)) req_valid = true;
    dut->prp_valid_i = req_valid;
    if (req_valid) {
      const Request& r = reqs[next_send];
      Bits b(L_REQ.width);
      b.set(L_REQ, "tag", r.tag);
      b.set(L_REQ, "prp1", r.prp1);
      b.set(L_REQ, "prp2", r.prp2);
      b.set(L_REQ, "offset", r.offset);
      b.set(L_REQ, "length", r.length);
      b.set(L_REQ, "total", r.offset + r.length);
      to_port(dut->prp_i, b);
    }

    // Skip, as tn_cmd abandons the head request
    dut->skip_valid_i = 0;
    bool hold_chunks = false;
    if (head < reqs.size() && !reqs[head].done && !reqs[head].skipped && skip_at >= 0 &&
        reqs[head].records >= skip_at && head < next_send) {
      dut->skip_valid_i = 1;
      dut->skip_i = uint16_t(reqs[head].tag);
      hold_chunks = true;
    }
    dut->prpc_ready_i = !hold_chunks && run.chance(chunk_ready_percent);
    if (pace) dut->prpc_ready_i = !hold_chunks && run.cycle >= next_take;
    dut->hrd_ready_i = run.chance(hrd_ready_percent);
    dut->hrd_en_i = hrd_en;

    // One read beat a cycle from any read whose latency has passed
    dut->hrdb_valid_i = 0;
    if (beat_source < 0 && !reads.empty() && !run.chance(beat_gap_percent)) {
      std::vector<size_t> due;
      for (size_t i = 0; i < reads.size(); i++)
        if (reads[i].ready_at <= run.cycle) due.push_back(i);
      if (!due.empty()) beat_source = int(due[run.rand() % due.size()]);
    }
    if (beat_source >= 0) {
      HostRead& h = reads[size_t(beat_source)];
      Bits b(L_BEAT.width);
      uint64_t base = (h.addr & ~31ull) + 32ull * h.beat;
      int data_lsb = L_BEAT.at("data").first;
      for (int q = 0; q < 4; q++) b.set(data_lsb + 64 * q, 64, mem.get(base + 8 * q));
      b.set(L_BEAT, "ctx", h.ctx);
      b.set(L_BEAT, "last", h.beat == h.len);
      b.set(L_BEAT, "resp", h.bad_beat >= 0 && int(h.beat) >= h.bad_beat ? h.resp : HRESP_OK);
      to_port(dut->hrdb_i, b);
      dut->hrdb_valid_i = 1;
      if (getenv("TB_TRACE"))
        run.note("beat %u of read %llx: %016llx %016llx %016llx %016llx", h.beat, (unsigned long long)h.addr,
                 (unsigned long long)b.get(data_lsb, 64), (unsigned long long)b.get(data_lsb + 64, 64),
                 (unsigned long long)b.get(data_lsb + 128, 64), (unsigned long long)b.get(data_lsb + 192, 64));
    }
  }

  void step() {
    drive_inputs();
    dut->clk_i = 0;
    dut->eval();

    bool req_fire = dut->prp_valid_i && dut->prp_ready_o;
    bool chunk_fire = dut->prpc_valid_o && dut->prpc_ready_i;
    bool skip_fire = dut->skip_valid_i && dut->skip_ready_o;
    bool hrd_fire = dut->hrd_valid_o && dut->hrd_ready_i;
    bool beat_fire = dut->hrdb_valid_i && dut->hrdb_ready_o;
    if (dut->hrdb_valid_i)
      CHECK(run, dut->hrdb_ready_o, "read data back-pressured (hrdb_ready_o low)");

    // A unit presenting a valid is busy, or a gated clock would leave the valid stuck
    CHECK(run, !(dut->prpc_valid_o || dut->hrd_valid_o) || dut->busy_o,
          "an output valid is high while busy_o is low");
    if (pace && dut->prpc_ready_i && !dut->prpc_valid_o && total_records >= measure_from && head < reqs.size()) {
      wait++;
      max_wait = std::max(max_wait, wait);
    } else {
      wait = 0;
    }
    Bits chunk = from_port(dut->prpc_o, L_CHUNK.width);
    Bits hrd = from_port(dut->hrd_o, L_HRD.width);

    // A read whose valid was up when the stop came is held until taken, and no
    // valid rises after the first stopped cycle
    if (!hrd_en) {
      if (stopped_for > 0 && dut->hrd_valid_o && !hrd_valid_before)
        run.error("list read at %llx requested %llu cycles after host reads stopped",
                  (unsigned long long)hrd.get(L_HRD, "addr"), (unsigned long long)stopped_for);
      if (stopped_for > 0 && hrd_valid_before && !dut->hrd_valid_o)
        run.error("list read withdrawn after host reads stopped");
      if (hrd_fire) reads_after_stop++;
      stopped_for++;
    }
    hrd_valid_before = dut->hrd_valid_o && !hrd_fire;

    bool wake = dut->clr_i || dut->prp_valid_i || dut->skip_valid_i || dut->hrdb_valid_i;
    if (!gate || dut->busy_o || wake) {
      dut->clk_i = 1;
      dut->eval();
    }
    run.cycle++;

    if (req_fire) {
      req_valid = false;
      next_send++;
      run.progress();
    }
    if (skip_fire) {
      Request& r = reqs[head];
      r.skipped = true;
      skip_at = -1;
      run.progress();
    }
    if (hrd_fire) on_read(hrd);
    if (beat_fire) on_beat();
    if (chunk_fire) on_chunk(chunk);

    if (ctx->gotFinish()) {
      run.error("simulation stopped (assertion)");
      run.finish();
    }
    run.check_watchdog();
    if (all_done()) run.progress();
  }

  bool all_done() const { return head >= reqs.size() && reads.empty(); }

  void on_read(const Bits& hrd) {
    HostRead h;
    h.addr = hrd.get(L_HRD, "addr");
    h.len = unsigned(hrd.get(L_HRD, "len"));
    h.ctx = unsigned(hrd.get(L_HRD, "ctx"));
    h.ready_at = run.cycle + run.range(min_latency, max_latency);
    total_reads++;
    if (getenv("TB_TRACE"))
      run.note("read %llx len %u ctx %x", (unsigned long long)h.addr, h.len, h.ctx);
    run.progress();

    uint64_t end = (h.addr & ~31ull) + 32ull * (h.len + 1);
    CHECK(run, (h.addr & 7) == 0, "list read at %llx is not qword aligned", (unsigned long long)h.addr);
    CHECK(run, (h.addr & ~(PAGE - 1)) == ((end - 1) & ~(PAGE - 1)),
          "list read at %llx, %u beats crosses 4 KiB", (unsigned long long)h.addr, h.len + 1);
    CHECK(run, end - h.addr <= 512, "list read at %llx above 512 bytes", (unsigned long long)h.addr);

    auto owner = list_owner.find(h.addr & ~(PAGE - 1));
    if (owner == list_owner.end()) {
      run.error("read at %llx is not in any PRP list", (unsigned long long)h.addr);
    } else {
      Request& r = reqs[size_t(owner->second)];
      h.req = r.id;
      CHECK(run, r.entries.count(h.addr), "list read at %llx does not start at an entry of the list",
            (unsigned long long)h.addr);
      CHECK(run, !r.done, "list read for request %d after its final record", r.id);
      r.reads_out++;
      // Every beat from the bad one on carries the error, and the entries in them are lost
      if (read_error_percent && run.chance(read_error_percent)) {
        h.bad_beat = int(run.range(0, h.len));
        h.resp = int(run.range(1, 3));
        int affected = -1;
        uint64_t lost = (h.addr & ~31ull) + 32ull * unsigned(h.bad_beat);
        for (auto a : r.needed) {
          if (a >= std::max(h.addr, lost) && a < end && r.entry_chunk.count(a)) {
            int c = r.entry_chunk[a];
            if (affected < 0 || c < affected) affected = c;
          }
        }
        // A failed read fails the command even when none of its lost entries is used
        if (affected < 0) affected = int(r.chunks.size()) - 1;
        if (r.read_error_chunk < 0 || affected < r.read_error_chunk)
          r.read_error_chunk = affected;
      }
    }
    reads.push_back(h);
    size_t out = reads.size();
    max_reads_out = std::max<uint64_t>(max_reads_out, out);
  }

  void on_beat() {
    HostRead& h = reads[size_t(beat_source)];
    h.beat++;
    run.progress();
    if (h.beat > h.len) {
      if (h.req >= 0) reqs[size_t(h.req)].reads_out--;
      reads.erase(reads.begin() + beat_source);
    }
    beat_source = -1;
  }

  void on_chunk(const Bits& c) {
    run.progress();
    total_records++;
    next_take = run.cycle + uint64_t(pace);
    unsigned tag = unsigned(c.get(L_CHUNK, "tag"));
    bool last = c.get(L_CHUNK, "last");
    Status st = Status::from(c.get(L_CHUNK, "status"));
    if (head >= reqs.size() || head >= next_send) {
      run.error("record for tag %u with no request outstanding", tag);
      return;
    }
    Request& r = reqs[head];
    if (getenv("TB_TRACE"))
      run.note("record tag %u seg0 %llx+%llu seg1 %llx+%llu status %llx last %d", tag,
               (unsigned long long)c.get(L_CHUNK, "seg0_addr"), (unsigned long long)c.get(L_CHUNK, "seg0_len"),
               (unsigned long long)c.get(L_CHUNK, "seg1_addr"), (unsigned long long)c.get(L_CHUNK, "seg1_len"),
               (unsigned long long)c.get(L_CHUNK, "status"), last);
    CHECK(run, tag == r.tag, "record tag %u, expected %u (request %d)", tag, r.tag, r.id);
    CHECK(run, !c.get(L_CHUNK, "more"), "request %d: PRP record with more set", r.id);
    int k = r.records++;
    bool ends = false;

    if (r.skipped) {
      r.after_skip++;
      CHECK(run, r.after_skip <= 2, "request %d: %d records after its skip", r.id, r.after_skip);
      ends = last;
    } else if (!st.ok()) {
      bool offset_error = st.same_code(mk_status(SCT_GENERIC, SC_PRP_OFFSET_INVALID));
      bool xfer_error = st.same_code(mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR));
      bool internal_error = st.same_code(mk_status(SCT_GENERIC, SC_INTERNAL_ERROR));
      if (internal_error) {
        CHECK(run, !hrd_en, "request %d record %d: Internal Error while host reads run", r.id, k);
        CHECK(run, last, "request %d record %d: Internal Error without last", r.id, k);
        stopped_ends++;
      } else if (offset_error) {
        CHECK(run, r.error_chunk >= 0, "request %d record %d: PRP Offset Invalid not expected", r.id, k);
        if (r.error_exact)
          CHECK(run, k == r.error_chunk, "request %d: PRP Offset Invalid on record %d, expected %d", r.id,
                k, r.error_chunk);
        else
          CHECK(run, k <= r.error_chunk, "request %d: PRP Offset Invalid on record %d, after %d", r.id, k,
                r.error_chunk);
      } else if (xfer_error) {
        CHECK(run, r.read_error_chunk >= 0 && k <= r.read_error_chunk,
              "request %d record %d: Data Transfer Error not expected (read error chunk %d)", r.id, k,
              r.read_error_chunk);
      } else {
        run.error("request %d record %d: status sct %u sc %02x", r.id, k, st.sct, st.sc);
      }
      ends = true;
    } else {
      int limit = int(r.chunks.size());
      if (r.error_chunk >= 0) limit = std::min(limit, r.error_chunk);
      if (r.read_error_chunk >= 0) limit = std::min(limit, r.read_error_chunk);
      if (r.error_chunk >= 0 && r.error_exact && k >= r.error_chunk) {
        run.error("request %d record %d: good status where PRP Offset Invalid was due", r.id, k);
      } else if (k >= limit && (r.read_error_chunk >= 0 || r.error_chunk >= 0)) {
        run.error("request %d record %d: good status past the failed entry", r.id, k);
      } else if (k >= int(r.chunks.size())) {
        run.error("request %d: extra record %d", r.id, k);
      } else {
        const Chunk& e = r.chunks[size_t(k)];
        Seg s0{c.get(L_CHUNK, "seg0_addr"), uint32_t(c.get(L_CHUNK, "seg0_len"))};
        Seg s1{c.get(L_CHUNK, "seg1_addr"), uint32_t(c.get(L_CHUNK, "seg1_len"))};
        CHECK(run, s0.addr == e.seg[0].addr && s0.len == e.seg[0].len,
              "request %d record %d seg0 %llx+%u, expected %llx+%u", r.id, k, (unsigned long long)s0.addr,
              s0.len, (unsigned long long)e.seg[0].addr, e.seg[0].len);
        CHECK(run, s1.len == e.seg[1].len && (s1.len == 0 || s1.addr == e.seg[1].addr),
              "request %d record %d seg1 %llx+%u, expected %llx+%u", r.id, k, (unsigned long long)s1.addr,
              s1.len, (unsigned long long)e.seg[1].addr, e.seg[1].len);
        bool final_record = k + 1 == int(r.chunks.size());
        CHECK(run, last == final_record, "request %d record %d: last %d expected %d", r.id, k, last,
              final_record);
      }
      ends = last;
    }

    if (ends) {
      CHECK(run, r.reads_out == 0, "request %d ended with %d list reads outstanding", r.id, r.reads_out);
      r.done = true;
      head++;
      skip_at = -1;
      if (skip_percent && run.chance(skip_percent) && head < reqs.size())
        skip_at = int(run.range(0, reqs[head].chunks.size() - 1));
    }
  }

  void run_all(uint64_t limit = 2000000) {
    uint64_t start = run.cycle;
    while (!all_done()) {
      step();
      if (run.cycle - start > limit) {
        run.error("requests not finished after %llu cycles", (unsigned long long)limit);
        run.finish();
      }
    }
    for (int i = 0; i < 20; i++) step();
    CHECK(run, dut->idle_o, "idle_o low with nothing to do");
    CHECK(run, !dut->busy_o, "busy_o high with nothing to do");
    CHECK(run, !dut->hrd_valid_o && !dut->prpc_valid_o, "valid raised with nothing to do");
  }

  void clear() {
    drive_idle();
    dut->clr_i = 1;
    dut->clk_i = 0;
    dut->eval();
    dut->clk_i = 1;
    dut->eval();
    dut->clr_i = 0;
    run.cycle++;
  }
};

// ------------------------------------------------------------------
// Tests
// ------------------------------------------------------------------
static uint32_t dword_offset(Run& run) { return uint32_t(run.range(0, 1023) * 4); }

static void test_prp1_only(Bench& b) {
  for (uint32_t o1 : {0u, 4u, 8u, 512u, 2044u, 4092u}) b.add_request(o1, 0, uint32_t(PAGE - o1));
  for (int i = 0; i < 20; i++) {
    uint32_t o1 = dword_offset(b.run);
    b.add_request(o1, 0, uint32_t(b.run.range(1, (PAGE - o1) / 4) * 4));
  }
  b.run_all();
}

static void test_prp2_page(Bench& b) {
  b.add_request(0, 0, 8192);
  b.add_request(4, 0, 4096);
  b.add_request(4092, 0, 8);
  b.add_request(2048, 0, 6144);
  for (int i = 0; i < 20; i++) {
    uint32_t o1 = dword_offset(b.run);
    uint32_t first = uint32_t(PAGE - o1);
    b.add_request(o1, 0, first + uint32_t(b.run.range(1, 1024) * 4));
  }
  b.run_all();
}

static void test_prp2_list(Bench& b) {
  b.add_request(0, 0, 3 * 4096);
  b.add_request(0, 0, 16 * 4096);
  b.add_request(1024, 0, 16 * 4096);
  b.add_request(0, 0, 32 * 4096 + 512, 8 * 100);
  for (int i = 0; i < 12; i++)
    b.add_request(dword_offset(b.run), 0, uint32_t(b.run.range(3, 128) * 512 * 8),
                  uint32_t(b.run.range(0, 200) * 8));
  b.run_all();
}

static void test_list_chain(Bench& b) {
  // PRP1 ends mid-page and the list crosses a page end after a few entries
  b.add_request(2048, 0, 64 * 1024, 4096 - 8 * 4);
  b.add_request(4092, 0, 32 * 1024, 4096 - 8 * 2);
  b.add_request(512, 0, 128 * 1024, 4096 - 8 * 31);
  b.add_request(8, 0, 40 * 4096, 4096 - 8);
  b.add_request(0, 0, 9 * 4096, 4096 - 8 * 8);  // exactly fills the first list page
  b.add_request(0, 0, 10 * 4096, 4096 - 8 * 8);
  b.run_all();
}

static void test_max_transfer(Bench& b) {
  b.add_request(0, 0, uint32_t(MAX_XFER));
  b.add_request(2048, 0, uint32_t(MAX_XFER));
  b.add_request(0, 0, uint32_t(MAX_XFER), 8 * 200);
  b.add_request(4, 0, uint32_t(MAX_XFER), 4096 - 8);
  b.run_all();
}

static void test_offset_errors(Bench& b) {
  // PRP1 not dword aligned
  for (uint32_t bad : {1u, 2u, 3u}) {
    Request& r = b.add_request(64, 0, 8192);
    r.prp1 += bad;
    r.error_chunk = 0;
    r.error_exact = true;
  }

  // PRP2 used as a page pointer with an offset
  {
    Request& r = b.add_request(0, 0, 8192);
    r.prp2 += 0x200;
    r.error_chunk = 1;
    r.error_exact = true;
    Request& s = b.add_request(1024, 0, 4096);
    s.prp2 += 8;
    s.error_chunk = 0;
    s.error_exact = true;
  }

  // A data entry, and a chain pointer, with an offset
  {
    Request& r = b.add_request(0, 0, 12 * 4096);
    uint64_t slot = r.prp2 + 8 * 5;
    b.mem.qword[slot] += 0x40;
    r.error_chunk = 6;
    Request& s = b.add_request(0, 0, 12 * 4096, 4096 - 8 * 3);
    uint64_t pointer = s.prp2 + 8 * 2;
    b.mem.qword[pointer] += 0x100;
    s.error_chunk = 3;
  }
  b.add_request(0, 0, 5 * 4096);
  b.run_all();
}

// PRP2 as a list pointer that is dword but not qword aligned. The walker reads nothing for
// it, and the record of the first chunk that needs page 1 ends the request with PRP Offset Invalid.
static void test_list_misaligned(Bench& b) {
  struct Case {
    uint32_t o1, pages, list_offset;
  };
  for (Case c : {Case{0, 3, 0}, Case{0, 12, 8 * 40}, Case{2048, 6, 4096 - 8 * 2}, Case{4092, 20, 8}}) {
    Request& r = b.add_request(c.o1, 0, c.pages * 4096 - c.o1, c.list_offset);
    r.prp2 += 4;
    r.error_chunk = b.chunk_of_page(r, 1);
    r.error_exact = true;
    b.add_request(c.o1, 0, c.pages * 4096 - c.o1, c.list_offset);
  }
  b.run_all();
}

static void test_read_errors(Bench& b) {
  b.read_error_percent = 35;
  for (int i = 0; i < 24; i++)
    b.add_request(dword_offset(b.run), 0, uint32_t(b.run.range(3, 256) * 4096), uint32_t(b.run.range(0, 511) * 8));
  b.run_all();
  b.run.note("reads %llu records %llu", (unsigned long long)b.total_reads, (unsigned long long)b.total_records);
}

static void test_skip(Bench& b) {
  b.skip_percent = 60;
  b.skip_at = 1;
  b.min_latency = 50;
  b.max_latency = 400;
  for (int i = 0; i < 24; i++)
    b.add_request(dword_offset(b.run), 0, uint32_t(b.run.range(1, 300) * 4096), uint32_t(b.run.range(0, 511) * 8));
  b.run_all();
}

// List entries are read ahead, a command ahead too, so a consumer that takes a
// record every 128 cycles (4 KiB at 32 bytes a cycle) waits only for the first list read
static void test_prefetch(Bench& b) {
  b.min_latency = 1000;
  b.max_latency = 1000;
  b.req_valid_percent = 100;
  b.hrd_ready_percent = 100;
  b.beat_gap_percent = 0;
  b.pace = 128;
  b.measure_from = 2;
  b.add_request(0, 0, uint32_t(MAX_XFER));
  b.add_request(0, 0, 128 * 1024);
  b.add_request(2048, 0, uint32_t(MAX_XFER), 4096 - 8 * 5);
  b.add_request(0, 0, 64 * 1024, 4096 - 8 * 3);
  b.run_all(5000000);
  b.run.note("longest wait for a record %llu cycles", (unsigned long long)b.max_wait);
  CHECK(b.run, b.max_wait <= 200, "consumer waited %llu cycles for a record", (unsigned long long)b.max_wait);
}

static void test_back_to_back(Bench& b) {
  b.req_valid_percent = 100;
  b.chunk_ready_percent = 100;
  b.hrd_ready_percent = 100;
  b.beat_gap_percent = 0;
  b.min_latency = 1;
  b.max_latency = 4;
  for (int i = 0; i < 40; i++) {
    uint32_t o1 = dword_offset(b.run);
    uint32_t pages = uint32_t(b.run.range(0, 3) == 0 ? b.run.range(3, 64) : b.run.range(1, 2));
    int64_t len = int64_t(pages) * 4096 - o1 - int64_t(b.run.range(0, 255) * 4);
    if (len < 4) len = 4;
    b.add_request(o1, 0, uint32_t(len));
  }
  b.run_all();
}

static void test_transfer_offset(Bench& b) {
  // Firmware transfers start inside the data and stay within one 4 KiB of offset
  b.add_request(0, 4096, 4096);
  b.add_request(512, 4096, 4096);
  b.add_request(512, 8192, 1024);
  b.add_request(0, 0, 16);
  b.add_request(100 * 4, 5 * 4096 + 64, 2048);
  b.add_request(0, 100 * 4096 + 4, 4092);
  b.add_request(2048, 600 * 4096, 4096, 4096 - 8 * 10);
  for (int i = 0; i < 16; i++) {
    uint32_t chunk = uint32_t(b.run.range(0, 500));
    uint32_t start = uint32_t(b.run.range(0, 1000) * 4);
    uint32_t len = uint32_t(b.run.range(1, (4096 - start) / 4) * 4);
    b.add_request(dword_offset(b.run), chunk * 4096 + start, len, uint32_t(b.run.range(0, 511) * 8));
  }
  b.run_all();
}

static void test_clear(Bench& b) {
  for (int i = 0; i < 6; i++) b.add_request(dword_offset(b.run), 0, uint32_t(b.run.range(20, 200) * 4096));
  b.chunk_ready_percent = 0;
  for (int i = 0; i < 3000; i++) b.step();

  // Clear only once every host read has returned, as the controller does
  int guard = 0;
  while (!b.reads.empty() && guard++ < 100000) b.step();
  b.clear();
  b.reqs.clear();
  b.list_owner.clear();
  b.next_send = 0;
  b.head = 0;
  b.req_valid = false;
  for (int i = 0; i < 4; i++) b.step();
  CHECK(b.run, !b.dut->prpc_valid_o && !b.dut->hrd_valid_o, "valid raised after clear");
  b.chunk_ready_percent = 80;
  for (int i = 0; i < 6; i++) b.add_request(dword_offset(b.run), 0, uint32_t(b.run.range(1, 100) * 4096));
  b.run_all();
}

// rst_ni with requests open and list reads outstanding, then a request in the first cycle
// after it. The host model drops its reads, as the peers reset too.
static void test_hard_reset(Bench& b) {
  b.min_latency = 100;
  b.max_latency = 300;
  for (int i = 0; i < 4; i++) b.add_request(dword_offset(b.run), 0, uint32_t(b.run.range(20, 200) * 4096));
  for (int i = 0; i < 5000 && (b.reads.empty() || b.total_records == 0); i++) b.step();
  CHECK(b.run, !b.reads.empty(), "no list read outstanding at the reset");
  b.reset();
  b.reqs.clear();
  b.reads.clear();
  b.list_owner.clear();
  b.next_send = 0;
  b.head = 0;
  b.req_valid = false;
  b.beat_source = -1;
  b.req_valid_percent = 100;
  for (int i = 0; i < 6; i++) b.add_request(dword_offset(b.run), 0, uint32_t(b.run.range(1, 100) * 4096));
  b.run_all();
}

// Host reads stop in the middle of long list walks, with one list read presented and
// held back. Reads already issued come back, and every request still gets its last
// record, with Internal Error where an entry it needs was never read.
static void test_read_stop(Bench& b) {
  b.min_latency = 20;
  b.max_latency = 400;
  b.chunk_ready_percent = 40;
  b.add_request(0, 0, uint32_t(MAX_XFER));
  b.add_request(2048, 0, uint32_t(MAX_XFER), 4096 - 8 * 5);
  b.add_request(dword_offset(b.run), 0, 300 * 4096, uint32_t(b.run.range(0, 511) * 8));
  b.add_request(0, 0, 8192);
  b.add_request(0, 0, 40 * 4096, 4096 - 8 * 2);
  for (int i = 0; i < 200000 && (b.total_records < 3 || b.reads.size() < 3); i++) b.step();
  CHECK(b.run, b.reads.size() >= 3 && b.total_records >= 3, "walk not under way: %zu reads out, %llu records",
        b.reads.size(), (unsigned long long)b.total_records);

  b.hrd_ready_percent = 0;
  for (int i = 0; i < 4000 && !b.dut->hrd_valid_o; i++) b.step();
  CHECK(b.run, b.dut->hrd_valid_o, "no list read presented to stop on");
  b.hrd_en = false;
  for (int i = 0; i < 3; i++) b.step();
  b.hrd_ready_percent = 80;

  // Requests that arrive after the stop, as in an abrupt shutdown
  b.add_request(0, 0, 64 * 4096);
  b.add_request(512, 0, 4096 - 512);
  b.add_request(0, 0, 8192);
  b.run_all();
  b.run.note("%llu list read taken after the stop, %d requests ended by it",
             (unsigned long long)b.reads_after_stop, b.stopped_ends);
  CHECK(b.run, b.reads_after_stop == 1, "%llu list reads taken after the stop, expected the held one",
        (unsigned long long)b.reads_after_stop);
  CHECK(b.run, b.stopped_ends >= 2, "only %d requests ended in Internal Error", b.stopped_ends);
}

static void test_random(Bench& b, int count) {
  b.req_valid_percent = int(b.run.range(30, 100));
  b.chunk_ready_percent = int(b.run.range(20, 100));
  b.hrd_ready_percent = int(b.run.range(20, 100));
  b.max_latency = int(b.run.range(50, 1000));
  b.min_latency = b.max_latency / 5;
  b.read_error_percent = 3;
  b.skip_percent = 10;
  for (int i = 0; i < count; i++) {
    uint32_t o1 = b.run.chance(5) ? uint32_t(b.run.range(0, 4095)) : dword_offset(b.run);
    uint32_t len;
    switch (b.run.range(0, 4)) {
      case 0: len = uint32_t(b.run.range(1, 1024) * 4); break;
      case 1: len = uint32_t(b.run.range(1, 16) * 512); break;
      case 2: len = uint32_t(b.run.range(3, 64) * 4096); break;
      case 3: len = uint32_t(b.run.range(1, 512) * 4096); break;
      default: len = uint32_t(b.run.range(1, MAX_XFER / 4)) * 4; break;
    }
    uint32_t offset = 0;
    if (b.run.chance(10) && len > 8) {
      offset = uint32_t(b.run.range(0, len / 4096)) * 4096;
      uint32_t start = uint32_t(b.run.range(0, 1000) * 4);
      offset += start;
      len = uint32_t(b.run.range(1, (4096 - start) / 4) * 4);
    }
    Request& r = b.add_request(o1, offset, len, uint32_t(b.run.range(0, 511) * 8));
    if (r.prp1 & 3) {
      r.error_chunk = 0;
      r.error_exact = true;
    }
  }
  b.run_all(20000000);
  b.run.note("reads %llu records %llu most reads out %llu", (unsigned long long)b.total_reads,
             (unsigned long long)b.total_records, (unsigned long long)b.max_reads_out);
}

int main(int argc, char** argv) {
  Run run;
  run.test = "random";
  parse_args(run, argc, argv);
  run.watchdog = 5000;
  Bench b(run, argc, argv);
  const std::string& t = run.test;
  if (t == "prp1_only") {
    test_prp1_only(b);
  } else if (t == "prp2_page") {
    test_prp2_page(b);
  } else if (t == "prp2_list") {
    test_prp2_list(b);
  } else if (t == "list_chain") {
    test_list_chain(b);
  } else if (t == "max_transfer") {
    test_max_transfer(b);
  } else if (t == "offset_errors") {
    test_offset_errors(b);
  } else if (t == "list_misaligned") {
    test_list_misaligned(b);
  } else if (t == "read_errors") {
    test_read_errors(b);
  } else if (t == "skip") {
    test_skip(b);
  } else if (t == "prefetch") {
    test_prefetch(b);
  } else if (t == "back_to_back") {
    test_back_to_back(b);
  } else if (t == "transfer_offset") {
    test_transfer_offset(b);
  } else if (t == "hard_reset") {
    test_hard_reset(b);
  } else if (t == "clear") {
    test_clear(b);
  } else if (t == "read_stop") {
    test_read_stop(b);
  } else if (t == "read_stop_gated") {
    b.gate = true;
    test_read_stop(b);
  } else if (t == "random") {
    test_random(b, 60);
  } else if (t == "random_gated") {
    b.gate = true;
    test_random(b, 40);
  } else {
    run.error("unknown test %s", t.c_str());
  }
  run.finish();
}
