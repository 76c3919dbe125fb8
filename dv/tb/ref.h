// Transaction-level reference model of the controller
#pragma once

#include <algorithm>
#include <array>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "peers.h"

namespace tb {

// Status as CQE DW3[31:17] without DNR and More: SCT [10:8], SC [7:0]
inline unsigned st(unsigned sct, unsigned sc) { return sct << 8 | sc; }
constexpr unsigned ST_OK = 0x000;
constexpr unsigned ST_INVALID_OPCODE = 0x001;
constexpr unsigned ST_INVALID_FIELD = 0x002;
constexpr unsigned ST_DATA_XFER = 0x004;
constexpr unsigned ST_INTERNAL = 0x006;
constexpr unsigned ST_ABORT_REQ = 0x007;
constexpr unsigned ST_INVALID_NS = 0x00b;
constexpr unsigned ST_SGL_SEG_INVALID = 0x00d;
constexpr unsigned ST_SGL_COUNT = 0x00e;
constexpr unsigned ST_SGL_LENGTH = 0x00f;
constexpr unsigned ST_SGL_TYPE = 0x011;
constexpr unsigned ST_PRP_OFFSET = 0x013;
constexpr unsigned ST_LBA_RANGE = 0x080;
constexpr unsigned ST_CQ_INVALID = 0x100;
constexpr unsigned ST_INVALID_QID = 0x101;
constexpr unsigned ST_INVALID_QSIZE = 0x102;
constexpr unsigned ST_INVALID_VECTOR = 0x108;
constexpr unsigned ST_MEDIA = 0x281;

constexpr unsigned NUM_QUEUES = 129;
constexpr unsigned MAX_XFER = 2u << 20;

// SGL descriptor types
constexpr unsigned SGL_DATA = 0x0, SGL_SEGMENT = 0x2, SGL_LAST = 0x3;

// Needed part of one data block: len bytes at addr hold transfer bytes from at
struct SglPiece {
  uint64_t addr;
  size_t len;
  size_t at;
  bool operator==(const SglPiece&) const = default;
};

// Segment that the walk can reach
struct SglSegment {
  uint64_t addr;
  uint64_t len;
};

// One command as the host sees it, with its expectation
struct Cmd {
  unsigned sqid = 0;
  uint16_t cid = 0;
  uint32_t dw[16]{};

  // Host data: transfer byte i sits at page[(offset + i) / 4096]
  std::vector<uint64_t> pages;
  std::vector<uint64_t> list_pages;
  bool list_entry_offset = false;
  unsigned offset = 0;
  size_t len = 0;
  bool c2h = false;
  std::vector<uint8_t> wdata;
  std::vector<uint8_t> expect;  // controller to host data
  std::vector<bool> expect_known;

  // SGL data pointer: the data block parts that hold the transfer, and the
  // segments the walk can reach, both from the model's own walk of host
  // memory. The builder's pieces place the data and must agree with it.
  bool sgl = false;
  std::vector<SglPiece> pieces;
  std::vector<SglSegment> segments;
  std::map<uint64_t, uint64_t> segment_read_end;  // by segment address, the end of its last read
  size_t sgl_fault_at = SIZE_MAX;  // transfer bytes before the descriptor at fault
  int sgl_intent = -1;              // status the builder meant, or -1

  // Expectation
  unsigned exp_status = ST_OK;
  bool any_status = false;
  std::set<unsigned> alt_status;  // other statuses the command may complete with
  bool check_dw0 = false;
  uint32_t exp_dw0 = 0;

  // Outcome
  bool done = false;
  bool dropped = false;
  unsigned status = 0;
  unsigned raw_status = 0;  // CQE DW3[31:17] as written
  bool dnr = false;
  uint32_t dw0 = 0;
  unsigned sqhd = 0;
  uint64_t submitted = 0, completed = 0;
  unsigned descs = 0;  // back-end descriptors seen
  std::function<void(Cmd&)> on_done;

  unsigned opcode() const { return dw[0] & 0xff; }
  uint64_t prp1() const { return dw[6] | (uint64_t)dw[7] << 32; }
  uint64_t prp2() const { return dw[8] | (uint64_t)dw[9] << 32; }
  uint64_t slba() const { return dw[10] | (uint64_t)dw[11] << 32; }
  unsigned nlb() const { return dw[12] & 0xffff; }
  bool sgl_command() const { return ((dw[0] >> 14) & 3) == 1 || ((dw[0] >> 14) & 3) == 2; }
  uint64_t host_addr(size_t i) const {
    if (sgl) {
      auto it = std::upper_bound(pieces.begin(), pieces.end(), i, [](size_t x, const SglPiece& p) { return x < p.at; });
      const SglPiece& p = *std::prev(it);
      return p.addr + (i - p.at);
    }
    return pages[(offset + i) / 4096] + (offset + i) % 4096;
  }
  // Needed part of a data block that holds a host address, or none
  const SglPiece* sgl_piece(uint64_t a) const {
    auto it = piece_at_.upper_bound(a);
    if (it == piece_at_.begin()) return nullptr;
    const SglPiece& p = pieces[std::prev(it)->second];
    return a < p.addr + p.len ? &p : nullptr;
  }
  void index_pieces() {
    piece_at_.clear();
    for (size_t k = 0; k < pieces.size(); k++)
      if (pieces[k].len) piece_at_[pieces[k].addr] = k;
  }
  bool may_end(unsigned s) const { return any_status || s == exp_status || alt_status.count(s); }

 private:
  std::map<uint64_t, size_t> piece_at_;
};
using CmdP = std::shared_ptr<Cmd>;

// Failures that reach a running command, each at the cycle its port showed
// it. Only the first to reach the command counts, and a later one changes
// nothing. A port shows a failure some cycles before the command sees it, so
// failures less than `margin` apart may count in either order.
struct RunFaults {
  std::vector<std::pair<uint64_t, unsigned>> seen;  // cycle, status

  void add(uint64_t cycle, unsigned status) { seen.push_back({cycle, status}); }
  // Statuses the command may complete with, given its status without them
  std::set<unsigned> allowed(unsigned clean, uint64_t margin) const {
    if (seen.empty()) return {clean};
    uint64_t first = UINT64_MAX;
    for (auto& f : seen) first = std::min(first, f.first);
    std::set<unsigned> out;
    for (auto& [cycle, status] : seen)
      if (cycle < first + margin) out.insert(status);
    return out;
  }
};

// Queue state the model keeps to predict queue creation
struct RefQueue {
  bool exists = false;
  uint64_t base = 0;
  unsigned size = 0;
  unsigned cqid = 0;
  unsigned vector = 0;
  bool ien = false;
};

// Messages that the host write queue had taken when a mask arrived still go
// out. From cycle S of the mask, at most two messages of a masked vector
// have their AW handshake, and at most two in all after the function mask
// or MSI-X disable. Each is among the first four AW handshakes from S, and
// with AWREADY high from S on each is out by S + 3 (interface
// specification, BAR0 registers, Masking under traffic).
constexpr unsigned MSIX_LATE_MESSAGES = 2;
constexpr unsigned MSIX_LATE_HANDSHAKES = 4;
constexpr uint64_t MSIX_LATE_CYCLES = 3;

// MSI-X vectors as the host programs them. With coalescing off every CQE of
// a CQ with IEN owes its vector one message. Once a vector can't signal,
// only late messages within the limits above may still go, and the others
// collapse into its pending bit. That bit sends one message built from the
// table as it stands when the vector can signal again. A release that meets
// a new mask before its AW is a late message or stays pending.
class MsixRef {
 public:
  struct Entry {
    uint64_t addr = 0;
    uint32_t data = 0;
    bool masked = true;
  };
  struct Vector {
    unsigned owed = 0;  // CQEs whose message has not had its AW handshake
    bool pending = false;
    bool blocked = true;
    uint64_t blocked_at = 0;  // cycle S of the mask
    Entry at_block;           // entry that late messages carry
    unsigned handshakes = 0;  // AW handshakes of any kind from S on
    unsigned late = 0;        // messages with their AW handshake from S on
    bool release = false;     // the pending bit owes one message
    Entry at_release;
    uint64_t release_at = 0;  // cycle of the unmask that owes the release
    // Across a controller reset: the pending bit it must keep, whether it
    // was masked at some point after the reset began, and the bit's range
    bool held_at_stop = false;
    bool masked_in_stop = false;
    bool pba_must = false, pba_may = false;
    bool spare = false;  // one release that may go out or not
    // With unmasks_in_flight: messages that may instead have been merged
    // into a release, and AW handshakes from cycle U of the last unmask
    unsigned optional = 0;
    bool merged_once = false;
    uint64_t unmasked_at = 0;
    unsigned since_unmask = 0;
  };

  Entry table[NUM_QUEUES];
  Vector vec[NUM_QUEUES];
  bool fmask = false, enabled = true;
  bool pins_off = false;
  std::function<void(unsigned v, bool blocked, uint64_t s, bool side_band)> on_block;
  uint64_t pins_at = 0;     // cycle S of the last function mask or disable
  unsigned late_total = 0;  // messages of any vector from then on
  unsigned late_most = 0, late_total_most = 0;

  // A controller reset or FLR builds no message from the cycle it begins
  // until its clear. Only messages already handed to the host write queue
  // still go out, and at most two of them can be there. A message that the
  // block held and had not handed over is dropped, and sets its pending bit
  // if it was a release or its vector was masked while it waited.
  bool stopped = false;
  uint64_t stop_at = 0;
  unsigned after_stop = 0;

  // A test that unmasks while CQEs are under way sets this. A CQE whose
  // message was read out of the table before the unmask took effect is
  // held and merged into the release, and one read out after it goes out
  // on its own, and the ports do not show which. That covers the CQEs owed
  // when the unmask is taken, and those already in the host write queue
  // then, which have their AW before cycle U or among the first four AW
  // handshakes from it. Each CQE gets at least one message, so at least one
  // of them is owed and the others are optional.
  bool unmasks_in_flight = false;

  bool deliverable(unsigned v) const { return enabled && !fmask && !table[v].masked; }
  // The next message of vector v may be the release of its pending bit
  bool releasing(unsigned v) const { return vec[v].release || vec[v].spare; }

  // rst_ni and FLR leave every vector masked and every pending bit clear
  void reset(uint64_t now) {
    for (unsigned v = 0; v < NUM_QUEUES; v++) {
      table[v].masked = true;
      vec[v] = Vector{};
      vec[v].blocked_at = now;
    }
    late_total = 0;
    stopped = false;
    after_stop = 0;
  }

