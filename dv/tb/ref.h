// Transaction-level reference model of the controller
#pragma once

#include <deque>
#include <map>
#include <set>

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
constexpr unsigned ST_PRP_OFFSET = 0x013;
constexpr unsigned ST_LBA_RANGE = 0x080;
constexpr unsigned ST_CQ_INVALID = 0x100;
constexpr unsigned ST_INVALID_QID = 0x101;
constexpr unsigned ST_INVALID_QSIZE = 0x102;
constexpr unsigned ST_INVALID_VECTOR = 0x108;
constexpr unsigned ST_MEDIA = 0x281;

constexpr unsigned NUM_QUEUES = 129;
constexpr unsigned MAX_XFER = 2u << 20;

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

  // Expectation
  unsigned exp_status = ST_OK;
  bool any_status = false;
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
  uint64_t host_addr(size_t i) const { return pages[(offset + i) / 4096] + (offset + i) % 4096; }
};
using CmdP = std::shared_ptr<Cmd>;

// Queue state the model keeps to predict queue creation
struct RefQueue {
  bool exists = false;
  uint64_t base = 0;
  unsigned size = 0;
  unsigned cqid = 0;
  unsigned vector = 0;
  bool ien = false;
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

class Ref {
 public:
  NsCfg* ns;
  RefQueue sq[NUM_QUEUES], cq[NUM_QUEUES];
  std::set<uint64_t> bad_pages;  // host pages whose reads fail
  std::set<std::pair<unsigned, uint64_t>>* media_err = nullptr;
  unsigned iosqes = 6, iocqes = 4;  // CC fields the queue size check uses
  RefMailbox mb;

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

  // Status an I/O command must complete with. Decode checks come first, in
  // the order the status section of the specification gives, then what the
  // PRP walk, the back end and the host reads find.
  unsigned io_status(const Cmd& c) const {
    unsigned opc = c.opcode();
    unsigned fuse = (c.dw[0] >> 8) & 3;
    unsigned psdt = (c.dw[0] >> 14) & 3;
    if (opc != 0x00 && opc != 0x01 && opc != 0x02 && opc != 0x08 && opc != 0x09) return ST_INVALID_OPCODE;
    if (fuse || psdt) return ST_INVALID_FIELD;
    uint32_t nsid = c.dw[1];
    if (opc == 0x00 && nsid == 0xffffffffu) return ST_OK;
    if (nsid < 1 || nsid > 32 || !ns[nsid - 1].active) return ST_INVALID_NS;
    const NsCfg& n = ns[nsid - 1];
    if (opc == 0x01 || opc == 0x02) {
      if ((uint64_t)(c.nlb() + 1) * n.bs() > MAX_XFER) return ST_INVALID_FIELD;
    }
    if (opc == 0x01 || opc == 0x02 || opc == 0x09) {
      if (c.prp1() & 3) return ST_PRP_OFFSET;
    }
    if (opc == 0x01 || opc == 0x02 || opc == 0x08) {
      if (c.slba() + c.nlb() + 1 > n.size || c.slba() + c.nlb() + 1 < c.slba()) return ST_LBA_RANGE;
    }
    if (c.list_entry_offset) return ST_PRP_OFFSET;
    if (opc == 0x01 || opc == 0x02 || opc == 0x08) {
      if (media_err)
        for (uint64_t l = c.slba(); l <= c.slba() + c.nlb(); l++)
          if (media_err->count({nsid - 1, l})) return ST_MEDIA;
    }
    // Reads the controller makes for this command
    bool bad = false;
    for (uint64_t p : c.list_pages) bad |= bad_pages.count(p) > 0;
    if (opc == 0x01 || opc == 0x09)
      for (uint64_t p : c.pages) bad |= bad_pages.count(p) > 0;
    if (bad) return ST_DATA_XFER;
    return ST_OK;
  }

  // Fill in the expectation of an I/O command at submission
  void predict_io(Cmd& c) {
    c.exp_status = io_status(c);
    unsigned opc = c.opcode();
    if (c.exp_status != ST_OK || opc != 0x02) return;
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
      if (c.exp_status == ST_DATA_XFER || c.exp_status == ST_MEDIA || c.exp_status == ST_INTERNAL || c.any_status)
        for (uint64_t l = c.slba(); l <= c.slba() + c.nlb(); l++) mark_unknown(c.dw[1] - 1, l);
      return;
    }
    if (c.status != ST_OK) return;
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
