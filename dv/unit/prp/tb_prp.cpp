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
constexpr unsigned SGL_WIN = 32;  // descriptors a context holds
constexpr int HRESP_OK = 0;
constexpr int SC_INTERNAL_ERROR = 0x06;
constexpr int SC_SGL_SEG_INVALID = 0x0d;
constexpr int SC_SGL_COUNT_INVALID = 0x0e;
constexpr int SC_SGL_LENGTH_INVALID = 0x0f;
constexpr int SC_SGL_TYPE_INVALID = 0x11;

// SGL descriptor types
constexpr unsigned SGL_DATA = 0x0;
constexpr unsigned SGL_SEGMENT = 0x2;
constexpr unsigned SGL_LAST = 0x3;

// SGL1 travels in the request, so it gets a key no host address can have
constexpr uint64_t SGL1_KEY = ~0ull;

struct Desc {
  uint64_t addr = 0;
  uint32_t len = 0;
  unsigned type = 0, sub = 0;

  bool pointer() const { return sub == 0 && (type == SGL_SEGMENT || type == SGL_LAST); }
  uint64_t high() const { return uint64_t(len) | uint64_t((type << 4) | sub) << 56; }
  static Desc from(uint64_t low, uint64_t high) {
    Desc d;
    d.addr = low;
    d.len = uint32_t(high);
    d.type = unsigned(high >> 60);
    d.sub = unsigned(high >> 56) & 0xf;
    return d;
  }
};

// Checks of the SGL error table, plus the ends a walk can have
enum Stop { STOP_NONE, STOP_TYPE, STOP_COUNT, STOP_SEGMENT, STOP_DATA, STOP_SHORT, STOP_FAULT, STOP_UNREAD };

static int stop_status(Stop stop) {
  switch (stop) {
    case STOP_TYPE: return SC_SGL_TYPE_INVALID;
    case STOP_COUNT: return SC_SGL_COUNT_INVALID;
    case STOP_SEGMENT: return SC_SGL_SEG_INVALID;
    case STOP_DATA:
    case STOP_SHORT: return SC_SGL_LENGTH_INVALID;
    case STOP_FAULT: return SC_DATA_XFER_ERROR;
    case STOP_UNREAD: return SC_INTERNAL_ERROR;
    default: return SC_SUCCESS;
  }
}

// Data bytes the list gives for transfer offsets t to t + len - 1
struct Piece {
  uint64_t t, addr, len;
};

struct Outcome {
  std::vector<Piece> pieces;
  uint64_t stop_at = 0;  // transfer offset where the walk stops, the length when it does not
  Stop stop = STOP_NONE;
};

// A descriptor as the generator laid it out, in walk order
struct GenDesc {
  uint64_t key;
  uint64_t before;  // data block bytes ahead of it
  bool last;        // last of its segment
  bool final_segment;
};

// A segment the walk can reach, with the reads it has had so far
struct SglSegment {
  int req;
  uint64_t start, end;
  uint64_t pointer;  // key of the descriptor that names it
  uint64_t next_read;
  uint64_t last_read = 0;  // start of the latest read, 0 before the first
  uint64_t first_read_cycle = 0;
  unsigned first_read_descs = 0;
};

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

  // SGL requests: prp1 and prp2 hold SGL1, and the data is length bytes from offset 0
  bool sgl = false;
  std::vector<GenDesc> layout;
  std::set<uint64_t> needed_desc;
  std::set<uint64_t> fault;      // descriptors carried by a failed segment read
  std::set<uint64_t> delivered;  // descriptors in beats taken
  bool fault_unneeded = false;   // a failed read carried no needed descriptor
  Outcome outcome;
  bool outcome_stale = true;
  int chunk = 0;                 // chunk of the next record
  uint64_t chunk_bytes = 0;
  std::vector<Seg> chunk_ranges;

  // Results
  int records = 0;
  bool done = false;
  bool skipped = false;
  int after_skip = 0;
  int reads_out = 0;

  size_t chunk_count() const { return sgl ? size_t((length + PAGE - 1) / PAGE) : chunks.size(); }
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

enum Sizes { SIZES_MIXED, SIZES_PAGE, SIZES_SMALL, SIZES_TINY };

struct SglShape {
  int segments = 1;  // 0: SGL1 is the one data block, 1: one segment, 2: a chain
  int per_segment = 8;
  bool full = false;  // every segment holds per_segment descriptors, as host drivers lay them out
  int sizes = SIZES_MIXED;
  int contiguous = 30;  // percent of data blocks that start where the previous one ends
  uint64_t extra = 0;   // bytes described past the transfer
  int junk = 0;         // descriptors of any type after the data, ended by one data block
  bool packed = false;  // each segment starts right after the one before it
  bool short_list = false;
};

struct HostRead {
  uint64_t addr;
  unsigned len, ctx;
  uint64_t ready_at;
  unsigned beat = 0;
  int bad_beat = -1;
  int resp = HRESP_OK;
  bool single_bad = false;  // only bad_beat fails, not the beats after it
  int req = -1;
  bool sgl = false;
  uint64_t segment = 0;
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
  std::map<uint64_t, SglSegment> sgl_segments;  // by start address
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
  std::map<Stop, int> stops_seen;  // SGL error records by the check that failed
  uint64_t faulty_pointer_reads = 0, empty_records = 0, sgl_records = 0;
  uint64_t first_record_cycle = 0, last_record_cycle = 0;
  uint64_t beat_runs = 0;  // beats taken in the cycle after another beat
  bool beat_before = false;

  // Second reads of a segment that must not wait for the data of the first
  bool check_second_read = false;
  uint64_t second_reads_checked = 0;

  Bench(Run& r, int argc, char** argv) : run(r) {
    ctx = make_context(run, argc, argv);
    dut = std::make_unique<Vtn_prp>(ctx.get());
    reset();
  }