  // Controller reset or FLR beginning in cycle r
  void stop(uint64_t r) {
    stopped = true;
    stop_at = r;
    after_stop = 0;
    for (auto& x : vec) {
      x.held_at_stop = x.pending && !x.release;
      x.masked_in_stop = x.blocked;
    }
  }

  // The clear of a controller reset keeps the table, the masks and the PBA.
  // A message that was read out of the table but not handed to the write
  // queue when the reset began may have set its pending bit or may be lost,
  // and a release under way may have cleared the bit or not. The bit is
  // then known only to lie between pba_must and pba_may, and the first PBA
  // read after the clear settles it (see learn). From the clear on, a
  // vector that can signal sends the message its pending bit holds, and no
  // message is built from a CQE until the next enable.
  void controller_clear() {
    stopped = false;
    for (unsigned v = 0; v < NUM_QUEUES; v++) {
      Vector& x = vec[v];
      x.optional = 0;
      x.merged_once = false;
      x.pba_must = x.held_at_stop;
      x.pba_may = x.pba_must || x.release || (x.owed > 0 && (x.blocked || x.masked_in_stop));
      x.owed = 0;
      x.release = false;
      x.spare = false;
      x.pending = x.pba_must;
      if (x.blocked) continue;
      x.at_release = table[v];
      x.release_at = 0;
      x.release = x.pba_must;
      x.spare = !x.pba_must && x.pba_may;
    }
  }

  // PBA bit v as read after a controller clear. Returns what is wrong, or
  // an empty string.
  std::string learn(unsigned v, bool bit) {
    Vector& x = vec[v];
    char why[160] = "";
    bool must = x.pba_must, may = x.pba_may;
    // A release may be under way, and clears the bit before its AW
    if (!x.blocked) {
      must = false;
      may = x.release || x.spare;
    }
    if (bit < must || bit > may)
      std::snprintf(why, sizeof why, "PBA bit %u reads %u after the controller reset, expected %s", v, bit,
                    must ? "1" : may ? "0 or 1" : "0");
    if (x.blocked) {
      x.pending = bit;
    } else if (bit && x.spare) {
      x.release = x.pending = true;
      x.spare = false;
    }
    x.pba_must = x.pba_may = bit;
    return why;
  }

  // Every message held back by a mask has set its pending bit, as a PBA
  // read well after the last CQE has shown
  void settle() {
    for (auto& x : vec) {
      if (x.blocked && x.owed) {
        x.pending = true;
        x.owed = 0;
      }
      x.optional = 0;
      x.merged_once = false;
    }
  }

  // Vectors that can signal and still owe a message, once the block has
  // had time to send it. Returns what is wrong, or an empty string.
  std::string owing() const {
    for (unsigned v = 0; v < NUM_QUEUES; v++) {
      const Vector& x = vec[v];
      if (!deliverable(v) || (!x.owed && !x.release)) continue;
      char why[160];
      std::snprintf(why, sizeof why, "vector %u can signal and still owes %u messages for CQEs%s", v, x.owed,
                    x.release ? " and one for its pending bit" : "");
      return why;
    }
    return "";
  }

  // Table word w of vector v. A mask counts from cycle s, the first cycle
  // its B response is valid, and an unmask from the cycle it is taken.
  void write(unsigned v, unsigned w, uint32_t value, uint64_t s) {
    Entry& e = table[v];
    if (w == 0) e.addr = (e.addr & ~0xffffffffull) | (value & ~3u);
    if (w == 1) e.addr = (e.addr & 0xffffffffull) | (uint64_t)value << 32;
    if (w == 2) e.data = value;
    if (w == 3) {
      e.masked = value & 1;
      update(v, s);
    }
  }

  // Side-band levels as the edge before cycle s sampled them
  void pins(bool function_mask, bool enable, uint64_t s) {
    if (function_mask == fmask && enable == enabled) return;
    fmask = function_mask;
    enabled = enable;
    bool off = fmask || !enabled;
    if (off && !pins_off) {
      pins_at = s;
      late_total = 0;
    }
    pins_off = off;
    for (unsigned v = 0; v < NUM_QUEUES; v++) update(v, s, true);
  }

  // A CQE on vector v with its AW handshake in cycle aw, after aw() has
  // counted it
  void cqe(unsigned v, uint64_t aw = 0) {
    Vector& x = vec[v];
    bool queued = !x.blocked && (aw < x.unmasked_at || x.since_unmask <= MSIX_LATE_HANDSHAKES);
    if (unmasks_in_flight && queued && (x.release || x.merged_once)) {
      x.optional++;
      return;
    }
    if (unmasks_in_flight && queued) x.merged_once = true;
    x.owed++;
  }

  // Cycle U of a Vector Control write that unmasked vector v
  void unmasked(unsigned v, uint64_t u) {
    Vector& x = vec[v];
    if (x.blocked || u < x.unmasked_at) return;
    x.unmasked_at = u;
    x.since_unmask = 0;
  }

  // Every host write, in AW order
  void aw(uint64_t cycle) {
    for (auto& x : vec) {
      if (x.blocked && cycle >= x.blocked_at) x.handshakes++;
      if (!x.blocked && cycle >= x.unmasked_at) x.since_unmask++;
    }
  }

  // PBA bit once every late message is out
  bool pba(unsigned v) const { return vec[v].pending || (vec[v].blocked && vec[v].owed > 0); }

  // A message whose AW handshake was in cycle aw, after aw() has counted it.
  // ready_through(from, to) tells whether AWREADY was high in every cycle
  // from one to the other. Returns what is wrong, or an empty string.
  std::string message(unsigned v, uint64_t aw, uint64_t addr, uint32_t data,
                      const std::function<bool(uint64_t, uint64_t)>& ready_through) {
    Vector& x = vec[v];
    char why[256] = "";
    Entry want = table[v];
    if (stopped && aw >= stop_at) {
      after_stop++;
      if (after_stop > MSIX_LATE_MESSAGES)
        std::snprintf(why, sizeof why, "message %u in all from cycle %llu, when the reset began, limit %u", after_stop,
                      (unsigned long long)stop_at, MSIX_LATE_MESSAGES);
      else if (!x.owed && x.release && x.release_at >= stop_at)
        std::snprintf(why, sizeof why, "release of vector %u unmasked in cycle %llu, after the reset began in %llu", v,
                      (unsigned long long)x.release_at, (unsigned long long)stop_at);
      if (why[0]) return why;
    }
    if (x.blocked && aw >= x.blocked_at) {
      x.late++;
      late_most = std::max(late_most, x.late);
      if (pins_off && aw >= pins_at) late_total_most = std::max(late_total_most, ++late_total);
      want = x.owed || !x.release ? x.at_block : x.at_release;
      if (!x.owed && !x.release)
        std::snprintf(why, sizeof why, "message of vector %u after its mask with no CQE before it", v);
      else
        std::snprintf(why, sizeof why, "%s", late_limits(v, aw, ready_through).c_str());
      settle_one(x);
    } else if (x.blocked) {
      // AW before cycle S of the mask
      want = x.owed || !x.release ? x.at_block : x.at_release;
      if (!x.owed && !x.release) std::snprintf(why, sizeof why, "message of vector %u with no CQE before it", v);
      settle_one(x);
    } else if (x.release) {
      want = x.at_release;
      x.release = false;
      x.pending = false;
    } else if (x.owed) {
      x.owed--;
    } else if (x.optional) {
      x.optional--;
    } else if (x.spare) {
      want = x.at_release;
      x.spare = false;
    } else {
      std::snprintf(why, sizeof why, "message of vector %u with no CQE before it", v);
    }
    if (!why[0] && (addr != want.addr || data != want.data))
      std::snprintf(why, sizeof why, "message of vector %u to %llx data %x, expected %llx data %x", v,
                    (unsigned long long)addr, data, (unsigned long long)want.addr, want.data);
    return why;
  }

  // Late limits of a message of a blocked vector with its AW handshake in
  // cycle aw, after message() has counted it
  std::string late_limits(unsigned v, uint64_t aw, const std::function<bool(uint64_t, uint64_t)>& ready_through) const {
    const Vector& x = vec[v];
    char why[200] = "";
    if (!x.blocked || aw < x.blocked_at) return why;
    if (x.late > MSIX_LATE_MESSAGES)
      std::snprintf(why, sizeof why, "vector %u sent message %u from cycle %llu of its mask, limit %u", v, x.late,
                    (unsigned long long)x.blocked_at, MSIX_LATE_MESSAGES);
    else if (pins_off && aw >= pins_at && late_total > MSIX_LATE_MESSAGES)
      std::snprintf(why, sizeof why, "message %u in all from cycle %llu of the function mask or disable, limit %u",
                    late_total, (unsigned long long)pins_at, MSIX_LATE_MESSAGES);
    else if (x.handshakes > MSIX_LATE_HANDSHAKES)
      std::snprintf(why, sizeof why, "message of masked vector %u is AW handshake %u from cycle %llu, limit %u", v,
                    x.handshakes, (unsigned long long)x.blocked_at, MSIX_LATE_HANDSHAKES);
    else if (aw > x.blocked_at + MSIX_LATE_CYCLES && ready_through(x.blocked_at, x.blocked_at + MSIX_LATE_CYCLES))
      std::snprintf(why, sizeof why, "message of masked vector %u in cycle S + %llu with AWREADY high, limit %llu", v,
                    (unsigned long long)(aw - x.blocked_at), (unsigned long long)MSIX_LATE_CYCLES);
    return why;
  }

 private:
  // A message of a blocked vector stands for a CQE, or else for a release
  // read out before the mask came back
  static void settle_one(Vector& x) {
    if (x.owed) {
      x.owed--;
    } else if (x.release) {
      x.release = false;
      x.pending = false;
    }
  }