  void full_rate() {
    req_valid_percent = 100;
    chunk_ready_percent = 100;
    hrd_ready_percent = 100;
    beat_gap_percent = 0;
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
  // SGL generation
  // ----------------------------------------------------------------
  // Fresh pages for a segment, which starts at any 16-byte offset
  uint64_t new_region(uint64_t bytes) {
    for (;;) {
      uint64_t start = ((run.rand() & 0x00007ffffffff000ull) | 0x100000000ull) + run.range(0, 255) * 16;
      uint64_t first = start & ~(PAGE - 1);
      uint64_t last = (start + bytes - 1) & ~(PAGE - 1);
      bool taken = false;
      for (uint64_t p = first; p <= last && !taken; p += PAGE) taken = used_pages.count(p) != 0;
      if (taken) continue;
      for (uint64_t p = first; p <= last; p += PAGE) used_pages.insert(p);
      return start;
    }
  }

  uint64_t data_addr() { return (run.rand() & 0x00007ffffffffffcull) | 0x1000000000000ull; }

  uint32_t block_len(int sizes) {
    switch (sizes) {
      case SIZES_PAGE: return 4096;
      case SIZES_TINY: return 4;
      case SIZES_SMALL: return run.chance(8) ? 0 : uint32_t(run.range(1, 64) * 4);
      default: break;
    }
    switch (run.range(0, 11)) {
      case 0: return 0;
      case 1:
      case 2: return uint32_t(run.range(1, 16) * 4);
      case 3:
      case 4: return uint32_t(run.range(1, 1024) * 4);
      case 5:
      case 6: return 4096;
      case 7:
      case 8:
      case 9: return uint32_t(run.range(1, 4096) * 4);
      default: return uint32_t(run.range(1, 16384) * 4);
    }
  }

  // Bytes 12 to 14 of a descriptor are ignored, so they carry noise half the time
  uint64_t noise() { return run.chance(50) ? run.rand() & 0x00ffffff00000000ull : 0; }

  Desc get_desc(const Request& r, uint64_t key) const {
    if (key == SGL1_KEY) return Desc::from(r.prp1, r.prp2);
    return Desc::from(mem.get(key), mem.get(key + 8));
  }

  void put_desc(Request& r, uint64_t key, const Desc& d) {
    if (key == SGL1_KEY) {
      r.prp1 = d.addr;
      r.prp2 = d.high() | noise();
      return;
    }
    mem.qword[key] = d.addr;
    mem.qword[key + 8] = d.high() | noise();
  }

  static Desc pointer_to(uint64_t addr, size_t count, unsigned type) {
    Desc d;
    d.addr = addr;
    d.len = uint32_t(count * 16);
    d.type = type;
    return d;
  }

  Request& add_sgl(uint32_t length, const SglShape& shape) {
    Request r;
    r.id = int(reqs.size());
    r.tag = unsigned(run.rand() % 1024);
    r.sgl = true;
    r.length = length;
    r.prp2 = 0;

    // Data blocks for the transfer and the excess
    uint64_t want = uint64_t(length) + shape.extra;
    std::vector<Desc> blocks;
    uint64_t sum = 0;
    while (sum < want) {
      Desc d;
      d.len = shape.segments == 0 ? uint32_t(want) : block_len(shape.sizes);
      bool follow = !blocks.empty() && run.chance(shape.contiguous);
      d.addr = follow ? blocks.back().addr + blocks.back().len : data_addr();
      blocks.push_back(d);
      sum += d.len;
    }
    if (shape.short_list) {
      while (sum >= length && blocks.size() > 1) {
        sum -= blocks.back().len;
        blocks.pop_back();
      }
      if (sum >= length) {
        blocks[0].len = uint32_t(run.range(0, (length - 4) / 4) * 4);
        sum = blocks[0].len;
      }
    }

    if (shape.segments == 0) {
      put_desc(r, SGL1_KEY, blocks[0]);
      r.layout.push_back({SGL1_KEY, 0, true, false});
      reqs.push_back(r);
      return reqs.back();
    }

    // Every segment but the final one ends in a pointer to the next
    std::vector<std::vector<Desc>> segments;
    size_t next = 0;
    while (next < blocks.size()) {
      size_t room = blocks.size();
      if (shape.segments > 1) room = shape.full ? size_t(shape.per_segment) : size_t(run.range(1, shape.per_segment));
      std::vector<Desc> seg;
      if (blocks.size() - next <= room) {
        seg.assign(blocks.begin() + long(next), blocks.end());
        next = blocks.size();
      } else {
        seg.assign(blocks.begin() + long(next), blocks.begin() + long(next + room - 1));
        next += room - 1;
        seg.push_back(Desc());
      }
      segments.push_back(seg);
    }
    for (int i = 0; i < shape.junk; i++) {
      Desc d = Desc::from(run.rand(), run.rand());
      if (i + 1 == shape.junk) d.type = d.sub = 0;
      segments.back().push_back(d);
    }
    std::vector<uint64_t> at;
    std::vector<unsigned> named;  // type of the pointer naming each segment
    size_t total = 0;
    for (const auto& seg : segments) total += seg.size();
    uint64_t packed_at = shape.packed ? new_region(total * 16) : 0;
    for (size_t k = 0; k < segments.size(); k++) {
      at.push_back(shape.packed ? packed_at : new_region(segments[k].size() * 16));
      packed_at += segments[k].size() * 16;
      bool final_segment = k + 1 == segments.size();
      named.push_back(final_segment && run.chance(80) ? SGL_LAST : SGL_SEGMENT);
    }

    put_desc(r, SGL1_KEY, pointer_to(at[0], segments[0].size(), named[0]));
    r.layout.push_back({SGL1_KEY, 0, true, false});
    uint64_t before = 0;
    for (size_t k = 0; k < segments.size(); k++) {
      for (size_t j = 0; j < segments[k].size(); j++) {
        uint64_t key = at[k] + 16 * j;
        bool last = j + 1 == segments[k].size();
        Desc d = segments[k][j];
        if (last && k + 1 < segments.size()) d = pointer_to(at[k + 1], segments[k + 1].size(), named[k + 1]);
        put_desc(r, key, d);
        r.layout.push_back({key, before, last, named[k] == SGL_LAST});
        if (d.type == SGL_DATA) before += d.len;
      }
    }
    reqs.push_back(r);
    return reqs.back();
  }

  // Puts one fault of the given kind on a descriptor, needed or not, and says whether it found a place
  bool plant(Request& r, Stop kind, bool needed) {
    std::vector<GenDesc> places;
    for (const GenDesc& g : r.layout) {
      if ((g.before < r.length) != needed) continue;
      Desc d = get_desc(r, g.key);
      bool data = d.type == SGL_DATA;
      bool fits = false;
      switch (kind) {
        case STOP_TYPE: fits = true; break;
        case STOP_COUNT: fits = data && !g.last; break;
        case STOP_SEGMENT: fits = (!data && g.last) || (data && g.last && g.final_segment); break;
        case STOP_DATA: fits = data; break;
        default: break;
      }
      if (fits) places.push_back(g);
    }
    if (places.empty()) return false;

    const GenDesc& g = places[run.rand() % places.size()];
    Desc d = get_desc(r, g.key);
    switch (kind) {
      case STOP_TYPE: {
        static const unsigned bad[] = {0x10, 0x40, 0x50, 0xf0, 0x01, 0x23, 0x31, 0x0f};
        unsigned id = bad[run.rand() % 8];
        d.type = id >> 4;
        d.sub = id & 0xf;
        break;
      }
      case STOP_COUNT: d = pointer_to(new_region(64), 4, run.chance(50) ? SGL_SEGMENT : SGL_LAST); break;
      case STOP_SEGMENT:
        if (d.type == SGL_DATA) {
          d = pointer_to(new_region(64), 4, run.chance(50) ? SGL_SEGMENT : SGL_LAST);
        } else {
          switch (run.range(0, 3)) {
            case 0: d.len = 0; break;
            case 1: d.len += uint32_t(run.range(1, 15)); break;
            case 2: d.addr += run.range(1, 15); break;
            default: d.len -= uint32_t(run.range(1, 15)); break;
          }
        }
        break;
      case STOP_DATA:
        if (run.chance(50))
          d.len += uint32_t(run.range(1, 3));
        else
          d.addr += run.range(1, 3);
        break;
      default: break;
    }
    put_desc(r, g.key, d);
    return true;
  }

  // ----------------------------------------------------------------
  // SGL model
  // ----------------------------------------------------------------
  // The walk of the specification over host memory, stopping at the first needed descriptor
  // that is faulty. With stopped set, a needed descriptor no read brought in also stops it.
  Outcome walk(const Request& r, bool stopped) const {
    Outcome o;
    uint64_t t = 0, key = SGL1_KEY, segment_end = 0;
    bool last = true, in_last_segment = false;
    for (;;) {
      if (t >= r.length) {
        o.stop_at = r.length;
        return o;
      }

      Desc d = get_desc(r, key);
      bool known = d.sub == 0 && (d.type == SGL_DATA || d.type == SGL_SEGMENT || d.type == SGL_LAST);
      bool data = d.type == SGL_DATA;
      Stop stop = STOP_NONE;
      if (key != SGL1_KEY && r.fault.count(key))
        stop = STOP_FAULT;
      else if (key != SGL1_KEY && stopped && !r.delivered.count(key))
        stop = STOP_UNREAD;
      else if (!known)
        stop = STOP_TYPE;
      else if (!data && !last)
        stop = STOP_COUNT;
      else if (!data && (d.len == 0 || d.len % 16 || d.addr % 16 || in_last_segment))
        stop = STOP_SEGMENT;
      else if (data && (d.addr % 4 || d.len % 4))
        stop = STOP_DATA;
      if (stop != STOP_NONE) {
        o.stop = stop;
        o.stop_at = t;
        return o;
      }

      if (!data) {
        key = d.addr;
        segment_end = d.addr + d.len;
        in_last_segment = d.type == SGL_LAST;
        last = d.len == 16;
        continue;
      }

      uint64_t take = std::min<uint64_t>(d.len, r.length - t);
      if (take) o.pieces.push_back({t, d.addr, take});
      t += take;
      if (last) {
        if (t < r.length) o.stop = STOP_SHORT;
        o.stop_at = t;
        return o;
      }
      key += 16;
      last = key + 16 == segment_end;
    }
  }

  const Outcome& outcome(Request& r) {
    if (r.outcome_stale || !hrd_en) r.outcome = walk(r, !hrd_en);
    r.outcome_stale = !hrd_en;
    return r.outcome;
  }

  // Segments the walker may read, by the pointers that pass checks 1 to 3 in the last place
  // of SGL1 or of a segment. Needed descriptors are counted along the same chain.
  void index_sgl(Request& r) {
    uint64_t pointer = SGL1_KEY, before = 0;
    bool in_last_segment = false;
    for (;;) {
      Desc d = get_desc(r, pointer);
      if (!d.pointer() || d.len == 0 || d.len % 16 || d.addr % 16 || in_last_segment) return;
      uint64_t start = d.addr, end = d.addr + d.len;
      auto above = sgl_segments.lower_bound(start);
      if ((above != sgl_segments.end() && above->first < end) ||
          (above != sgl_segments.begin() && std::prev(above)->second.end > start)) {
        run.error("bench: segment %llx of request %d overlaps another", (unsigned long long)start, r.id);
        return;
      }
      sgl_segments[start] = {r.id, start, end, pointer, start};
      for (uint64_t a = start; a < end; a += 16) {
        if (before < r.length) r.needed_desc.insert(a);
        Desc e = get_desc(r, a);
        if (e.type == SGL_DATA && e.sub == 0) before += e.len;
      }
      pointer = end - 16;
      in_last_segment = d.type == SGL_LAST;
    }
  }

  SglSegment* find_segment(uint64_t addr) {
    auto it = sgl_segments.upper_bound(addr);
    if (it == sgl_segments.begin()) return nullptr;
    --it;
    return addr < it->second.end ? &it->second : nullptr;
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
      b.set(L_REQ, "sgl", r.sgl);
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
      bool bad = h.bad_beat >= 0 && (h.single_bad ? int(h.beat) == h.bad_beat : int(h.beat) >= h.bad_beat);
      b.set(L_BEAT, "resp", bad ? h.resp : HRESP_OK);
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
      if (reqs[next_send].sgl) index_sgl(reqs[next_send]);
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
    if (beat_fire && beat_before) beat_runs++;
    beat_before = beat_fire;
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
    CHECK(run, (h.addr & 7) == 0, "read at %llx is not qword aligned", (unsigned long long)h.addr);
    CHECK(run, (h.addr & ~(PAGE - 1)) == ((end - 1) & ~(PAGE - 1)),
          "read at %llx, %u beats crosses 4 KiB", (unsigned long long)h.addr, h.len + 1);
    CHECK(run, end - h.addr <= 512, "read at %llx above 512 bytes", (unsigned long long)h.addr);

    auto owner = list_owner.find(h.addr & ~(PAGE - 1));
    SglSegment* segment = find_segment(h.addr);
    if (segment) {
      on_segment_read(h, *segment, end);
    } else if (owner == list_owner.end()) {
      run.error("read at %llx is in no PRP list and no segment the walk reaches", (unsigned long long)h.addr);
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
        if (affected < 0) affected = int(r.chunk_count()) - 1;
        if (r.read_error_chunk < 0 || affected < r.read_error_chunk)
          r.read_error_chunk = affected;
      }
    }
    reads.push_back(h);
    size_t out = reads.size();
    max_reads_out = std::max<uint64_t>(max_reads_out, out);
  }