  void update(unsigned v, uint64_t s, bool side_band = false) {
    Vector& x = vec[v];
    bool on = deliverable(v);
    if (x.blocked == !on) return;
    x.blocked = !on;
    if (on_block) on_block(v, x.blocked, s, side_band);
    if (x.blocked) {
      x.blocked_at = s;
      x.at_block = table[v];
      x.handshakes = 0;
      x.late = 0;
      if (stopped) x.masked_in_stop = true;
      return;
    }
    // The messages still owed were held back, and the pending bit sends one
    // for all of them. During a reset the messages owed are left for the
    // clear to judge.
    if (unmasks_in_flight && !stopped) {
      x.unmasked_at = s;
      x.since_unmask = 0;
      x.merged_once = x.owed > 0 && !x.pending;
      x.optional += x.owed - (x.merged_once ? 1 : 0);
      x.owed = x.merged_once ? 1 : 0;
    } else if (!stopped) {
      x.pending = x.pending || x.owed > 0;
      x.owed = 0;
    }
    if (x.pending) {
      x.release = true;
      x.at_release = table[v];
      x.release_at = s;
    }
  }
};

// Interrupt coalescing as the interface specification gives it (Firmware
// registers, Per-vector interrupt settings, and COAL writes under Requests
// that meet). A coalesced message comes between (TIME - 1) * COAL_TICK + 1
// and TIME * COAL_TICK + 139 cycles after the first CQE it covers, and a
// TIME written 0 closes an open timer within 132 cycles of the write, both
// plus the allowance below. We take a vector that fires at once, and a
// release, to be held to the same 139 cycles.
constexpr uint64_t COAL_LATE = 139;
constexpr uint64_t COAL_CLOSE_LATE = 132;
// The allowance adds one cycle for each busy cycle of the host write port,
// host read of a table address or data word, SQ tail doorbell, SQE
// reservation and SQE fetch-done, and for each timer run out or release of
// another vector. The port shows a doorbell or a fetch-done a few cycles
// before tn_qtab takes it, so port events count from COAL_LOOKBACK cycles
// before the window opens.
constexpr uint64_t COAL_LOOKBACK = 32;
// A vector that can't signal hides its expiries, so while it may have an
// open timer it counts once every COAL_BLOCKED_PERIOD cycles, and once at
// each mask, unmask and CQE. These count from COAL_BLOCKED_LOOKBACK cycles
// before the window opens, which takes in at least one period.
constexpr uint64_t COAL_BLOCKED_PERIOD = 128;
constexpr uint64_t COAL_BLOCKED_LOOKBACK = 160;
// Events hold a timer back near its end, and near its first CQE while that
// CQE's vector waits to reach tn_irq behind SQ table operations and stalls
// of the event slot. We take that wait to end within this many cycles of
// the CQE's AW handshake.
constexpr uint64_t COAL_ARRIVAL = 256;
// A timer can fire up to 512 ticks late with a very small COAL_TICK and a
// stalled host, because the stamps are 9 bits. We grant it once the
// allowance reaches half the stamp range.
constexpr uint64_t COAL_STAMP_TICKS = 512;
// A CQE reaches tn_irq a few cycles either side of what the port shows,
// and a register write takes effect a few cycles either side of PREADY
constexpr uint64_t COAL_SKEW = 16;

struct CoalSetting {
  uint64_t at = 0;  // cycle of the APB write's PREADY
  unsigned thr = 0, time = 0, tick = 48000;
  uint32_t cd[5]{};
  bool disabled(unsigned v) const { return (cd[v / 32] >> (v % 32)) & 1; }
  bool at_once(unsigned v, unsigned count) const { return v == 0 || disabled(v) || time == 0 || count > thr; }
  uint64_t tick_cycles() const { return tick ? tick : 65536; }
};

// Per vector, the model follows every state tn_irq may be in, given what
// the host port shows: a CQE may reach tn_irq just before or just after a
// timer ends or a setting changes, and both are allowed there. A state is
// dropped when a message does not fit it or its message is overdue, and a
// vector with no state left is an error.
//
// Masks are followed the same way (BAR0 registers, Masking under traffic
// and Release after an unmask). Counts and timers run on under a mask, and
// a fire then reads a masked entry, so it only sets the pending bit. At the
// mask, the oldest messages already fired may be in the host write queue
// and go out late, and the rest set the pending bit. The unmask owes one
// release if the bit is set, and nothing otherwise. A fire that meets the
// unmask may go out on its own or be merged into the release.
class CoalRef {
 public:
  enum Kind : uint8_t { AT_ONCE, TIMER, RELEASE };
  // A message owed by a fire or by a release, kept until its AW handshake.
  // For RELEASE, first_lo is the earliest AW and first_hi is cycle U. A late
  // one was fired before the mask and goes out among its late messages.
  struct Owed {
    Kind kind;
    uint64_t first_lo, first_hi;  // first CQE covered (the firing CQE for AT_ONCE)
    bool late = false;
    // A TIMER message's timer had run out by cycle `by`, so a setting whose
    // PREADY came more than COAL_SKEW later no longer applies to it. A write
    // is recorded in the cycle of its PREADY, so from t0 past that point
    // `settings` holds the number of settings that apply and `by` is 0.
    uint64_t by = UINT64_MAX;
    size_t settings = 0;
    auto operator<=>(const Owed&) const = default;
  };
  struct State {
    unsigned count = 0;  // CQEs aggregated under an open timer
    uint64_t first_lo = 0, first_hi = 0;
    std::vector<Owed> owed;
    unsigned optional = 0;  // messages that a reset lets through but does not owe
    bool pending = false;   // PBA bit of a masked vector
    bool operator==(const State&) const = default;
    bool quiet() const { return !count && owed.empty(); }
  };
  struct Vec {
    std::vector<State> states{State{}};
    // Not judged from a reset that meets a mask, a pending bit or a release
    // until a whole timer after nothing can be owed
    bool loose = false;
    uint64_t unblocked_at = UINT64_MAX, last_cqe = 0;
    bool blocked = false;
    uint64_t mask_at = 0;             // cycle S of the last mask
    uint64_t unmask_at = UINT64_MAX;  // cycle U of the last unmask
    unsigned handshakes = 0;          // AW handshakes of any kind from S on
  };
  struct Window {
    uint64_t lo, base, from;
    bool timer;
    uint64_t arrive_from = 0, arrive_to = 0;  // events that may hold the timer's start back
  };

  Vec vec[NUM_QUEUES];
  std::vector<CoalSetting> hist{CoalSetting{}};
  bool resetting = false;
  // Busy cycles of the host write port in [from, to)
  std::function<uint64_t(uint64_t from, uint64_t to)> port_wait;
  // Port events in [from, to) that may hold a message back
  std::function<uint64_t(uint64_t from, uint64_t to)> port_events;
  // Whether AWREADY was high in every cycle from one to the other
  std::function<bool(uint64_t from, uint64_t to)> ready_through;
  // No message or overdue check still to come names a cycle before this
  std::function<uint64_t()> horizon;
  static constexpr size_t MOST_STATES = 4096;

  // Figures
  uint64_t cqes = 0, messages = 0, loose_messages = 0, optional_messages = 0, timer_messages = 0;
  uint64_t stamp_grants = 0, most_states = 1, covered_states = 0;
  uint64_t masks = 0, unmasks = 0, late_messages = 0, release_messages = 0, pba_reads = 0;
  // Margins to the window edges, indexed by Kind
  int64_t least_early[3] = {INT64_MAX, INT64_MAX, INT64_MAX}, least_late[3] = {INT64_MAX, INT64_MAX, INT64_MAX};

  void pin_reset(uint64_t now) {
    hist.assign(1, CoalSetting{});
    hist[0].at = now;
    clear(now, true);
  }
  // Counts, timers and queued messages go with a controller clear. After a
  // controller reset, a vector that may keep a pending bit or a release is
  // left loose, and rst_ni or FLR clears every bit.
  void clear(uint64_t now, bool hard) {
    for (auto& x : vec) {
      bool carry = !hard && (x.loose || carries(x));
      x = Vec{};
      if (carry) {
        x.loose = true;
        x.unblocked_at = now;
      }
    }
    resetting = false;
  }
  void setting(uint32_t addr, uint32_t data, uint64_t at) {
    CoalSetting c = hist.back();
    c.at = at;
    if (addr == 0x020) {
      c.thr = data & 0xff;
      c.time = (data >> 8) & 0xff;
    } else if (addr == 0x024) {
      c.tick = data & 0xffff;
    } else {
      c.cd[(addr - 0x200) / 4] = data;
    }
    hist.push_back(c);
  }

  // Vector masked (b set) or able to signal again from cycle at, which is S
  // or U of the event. A vector met by a reset goes loose instead.
  void blocked(unsigned v, bool b, uint64_t at, bool side_band = false) {
    Vec& x = vec[v];
    hidden(at);
    if (resetting || x.loose) {
      if (b) {
        x.loose = true;
        x.unblocked_at = UINT64_MAX;
        x.states.assign(1, State{});
        x.mask_at = at;
        x.handshakes = 0;
      } else if (!resetting) {
        x.unblocked_at = at;
      }
      x.blocked = b;
      return;
    }
    if (b)
      mask(v, at);
    else
      unmask(v, at, side_band);
  }
  // A vector that is masked when the checks start, with its pending bit
  // known to be clear or else unknown
  void start_masked(unsigned v, uint64_t at, bool maybe_pending) {
    blocked(v, true, at);
    Vec& x = vec[v];
    if (x.loose || !maybe_pending) return;
    State t = x.states.front();
    t.pending = true;
    x.states.push_back(t);
  }
  // B response of a Vector Control write taken in cycle accepted. If that
  // write unmasked vector v, its release comes no earlier than the next cycle.
  void unmask_answered(unsigned v, uint64_t accepted, uint64_t b) {
    Vec& x = vec[v];
    if (x.loose || x.blocked || x.unmask_at != accepted) return;
    for (State& s : x.states)
      for (Owed& o : s.owed)
        if (o.kind == RELEASE && o.first_hi == x.unmask_at) o.first_lo = std::max(o.first_lo, b + 1);
  }

  // Every host write, in AW order
  void aw(uint64_t cycle) {
    for (auto& x : vec)
      if (cycle >= x.mask_at) x.handshakes++;
  }

  // No CQE or message is built once a reset has begun. A message already
  // fired may still be handed over, so it becomes optional, and so does one
  // of a timer that may have run out before the reset.
  void reset_begin(uint64_t r) {
    for (unsigned v = 0; v < NUM_QUEUES; v++) {
      Vec& x = vec[v];
      if (!x.loose && (x.blocked || carries(x))) {
        x.loose = true;
        x.unblocked_at = UINT64_MAX;
        x.states.assign(1, State{});
        continue;
      }
      for (State& s : x.states) {
        unsigned maybe = s.owed.size() + (s.count && timer_end(s.first_lo, true).at <= r + COAL_SKEW);
        s = State{0, 0, 0, {}, s.optional + maybe};
      }
    }
    resetting = true;
  }

  std::string cqe(unsigned v, uint64_t lo, uint64_t aw) {
    Vec& x = vec[v];
    cqes++;
    x.last_cqe = aw;
    if (x.blocked) hidden(aw);
    if (x.loose) return "";
    std::vector<size_t> cfgs = settings_between(lo > COAL_SKEW ? lo - COAL_SKEW : 0, aw + COAL_SKEW);
    std::vector<State> next;
    for (const State& s : x.states) {
      if (resetting) {
        State t = s;
        t.optional++;
        next.push_back(t);
        continue;
      }
      if (!s.count) {
        for (size_t i : cfgs) fresh(s, hist[i], v, lo, aw, next);
        continue;
      }
      Window w = window({TIMER, s.first_lo, s.first_hi});
      // The open timer takes the CQE
      if (lo <= deadline(w, lo))
        for (size_t i : cfgs) {
          State t = s;
          t.count++;
          if (hist[i].at_once(v, t.count)) {
            t.count = 0;
            fire(t, {AT_ONCE, lo, aw}, v, lo, next);
          } else {
            next.push_back(t);
          }
        }
      // The timer ran out first, and the CQE opens the next aggregate
      if (aw + COAL_SKEW >= w.lo) {
        State t = s;
        t.count = 0;
        std::vector<State> fired;
        fire(t, {TIMER, s.first_lo, s.first_hi, false, aw + COAL_SKEW}, v, w.lo, fired);
        for (const State& f : fired)
          for (size_t i : cfgs) fresh(f, hist[i], v, lo, aw, next);
      }
    }
    if (next.empty()) {
      x.states.assign(1, State{});
      char why[200];
      std::snprintf(why, sizeof why, "vector %u CQE @%llu fits no state of the model", v, (unsigned long long)aw);
      return why;
    }
    return settle(v, next, "CQE", aw);
  }

  std::string message(unsigned v, uint64_t m) {
    Vec& x = vec[v];
    messages++;
    if (x.loose) {
      loose_messages++;
      return "";
    }
    if (x.blocked) {
      std::string wrong = expire(v, m);
      if (!wrong.empty()) return wrong;
    }
    std::vector<State> next;
    bool optional = false, timer = false, late = false, release = false;
    for (const State& s : x.states) {
      if (s.optional) {
        State t = s;
        t.optional--;
        next.push_back(t);
        optional = true;
      }
      // Messages go out in the order they fired, except that a fire after
      // the unmask may pass the release
      size_t ahead = 0;
      for (size_t i = 0; i < s.owed.size(); i++) {
        const Owed& o = s.owed[i];
        Window w = window(o);
        if (fits(w, m, o.kind)) {
          State t = s;
          late |= o.late;
          release |= o.kind == RELEASE;
          t.owed.erase(t.owed.begin() + i);
          next.push_back(t);
          timer |= w.timer;
        }
        if (o.kind != RELEASE || o.late) break;
        ahead++;
      }
      if (ahead == s.owed.size() && s.count && !x.blocked) {
        Window w = window({TIMER, s.first_lo, s.first_hi});
        if (fits(w, m, TIMER)) {
          State t = s;
          t.count = 0;
          next.push_back(t);
          timer = true;
        }
      }
    }
    if (next.empty()) return why_message(v, m);
    optional_messages += optional;
    timer_messages += timer;
    late_messages += late;
    release_messages += release;
    return settle(v, next, "message", m);
  }

  // Called every cycle. A loose vector may have an open timer for one
  // timer length after its last CQE.
  void tick(uint64_t now) {
    if (now % COAL_BLOCKED_PERIOD) return;
    for (const Vec& x : vec) {
      if (!x.blocked) continue;
      bool open = x.loose ? x.last_cqe && now <= timer_end(x.last_cqe, false).at + COAL_LATE
                          : std::any_of(x.states.begin(), x.states.end(), [](const State& s) { return s.count; });
      if (open) hidden(now);
    }
  }

  // Drops states whose message is overdue at cycle now, when every AW
  // handshake up to now has been seen
  std::string check(uint64_t now) {
    std::string out;
    for (unsigned v = 0; v < NUM_QUEUES; v++) {
      Vec& x = vec[v];
      if (x.loose) {
        uint64_t from = std::max(x.unblocked_at, x.last_cqe);
        Window quiet{from, timer_end(from, false).at + COAL_CLOSE_LATE, from, true};
        if (x.unblocked_at != UINT64_MAX && now > deadline(quiet, now)) {
          x.loose = false;
          x.blocked = false;
          x.states.assign(1, State{});
        }
        continue;
      }
      if (x.blocked) {
        std::string wrong = expire(v, now);
        if (out.empty()) out = wrong;
      }
      std::vector<State> next;
      for (const State& s : x.states)
        if (!overdue(v, s, now) && !late_gone(v, s, now)) next.push_back(s);
      if (next.size() == x.states.size()) continue;
      if (next.empty()) {
        if (out.empty()) out = why_overdue(v, x.states.front(), now);
        next.assign(1, State{});
      }
      x.states = next;
    }
    return out;
  }

  // PBA bit v as a read returned it in cycle at. Bits that a message still
  // under way may set or clear are taken either way, and the states that
  // the bit rules out are dropped. Returns what is wrong, or an empty string.
  std::string pba(unsigned v, bool bit, uint64_t at) {
    Vec& x = vec[v];
    if (x.loose) return "";
    pba_reads++;
    if (x.blocked) {
      std::string wrong = expire(v, at);
      if (!wrong.empty()) return wrong;
    }
    std::vector<State> next;
    for (const State& s : x.states)
      if (pba_may(x, s, bit)) next.push_back(s);
    if (next.empty()) {
      const State& s = x.states.front();
      char why[200];
      std::snprintf(why, sizeof why, "PBA bit %u reads %u @%llu, expected %u (%s, %zu messages owed)", v, bit,
                    (unsigned long long)at, !bit, x.blocked ? "masked" : "unmasked", s.owed.size());
      State t = s;
      t.pending = bit;
      x.states.assign(1, t);
      return why;
    }
    return settle(v, next, "PBA read", at);
  }

  bool idle() const {
    for (const Vec& x : vec) {
      if (x.loose && x.unblocked_at != UINT64_MAX) return false;
      if (x.loose) continue;
      for (const State& s : x.states)
        if (!s.quiet()) return false;
    }
    return true;
  }

  // Earliest (most ticks each setting allows) or latest (fewest) cycle a
  // timer whose first CQE came at `first` runs out, under the settings as
  // written since. by_write is set when a later write ends it.
  struct End {
    uint64_t at;
    bool by_write;
  };
  End timer_end(uint64_t first, bool earliest, size_t settings = SIZE_MAX) const {
    size_t n = std::min(settings, hist.size());
    size_t i = setting_at(first, n);
    uint64_t s = first;
    uint64_t ticks = 0;
    for (;; i++) {
      const CoalSetting& c = hist[i];
      bool later = s != first;
      uint64_t e = i + 1 < n ? hist[i + 1].at : UINT64_MAX;
      uint64_t len = c.tick_cycles();
      uint64_t skew = later ? COAL_SKEW : 0;
      if (c.time == 0 || c.time <= ticks) return {earliest ? s - skew : s + skew, true};
      uint64_t need = c.time - ticks;
      uint64_t t = earliest ? s + (need - 1) * len + 1 : s + need * len;
      if (t < e) return {earliest ? t - skew : t + skew, false};
      uint64_t n = e - s;
      // A tick under way when COAL_TICK changes may end at once
      bool retick = hist[i + 1].tick != c.tick;
      ticks += earliest ? (n + len - 1) / len + retick : n / len;
      s = e;
    }
  }

  Window window(const Owed& o) const {
    if (o.kind == AT_ONCE) return {o.first_hi + 1, o.first_hi + COAL_LATE, o.first_lo, false};
    if (o.kind == RELEASE) return {o.first_lo, o.first_hi + COAL_LATE, o.first_hi, false};
    size_t n = applying(o);
    End a = timer_end(o.first_lo, true, n), b = timer_end(o.first_hi, false, n);
    uint64_t lo = std::max(a.at, o.first_lo + 1);
    uint64_t base = b.at + (b.by_write ? COAL_CLOSE_LATE : COAL_LATE);
    return {lo, base, before(lo, COAL_SKEW), true, before(o.first_lo, COAL_LOOKBACK), o.first_hi + COAL_ARRIVAL};
  }

  uint64_t deadline(const Window& w, uint64_t until) {
    uint64_t wait = allowance(w, until);
    uint64_t d = w.base + wait;
    uint64_t len = hist.back().tick_cycles();
    if (w.timer && wait >= COAL_STAMP_TICKS / 2 * len) d += COAL_STAMP_TICKS * len;
    return d;
  }

  // Every window counts the same kinds of events, each over its own part
  // [from, to) of the cycles before until
  enum EventKind : uint8_t { BUSY, PORT, HIDDEN };
  struct Part {
    EventKind kind;
    uint64_t from, to;
  };
  std::array<Part, 6> parts(const Window& w) const {
    return {{{BUSY, w.from, UINT64_MAX},
             {PORT, before(w.from, COAL_LOOKBACK), UINT64_MAX},
             {HIDDEN, before(w.from, COAL_BLOCKED_LOOKBACK), UINT64_MAX},
             {BUSY, w.arrive_from, w.arrive_to},
             {PORT, w.arrive_from, w.arrive_to},
             {HIDDEN, before(w.arrive_from, COAL_BLOCKED_LOOKBACK), w.arrive_to}}};
  }
  uint64_t events(EventKind kind, uint64_t from, uint64_t to) const {
    if (to <= from) return 0;
    switch (kind) {
      case BUSY:
        return port_wait ? port_wait(from, to) : 0;
      case PORT:
        return port_events ? port_events(from, to) : 0;
      default:
        return std::lower_bound(hidden_.begin(), hidden_.end(), to) -
               std::lower_bound(hidden_.begin(), hidden_.end(), from);
    }
  }
  uint64_t allowance(const Window& w, uint64_t until) const {
    uint64_t sum = 0;
    for (const Part& p : parts(w)) sum += events(p.kind, p.from, std::min(until, p.to));
    return sum;
  }

 private:
  static bool carries(const Vec& x) {
    for (const State& s : x.states) {
      if (s.pending) return true;
      for (const Owed& o : s.owed)
        if (o.late || o.kind == RELEASE) return true;
    }
    return false;
  }

  static uint64_t before(uint64_t c, uint64_t n) { return c > n ? c - n : 0; }

  // Hidden events of vectors that can't signal, in cycle order. One that
  // the model learns late is placed no earlier than the horizon, so that a
  // comparison made at an earlier t0 stays valid.
  std::vector<uint64_t> hidden_;
  void hidden(uint64_t c) {
    if (horizon) c = std::max(c, horizon());
    hidden_.insert(std::upper_bound(hidden_.begin(), hidden_.end(), c), c);
  }