  void on_segment_read(HostRead& h, SglSegment& g, uint64_t end) {
    Request& r = reqs[size_t(g.req)];
    h.req = r.id;
    h.sgl = true;
    h.segment = g.start;
    auto addr = (unsigned long long)h.addr;
    CHECK(run, (h.addr & 15) == 0, "segment read at %llx is not on a descriptor boundary", addr);
    bool in_order = h.addr == g.next_read || (g.last_read && h.addr + 16 == g.next_read && h.addr > g.last_read);
    CHECK(run, in_order, "segment read at %llx, expected the next one at %llx (segment %llx to %llx)", addr,
          (unsigned long long)g.next_read, (unsigned long long)g.start, (unsigned long long)g.end);
    CHECK(run, end <= ((g.end + 31) & ~31ull), "segment read at %llx, %u beats, runs past the segment end %llx",
          addr, h.len + 1, (unsigned long long)g.end);
    CHECK(run, (h.addr >> 9) == ((end - 1) >> 9), "segment read at %llx, %u beats, crosses a 512-byte boundary",
          addr, h.len + 1);
    CHECK(run, g.pointer == SGL1_KEY || r.delivered.count(g.pointer),
          "segment %llx of request %d read before the descriptor naming it arrived", (unsigned long long)g.start,
          r.id);
    CHECK(run, !r.done, "segment read at %llx for request %d after its final record", addr, r.id);
    if (g.pointer != SGL1_KEY && r.fault.count(g.pointer)) faulty_pointer_reads++;
    if (g.last_read == 0) {
      g.first_read_cycle = run.cycle;
      g.first_read_descs = unsigned((std::min(end, g.end) - h.addr) / 16);
    } else if (check_second_read && g.last_read == g.start && g.first_read_descs <= SGL_WIN - SGL_WIN / 4) {
      second_reads_checked++;
      CHECK(run, run.cycle - g.first_read_cycle < uint64_t(min_latency),
            "second read of segment %llx came %llu cycles after the first, which left room for %u descriptors",
            (unsigned long long)g.start, (unsigned long long)(run.cycle - g.first_read_cycle),
            SGL_WIN - g.first_read_descs);
    }
    g.next_read = end;
    g.last_read = h.addr;
    r.reads_out++;

    // Every descriptor a failed read carries is at fault, whichever beat fails. That
    // includes one in the last beat that the walker reads again in its next read.
    if (read_error_percent && run.chance(read_error_percent)) {
      h.bad_beat = int(run.range(0, h.len));
      h.resp = int(run.range(1, 3));
      h.single_bad = run.chance(50);
      bool needed = false;
      for (uint64_t a = h.addr; a < std::min(end, g.end); a += 16) {
        r.fault.insert(a);
        needed = needed || r.needed_desc.count(a);
      }
      if (!needed) r.fault_unneeded = true;
      r.outcome_stale = true;
    }
  }