  size_t setting_at(uint64_t c, size_t n = SIZE_MAX) const {
    size_t i = std::min(n, hist.size()) - 1;
    while (i > 0 && hist[i].at > c) i--;
    return i;
  }
  // Settings that apply to the timer of message o
  size_t applying(const Owed& o) const {
    if (o.settings) return o.settings;
    if (o.by == UINT64_MAX) return SIZE_MAX;
    return setting_at(o.by + COAL_SKEW) + 1;
  }
  std::vector<size_t> settings_between(uint64_t from, uint64_t to) const {
    std::vector<size_t> out{setting_at(from)};
    for (size_t i = out[0] + 1; i < hist.size() && hist[i].at <= to; i++) out.push_back(i);
    return out;
  }

  void fresh(State t, const CoalSetting& c, unsigned v, uint64_t lo, uint64_t aw, std::vector<State>& next) {
    if (c.at_once(v, 1)) {
      fire(t, {AT_ONCE, lo, aw}, v, lo, next);
      return;
    }
    t.count = 1;
    t.first_lo = lo;
    t.first_hi = aw;
    next.push_back(t);
  }

  // A fire no earlier than cycle fire_lo. Under a mask it sets the pending
  // bit, unless it came before cycle S and the message is one of the late
  // ones. Near an unmask it may be held and merged into the release.
  void fire(State t, Owed o, unsigned v, uint64_t fire_lo, std::vector<State>& next) {
    const Vec& x = vec[v];
    if (x.blocked) {
      if (fire_lo < x.mask_at + COAL_SKEW) {
        State a = t;
        o.late = true;
        a.owed.push_back(o);
        next.push_back(a);
      }
      t.pending = true;
      next.push_back(t);
      return;
    }
    bool merge = x.unmask_at != UINT64_MAX && fire_lo < x.unmask_at + COAL_SKEW &&
                 std::any_of(t.owed.begin(), t.owed.end(), [](const Owed& q) { return q.kind == RELEASE; });
    if (merge) next.push_back(t);
    t.owed.push_back(o);
    next.push_back(t);
  }

  // Mask in cycle S. Of the messages already fired, the oldest ones, at
  // most the late limit, may be in the host write queue, and the others are
  // held back and set the pending bit.
  void mask(unsigned v, uint64_t s) {
    Vec& x = vec[v];
    masks++;
    x.blocked = true;
    x.mask_at = s;
    x.handshakes = 0;
    std::vector<State> next;
    for (const State& st : x.states) {
      size_t n = st.owed.size();
      for (size_t k = 0; k <= std::min<size_t>(n, MSIX_LATE_MESSAGES); k++) {
        State t = st;
        t.owed.resize(k);
        for (Owed& o : t.owed) o.late = true;
        t.pending = st.pending || k < n;
        next.push_back(t);
      }
    }
    settle(v, next, "mask", s);
  }

  // Unmask in cycle U. A timer that ran out under the mask, or as it was
  // lifted, has set the pending bit, and the bit owes one release.
  void unmask(unsigned v, uint64_t u, bool side_band) {
    Vec& x = vec[v];
    unmasks++;
    expire(v, u + COAL_SKEW);
    x.blocked = false;
    x.unmask_at = u;
    for (State& s : x.states) {
      if (!s.pending) continue;
      s.pending = false;
      s.owed.push_back({RELEASE, u + (side_band ? 3 : 1), u});
    }
    std::vector<State> next = x.states;
    settle(v, next, "unmask", u);
  }

  // Open timers of a masked vector that may have run out by cycle now fire
  // into the pending bit, and those overdue must have
  std::string expire(unsigned v, uint64_t now) {
    Vec& x = vec[v];
    std::vector<State> next;
    bool changed = false;
    for (const State& s : x.states) {
      if (!s.count) {
        next.push_back(s);
        continue;
      }
      Window w = window({TIMER, s.first_lo, s.first_hi});
      if (now + COAL_SKEW >= w.lo) {
        State t = s;
        t.count = 0;
        fire(t, {TIMER, s.first_lo, s.first_hi, false, now + COAL_SKEW}, v, w.lo, next);
        changed = true;
      }
      if (now <= deadline(w, now))
        next.push_back(s);
      else
        changed = true;
    }
    if (!changed) return "";
    return settle(v, next, "timer under the mask", now);
  }

  bool fits(const Window& w, uint64_t m, Kind kind) {
    uint64_t d = deadline(w, m);
    if (m < w.lo || m > d) return false;
    least_early[kind] = std::min(least_early[kind], (int64_t)(m - w.lo));
    least_late[kind] = std::min(least_late[kind], (int64_t)(d - m));
    if (m > w.base + allowance(w, m)) stamp_grants++;
    return true;
  }

  bool overdue(unsigned v, const State& s, uint64_t now) {
    for (const Owed& o : s.owed)
      if (now > deadline(window(o), now)) return true;
    return s.count && !vec[v].blocked && now > deadline(window({TIMER, s.first_lo, s.first_hi}), now);
  }

  // A late message goes out among the first four AW handshakes from cycle
  // S, and by S + 3 when AWREADY is high from S on
  bool late_gone(unsigned v, const State& s, uint64_t now) const {
    const Vec& x = vec[v];
    bool late = std::any_of(s.owed.begin(), s.owed.end(), [](const Owed& o) { return o.late; });
    if (!late) return false;
    if (x.handshakes >= MSIX_LATE_HANDSHAKES) return true;
    return now > x.mask_at + MSIX_LATE_CYCLES && ready_through &&
           ready_through(x.mask_at, x.mask_at + MSIX_LATE_CYCLES);
  }

  // Whether state s allows PBA bit `bit`. A late message may still be
  // held back and set the bit, and a release clears it before its AW.
  static bool pba_may(const Vec& x, const State& s, bool bit) {
    bool late = std::any_of(s.owed.begin(), s.owed.end(), [](const Owed& o) { return o.late; });
    bool release = std::any_of(s.owed.begin(), s.owed.end(), [](const Owed& o) { return o.kind == RELEASE; });
    if (x.blocked) return late ? bit || !s.pending : bit == s.pending;
    return release || !bit;
  }

  std::string settle(unsigned v, std::vector<State>& next, const char* what, uint64_t at) {
    uint64_t t0 = horizon ? std::min(at, horizon()) : 0;
    for (State& s : next)
      for (Owed& o : s.owed)
        if (o.kind == TIMER && !o.settings && o.by != UINT64_MAX && o.by + COAL_SKEW < t0) {
          o.settings = applying(o);
          o.by = 0;
        }
    std::sort(next.begin(), next.end(), [](const State& a, const State& b) {
      return std::tie(a.count, a.first_lo, a.first_hi, a.optional, a.pending, a.owed) <
             std::tie(b.count, b.first_lo, b.first_hi, b.optional, b.pending, b.owed);
    });
    next.erase(std::unique(next.begin(), next.end()), next.end());
    drop_covered(next, t0);
    most_states = std::max<uint64_t>(most_states, next.size());
    if (next.size() > MOST_STATES) {
      vec[v].states.assign(1, State{});
      vec[v].loose = true;
      vec[v].unblocked_at = vec[v].blocked ? UINT64_MAX : at;
      char why[200];
      std::snprintf(why, sizeof why, "vector %u has more than %zu states after the %s @%llu", v, MOST_STATES, what,
                    (unsigned long long)at);
      return why;
    }
    vec[v].states = std::move(next);
    return "";
  }

  // While the host write port stays busy no deadline passes, so a vector
  // keeps one state for every way its CQEs may have split into messages.
  // We drop a state when another one with the same open timer and flags
  // owes as many messages and allows each of them at least as long from
  // cycle t0 on, because the other then accepts every message sequence it
  // does and is never overdue first. Nothing later looks at an owed window
  // before t0. A timer message is compared only once its settings are
  // fixed, because a setting write still moves the window of an open timer.
  //
  // Messages leave in order, so an owed message must in effect go out by
  // the earliest deadline of itself and every message owed after it, and
  // we compare these suffix minima. Every window counts each kind of event
  // from its own start, so from t0 the deadlines of windows that have
  // started all move on by the same events, and each is an offset from t0
  // plus those. A part that starts after t0, or ends after it, leaves the
  // offset within a range (span). A mask keeps only the oldest late
  // messages, for which the suffix minimum no longer holds, so those are
  // also compared one by one.
  // A release can be passed, so a state that owes one is compared one by
  // one throughout. A timer message whose settings are not yet fixed must be
  // the same in both states, and it is left out of the minima because a
  // write moves it alike in both.
  //
  // An AT_ONCE and a TIMER message may cover each other. The stamp grant is
  // left out of the comparison, so a dropped state can lose a grant that
  // the kept one does not get. That only narrows what is accepted, and a
  // message that only such a grant explains fails the test.
  struct Summary {
    std::vector<Window> windows;
    std::vector<int64_t> least, most;  // suffix minima of the deadline offsets
    bool ordered = true;
  };
  Summary summary(const State& s, uint64_t t0) const {
    Summary out;
    size_t n = s.owed.size();
    out.windows.reserve(n);
    for (const Owed& o : s.owed) {
      out.windows.push_back(window(o));
      out.ordered &= o.kind != RELEASE;
    }
    out.least.assign(n + 1, INT64_MAX);
    out.most.assign(n + 1, INT64_MAX);
    for (size_t i = n; i-- > 0;) {
      const Window& w = out.windows[i];
      int64_t lower, upper;
      if (s.owed[i].kind == TIMER && !s.owed[i].settings) {
        lower = upper = INT64_MAX;
      } else {
        Span range = span(w, t0);
        lower = (int64_t)w.base + range.lo - (int64_t)t0;
        upper = (int64_t)w.base + range.hi - (int64_t)t0;
      }
      out.least[i] = std::min(out.least[i + 1], lower);
      out.most[i] = std::min(out.most[i + 1], upper);
    }
    return out;
  }
  // Allowance of w beyond the events that every window counts from t0 on.
  // A part still open at t0 leaves it unbounded above. One that starts
  // after t0 lowers it by its events from t0 to its start, which for busy
  // cycles are at most one a cycle and for other events are not bounded.
  struct Span {
    int64_t lo, hi;
  };
  static constexpr int64_t FAR = INT64_MAX / 8;
  Span span(const Window& w, uint64_t t0) const {
    Span out{0, 0};
    for (const Part& p : parts(w)) {
      if (p.to <= p.from) continue;
      int64_t known = (int64_t)events(p.kind, p.from, std::min(t0, p.to));
      if (p.to != UINT64_MAX && p.to > t0) {
        out.lo += known;
        out.hi = FAR;
      } else if (p.from <= t0) {
        out.lo += known;
        out.hi += known;
      } else {
        out.lo -= p.kind == BUSY ? (int64_t)(p.from - t0) : FAR;
      }
    }
    out.lo = std::max(out.lo, -FAR);
    out.hi = std::min(out.hi, FAR);
    return out;
  }
  // Every part of x takes in the same part of y, so the allowance of x is
  // never the smaller one
  bool takes_in(const Window& x, const Window& y) const {
    std::array<Part, 6> a = parts(x), b = parts(y);
    for (size_t k = 0; k < a.size(); k++)
      if (b[k].to > b[k].from && (a[k].from > b[k].from || a[k].to < b[k].to)) return false;
    return true;
  }
  bool later_deadline(const Window& x, const Window& y, uint64_t t0) const {
    if (x.base >= y.base && takes_in(x, y)) return true;
    return (int64_t)x.base + span(x, t0).lo >= (int64_t)y.base + span(y, t0).hi;
  }
  bool covers(const Owed& a, const Owed& b, const Window& x, const Window& y, uint64_t t0, bool deadline) const {
    if (a == b) return true;
    if (a.late != b.late || a.kind == RELEASE || b.kind == RELEASE) return false;
    if ((a.kind == TIMER && !a.settings) || (b.kind == TIMER && !b.settings)) return false;
    if (x.lo > std::max(y.lo, t0) || std::max(x.from, t0) > std::max(y.from, t0)) return false;
    return !deadline || later_deadline(x, y, t0);
  }
  bool covers(const State& a, const Summary& sa, const State& b, const Summary& sb, uint64_t t0) const {
    if (a.count != b.count || a.first_lo != b.first_lo || a.first_hi != b.first_hi || a.pending != b.pending ||
        a.optional < b.optional || a.owed.size() != b.owed.size())
      return false;
    bool ordered = sa.ordered && sb.ordered;
    for (size_t i = 0; i < a.owed.size(); i++) {
      bool one_by_one = !ordered || i < MSIX_LATE_MESSAGES;
      if (!covers(a.owed[i], b.owed[i], sa.windows[i], sb.windows[i], t0, one_by_one)) return false;
      if (ordered && sa.least[i] < sb.most[i]) return false;
    }
    return true;
  }
  void drop_covered(std::vector<State>& next, uint64_t t0) {
    if (!t0 || next.size() < 2) return;
    std::vector<Summary> sums;
    sums.reserve(next.size());
    for (const State& s : next) sums.push_back(summary(s, t0));
    std::vector<size_t> kept;
    for (size_t j = 0; j < next.size(); j++) {
      auto above = [&](size_t k) { return covers(next[k], sums[k], next[j], sums[j], t0); };
      auto below = [&](size_t k) { return covers(next[j], sums[j], next[k], sums[k], t0); };
      if (std::any_of(kept.begin(), kept.end(), above)) {
        covered_states++;
        continue;
      }
      size_t before = kept.size();
      std::erase_if(kept, below);
      covered_states += before - kept.size();
      kept.push_back(j);
    }
    std::sort(kept.begin(), kept.end());
    std::vector<State> out;
    out.reserve(kept.size());
    for (size_t k : kept) out.push_back(std::move(next[k]));
    next = std::move(out);
  }

  static const char* kind_name(const Owed& o) {
    return o.kind == RELEASE ? "release" : o.kind == TIMER ? "timer" : "at once";
  }

  std::string why_message(unsigned v, uint64_t m) {
    const Vec& x = vec[v];
    const State& s = x.states.front();
    char why[300];
    bool pending = s.pending;
    if (s.owed.empty() && !s.count && x.blocked) {
      std::snprintf(why, sizeof why, "vector %u message @%llu with no CQE that owes one, masked from @%llu", v,
                    (unsigned long long)m, (unsigned long long)x.mask_at);
    } else if (s.owed.empty() && !s.count) {
      std::snprintf(why, sizeof why, "vector %u message @%llu with no CQE that owes one", v, (unsigned long long)m);
    } else if (s.owed.empty() && x.blocked) {
      std::snprintf(why, sizeof why, "vector %u message @%llu under its mask from @%llu for a timer opened @%llu", v,
                    (unsigned long long)m, (unsigned long long)x.mask_at, (unsigned long long)s.first_hi);
    } else {
      Owed o = s.owed.empty() ? Owed{TIMER, s.first_lo, s.first_hi} : s.owed.front();
      Window w = window(o);
      uint64_t wait = allowance(w, m);
      std::snprintf(why, sizeof why,
                    "vector %u message @%llu for CQEs from @%llu (%s), expected from @%llu to @%llu (allowance %llu)",
                    v, (unsigned long long)m, (unsigned long long)o.first_hi, kind_name(o), (unsigned long long)w.lo,
                    (unsigned long long)deadline(w, m), (unsigned long long)wait);
    }
    vec[v].states.assign(1, State{});
    vec[v].states.front().pending = pending;
    return why;
  }

  std::string why_overdue(unsigned v, const State& s, uint64_t now) {
    Owed o = s.owed.empty() ? Owed{TIMER, s.first_lo, s.first_hi} : s.owed.front();
    Window w = window(o);
    char why[300];
    if (late_gone(v, s, now))
      std::snprintf(why, sizeof why,
                    "vector %u has no late message by @%llu, %u AW handshakes from its mask @%llu, and the model "
                    "allows no pending bit instead",
                    v, (unsigned long long)now, vec[v].handshakes, (unsigned long long)vec[v].mask_at);
    else
      std::snprintf(why, sizeof why,
                    "vector %u has no message by @%llu for CQEs from @%llu (%s, %u aggregated), due by @%llu", v,
                    (unsigned long long)now, (unsigned long long)o.first_hi, kind_name(o), s.count,
                    (unsigned long long)deadline(w, now));
    return why;
  }
};

// Firmware policy for admin commands it answers itself
struct FwPolicy {
  static constexpr uint32_t NUM_QUEUES_DW0 = 127u << 16 | 127u;
  static uint8_t identify_byte(unsigned cns, unsigned i) { return (uint8_t)(i * 7 + cns * 13 + (i >> 8)); }
  static uint8_t log_byte(unsigned lid, unsigned i) { return (uint8_t)(i * 11 + lid * 5 + (i >> 9)); }
  // Sizes of the transfer requests firmware splits its data into, clipped
  // at every 4 KiB of transfer offset
  static constexpr unsigned PIECES[] = {1024, 3072, 512, 2560, 4096, 1536, 2048, 4};
};

// Why the mailbox refuses a request, and the request codes of MB_REFUSE
enum MbCause { MB_TAKEN, MB_NOT_OWNED, MB_BAD_XFER, MB_XFER_FULL, MB_CPL_FULL };
enum MbRequest { MB_REQ_XFER = 1, MB_REQ_CPL = 2, MB_REQ_HOLD = 3 };

// The answer a request is owed. With `either` set the model cannot tell,
// and the answer seen is taken as right.
struct MbAnswer {
  MbCause cause = MB_TAKEN;
  bool either = false;
  bool refused() const { return cause != MB_TAKEN; }
};

// Admin tags as firmware owns them. A tag is owned from the MB_POP read
// that hands it out until its CPL_CTRL is taken. The controller clear and
// rst_ni drop every tag with the transfers and completions queued for it.
// A request for a tag not owned is refused whatever else is wrong with it,
// and is the only kind of refusal that MB_REFUSE and event 10 record.
class RefMailbox {
 public:
  static constexpr unsigned ADMIN_TAGS = 16;
  static constexpr unsigned XFER_SLOTS = 4, CPL_SLOTS = 4;

  bool owned[ADMIN_TAGS]{};
  bool popped[ADMIN_TAGS]{};   // handed out since the last clear, owned or not
  bool marked[ADMIN_TAGS]{};   // MB_HOLD marks
  std::deque<unsigned> xfers;  // tags of taken transfers whose done event firmware has not read
  unsigned cpl_open = 0;       // taken completions whose CQE the host has not seen
  uint32_t offset = 0;         // XFER_OFFSET as last written, all ones when unknown
  // From the CTL_ACK write that ends a reset until the next enable we do
  // not know in which APB transfer the clear came, so a tag owned before
  // it may be refused or taken
  bool unsure = false;

  // Refusals since MB_REFUSE was last cleared, and event 10
  struct Refusal {
    unsigned tag;
    MbRequest request;
  };
  std::vector<Refusal> refusals;
  bool event = false;
  // A refusal of unknown kind came in the unsure window
  bool refuse_unknown = false, event_unknown = false;

  void clear() {
    for (unsigned t = 0; t < ADMIN_TAGS; t++) owned[t] = popped[t] = marked[t] = false;
    xfers.clear();
    cpl_open = 0;
    unsure = false;
  }
  void acknowledged() { unsure = true; }
  void pin_reset() {
    clear();
    offset = ~0u;
    refusals.clear();
    refuse_unknown = event = event_unknown = false;
  }
  void pop(unsigned tag) { owned[tag] = popped[tag] = true; }

  bool owns(unsigned tag) const { return tag < ADMIN_TAGS && owned[tag]; }
  bool bad_xfer(uint32_t ctrl) const {
    unsigned len = (ctrl >> 13) & 0x1fff;
    return len == 0 || len > 4096 || (len & 3) || (offset != ~0u && offset % 4096 + len > 4096);
  }

  MbAnswer xfer(uint32_t ctrl) const {
    unsigned tag = ctrl & 1023;
    if (!owns(tag)) return {MB_NOT_OWNED};
    if (bad_xfer(ctrl)) return {MB_BAD_XFER};
    if (offset == ~0u) return {MB_TAKEN, true};
    if (xfers.size() >= XFER_SLOTS) return {MB_XFER_FULL, unsure};
    return {MB_TAKEN, unsure};
  }
  MbAnswer cpl(uint32_t ctrl) const {
    if (!owns(ctrl & 1023)) return {MB_NOT_OWNED};
    // The queue may have room even at four, since a request leaves it
    // before its CQE reaches the host
    if (cpl_open >= CPL_SLOTS) return {MB_CPL_FULL, true};
    return {MB_TAKEN, unsure};
  }
  MbAnswer hold(uint32_t word) const {
    if (!owns(word & 1023)) return {MB_NOT_OWNED};
    return {MB_TAKEN, unsure};
  }

  // Apply the answer the block gave
  void answered(MbRequest request, uint32_t word, bool refused) {
    unsigned tag = word & 1023;
    if (!refused) {
      if (request == MB_REQ_XFER) xfers.push_back(tag);
      if (request == MB_REQ_CPL) {
        owned[tag] = marked[tag] = false;
        cpl_open++;
      }
      if (request == MB_REQ_HOLD) marked[tag] = word >> 31;
      return;
    }
    bool other = (request == MB_REQ_XFER && (bad_xfer(word) || xfers.size() >= XFER_SLOTS)) ||
                 (request == MB_REQ_CPL && cpl_open >= CPL_SLOTS);
    if (owns(tag) && other) {
      // Refused for a full queue or a bad field, or for a clear we did not see
      if (unsure) refuse_unknown = event_unknown = true;
      return;
    }
    // An owned tag refused for nothing else means the clear has come
    if (owns(tag)) clear_seen();
    refusals.push_back({tag, request});
    event = true;
  }