  void on_beat() {
    HostRead& h = reads[size_t(beat_source)];
    if (h.sgl) {
      Request& r = reqs[size_t(h.req)];
      uint64_t from = std::max<uint64_t>(h.addr, (h.addr & ~31ull) + 32ull * h.beat);
      uint64_t to = std::min<uint64_t>((h.addr & ~31ull) + 32ull * (h.beat + 1), sgl_segments[h.segment].end);
      for (uint64_t a = from; a < to; a += 16) r.delivered.insert(a);
    }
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
    bool more = c.get(L_CHUNK, "more");
    CHECK(run, r.sgl || !more, "request %d: PRP record with more set", r.id);
    int k = r.records++;
    bool ends = false;
    if (total_records == 1) first_record_cycle = run.cycle;
    last_record_cycle = run.cycle;

    if (r.skipped) {
      r.after_skip++;
      CHECK(run, r.after_skip <= 2, "request %d: %d records after its skip", r.id, r.after_skip);
      ends = last;
    } else if (r.sgl) {
      ends = on_sgl_record(r, c, last, more, st);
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
        skip_at = int(run.range(0, reqs[head].chunk_count() - 1));
    }
  }

  static void merge(std::vector<Seg>& list, uint64_t addr, uint64_t len) {
    if (!list.empty() && list.back().addr + list.back().len == addr)
      list.back().len += uint32_t(len);
    else
      list.push_back({addr, uint32_t(len)});
  }

  // Host ranges of the current chunk's records against those the SGL gives for transfer
  // offsets [from, to), both merged where contiguous, since the split is the design's choice
  void compare_ranges(const Request& r, uint64_t from, uint64_t to) {
    std::vector<Seg> want, got;
    const auto& pieces = r.outcome.pieces;
    auto it = std::lower_bound(pieces.begin(), pieces.end(), from,
                               [](const Piece& p, uint64_t x) { return p.t + p.len <= x; });
    for (; it != pieces.end() && it->t < to; ++it) {
      uint64_t lo = std::max(from, it->t), hi = std::min(to, it->t + it->len);
      if (hi > lo) merge(want, it->addr + (lo - it->t), hi - lo);
    }
    for (const Seg& g : r.chunk_ranges) merge(got, g.addr, g.len);
    size_t n = std::max(want.size(), got.size());
    for (size_t i = 0; i < n; i++) {
      Seg w = i < want.size() ? want[i] : Seg();
      Seg g = i < got.size() ? got[i] : Seg();
      if (w.addr == g.addr && w.len == g.len) continue;
      run.error("request %d chunk %d: host range %zu is %llx+%u, the SGL gives %llx+%u", r.id, r.chunk, i,
                (unsigned long long)g.addr, g.len, (unsigned long long)w.addr, w.len);
      return;
    }
  }