  // MB_REFUSE as the model expects it
  uint32_t refuse_word() const {
    if (refusals.empty()) return 0;
    const Refusal& r = refusals.front();
    return 1u << 31 | (refusals.size() > 1 ? 1u << 30 : 0) | (uint32_t)r.request << 12 | r.tag;
  }

  // A done event read by firmware; false when it is not the oldest transfer
  bool done(unsigned tag) {
    if (xfers.empty()) return unsure;
    bool ok = xfers.front() == tag;
    xfers.pop_front();
    return ok || unsure;
  }
  void cqe() {
    if (cpl_open) cpl_open--;
  }
  unsigned marks() const {
    unsigned n = 0;
    for (bool m : marked) n += m;
    return n;
  }

 private:
  void clear_seen() {
    for (unsigned t = 0; t < ADMIN_TAGS; t++) owned[t] = marked[t] = false;
    xfers.clear();
    cpl_open = 0;
  }
};

// What the walk of one SGL finds
struct SglWalk {
  unsigned status = ST_OK;
  size_t fault_at = SIZE_MAX;  // transfer bytes described before the descriptor at fault
  bool maybe_dte = false;      // a failed read carries only descriptors that are not needed
  std::vector<SglPiece> pieces;
  std::vector<SglSegment> segments;
};

class Ref {
 public:
  NsCfg* ns;
  RefQueue sq[NUM_QUEUES], cq[NUM_QUEUES];
  std::set<uint64_t> bad_pages;   // host pages whose reads fail
  std::set<uint64_t> bad_blocks;  // 512-byte host blocks whose reads fail
  const SparseMem* host_mem = nullptr;
  std::set<std::pair<unsigned, uint64_t>>* media_err = nullptr;
  unsigned iosqes = 6, iocqes = 4;  // CC fields the queue size check uses
  RefMailbox mb;
  MsixRef msix;
  CoalRef coal;

  explicit Ref(NsCfg* n) : ns(n) {}

  void controller_reset() {
    for (unsigned q = 1; q < NUM_QUEUES; q++) sq[q] = cq[q] = RefQueue{};
  }

  std::vector<uint8_t>& block(unsigned n, uint64_t lba) {
    auto key = std::make_pair(n, lba);
    auto it = flash_.find(key);
    if (it == flash_.end()) {
      std::vector<uint8_t> v(ns[n].bs());
      for (unsigned i = 0; i < v.size(); i++) v[i] = flash_fill(n, lba, i);
      it = flash_.emplace(key, v).first;
    }
    return it->second;
  }
  bool block_known(unsigned n, uint64_t lba) const { return !unknown_.count({n, lba}); }

  bool read_fails(uint64_t a) const { return bad_pages.count(a & ~4095ull) || bad_blocks.count(a & ~511ull); }

  static size_t transfer_len(const Cmd& c, const NsCfg& n) {
    return c.opcode() == 0x09 ? 16 * ((c.dw[10] & 0xff) + 1) : (size_t)(c.nlb() + 1) * n.bs();
  }

  // Walk an SGL from SGL1 through host memory. The first needed descriptor
  // at fault gives the status, and the walk goes on through every segment
  // the block may follow, needed or not, to know which reads are allowed.
  SglWalk sgl_walk(const Cmd& c, size_t len) const {
    SglWalk w;
    size_t described = 0;
    auto fault = [&](unsigned status) {
      if (w.status != ST_OK) return;
      w.status = status;
      w.fault_at = described;
    };
    // Checks 1 to 4 of one descriptor, 0 when it passes
    auto check = [](uint64_t addr, uint32_t dlen, unsigned id, bool last, bool in_last) -> unsigned {
      unsigned type = id >> 4, subtype = id & 15;
      if ((type != SGL_DATA && type != SGL_SEGMENT && type != SGL_LAST) || subtype) return ST_SGL_TYPE;
      if (type != SGL_DATA && !last) return ST_SGL_COUNT;
      if (type != SGL_DATA && (dlen == 0 || (dlen & 15) || (addr & 15) || in_last)) return ST_SGL_SEG_INVALID;
      if (type == SGL_DATA && ((addr & 3) || (dlen & 3))) return ST_SGL_LENGTH;
      return 0;
    };
    auto take = [&](uint64_t addr, uint32_t dlen) {
      if (described < len && w.status == ST_OK && dlen) {
        size_t n = std::min<size_t>(dlen, len - described);
        w.pieces.push_back({addr, n, described});
      }
      described += dlen;
    };

    uint64_t addr = c.prp1();
    uint32_t dlen = c.dw[8];
    unsigned id = c.dw[9] >> 24;
    if (unsigned bad = check(addr, dlen, id, true, false)) {
      fault(bad);
      return w;
    }
    if ((id >> 4) == SGL_DATA) {
      take(addr, dlen);
      if (described < len) fault(ST_SGL_LENGTH);
      return w;
    }

    // Segments, until the list ends or a segment cannot be followed
    bool in_last = (id >> 4) == SGL_LAST;
    std::set<uint64_t> seen;
    size_t budget = 1u << 20;
    for (;;) {
      if (!seen.insert(addr).second) break;
      w.segments.push_back({addr, dlen});
      uint64_t count = dlen / 16, next = 0;
      uint32_t next_len = 0;
      unsigned next_id = 0;
      bool follow = false;
      for (uint64_t k = 0; k < count && budget; k++, budget--) {
        uint64_t at = addr + 16 * k;
        uint64_t d_addr = host_mem->rd64(at);
        uint32_t d_len = host_mem->rd32(at + 8);
        unsigned d_id = host_mem->get(at + 15);
        bool last = k + 1 == count;
        bool needed = described < len;
        unsigned bad = check(d_addr, d_len, d_id, last, in_last);
        if (needed && read_fails(at)) fault(ST_DATA_XFER);
        if (!needed && read_fails(at)) w.maybe_dte = true;
        if (needed && bad) fault(bad);
        if ((d_id >> 4) == SGL_DATA) take(d_addr, d_len);
        if (last && !bad && (d_id >> 4) != SGL_DATA) {
          follow = true;
          next = d_addr;
          next_len = d_len;
          next_id = d_id;
        }
      }
      if (!follow) break;
      addr = next;
      dlen = next_len;
      in_last = (next_id >> 4) == SGL_LAST;
    }
    if (described < len) fault(ST_SGL_LENGTH);
    return w;
  }

  // Status an I/O command must complete with. Decode checks come first, in
  // the order the status section of the specification gives, then what the
  // PRP or SGL walk, the back end and the host reads find.
  unsigned io_status(const Cmd& c) const {
    if (unsigned d = decode_status(c)) return d;
    unsigned opc = c.opcode();
    bool moves = opc == 0x01 || opc == 0x02 || opc == 0x09;
    if (moves && c.sgl_command()) return sgl_status(c, sgl_walk(c, transfer_len(c, ns[c.dw[1] - 1]))).first;
    if (c.list_entry_offset) return ST_PRP_OFFSET;
    if (media_hit(c)) return ST_MEDIA;
    // Reads the controller makes for this command
    bool bad = false;
    for (uint64_t p : c.list_pages) bad |= bad_pages.count(p) > 0;
    if (opc == 0x01 || opc == 0x09)
      for (uint64_t p : c.pages) bad |= bad_pages.count(p) > 0;
    if (bad) return ST_DATA_XFER;
    return ST_OK;
  }

  // Decode checks alone, ST_OK when the command passes them
  unsigned decode_status(const Cmd& c) const {
    unsigned opc = c.opcode();
    unsigned fuse = (c.dw[0] >> 8) & 3;
    unsigned psdt = (c.dw[0] >> 14) & 3;
    bool moves = opc == 0x01 || opc == 0x02 || opc == 0x09;
    if (opc != 0x00 && opc != 0x01 && opc != 0x02 && opc != 0x08 && opc != 0x09) return ST_INVALID_OPCODE;
    if (fuse || psdt == 3) return ST_INVALID_FIELD;
    uint32_t nsid = c.dw[1];
    if (opc == 0x00 && nsid == 0xffffffffu) return ST_OK;
    if (nsid < 1 || nsid > 32 || !ns[nsid - 1].active) return ST_INVALID_NS;
    const NsCfg& n = ns[nsid - 1];
    if (opc == 0x01 || opc == 0x02) {
      if ((uint64_t)(c.nlb() + 1) * n.bs() > MAX_XFER) return ST_INVALID_FIELD;
    }
    if (moves && psdt == 0) {
      if (c.prp1() & 3) return ST_PRP_OFFSET;
    }
    if (opc == 0x01 || opc == 0x02 || opc == 0x08) {
      if (c.slba() + c.nlb() + 1 > n.size || c.slba() + c.nlb() + 1 < c.slba()) return ST_LBA_RANGE;
    }
    return ST_OK;
  }

  bool media_hit(const Cmd& c) const {
    unsigned opc = c.opcode();
    if (!media_err || (opc != 0x01 && opc != 0x02 && opc != 0x08)) return false;
    for (uint64_t l = c.slba(); l <= c.slba() + c.nlb(); l++)
      if (media_err->count({c.dw[1] - 1, l})) return true;
    return false;
  }

  // Status of an SGL command that passed decode, and the other statuses it
  // may end with. A fault in the walk stops dispatch at the chunk that needs
  // the descriptor, so a media error or a failed data read counts only in an
  // earlier chunk, and may then reach the command first.
  std::pair<unsigned, std::set<unsigned>> sgl_status(const Cmd& c, const SglWalk& w) const {
    const NsCfg& n = ns[c.dw[1] - 1];
    size_t stop = w.status == ST_OK ? SIZE_MAX : w.fault_at / 4096 * 4096;
    std::set<unsigned> early;
    if (media_err && c.opcode() != 0x09)
      for (uint64_t l = c.slba(); l <= c.slba() + c.nlb(); l++)
        if (media_err->count({c.dw[1] - 1, l}) && (l - c.slba()) * n.bs() < stop) early.insert(ST_MEDIA);
    // Data of the faulty chunk up to the descriptor may still be read
    size_t read_stop = w.status == ST_OK ? SIZE_MAX : w.fault_at;
    if (c.opcode() != 0x02)
      for (const SglPiece& p : w.pieces)
        for (uint64_t a = p.addr & ~4095ull; a < p.addr + p.len; a += 4096)
          if (bad_pages.count(a) && p.at + (std::max(a, p.addr) - p.addr) < read_stop) early.insert(ST_DATA_XFER);
    std::set<unsigned> alt;
    if (w.maybe_dte && w.status != ST_DATA_XFER) alt.insert(ST_DATA_XFER);
    if (early.empty()) return {w.status, alt};
    // Failures that reach a running command count in the order they arrive
    unsigned first = w.status != ST_OK ? w.status : early.count(ST_MEDIA) ? ST_MEDIA : ST_DATA_XFER;
    for (unsigned e : early) alt.insert(e);
    if (w.status != ST_OK) alt.insert(w.status);
    alt.erase(first);
    return {first, alt};
  }

  // Fill in the expectation of an I/O command at submission
  void predict_io(Cmd& c) {
    c.exp_status = io_status(c);
    c.alt_status.clear();
    unsigned opc = c.opcode();
    bool moves = opc == 0x01 || opc == 0x02 || opc == 0x09;
    unsigned status_walk = ST_OK;
    if (moves && c.sgl_command() && decode_status(c) == ST_OK) {
      SglWalk w = sgl_walk(c, transfer_len(c, ns[c.dw[1] - 1]));
      auto [status, alt] = sgl_status(c, w);
      c.alt_status = alt;
      status_walk = w.status;
      c.sgl_fault_at = w.status == ST_OK ? SIZE_MAX : w.fault_at;
      c.segments = w.segments;
      // The builder's layout must be the one the walk finds, or the data
      // written to host memory would not be the data the checks expect
      size_t upto = std::min(c.sgl_fault_at, c.len);
      if (!c.sgl) fail("test bug: CID %u has PSDT %u and no SGL from the builder", c.cid, (c.dw[0] >> 14) & 3);
      std::vector<SglPiece> mine;
      for (const SglPiece& p : c.pieces)
        if (p.at < upto) mine.push_back({p.addr, std::min(p.len, upto - p.at), p.at});
      if (w.pieces != mine) fail("test bug: the SGL walk of CID %u finds %zu data pieces, the builder laid out %zu",
                                 c.cid, w.pieces.size(), mine.size());
      if (c.sgl_intent >= 0 && (unsigned)c.sgl_intent != w.status)
        fail("test bug: the SGL walk of CID %u gives status %03x, the builder meant %03x", c.cid, w.status,
             c.sgl_intent);
      // From here on the data checks use the walk's own pieces
      c.pieces = w.pieces;
      c.index_pieces();
    }
    if (opc != 0x02) return;
    bool data_known = c.exp_status == ST_OK || (c.sgl && status_walk != ST_OK);
    if (!data_known || c.dw[1] < 1 || c.dw[1] > 32) return;
    const NsCfg& n = ns[c.dw[1] - 1];
    c.expect.assign(c.len, 0);
    c.expect_known.assign(c.len, true);
    for (size_t i = 0; i < c.len; i++) {
      uint64_t lba = c.slba() + i / n.bs();
      c.expect[i] = block(c.dw[1] - 1, lba)[i % n.bs()];
      c.expect_known[i] = block_known(c.dw[1] - 1, lba);
    }
  }

  // Apply a completed I/O command to the flash image
  void retire_io(const Cmd& c) {
    unsigned opc = c.opcode();
    if (c.exp_status != ST_OK && c.dw[1] >= 1 && c.dw[1] <= 32 && (opc == 0x01 || opc == 0x08)) {
      // A failed write leaves its blocks undefined
      if (ran_and_failed(c))
        for (uint64_t l = c.slba(); l <= c.slba() + c.nlb(); l++) mark_unknown(c.dw[1] - 1, l);
      return;
    }
    if (c.status != ST_OK) {
      // A write allowed any status can fail after some of its chunks were
      // written, as an abrupt shutdown does to one that loses its host reads
      if ((c.any_status || !c.alt_status.empty()) && c.dw[1] >= 1 && c.dw[1] <= 32 && (opc == 0x01 || opc == 0x08))
        for (uint64_t l = c.slba(); l <= c.slba() + c.nlb(); l++) mark_unknown(c.dw[1] - 1, l);
      return;
    }
    if (opc == 0x01) {
      const NsCfg& n = ns[c.dw[1] - 1];
      for (size_t i = 0; i < c.len; i++) block(c.dw[1] - 1, c.slba() + i / n.bs())[i % n.bs()] = c.wdata[i];
      for (uint64_t l = c.slba(); l <= c.slba() + c.nlb(); l++) unknown_.erase({c.dw[1] - 1, l});
    } else if (opc == 0x08) {
      const NsCfg& n = ns[c.dw[1] - 1];
      for (uint64_t l = c.slba(); l <= c.slba() + c.nlb(); l++) {
        block(c.dw[1] - 1, l).assign(n.bs(), 0);
        unknown_.erase({c.dw[1] - 1, l});
      }
    }
  }

  // A write that failed while it ran may have written some of its chunks
  static bool ran_and_failed(const Cmd& c) {
    switch (c.exp_status) {
      case ST_DATA_XFER:
      case ST_MEDIA:
      case ST_INTERNAL:
      case ST_SGL_SEG_INVALID:
      case ST_SGL_COUNT:
      case ST_SGL_LENGTH:
      case ST_SGL_TYPE:
        return true;
      default:
        return c.any_status || !c.alt_status.empty();
    }
  }

  // A command cut short by a reset leaves its blocks undefined
  void drop_io(const Cmd& c) {
    unsigned opc = c.opcode();
    if ((opc == 0x01 || opc == 0x08) && c.dw[1] >= 1 && c.dw[1] <= 32)
      for (uint64_t l = c.slba(); l <= c.slba() + c.nlb() && l < c.slba() + 4096; l++) mark_unknown(c.dw[1] - 1, l);
  }

  // Queue creation done in hardware: field checks, then the queue tables
  unsigned create_cq_status(const Cmd& c) const {
    unsigned qid = c.dw[10] & 0xffff, qsize = c.dw[10] >> 16;
    unsigned pc = c.dw[11] & 1, iv = c.dw[11] >> 16;
    if (c.dw[0] & 0xc300) return ST_INVALID_FIELD;
    if (qid == 0 || qid >= NUM_QUEUES) return ST_INVALID_QID;
    if (qsize == 0 || iocqes != 4) return ST_INVALID_QSIZE;
    if (!pc || (c.prp1() & 4095)) return ST_INVALID_FIELD;
    if (iv >= NUM_QUEUES) return ST_INVALID_VECTOR;
    if (cq[qid].exists) return ST_INVALID_QID;
    return ST_OK;
  }
  unsigned create_sq_status(const Cmd& c) const {
    unsigned qid = c.dw[10] & 0xffff, qsize = c.dw[10] >> 16;
    unsigned pc = c.dw[11] & 1, cqid = c.dw[11] >> 16;
    if (c.dw[0] & 0xc300) return ST_INVALID_FIELD;
    if (qid == 0 || qid >= NUM_QUEUES) return ST_INVALID_QID;
    if (cqid == 0 || cqid >= NUM_QUEUES) return ST_CQ_INVALID;
    if (qsize == 0 || iosqes != 6) return ST_INVALID_QSIZE;
    if (!pc || (c.prp1() & 4095)) return ST_INVALID_FIELD;
    if (sq[qid].exists) return ST_INVALID_QID;
    if (!cq[cqid].exists) return ST_CQ_INVALID;
    return ST_OK;
  }

  // Admin commands, in hardware or by the firmware model
  void predict_admin(Cmd& c) {
    // Firmware transfers use PRPs only, so the mailbox never sees an SGL
    bool queue_create = c.opcode() == 0x01 || c.opcode() == 0x05;
    if (!queue_create && (c.dw[0] & 0xc000)) {
      c.exp_status = ST_INVALID_FIELD;
      return;
    }
    switch (c.opcode()) {
      case 0x05:
        c.exp_status = create_cq_status(c);
        break;
      case 0x01:
        c.exp_status = create_sq_status(c);
        break;
      case 0x00: {
        unsigned q = c.dw[10] & 0xffff;
        c.exp_status = (q == 0 || q >= NUM_QUEUES || !sq[q].exists) ? ST_INVALID_QID : ST_OK;
        break;
      }
      case 0x04: {
        unsigned q = c.dw[10] & 0xffff;
        c.exp_status = (q == 0 || q >= NUM_QUEUES || !cq[q].exists) ? ST_INVALID_QID : ST_OK;
        break;
      }
      case 0x06:
        c.exp_status = ST_OK;
        c.expect.resize(c.len);
        c.expect_known.assign(c.len, true);
        for (size_t i = 0; i < c.len; i++) c.expect[i] = FwPolicy::identify_byte(c.dw[10] & 0xff, i);
        break;
      case 0x02:
        c.exp_status = ST_OK;
        c.expect.resize(c.len);
        c.expect_known.assign(c.len, true);
        for (size_t i = 0; i < c.len; i++) c.expect[i] = FwPolicy::log_byte(c.dw[10] & 0xff, i);
        break;
      case 0x11:
        c.exp_status = ST_OK;
        break;
      case 0x09:
      case 0x0a:
        c.exp_status = ST_OK;
        if ((c.dw[10] & 0xff) == 0x07) {
          c.check_dw0 = true;
          c.exp_dw0 = FwPolicy::NUM_QUEUES_DW0;
        }
        break;
      case 0x08:
      case 0x0c:
        c.exp_status = ST_OK;
        break;
      default:
        c.exp_status = ST_INVALID_OPCODE;
    }
  }

  // Queue table effects of a completed admin command
  void retire_admin(const Cmd& c) {
    if (c.status != ST_OK) return;
    unsigned q = c.dw[10] & 0xffff;
    if (c.opcode() == 0x05) {
      cq[q] = {true, c.prp1(), (c.dw[10] >> 16) + 1, 0, c.dw[11] >> 16, (c.dw[11] & 2) != 0};
    } else if (c.opcode() == 0x01) {
      sq[q] = {true, c.prp1(), (c.dw[10] >> 16) + 1, c.dw[11] >> 16, 0, false};
    } else if (c.opcode() == 0x00) {
      sq[q].exists = false;
    } else if (c.opcode() == 0x04) {
      cq[q].exists = false;
    }
  }

 private:
  void mark_unknown(unsigned n, uint64_t lba) { unknown_.insert({n, lba}); }
  std::map<std::pair<unsigned, uint64_t>, std::vector<uint8_t>> flash_;
  std::set<std::pair<unsigned, uint64_t>> unknown_;
};

}  // namespace tb