  bool on_sgl_record(Request& r, const Bits& c, bool last, bool more, const Status& st) {
    sgl_records++;
    const Outcome& o = outcome(r);
    int chunks = int(r.chunk_count());
    uint64_t start = uint64_t(r.chunk) * PAGE;
    uint64_t end = std::min<uint64_t>(r.length, start + PAGE);
    Seg seg[2] = {{c.get(L_CHUNK, "seg0_addr"), uint32_t(c.get(L_CHUNK, "seg0_len"))},
                  {c.get(L_CHUNK, "seg1_addr"), uint32_t(c.get(L_CHUNK, "seg1_len"))}};

    // An error record ends the request in the chunk of the first faulty needed descriptor.
    // A failed read that carried no needed descriptor may end it earlier with Data Transfer Error.
    if (!st.ok()) {
      CHECK(run, last && !more, "request %d chunk %d: error record with last %d more %d", r.id, r.chunk, last, more);
      CHECK(run, seg[0].len == 0 && seg[1].len == 0, "request %d chunk %d: error record with %u and %u bytes",
            r.id, r.chunk, seg[0].len, seg[1].len);
      int due = o.stop == STOP_NONE ? chunks - 1 : int(o.stop_at / PAGE);
      bool exact = o.stop != STOP_NONE && int(st.sc) == stop_status(o.stop) && r.chunk == due;
      bool optional = st.sc == SC_DATA_XFER_ERROR && r.fault_unneeded && r.chunk <= due;
      if (st.sct != SCT_GENERIC || !(exact || optional))
        run.error("request %d: status %u/%02x in chunk %d, expected %02x in chunk %d (check %d)", r.id, st.sct,
                  st.sc, r.chunk, stop_status(o.stop), due, int(o.stop));
      stops_seen[exact ? o.stop : STOP_FAULT]++;
      if (st.sc == SC_INTERNAL_ERROR) stopped_ends++;
      compare_ranges(r, start, start + r.chunk_bytes);
      return true;
    }

    if (r.chunk >= chunks) {
      run.error("request %d: record past its last chunk", r.id);
      return last;
    }
    for (const Seg& g : seg) {
      CHECK(run, g.len <= PAGE, "request %d chunk %d: host segment of %u bytes", r.id, r.chunk, g.len);
      if (g.len) r.chunk_ranges.push_back(g);
      r.chunk_bytes += g.len;
    }
    if (!seg[0].len && !seg[1].len) empty_records++;

    uint64_t upto = start + r.chunk_bytes;
    if (upto > end)
      run.error("request %d chunk %d: its records carry %llu bytes, the chunk has %llu", r.id, r.chunk,
                (unsigned long long)r.chunk_bytes, (unsigned long long)(end - start));
    else if (upto > o.stop_at)
      run.error("request %d chunk %d: good record up to transfer byte %llx, the walk stops at %llx (check %d)",
                r.id, r.chunk, (unsigned long long)upto, (unsigned long long)o.stop_at, int(o.stop));
    else if (more && upto == end)
      run.error("request %d chunk %d: more set on the record that completes the chunk", r.id, r.chunk);
    else if (!more && upto != end)
      run.error("request %d chunk %d: more clear at transfer byte %llx, the chunk ends at %llx", r.id, r.chunk,
                (unsigned long long)upto, (unsigned long long)end);
    bool final_record = !more && r.chunk + 1 == chunks;
    CHECK(run, last == final_record, "request %d chunk %d: last %d expected %d", r.id, r.chunk, last,
          final_record);
    if (!more) {
      compare_ranges(r, start, upto);
      r.chunk++;
      r.chunk_bytes = 0;
      r.chunk_ranges.clear();
    }
    return last;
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
  b.full_rate();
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

// Adds a request of lo to hi pages of data
using AddPages = std::function<void(Bench&, uint64_t lo, uint64_t hi)>;

static void add_prp_pages(Bench& b, uint64_t lo, uint64_t hi) {
  b.add_request(dword_offset(b.run), 0, uint32_t(b.run.range(lo, hi) * 4096));
}

static void add_sgl_pages(Bench& b, uint64_t lo, uint64_t hi) {
  SglShape shape;
  shape.segments = int(b.run.range(0, 2));
  b.add_sgl(uint32_t(b.run.range(lo, hi) * 4096), shape);
}

static void test_clear(Bench& b, const AddPages& add) {
  for (int i = 0; i < 6; i++) add(b, 20, 200);
  b.chunk_ready_percent = 0;
  for (int i = 0; i < 3000; i++) b.step();

  // Clear only once every host read has returned, as the controller does
  int guard = 0;
  while (!b.reads.empty() && guard++ < 100000) b.step();
  b.clear();
  b.reqs.clear();
  b.list_owner.clear();
  b.sgl_segments.clear();
  b.next_send = 0;
  b.head = 0;
  b.req_valid = false;
  for (int i = 0; i < 4; i++) b.step();
  CHECK(b.run, !b.dut->prpc_valid_o && !b.dut->hrd_valid_o, "valid raised after clear");
  b.chunk_ready_percent = 80;
  for (int i = 0; i < 6; i++) add(b, 1, 100);
  b.run_all();
}

// rst_ni with requests open and list reads outstanding, then a request in the first cycle
// after it. The host model drops its reads, as the peers reset too.
static void test_hard_reset(Bench& b, const AddPages& add) {
  b.min_latency = 100;
  b.max_latency = 300;
  for (int i = 0; i < 4; i++) add(b, 20, 200);

  // An SGL1 data block needs no read, so more requests follow until one has a read out
  for (int i = 0; i < 5000 && (b.reads.empty() || b.total_records == 0); i++) {
    if (b.head == b.reqs.size()) add(b, 20, 200);
    b.step();
  }
  CHECK(b.run, !b.reads.empty(), "no read outstanding at the reset");
  b.reset();
  b.reqs.clear();
  b.reads.clear();
  b.list_owner.clear();
  b.sgl_segments.clear();
  b.next_send = 0;
  b.head = 0;
  b.req_valid = false;
  b.beat_source = -1;
  b.req_valid_percent = 100;
  for (int i = 0; i < 6; i++) add(b, 1, 100);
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

static void add_random_prp(Bench& b) {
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

static void test_random(Bench& b, int count) {
  b.req_valid_percent = int(b.run.range(30, 100));
  b.chunk_ready_percent = int(b.run.range(20, 100));
  b.hrd_ready_percent = int(b.run.range(20, 100));
  b.max_latency = int(b.run.range(50, 1000));
  b.min_latency = b.max_latency / 5;
  b.read_error_percent = 3;
  b.skip_percent = 10;
  for (int i = 0; i < count; i++) add_random_prp(b);
  b.run_all(20000000);
  b.run.note("reads %llu records %llu most reads out %llu", (unsigned long long)b.total_reads,
             (unsigned long long)b.total_records, (unsigned long long)b.max_reads_out);
}

// ------------------------------------------------------------------
// SGL tests
// ------------------------------------------------------------------
static SglShape sgl_shape(int segments, int per_segment, int sizes, uint64_t extra = 0) {
  SglShape shape;
  shape.segments = segments;
  shape.per_segment = per_segment;
  shape.sizes = sizes;
  shape.extra = extra;
  return shape;
}

// Read and Write lengths in 512-byte blocks, and now and then a Dataset Management range list
static uint32_t sgl_length(Run& run, uint64_t most = MAX_XFER) {
  if (run.chance(10)) return uint32_t(run.range(1, 256) * 16);
  switch (run.range(0, 3)) {
    case 0: return uint32_t(run.range(1, 8) * 512);
    case 1: return uint32_t(run.range(1, 64) * 512);
    case 2: return uint32_t(std::min<uint64_t>(most, run.range(1, 64) * 4096));
    default: return uint32_t(run.range(1, most / 512) * 512);
  }
}

static uint64_t sgl_extra(Run& run) { return run.chance(50) ? 0 : run.range(1, 16384) * 4; }

static void test_sgl_data_block(Bench& b) {
  for (uint32_t length : {512u, 4096u, 4608u, 8192u, 12288u, 65536u, uint32_t(MAX_XFER)}) {
    for (uint64_t offset : {0ull, 4ull, 2048ull, 4092ull}) {
      Request& r = b.add_sgl(length, sgl_shape(0, 1, SIZES_MIXED, offset == 4 ? 0 : sgl_extra(b.run)));
      r.prp1 = (r.prp1 & ~(PAGE - 1)) + offset;
    }
  }
  for (int i = 0; i < 30; i++) b.add_sgl(sgl_length(b.run), sgl_shape(0, 1, SIZES_MIXED, sgl_extra(b.run)));

  // A block of the largest length, and one of length 0, which leaves the list short
  Request& longest = b.add_sgl(4096, sgl_shape(0, 1, SIZES_MIXED));
  longest.prp2 = (longest.prp2 & ~0xffffffffull) | 0xfffffffcull;
  Request& empty = b.add_sgl(4096, sgl_shape(0, 1, SIZES_MIXED));
  empty.prp2 &= ~0xffffffffull;
  b.add_sgl(8192, sgl_shape(0, 1, SIZES_MIXED));
  b.run_all();
}

static void test_sgl_segment(Bench& b) {
  for (int i = 0; i < 40; i++) {
    int sizes = b.run.chance(25) ? SIZES_SMALL : SIZES_MIXED;
    uint64_t most = sizes == SIZES_SMALL ? 64 * 1024 : MAX_XFER;
    b.add_sgl(sgl_length(b.run, most), sgl_shape(1, 1, sizes, sgl_extra(b.run)));
  }
  b.run_all();
}

static void test_sgl_chain(Bench& b) {
  // The usual host driver layout: page-sized blocks, chained every 256 descriptors
  SglShape driver = sgl_shape(2, 256, SIZES_PAGE);
  driver.full = true;
  driver.contiguous = 0;
  b.add_sgl(1 << 20, driver);
  b.add_sgl(uint32_t(MAX_XFER), driver);
  b.add_sgl(128 * 1024, driver);

  // Segments of one to a few descriptors, some holding only the pointer to the next, and
  // some placed back to back, so a read that runs on into the next segment is caught
  for (int per_segment : {1, 2, 3, 8, 40}) {
    for (int i = 0; i < 6; i++) {
      SglShape shape = sgl_shape(2, per_segment + 1, SIZES_MIXED, sgl_extra(b.run));
      shape.packed = i % 2 == 1;
      b.add_sgl(sgl_length(b.run, 512 * 1024), shape);
    }
  }
  b.run_all(5000000);
}

// Chunks of many small blocks take many records, up to 512 for 1,024 blocks of 4 bytes
static void test_sgl_small_blocks(Bench& b) {
  SglShape tiny = sgl_shape(1, 1, SIZES_TINY);
  tiny.contiguous = 0;
  b.add_sgl(4096, tiny);
  tiny.segments = 2;
  tiny.per_segment = 256;
  tiny.full = true;
  b.add_sgl(8192, tiny);
  tiny.contiguous = 50;
  b.add_sgl(4096 + 512, tiny);
  for (int i = 0; i < 20; i++)
    b.add_sgl(sgl_length(b.run, 32 * 1024), sgl_shape(int(b.run.range(1, 2)), 16, SIZES_SMALL, sgl_extra(b.run)));
  b.run_all(5000000);
  b.run.note("%llu records, %llu with no bytes", (unsigned long long)b.sgl_records,
             (unsigned long long)b.empty_records);
  CHECK(b.run, b.sgl_records >= 512 + 1024, "only %llu records for the chunks of 4-byte blocks",
        (unsigned long long)b.sgl_records);
}

// One fault from the error table per request, on a needed descriptor or, with a longer list,
// on one past the transfer that must not be checked
static void test_sgl_errors(Bench& b) {
  const Stop kinds[] = {STOP_TYPE, STOP_COUNT, STOP_SEGMENT, STOP_DATA};
  int planted = 0, unneeded = 0;
  for (int i = 0; i < 120; i++) {
    Stop kind = kinds[i % 4];
    int segments = kind == STOP_COUNT ? 2 : int(b.run.range(0, 2));
    int sizes = b.run.chance(30) ? SIZES_SMALL : SIZES_MIXED;
    SglShape shape = sgl_shape(segments, int(b.run.range(2, 12)), sizes, sgl_extra(b.run));
    Request& r = b.add_sgl(sgl_length(b.run, sizes == SIZES_SMALL ? 32 * 1024 : 512 * 1024), shape);
    bool needed = !b.run.chance(25);
    if (b.plant(r, kind, needed)) {
      planted++;
      if (!needed) unneeded++;
    }
    if (b.run.chance(25)) b.add_sgl(sgl_length(b.run, 256 * 1024), sgl_shape(2, 6, SIZES_MIXED));
  }
  for (int i = 0; i < 16; i++) {
    SglShape shape = sgl_shape(int(b.run.range(0, 2)), int(b.run.range(2, 12)), SIZES_MIXED);
    shape.short_list = true;
    b.add_sgl(sgl_length(b.run, 512 * 1024), shape);
  }
  b.run_all(5000000);
  b.run.note("%d faults planted, %d of them past the transfer", planted, unneeded);
  const char* names[] = {"", "type", "count", "segment", "data block", "short list"};
  for (Stop stop : {STOP_TYPE, STOP_COUNT, STOP_SEGMENT, STOP_DATA, STOP_SHORT}) {
    b.run.note("%s: %d requests ended", names[stop], b.stops_seen[stop]);
    CHECK(b.run, b.stops_seen[stop] >= 5, "only %d requests ended by the %s check", b.stops_seen[stop],
          names[stop]);
  }
}

static void test_sgl_read_errors(Bench& b) {
  b.read_error_percent = 30;
  for (int i = 0; i < 40; i++)
    b.add_sgl(sgl_length(b.run, 512 * 1024), sgl_shape(int(b.run.range(1, 2)), int(b.run.range(2, 40)),
                                                       SIZES_MIXED, sgl_extra(b.run)));
  b.run_all(5000000);
  b.run.note("%d requests ended in Data Transfer Error, %llu segment reads through a pointer at fault",
             b.stops_seen[STOP_FAULT], (unsigned long long)b.faulty_pointer_reads);
  CHECK(b.run, b.stops_seen[STOP_FAULT] >= 5, "only %d requests ended in Data Transfer Error",
        b.stops_seen[STOP_FAULT]);
}

static void test_sgl_skip(Bench& b) {
  b.skip_percent = 60;
  b.skip_at = 1;
  b.min_latency = 50;
  b.max_latency = 400;
  for (int i = 0; i < 30; i++)
    b.add_sgl(sgl_length(b.run, 512 * 1024), sgl_shape(int(b.run.range(0, 2)), int(b.run.range(2, 20)),
                                                       SIZES_MIXED, sgl_extra(b.run)));
  b.run_all(5000000);
}

// Host reads stop in the middle of long segment chains, with one segment read held back.
// Each request ends, in Internal Error where a needed segment was never read.
static void test_sgl_read_stop(Bench& b) {
  b.min_latency = 20;
  b.max_latency = 400;
  b.chunk_ready_percent = 40;
  b.add_sgl(uint32_t(MAX_XFER), sgl_shape(2, 4, SIZES_PAGE));
  b.add_sgl(1 << 20, sgl_shape(2, 3, SIZES_MIXED));
  b.add_sgl(64 * 1024, sgl_shape(0, 1, SIZES_MIXED));
  b.add_sgl(uint32_t(MAX_XFER), sgl_shape(2, 2, SIZES_MIXED));
  b.add_request(0, 0, 40 * 4096, 4096 - 8 * 2);

  // A chain has one segment read out at a time, so one read out is enough here
  for (int i = 0; i < 200000 && (b.total_records < 3 || b.reads.empty()); i++) b.step();
  CHECK(b.run, !b.reads.empty() && b.total_records >= 3, "walk not under way: %zu reads out, %llu records",
        b.reads.size(), (unsigned long long)b.total_records);

  b.hrd_ready_percent = 0;
  for (int i = 0; i < 4000 && !b.dut->hrd_valid_o; i++) b.step();
  CHECK(b.run, b.dut->hrd_valid_o, "no segment read presented to stop on");
  b.hrd_en = false;
  for (int i = 0; i < 3; i++) b.step();
  b.hrd_ready_percent = 80;

  // Requests that arrive after the stop. The data block needs no read and completes.
  b.add_sgl(64 * 1024, sgl_shape(1, 1, SIZES_MIXED));
  b.add_sgl(8192, sgl_shape(0, 1, SIZES_MIXED));
  b.add_sgl(4096, sgl_shape(2, 2, SIZES_SMALL));
  b.run_all();
  b.run.note("%llu read taken after the stop, %d requests ended by it", (unsigned long long)b.reads_after_stop,
             b.stopped_ends);
  CHECK(b.run, b.reads_after_stop == 1, "%llu reads taken after the stop, expected the held one",
        (unsigned long long)b.reads_after_stop);
  CHECK(b.run, b.stopped_ends >= 3, "only %d requests ended in Internal Error", b.stopped_ends);
}

// PRP and SGL requests in one stream, with faults, failed reads, skips and back-pressure
static void test_sgl_random(Bench& b, int count) {
  b.req_valid_percent = int(b.run.range(30, 100));
  b.chunk_ready_percent = int(b.run.range(20, 100));
  b.hrd_ready_percent = int(b.run.range(20, 100));
  b.max_latency = int(b.run.range(50, 1000));
  b.min_latency = b.max_latency / 5;
  b.beat_gap_percent = int(b.run.range(0, 40));
  b.read_error_percent = 3;
  b.skip_percent = 10;
  const Stop kinds[] = {STOP_TYPE, STOP_COUNT, STOP_SEGMENT, STOP_DATA};
  for (int i = 0; i < count; i++) {
    if (b.run.chance(40)) {
      add_random_prp(b);
      continue;
    }
    int sizes = b.run.chance(20) ? SIZES_SMALL : SIZES_MIXED;
    SglShape shape = sgl_shape(int(b.run.range(0, 2)), int(b.run.range(2, 64)), sizes, sgl_extra(b.run));
    shape.short_list = b.run.chance(3);
    shape.packed = b.run.chance(20);
    Request& r = b.add_sgl(sgl_length(b.run, sizes == SIZES_SMALL ? 64 * 1024 : MAX_XFER), shape);
    if (b.run.chance(15)) b.plant(r, kinds[b.run.rand() % 4], !b.run.chance(25));
  }
  b.run_all(20000000);
  b.run.note("reads %llu records %llu (%llu SGL) most reads out %llu", (unsigned long long)b.total_reads,
             (unsigned long long)b.total_records, (unsigned long long)b.sgl_records,
             (unsigned long long)b.max_reads_out);
}

// Many descriptors a chunk and short latency, so segment reads return their beats back to back
static void test_sgl_burst(Bench& b) {
  b.full_rate();
  b.min_latency = 1;
  b.max_latency = 4;
  for (int i = 0; i < 24; i++) {
    SglShape shape = sgl_shape(2, 64, i % 2 ? SIZES_SMALL : SIZES_MIXED);
    shape.full = b.run.chance(50);
    b.add_sgl(uint32_t(b.run.range(16, 64) * 4096), shape);
  }
  b.run_all(5000000);
  b.run.note("%llu beats taken right after another", (unsigned long long)b.beat_runs);
  CHECK(b.run, b.beat_runs >= 1000, "only %llu beats came right after another", (unsigned long long)b.beat_runs);
}

// Lists far longer than the transfer, ending in descriptors of every type that are never
// needed, so none of them may be checked
static void test_sgl_long_list(Bench& b) {
  for (int i = 0; i < 24; i++) {
    SglShape shape = sgl_shape(int(b.run.range(1, 2)), int(b.run.range(2, 30)), SIZES_MIXED, sgl_extra(b.run));
    shape.junk = int(b.run.range(1, 2000));
    b.add_sgl(sgl_length(b.run, 256 * 1024), shape);
  }
  b.run_all(5000000);
  b.run.note("%llu reads, %llu records", (unsigned long long)b.total_reads, (unsigned long long)b.total_records);
}

// Under the gated clock, long segments whose first read ends early at a 512-byte boundary.
// The walker must issue the second read while the first is out, because no beat has come
// back yet to wake the clock. We send one request at a time, because a request waiting at
// the input would wake the clock too.
static void test_sgl_gated_reads(Bench& b) {
  b.gate = true;
  b.full_rate();
  b.min_latency = b.max_latency = 300;
  b.check_second_read = true;
  for (int i = 0; i < 24; i++) {
    b.add_sgl(32 * 1024, sgl_shape(1, 64, SIZES_SMALL));
    b.run_all();
  }
  b.run.note("%llu second segment reads checked", (unsigned long long)b.second_reads_checked);
  CHECK(b.run, b.second_reads_checked >= 8, "only %llu second segment reads checked",
        (unsigned long long)b.second_reads_checked);
}

// A consumer that takes few records while long segments of small blocks come back at once,
// so the descriptor buffer fills and reads must wait for room rather than hold the data
static void test_sgl_window(Bench& b) {
  b.full_rate();
  b.chunk_ready_percent = 3;
  b.min_latency = 1;
  b.max_latency = 8;
  for (int i = 0; i < 12; i++) {
    SglShape shape = sgl_shape(int(b.run.range(1, 2)), 300, SIZES_SMALL);
    shape.contiguous = 0;
    b.add_sgl(uint32_t(b.run.range(2, 8) * 4096), shape);
  }
  b.run_all(5000000);
  b.run.note("%llu reads, most out at once %llu", (unsigned long long)b.total_reads,
             (unsigned long long)b.max_reads_out);
}

// 512-byte requests whose SGL1 is one data block, every ready high. The top level must
// accept one such command every 40 cycles, so the walker must keep up with that.
static void test_sgl_pacing(Bench& b) {
  b.full_rate();
  for (int i = 0; i < 2000; i++) b.add_sgl(512, sgl_shape(0, 1, SIZES_MIXED, sgl_extra(b.run)));
  b.run_all();
  double cycles = double(b.last_record_cycle - b.first_record_cycle) / double(b.total_records - 1);
  b.run.note("%llu records in %llu cycles, %.3f records a cycle, one every %.2f cycles",
             (unsigned long long)b.total_records, (unsigned long long)(b.last_record_cycle - b.first_record_cycle),
             1.0 / cycles, cycles);
  CHECK(b.run, cycles <= 40.0, "one record every %.2f cycles, slower than one command every 40", cycles);
}

int main(int argc, char** argv) {
  Run run;
  run.test = "random";
  parse_args(run, argc, argv);
  run.watchdog = 5000;
  Bench b(run, argc, argv);
  const std::map<std::string, std::function<void(Bench&)>> tests = {
      {"prp1_only", test_prp1_only},
      {"prp2_page", test_prp2_page},
      {"prp2_list", test_prp2_list},
      {"list_chain", test_list_chain},
      {"max_transfer", test_max_transfer},
      {"offset_errors", test_offset_errors},
      {"list_misaligned", test_list_misaligned},
      {"read_errors", test_read_errors},
      {"skip", test_skip},
      {"prefetch", test_prefetch},
      {"back_to_back", test_back_to_back},
      {"transfer_offset", test_transfer_offset},
      {"hard_reset", [](Bench& b) { test_hard_reset(b, add_prp_pages); }},
      {"clear", [](Bench& b) { test_clear(b, add_prp_pages); }},
      {"read_stop", test_read_stop},
      {"read_stop_gated", [](Bench& b) { b.gate = true; test_read_stop(b); }},
      {"random", [](Bench& b) { test_random(b, 60); }},
      {"random_gated", [](Bench& b) { b.gate = true; test_random(b, 40); }},
      {"sgl_data_block", test_sgl_data_block},
      {"sgl_segment", test_sgl_segment},
      {"sgl_chain", test_sgl_chain},
      {"sgl_small_blocks", test_sgl_small_blocks},
      {"sgl_errors", test_sgl_errors},
      {"sgl_read_errors", test_sgl_read_errors},
      {"sgl_skip", test_sgl_skip},
      {"sgl_read_stop", test_sgl_read_stop},
      {"sgl_read_stop_gated", [](Bench& b) { b.gate = true; test_sgl_read_stop(b); }},
      {"sgl_random", [](Bench& b) { test_sgl_random(b, 60); }},
      {"sgl_random_gated", [](Bench& b) { b.gate = true; test_sgl_random(b, 40); }},
      {"sgl_burst", test_sgl_burst},
      {"sgl_pacing", test_sgl_pacing},
      {"sgl_window", test_sgl_window},
      {"sgl_gated_reads", test_sgl_gated_reads},
      {"sgl_long_list", test_sgl_long_list},
      {"sgl_clear", [](Bench& b) { test_clear(b, add_sgl_pages); }},
      {"sgl_hard_reset", [](Bench& b) { test_hard_reset(b, add_sgl_pages); }},
  };
  auto test = tests.find(run.test);
  if (test == tests.end())
    run.error("unknown test %s", run.test.c_str());
  else
    test->second(b);
  run.finish();
}
